// wh_syn_lsu: synthesis top for wh_lsu alone (unit-by-unit flow), not part of the design.
//
// Function: wh_lsu with the configuration record that CONFIG selects (as in wh_core) and
//   each interface port brought out as the signals of that interface. The flow makes one
//   port of each signal of an interface port, but builds the interface with its default
//   parameters; the LSU's allocation and commit interfaces have one slot per dispatch or
//   commit lane (W = decode_width: 4 in vision-host, 2 in bringup-min), so they are
//   instantiated here and their signals are flat ports. The other interfaces have no
//   parameters and are passed through. No logic.
// Latency and handshakes: those of wh_lsu.
module wh_syn_lsu #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG),
  localparam int unsigned W = CFG.decode_width
) (
  // Clock and synchronous reset
  input  logic                                   clk,
  input  logic                                   rst_n,
  // Interfaces of wh_lsu without parameters, passed through
  wh_lsu_issue_if.lsu                            issue_i,
  wh_tlb_if.requester                            dtlb_o,
  wh_dcache_ld_if.lsu                            dcache_ld_o,
  wh_dcache_st_if.lsu                            dcache_st_o,
  wh_dcache_head_if.lsu                          dcache_head_o,
  wh_wakeup_if.lsu                               wakeup_o,
  wh_complete_if.lsu                             complete_o,
  wh_branch_if.sink                              branch_i,
  wh_flush_if.sink                               flush_i,
  wh_csr_status_if.sink                          csr_status_i,
  wh_perf_if.lsu_src                             perf_o,
  // LQ and SQ allocation (wh_lsq_alloc_if, lsu side), one slot per lane
  input  logic                     [W-1:0]       alloc_valid,
  input  wh_core_pkg::lsq_alloc_t  [W-1:0]       alloc_entry,
  output wh_core_pkg::lq_idx_t                   alloc_lq_tail,
  output wh_core_pkg::sq_idx_t                   alloc_sq_tail,
  output logic [wh_core_pkg::LQ_IDX_BITS:0]      alloc_lq_free_count,
  output logic [wh_core_pkg::SQ_IDX_BITS:0]      alloc_sq_free_count,
  // Retirement (wh_commit_if, lsu side), one slot per lane
  input  wh_core_pkg::commit_slot_t [W-1:0]      commit_slot,
  input  wh_core_pkg::rob_ptr_t                  commit_head,
  input  logic                                   commit_head_valid,
  output logic                                   commit_sq_empty
);

  wh_lsq_alloc_if #(.WIDTH(W)) alloc ();
  wh_commit_if #(.WIDTH(W)) commit ();

  assign alloc.valid = alloc_valid;
  assign alloc.entry = alloc_entry;
  assign alloc_lq_tail = alloc.lq_tail;
  assign alloc_sq_tail = alloc.sq_tail;
  assign alloc_lq_free_count = alloc.lq_free_count;
  assign alloc_sq_free_count = alloc.sq_free_count;

  assign commit.slot = commit_slot;
  assign commit.head = commit_head;
  assign commit.head_valid = commit_head_valid;
  assign commit_sq_empty = commit.sq_empty;

  wh_lsu #(
      .CFG(CFG)
  ) u_lsu (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_i      (alloc),
      .issue_i      (issue_i),
      .dtlb_o       (dtlb_o),
      .dcache_ld_o  (dcache_ld_o),
      .dcache_st_o  (dcache_st_o),
      .dcache_head_o(dcache_head_o),
      .wakeup_o     (wakeup_o),
      .complete_o   (complete_o),
      .commit_i     (commit),
      .branch_i     (branch_i),
      .flush_i      (flush_i),
      .csr_status_i (csr_status_i),
      .perf_o       (perf_o)
  );

endmodule
