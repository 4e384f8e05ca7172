// wh_syn_pmu: synthesis top for wh_pmu alone (unit-by-unit flow), not part of the design.
//
// Function: wh_pmu with the configuration record that CONFIG selects (as in wh_core) and
//   each interface port brought out as the signals of that interface. The flow makes one
//   port of each signal of an interface port, but builds the interface with its default
//   parameters; the commit interface has one slot per decode lane (WIDTH = decode_width,
//   2 in bringup-min), so it is instantiated here and its signals are flat ports. No logic.
// Latency and handshakes: those of wh_pmu.
module wh_syn_pmu #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG),
  localparam int unsigned W = CFG.decode_width
) (
  // Clock and synchronous reset
  input  logic                                clk,
  input  logic                                rst_n,
  // Interfaces of wh_pmu, passed through
  wh_perf_if.pmu                              perf,
  wh_pmu_csr_if.pmu                           csr,
  wh_branch_if.sink                           branch,
  wh_issue_if.mon                             issue,
  wh_flush_if.sink                            flush,
  // Commit interface (sink), one slot per decode lane
  input  wh_core_pkg::commit_slot_t [W-1:0]   commit_slot,
  input  logic                                commit_ftq_release,
  input  wh_core_pkg::ftq_idx_t               commit_ftq_release_idx,
  input  wh_core_pkg::rob_ptr_t               commit_head,
  input  logic                                commit_head_valid
);

  wh_commit_if #(.WIDTH(W)) commit ();

  assign commit.slot = commit_slot;
  assign commit.ftq_release = commit_ftq_release;
  assign commit.ftq_release_idx = commit_ftq_release_idx;
  assign commit.head = commit_head;
  assign commit.head_valid = commit_head_valid;

  wh_pmu #(
      .CFG(CFG)
  ) u_pmu (
      .clk   (clk),
      .rst_n (rst_n),
      .perf  (perf),
      .csr   (csr),
      .branch(branch),
      .issue (issue),
      .commit(commit),
      .flush (flush)
  );

endmodule
