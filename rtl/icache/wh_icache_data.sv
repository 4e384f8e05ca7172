// wh_icache_data: data arrays of the L1 instruction cache, four word-skewed banks.
//
// Function: bank b, word {set, way} holds fetch block (b - way) mod 4 of that way's line,
//   so that one read gives fetch block j of every way (bank b reads way (b - j) mod 4)
//   and one write stores a whole line of one way (every bank gets one block). Each bank
//   is a wh_ram_1p of 128 bits; banks whose way does not exist stay idle on a read.
// Latency: a read in cycle c (rd_en) gives way_data in c+1 (registered RAM read); the
//   bank-to-way rotation uses the block number registered with the read.
// Handshakes: none. A read and a write never happen in the same cycle (the cache blocks
//   requests in a write cycle); the checker asserts it.
module wh_icache_data #(
  parameter int unsigned WAYS = 4,
  parameter int unsigned SETS = 128,
  // Derived widths, not to be overridden
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = $clog2(WAYS)
) (
  // Clock
  input  logic                                      clk,
  // Read (IF0) of fetch block rd_blk of all ways
  input  logic                                      rd_en,
  input  logic                 [      SET_BITS-1:0] rd_set,
  input  logic                 [wh_icache_pkg::BANK_BITS-1:0] rd_blk,
  // Read data (IF1), one fetch block per way
  output wh_core_pkg::fetch_block_t                 way_data[WAYS],
  // Line write of one way
  input  logic                                      wr_en,
  input  logic                 [      SET_BITS-1:0] wr_set,
  input  logic                 [      WAY_BITS-1:0] wr_way,
  input  wh_core_pkg::line_data_t                   wr_line
);

  import wh_core_pkg::*;
  import wh_icache_pkg::*;

  localparam int unsigned ROWS = SETS * WAYS;
  localparam int unsigned ROW_BITS = SET_BITS + WAY_BITS;
  localparam int unsigned BLOCK_BITS = 8 * FETCH_BYTES;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WAYS != 2 && WAYS != 4) begin : g_check_ways
    $fatal(1, "wh_icache_data: WAYS must be 2 or 4");
  end
  if (SETS < 2 || SETS != (32'd1 << SET_BITS)) begin : g_check_sets
    $fatal(1, "wh_icache_data: SETS must be a power of two of at least 2");
  end

  logic [BANK_BITS-1:0] rd_blk_q;
  fetch_block_t bank_rdata[BANKS];
  fetch_block_t line_block[BANKS];
  logic [BANK_BITS-1:0] wr_way_ext;

  for (genvar j = 0; j < BANKS; j++) begin : g_line_block
    assign line_block[j] = wr_line[BLOCK_BITS*j+:BLOCK_BITS];
  end

  always_comb begin : p_wr_way_ext
    wr_way_ext = '0;
    wr_way_ext[WAY_BITS-1:0] = wr_way;
  end

  // Block number of the last read, for the bank-to-way rotation in IF1
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_blk_q <= rd_blk;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [BANK_BITS-1:0] rd_way_full;  // way whose block rd_blk sits in this bank
    logic [BANK_BITS-1:0] wr_blk;  // block of the written line that goes to this bank
    logic rd_this;
    logic bank_req;
    logic [ROW_BITS-1:0] bank_addr;
    fetch_block_t bank_wdata;

    assign rd_way_full = BANK_BITS'(unsigned'(b)) - rd_blk;
    assign wr_blk = BANK_BITS'(unsigned'(b)) - wr_way_ext;
    assign rd_this = rd_en && (int'({1'b0, rd_way_full}) < int'(WAYS));
    assign bank_req = rd_this || wr_en;
    assign bank_addr = wr_en ? {wr_set, wr_way} : {rd_set, rd_way_full[WAY_BITS-1:0]};
    assign bank_wdata = line_block[wr_blk];

    wh_ram_1p #(
        .WIDTH(BLOCK_BITS),
        .DEPTH(ROWS)
    ) u_bank (
        .clk  (clk),
        .req  (bank_req),
        .we   (wr_en),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(bank_rdata[b])
    );
  end

  // Way w's copy of the block read comes from bank (blk + w) mod 4
  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic [BANK_BITS-1:0] src_bank;
    assign src_bank = rd_blk_q + BANK_BITS'(unsigned'(w));
    assign way_data[w] = bank_rdata[src_bank];
  end

endmodule
