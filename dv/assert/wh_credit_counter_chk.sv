// wh_credit_counter_chk: assertions for wh_credit_counter (bound, black-box: cell ports).
//
// Checks: no underflow (take at most the credits available in that cycle) and no
//   overflow (give at most the outstanding credits, MAX_CREDITS - credits), take and give
//   within MAX_TAKE and MAX_GIVE, credits within MAX_CREDITS, full exactly when all
//   credits are home, credits following take and give, and MAX_CREDITS after reset.
// Bind:
//   bind wh_credit_counter wh_credit_counter_chk #(
//       .MAX_CREDITS(MAX_CREDITS), .MAX_TAKE(MAX_TAKE), .MAX_GIVE(MAX_GIVE)) u_chk (
//       .clk(clk), .rst_n(rst_n), .take(take), .give(give), .credits(credits),
//       .full(full));
module wh_credit_counter_chk #(
  parameter int unsigned MAX_CREDITS = 4,
  parameter int unsigned MAX_TAKE = 1,
  parameter int unsigned MAX_GIVE = 1,
  localparam int unsigned CREDIT_BITS = $clog2(MAX_CREDITS + 1),
  localparam int unsigned TAKE_BITS = $clog2(MAX_TAKE + 1),
  localparam int unsigned GIVE_BITS = $clog2(MAX_GIVE + 1)
) (
  // Clock and synchronous reset
  input logic                   clk,
  input logic                   rst_n,
  // Cell ports
  input logic [  TAKE_BITS-1:0] take,
  input logic [  GIVE_BITS-1:0] give,
  input logic [CREDIT_BITS-1:0] credits,
  input logic                   full
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  int unsigned outstanding;  // credits held by the receiver
  int credits_next;  // credits expected in the next cycle

  always_comb begin : p_model
    outstanding  = MAX_CREDITS - 32'(credits);
    credits_next = int'(credits) + int'(give) - int'(take);
  end

  a_underflow :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(take) <= 32'(credits))
  else $error("wh_credit_counter_chk: took %0d with %0d credits (underflow)", take, credits);

  a_overflow :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(give) <= outstanding)
  else $error("wh_credit_counter_chk: gave %0d with %0d outstanding (overflow)", give, outstanding);

  a_take_max :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(take) <= MAX_TAKE)
  else $error("wh_credit_counter_chk: take above MAX_TAKE");

  a_give_max :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(give) <= MAX_GIVE)
  else $error("wh_credit_counter_chk: give above MAX_GIVE");

  a_range :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(credits) <= MAX_CREDITS)
  else $error("wh_credit_counter_chk: credits above MAX_CREDITS");

  a_full :
  assert property (@(posedge clk) disable iff (!chk_en) full == (32'(credits) == MAX_CREDITS))
  else $error("wh_credit_counter_chk: full does not match the credits");

  a_next :
  assert property (@(posedge clk) disable iff (!chk_en) 1'b1 |=> int'(credits) == $past(
      credits_next
  ))
  else $error("wh_credit_counter_chk: credits do not follow take and give");

  a_reset_value :
  assert property (@(posedge clk) disable iff (!chk_en) $rose(
      rst_n
  ) |-> 32'(credits) == MAX_CREDITS)
  else $error("wh_credit_counter_chk: credits not MAX_CREDITS after reset");

endmodule
