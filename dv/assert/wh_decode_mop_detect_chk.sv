// wh_decode_mop_detect_chk: assertions for wh_decode_mop_detect (bound, internal state).
//
// Checks: the window count never exceeds W + 7; decisions come in program order (slot i
//   only with slot i-1); a valid computed pointer has an offset of 1 to 7 and no refusal
//   reason; a break empties D0, the window and the decision register in the next cycle.
// Bind:
//   bind wh_decode_mop_detect wh_decode_mop_detect_chk #(.W(W)) u_chk (.clk(clk),
//       .rst_n(rst_n), .brk(brk_i), .d0_valid(d0_valid_q), .win_cnt(32'(win_cnt_q)),
//       .dec_valid(dec_valid_o), .dec(dec_o));
module wh_decode_mop_detect_chk #(
  parameter int unsigned W = 4
) (
  // Clock and synchronous reset
  input logic                              clk,
  input logic                              rst_n,
  // Break input, D0 valid bits, window count, decisions
  input logic                              brk,
  input logic                    [W-1:0] d0_valid,
  input int unsigned                       win_cnt,
  input logic                    [W-1:0] dec_valid,
  input wh_decode_pkg::mop_dec_t [W-1:0] dec
);
  import wh_decode_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  a_window_bound :
  assert property (@(posedge clk) disable iff (!chk_en) win_cnt <= W + MOP_DIST)
  else $error("wh_decode_mop_detect_chk: window holds more than W + 7 entries");

  a_break_clears :
  assert property (@(posedge clk) disable iff (!chk_en)
      brk |=> (win_cnt == 0) && (d0_valid == '0) && (dec_valid == '0))
  else $error("wh_decode_mop_detect_chk: state left after a break");

  for (genvar i = 0; i < W; i++) begin : g_slot
    if (i > 0) begin : g_order
      a_order :
      assert property (@(posedge clk) disable iff (!chk_en) dec_valid[i] |-> dec_valid[i-1])
      else $error("wh_decode_mop_detect_chk: decision %0d without decision %0d", i, i - 1);
    end

    a_pointer :
    assert property (@(posedge clk) disable iff (!chk_en)
        dec_valid[i] && dec[i].new_ptr.valid |->
        (dec[i].new_ptr.offset != 3'd0) && (dec[i].refuse == REFUSE_NONE))
    else $error("wh_decode_mop_detect_chk: decision %0d has a bad pointer", i);
  end

endmodule

// Bound into every instance of wh_decode_mop_detect (unit and top-level benches).
bind wh_decode_mop_detect wh_decode_mop_detect_chk #(
    .W(W)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .brk      (brk_i),
    .d0_valid (d0_valid_q),
    .win_cnt  (32'(win_cnt_q)),
    .dec_valid(dec_valid_o),
    .dec      (dec_o)
);
