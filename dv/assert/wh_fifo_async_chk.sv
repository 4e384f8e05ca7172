// wh_fifo_async_chk: assertions for wh_fifo_async (bound; cell ports plus the two
// registered Gray pointers, passed in as ports).
//
// Checks: write payload held while the write waits (sender side), read payload held while
//   the read waits, each Gray pointer changing at most one bit a cycle of its clock, no
//   write into a full FIFO (write pointer never more than the depth ahead of the read
//   pointer) and no read from an empty one (rd_valid only when the pointers differ), and
//   wr_ready / rd_valid raised within SYNC_STAGES+1 cycles once space / data exist. The
//   pointer comparisons sample the other domain's registered Gray pointer, which is
//   always a valid pointer value because it changes one bit at a time. Data order: a
//   model keeps each beat by write sequence number (modulo twice the depth), and a read
//   returns the beat of the read sequence number (dv/formal checks one tracked beat).
// Bind:
//   bind wh_fifo_async wh_fifo_async_chk #(
//       .WIDTH(WIDTH), .ADDR_BITS(ADDR_BITS), .SYNC_STAGES(SYNC_STAGES)) u_chk (
//       .wr_clk(wr_clk), .wr_rst_n(wr_rst_n), .wr_valid(wr_valid), .wr_ready(wr_ready),
//       .wr_data(wr_data), .rd_clk(rd_clk), .rd_rst_n(rd_rst_n), .rd_valid(rd_valid),
//       .rd_ready(rd_ready), .rd_data(rd_data), .wr_gray(wr_gray_q),
//       .rd_gray(rd_gray_q));
module wh_fifo_async_chk #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned ADDR_BITS = 3,
  parameter int unsigned SYNC_STAGES = 2,
  localparam int unsigned PTR_BITS = ADDR_BITS + 1
) (
  // Write side
  input logic                wr_clk,
  input logic                wr_rst_n,
  input logic                wr_valid,
  input logic                wr_ready,
  input logic [   WIDTH-1:0] wr_data,
  // Read side
  input logic                rd_clk,
  input logic                rd_rst_n,
  input logic                rd_valid,
  input logic                rd_ready,
  input logic [   WIDTH-1:0] rd_data,
  // Registered Gray pointers of the cell
  input logic [PTR_BITS-1:0] wr_gray,
  input logic [PTR_BITS-1:0] rd_gray
);

  // Reset guards: the properties start at the first reset seen on each clock
  logic wr_chk_en;
  logic rd_chk_en;

  wh_chk_reset_guard u_wr_reset_guard (
      .clk   (wr_clk),
      .rst_n (wr_rst_n),
      .chk_en(wr_chk_en)
  );

  wh_chk_reset_guard u_rd_reset_guard (
      .clk   (rd_clk),
      .rst_n (rd_rst_n),
      .chk_en(rd_chk_en)
  );

  localparam logic [PTR_BITS-1:0] DEPTH = PTR_BITS'(2 ** ADDR_BITS);

  function automatic logic [PTR_BITS-1:0] gray_to_bin(logic [PTR_BITS-1:0] gray);
    logic [PTR_BITS-1:0] bin;
    bin[PTR_BITS-1] = gray[PTR_BITS-1];
    for (int i = int'(PTR_BITS) - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [PTR_BITS-1:0] fill;  // entries written and not yet read, modulo 2*DEPTH
  logic pointers_equal;

  assign fill = gray_to_bin(wr_gray) - gray_to_bin(rd_gray);
  assign pointers_equal = (wr_gray == rd_gray);

  // Crossing delay of a pointer, in cycles of the receiving clock, with one cycle of
  // sampling uncertainty
  localparam int unsigned CROSS_CYCLES = SYNC_STAGES + 1;

  // ---------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------
  a_wr_stable :
  assert property (@(posedge wr_clk) disable iff (!wr_chk_en)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ))
  else $error("wh_fifo_async_chk: write withdrawn or changed while waiting");

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_chk_en) $onehot0(wr_gray ^ $past(wr_gray)))
  else $error("wh_fifo_async_chk: write Gray pointer changed more than one bit");

  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_chk_en || !rd_chk_en) fill <= DEPTH)
  else $error("wh_fifo_async_chk: write pointer more than the depth ahead (overflow)");

  a_full_not_ready :
  assert property (@(posedge wr_clk) disable iff (!wr_chk_en || !rd_chk_en)
      fill == DEPTH |-> !wr_ready)
  else $error("wh_fifo_async_chk: wr_ready high while full");

  // A freed entry becomes writable once the read pointer has crossed
  a_wr_ready_live :
  assert property (@(posedge wr_clk) disable iff (!wr_chk_en || !rd_chk_en)
      fill < DEPTH |-> ##[0:CROSS_CYCLES] wr_ready)
  else $error("wh_fifo_async_chk: wr_ready not restored after the crossing delay");

  // ---------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------
  a_rd_stable :
  assert property (@(posedge rd_clk) disable iff (!rd_chk_en)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else $error("wh_fifo_async_chk: read payload changed while waiting");

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_chk_en) $onehot0(rd_gray ^ $past(rd_gray)))
  else $error("wh_fifo_async_chk: read Gray pointer changed more than one bit");

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!wr_chk_en || !rd_chk_en)
      rd_valid |-> !pointers_equal)
  else $error("wh_fifo_async_chk: rd_valid while empty (underflow)");

  // ---------------------------------------------------------------------------
  // Data order: beats by sequence number
  // ---------------------------------------------------------------------------
  logic [PTR_BITS-1:0] wr_seq_q;  // writes since reset, modulo 2*DEPTH
  logic [PTR_BITS-1:0] rd_seq_q;  // reads since reset, modulo 2*DEPTH
  logic [   WIDTH-1:0] model_q   [2 * 2 ** ADDR_BITS];

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_seq_q <= '0;
    end else if (wr_valid && wr_ready) begin
      wr_seq_q <= wr_seq_q + 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      model_q[wr_seq_q] <= wr_data;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_seq_q <= '0;
    end else if (rd_valid && rd_ready) begin
      rd_seq_q <= rd_seq_q + 1'b1;
    end
  end

  a_data_order :
  assert property (@(posedge rd_clk) disable iff (!wr_chk_en || !rd_chk_en)
      rd_valid |-> rd_data == model_q[rd_seq_q])
  else $error("wh_fifo_async_chk: read beat out of order or with wrong data");

  // A written entry becomes readable once the write pointer has crossed
  a_rd_valid_live :
  assert property (@(posedge rd_clk) disable iff (!wr_chk_en || !rd_chk_en)
      !pointers_equal |-> ##[0:CROSS_CYCLES] rd_valid)
  else $error("wh_fifo_async_chk: rd_valid not raised after the crossing delay");

endmodule
