// wh_frontend_align_chk: assertions for wh_aligner (bound; ports and pending state).
//
// Checks: a block is taken only when it is offered and the instruction buffer has room for
//   every instruction it writes, and nothing is written otherwise; at most eight
//   instructions a block; a pending first half continues only with the next sequential
//   block (start position 0, next base) or with the continuation of its entry; a
//   continuation is taken only behind a pending first half; a faulting block writes one
//   instruction; a fall-through fix is only for a normal block predicted taken, a jump or
//   return redirect only for a normal block, and the registered request follows in the
//   next cycle; a jump or return redirect invalidates the BTB way only after a wrong
//   prediction (a block predicted taken); nothing is taken in a redirect cycle.
// Bind:
//   bind wh_aligner wh_frontend_align_chk u_chk (.*);
module wh_frontend_align_chk (
  input logic                              clk,
  input logic                              rst_n,
  input logic                              item_valid_i,
  input wh_frontend_pkg::fbq_item_t        item_i,
  input logic                              item_ready_o,
  input logic                              redirect_i,
  input logic                       [ 4:0] ibuf_free_i,
  input logic                       [ 3:0] wr_count_o,
  input logic                              fix_now_o,
  input wh_frontend_pkg::if2_redirect_t    fix_o,
  input logic                              pend_valid_q,
  input wh_core_pkg::ftq_idx_t             pend_idx_q,
  input wh_frontend_pkg::block_base_t      pend_base_q
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  a_take_offered :
  assert property (@(posedge clk) disable iff (!chk_en)
      item_ready_o |-> item_valid_i && !redirect_i && 5'(wr_count_o) <= ibuf_free_i)
  else $error("wh_frontend_align_chk: block taken without room or offer");

  a_no_write_idle :
  assert property (@(posedge clk) disable iff (!chk_en) !item_ready_o |-> wr_count_o == '0)
  else $error("wh_frontend_align_chk: instructions written without taking a block");

  a_at_most_eight :
  assert property (@(posedge clk) disable iff (!chk_en) wr_count_o <= 4'd8)
  else $error("wh_frontend_align_chk: more than eight instructions from one block");

  a_pend_sequential :
  assert property (@(posedge clk) disable iff (!chk_en)
      item_ready_o && pend_valid_q && !item_i.cont && !item_i.exc_valid |->
      item_i.start_pos == '0 && item_i.base == pend_base_q + 1'b1)
  else $error("wh_frontend_align_chk: a pending first half met a block that does not follow");

  a_cont_after_pend :
  assert property (@(posedge clk) disable iff (!chk_en)
      item_ready_o && item_i.cont |-> pend_valid_q && item_i.ftq_idx == pend_idx_q)
  else $error("wh_frontend_align_chk: continuation block without its first half");

  a_fault_one :
  assert property (@(posedge clk) disable iff (!chk_en)
      item_ready_o && item_i.exc_valid |-> wr_count_o == 4'd1)
  else $error("wh_frontend_align_chk: faulting block did not write one instruction");

  a_fix_normal :
  assert property (@(posedge clk) disable iff (!chk_en)
      fix_now_o |-> item_ready_o && !item_i.cont && !item_i.exc_valid)
  else $error("wh_frontend_align_chk: IF2 redirect of a continuation or faulting block");

  a_fall_taken :
  assert property (@(posedge clk) disable iff (!chk_en)
      fix_now_o ##1 fix_o.kind == wh_frontend_pkg::IF2_FALL |-> $past(
      item_i.taken
  ))
  else $error("wh_frontend_align_chk: fall-through fix of a block not predicted taken");

  a_inv_taken :
  assert property (@(posedge clk) disable iff (!chk_en) fix_now_o ##1 fix_o.btb_inv |-> $past(
      item_i.taken
  ))
  else $error("wh_frontend_align_chk: BTB invalidation for a block not predicted taken");

  a_fix_request :
  assert property (@(posedge clk) disable iff (!chk_en) fix_o.valid == $past(fix_now_o))
  else $error("wh_frontend_align_chk: fix request not in the cycle after the fix");

endmodule

// Bound into every instance of wh_aligner (unit and top-level benches).
bind wh_aligner wh_frontend_align_chk u_chk (.*);
