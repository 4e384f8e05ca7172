// wh_prio_enc_multi_chk: assertions for wh_prio_enc_multi (bound, black-box: cell ports
// plus a sampling clock and reset, since the cell is combinational).
//
// Checks, for each output k: valid[k] is high exactly when in has more than k set bits;
//   onehot[k] has at most one bit set, is non-zero exactly with valid[k], marks a set bit
//   of in with exactly k set bits of in below it (so outputs are the K lowest set bits in
//   increasing order); index[k] is the position of that bit, and zero without valid[k].
// Bind (clk and rst_n of the surrounding logic, reached by their hierarchical names):
//   bind wh_prio_enc_multi wh_prio_enc_multi_chk #(.N(N), .K(K)) u_chk (
//       .clk(<clock, e.g. tb_top.clk>), .rst_n(<reset, e.g. tb_top.rst_n>), .in(in),
//       .valid(valid), .index(index), .onehot(onehot));
module wh_prio_enc_multi_chk #(
  parameter int unsigned N = 8,
  parameter int unsigned K = 2,
  localparam int unsigned INDEX_BITS = (N > 1) ? $clog2(N) : 1
) (
  // Sampling clock and reset
  input logic                  clk,
  input logic                  rst_n,
  // Cell ports
  input logic [         N-1:0] in,
  input logic                  valid [K],
  input logic [INDEX_BITS-1:0] index [K],
  input logic [         N-1:0] onehot[K]
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam logic [N-1:0] ONE = {{(N - 1) {1'b0}}, 1'b1};

  for (genvar k = 0; k < K; k++) begin : g_out
    logic [N-1:0] below_onehot;  // positions below the marked one

    assign below_onehot = onehot[k] - 1'b1;

    a_valid :
    assert property (@(posedge clk) disable iff (!chk_en) valid[k] == ($countones(in) > k))
    else $error("wh_prio_enc_multi_chk: valid[%0d] does not match the input", k);

    a_onehot :
    assert property (@(posedge clk) disable iff (!chk_en) $onehot0(
        onehot[k]
    ) && (valid[k] == (onehot[k] != '0)))
    else $error("wh_prio_enc_multi_chk: onehot[%0d] not one-hot with valid", k);

    a_rank :
    assert property (@(posedge clk) disable iff (!chk_en)
        valid[k] |-> (onehot[k] & in) != '0 && $countones(
        in & below_onehot
    ) == k)
    else $error("wh_prio_enc_multi_chk: onehot[%0d] is not the set bit of rank %0d", k, k);

    a_index :
    assert property (@(posedge clk) disable iff (!chk_en)
        valid[k] |-> onehot[k] == (ONE << index[k]))
    else $error("wh_prio_enc_multi_chk: index[%0d] does not match onehot", k);

    a_idle :
    assert property (@(posedge clk) disable iff (!chk_en) !valid[k] |-> index[k] == '0)
    else $error("wh_prio_enc_multi_chk: index[%0d] not zero without valid", k);
  end

endmodule
