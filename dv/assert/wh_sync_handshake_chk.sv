// wh_sync_handshake_chk: assertions for wh_sync_handshake (bound, black-box: cell ports).
//
// Checks: source payload held while the source waits (when SRC_HOLDS_DATA), src_ready low
//   after an accepted value until it is delivered, dst_valid a one-cycle pulse, dst_data
//   changing only with dst_valid and equal to the value accepted at the source, and
//   exactly one delivery per accepted value. A toggle in each domain counts accepted and
//   delivered values; each is compared with the other domain's toggle only when that one
//   has been stable for a whole transfer.
// SRC_HOLDS_DATA: 1 for a valid/ready source; 0 for a source that presents a changing
//   value with src_valid held high (a free-running counter such as mtime) and lets the
//   cell sample it.
// Bind:
//   bind wh_sync_handshake wh_sync_handshake_chk #(
//       .WIDTH(WIDTH), .SYNC_STAGES(SYNC_STAGES), .SRC_HOLDS_DATA(1)) u_chk (
//       .src_clk(src_clk), .src_rst_n(src_rst_n), .src_valid(src_valid),
//       .src_ready(src_ready), .src_data(src_data), .dst_clk(dst_clk),
//       .dst_rst_n(dst_rst_n), .dst_valid(dst_valid), .dst_data(dst_data));
module wh_sync_handshake_chk #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned SYNC_STAGES = 2,
  parameter bit SRC_HOLDS_DATA = 1'b1
) (
  // Source side
  input logic             src_clk,
  input logic             src_rst_n,
  input logic             src_valid,
  input logic             src_ready,
  input logic [WIDTH-1:0] src_data,
  // Destination side
  input logic             dst_clk,
  input logic             dst_rst_n,
  input logic             dst_valid,
  input logic [WIDTH-1:0] dst_data
);

  // Reset guards: the properties start at the first reset seen on each clock
  logic src_chk_en;
  logic dst_chk_en;

  wh_chk_reset_guard u_src_reset_guard (
      .clk   (src_clk),
      .rst_n (src_rst_n),
      .chk_en(src_chk_en)
  );

  wh_chk_reset_guard u_dst_reset_guard (
      .clk   (dst_clk),
      .rst_n (dst_rst_n),
      .chk_en(dst_chk_en)
  );

  // src_ready stays low at least for a request and an acknowledge crossing
  localparam int unsigned BUSY_MIN_CYCLES = SYNC_STAGES;

  logic             src_fire;
  logic             sent_toggle_q;  // flips on each accepted value (source domain)
  logic [WIDTH-1:0] sent_data_q;  // last accepted value (source domain)
  logic             recv_toggle_q;  // flips on each delivery (destination domain)

  assign src_fire = src_valid && src_ready;

  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      sent_toggle_q <= 1'b0;
    end else if (src_fire) begin
      sent_toggle_q <= !sent_toggle_q;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_fire) begin
      sent_data_q <= src_data;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      recv_toggle_q <= 1'b0;
    end else if (dst_valid) begin
      recv_toggle_q <= !recv_toggle_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------
  if (SRC_HOLDS_DATA) begin : g_src_stable
    a_src_stable :
    assert property (@(posedge src_clk) disable iff (!src_chk_en)
        src_valid && !src_ready |=> src_valid && $stable(
        src_data
    ))
    else $error("wh_sync_handshake_chk: source withdrawn or changed while waiting");
  end

  a_src_busy :
  assert property (@(posedge src_clk) disable iff (!src_chk_en)
      src_fire |=> !src_ready [* BUSY_MIN_CYCLES])
  else $error("wh_sync_handshake_chk: src_ready high while a transfer is in flight");

  // When the source may start a transfer, the previous one has been delivered
  a_src_delivered :
  assert property (@(posedge src_clk) disable iff (!src_chk_en || !dst_chk_en)
      src_ready |-> sent_toggle_q == recv_toggle_q)
  else $error("wh_sync_handshake_chk: source ready before the last value was delivered");

  // ---------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------
  a_dst_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_chk_en) dst_valid |=> !dst_valid)
  else $error("wh_sync_handshake_chk: dst_valid longer than one cycle");

  a_dst_hold :
  assert property (@(posedge dst_clk) disable iff (!dst_chk_en) !dst_valid |=> dst_valid || $stable(
      dst_data
  ))
  else $error("wh_sync_handshake_chk: dst_data changed without dst_valid");

  a_dst_data :
  assert property (@(posedge dst_clk) disable iff (!src_chk_en || !dst_chk_en)
      dst_valid |-> dst_data == sent_data_q)
  else $error("wh_sync_handshake_chk: delivered value differs from the accepted one");

  // A delivery answers an accepted value that has not been delivered yet
  a_dst_once :
  assert property (@(posedge dst_clk) disable iff (!src_chk_en || !dst_chk_en)
      dst_valid |-> sent_toggle_q != recv_toggle_q)
  else $error("wh_sync_handshake_chk: delivery without an accepted value");

endmodule
