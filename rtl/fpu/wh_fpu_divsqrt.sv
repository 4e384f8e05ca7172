// wh_fpu_divsqrt: FP division and square root, binary32 and binary64, correctly rounded.
//
// Function: IDLE takes an operation (ready_o) and registers its decoded operands with the
//   leading-zero counts of their significands. PRE normalizes subnormal significands,
//   forms the result exponent and the initial remainder, and ends special operands (NaN,
//   infinity, zero, negative square root, division by zero) and a divisor that is a power
//   of two (quotient = dividend, exact) early. ITER runs the shared radix-2 SRT recurrence
//   four digits a cycle (wh_fpu_divsqrt_step four times: a radix-16 iteration a cycle)
//   with a carry-save remainder: 7 cycles for binary32 (28 digits), 14 for binary64 (56).
//   REM takes the sign and zero of the final remainder (Q or Q - ulp, sticky); NORM
//   normalizes the quotient and forms the denormalization shift of a subnormal result;
//   DENORM shifts and decides the rounding; ROUND increments, handles overflow and packs
//   the result with its flags (NV, DZ, OF, UF after rounding, NX).
// Latency: req_i in cycle t, res_o in t + 13 (binary32), t + 20 (binary64), t + 6 for a
//   power-of-two divisor, t + 3 for special operands. wake_o one cycle before res_o.
// Handshakes: req_i is taken only while ready_o (nothing in flight). A kill of the
//   operation's mask bit or a flush aborts it in any state (ready_o the next cycle);
//   cleared_i bits are removed every cycle.
module wh_fpu_divsqrt (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill_i,
  input  wh_core_pkg::br_mask_t     cleared_i,
  // Operation (P7)
  input  wh_fpu_pkg::divsqrt_req_t  req_i,
  output logic                      ready_o,
  // Wakeup of the consumers, one cycle before the result
  output logic                      wake_o,
  output wh_fpu_pkg::fp_tag_t       wake_tag_o,
  // Result
  output wh_fpu_pkg::fp_res_t       res_o
);

  import wh_core_pkg::br_mask_t;
  import wh_fpu_pkg::*;
  import wh_execute_pkg::is_killed;

  // Recurrence: remainder and root in a fixed-point frame of FRAC_BITS fraction bits, the
  // remainder with four integer bits (|2w| < 4 for the square root, and the estimate's
  // carry-save error)
  localparam int unsigned FRAC_BITS = 58;
  localparam int unsigned RES_BITS = FRAC_BITS + 4;
  localparam int unsigned ROOT_BITS = FRAC_BITS + 1;
  // Significand with its hidden bit, and the working width of signed exponents
  localparam int unsigned SIG_BITS = FRAC_D_BITS + 1;
  localparam int unsigned LZC_BITS = 7;
  localparam int unsigned EXPW_BITS = 13;
  // Recurrence steps (digits) a cycle, and iteration cycles: binary32 needs 24 bits, a
  // guard bit and one more digit for a quotient below 1/2, binary64 53 + 2; rounded up to
  // whole cycles (28 and 56 digits)
  localparam int unsigned STEPS = 4;
  localparam int unsigned ITER_S = 7;
  localparam int unsigned ITER_D = 14;
  localparam int unsigned COUNT_BITS = 5;
  // Alignment of the operands in the frame: a significand has FRAC_D_BITS fraction bits,
  // so a shift by FRAC_BITS - FRAC_D_BITS - k places it with the weight 2^-k
  localparam int unsigned ALIGN_HALF = FRAC_BITS - FRAC_D_BITS - 1;
  localparam int unsigned ALIGN_QUARTER = FRAC_BITS - FRAC_D_BITS - 2;
  // Denormalization shift: 6 bits (any shift past the significand leaves only sticky bits)
  localparam int unsigned SHIFT_BITS = 6;
  localparam int unsigned SHIFT_MAX = (1 << SHIFT_BITS) - 1;
  // Rounded part of a result: exponent and fraction fields of the binary64 layout
  localparam int unsigned MAG_BITS = EXP_D_BITS + FRAC_D_BITS;
  // Kept bits of the normalized quotient (bit FRAC_BITS-1 is the leading one) below the
  // fraction of each format: the guard bit and the bits of the sticky OR
  localparam int unsigned LOW_D = FRAC_BITS - SIG_BITS;
  localparam int unsigned LOW_S = FRAC_BITS - (FRAC_S_BITS + 1);

  if (ITER_D * STEPS < SIG_BITS + 2 || ITER_S * STEPS < FRAC_S_BITS + 3) begin : g_check_iter
    $fatal(1, "wh_fpu_divsqrt: too few digits for a rounded quotient");
  end
  // Cycles outside the recurrence: IDLE (accept), PRE, REM, NORM, DENORM, ROUND
  if (DIVSQRT_LATENCY_S != ITER_S + 6 || DIVSQRT_LATENCY_D != ITER_D + 6
      || DIVSQRT_LATENCY_POW2 != 6 || DIVSQRT_LATENCY_SPECIAL != 3) begin : g_check_latency
    $fatal(1, "wh_fpu_divsqrt: the package's latencies do not match the sequence");
  end
  if (ITER_D * STEPS > FRAC_BITS || ITER_D >= (1 << COUNT_BITS)) begin : g_check_frame
    $fatal(1, "wh_fpu_divsqrt: the frame or the counter is too narrow for the digits");
  end

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PRE,
    ST_ITER,
    ST_REM,
    ST_NORM,
    ST_DENORM,
    ST_ROUND
  } ds_state_e;

  ds_state_e state_q;
  ds_state_e state_d;
  br_mask_t mask_q;
  logic killed;
  logic accept;

  always_comb begin : p_control
    killed = is_killed(mask_q, kill_i);
    ready_o = (state_q == ST_IDLE);
    accept = ready_o && req_i.valid && !is_killed(req_i.tag.br_mask, kill_i);
  end

  // ---------------------------------------------------------------------------
  // IDLE: operand decode and leading-zero counts
  // ---------------------------------------------------------------------------
  logic in_a_sign;
  logic in_b_sign;
  exp_d_t in_a_exp;
  exp_d_t in_b_exp;
  frac_d_t in_a_frac;
  frac_d_t in_b_frac;
  fp_class_t in_a_cls;
  fp_class_t in_b_cls;
  logic [LZC_BITS-1:0] in_a_lz;
  logic [LZC_BITS-1:0] in_b_lz;

  wh_fpu_misc_class u_class_a (
      .fmt       (req_i.fmt),
      .value     (req_i.a),
      .sign      (in_a_sign),
      .exp_field (in_a_exp),
      .frac_field(in_a_frac),
      .cls       (in_a_cls),
      .resolved  ()
  );

  wh_fpu_misc_class u_class_b (
      .fmt       (req_i.fmt),
      .value     (req_i.b),
      .sign      (in_b_sign),
      .exp_field (in_b_exp),
      .frac_field(in_b_frac),
      .cls       (in_b_cls),
      .resolved  ()
  );

  wh_fpu_misc_lzc #(
      .WIDTH(SIG_BITS)
  ) u_lzc_a (
      .in   ({!in_a_cls.subnormal, in_a_frac}),
      .count(in_a_lz)
  );

  wh_fpu_misc_lzc #(
      .WIDTH(SIG_BITS)
  ) u_lzc_b (
      .in   ({!in_b_cls.subnormal, in_b_frac}),
      .count(in_b_lz)
  );

  // Operation and operands, registered at accept
  wh_core_pkg::preg_t pdst_q;
  wh_core_pkg::rob_idx_t rob_idx_q;
  divsqrt_op_e op_q;
  fp_fmt_e fmt_q;
  fp_rm_e rm_q;
  logic a_sign_q;
  logic b_sign_q;
  exp_d_t a_exp_q;
  exp_d_t b_exp_q;
  logic [SIG_BITS-1:0] a_sig_q;
  logic [SIG_BITS-1:0] b_sig_q;
  fp_class_t a_cls_q;
  fp_class_t b_cls_q;
  logic [LZC_BITS-1:0] a_lz_q;
  logic [LZC_BITS-1:0] b_lz_q;

  // A divisor is normal when it is none of the other classes
  (* unused *) logic unused_b_class;
  assign unused_b_class = b_cls_q.normal;

  // ---------------------------------------------------------------------------
  // PRE: normalization, exponent, initial remainder, special operands
  // ---------------------------------------------------------------------------
  logic is_sqrt;
  logic [SIG_BITS-1:0] a_norm;
  logic [SIG_BITS-1:0] b_norm;
  logic signed [EXPW_BITS-1:0] bias;
  logic signed [EXPW_BITS-1:0] a_exp_unb;
  logic signed [EXPW_BITS-1:0] b_exp_unb;
  logic signed [EXPW_BITS-1:0] pre_exp;
  logic pre_pow2;
  logic [RES_BITS-1:0] pre_sum;
  logic [RES_BITS-1:0] pre_carry;
  logic [ROOT_BITS-1:0] pre_root;

  always_comb begin : p_pre_datapath
    is_sqrt = (op_q == DS_SQRT);
    a_norm = a_sig_q << a_lz_q;
    b_norm = b_sig_q << b_lz_q;
    bias = (fmt_q == FMT_S) ? EXPW_BITS'(BIAS_S) : EXPW_BITS'(BIAS_D);
    // A subnormal's exponent is that of the smallest normal, less its normalization shift
    a_exp_unb = signed'(EXPW_BITS'(a_exp_q)) + signed'(EXPW_BITS'(a_cls_q.subnormal)) - bias
        - signed'(EXPW_BITS'(a_lz_q));
    b_exp_unb = signed'(EXPW_BITS'(b_exp_q)) + signed'(EXPW_BITS'(b_cls_q.subnormal)) - bias
        - signed'(EXPW_BITS'(b_lz_q));
    pre_exp = is_sqrt ? (a_exp_unb >>> 1) : (a_exp_unb - b_exp_unb);
    pre_pow2 = !is_sqrt && (b_norm[SIG_BITS-2:0] == '0);
    // Division: w0 = X/4 (X the dividend significand in [1, 2)), d = D/2. Square root: the
    // operand scaled into [1/4, 1) by an even exponent (M/2 for an odd one, M/4 for an
    // even one) and w0 = x - 1 with the -1 as the initial carry, so that no adder is needed
    if (is_sqrt) begin
      pre_sum = RES_BITS'(a_norm) << (a_exp_unb[0] ? ALIGN_HALF : ALIGN_QUARTER);
      pre_carry = '1;
      pre_carry[FRAC_BITS-1:0] = '0;
      pre_root = '0;
      pre_root[FRAC_BITS] = 1'b1;
    end else if (pre_pow2) begin
      // Quotient X/2 exactly, zero remainder
      pre_sum = '0;
      pre_carry = '0;
      pre_root = ROOT_BITS'(a_norm) << ALIGN_HALF;
    end else begin
      pre_sum = RES_BITS'(a_norm) << ALIGN_QUARTER;
      pre_carry = '0;
      pre_root = '0;
    end
  end

  logic spec_nan;
  logic spec_inf;
  logic spec_zero;
  fp_flags_t spec_flags;
  logic res_sign;

  always_comb begin : p_pre_special
    spec_flags = '0;
    if (is_sqrt) begin
      res_sign = a_sign_q;
      spec_nan = a_cls_q.nan || (a_sign_q && !a_cls_q.zero);
      spec_inf = a_cls_q.infinity && !a_sign_q;
      spec_zero = a_cls_q.zero;
      spec_flags.nv = a_cls_q.snan || (a_sign_q && !a_cls_q.zero && !a_cls_q.nan);
    end else begin
      res_sign = a_sign_q ^ b_sign_q;
      spec_nan = a_cls_q.nan || b_cls_q.nan || (a_cls_q.zero && b_cls_q.zero)
          || (a_cls_q.infinity && b_cls_q.infinity);
      spec_inf = (a_cls_q.infinity && !b_cls_q.infinity) || (b_cls_q.zero && !a_cls_q.zero);
      spec_zero = (a_cls_q.zero && !b_cls_q.zero) || (b_cls_q.infinity && !a_cls_q.infinity);
      spec_flags.nv = a_cls_q.snan || b_cls_q.snan
          || (a_cls_q.zero && b_cls_q.zero) || (a_cls_q.infinity && b_cls_q.infinity);
      spec_flags.dz = b_cls_q.zero && (a_cls_q.normal || a_cls_q.subnormal);
    end
  end

  // ---------------------------------------------------------------------------
  // ITER: STEPS recurrence steps a cycle
  // ---------------------------------------------------------------------------
  logic [RES_BITS-1:0] divisor_q;
  logic [RES_BITS-1:0] sum_q;
  logic [RES_BITS-1:0] carry_q;
  logic [ROOT_BITS-1:0] root_q;
  logic [ROOT_BITS-1:0] root_m_q;
  logic [ROOT_BITS-1:0] pos_q;
  logic [COUNT_BITS-1:0] count_q;
  // Remainder and root forms between the steps of one cycle (index 0: the registers)
  logic [STEPS:0][RES_BITS-1:0] chain_sum;
  logic [STEPS:0][RES_BITS-1:0] chain_carry;
  logic [STEPS:0][ROOT_BITS-1:0] chain_root;
  logic [STEPS:0][ROOT_BITS-1:0] chain_root_m;

  assign chain_sum[0] = sum_q;
  assign chain_carry[0] = carry_q;
  assign chain_root[0] = root_q;
  assign chain_root_m[0] = root_m_q;

  for (genvar k = 0; k < STEPS; k++) begin : g_step
    wh_fpu_divsqrt_step #(
        .RES_BITS (RES_BITS),
        .FRAC_BITS(FRAC_BITS)
    ) u_step (
        .sqrt    (is_sqrt),
        .divisor (divisor_q),
        .sum_i   (chain_sum[k]),
        .carry_i (chain_carry[k]),
        .sum_o   (chain_sum[k+1]),
        .carry_o (chain_carry[k+1]),
        .root_i  (chain_root[k]),
        .root_m_i(chain_root_m[k]),
        .pos_i   (pos_q >> k),
        .root_o  (chain_root[k+1]),
        .root_m_o(chain_root_m[k+1])
    );
  end

  // ---------------------------------------------------------------------------
  // REM: sign and zero of the final remainder
  // ---------------------------------------------------------------------------
  // A negative remainder means the quotient (root) is one unit in its last digit too large:
  // the result is QM, and its remainder w + d (division) or w + 2*QM + ulp (square root; ulp
  // is the last digit's weight) decides the sticky bit. Zero tests are on the
  // carry-save forms: a + b = 0 modulo 2^n exactly when a ^ b = (a | b) << 1.
  logic [RES_BITS-1:0] rem_value;
  logic rem_neg;
  logic [RES_BITS-1:0] corr;
  logic [RES_BITS-1:0] corr_sum;
  logic [RES_BITS-1:0] corr_carry;
  logic rem_zero;
  logic corr_zero;

  always_comb begin : p_rem
    rem_value = sum_q + carry_q;
    rem_neg = rem_value[RES_BITS-1];
    corr = '0;
    if (is_sqrt) begin
      corr[FRAC_BITS-STEPS*((fmt_q == FMT_S) ? ITER_S : ITER_D)] = 1'b1;
      corr = corr | (RES_BITS'(root_m_q) << 1);
    end else begin
      corr = divisor_q;
    end
    corr_sum = sum_q ^ carry_q ^ corr;
    corr_carry = {(sum_q[RES_BITS-2:0] & carry_q[RES_BITS-2:0])
          | (sum_q[RES_BITS-2:0] & corr[RES_BITS-2:0])
          | (carry_q[RES_BITS-2:0] & corr[RES_BITS-2:0]), 1'b0};
    rem_zero = ((sum_q ^ carry_q) == ((sum_q | carry_q) << 1));
    corr_zero = ((corr_sum ^ corr_carry) == ((corr_sum | corr_carry) << 1));
  end

  // ---------------------------------------------------------------------------
  // NORM: leading one of the quotient, biased exponent, denormalization shift
  // ---------------------------------------------------------------------------
  // The quotient X/(2D) lies in (1/4, 1): below 1/2 it is shifted up by one and the
  // exponent decremented. The root lies in [1/2, 1).
  logic sticky_q;
  logic res_sign_q;
  logic signed [EXPW_BITS-1:0] exp_q;
  logic [FRAC_BITS-1:0] norm_mant;
  logic signed [EXPW_BITS-1:0] norm_exp;
  logic signed [EXPW_BITS-1:0] denorm_amount;
  logic [SHIFT_BITS-1:0] norm_shift;

  always_comb begin : p_norm
    if (root_q[FRAC_BITS-1]) begin
      norm_mant = root_q[FRAC_BITS-1:0];
      norm_exp = exp_q + bias;
    end else begin
      norm_mant = {root_q[FRAC_BITS-2:0], 1'b0};
      norm_exp = exp_q + bias - EXPW_BITS'(1);
    end
    // A biased exponent below 1 is a subnormal result: shift right by 1 - exponent
    denorm_amount = EXPW_BITS'(1) - norm_exp;
    if (norm_exp > 0) begin
      norm_shift = '0;
    end else if (denorm_amount > signed'(EXPW_BITS'(SHIFT_MAX))) begin
      norm_shift = SHIFT_BITS'(SHIFT_MAX);
    end else begin
      norm_shift = denorm_amount[SHIFT_BITS-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // DENORM: denormalization shift and rounding decision
  // ---------------------------------------------------------------------------
  logic [FRAC_BITS-1:0] mant_q;
  logic [SHIFT_BITS-1:0] shift_q;
  logic [FRAC_BITS-1:0] den_mant;
  logic den_lost;
  logic den_lsb;
  logic den_guard;
  logic den_sticky;
  logic den_increment;
  logic den_inexact;
  logic den_tiny;
  logic den_overflow;
  exp_d_t den_exp_field;
  logic [MAG_BITS-1:0] den_base;

  always_comb begin : p_denorm
    den_mant = mant_q >> shift_q;
    den_lost = ((mant_q & ~({FRAC_BITS{1'b1}} << shift_q)) != '0);
    if (fmt_q == FMT_S) begin
      den_lsb = den_mant[LOW_S];
      den_guard = den_mant[LOW_S-1];
      den_sticky = (den_mant[LOW_S-2:0] != '0) || den_lost || sticky_q;
    end else begin
      den_lsb = den_mant[LOW_D];
      den_guard = den_mant[LOW_D-1];
      den_sticky = (den_mant[LOW_D-2:0] != '0) || den_lost || sticky_q;
    end
  end

  wh_fpu_misc_round u_round (
      .rm       (rm_q),
      .sign     (res_sign_q),
      .lsb      (den_lsb),
      .guard    (den_guard),
      .sticky   (den_sticky),
      .increment(den_increment),
      .inexact  (den_inexact)
  );


  // The rounding increment is added to the exponent and fraction fields together, so that
  // a carry out of the fraction raises the exponent (a subnormal becomes normal).
  // Tininess after rounding: a result below the smallest normal is tiny unless rounding it
  // with an unbounded exponent reaches that normal. A quotient of two p-bit significands
  // never rounds up to the next power of two: for X >= D, 2 - X/D = (2D - X)/D and for
  // X < D, 2 - 2X/D = 2(D - X)/D, both above 2^(1-p) unless D = 1 (an exact quotient),
  // so an inexact quotient stays below the largest p-bit significand and rounding reaches
  // at most it. A root is never tiny. So a result with a biased exponent below 1 is tiny,
  // without a second rounding.
  always_comb begin : p_base
    den_exp_field = (exp_q > 0) ? exp_q[EXP_D_BITS-1:0] : '0;
    den_tiny = (exp_q <= 0);
    if (fmt_q == FMT_S) begin
      den_overflow = (exp_q >= EXPW_BITS'((1 << EXP_S_BITS) - 1));
      den_base = MAG_BITS'({den_exp_field[EXP_S_BITS-1:0], den_mant[FRAC_BITS-2-:FRAC_S_BITS]});
    end else begin
      den_overflow = (exp_q >= EXPW_BITS'((1 << EXP_D_BITS) - 1));
      den_base = {den_exp_field, den_mant[FRAC_BITS-2-:FRAC_D_BITS]};
    end
  end

  // ---------------------------------------------------------------------------
  // ROUND: increment, overflow, special results, packing
  // ---------------------------------------------------------------------------
  logic [MAG_BITS-1:0] base_q;
  logic increment_q;
  logic inexact_q;
  logic tiny_q;
  logic overflow_q;
  logic special_q;
  logic spec_nan_q;
  logic spec_inf_q;
  fp_flags_t spec_flags_q;
  logic [MAG_BITS-1:0] rnd_mag;
  logic rnd_overflow;
  logic ovf_to_inf;
  logic [MAG_BITS-1:0] inf_mag;
  logic [MAG_BITS-1:0] max_mag;
  logic [MAG_BITS-1:0] nan_mag;
  logic out_sign;
  logic [MAG_BITS-1:0] out_mag;
  fp_flags_t out_flags;
  fp_reg_t out_data;

  always_comb begin : p_round
    rnd_mag = base_q + MAG_BITS'(increment_q);
    if (fmt_q == FMT_S) begin
      rnd_overflow = overflow_q || (rnd_mag[FRAC_S_BITS+:EXP_S_BITS] == '1);
      inf_mag = MAG_BITS'({{EXP_S_BITS{1'b1}}, {FRAC_S_BITS{1'b0}}});
      max_mag = MAG_BITS'({{(EXP_S_BITS - 1) {1'b1}}, 1'b0, {FRAC_S_BITS{1'b1}}});
      nan_mag = MAG_BITS'(CANON_NAN_S[30:0]);
    end else begin
      rnd_overflow = overflow_q || (rnd_mag[FRAC_D_BITS+:EXP_D_BITS] == '1);
      inf_mag = {{EXP_D_BITS{1'b1}}, {FRAC_D_BITS{1'b0}}};
      max_mag = {{(EXP_D_BITS - 1) {1'b1}}, 1'b0, {FRAC_D_BITS{1'b1}}};
      nan_mag = CANON_NAN_D[62:0];
    end
    case (rm_q)
      RM_RTZ: ovf_to_inf = 1'b0;
      RM_RDN: ovf_to_inf = res_sign_q;
      RM_RUP: ovf_to_inf = !res_sign_q;
      RM_RNE, RM_RMM, RM_DYN: ovf_to_inf = 1'b1;
      default: ovf_to_inf = 1'b1;
    endcase
  end

  always_comb begin : p_pack
    out_sign = res_sign_q;
    out_flags = '0;
    if (special_q) begin
      out_flags = spec_flags_q;
      if (spec_nan_q) begin
        out_sign = 1'b0;
        out_mag = nan_mag;
      end else if (spec_inf_q) begin
        out_mag = inf_mag;
      end else begin
        out_mag = '0;
      end
    end else if (rnd_overflow) begin
      out_flags.of = 1'b1;
      out_flags.nx = 1'b1;
      out_mag = ovf_to_inf ? inf_mag : max_mag;
    end else begin
      out_flags.nx = inexact_q;
      out_flags.uf = tiny_q && inexact_q;
      out_mag = rnd_mag;
    end
    if (fmt_q == FMT_S) begin
      out_data = {NAN_BOX, out_sign, out_mag[EXP_S_BITS+FRAC_S_BITS-1:0]};
    end else begin
      out_data = {out_sign, out_mag};
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_comb begin : p_next_state
    state_d = state_q;
    case (state_q)
      ST_IDLE: if (accept) state_d = ST_PRE;
      ST_PRE: begin
        if (spec_nan || spec_inf || spec_zero) begin
          state_d = ST_ROUND;
        end else if (pre_pow2) begin
          state_d = ST_REM;
        end else begin
          state_d = ST_ITER;
        end
      end
      ST_ITER: if (count_q == '0) state_d = ST_REM;
      ST_REM: state_d = ST_NORM;
      ST_NORM: state_d = ST_DENORM;
      ST_DENORM: state_d = ST_ROUND;
      ST_ROUND: state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
    if (state_q != ST_IDLE && killed) begin
      state_d = ST_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Operation and operands: taken at accept; the mask loses cleared bits every cycle
  always_ff @(posedge clk) begin
    if (accept) begin
      mask_q <= req_i.tag.br_mask & ~cleared_i;
      pdst_q <= req_i.tag.pdst;
      rob_idx_q <= req_i.tag.rob_idx;
      op_q <= req_i.op;
      fmt_q <= req_i.fmt;
      rm_q <= req_i.rm;
      a_sign_q <= in_a_sign;
      b_sign_q <= in_b_sign;
      a_exp_q <= in_a_exp;
      b_exp_q <= in_b_exp;
      a_sig_q <= {!in_a_cls.subnormal, in_a_frac};
      b_sig_q <= {!in_b_cls.subnormal, in_b_frac};
      a_cls_q <= in_a_cls;
      b_cls_q <= in_b_cls;
      a_lz_q <= in_a_lz;
      b_lz_q <= in_b_lz;
    end else begin
      mask_q <= mask_q & ~cleared_i;
    end
  end

  // Recurrence state: set up in PRE, STEPS digits a cycle in ITER, the selected quotient in
  // REM
  always_ff @(posedge clk) begin
    case (state_q)
      ST_PRE: begin
        divisor_q <= RES_BITS'(b_norm) << ALIGN_HALF;
        sum_q <= pre_sum;
        carry_q <= pre_carry;
        root_q <= pre_root;
        root_m_q <= '0;
        pos_q <= ROOT_BITS'(1) << (FRAC_BITS - 1);
        count_q <= (fmt_q == FMT_S) ? COUNT_BITS'(ITER_S - 1) : COUNT_BITS'(ITER_D - 1);
        exp_q <= pre_exp;
        res_sign_q <= res_sign;
        special_q <= spec_nan || spec_inf || spec_zero;
        spec_nan_q <= spec_nan;
        spec_inf_q <= spec_inf;
        spec_flags_q <= spec_flags;
      end
      ST_ITER: begin
        sum_q <= chain_sum[STEPS];
        carry_q <= chain_carry[STEPS];
        root_q <= chain_root[STEPS];
        root_m_q <= chain_root_m[STEPS];
        pos_q <= pos_q >> STEPS;
        count_q <= count_q - 1'b1;
      end
      ST_REM: begin
        root_q <= rem_neg ? root_m_q : root_q;
        sticky_q <= rem_neg ? !corr_zero : !rem_zero;
      end
      ST_NORM: begin
        mant_q <= norm_mant;
        exp_q <= norm_exp;
        shift_q <= norm_shift;
      end
      ST_DENORM: begin
        base_q <= den_base;
        increment_q <= den_increment;
        inexact_q <= den_inexact;
        tiny_q <= den_tiny;
        overflow_q <= den_overflow;
      end
      ST_IDLE, ST_ROUND: ;
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Wakeup and result
  // ---------------------------------------------------------------------------
  always_comb begin : p_wake
    wake_o = (state_q == ST_ROUND) && !killed;
    wake_tag_o.pdst = pdst_q;
    wake_tag_o.rob_idx = rob_idx_q;
    wake_tag_o.br_mask = mask_q & ~cleared_i;
  end

  wh_fpu_misc_result u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (wake_o),
      .tag_i    (wake_tag_o),
      .to_int_i (1'b0),
      .data_i   (out_data),
      .flags_i  (out_flags),
      .res_o    (res_o)
  );

endmodule
