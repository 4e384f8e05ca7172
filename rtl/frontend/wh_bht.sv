// wh_bht: direction counters of the BPU (2-bit saturating, a row of eight per block).
//
// Function: ROWS rows of bht_row_t in one wh_ram_1r1w (no write mask). A lookup reads a
//   row for BP1. A training update is a read-modify-write: T2 reads the row through the
//   same read port, T3 moves counter pos one step towards the outcome and writes the row.
//   When T2 read the row that the previous T3 wrote (the RAM returns old content for a
//   read of the address written in the same cycle), T3 starts from that write instead.
// Latency: lookup in c, rd_row_data in c+1. Update: read in c (train_en), write in c+1.
// Handshakes: none. The BPU never asks for a lookup and an update in the same cycle.
// Reset: only the T3 and forwarding valid bits; the counters start undefined (a hint).
module wh_bht #(
  parameter int unsigned ROWS = 512,
  // Derived widths, not to be overridden
  localparam int unsigned ROW_BITS = $clog2(ROWS)
) (
  // Clock and synchronous reset
  input  logic                                   clk,
  input  logic                                   rst_n,
  // Lookup (BP0) and the row read (BP1)
  input  logic                                   lookup_en,
  input  logic                    [ROW_BITS-1:0] lookup_row,
  output wh_frontend_pkg::bht_row_t              rd_row_data,
  // Training update (T2)
  input  logic                                   train_en,
  input  logic                    [ROW_BITS-1:0] train_row,
  input  wh_frontend_pkg::pos_t                  train_pos,
  input  logic                                   train_taken
);

  import wh_frontend_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (ROWS < 2 || ROWS != (32'd1 << ROW_BITS)) begin : g_check_rows
    $fatal(1, "wh_bht: ROWS must be a power of two of at least 2");
  end

  logic t3_valid_q;
  logic [ROW_BITS-1:0] t3_row_q;
  pos_t t3_pos_q;
  logic t3_taken_q;
  logic last_valid_q;
  logic [ROW_BITS-1:0] last_row_q;
  bht_row_t last_data_q;
  bht_row_t ram_rdata;
  logic [$bits(bht_row_t)-1:0] ram_rdata_bits;
  bht_row_t t3_base;
  bht_row_t t3_new;

  wh_ram_1r1w #(
      .WIDTH($bits(bht_row_t)),
      .DEPTH(ROWS)
  ) u_ram (
      .clk    (clk),
      .rd_en  (lookup_en || train_en),
      .rd_addr(train_en ? train_row : lookup_row),
      .rd_data(ram_rdata_bits),
      .wr_en  (t3_valid_q),
      .wr_addr(t3_row_q),
      .wr_data($bits(bht_row_t)'(t3_new))
  );

  assign ram_rdata = bht_row_t'(ram_rdata_bits);

  assign rd_row_data = ram_rdata;

  // ---------------------------------------------------------------------------
  // T3: modify the row and write it back
  // ---------------------------------------------------------------------------
  always_comb begin : p_t3_modify
    t3_base = (last_valid_q && last_row_q == t3_row_q) ? last_data_q : ram_rdata;
    t3_new = t3_base;
    t3_new[t3_pos_q] = ctr_step(t3_base[t3_pos_q], t3_taken_q);
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t3_valid_q   <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      t3_valid_q   <= train_en;
      last_valid_q <= t3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (train_en) begin
      t3_row_q   <= train_row;
      t3_pos_q   <= train_pos;
      t3_taken_q <= train_taken;
    end
    if (t3_valid_q) begin
      last_row_q  <= t3_row_q;
      last_data_q <= t3_new;
    end
  end

endmodule
