// wh_syn_rename: synthesis top for wh_rename alone (unit-by-unit flow), not part of the
// design.
//
// Function: wh_rename with each interface port brought out as the signals of that
//   interface. The flow makes one port of each signal of an interface port, but builds
//   the interface with its default parameters; rename's FTQ read interface has one port
//   per rename slot (N = 4 in vision-host), not the default one, so it is instantiated
//   here and its signals are flat ports. No logic.
// Latency and handshakes: those of wh_rename.
module wh_syn_rename (
  // Clock and synchronous reset
  input  logic                             clk,
  input  logic                             rst_n,
  // Interfaces of wh_rename, passed through
  wh_decode_if.rename                      decode_i,
  wh_rob_alloc_if.dispatch                 rob_o,
  wh_iq_alloc_if.dispatch                  iq_o,
  wh_lsq_alloc_if.dispatch                 lsq_o,
  wh_branch_if.sink                        branch_i,
  wh_flush_if.sink                         flush_i,
  wh_commit_if.sink                        commit_i,
  wh_csr_status_if.sink                    csr_status_i,
  wh_perf_if.rename_src                    perf_o,
  // FTQ PC reads, one per rename slot
  output wh_core_pkg::ftq_idx_t [3:0] ftq_rd_idx,
  input  wh_core_pkg::vaddr_t   [3:0] ftq_rd_block_pc,
  input  wh_core_pkg::vaddr_t   [3:0] ftq_rd_next_pc
);

  wh_ftq_read_if #(.N(4)) ftq ();

  assign ftq_rd_idx = ftq.rd_idx;
  assign ftq.rd_block_pc = ftq_rd_block_pc;
  assign ftq.rd_next_pc = ftq_rd_next_pc;

  wh_rename u_rename (
      .clk         (clk),
      .rst_n       (rst_n),
      .decode_i    (decode_i),
      .rob_o       (rob_o),
      .iq_o        (iq_o),
      .lsq_o       (lsq_o),
      .ftq_o       (ftq),
      .branch_i    (branch_i),
      .flush_i     (flush_i),
      .commit_i    (commit_i),
      .csr_status_i(csr_status_i),
      .perf_o      (perf_o)
  );

endmodule
