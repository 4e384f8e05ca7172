// wh_arb_fixed_chk: assertions for wh_arb_fixed (bound, black-box: cell ports plus a
// sampling clock and reset, since the cell is combinational).
//
// Checks: grant_onehot has at most one bit set, grants only a requester, is non-zero
//   whenever a request is present, and no requester below the granted one is requesting.
// Bind (clk and rst_n of the surrounding logic, reached by their hierarchical names):
//   bind wh_arb_fixed wh_arb_fixed_chk #(.N(N)) u_chk (
//       .clk(<clock, e.g. tb_top.clk>), .rst_n(<reset, e.g. tb_top.rst_n>), .req(req),
//       .grant_onehot(grant_onehot));
module wh_arb_fixed_chk #(
  parameter int unsigned N = 4
) (
  // Sampling clock and reset
  input logic         clk,
  input logic         rst_n,
  // Cell ports
  input logic [N-1:0] req,
  input logic [N-1:0] grant_onehot
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic [N-1:0] below_grant;  // positions below the granted one

  assign below_grant = grant_onehot - 1'b1;

  a_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(grant_onehot))
  else $error("wh_arb_fixed_chk: more than one grant");

  a_grant_requester :
  assert property (@(posedge clk) disable iff (!chk_en) (grant_onehot & ~req) == '0)
  else $error("wh_arb_fixed_chk: grant to a requester that does not request");

  a_grant_present :
  assert property (@(posedge clk) disable iff (!chk_en) req != '0 |-> grant_onehot != '0)
  else $error("wh_arb_fixed_chk: no grant while a request is present");

  a_priority :
  assert property (@(posedge clk) disable iff (!chk_en)
      grant_onehot != '0 |-> (req & below_grant) == '0)
  else $error("wh_arb_fixed_chk: a lower index was requesting");

endmodule
