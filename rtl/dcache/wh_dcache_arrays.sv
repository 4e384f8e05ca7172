// wh_dcache_arrays: data banks and tag arrays of the L1 data cache.
//
// Function: eight word-skewed data banks (word w of way v in bank (w + v) mod 8 at address
//   {set, v}) and two copies of the tag array (one word per set with the tags of all ways):
//   the load copy (read by P3) and the store copy (read by ST0 and the sequencer's R1).
//   Both copies are written together by an install. Ports per user: the load read (P3),
//   the line read (R1) and line write (R2), the doubleword read (store RD) and the
//   doubleword write (store WR or atomic write). The users of one cycle never share a bank
//   (the callers arbitrate, the checker asserts it); the multiplexing still follows the
//   priority line, doubleword write, load read, doubleword read.
// Latency: every read is answered in the next cycle (registered RAM output, held until
//   the bank's next read); the output multiplexers use the selects registered with the
//   read.
// Handshakes: none.
module wh_dcache_arrays #(
  parameter int unsigned WAYS = 8,
  parameter int unsigned SETS = 64,
  parameter int unsigned TAG_BITS = 28,
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = wh_dcache_pkg::BANK_BITS
) (
  input  logic                           clk,
  // Load read (P3): tags of the set and the word of every way
  input  logic                           ld_rd_en,
  input  logic [SET_BITS-1:0]            ld_rd_set,
  input  logic [2:0]                     ld_rd_word,
  output logic [WAYS-1:0][TAG_BITS-1:0]  ld_tags,
  output logic [WAYS-1:0][63:0]          ld_way_word,
  // Store tag copy read (ST0 or R1)
  input  logic                           ts_rd_en,
  input  logic [SET_BITS-1:0]            ts_rd_set,
  output logic [WAYS-1:0][TAG_BITS-1:0]  ts_tags,
  // Tag write of both copies (R2)
  input  logic                           tag_wr_en,
  input  logic [SET_BITS-1:0]            tag_wr_set,
  input  logic [WAYS-1:0][TAG_BITS-1:0]  tag_wr_tags,
  // Line read (R1) and line write (R2)
  input  logic                           ln_rd_en,
  input  logic                           ln_wr_en,
  input  logic [SET_BITS-1:0]            ln_set,
  input  logic [WAY_BITS-1:0]            ln_way,
  input  wh_dcache_pkg::bank_words_t     ln_wr_line,
  output wh_dcache_pkg::bank_words_t     ln_rd_line,
  // Doubleword read (store RD)
  input  logic                           dw_rd_en,
  input  logic [SET_BITS-1:0]            dw_rd_set,
  input  logic [WAY_BITS-1:0]            dw_rd_way,
  input  logic [2:0]                     dw_rd_word,
  output logic [63:0]                    dw_rd_data,
  // Doubleword write (store WR or atomic write)
  input  logic                           dw_wr_en,
  input  logic [SET_BITS-1:0]            dw_wr_set,
  input  logic [WAY_BITS-1:0]            dw_wr_way,
  input  logic [2:0]                     dw_wr_word,
  input  logic [63:0]                    dw_wr_data,
  // Bank use of this cycle (for the checker)
  output logic [wh_dcache_pkg::BANKS-1:0] bank_use_ln,
  output logic [wh_dcache_pkg::BANKS-1:0] bank_use_dww,
  output logic [wh_dcache_pkg::BANKS-1:0] bank_use_ld,
  output logic [wh_dcache_pkg::BANKS-1:0] bank_use_dwr
);

  import wh_dcache_pkg::*;

  localparam int unsigned BANK_DEPTH = SETS * WAYS;
  localparam int unsigned BANK_ADDR_BITS = $clog2(BANK_DEPTH);
  localparam int unsigned WAY_ADDR_BITS = $clog2(WAYS);

  if (WAYS < 2 || WAYS > BANKS || (WAYS & (WAYS - 1)) != 0) begin : g_check_ways
    $fatal(1, "wh_dcache_arrays: WAYS must be a power of two from 2 to 8");
  end

  logic [BANKS-1:0][BANK_BITS-1:0] ld_way;  // way whose word bank b holds for the load
  logic [BANKS-1:0] bank_req;
  logic [BANKS-1:0] bank_we;
  logic [BANKS-1:0][BANK_ADDR_BITS-1:0] bank_addr;
  bank_words_t bank_wdata;
  bank_words_t bank_rdata;
  bank_words_t ln_wr_banks;
  logic [2:0] ld_word_q;
  logic [WAY_BITS-1:0] ln_way_q;
  logic [BANK_BITS-1:0] dw_bank_q;
  logic [BANK_BITS-1:0] dw_rd_bank;
  logic [BANK_BITS-1:0] dw_wr_bank;
  typedef logic [WAYS-1:0][TAG_BITS-1:0] tag_set_t;
  typedef logic [WAYS*TAG_BITS-1:0] tag_word_t;
  logic [WAYS*TAG_BITS-1:0] tl_rdata;
  logic [WAYS*TAG_BITS-1:0] ts_rdata;
  logic [WAYS*TAG_BITS-1:0] tag_wdata;

  assign ln_wr_banks = line_to_banks(ln_wr_line, ln_way);
  assign dw_rd_bank = bank_of(dw_rd_word, dw_rd_way);
  assign dw_wr_bank = bank_of(dw_wr_word, dw_wr_way);

  // ---------------------------------------------------------------------------
  // Bank ports: users and multiplexers
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < BANKS; b++) begin : g_use
    localparam logic [BANK_BITS-1:0] B = BANK_BITS'(unsigned'(b));
    assign ld_way[b] = B - ld_rd_word;
    assign bank_use_ln[b] = ln_rd_en || ln_wr_en;
    assign bank_use_dww[b] = dw_wr_en && (dw_wr_bank == B);
    assign bank_use_ld[b] = ld_rd_en && (32'(ld_way[b]) < WAYS);
    assign bank_use_dwr[b] = dw_rd_en && (dw_rd_bank == B);
  end

  always_comb begin : p_bank_mux
    for (int unsigned b = 0; b < BANKS; b++) begin
      bank_req[b] = bank_use_ln[b] || bank_use_dww[b] || bank_use_ld[b] || bank_use_dwr[b];
      bank_we[b] = 1'b0;
      bank_wdata[b] = ln_wr_banks[b];
      if (bank_use_ln[b]) begin
        bank_we[b] = ln_wr_en;
        bank_addr[b] = {ln_set, ln_way[WAY_ADDR_BITS-1:0]};
      end else if (bank_use_dww[b]) begin
        bank_we[b] = 1'b1;
        bank_wdata[b] = dw_wr_data;
        bank_addr[b] = {dw_wr_set, dw_wr_way[WAY_ADDR_BITS-1:0]};
      end else if (bank_use_ld[b]) begin
        bank_addr[b] = {ld_rd_set, ld_way[b][WAY_ADDR_BITS-1:0]};
      end else begin
        bank_addr[b] = {dw_rd_set, dw_rd_way[WAY_ADDR_BITS-1:0]};
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wh_ram_1p #(
        .WIDTH(64),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk  (clk),
        .req  (bank_req[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Tag arrays: load copy and store copy
  // ---------------------------------------------------------------------------
  wh_ram_1p #(
      .WIDTH(WAYS * TAG_BITS),
      .DEPTH(SETS)
  ) u_tags_ld (
      .clk  (clk),
      .req  (ld_rd_en || tag_wr_en),
      .we   (tag_wr_en),
      .addr (tag_wr_en ? tag_wr_set : ld_rd_set),
      .wdata(tag_wdata),
      .rdata(tl_rdata)
  );

  wh_ram_1p #(
      .WIDTH(WAYS * TAG_BITS),
      .DEPTH(SETS)
  ) u_tags_st (
      .clk  (clk),
      .req  (ts_rd_en || tag_wr_en),
      .we   (tag_wr_en),
      .addr (tag_wr_en ? tag_wr_set : ts_rd_set),
      .wdata(tag_wdata),
      .rdata(ts_rdata)
  );

  assign tag_wdata = tag_word_t'(tag_wr_tags);
  assign ld_tags = tag_set_t'(tl_rdata);
  assign ts_tags = tag_set_t'(ts_rdata);

  // ---------------------------------------------------------------------------
  // Read data: rotation back to ways and words with the selects of the read cycle
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (ld_rd_en) begin
      ld_word_q <= ld_rd_word;
    end
    if (ln_rd_en) begin
      ln_way_q <= ln_way;
    end
    if (dw_rd_en) begin
      dw_bank_q <= dw_rd_bank;
    end
  end

  for (genvar v = 0; v < WAYS; v++) begin : g_ld_way
    localparam logic [BANK_BITS-1:0] V = BANK_BITS'(unsigned'(v));
    logic [BANK_BITS-1:0] b;
    assign b = ld_word_q + V;
    assign ld_way_word[v] = bank_rdata[b];
  end

  assign ln_rd_line = banks_to_line(bank_rdata, ln_way_q);
  assign dw_rd_data = bank_rdata[dw_bank_q];

endmodule
