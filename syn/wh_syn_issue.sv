// wh_syn_issue: synthesis top for wh_issue alone (unit-by-unit flow), not part of the
// design.
//
// Function: wh_issue with the configuration record that CONFIG selects and the multiplier
//   and FMA latencies of the execute and FP packages (as in wh_core), and each interface
//   port brought out as the signals of that interface. The flow makes one port of each
//   signal of an interface port, but builds the interface with its default parameters;
//   the scheduler's allocation and commit interfaces have one slot per dispatch or commit
//   lane (W = decode_width: 4 in vision-host, 2 in bringup-min), so they are instantiated
//   here and their signals are flat ports. The other interfaces have no parameters and
//   are passed through. No logic.
// Latency and handshakes: those of wh_issue.
module wh_syn_issue #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG),
  localparam int unsigned W = CFG.decode_width
) (
  // Clock and synchronous reset
  input  logic                                   clk,
  input  logic                                   rst_n,
  // Interfaces of wh_issue without parameters, passed through
  wh_issue_if.iq                                 issue_o,
  wh_wakeup_if.iq                                wakeup_i,
  wh_branch_if.sink                              branch_i,
  wh_flush_if.sink                               flush_i,
  wh_mop_feedback_if.issue                       feedback_o,
  wh_perf_if.issue_src                           perf_o,
  wh_csr_status_if.sink                          csr_status_i,
  // Issue-queue allocation (wh_iq_alloc_if, iq side), one slot per lane
  input  logic                     [W-1:0]       alloc_valid,
  input  wh_core_pkg::iq_entry_t   [W-1:0]       alloc_entry,
  input  logic                                   alloc_pend_tail_valid,
  input  wh_core_pkg::iq_tail_t                  alloc_pend_tail,
  input  logic                                   alloc_pend_release,
  output logic [wh_core_pkg::IQ_IDX_BITS:0]      alloc_free_count,
  // Retirement (wh_commit_if, sink side), one slot per lane
  input  wh_core_pkg::commit_slot_t [W-1:0]      commit_slot,
  input  logic                                   commit_ftq_release,
  input  wh_core_pkg::ftq_idx_t                  commit_ftq_release_idx,
  input  wh_core_pkg::rob_ptr_t                  commit_head,
  input  logic                                   commit_head_valid
);

  wh_iq_alloc_if #(.WIDTH(W)) alloc ();
  wh_commit_if #(.WIDTH(W)) commit ();

  assign alloc.valid = alloc_valid;
  assign alloc.entry = alloc_entry;
  assign alloc.pend_tail_valid = alloc_pend_tail_valid;
  assign alloc.pend_tail = alloc_pend_tail;
  assign alloc.pend_release = alloc_pend_release;
  assign alloc_free_count = alloc.free_count;

  assign commit.slot = commit_slot;
  assign commit.ftq_release = commit_ftq_release;
  assign commit.ftq_release_idx = commit_ftq_release_idx;
  assign commit.head = commit_head;
  assign commit.head_valid = commit_head_valid;

  wh_issue #(
      .CFG        (CFG),
      .MUL_LATENCY(wh_execute_pkg::MUL_LATENCY),
      .FMA_LATENCY(wh_fpu_pkg::FMA_LATENCY)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_i     (alloc),
      .issue_o     (issue_o),
      .wakeup_i    (wakeup_i),
      .branch_i    (branch_i),
      .flush_i     (flush_i),
      .commit_i    (commit),
      .feedback_o  (feedback_o),
      .perf_o      (perf_o),
      .csr_status_i(csr_status_i)
  );

endmodule
