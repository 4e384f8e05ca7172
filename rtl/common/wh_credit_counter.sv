// wh_credit_counter: credit counter for a flow-controlled path.
//
// Function: holds the credits available to the sender, MAX_CREDITS after reset. Each
//   cycle take credits are consumed and give credits are returned: credits becomes
//   credits - take + give. full is high when all credits are home.
// Latency: credits and full are registered; a credit returned in cycle t can be taken
//   from cycle t+1.
// Handshakes: the sender takes at most credits (the value in the same cycle) and at most
//   MAX_TAKE; the receiver returns at most the outstanding credits
//   (MAX_CREDITS - credits) and at most MAX_GIVE. Both are checked by wh_credit_counter_chk.
module wh_credit_counter #(
  parameter int unsigned MAX_CREDITS = 4,
  parameter int unsigned MAX_TAKE = 1,
  parameter int unsigned MAX_GIVE = 1,
  // Derived widths, not to be overridden
  localparam int unsigned CREDIT_BITS = $clog2(MAX_CREDITS + 1),
  localparam int unsigned TAKE_BITS = $clog2(MAX_TAKE + 1),
  localparam int unsigned GIVE_BITS = $clog2(MAX_GIVE + 1)
) (
  // Clock and synchronous reset
  input  logic                   clk,
  input  logic                   rst_n,
  // Credits consumed and returned this cycle
  input  logic [  TAKE_BITS-1:0] take,
  input  logic [  GIVE_BITS-1:0] give,
  // Credits available now; all credits home
  output logic [CREDIT_BITS-1:0] credits,
  output logic                   full
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (MAX_CREDITS < 1) begin : g_check_max_credits
    $fatal(1, "wh_credit_counter: MAX_CREDITS must be at least 1");
  end
  if (MAX_TAKE < 1 || MAX_TAKE > MAX_CREDITS) begin : g_check_max_take
    $fatal(1, "wh_credit_counter: MAX_TAKE must be between 1 and MAX_CREDITS");
  end
  if (MAX_GIVE < 1 || MAX_GIVE > MAX_CREDITS) begin : g_check_max_give
    $fatal(1, "wh_credit_counter: MAX_GIVE must be between 1 and MAX_CREDITS");
  end

  localparam logic [CREDIT_BITS-1:0] ALL_CREDITS = CREDIT_BITS'(MAX_CREDITS);

  logic [CREDIT_BITS-1:0] credits_q;
  logic [CREDIT_BITS-1:0] credits_d;

  // MAX_TAKE and MAX_GIVE do not exceed MAX_CREDITS, so take and give fit the credit
  // width. With the take and give limits respected the result lies in 0..MAX_CREDITS; a
  // violation wraps and is reported by the checker.
  always_comb begin : p_credits
    credits_d = credits_q + {{(CREDIT_BITS - GIVE_BITS) {1'b0}}, give} -
        {{(CREDIT_BITS - TAKE_BITS) {1'b0}}, take};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_q <= ALL_CREDITS;
    end else begin
      credits_q <= credits_d;
    end
  end

  assign credits = credits_q;
  assign full    = (credits_q == ALL_CREDITS);

endmodule
