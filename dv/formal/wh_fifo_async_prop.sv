// wh_fifo_async_prop: formal properties of wh_fifo_async (SymbiYosys, wh_fifo_async.sby,
// multi-clock: wr_clk and rd_clk are free inputs that rise at any steps, so every ratio
// and phase of the two clocks is covered, including edges in the same step).
//
// Both resets are held from the start until each side has seen a clock edge, then
// released for good (no reset under traffic, see README.rst). Inputs are free: the writer
// need not hold a waiting write. Each property is one clocked expression on the clock of
// its domain, with registers instead of $past; the same property is a concurrent
// assertion of wh_fifo_async_chk, under the same name:
//   write domain: a_wr_gray_one_bit (the write Gray pointer changes at most one bit a
//     cycle), a_no_overflow (the write pointer is never more than the depth ahead of the
//     read pointer), a_full_not_ready (no wr_ready while full), a_wr_ready_live (wr_ready
//     within SYNC_STAGES+1 cycles once an entry is free)
//   read domain: a_rd_stable (a waiting read keeps rd_valid and rd_data),
//     a_rd_gray_one_bit, a_no_underflow (rd_valid only when the pointers differ),
//     a_rd_valid_live (rd_valid within SYNC_STAGES+1 cycles once an entry is written),
//     a_data_order (a tracked beat is read with its data, after exactly the beats written
//     before it)
// The Gray pointers are the cell's wr_gray_q and rd_gray_q, as the checker's bind passes
// them. The tracked beat is chosen by the free input track, so it covers every beat.
module wh_fifo_async_prop #(
  parameter int unsigned WIDTH = 2,
  parameter int unsigned ADDR_BITS = 2,
  parameter int unsigned SYNC_STAGES = 2
) (
  // Write side, free inputs
  input logic             wr_clk,
  input logic             wr_valid,
  input logic [WIDTH-1:0] wr_data,
  // Track the beat written in this write cycle
  input logic             track,
  // Read side, free inputs
  input logic             rd_clk,
  input logic             rd_ready
);

  localparam int unsigned PTR_BITS = ADDR_BITS + 1;
  localparam logic [PTR_BITS-1:0] DEPTH = PTR_BITS'(2 ** ADDR_BITS);
  localparam int unsigned CROSS_CYCLES = SYNC_STAGES + 1;
  localparam int unsigned STALL_BITS = $clog2(CROSS_CYCLES + 1);

  typedef logic [PTR_BITS-1:0] ptr_t;

  function automatic ptr_t gray_to_bin(ptr_t gray);
    ptr_t bin;
    bin[PTR_BITS-1] = gray[PTR_BITS-1];
    for (int i = int'(PTR_BITS) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic             wr_ready;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic             rst_n;
  // Each side has seen a clock edge in reset. The formal harness needs these initial
  // values to hold reset until then.
  /* verilator lint_off PROCASSINIT */
  logic             wr_seen_q = 1'b0;
  logic             rd_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge wr_clk) begin
    wr_seen_q <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_seen_q <= 1'b1;
  end

  assign rst_n = wr_seen_q && rd_seen_q;

  wh_fifo_async #(
      .WIDTH      (WIDTH),
      .ADDR_BITS  (ADDR_BITS),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data)
  );

  ptr_t wr_gray;
  ptr_t rd_gray;
  ptr_t fill;  // entries written and not yet read, modulo 2*DEPTH
  logic pointers_equal;
  logic wr_fire;
  logic rd_fire;

  assign wr_gray        = u_dut.wr_gray_q;
  assign rd_gray        = u_dut.rd_gray_q;
  assign fill           = gray_to_bin(wr_gray) - gray_to_bin(rd_gray);
  assign pointers_equal = (wr_gray == rd_gray);
  assign wr_fire        = wr_valid && wr_ready;
  assign rd_fire        = rd_valid && rd_ready;

  // ---------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------
  logic                  wr_past_q;  // reset was released at the previous write edge
  ptr_t                  wr_gray_q;
  logic [STALL_BITS-1:0] wr_stall_q;  // write cycles with a free entry and no wr_ready
  logic                  wr_stall;

  assign wr_stall = (fill < DEPTH) && !wr_ready;

  always_ff @(posedge wr_clk) begin
    wr_past_q <= rst_n;
    wr_gray_q <= wr_gray;
    if (!rst_n || !wr_stall) begin
      wr_stall_q <= '0;
    end else if (wr_stall_q < STALL_BITS'(CROSS_CYCLES)) begin
      wr_stall_q <= wr_stall_q + 1'b1;
    end
  end

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk)
      !rst_n || !wr_past_q || ((wr_gray ^ wr_gray_q) & ((wr_gray ^ wr_gray_q) - 1'b1)) == '0);

  a_no_overflow :
  assert property (@(posedge wr_clk) !rst_n || fill <= DEPTH);

  a_full_not_ready :
  assert property (@(posedge wr_clk) !rst_n || fill != DEPTH || !wr_ready);

  // Fails on the (CROSS_CYCLES+1)-th write cycle in a row with a free entry and no
  // wr_ready: the checker's fill < DEPTH |-> ##[0:CROSS_CYCLES] wr_ready
  a_wr_ready_live :
  assert property (@(posedge wr_clk) !rst_n || !wr_stall || wr_stall_q < STALL_BITS'(CROSS_CYCLES));

  // ---------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------
  logic                  rd_past_q;  // reset was released at the previous read edge
  ptr_t                  rd_gray_q;
  logic                  rd_wait_q;  // a read waited at the previous read edge
  logic [     WIDTH-1:0] rd_data_q;
  logic [STALL_BITS-1:0] rd_stall_q;  // read cycles with an entry written and no rd_valid
  logic                  rd_stall;

  assign rd_stall = !pointers_equal && !rd_valid;

  always_ff @(posedge rd_clk) begin
    rd_past_q <= rst_n;
    rd_gray_q <= rd_gray;
    rd_wait_q <= rd_valid && !rd_ready;
    rd_data_q <= rd_data;
    if (!rst_n || !rd_stall) begin
      rd_stall_q <= '0;
    end else if (rd_stall_q < STALL_BITS'(CROSS_CYCLES)) begin
      rd_stall_q <= rd_stall_q + 1'b1;
    end
  end

  a_rd_stable :
  assert property (@(posedge rd_clk)
      !rst_n || !rd_past_q || !rd_wait_q || (rd_valid && rd_data == rd_data_q));

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk)
      !rst_n || !rd_past_q || ((rd_gray ^ rd_gray_q) & ((rd_gray ^ rd_gray_q) - 1'b1)) == '0);

  a_no_underflow :
  assert property (@(posedge rd_clk) !rst_n || !rd_valid || !pointers_equal);

  a_rd_valid_live :
  assert property (@(posedge rd_clk) !rst_n || !rd_stall || rd_stall_q < STALL_BITS'(CROSS_CYCLES));

  // ---------------------------------------------------------------------------
  // Tracked beat: its write sequence number (modulo 2*DEPTH, enough while at most DEPTH
  // beats are held) is compared with the count of reads
  // ---------------------------------------------------------------------------
  ptr_t             wr_count_q;  // writes since reset
  ptr_t             rd_count_q;  // reads since reset
  logic             tracking_q;  // set in the write domain, once
  ptr_t             track_seq_q;
  logic [WIDTH-1:0] track_data_q;
  logic             track_read_q;  // the tracked beat has been read

  always_ff @(posedge wr_clk) begin
    if (!rst_n) begin
      wr_count_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      if (wr_fire) begin
        wr_count_q <= wr_count_q + 1'b1;
      end
      if (wr_fire && track && !tracking_q) begin
        tracking_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_fire && track && !tracking_q) begin
      track_seq_q  <= wr_count_q;
      track_data_q <= wr_data;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rst_n) begin
      rd_count_q   <= '0;
      track_read_q <= 1'b0;
    end else if (rd_fire) begin
      rd_count_q <= rd_count_q + 1'b1;
      if (tracking_q && rd_count_q == track_seq_q) begin
        track_read_q <= 1'b1;
      end
    end
  end

  a_data_order :
  assert property (@(posedge rd_clk)
      !rst_n || !tracking_q || track_read_q || rd_count_q != track_seq_q || !rd_valid ||
      rd_data == track_data_q);

endmodule
