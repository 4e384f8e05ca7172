// wh_lsu_drain: in-order drain of committed stores from the store queue to the D-cache.
//
// Function: the drain pointer walks the committed SQ entries in order. A plain cacheable
//   store is sent on wh_dcache_st_if (doubleword address, data in its lanes, byte mask);
//   when the cache takes it the SQ marks the entry requested and the pointer advances. An
//   entry whose memory effect the head engine already made (uncached store, LR, SC, AMO)
//   is passed without a request. The SQ applies each done pulse (in request order) to its
//   oldest requested entry that is not yet drained.
// Latency: one request a cycle; the request is driven from the SQ entry at the registered
//   pointer.
// Handshakes: req_valid/req_ready (payload stable until taken); done in request order.
module wh_lsu_drain #(
  parameter int unsigned N = 24
) (
  // Clock and synchronous reset
  input  logic                       clk,
  input  logic                       rst_n,
  // SQ commit pointer and the entry at the drain pointer
  input  wh_lsu_pkg::qptr_t          sq_commit,
  output wh_lsu_pkg::qptr_t          drain_ptr,
  input  logic                       dr_needs_write,
  input  wh_core_pkg::paddr_t        dr_paddr,
  input  wh_isa_pkg::xlen_t          dr_data,
  input  logic                [7:0]  dr_mask,
  // Committed-store port of the D-cache (request side)
  output logic                       req_valid,
  input  logic                       req_ready,
  output wh_core_pkg::paddr_t        req_paddr,
  output wh_isa_pkg::xlen_t          req_data,
  output logic                [7:0]  req_mask,
  // The request at the drain pointer was taken
  output logic                       accept
);

  import wh_lsu_pkg::*;

  if (N < 2 || N > wh_cfg_pkg::MAX_SQ_ENTRIES) begin : g_check_n
    $fatal(1, "wh_lsu_drain: N must be between 2 and 32");
  end

  localparam logic [QIDX_BITS:0] NPTR = (QIDX_BITS + 1)'(N);

  qptr_t drain_q;
  logic  committed;
  logic  advance;

  assign drain_ptr = drain_q;
  assign committed = (drain_q != sq_commit);
  assign req_valid = committed && dr_needs_write;
  assign req_paddr = dr_paddr;
  assign req_data  = dr_data;
  assign req_mask  = dr_mask;
  assign accept    = req_valid && req_ready;
  assign advance   = committed && (dr_needs_write ? req_ready : 1'b1);

  always_ff @(posedge clk) begin : p_drain_ptr
    if (!rst_n) begin
      drain_q <= '0;
    end else if (advance) begin
      drain_q <= qptr_add(drain_q, 3'd1, NPTR);
    end
  end

endmodule
