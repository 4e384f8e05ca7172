// wh_syn_execute: synthesis top for wh_execute alone (unit-by-unit flow), not part of
// the design.
//
// Function: wh_execute with each interface port brought out as the signals of that
//   interface. The flow makes one port of each signal of an interface port, but builds
//   the interface with its default parameters; the FTQ read interface of the execute
//   unit has three ports (N = 3), not the default one, so it is instantiated here and its
//   signals are flat ports. No logic.
// Latency and handshakes: those of wh_execute.
module wh_syn_execute (
  // Clock and synchronous reset
  input  logic                             clk,
  input  logic                             rst_n,
  // Interfaces of wh_execute, passed through
  wh_issue_if.exe                          issue_i,
  wh_wakeup_if.exe                         wakeup_o,
  wh_complete_if.exe                       complete_o,
  wh_branch_if.exe                         branch_o,
  wh_flush_if.sink                         flush_i,
  wh_commit_if.sink                        commit_i,
  wh_lsu_issue_if.exe                      lsu_o,
  wh_csr_access_if.exe                     csr_o,
  wh_prf_read_if.prf                       prf_o,
  wh_perf_if.execute_src                   perf_o,
  // FTQ PC reads (N = 3): [0] lane 0, [1] lane 1, [2] branch unit
  output wh_core_pkg::ftq_idx_t [2:0] ftq_rd_idx,
  input  wh_core_pkg::vaddr_t   [2:0] ftq_rd_block_pc,
  input  wh_core_pkg::vaddr_t   [2:0] ftq_rd_next_pc
);

  wh_ftq_read_if #(.N(3)) ftq ();

  assign ftq_rd_idx = ftq.rd_idx;
  assign ftq.rd_block_pc = ftq_rd_block_pc;
  assign ftq.rd_next_pc = ftq_rd_next_pc;

  wh_execute u_execute (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue_i   (issue_i),
      .wakeup_o  (wakeup_o),
      .complete_o(complete_o),
      .branch_o  (branch_o),
      .flush_i   (flush_i),
      .commit_i  (commit_i),
      .lsu_o     (lsu_o),
      .csr_o     (csr_o),
      .ftq_i     (ftq),
      .prf_o     (prf_o),
      .perf_o    (perf_o)
  );

endmodule
