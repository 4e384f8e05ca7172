// wh_fifo_async: asynchronous FIFO between two unrelated clocks, Gray-coded pointers.
//
// Function: 2**ADDR_BITS entries of WIDTH bits in a flop array written in the wr_clk
//   domain and read combinationally in the rd_clk domain. Each side keeps a binary pointer
//   with a wrap bit and a registered Gray copy; only the Gray copy crosses, through
//   wh_sync_2ff, so a sampled pointer is either the old or the new value. The read side
//   reads an entry only after the write pointer that covers it has crossed, so the entry
//   has been stable for at least SYNC_STAGES read cycles.
// Latency: a write reaches rd_valid after SYNC_STAGES to SYNC_STAGES+1 rd_clk cycles; a
//   read frees its entry for the writer after SYNC_STAGES to SYNC_STAGES+1 wr_clk cycles.
// Handshakes: valid/ready on both sides. wr_ready is low when the FIFO is full as seen
//   by the write side; rd_valid is high when it is not empty as seen by the read side.
//   Both are pessimistic by the crossing delay, never optimistic.
// Reset: each side resets its own pointers and synchronizer; the integration asserts
//   both resets together, and each side leaves reset empty.
module wh_fifo_async #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned ADDR_BITS = 3,
  parameter int unsigned SYNC_STAGES = 2
) (
  // Write side
  input  logic             wr_clk,
  input  logic             wr_rst_n,
  input  logic             wr_valid,
  output logic             wr_ready,
  input  logic [WIDTH-1:0] wr_data,
  // Read side
  input  logic             rd_clk,
  input  logic             rd_rst_n,
  output logic             rd_valid,
  input  logic             rd_ready,
  output logic [WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 1) begin : g_check_width
    $fatal(1, "wh_fifo_async: WIDTH must be at least 1");
  end
  if (ADDR_BITS < 1) begin : g_check_addr_bits
    $fatal(1, "wh_fifo_async: ADDR_BITS must be at least 1 (depth of 2 or more)");
  end
  if (SYNC_STAGES < 2) begin : g_check_sync_stages
    $fatal(1, "wh_fifo_async: SYNC_STAGES must be at least 2");
  end

  localparam int unsigned DEPTH = 2 ** ADDR_BITS;
  // Pointer: entry address plus a wrap bit that tells full from empty
  localparam int unsigned PTR_BITS = ADDR_BITS + 1;
  // In Gray code, a pointer one lap ahead differs in its two top bits only
  localparam logic [PTR_BITS-1:0] GRAY_LAP = {2'b11, {(PTR_BITS - 2) {1'b0}}};

  typedef logic [PTR_BITS-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  logic [WIDTH-1:0] mem_q[DEPTH];
  // Write side
  ptr_t wr_bin_q;
  ptr_t wr_bin_d;
  ptr_t wr_gray_q;  // the only write-side signal that crosses to the read side
  ptr_t rd_gray_wr_sync;  // read pointer as seen by the write side
  logic wr_fire;
  // Read side
  ptr_t rd_bin_q;
  ptr_t rd_bin_d;
  ptr_t rd_gray_q;  // the only read-side signal that crosses to the write side
  ptr_t wr_gray_rd_sync;  // write pointer as seen by the read side
  logic rd_fire;

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  assign wr_ready = (wr_gray_q != (rd_gray_wr_sync ^ GRAY_LAP));
  assign wr_fire  = wr_valid && wr_ready;

  always_comb begin : p_wr_ptr
    wr_bin_d = wr_bin_q;
    if (wr_fire) begin
      wr_bin_d = wr_bin_q + 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= bin_to_gray(wr_bin_d);
    end
  end

  // Storage: written in the write domain only
  always_ff @(posedge wr_clk) begin
    if (wr_fire) begin
      mem_q[wr_bin_q[ADDR_BITS-1:0]] <= wr_data;
    end
  end

  wh_sync_2ff #(
      .WIDTH      (PTR_BITS),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_sync_rd_gray (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (rd_gray_wr_sync)
  );

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  assign rd_valid = (rd_gray_q != wr_gray_rd_sync);
  assign rd_fire  = rd_valid && rd_ready;
  // The entry at the read pointer was written before wr_gray_q covered it, and that
  // pointer took SYNC_STAGES read cycles to arrive, so this read path is stable.
  assign rd_data  = mem_q[rd_bin_q[ADDR_BITS-1:0]];

  always_comb begin : p_rd_ptr
    rd_bin_d = rd_bin_q;
    if (rd_fire) begin
      rd_bin_d = rd_bin_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= bin_to_gray(rd_bin_d);
    end
  end

  wh_sync_2ff #(
      .WIDTH      (PTR_BITS),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_sync_wr_gray (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (wr_gray_rd_sync)
  );

endmodule
