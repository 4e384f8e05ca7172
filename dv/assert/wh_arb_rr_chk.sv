// wh_arb_rr_chk: assertions for wh_arb_rr (bound, black-box: cell ports only).
//
// Checks: grant_onehot has at most one bit set, grants only a requester and is non-zero
//   whenever a request is present; fairness: a requester that keeps requesting sees at
//   most N-1 served grants (advance with a grant) to other requesters before its own.
//   A counter per requester counts those grants; it restarts when the requester is served
//   or stops requesting.
// Bind:
//   bind wh_arb_rr wh_arb_rr_chk #(.N(N)) u_chk (
//       .clk(clk), .rst_n(rst_n), .req(req), .grant_onehot(grant_onehot),
//       .advance(advance));
module wh_arb_rr_chk #(
  parameter int unsigned N = 4
) (
  // Clock and synchronous reset
  input logic         clk,
  input logic         rst_n,
  // Cell ports
  input logic [N-1:0] req,
  input logic [N-1:0] grant_onehot,
  input logic         advance
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  // Counts up to N so that a violation of the N-1 bound is visible
  localparam int unsigned WAIT_BITS = $clog2(N + 1);
  localparam logic [WAIT_BITS-1:0] WAIT_LIMIT = WAIT_BITS'(N - 1);

  logic served;  // a grant was served this cycle

  assign served = advance && (grant_onehot != '0);

  a_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(grant_onehot))
  else $error("wh_arb_rr_chk: more than one grant");

  a_grant_requester :
  assert property (@(posedge clk) disable iff (!chk_en) (grant_onehot & ~req) == '0)
  else $error("wh_arb_rr_chk: grant to a requester that does not request");

  a_grant_present :
  assert property (@(posedge clk) disable iff (!chk_en) req != '0 |-> grant_onehot != '0)
  else $error("wh_arb_rr_chk: no grant while a request is present");

  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [WAIT_BITS-1:0] waited_q;  // served grants to others while i requests

    always_ff @(posedge clk) begin
      if (!rst_n || !req[i] || (served && grant_onehot[i])) begin
        waited_q <= '0;
      end else if (served && waited_q <= WAIT_LIMIT) begin
        waited_q <= waited_q + 1'b1;
      end
    end

    a_fair :
    assert property (@(posedge clk) disable iff (!chk_en) waited_q <= WAIT_LIMIT)
    else $error("wh_arb_rr_chk: requester %0d passed over more than N-1 times", i);
  end

endmodule
