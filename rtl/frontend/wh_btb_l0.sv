// wh_btb_l0: level-0 BTB of the BPU, the next lookup address of a block predicted taken.
//
// Function: ENTRIES fully associative entries in flops, each a partial tag of a lookup pc
//   (pc bits 63:1 folded into TAG_BITS, so the start position is part of it; bit 0 of a pc
//   is always zero) and the next pc that BP1
//   predicted for that lookup the last time it was taken. BP0 looks up its registered
//   lookup address; on a hit the BPU looks up the stored next pc in the next cycle
//   instead of the sequential block, so that a taken block costs no bubble when BP1
//   agrees. BP1 writes an entry when it predicts taken to another pc than the one looked
//   up after it (the entry of the same tag, else the round-robin victim) and invalidates
//   the hit entry when it predicts fall-through after a hit. The content is a hint: BP1's
//   prediction always decides.
// Latency: lookup combinational from the registered address; a write takes effect in the
//   next cycle.
// Handshakes: none.
// Reset: valid bits and the victim pointer; tags and targets are not reset.
module wh_btb_l0 #(
  parameter int unsigned ENTRIES = 16,
  // Derived widths, not to be overridden
  localparam int unsigned IDX_BITS = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
  // Clock and synchronous reset
  input  logic                clk,
  input  logic                rst_n,
  // Lookup (BP0, registered lookup address)
  input  logic         [63:1] lookup_pc,
  output logic                hit,
  output wh_core_pkg::vaddr_t hit_next_pc,
  // Update (BP1): write next_pc for pc, or invalidate the entry of pc
  input  logic                upd_write,
  input  logic                upd_inval,
  input  logic         [63:1] upd_pc,
  input  wh_core_pkg::vaddr_t upd_next_pc
);

  import wh_core_pkg::*;

  // Partial tag: pc bits 24:1 (start position and block) XOR the higher bits folded in;
  // an alias costs a BP1 correction, never a result
  localparam int unsigned TAG_BITS = 24;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (ENTRIES < 2 || ENTRIES != (32'd1 << IDX_BITS)) begin : g_check_entries
    $fatal(1, "wh_btb_l0: ENTRIES must be a power of two, at least 2");
  end

  typedef logic [TAG_BITS-1:0] tag_t;

  logic [ENTRIES-1:0] valid_q;
  tag_t tag_q[ENTRIES];
  vaddr_t next_pc_q[ENTRIES];
  logic [IDX_BITS-1:0] victim_q;
  logic [ENTRIES-1:0] lookup_match;
  logic [ENTRIES-1:0] upd_match;
  logic upd_hit;
  logic [IDX_BITS-1:0] upd_idx;
  logic [IDX_BITS-1:0] wr_idx;

  function automatic tag_t tag_of(logic [63:1] pc);
    return pc[TAG_BITS:1] ^ pc[2*TAG_BITS:TAG_BITS+1] ^ TAG_BITS'(pc[63:2*TAG_BITS+1]);
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup: at most one entry holds a tag (writes go to the entry of their tag)
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign lookup_match[e] = valid_q[e] && tag_q[e] == tag_of(lookup_pc);
    assign upd_match[e] = valid_q[e] && tag_q[e] == tag_of(upd_pc);
  end

  assign hit = lookup_match != '0;

  always_comb begin : p_hit_next_pc
    hit_next_pc = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      hit_next_pc |= {$bits(vaddr_t) {lookup_match[e]}} & next_pc_q[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Update: the entry of the same tag, else the victim
  // ---------------------------------------------------------------------------
  assign upd_hit = upd_match != '0;

  always_comb begin : p_upd_idx
    upd_idx = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (upd_match[e]) upd_idx = IDX_BITS'(e);
    end
  end

  assign wr_idx = upd_hit ? upd_idx : victim_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      victim_q <= '0;
    end else if (upd_write) begin
      valid_q[wr_idx] <= 1'b1;
      if (!upd_hit) begin
        victim_q <= victim_q + 1'b1;
      end
    end else if (upd_inval && upd_hit) begin
      valid_q[upd_idx] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (upd_write) begin
      tag_q[wr_idx] <= tag_of(upd_pc);
      next_pc_q[wr_idx] <= upd_next_pc;
    end
  end

endmodule
