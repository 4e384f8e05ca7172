// wh_axi_async_bridge_chk: assertions for wh_axi_async_bridge (bound; the system-side AXI
// port and the W FIFO's read valid).
//
// Checks (integration chapter, "Bursts and sizes": a W beat of a transaction is presented
//   only once its AW has been presented, AWVALID high or already accepted; W never waits
//   for AWREADY): W bursts are in AW order, so the beat on the W channel belongs to burst
//   w_done + 1, w_done the bursts whose last beat was transferred since the system reset;
//   that burst's AW has been presented when more AWs than w_done were accepted, or when
//   exactly w_done were and the next one is valid now. a_w_after_aw: WVALID only then.
//   a_w_not_held: a beat at the W FIFO head whose AW has been presented is offered.
//   The counts are of handshakes at the port (32 bits: no run comes near a wrap).
// Bind: the bind statement at the end of this file binds the checker into every
//   wh_axi_async_bridge; a bench compiles this file and adds no bind of its own.
module wh_axi_async_bridge_chk (
  input logic sys_clk,
  input logic sys_rst_n,
  // System-side AXI port: the write address and data handshakes
  input logic sys_aw_valid,
  input logic sys_aw_ready,
  input logic sys_w_valid,
  input logic sys_w_ready,
  input logic sys_w_last,
  // A beat at the head of the W FIFO
  input logic w_fifo_valid
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic sys_chk_en;

  wh_chk_reset_guard u_sys_reset_guard (
      .clk   (sys_clk),
      .rst_n (sys_rst_n),
      .chk_en(sys_chk_en)
  );

  localparam int unsigned COUNT_BITS = 32;

  logic [COUNT_BITS-1:0] aw_taken_q;  // AW handshakes since the reset
  logic [COUNT_BITS-1:0] w_done_q;  // W bursts complete (last beat transferred)
  logic w_burst_aw_presented;

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      aw_taken_q <= '0;
      w_done_q <= '0;
    end else begin
      if (sys_aw_valid && sys_aw_ready) aw_taken_q <= aw_taken_q + 1'b1;
      if (sys_w_valid && sys_w_ready && sys_w_last) w_done_q <= w_done_q + 1'b1;
    end
  end

  // The AW of burst w_done_q + 1 has been presented: accepted, or valid now
  assign w_burst_aw_presented = (aw_taken_q > w_done_q) ||
      ((aw_taken_q == w_done_q) && sys_aw_valid);

  a_w_after_aw :
  assert property (@(posedge sys_clk) disable iff (!sys_chk_en)
      sys_w_valid |-> w_burst_aw_presented)
  else
    $error(
        "wh_axi_async_bridge_chk: W beat of burst %0d presented before its AW (%0d AWs taken)",
        w_done_q + 1'b1,
        aw_taken_q
    );

  a_w_not_held :
  assert property (@(posedge sys_clk) disable iff (!sys_chk_en)
      w_fifo_valid && w_burst_aw_presented |-> sys_w_valid)
  else $error("wh_axi_async_bridge_chk: W beat held back although its AW has been presented");

endmodule

bind wh_axi_async_bridge wh_axi_async_bridge_chk u_bridge_chk (
    .sys_clk     (sys_clk),
    .sys_rst_n   (sys_rst_n),
    .sys_aw_valid(sys.aw_valid),
    .sys_aw_ready(sys.aw_ready),
    .sys_w_valid (sys.w_valid),
    .sys_w_ready (sys.w_ready),
    .sys_w_last  (sys.w_last),
    .w_fifo_valid(w_sys_fifo_valid)
);
