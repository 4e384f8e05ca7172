// wh_lsu_sq_search: store-to-load forwarding search of one load against the store queue.
//
// Function: in parallel for every SQ entry, the age test (the entry lies between the SQ
//   head and the load's first younger store), the page-offset compare (address bits 11:3)
//   and the byte overlap; candidates are valid entries with a known address that are not
//   faulted, not I/O and not LR. The youngest older candidate is the highest candidate
//   index below the load's SQ position, else the highest at or above it (older entries
//   before the wrap); two find-last-set encoders and a 2:1 choice, no sequential search.
//   The candidate's data, page number, index and cover flag (a plain store with data that
//   holds every byte of the load) are selected one-hot. stset_wait: the older store the
//   store-set predictor names for the load is still in the SQ without a known address
//   (a load passes every other store whose address is unknown; the ordering check finds
//   the loads that should not have).
// Latency: combinational (TR stage, S+3); the result is registered by wh_lsu_pipe.
// Handshakes: none.
module wh_lsu_sq_search #(
  parameter int unsigned N = 24
) (
  // SQ state
  input  wh_lsu_pkg::qptr_t               sq_head,
  input  logic              [N-1:0]       e_valid,
  input  logic              [N-1:0]       e_unknown,
  input  logic              [N-1:0]       e_addr_valid,
  input  logic              [N-1:0]       e_fault,
  input  logic              [N-1:0]       e_io,
  input  logic              [N-1:0]       e_no_write,
  input  logic              [N-1:0]       e_plain,
  input  logic              [N-1:0]       e_data_valid,
  input  wh_lsu_pkg::dw_off_t             e_off      [N],
  input  logic              [7:0]         e_mask     [N],
  input  wh_lsu_pkg::ppn_t                e_ppn      [N],
  input  wh_isa_pkg::xlen_t               e_data     [N],
  // Load
  input  wh_lsu_pkg::qptr_t               ld_sq_ptr,
  input  logic [wh_isa_pkg::PAGE_OFFSET_BITS-1:0] ld_addr,
  input  wh_core_pkg::mem_size_e          ld_size,
  input  logic                            ld_pred_valid,
  input  wh_lsu_pkg::qidx_t               ld_pred_idx,
  // Result
  output wh_lsu_pkg::sq_fwd_t             result
);

  import wh_isa_pkg::*;
  import wh_lsu_pkg::*;

  localparam logic [N-1:0] ONE_N = {{(N - 1) {1'b0}}, 1'b1};

  if (N < 2 || N > wh_cfg_pkg::MAX_SQ_ENTRIES) begin : g_check_n
    $fatal(1, "wh_lsu_sq_search: N must be between 2 and 32");
  end

  logic [7:0] ld_mask;
  assign ld_mask = byte_mask(ld_size, ld_addr[2:0]);

  // ---------------------------------------------------------------------------
  // Per-entry compare
  // ---------------------------------------------------------------------------
  logic [N-1:0] cand;
  logic [N-1:0] cand_below;
  logic [N-1:0] covers;

  for (genvar e = 0; e < N; e++) begin : g_entry
    logic older;
    logic match;
    assign older = qidx_in_range(QIDX_BITS'(e), sq_head, ld_sq_ptr);
    assign match = (e_off[e] == ld_addr[PAGE_OFFSET_BITS-1:3]) && ((e_mask[e] & ld_mask) != '0);
    assign cand[e] = e_valid[e] && e_addr_valid[e] && !e_fault[e] && !e_io[e] &&
        !e_no_write[e] && older && match;
    assign covers[e] = e_plain[e] && e_data_valid[e] && ((ld_mask & ~e_mask[e]) == '0);
  end

  // ---------------------------------------------------------------------------
  // Youngest older candidate: find-last-set through bit-reversed priority encoders
  // ---------------------------------------------------------------------------
  logic [N-1:0] below_rev;
  logic [N-1:0] all_rev;
  logic [N-1:0] rev_onehot;
  logic [N-1:0] sel_onehot;

  assign cand_below = cand & ((ONE_N << ld_sq_ptr.idx[$clog2(N)-1:0]) - ONE_N);

  always_comb begin : p_reverse
    for (int unsigned e = 0; e < N; e++) begin
      below_rev[e] = cand_below[N-1-e];
      all_rev[e]   = cand[N-1-e];
    end
    rev_onehot = (below_rev != '0) ? (below_rev & ~(below_rev - ONE_N)) :
                                     (all_rev & ~(all_rev - ONE_N));
  end

  for (genvar e = 0; e < N; e++) begin : g_select
    assign sel_onehot[e] = rev_onehot[N-1-e];
  end

  // ---------------------------------------------------------------------------
  // One-hot selection of the candidate's fields
  // ---------------------------------------------------------------------------
  always_comb begin : p_mux
    result.stset_wait    = ld_pred_valid && e_unknown[ld_pred_idx[$clog2(N)-1:0]] &&
        qidx_in_range(ld_pred_idx, sq_head, ld_sq_ptr);
    result.sel           = (cand != '0);
    result.covers         = 1'b0;
    result.idx           = '0;
    result.ppn           = '0;
    result.data          = '0;
    for (int unsigned e = 0; e < N; e++) begin
      result.covers |= sel_onehot[e] & covers[e];
      result.idx |= sel_onehot[e] ? QIDX_BITS'(e) : '0;
      result.ppn |= sel_onehot[e] ? e_ppn[e] : '0;
      result.data |= sel_onehot[e] ? e_data[e] : '0;
    end
  end

endmodule
