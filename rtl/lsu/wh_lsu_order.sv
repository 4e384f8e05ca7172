// wh_lsu_order: memory-ordering check of the LSU (store address against the LQ).
//
// Function: in the WB cycle t of a store that writes its address into the SQ, a CAM over
//   the LQ entries (flops) finds the loads that are younger than the store, have produced
//   data from the cache or from an SQ entry older than the store, and overlap its bytes
//   (same physical page and doubleword, common byte): those loads read a stale value. The
//   oldest of them (circular priority from the LQ head) is registered; in t+1 the LSU sends
//   its ordering-violation record on complete.load (free in t+1: the WB slot held the
//   store in t) in the same cycle as the store's own completion, so the ROB holds the mark
//   before the store, and therefore the load, can retire. The record is dropped if the load
//   is killed or flushed in t+1. t+1 also gives the load's and the store's SSIT indices to
//   the store-set predictor. A load in TR in cycle t did not see the address; the WB stage
//   replays it in t+1 when it overlaps (not this module).
// Latency: record and training in t+1 for a store address written in t.
// Handshakes: none.
module wh_lsu_order #(
  parameter int unsigned NLQ = 32,
  parameter int unsigned TB  = 8    // SSIT index bits
) (
  // Clock and synchronous reset
  input  logic                             clk,
  input  logic                             rst_n,
  // Kill and flush of this cycle (per LQ entry) for the record in t+1
  input  logic              [NLQ-1:0]      lq_killed,
  input  logic                             flush,
  // Store address written in this cycle (WB) and the store's SSIT index
  input  wh_lsu_pkg::st_key_t              st_key,
  input  logic              [TB-1:0]       st_ssit_idx,
  // LQ entries
  input  logic              [$clog2(NLQ)-1:0] lq_head,
  input  logic              [NLQ-1:0]      lq_valid,
  input  logic              [NLQ-1:0]      lq_has_data,
  input  logic              [NLQ-1:0]      lq_fwd,
  input  wh_lsu_pkg::qptr_t                lq_fwd_ptr  [NLQ],
  input  wh_lsu_pkg::qptr_t                lq_sq_ptr   [NLQ],
  input  wh_lsu_pkg::ppn_t                 lq_ppn      [NLQ],
  input  wh_lsu_pkg::dw_off_t              lq_off      [NLQ],
  input  logic              [7:0]          lq_mask     [NLQ],
  input  wh_core_pkg::rob_idx_t            lq_rob_idx  [NLQ],
  input  logic              [TB-1:0]       lq_ssit_idx [NLQ],
  // SQ head (the forwarding source of a load may have left the SQ)
  input  wh_lsu_pkg::qptr_t                sq_head,
  // Ordering-violation record (t+1) and training of the predictor
  output wh_core_pkg::complete_t           ov_complete,
  output logic                             train_valid,
  output logic              [TB-1:0]       train_ld_idx,
  output logic              [TB-1:0]       train_st_idx
);

  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  localparam logic [NLQ-1:0] ONE_N = {{(NLQ - 1) {1'b0}}, 1'b1};

  if (NLQ < 2 || NLQ > wh_cfg_pkg::MAX_LQ_ENTRIES) begin : g_check_n
    $fatal(1, "wh_lsu_order: NLQ must be between 2 and 32");
  end

  // ---------------------------------------------------------------------------
  // t: per-entry compare, in parallel. The store is older than the load when it lies before
  // the load's first younger SQ position (which may be a full queue after it). A load that
  // forwarded read the bytes of its source F: stale only if F is older than the store (F
  // has left the SQ, or lies before the store).
  // ---------------------------------------------------------------------------
  logic [NLQ-1:0] hit;

  for (genvar e = 0; e < NLQ; e++) begin : g_cam
    logic st_older;
    logic src_older;
    logic overlap;
    assign st_older = qptr_lt_n(st_key.ptr, lq_sq_ptr[e]);
    assign src_older = !lq_fwd[e] || !qptr_in_queue(lq_fwd_ptr[e], sq_head) ||
        qptr_lt(lq_fwd_ptr[e], st_key.ptr);
    assign overlap = (lq_ppn[e] == st_key.ppn) && (lq_off[e] == st_key.off) &&
        ((lq_mask[e] & st_key.mask) != '0);
    assign hit[e] = st_key.valid && lq_valid[e] && lq_has_data[e] && st_older && src_older &&
        overlap;
  end

  // Oldest hit: lowest index at or above the LQ head index, else the lowest overall
  logic [NLQ-1:0] hit_upper;
  logic [NLQ-1:0] sel;

  always_comb begin : p_oldest
    hit_upper = hit & ~((ONE_N << lq_head) - ONE_N);
    sel = (hit_upper != '0) ? (hit_upper & ~(hit_upper - ONE_N)) : (hit & ~(hit - ONE_N));
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic [NLQ-1:0] sel_q;
  logic           any_q;
  logic [TB-1:0]  st_ssit_q;

  always_ff @(posedge clk) begin : p_ctrl_regs
    if (!rst_n) begin
      sel_q <= '0;
      any_q <= 1'b0;
    end else begin
      sel_q <= sel & ~lq_killed & {NLQ{!flush}};
      any_q <= ((sel & ~lq_killed) != '0) && !flush;
    end
  end

  always_ff @(posedge clk) begin : p_data_regs
    if (st_key.valid) begin
      st_ssit_q <= st_ssit_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // t+1: the record of the selected load (one-hot multiplexers from flops)
  // ---------------------------------------------------------------------------
  logic      live;
  rob_idx_t  rob_sel;
  logic [TB-1:0] ssit_sel;

  assign live = any_q && ((sel_q & lq_valid & ~lq_killed) != '0) && !flush;

  always_comb begin : p_record_mux
    rob_sel  = '0;
    ssit_sel = '0;
    for (int unsigned e = 0; e < NLQ; e++) begin
      rob_sel |= sel_q[e] ? lq_rob_idx[e] : '0;
      ssit_sel |= sel_q[e] ? lq_ssit_idx[e] : '0;
    end
  end

  always_comb begin : p_record
    ov_complete                 = '0;
    ov_complete.valid           = live;
    ov_complete.rob_idx         = rob_sel;
    ov_complete.order_violation = 1'b1;
  end

  assign train_valid  = live;
  assign train_ld_idx = ssit_sel;
  assign train_st_idx = st_ssit_q;

endmodule
