// wh_prio_enc_prop: formal properties of wh_prio_enc (SymbiYosys, wh_prio_enc.sby).
//
// Instantiates the combinational cell with a free input vector, sampled by a free clock.
// Each property is one clocked expression, the form the formal flow takes; the same
// property is a concurrent assertion of wh_prio_enc_chk, under the same name:
//   a_valid  valid is high exactly when a bit of in is set
//   a_onehot onehot has at most one bit set
//   a_lowest with valid, onehot marks a set bit of in with no set bit below it
//   a_index  with valid, index is the position of the onehot bit
//   a_idle   without valid, onehot and index are zero
module wh_prio_enc_prop #(
  parameter int unsigned N = 8,
  localparam int unsigned INDEX_BITS = (N > 1) ? $clog2(N) : 1
) (
  // Sampling clock
  input logic         clk,
  // Free input of the cell
  input logic [N-1:0] in
);

  localparam logic [N-1:0] ONE = {{(N - 1) {1'b0}}, 1'b1};

  logic                  valid;
  logic [INDEX_BITS-1:0] index;
  logic [         N-1:0] onehot;
  logic [         N-1:0] below_onehot;  // positions below the marked one

  wh_prio_enc #(
      .N(N)
  ) u_dut (
      .in    (in),
      .valid (valid),
      .index (index),
      .onehot(onehot)
  );

  assign below_onehot = onehot - 1'b1;

  a_valid :
  assert property (@(posedge clk) valid == (in != '0));

  a_onehot :
  assert property (@(posedge clk) (onehot & (onehot - 1'b1)) == '0);

  a_lowest :
  assert property (@(posedge clk) !valid || ((onehot & in) != '0 && (in & below_onehot) == '0));

  a_index :
  assert property (@(posedge clk) !valid || onehot == (ONE << index));

  a_idle :
  assert property (@(posedge clk) valid || (onehot == '0 && index == '0));

endmodule
