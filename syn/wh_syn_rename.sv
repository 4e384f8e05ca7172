// wh_syn_rename: synthesis top for wh_rename alone (unit-by-unit flow), not part of the
// design.
//
// Function: wh_rename with the configuration record that CONFIG selects (as in wh_core)
//   and each interface port brought out as the signals of that interface. The flow makes
//   one port of each signal of an interface port, but builds the interface with its
//   default parameters; rename's decode, ROB, issue-queue and LSQ allocation, commit and
//   FTQ read interfaces have one slot or port per rename lane (W = decode_width: 4 in
//   vision-host, 2 in bringup-min), so they are instantiated here and their signals are
//   flat ports. The other interfaces have no parameters and are passed through. No logic.
// Latency and handshakes: those of wh_rename.
module wh_syn_rename #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG),
  localparam int unsigned W = CFG.decode_width
) (
  // Clock and synchronous reset
  input  logic                                   clk,
  input  logic                                   rst_n,
  // Interfaces of wh_rename without parameters, passed through
  wh_branch_if.sink                              branch_i,
  wh_flush_if.sink                               flush_i,
  wh_csr_status_if.sink                          csr_status_i,
  wh_perf_if.rename_src                          perf_o,
  // Decoded groups (wh_decode_if, rename side), one slot per lane
  input  logic                     [W-1:0]       decode_valid,
  input  wh_core_pkg::dec_uop_t    [W-1:0]       decode_uop,
  output logic                                   decode_ready,
  // ROB allocation (wh_rob_alloc_if, dispatch side)
  output logic                     [W-1:0]       rob_valid,
  output wh_core_pkg::rob_entry_t  [W-1:0]       rob_entry,
  input  wh_core_pkg::rob_ptr_t                  rob_tail,
  input  logic [wh_core_pkg::ROB_IDX_BITS:0]     rob_free_count,
  // Issue-queue allocation (wh_iq_alloc_if, dispatch side)
  output logic                     [W-1:0]       iq_valid,
  output wh_core_pkg::iq_entry_t   [W-1:0]       iq_entry,
  output logic                                   iq_pend_tail_valid,
  output wh_core_pkg::iq_tail_t                  iq_pend_tail,
  output logic                                   iq_pend_release,
  input  logic [wh_core_pkg::IQ_IDX_BITS:0]      iq_free_count,
  // LQ and SQ allocation (wh_lsq_alloc_if, dispatch side)
  output logic                     [W-1:0]       lsq_valid,
  output wh_core_pkg::lsq_alloc_t  [W-1:0]       lsq_entry,
  input  wh_core_pkg::lq_idx_t                   lsq_lq_tail,
  input  wh_core_pkg::sq_idx_t                   lsq_sq_tail,
  input  logic [wh_core_pkg::LQ_IDX_BITS:0]      lsq_lq_free_count,
  input  logic [wh_core_pkg::SQ_IDX_BITS:0]      lsq_sq_free_count,
  // FTQ PC reads (wh_ftq_read_if, reader side), one per rename slot; rename reads the
  // block address only, so the interface's next address is left out
  output wh_core_pkg::ftq_idx_t    [W-1:0]       ftq_rd_idx,
  input  wh_core_pkg::vaddr_t      [W-1:0]       ftq_rd_block_pc,
  // Retirement (wh_commit_if, sink side), one slot per lane
  input  wh_core_pkg::commit_slot_t [W-1:0]      commit_slot,
  input  logic                                   commit_ftq_release,
  input  wh_core_pkg::ftq_idx_t                  commit_ftq_release_idx,
  input  wh_core_pkg::rob_ptr_t                  commit_head,
  input  logic                                   commit_head_valid
);

  wh_decode_if #(.WIDTH(W)) decode ();
  wh_rob_alloc_if #(.WIDTH(W)) rob ();
  wh_iq_alloc_if #(.WIDTH(W)) iq ();
  wh_lsq_alloc_if #(.WIDTH(W)) lsq ();
  wh_ftq_read_if #(.N(W)) ftq ();
  wh_commit_if #(.WIDTH(W)) commit ();

  assign decode.valid = decode_valid;
  assign decode.uop = decode_uop;
  assign decode_ready = decode.ready;

  assign rob_valid = rob.valid;
  assign rob_entry = rob.entry;
  assign rob.tail = rob_tail;
  assign rob.free_count = rob_free_count;

  assign iq_valid = iq.valid;
  assign iq_entry = iq.entry;
  assign iq_pend_tail_valid = iq.pend_tail_valid;
  assign iq_pend_tail = iq.pend_tail;
  assign iq_pend_release = iq.pend_release;
  assign iq.free_count = iq_free_count;

  assign lsq_valid = lsq.valid;
  assign lsq_entry = lsq.entry;
  assign lsq.lq_tail = lsq_lq_tail;
  assign lsq.sq_tail = lsq_sq_tail;
  assign lsq.lq_free_count = lsq_lq_free_count;
  assign lsq.sq_free_count = lsq_sq_free_count;

  assign ftq_rd_idx = ftq.rd_idx;
  assign ftq.rd_block_pc = ftq_rd_block_pc;

  assign commit.slot = commit_slot;
  assign commit.ftq_release = commit_ftq_release;
  assign commit.ftq_release_idx = commit_ftq_release_idx;
  assign commit.head = commit_head;
  assign commit.head_valid = commit_head_valid;

  wh_rename #(
      .CFG(CFG)
  ) u_rename (
      .clk         (clk),
      .rst_n       (rst_n),
      .decode_i    (decode),
      .rob_o       (rob),
      .iq_o        (iq),
      .lsq_o       (lsq),
      .ftq_o       (ftq),
      .branch_i    (branch_i),
      .flush_i     (flush_i),
      .commit_i    (commit),
      .csr_status_i(csr_status_i),
      .perf_o      (perf_o)
  );

endmodule
