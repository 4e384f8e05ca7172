// wh_prio_enc_chk: assertions for wh_prio_enc (bound, black-box: cell ports plus a
// sampling clock and reset, since the cell is combinational).
//
// Checks: valid is high exactly when a bit of in is set; onehot has at most one bit set,
//   marks a set bit of in with no set bit below it, and is zero without valid; index is
//   the position of the onehot bit, and zero without valid.
// Bind (clk and rst_n of the surrounding logic, reached by their hierarchical names):
//   bind wh_prio_enc wh_prio_enc_chk #(.N(N)) u_chk (
//       .clk(<clock, e.g. tb_top.clk>), .rst_n(<reset, e.g. tb_top.rst_n>), .in(in),
//       .valid(valid), .index(index), .onehot(onehot));
module wh_prio_enc_chk #(
  parameter int unsigned N = 8,
  localparam int unsigned INDEX_BITS = (N > 1) ? $clog2(N) : 1
) (
  // Sampling clock and reset
  input logic                  clk,
  input logic                  rst_n,
  // Cell ports
  input logic [         N-1:0] in,
  input logic                  valid,
  input logic [INDEX_BITS-1:0] index,
  input logic [         N-1:0] onehot
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam logic [N-1:0] ONE = {{(N - 1) {1'b0}}, 1'b1};

  logic [N-1:0] below_onehot;  // positions below the marked one

  assign below_onehot = onehot - 1'b1;

  a_valid :
  assert property (@(posedge clk) disable iff (!chk_en) valid == (in != '0))
  else $error("wh_prio_enc_chk: valid does not match the input");

  a_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(onehot))
  else $error("wh_prio_enc_chk: more than one bit in onehot");

  a_lowest :
  assert property (@(posedge clk) disable iff (!chk_en)
      valid |-> (onehot & in) != '0 && (in & below_onehot) == '0)
  else $error("wh_prio_enc_chk: onehot is not the lowest set bit");

  a_index :
  assert property (@(posedge clk) disable iff (!chk_en) valid |-> onehot == (ONE << index))
  else $error("wh_prio_enc_chk: index does not match onehot");

  a_idle :
  assert property (@(posedge clk) disable iff (!chk_en) !valid |-> onehot == '0 && index == '0)
  else $error("wh_prio_enc_chk: outputs not zero without valid");

endmodule
