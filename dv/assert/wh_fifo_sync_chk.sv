// wh_fifo_sync_chk: assertions for wh_fifo_sync (bound, black-box: cell ports only).
//
// Checks: push payload held while the push waits (the sender's side of valid/ready), pop
//   payload held while the pop waits, push_ready low exactly when full, pop_valid high
//   exactly when not empty (no push when full, no pop when empty), count within DEPTH,
//   count following the accepted pushes and pops, empty after flush and after reset, and
//   data order: every beat stored reaches the head with its data once the beats held
//   before it have been popped. Each of DEPTH trackers takes a stored beat while idle
//   (the lowest idle tracker first), counts the beats held before it down with the pops,
//   and checks the beat at the head; at most DEPTH beats are held, so every beat is
//   tracked. The formal proof (dv/formal) makes the same check for one tracked beat.
// Bind:
//   bind wh_fifo_sync wh_fifo_sync_chk #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_chk (
//       .clk(clk), .rst_n(rst_n), .flush(flush), .push_valid(push_valid),
//       .push_ready(push_ready), .push_data(push_data), .pop_valid(pop_valid),
//       .pop_ready(pop_ready), .pop_data(pop_data), .count(count));
module wh_fifo_sync_chk #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
  // Clock and synchronous reset
  input logic                  clk,
  input logic                  rst_n,
  // Cell ports
  input logic                  flush,
  input logic                  push_valid,
  input logic                  push_ready,
  input logic [     WIDTH-1:0] push_data,
  input logic                  pop_valid,
  input logic                  pop_ready,
  input logic [     WIDTH-1:0] pop_data,
  input logic [COUNT_BITS-1:0] count
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  logic push_fire;
  logic pop_fire;
  int unsigned count_next;  // count expected in the next cycle without a flush

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_comb begin : p_count_next
    count_next = 32'(count) + 32'(push_fire) - 32'(pop_fire);
  end

  // A waiting push keeps its payload; a flush in the next cycle releases the sender
  a_push_stable :
  assert property (@(posedge clk) disable iff (!chk_en)
      push_valid && !push_ready && !flush |=> flush || (push_valid && $stable(
      push_data
  )))
  else $error("wh_fifo_sync_chk: push withdrawn or changed while waiting");

  a_pop_stable :
  assert property (@(posedge clk) disable iff (!chk_en)
      pop_valid && !pop_ready && !flush |=> pop_valid && $stable(
      pop_data
  ))
  else $error("wh_fifo_sync_chk: pop payload changed while waiting");

  // count can hold values above DEPTH only when DEPTH is not 2**COUNT_BITS - 1
  if (DEPTH < 2 ** COUNT_BITS - 1) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!chk_en) count <= FULL_COUNT)
    else $error("wh_fifo_sync_chk: count above DEPTH");
  end

  a_push_ready_full :
  assert property (@(posedge clk) disable iff (!chk_en) push_ready == (count != FULL_COUNT))
  else $error("wh_fifo_sync_chk: push_ready does not match the full state");

  a_pop_valid_empty :
  assert property (@(posedge clk) disable iff (!chk_en) pop_valid == (count != '0))
  else $error("wh_fifo_sync_chk: pop_valid does not match the empty state");

  a_count_next :
  assert property (@(posedge clk) disable iff (!chk_en) !flush |=> 32'(count) == $past(count_next))
  else $error("wh_fifo_sync_chk: count does not follow pushes and pops");

  a_flush_empty :
  assert property (@(posedge clk) disable iff (!chk_en) flush |=> count == '0)
  else $error("wh_fifo_sync_chk: not empty after flush");

  // ---------------------------------------------------------------------------
  // Data order: trackers of the beats held
  // ---------------------------------------------------------------------------
  logic             push_taken;  // beat stored: handshake without flush
  logic [DEPTH-1:0] tracking;  // tracker busy with a beat
  logic [DEPTH-1:0] track_take;  // tracker that takes this cycle's beat

  assign push_taken = push_fire && !flush;

  always_comb begin : p_track_take
    logic found;
    found      = 1'b0;
    track_take = '0;
    for (int unsigned t = 0; t < DEPTH; t++) begin
      if (push_taken && !tracking[t] && !found) begin
        track_take[t] = 1'b1;
        found         = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < DEPTH; t++) begin : g_track
    logic                  tracking_q;
    logic [     WIDTH-1:0] track_data_q;
    logic [COUNT_BITS-1:0] ahead_q;  // beats held before the tracked one

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        tracking_q <= 1'b0;
      end else if (tracking_q) begin
        if (pop_fire && ahead_q == '0) begin
          tracking_q <= 1'b0;
        end
      end else if (track_take[t]) begin
        tracking_q <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (tracking_q) begin
        if (pop_fire && ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (track_take[t]) begin
        track_data_q <= push_data;
        ahead_q      <= count - COUNT_BITS'(pop_fire);
      end
    end

    assign tracking[t] = tracking_q;

    a_tracked_held :
    assert property (@(posedge clk) disable iff (!chk_en) tracking_q |-> ahead_q < count)
    else $error("wh_fifo_sync_chk: a beat was lost before it was popped");

    a_data_order :
    assert property (@(posedge clk) disable iff (!chk_en)
        tracking_q && ahead_q == '0 |-> pop_valid && pop_data == track_data_q)
    else $error("wh_fifo_sync_chk: head beat out of order or with wrong data");
  end

  a_reset_empty :
  assert property (@(posedge clk) disable iff (!chk_en) $rose(rst_n) |-> count == '0)
  else $error("wh_fifo_sync_chk: not empty after reset");

endmodule
