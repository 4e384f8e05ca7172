// wh_prio_enc_multi_prop: formal properties of wh_prio_enc_multi (SymbiYosys,
// wh_prio_enc_multi.sby).
//
// Instantiates the combinational cell with a free input vector, sampled by a free clock.
// Each property is one clocked expression, the form the formal flow takes; the same
// property is a concurrent assertion of wh_prio_enc_multi_chk, under the same name, for
// each output k:
//   a_valid  valid[k] is high exactly when in has more than k set bits
//   a_onehot onehot[k] has at most one bit set and is non-zero exactly with valid[k]
//   a_rank   with valid[k], onehot[k] marks a set bit of in with exactly k set bits below
//   a_index  with valid[k], index[k] is the position of the onehot[k] bit
//   a_idle   without valid[k], index[k] is zero
module wh_prio_enc_multi_prop #(
  parameter int unsigned N = 8,
  parameter int unsigned K = 2,
  localparam int unsigned INDEX_BITS = (N > 1) ? $clog2(N) : 1
) (
  // Sampling clock
  input logic         clk,
  // Free input of the cell
  input logic [N-1:0] in
);

  localparam logic [N-1:0] ONE = {{(N - 1) {1'b0}}, 1'b1};

  logic                  valid [K];
  logic [INDEX_BITS-1:0] index [K];
  logic [         N-1:0] onehot[K];

  wh_prio_enc_multi #(
      .N(N),
      .K(K)
  ) u_dut (
      .in    (in),
      .valid (valid),
      .index (index),
      .onehot(onehot)
  );

  for (genvar k = 0; k < K; k++) begin : g_out
    logic [N-1:0] below_onehot;  // positions below the marked one

    assign below_onehot = onehot[k] - 1'b1;

    a_valid :
    assert property (@(posedge clk) valid[k] == ($countones(in) > k));

    a_onehot :
    assert property (@(posedge clk)
        (onehot[k] & (onehot[k] - 1'b1)) == '0 && valid[k] == (onehot[k] != '0));

    a_rank :
    assert property (@(posedge clk) !valid[k] || ((onehot[k] & in) != '0 && $countones(
        in & below_onehot
    ) == k));

    a_index :
    assert property (@(posedge clk) !valid[k] || onehot[k] == (ONE << index[k]));

    a_idle :
    assert property (@(posedge clk) valid[k] || index[k] == '0);
  end

endmodule
