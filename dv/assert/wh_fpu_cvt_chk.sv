// wh_fpu_cvt_chk: assertions for wh_fpu_cvt (bound inside it: ports and C1 state).
//
// Checks: integer results come from FP-to-integer conversions only; such a result never
//   has NV and NX together and raises no other flag; W and WU results are sign-extended
//   from bit 31; FP results of binary32 are NaN-boxed, a NaN result is the canonical NaN,
//   OF and UF come with NX and only from binary64 to binary32, and DZ is never raised.
// Bind (from the unit bench):
//   bind wh_fpu_cvt wh_fpu_cvt_chk u_chk (.clk(clk), .rst_n(rst_n), .c1_valid(c1_valid),
//       .c1_op(c1_op_q), .c1_fmt(c1_fmt_q), .c1_ifmt(c1_ifmt_q), .res_o(res_o));
module wh_fpu_cvt_chk (
  // Clock and synchronous reset
  input logic                 clk,
  input logic                 rst_n,
  // Operation in C1 (its result is on res_o in the next cycle)
  input logic                 c1_valid,
  input wh_fpu_pkg::cvt_op_e  c1_op,
  input wh_fpu_pkg::fp_fmt_e  c1_fmt,
  input wh_fpu_pkg::int_fmt_e c1_ifmt,
  // Result
  input wh_fpu_pkg::fp_res_t  res_o
);

  import wh_fpu_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  cvt_op_e op_q;
  fp_fmt_e fmt_q;
  int_fmt_e ifmt_q;
  logic res_nan;

  always_ff @(posedge clk) begin
    if (c1_valid) begin
      op_q <= c1_op;
      fmt_q <= c1_fmt;
      ifmt_q <= c1_ifmt;
    end
  end

  always_comb begin
    if (fmt_q == FMT_S) begin
      res_nan = (res_o.data[30:23] == '1) && (res_o.data[22:0] != '0);
    end else begin
      res_nan = (res_o.data[62:52] == '1) && (res_o.data[51:0] != '0);
    end
  end

  a_to_int :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid |-> res_o.to_int == (op_q == CVT_X_F))
  else $error("wh_fpu_cvt_chk: result sent to the wrong register file");

  a_int_flags :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && res_o.to_int |-> !(res_o.flags.nv && res_o.flags.nx)
          && !res_o.flags.dz && !res_o.flags.of && !res_o.flags.uf)
  else $error("wh_fpu_cvt_chk: integer result with NV and NX, or another flag");

  a_int_sext :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && res_o.to_int && ifmt_q inside {INT_W, INT_WU}
          |-> res_o.data[63:32] == {32{res_o.data[31]}})
  else $error("wh_fpu_cvt_chk: W or WU result not sign-extended");

  a_boxed :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && !res_o.to_int && fmt_q == FMT_S |-> res_o.data[63:32] == NAN_BOX)
  else $error("wh_fpu_cvt_chk: binary32 result not NaN-boxed");

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && !res_o.to_int && res_nan
          |-> res_o.data == ((fmt_q == FMT_S) ? {NAN_BOX, CANON_NAN_S} : CANON_NAN_D))
  else $error("wh_fpu_cvt_chk: NaN result is not the canonical NaN");

  a_fp_flags :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && !res_o.to_int |-> !res_o.flags.dz
          && (!(res_o.flags.of || res_o.flags.uf) || (res_o.flags.nx && op_q == CVT_F_F
          && fmt_q == FMT_S)))
  else $error("wh_fpu_cvt_chk: OF or UF without NX or from an exact conversion, or DZ");

endmodule
