// wh_credit_counter_prop: formal properties of wh_credit_counter (SymbiYosys,
// wh_credit_counter.sby).
//
// Instantiates the cell with free take and give, constrained to the cell's handshake
// rules, which wh_credit_counter_chk asserts as a_underflow, a_overflow, a_take_max and
// a_give_max and which are assumptions here (m_* under the same names). Reset is asserted
// in the first cycle and is free afterwards. Each property is one clocked expression, the
// form the formal flow takes; values of the previous cycle are kept in registers of this
// wrapper instead of $past. The same property is a concurrent assertion of
// wh_credit_counter_chk, under the same name:
//   a_range       credits never exceed MAX_CREDITS
//   a_full        full is high exactly when all credits are home
//   a_next        credits follow take and give, in integer arithmetic: a counter that
//                 went below zero or past its width cannot satisfy it
//   a_reset_value MAX_CREDITS after reset
module wh_credit_counter_prop #(
  parameter int unsigned MAX_CREDITS = 5,
  parameter int unsigned MAX_TAKE = 2,
  parameter int unsigned MAX_GIVE = 2,
  localparam int unsigned CREDIT_BITS = $clog2(MAX_CREDITS + 1),
  localparam int unsigned TAKE_BITS = $clog2(MAX_TAKE + 1),
  localparam int unsigned GIVE_BITS = $clog2(MAX_GIVE + 1)
) (
  // Clock and synchronous reset
  input logic                 clk,
  input logic                 rst_n,
  // Free inputs of the cell
  input logic [TAKE_BITS-1:0] take,
  input logic [GIVE_BITS-1:0] give
);

  logic [CREDIT_BITS-1:0] credits;
  logic                   full;
  // The formal harness needs one initial value to put reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  logic                   first_q = 1'b1;  // first cycle of the proof
  /* verilator lint_on PROCASSINIT */

  wh_credit_counter #(
      .MAX_CREDITS(MAX_CREDITS),
      .MAX_TAKE   (MAX_TAKE),
      .MAX_GIVE   (MAX_GIVE)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .take   (take),
      .give   (give),
      .credits(credits),
      .full   (full)
  );

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !first_q || !rst_n);

  // ---------------------------------------------------------------------------
  // Handshake rules of the users, assumed
  // ---------------------------------------------------------------------------
  m_underflow :
  assume property (@(posedge clk) !rst_n || 32'(take) <= 32'(credits));

  m_overflow :
  assume property (@(posedge clk) !rst_n || 32'(give) <= MAX_CREDITS - 32'(credits));

  m_take_max :
  assume property (@(posedge clk) !rst_n || 32'(take) <= MAX_TAKE);

  m_give_max :
  assume property (@(posedge clk) !rst_n || 32'(give) <= MAX_GIVE);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic past_q;  // reset was released in the previous cycle
  int   credits_next_q;  // credits - take + give of the previous cycle

  always_ff @(posedge clk) begin
    past_q         <= rst_n;
    credits_next_q <= int'(credits) + int'(give) - int'(take);
  end

  a_range :
  assert property (@(posedge clk) !rst_n || 32'(credits) <= MAX_CREDITS);

  a_full :
  assert property (@(posedge clk) !rst_n || full == (32'(credits) == MAX_CREDITS));

  a_next :
  assert property (@(posedge clk) !rst_n || !past_q || int'(credits) == credits_next_q);

  a_reset_value :
  assert property (@(posedge clk) !rst_n || past_q || 32'(credits) == MAX_CREDITS);

endmodule
