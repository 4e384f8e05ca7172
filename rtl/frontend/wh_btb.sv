// wh_btb: set-associative branch target buffer of the BPU.
//
// Function: WAYS ways of SETS sets; each way is a wh_ram_1p of btb_entry_t (partial tag,
//   position, length, CFI type, target). Valid bits and a per-set round-robin victim
//   pointer are flops. A lookup reads all ways of a set. A write stores one entry into an
//   explicit way, or (alloc) into the lowest invalid way of the set, else the way of the
//   round-robin pointer, which then advances. inv clears one way's valid bit; a write to
//   the same way in the same cycle wins.
// Latency: a lookup in cycle c (rd_en) gives rd_valid and rd_entry in c+1; a write or an
//   invalidation takes effect for lookups from c+1 on.
// Handshakes: none. A lookup and a write are never in the same cycle (one-port RAMs); the
//   BPU gives the cycle to one of them.
module wh_btb #(
  parameter int unsigned WAYS = 4,
  parameter int unsigned SETS = 128,
  // Derived widths, not to be overridden
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = (WAYS > 1) ? $clog2(WAYS) : 1
) (
  // Clock and synchronous reset
  input  logic                                     clk,
  input  logic                                     rst_n,
  // Lookup (BP0) and result (BP1)
  input  logic                                     rd_en,
  input  logic                      [SET_BITS-1:0] rd_set,
  output logic                      [    WAYS-1:0] rd_valid,
  output wh_frontend_pkg::btb_entry_t              rd_entry [WAYS],
  // Write of one entry
  input  logic                                     wr_en,
  input  logic                                     wr_alloc,
  input  logic                      [SET_BITS-1:0] wr_set,
  input  logic                      [WAY_BITS-1:0] wr_way,
  input  wh_frontend_pkg::btb_entry_t              wr_entry,
  // Invalidation of one way
  input  logic                                     inv_en,
  input  logic                      [SET_BITS-1:0] inv_set,
  input  logic                      [WAY_BITS-1:0] inv_way
);

  import wh_frontend_pkg::*;

  localparam int unsigned ENTRY_BITS = $bits(btb_entry_t);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WAYS < 1 || WAYS > MAX_BTB_WAYS || WAYS != (32'd1 << $clog2(WAYS))) begin : g_check_ways
    $fatal(1, "wh_btb: WAYS must be 1, 2 or 4");
  end
  if (SETS < 2 || SETS != (32'd1 << SET_BITS) || SET_BITS > 8) begin : g_check_sets
    $fatal(1, "wh_btb: SETS must be a power of two from 2 to 256");
  end

  logic [WAYS-1:0] valid_q[SETS];
  logic [WAY_BITS-1:0] rr_q[SETS];
  logic [WAYS-1:0] rd_valid_q;
  logic [WAYS-1:0] set_valid;
  logic [WAYS-1:0] invalid_ways;
  logic any_invalid;
  logic [WAY_BITS-1:0] invalid_way;
  logic [WAY_BITS-1:0] write_way;

  // ---------------------------------------------------------------------------
  // Victim of an allocation
  // ---------------------------------------------------------------------------
  assign set_valid = valid_q[wr_set];
  assign invalid_ways = ~set_valid;

  // Lowest invalid way
  always_comb begin : p_invalid_way
    invalid_way = '0;
    for (int unsigned w = WAYS; w > 0; w--) begin
      if (invalid_ways[w-1]) invalid_way = WAY_BITS'(w - 1);
    end
  end
  assign any_invalid = invalid_ways != '0;

  assign write_way = !wr_alloc ? wr_way : (any_invalid ? invalid_way : rr_q[wr_set]);

  // ---------------------------------------------------------------------------
  // Entry arrays
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic wr_this;
    logic [ENTRY_BITS-1:0] rdata;
    assign wr_this = wr_en && (write_way == WAY_BITS'(unsigned'(w)));
    assign rd_entry[w] = btb_entry_t'(rdata);
    wh_ram_1p #(
        .WIDTH(ENTRY_BITS),
        .DEPTH(SETS)
    ) u_ram (
        .clk  (clk),
        .req  (rd_en || wr_this),
        .we   (wr_this),
        .addr (wr_this ? wr_set : rd_set),
        .wdata(wr_entry),
        .rdata(rdata)
    );
  end

  assign rd_valid = rd_valid_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        valid_q[s] <= '0;
        rr_q[s] <= '0;
      end
      rd_valid_q <= '0;
    end else begin
      if (inv_en && !(wr_en && inv_set == wr_set && inv_way == write_way)) begin
        valid_q[inv_set][inv_way] <= 1'b0;
      end
      if (wr_en) begin
        valid_q[wr_set][write_way] <= 1'b1;
      end
      if (wr_en && wr_alloc && !any_invalid) begin
        rr_q[wr_set] <= (32'(rr_q[wr_set]) == WAYS - 1) ? '0 : rr_q[wr_set] + 1'b1;
      end
      if (rd_en) begin
        rd_valid_q <= valid_q[rd_set];
      end
    end
  end

endmodule
