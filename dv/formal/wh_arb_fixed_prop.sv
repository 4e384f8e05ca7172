// wh_arb_fixed_prop: formal properties of wh_arb_fixed (SymbiYosys, wh_arb_fixed.sby).
//
// Instantiates the combinational cell with a free request vector, sampled by a free clock.
// Each property is one clocked expression, the form the formal flow takes; the same
// property is a concurrent assertion of wh_arb_fixed_chk, under the same name:
//   a_onehot          grant_onehot has at most one bit set
//   a_grant_requester a grant goes only to a requester
//   a_grant_present   a grant is given whenever a request is present
//   a_priority        no requester below the granted one is requesting
// Together they say that the grant is the lowest requesting index.
module wh_arb_fixed_prop #(
  parameter int unsigned N = 4
) (
  // Sampling clock
  input logic         clk,
  // Free input of the cell
  input logic [N-1:0] req
);

  logic [N-1:0] grant_onehot;
  logic [N-1:0] below_grant;  // positions below the granted one

  wh_arb_fixed #(
      .N(N)
  ) u_dut (
      .req         (req),
      .grant_onehot(grant_onehot)
  );

  assign below_grant = grant_onehot - 1'b1;

  a_onehot :
  assert property (@(posedge clk) (grant_onehot & (grant_onehot - 1'b1)) == '0);

  a_grant_requester :
  assert property (@(posedge clk) (grant_onehot & ~req) == '0);

  a_grant_present :
  assert property (@(posedge clk) req == '0 || grant_onehot != '0);

  a_priority :
  assert property (@(posedge clk) grant_onehot == '0 || (req & below_grant) == '0);

endmodule
