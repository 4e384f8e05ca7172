// wh_syn_rob: synthesis top for wh_rob alone (unit-by-unit flow), not part of the design.
//
// Function: wh_rob with each interface port brought out as the signals of that
//   interface. The flow makes one port of each signal of an interface port, but builds
//   the interface with its default parameters; the ROB's FTQ read interface has one port
//   per commit slot (N = 4 in vision-host), not the default one, so it is instantiated
//   here and its signals are flat ports. No logic.
// Latency and handshakes: those of wh_rob.
module wh_syn_rob (
  // Clock and synchronous reset
  input  logic                             clk,
  input  logic                             rst_n,
  // Interfaces of wh_rob, passed through
  wh_rob_alloc_if.rob                      alloc,
  wh_complete_if.rob                       complete,
  wh_commit_if.rob                         commit,
  wh_branch_if.sink                        branch,
  wh_flush_if.rob                          flush,
  wh_trap_if.rob                           trap,
  wh_trace_if.rob                          trace,
  wh_prf_read_if.reader                    prf,
  wh_perf_if.rob_src                       perf,
  // FTQ PC reads, one per commit slot
  output wh_core_pkg::ftq_idx_t [3:0] ftq_rd_idx,
  input  wh_core_pkg::vaddr_t   [3:0] ftq_rd_block_pc,
  input  wh_core_pkg::vaddr_t   [3:0] ftq_rd_next_pc
);

  wh_ftq_read_if #(.N(4)) ftq ();

  assign ftq_rd_idx = ftq.rd_idx;
  assign ftq.rd_block_pc = ftq_rd_block_pc;
  assign ftq.rd_next_pc = ftq_rd_next_pc;

  wh_rob u_rob (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc),
      .complete(complete),
      .commit  (commit),
      .branch  (branch),
      .flush   (flush),
      .ftq     (ftq),
      .trap    (trap),
      .trace   (trace),
      .prf     (prf),
      .perf    (perf)
  );

endmodule
