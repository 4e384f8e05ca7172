// wh_fpu_misc: non-arithmetic FP operations: sign injection, minimum and maximum (F 2.2:
//   IEEE 754-2019 minimumNumber and maximumNumber), the compares FEQ, FLT, FLE, FCLASS and
//   the moves between the FP and the integer register files.
//
// Function: stage M1 decodes both operands (NaN-boxing, class) and compares their
//   magnitudes; stage M2 selects the result and the flags. FEQ is quiet (NV only for a
//   signalling NaN), FLT and FLE signal (NV for any NaN); FMIN and FMAX order -0 below +0,
//   return the other operand when one is a NaN, the canonical NaN when both are, and raise
//   NV for a signalling NaN. FMV.X.W and FMV.X.D move the raw bits (FMV.X.W sign-extended
//   from bit 31); FMV.W.X NaN-boxes. Integer results have to_int set.
// Latency: MISC_LATENCY (2) cycles, one operation a cycle: req_i in cycle t, res_o in t + 2.
// Handshakes: none (always ready). An operation whose mask bit is killed, or any operation
//   on a flush, is dropped in the stage it is in; cleared_i bits are removed in every
//   stage, and res_o carries the mask as updated up to its register.
module wh_fpu_misc (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill_i,
  input  wh_core_pkg::br_mask_t     cleared_i,
  // Operation (P6; FMV.W.X and FMV.D.X from P7)
  input  wh_fpu_pkg::misc_req_t     req_i,
  // Result
  output wh_fpu_pkg::fp_res_t       res_o
);

  import wh_fpu_pkg::*;
  import wh_execute_pkg::sext32;

  if (MISC_LATENCY != 2) begin : g_check_latency
    $fatal(1, "wh_fpu_misc: the pipeline has two stages, MISC_LATENCY must be 2");
  end

  // ---------------------------------------------------------------------------
  // M1: decode and magnitude compare
  // ---------------------------------------------------------------------------
  logic a_sign;
  logic b_sign;
  exp_d_t a_exp;
  exp_d_t b_exp;
  frac_d_t a_frac;
  frac_d_t b_frac;
  fp_class_t a_cls;
  fp_class_t b_cls;
  fp_reg_t a_fp;
  fp_reg_t b_fp;

  wh_fpu_misc_class u_class_a (
      .fmt       (req_i.fmt),
      .value     (req_i.a),
      .sign      (a_sign),
      .exp_field (a_exp),
      .frac_field(a_frac),
      .cls       (a_cls),
      .resolved  (a_fp)
  );

  wh_fpu_misc_class u_class_b (
      .fmt       (req_i.fmt),
      .value     (req_i.b),
      .sign      (b_sign),
      .exp_field (b_exp),
      .frac_field(b_frac),
      .cls       (b_cls),
      .resolved  (b_fp)
  );

  // The compares and the minimum and maximum read only b's zero and NaN classes
  (* unused *) logic unused_b_class;
  assign unused_b_class = ^{b_cls.subnormal, b_cls.normal, b_cls.infinity};

  logic m1_valid;
  fp_tag_t m1_tag;
  misc_op_e m1_op_q;
  fp_fmt_e m1_fmt_q;
  fp_reg_t m1_a_raw_q;
  fp_reg_t m1_a_fp_q;
  fp_reg_t m1_b_fp_q;
  logic m1_a_sign_q;
  logic m1_b_sign_q;
  fp_class_t m1_a_cls_q;
  // Of b only what the compares and the minimum and maximum need
  logic m1_b_zero_q;
  logic m1_b_nan_q;
  logic m1_b_snan_q;
  logic m1_mag_lt_q;
  logic m1_mag_eq_q;

  wh_fpu_misc_stage u_stage_m1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (req_i.valid),
      .tag_i    (req_i.tag),
      .valid_o  (m1_valid),
      .tag_o    (m1_tag)
  );

  // Both formats decode to the binary64 layout, so one magnitude compare serves both
  always_ff @(posedge clk) begin
    if (req_i.valid) begin
      m1_op_q <= req_i.op;
      m1_fmt_q <= req_i.fmt;
      m1_a_raw_q <= req_i.a;
      m1_a_fp_q <= a_fp;
      m1_b_fp_q <= b_fp;
      m1_a_sign_q <= a_sign;
      m1_b_sign_q <= b_sign;
      m1_a_cls_q <= a_cls;
      m1_b_zero_q <= b_cls.zero;
      m1_b_nan_q <= b_cls.nan;
      m1_b_snan_q <= b_cls.snan;
      m1_mag_lt_q <= ({a_exp, a_frac} < {b_exp, b_frac});
      m1_mag_eq_q <= ({a_exp, a_frac} == {b_exp, b_frac});
    end
  end

  // ---------------------------------------------------------------------------
  // M2: result selection
  // ---------------------------------------------------------------------------
  logic any_nan;
  logic any_snan;
  logic both_zero;
  logic order_lt;
  logic ieee_eq;
  logic ieee_lt;
  logic [FCLASS_BITS-1:0] class_mask;
  fp_reg_t canon_nan;
  logic inj_sign;
  fp_reg_t inj_value;
  fp_reg_t minmax_value;

  // Compares on sign and magnitude: ieee_eq and ieee_lt treat +0 and -0 as equal, order_lt
  // (minimum and maximum) orders -0 below +0
  always_comb begin : p_compare
    any_nan = m1_a_cls_q.nan || m1_b_nan_q;
    any_snan = m1_a_cls_q.snan || m1_b_snan_q;
    both_zero = m1_a_cls_q.zero && m1_b_zero_q;
    if (m1_a_sign_q != m1_b_sign_q) begin
      order_lt = m1_a_sign_q;
    end else if (m1_a_sign_q) begin
      order_lt = !m1_mag_lt_q && !m1_mag_eq_q;
    end else begin
      order_lt = m1_mag_lt_q;
    end
    ieee_eq = !any_nan && (both_zero || (m1_a_sign_q == m1_b_sign_q && m1_mag_eq_q));
    ieee_lt = !any_nan && !both_zero && order_lt;
  end

  always_comb begin : p_class_mask
    class_mask = '0;
    class_mask[FCLASS_NEG_INF] = m1_a_sign_q && m1_a_cls_q.infinity;
    class_mask[FCLASS_NEG_NORM] = m1_a_sign_q && m1_a_cls_q.normal;
    class_mask[FCLASS_NEG_SUB] = m1_a_sign_q && m1_a_cls_q.subnormal;
    class_mask[FCLASS_NEG_ZERO] = m1_a_sign_q && m1_a_cls_q.zero;
    class_mask[FCLASS_POS_ZERO] = !m1_a_sign_q && m1_a_cls_q.zero;
    class_mask[FCLASS_POS_SUB] = !m1_a_sign_q && m1_a_cls_q.subnormal;
    class_mask[FCLASS_POS_NORM] = !m1_a_sign_q && m1_a_cls_q.normal;
    class_mask[FCLASS_POS_INF] = !m1_a_sign_q && m1_a_cls_q.infinity;
    class_mask[FCLASS_SNAN] = m1_a_cls_q.snan;
    class_mask[FCLASS_QNAN] = m1_a_cls_q.nan && !m1_a_cls_q.snan;
  end

  // Sign injection keeps every bit of a but its sign; minimum and maximum pick one operand
  always_comb begin : p_fp_results
    canon_nan = (m1_fmt_q == FMT_S) ? {NAN_BOX, CANON_NAN_S} : CANON_NAN_D;
    if (m1_op_q == MISC_SGNJN) begin
      inj_sign = !m1_b_sign_q;
    end else if (m1_op_q == MISC_SGNJX) begin
      inj_sign = m1_a_sign_q ^ m1_b_sign_q;
    end else begin
      inj_sign = m1_b_sign_q;
    end
    inj_value = m1_a_fp_q;
    if (m1_fmt_q == FMT_S) begin
      inj_value[31] = inj_sign;
    end else begin
      inj_value[63] = inj_sign;
    end
    if (m1_a_cls_q.nan && m1_b_nan_q) begin
      minmax_value = canon_nan;
    end else if (m1_a_cls_q.nan) begin
      minmax_value = m1_b_fp_q;
    end else if (m1_b_nan_q) begin
      minmax_value = m1_a_fp_q;
    end else if (order_lt == (m1_op_q == MISC_MIN)) begin
      minmax_value = m1_a_fp_q;
    end else begin
      minmax_value = m1_b_fp_q;
    end
  end

  fp_reg_t result;
  logic to_int;
  fp_flags_t flags;

  always_comb begin : p_result
    result = '0;
    to_int = 1'b1;
    flags = '0;
    case (m1_op_q)
      MISC_SGNJ, MISC_SGNJN, MISC_SGNJX: begin
        result = inj_value;
        to_int = 1'b0;
      end
      MISC_MIN, MISC_MAX: begin
        result = minmax_value;
        to_int = 1'b0;
        flags.nv = any_snan;
      end
      MISC_EQ: begin
        result[0] = ieee_eq;
        flags.nv = any_snan;
      end
      MISC_LT: begin
        result[0] = ieee_lt;
        flags.nv = any_nan;
      end
      MISC_LE: begin
        result[0] = ieee_lt || ieee_eq;
        flags.nv = any_nan;
      end
      MISC_CLASS: result[FCLASS_BITS-1:0] = class_mask;
      MISC_MV_X_F: result = (m1_fmt_q == FMT_S) ? sext32(m1_a_raw_q[31:0]) : m1_a_raw_q;
      MISC_MV_F_X: begin
        result = (m1_fmt_q == FMT_S) ? {NAN_BOX, m1_a_raw_q[31:0]} : m1_a_raw_q;
        to_int = 1'b0;
      end
      default: ;
    endcase
  end

  wh_fpu_misc_result u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (m1_valid),
      .tag_i    (m1_tag),
      .to_int_i (to_int),
      .data_i   (result),
      .flags_i  (flags),
      .res_o    (res_o)
  );

endmodule
