// wh_decode_mop_train_chk: assertions for wh_decode_mop_train (bound, internal state).
//
// Checks: the write queue count stays within MPT_WQ_DEPTH (no push beyond the free
//   entries); a write is presented only from a non-empty queue; a queue clear empties
//   it in the next cycle.
// Bind:
//   bind wh_decode_mop_train wh_decode_mop_train_chk u_chk (.clk(clk), .rst_n(rst_n),
//       .queue_clear(queue_clear_i), .q_cnt(32'(q_cnt_q)), .wr_valid(wr_valid_o));
module wh_decode_mop_train_chk (
  // Clock and synchronous reset
  input logic        clk,
  input logic        rst_n,
  // Queue state and write
  input logic        queue_clear,
  input int unsigned q_cnt,
  input logic        wr_valid
);
  import wh_decode_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!chk_en) q_cnt <= MPT_WQ_DEPTH)
  else $error("wh_decode_mop_train_chk: write queue count above its depth");

  a_write_nonempty :
  assert property (@(posedge clk) disable iff (!chk_en) wr_valid |-> q_cnt != 0)
  else $error("wh_decode_mop_train_chk: write presented from an empty queue");

  a_clear :
  assert property (@(posedge clk) disable iff (!chk_en) queue_clear |=> q_cnt == 0)
  else $error("wh_decode_mop_train_chk: queue not empty after a clear");

endmodule

// Bound into every instance of wh_decode_mop_train (unit and top-level benches).
bind wh_decode_mop_train wh_decode_mop_train_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_clear(queue_clear_i),
    .q_cnt      (32'(q_cnt_q)),
    .wr_valid   (wr_valid_o)
);
