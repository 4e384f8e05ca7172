// wh_fpu_fma_round: normalization, rounding and result selection of the FMA pipe (stage 4).
//
// Function: shifts the magnitude so that window bit pos_i lands on the significand's
//   hidden bit (it is the leading one, or the minimum normal exponent's place, whichever
//   is higher: a subnormal result has a zero hidden bit), and ORs every bit below the
//   shifter's output into the sticky bit. Rounds at bit 0 (binary64) or bit 29 (binary32)
//   of the significand in the given mode, adds the carry into the exponent, and detects
//   overflow (infinity or the largest finite number by mode and sign) and underflow:
//   tininess after rounding, from a second rounding of a subnormal result one bit lower
//   (the unbounded exponent range), flagged when also inexact. Exact zeros take the sign
//   fixed in stage 1, special results replace the rest. Packs binary32 NaN-boxed.
// Latency: combinational (stage 4); its outputs are the result register's inputs.
// Handshakes: none.
module wh_fpu_fma_round (
  // Sum from stage 3
  input  wh_fpu_pkg::fma_win_t     mag_i,
  input  wh_fpu_pkg::fma_pos_t     pos_i,
  input  wh_fpu_pkg::fma_exp_t     exp_base_i,  // biased exponent of window bit 0
  input  logic                     sticky_i,  // addend bits below the window
  input  logic                     zero_i,
  input  wh_fpu_pkg::fma_rnd_ctl_t ctl_i,
  // Result
  output wh_fpu_pkg::fp_reg_t      data_o,
  output wh_fpu_pkg::fp_flags_t    flags_o
);

  import wh_fpu_pkg::*;

  localparam int unsigned LOW_S = FMA_SIG_W - FRAC_S_BITS - 1;  // significand bits below binary32's
  localparam int unsigned SHIFT_IN_W = FMA_WIN_W + FMA_NORM_W - 1;
  localparam fma_exp_t EXP_OVF_D = fma_exp_t'((1 << EXP_D_BITS) - 1);
  localparam fma_exp_t EXP_OVF_S = fma_exp_t'((1 << EXP_S_BITS) - 1);

  // -------------------------------------------------------------------------
  // Normalization: norm[FMA_NORM_W-1] is window bit pos_i
  // -------------------------------------------------------------------------
  logic [SHIFT_IN_W-1:0] shift_in;
  logic [FMA_NORM_W-1:0] norm;
  fma_win_t below_mask;  // window bits that land below norm[0]
  logic below;

  always_comb begin : p_normalize
    shift_in = {mag_i, (FMA_NORM_W - 1)'(0)};
    norm = FMA_NORM_W'(shift_in >> pos_i);
    for (int unsigned i = 0; i < FMA_WIN_W; i++) begin
      below_mask[i] = (pos_i > FMA_POS_W'(i + FMA_NORM_W - 1));
    end
    below = ((mag_i & below_mask) != '0) || sticky_i;
  end

  // -------------------------------------------------------------------------
  // Rounding at the format's precision, and one bit lower for the tininess check
  // -------------------------------------------------------------------------
  logic fmt_s;
  fma_sig_t sig;  // significand before rounding (binary32 in its upper 24 bits)
  logic guard;
  logic sticky;
  logic lsb;
  logic alt_ones;  // one bit lower: the significand is all ones
  logic alt_guard;
  logic alt_sticky;
  logic alt_lsb;

  always_comb begin : p_round_bits
    logic [LOW_S-1:0] low_s;
    fmt_s = (ctl_i.fmt == FMT_S);
    low_s = norm[LOW_S:1];
    if (fmt_s) begin
      sig = {norm[FMA_NORM_W-1-:FRAC_S_BITS+1], LOW_S'(0)};
      lsb = norm[FMA_NORM_W-1-FRAC_S_BITS];
      guard = norm[LOW_S+1];
      sticky = (low_s != '0) || norm[0] || below;
      alt_ones = (norm[FMA_NORM_W-2-:FRAC_S_BITS+1] == '1);
      alt_lsb = norm[LOW_S+1];
      alt_guard = norm[LOW_S];
      alt_sticky = (low_s[LOW_S-2:0] != '0) || norm[0] || below;
    end else begin
      sig = norm[FMA_NORM_W-1-:FMA_SIG_W];
      lsb = norm[2];
      guard = norm[1];
      sticky = norm[0] || below;
      alt_ones = (norm[FMA_NORM_W-2:1] == '1);
      alt_lsb = norm[1];
      alt_guard = norm[0];
      alt_sticky = below;
    end
  end

  logic up;
  logic inexact;
  logic [FMA_SIG_W:0] rounded;  // with the carry out of the significand
  logic normal;
  logic tiny;
  fma_exp_t exp_norm;
  fma_exp_t exp_ovf;
  logic exp_carry_ovf;  // exponent overflows with the rounding carry
  logic exp_ovf_now;  // exponent overflows without it
  logic [EXP_D_BITS-1:0] exp_out;
  logic overflow;

  logic alt_up;

  wh_fpu_misc_round u_round (
      .rm       (ctl_i.rm),
      .sign     (ctl_i.sign),
      .lsb      (lsb),
      .guard    (guard),
      .sticky   (sticky),
      .increment(up),
      .inexact  (inexact)
  );

  wh_fpu_misc_round u_round_alt (
      .rm       (ctl_i.rm),
      .sign     (ctl_i.sign),
      .lsb      (alt_lsb),
      .guard    (alt_guard),
      .sticky   (alt_sticky),
      .increment(alt_up),
      .inexact  ()
  );

  always_comb begin : p_round
    logic [FMA_SIG_W-1:0] fill;
    // binary32: ones below the rounding position carry the increment up to it
    fill = fmt_s ? FMA_SIG_W'({LOW_S{1'b1}}) : '0;
    rounded = up ? ({1'b0, sig | fill} + 1'b1) : {1'b0, sig};
    normal = norm[FMA_NORM_W-1];
    // Tiny after rounding: below the minimum normal, and not rounded up to it with the
    // exponent range unbounded
    tiny = !normal && !(norm[FMA_NORM_W-2] && alt_ones && alt_up);
    exp_norm = exp_base_i + fma_exp_t'({1'b0, pos_i});
    exp_ovf = fmt_s ? EXP_OVF_S : EXP_OVF_D;
    exp_ovf_now = (exp_norm >= exp_ovf);
    exp_carry_ovf = (exp_norm >= exp_ovf - fma_exp_t'(1));
    overflow = normal && (rounded[FMA_SIG_W] ? exp_carry_ovf : exp_ovf_now);
    // A subnormal becomes the minimum normal (biased exponent 1) when rounding carries
    // into the hidden bit
    if (normal) begin
      exp_out = EXP_D_BITS'(exp_norm + fma_exp_t'({1'b0, rounded[FMA_SIG_W]}));
    end else begin
      exp_out = EXP_D_BITS'(rounded[FMA_SIG_W-1]);
    end
  end

  // -------------------------------------------------------------------------
  // Result selection and packing
  // -------------------------------------------------------------------------
  logic ovf_to_inf;

  always_comb begin : p_result
    logic res_sign;
    logic [EXP_D_BITS-1:0] res_exp;
    logic [FRAC_D_BITS-1:0] res_frac;
    ovf_to_inf = (ctl_i.rm == RM_RNE) || (ctl_i.rm == RM_RMM) ||
        ((ctl_i.rm == RM_RUP) && !ctl_i.sign) || ((ctl_i.rm == RM_RDN) && ctl_i.sign);
    flags_o = '0;
    res_sign = ctl_i.sign;
    if (ctl_i.special.valid) begin
      // Canonical NaN: the quiet bit alone; an infinity otherwise
      res_sign = ctl_i.special.nan ? 1'b0 : ctl_i.special.inf_sign;
      res_exp = '1;
      res_frac = {ctl_i.special.nan, (FRAC_D_BITS - 1)'(0)};
      flags_o.nv = ctl_i.special.nv;
    end else if (zero_i) begin
      res_sign = ctl_i.zero_sign;
      res_exp = '0;
      res_frac = '0;
    end else if (overflow) begin
      res_exp = ovf_to_inf ? '1 : EXP_D_BITS'(EXP_OVF_D - fma_exp_t'(1));
      res_frac = ovf_to_inf ? '0 : '1;
      flags_o.of = 1'b1;
      flags_o.nx = 1'b1;
    end else begin
      res_exp = exp_out;
      res_frac = rounded[FRAC_D_BITS-1:0];
      flags_o.nx = inexact;
      flags_o.uf = tiny && inexact;
    end
    // binary32 takes the low exponent bits (all ones for infinity and NaN, the largest
    // finite exponent below that) and the upper fraction bits
    if (fmt_s) begin
      data_o = {NAN_BOX, res_sign, res_exp[EXP_S_BITS-1:0], res_frac[FRAC_D_BITS-1-:FRAC_S_BITS]};
    end else begin
      data_o = {res_sign, res_exp, res_frac};
    end
  end

endmodule
