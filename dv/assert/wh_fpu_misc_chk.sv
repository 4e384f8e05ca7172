// wh_fpu_misc_chk: assertions for wh_fpu_misc (bound inside it: ports and M1 state).
//
// Checks: the only flag the unit raises is NV, and only for the minimum, maximum and the
//   compares; a compare result is 0 or 1, an FCLASS result one-hot in its 10 bits; FP
//   results of binary32 are NaN-boxed; FMV.X.W results are sign-extended from bit 31; the
//   result goes to the register file of its operation.
// Bind (from the unit bench):
//   bind wh_fpu_misc wh_fpu_misc_chk u_chk (.clk(clk), .rst_n(rst_n), .m1_valid(m1_valid),
//       .m1_op(m1_op_q), .m1_fmt(m1_fmt_q), .res_o(res_o));
module wh_fpu_misc_chk (
  // Clock and synchronous reset
  input logic                     clk,
  input logic                     rst_n,
  // Operation in M1 (its result is on res_o in the next cycle)
  input logic                     m1_valid,
  input wh_fpu_pkg::misc_op_e     m1_op,
  input wh_fpu_pkg::fp_fmt_e      m1_fmt,
  // Result
  input wh_fpu_pkg::fp_res_t      res_o
);

  import wh_fpu_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  misc_op_e op_q;
  fp_fmt_e fmt_q;

  always_ff @(posedge clk) begin
    if (m1_valid) begin
      op_q <= m1_op;
      fmt_q <= m1_fmt;
    end
  end

  a_flags :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid |-> res_o.flags[3:0] == '0
          && (!res_o.flags.nv || op_q inside {MISC_MIN, MISC_MAX, MISC_EQ, MISC_LT, MISC_LE}))
  else $error("wh_fpu_misc_chk: flag other than NV, or NV from an operation without it");

  a_compare_bit :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && op_q inside {MISC_EQ, MISC_LT, MISC_LE}
          |-> res_o.to_int && res_o.data[63:1] == '0)
  else $error("wh_fpu_misc_chk: compare result is not 0 or 1");

  a_class_onehot :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && op_q == MISC_CLASS
          |-> res_o.to_int && $onehot(
      res_o.data[FCLASS_BITS-1:0]
  ) && res_o.data[63:FCLASS_BITS] == '0)
  else $error("wh_fpu_misc_chk: FCLASS result is not one-hot");

  a_boxed :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && !res_o.to_int && fmt_q == FMT_S |-> res_o.data[63:32] == NAN_BOX)
  else $error("wh_fpu_misc_chk: binary32 FP result not NaN-boxed");

  a_mv_x_w_sext :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && op_q == MISC_MV_X_F && fmt_q == FMT_S
          |-> res_o.to_int && res_o.data[63:32] == {32{res_o.data[31]}})
  else $error("wh_fpu_misc_chk: FMV.X.W result not sign-extended");

  a_to_int :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid |-> res_o.to_int == !(op_q inside {MISC_SGNJ, MISC_SGNJN, MISC_SGNJX,
                                                     MISC_MIN, MISC_MAX, MISC_MV_F_X}))
  else $error("wh_fpu_misc_chk: result sent to the wrong register file");

endmodule
