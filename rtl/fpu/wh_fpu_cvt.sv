// wh_fpu_cvt: FP conversions: FCVT.S.D and FCVT.D.S, FCVT.{W,WU,L,LU}.{S,D} and
//   FCVT.{S,D}.{W,WU,L,LU}, in all rounding modes, with subnormals in hardware.
//
// Function: C1 decodes the FP operand (or extends the integer operand and takes its
//   magnitude) and counts its leading zeros; the FP-to-integer range checks and shift
//   amounts are formed from the exponent. C2 either normalizes left (integer to FP, binary32
//   to binary64) or shifts right keeping guard and sticky bits (FP to integer, binary64 to
//   binary32 including the denormalization of a subnormal result), then rounds with one
//   incrementer (a negative integer result is formed as ~I + !increment) and selects the
//   saturated, overflowed or special result. FP-to-integer: NaN and out-of-range values
//   saturate (NaN and +overflow to the largest value, -overflow to the smallest) with NV
//   and without NX; W and WU results are sign-extended from bit 31. NaN results are
//   canonical; NV for a signalling NaN. Tininess is detected after rounding.
// Latency: CVT_LATENCY (2) cycles, one operation a cycle: req_i in cycle t, res_o in t + 2.
// Handshakes: none (always ready). An operation whose mask bit is killed, or any operation
//   on a flush, is dropped in the stage it is in; cleared_i bits are removed in every
//   stage, and res_o carries the mask as updated up to its register.
module wh_fpu_cvt (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill_i,
  input  wh_core_pkg::br_mask_t     cleared_i,
  // Operation (P6 for FP-to-integer, P7 for FP-to-FP and integer-to-FP)
  input  wh_fpu_pkg::cvt_req_t      req_i,
  // Result
  output wh_fpu_pkg::fp_res_t       res_o
);

  import wh_isa_pkg::XLEN;
  import wh_isa_pkg::xlen_t;
  import wh_fpu_pkg::*;
  import wh_execute_pkg::sext32;

  // Signed working exponent; the significand left-aligned in XLEN bits (bit XLEN-1 has the
  // weight 2^exponent); the right shifter's width (integer part above the fraction part)
  localparam int unsigned EXPW_BITS = 13;
  localparam int unsigned LZC_BITS = 7;
  localparam int unsigned RSHIFT_BITS = 7;
  localparam int unsigned RSHIFT_MAX = XLEN + 1;
  localparam int unsigned WIDE_BITS = 2 * XLEN;
  // Rounded part of an FP result: exponent and fraction fields of the binary64 layout
  localparam int unsigned MAG_BITS = EXP_D_BITS + FRAC_D_BITS;
  // Bits of the left-aligned significand below each format's fraction
  localparam int unsigned LOW_D = XLEN - 1 - FRAC_D_BITS;
  localparam int unsigned LOW_S = XLEN - 1 - FRAC_S_BITS;
  // Smallest normal exponent and largest finite exponent of binary32
  localparam int EMIN_S = 1 - int'(BIAS_S);
  localparam int EMAX_S = int'(BIAS_S);

  if (CVT_LATENCY != 2) begin : g_check_latency
    $fatal(1, "wh_fpu_cvt: the pipeline has two stages, CVT_LATENCY must be 2");
  end

  // ---------------------------------------------------------------------------
  // C1: decode, integer magnitude, leading zeros, range checks
  // ---------------------------------------------------------------------------
  fp_fmt_e src_fmt;
  logic in_sign;
  exp_d_t in_exp;
  frac_d_t in_frac;
  fp_class_t in_cls;

  // FCVT.S.D and FCVT.D.S read the other format; FCVT.int.fmt reads fmt
  always_comb begin : p_src_fmt
    if (req_i.op == CVT_F_F) begin
      src_fmt = (req_i.fmt == FMT_S) ? FMT_D : FMT_S;
    end else begin
      src_fmt = req_i.fmt;
    end
  end

  wh_fpu_misc_class u_class (
      .fmt       (src_fmt),
      .value     (req_i.a),
      .sign      (in_sign),
      .exp_field (in_exp),
      .frac_field(in_frac),
      .cls       (in_cls),
      .resolved  ()
  );

  logic int_signed;
  xlen_t int_ext;
  logic int_neg;
  xlen_t int_mag;
  xlen_t fp_mant;
  logic signed [EXPW_BITS-1:0] fp_exp;
  xlen_t lzc_in;
  logic [LZC_BITS-1:0] lzc_count;

  always_comb begin : p_c1_operand
    int_signed = (req_i.ifmt == INT_W) || (req_i.ifmt == INT_L);
    case (req_i.ifmt)
      INT_W: int_ext = sext32(req_i.a[31:0]);
      INT_WU: int_ext = {32'b0, req_i.a[31:0]};
      INT_L, INT_LU: int_ext = req_i.a;
      default: int_ext = req_i.a;
    endcase
    int_neg = int_signed && int_ext[XLEN-1];
    int_mag = int_neg ? -int_ext : int_ext;
    // The magnitude's leading zeros from ~value for a negative value, in parallel with the
    // negation: equal to those of the magnitude, or one more when it is a power of two
    // (the shift in C2 then carries its one bit out, and the exponent takes the carry)
    fp_mant = {in_cls.normal, in_frac, (XLEN - 1 - FRAC_D_BITS)'(0)};
    fp_exp = signed'(EXPW_BITS'(in_exp)) + signed'(EXPW_BITS'(in_cls.subnormal))
        - ((src_fmt == FMT_S) ? signed'(EXPW_BITS'(BIAS_S)) : signed'(EXPW_BITS'(BIAS_D)));
    if (req_i.op == CVT_F_X) begin
      lzc_in = int_neg ? ~int_ext : int_ext;
    end else begin
      lzc_in = fp_mant;
    end
  end

  wh_fpu_misc_lzc #(
      .WIDTH(XLEN)
  ) u_lzc (
      .in   (lzc_in),
      .count(lzc_count)
  );

  // FP to integer: the integer part I is mant >> (XLEN - 1 - exponent). An overflow is
  // known from the exponent, except where rounding up crosses the limit (ovf_on_inc): the
  // limit 2^31 or 2^32 of W and WU reached from all ones, and any increment of a negative
  // value for WU and LU. A 53-bit significand cannot round across 2^63 or 2^64.
  logic signed [EXPW_BITS-1:0] rshift_raw;
  logic [RSHIFT_BITS-1:0] rshift;
  logic ovf_now;
  logic ovf_on_inc;

  always_comb begin : p_c1_to_int
    ovf_now = 1'b0;
    ovf_on_inc = 1'b0;
    case (req_i.ifmt)
      INT_W: begin
        if (in_sign) begin
          ovf_now = (fp_exp > 31) || (fp_exp == 31 && fp_mant[XLEN-2:32] != '0);
          ovf_on_inc = (fp_exp == 31);
        end else begin
          ovf_now = (fp_exp >= 31);
          ovf_on_inc = (fp_exp == 30) && (fp_mant[XLEN-1:33] == '1);
        end
      end
      INT_WU: begin
        if (in_sign) begin
          ovf_now = (fp_exp >= 0);
          ovf_on_inc = 1'b1;
        end else begin
          ovf_now = (fp_exp >= 32);
          ovf_on_inc = (fp_exp == 31) && (fp_mant[XLEN-1:32] == '1);
        end
      end
      INT_L: begin
        if (in_sign) begin
          ovf_now = (fp_exp > 63) || (fp_exp == 63 && fp_mant[XLEN-2:0] != '0);
        end else begin
          ovf_now = (fp_exp >= 63);
        end
      end
      INT_LU: begin
        if (in_sign) begin
          ovf_now = (fp_exp >= 0);
          ovf_on_inc = 1'b1;
        end else begin
          ovf_now = (fp_exp >= 64);
        end
      end
      default: ;
    endcase
    // Right shift: XLEN - 1 - exponent for an integer result, the denormalization of a
    // binary32 result; clamped so that no set bit is shifted past the sticky field
    if (req_i.op == CVT_X_F) begin
      rshift_raw = signed'(EXPW_BITS'(XLEN - 1)) - fp_exp;
    end else begin
      rshift_raw = signed'(EXPW_BITS'(EMIN_S)) - fp_exp;
    end
    if (rshift_raw <= 0) begin
      rshift = '0;
    end else if (rshift_raw > signed'(EXPW_BITS'(RSHIFT_MAX))) begin
      rshift = RSHIFT_BITS'(RSHIFT_MAX);
    end else begin
      rshift = rshift_raw[RSHIFT_BITS-1:0];
    end
  end

  // Binary64 to binary32: overflow before rounding, the exponent field, and tininess after
  // rounding (a value just below the smallest normal that rounds up to it with an unbounded
  // exponent is not tiny)
  logic unb_increment;
  logic narrow_tiny;
  logic narrow_ovf;
  logic [EXP_S_BITS-1:0] narrow_exp;

  wh_fpu_misc_round u_round_unbounded (
      .rm       (req_i.rm),
      .sign     (in_sign),
      .lsb      (fp_mant[LOW_S]),
      .guard    (fp_mant[LOW_S-1]),
      .sticky   (fp_mant[LOW_S-2:0] != '0),
      .increment(unb_increment),
      .inexact  ()
  );

  always_comb begin : p_c1_narrow
    narrow_ovf = (fp_exp > signed'(EXPW_BITS'(EMAX_S)));
    narrow_tiny = (fp_exp < signed'(EXPW_BITS'(EMIN_S)))
        && !((fp_exp == signed'(EXPW_BITS'(EMIN_S - 1))) && (fp_mant[XLEN-1:LOW_S] == '1)
        && unb_increment);
    narrow_exp = (fp_exp < signed'(EXPW_BITS'(EMIN_S))) ? '0
        : EXP_S_BITS'(fp_exp + signed'(EXPW_BITS'(BIAS_S)));
  end

  // Special operands
  logic spec_nan;
  logic spec_inf;
  logic spec_zero;
  logic res_sign;
  logic left_path;
  logic signed [EXPW_BITS-1:0] left_exp;

  always_comb begin : p_c1_special
    spec_nan = (req_i.op != CVT_F_X) && in_cls.nan;
    spec_inf = (req_i.op == CVT_F_F) && in_cls.infinity;
    spec_zero = (req_i.op == CVT_F_X) ? (int_ext == '0) : in_cls.zero;
    res_sign = (req_i.op == CVT_F_X) ? int_neg : in_sign;
    // Integer to FP and binary32 to binary64 normalize left, the others shift right
    left_path = (req_i.op == CVT_F_X) || (req_i.op == CVT_F_F && req_i.fmt == FMT_D);
    left_exp = ((req_i.op == CVT_F_X) ? signed'(EXPW_BITS'(XLEN - 1)) : fp_exp)
        - signed'(EXPW_BITS'(lzc_count));
  end

  logic c1_valid;
  fp_tag_t c1_tag;
  cvt_op_e c1_op_q;
  fp_fmt_e c1_fmt_q;
  int_fmt_e c1_ifmt_q;
  fp_rm_e c1_rm_q;
  logic c1_sign_q;
  xlen_t c1_mant_q;
  logic [LZC_BITS-1:0] c1_lz_q;
  logic c1_left_q;
  logic signed [EXPW_BITS-1:0] c1_left_exp_q;
  logic [RSHIFT_BITS-1:0] c1_rshift_q;
  logic c1_ovf_now_q;
  logic c1_ovf_on_inc_q;
  logic c1_narrow_ovf_q;
  logic c1_narrow_tiny_q;
  logic [EXP_S_BITS-1:0] c1_narrow_exp_q;
  logic c1_spec_nan_q;
  logic c1_spec_snan_q;
  logic c1_spec_inf_q;
  logic c1_spec_zero_q;

  wh_fpu_misc_stage u_stage_c1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (req_i.valid),
      .tag_i    (req_i.tag),
      .valid_o  (c1_valid),
      .tag_o    (c1_tag)
  );

  always_ff @(posedge clk) begin
    if (req_i.valid) begin
      c1_op_q <= req_i.op;
      c1_fmt_q <= req_i.fmt;
      c1_ifmt_q <= req_i.ifmt;
      c1_rm_q <= req_i.rm;
      c1_sign_q <= res_sign;
      c1_mant_q <= (req_i.op == CVT_F_X) ? int_mag : fp_mant;
      c1_lz_q <= lzc_count;
      c1_left_q <= left_path;
      c1_left_exp_q <= left_exp;
      c1_rshift_q <= rshift;
      c1_ovf_now_q <= ovf_now;
      c1_ovf_on_inc_q <= ovf_on_inc;
      c1_narrow_ovf_q <= narrow_ovf;
      c1_narrow_tiny_q <= narrow_tiny;
      c1_narrow_exp_q <= narrow_exp;
      c1_spec_nan_q <= spec_nan;
      c1_spec_snan_q <= spec_nan && in_cls.snan;
      c1_spec_inf_q <= spec_inf;
      c1_spec_zero_q <= spec_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // C2: normalization or right shift, rounding bits
  // ---------------------------------------------------------------------------
  logic [XLEN:0] left_wide;
  xlen_t left_norm;
  exp_d_t left_biased;
  logic [WIDE_BITS-1:0] right_wide;
  xlen_t right_int;
  xlen_t base;
  logic lsb;
  logic guard;
  logic sticky;

  always_comb begin : p_c2_shift
    left_wide = {1'b0, c1_mant_q} << c1_lz_q;
    // A carry out of the shift is a power of two: its fraction and rounding bits are the
    // zeros below, so only the exponent needs the carry
    left_norm = left_wide[XLEN-1:0];
    // The biased exponent of a normalized result is in range: its low bits are the field
    left_biased = EXP_D_BITS'(c1_left_exp_q + signed'(EXPW_BITS'(left_wide[XLEN]))
        + ((c1_fmt_q == FMT_S) ? signed'(EXPW_BITS'(BIAS_S)) : signed'(EXPW_BITS'(BIAS_D))));
    right_wide = {c1_mant_q, XLEN'(0)} >> c1_rshift_q;
    right_int = right_wide[WIDE_BITS-1:XLEN];
  end

  // The rounded part (base) and its rounding bits. A negative integer result is formed as
  // ~I + !increment = -(I + increment).
  always_comb begin : p_c2_select
    if (c1_op_q == CVT_X_F) begin
      base = c1_sign_q ? ~right_int : right_int;
      lsb = right_int[0];
      guard = right_wide[XLEN-1];
      sticky = (right_wide[XLEN-2:0] != '0);
    end else if (!c1_left_q) begin
      // Binary64 to binary32, denormalized when tiny
      base = XLEN'({c1_narrow_exp_q, right_wide[WIDE_BITS-2-:FRAC_S_BITS]});
      lsb = right_wide[WIDE_BITS-1-FRAC_S_BITS];
      guard = right_wide[WIDE_BITS-2-FRAC_S_BITS];
      sticky = (right_wide[WIDE_BITS-3-FRAC_S_BITS:0] != '0);
    end else if (c1_fmt_q == FMT_S) begin
      base = XLEN'({left_biased[EXP_S_BITS-1:0], left_norm[XLEN-2-:FRAC_S_BITS]});
      lsb = left_norm[LOW_S];
      guard = left_norm[LOW_S-1];
      sticky = (left_norm[LOW_S-2:0] != '0);
    end else begin
      base = XLEN'({left_biased[EXP_D_BITS-1:0], left_norm[XLEN-2-:FRAC_D_BITS]});
      lsb = left_norm[LOW_D];
      guard = left_norm[LOW_D-1];
      sticky = (left_norm[LOW_D-2:0] != '0);
    end
  end

  // Binary64 to binary32 (the only conversion that can overflow or underflow)
  logic narrow;
  assign narrow = (c1_op_q == CVT_F_F) && !c1_left_q;

  // ---------------------------------------------------------------------------
  // C2: rounding, saturation and overflow, result
  // ---------------------------------------------------------------------------
  logic increment;
  logic inexact;
  xlen_t rounded;
  logic int_ovf;
  xlen_t int_max;
  xlen_t int_min;
  xlen_t int_result;
  logic fp_ovf;
  logic ovf_to_inf;
  logic [MAG_BITS-1:0] inf_mag;
  logic [MAG_BITS-1:0] max_mag;
  logic [MAG_BITS-1:0] nan_mag;
  logic [MAG_BITS-1:0] fp_mag;
  logic fp_sign;
  fp_reg_t result;
  logic to_int;
  fp_flags_t flags;

  wh_fpu_misc_round u_round (
      .rm       (c1_rm_q),
      .sign     (c1_sign_q),
      .lsb      (lsb),
      .guard    (guard),
      .sticky   (sticky),
      .increment(increment),
      .inexact  (inexact)
  );

  always_comb begin : p_c3_round
    if (c1_op_q == CVT_X_F && c1_sign_q) begin
      rounded = base + XLEN'(!increment);
    end else begin
      rounded = base + XLEN'(increment);
    end
  end

  // Saturation values of each integer format (W and WU sign-extended from bit 31)
  always_comb begin : p_c3_to_int
    case (c1_ifmt_q)
      INT_W: begin
        int_max = XLEN'(32'h7FFF_FFFF);
        int_min = sext32(32'h8000_0000);
      end
      INT_WU: begin
        int_max = '1;
        int_min = '0;
      end
      INT_L: begin
        int_max = {1'b0, {(XLEN - 1) {1'b1}}};
        int_min = {1'b1, {(XLEN - 1) {1'b0}}};
      end
      INT_LU: begin
        int_max = '1;
        int_min = '0;
      end
      default: begin
        int_max = '1;
        int_min = '0;
      end
    endcase
    int_ovf = c1_ovf_now_q || (c1_ovf_on_inc_q && increment);
    if (c1_spec_nan_q || (int_ovf && !c1_sign_q)) begin
      int_result = int_max;
    end else if (int_ovf) begin
      int_result = int_min;
    end else if (c1_ifmt_q == INT_W || c1_ifmt_q == INT_WU) begin
      int_result = sext32(rounded[31:0]);
    end else begin
      int_result = rounded;
    end
  end

  always_comb begin : p_c3_to_fp
    if (c1_fmt_q == FMT_S) begin
      inf_mag = MAG_BITS'({{EXP_S_BITS{1'b1}}, {FRAC_S_BITS{1'b0}}});
      max_mag = MAG_BITS'({{(EXP_S_BITS - 1) {1'b1}}, 1'b0, {FRAC_S_BITS{1'b1}}});
      nan_mag = MAG_BITS'(CANON_NAN_S[30:0]);
    end else begin
      inf_mag = {{EXP_D_BITS{1'b1}}, {FRAC_D_BITS{1'b0}}};
      max_mag = {{(EXP_D_BITS - 1) {1'b1}}, 1'b0, {FRAC_D_BITS{1'b1}}};
      nan_mag = CANON_NAN_D[62:0];
    end
    fp_ovf = narrow && (c1_narrow_ovf_q || rounded[FRAC_S_BITS+:EXP_S_BITS] == '1);
    case (c1_rm_q)
      RM_RTZ: ovf_to_inf = 1'b0;
      RM_RDN: ovf_to_inf = c1_sign_q;
      RM_RUP: ovf_to_inf = !c1_sign_q;
      RM_RNE, RM_RMM, RM_DYN: ovf_to_inf = 1'b1;
      default: ovf_to_inf = 1'b1;
    endcase
    fp_sign = c1_sign_q;
    if (c1_spec_nan_q) begin
      fp_sign = 1'b0;
      fp_mag = nan_mag;
    end else if (c1_spec_inf_q) begin
      fp_mag = inf_mag;
    end else if (c1_spec_zero_q) begin
      fp_mag = '0;
    end else if (fp_ovf) begin
      fp_mag = ovf_to_inf ? inf_mag : max_mag;
    end else begin
      fp_mag = rounded[MAG_BITS-1:0];
    end
  end

  always_comb begin : p_c3_result
    flags = '0;
    if (c1_op_q == CVT_X_F) begin
      to_int = 1'b1;
      result = int_result;
      flags.nv = c1_spec_nan_q || int_ovf;
      flags.nx = inexact && !flags.nv;
    end else begin
      to_int = 1'b0;
      if (c1_fmt_q == FMT_S) begin
        result = {NAN_BOX, fp_sign, fp_mag[EXP_S_BITS+FRAC_S_BITS-1:0]};
      end else begin
        result = {fp_sign, fp_mag};
      end
      if (c1_spec_nan_q || c1_spec_inf_q || c1_spec_zero_q) begin
        flags.nv = c1_spec_snan_q;
      end else begin
        flags.of = fp_ovf;
        flags.uf = narrow && c1_narrow_tiny_q && inexact;
        flags.nx = inexact || fp_ovf;
      end
    end
  end

  wh_fpu_misc_result u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (c1_valid),
      .tag_i    (c1_tag),
      .to_int_i (to_int),
      .data_i   (result),
      .flags_i  (flags),
      .res_o    (res_o)
  );

endmodule
