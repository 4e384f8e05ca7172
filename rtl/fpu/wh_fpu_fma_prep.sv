// wh_fpu_fma_prep: operand decode, special cases and alignment control of the FMA pipe
//   (stage 1).
//
// Function: maps the operation onto +-(x * y) +- z: the FMA forms take (a, b, c), ADD and
//   SUB (a, 1.0, b), MUL (a, b) with no addend. Decodes the operands (NaN-boxing, class),
//   fixes the special results (canonical NaN for a NaN operand, an infinity times zero,
//   or infinities of opposite effective signs; an infinity otherwise) and the invalid
//   flag: a signalling NaN operand, infinity times zero (also when the addend is a quiet
//   NaN, as the RISC-V F chapter requires), or the difference of infinities. For the
//   finite datapath it computes the addend's alignment shift in the window, whether the
//   addend dominates (then the product, if not zero, is replaced by a one at window bit
//   0 that only sets the sticky bit), the effective subtraction, the biased exponent of
//   window bit 0, and the window position of the minimum normal exponent.
// Latency: combinational (stage 1).
// Handshakes: none.
module wh_fpu_fma_prep (
  // Operation in stage 1
  input  wh_fpu_pkg::fma_op_e    op_i,
  input  wh_fpu_pkg::fp_fmt_e    fmt_i,
  input  wh_fpu_pkg::fp_rm_e     rm_i,
  input  wh_fpu_pkg::fp_reg_t    a_i,
  input  wh_fpu_pkg::fp_reg_t    b_i,
  input  wh_fpu_pkg::fp_reg_t    c_i,
  // Multiplier operands and the addend's significand (zero when there is no addend)
  output wh_fpu_pkg::fma_sig_t   x_sig_o,
  output wh_fpu_pkg::fma_sig_t   y_sig_o,
  output wh_fpu_pkg::fma_sig_t   z_sig_o,
  // Alignment: right shift of the addend from its position at zero shift, saturated
  output wh_fpu_pkg::fma_pos_t   shift_o,
  output logic                   sub_o,    // effective subtraction
  output logic                   proxy_o,  // product replaced by its sticky proxy
  // Window position of the minimum normal exponent of the format (may lie outside)
  output wh_fpu_pkg::fma_exp_t   emin_pos_o,
  // Rounding control and special result
  output wh_fpu_pkg::fma_rnd_ctl_t ctl_o
);

  import wh_fpu_pkg::*;

  localparam int unsigned SHIFT_MAX = (1 << FMA_POS_W) - 1;
  // Exponent offsets of window bit 0: below the product's least significant bit, or below
  // the addend's at zero shift
  localparam int signed PROD_BASE = 2 * (FMA_SIG_W - 1) + FMA_PROD_LSB;
  localparam int signed ADD_BASE = (FMA_SIG_W - 1) + FMA_ADD_LSB;
  localparam int signed SHIFT_OFFSET = ADD_BASE - PROD_BASE;
  localparam int signed BIAS_D = 1023;
  localparam int signed BIAS_S = 127;

  localparam fma_opnd_t ONE = '{
      sign: 1'b0,
      exp: '0,
      sig: {1'b1, (FMA_SIG_W - 1)'(0)},
      zero: 1'b0,
      infinity: 1'b0,
      nan: 1'b0,
      snan: 1'b0
  };

  fma_opnd_t a_op;
  fma_opnd_t b_op;
  fma_opnd_t c_op;

  wh_fpu_fma_unpack u_unpack_a (
      .fmt  (fmt_i),
      .value(a_i),
      .opnd (a_op)
  );

  wh_fpu_fma_unpack u_unpack_b (
      .fmt  (fmt_i),
      .value(b_i),
      .opnd (b_op)
  );

  wh_fpu_fma_unpack u_unpack_c (
      .fmt  (fmt_i),
      .value(c_i),
      .opnd (c_op)
  );

  // Operation onto +-(x * y) +- z
  logic add_sub;    // ADD, SUB: y is 1.0, z is b
  logic has_addend;  // not MUL
  logic neg_prod;
  logic neg_add;
  fma_opnd_t x;
  fma_opnd_t y;
  fma_opnd_t z;
  logic prod_sign;
  logic add_sign;

  always_comb begin : p_operands
    add_sub = (op_i == FMA_ADD) || (op_i == FMA_SUB);
    has_addend = (op_i != FMA_MUL);
    neg_prod = (op_i == FMA_NMSUB) || (op_i == FMA_NMADD);
    neg_add = (op_i == FMA_MSUB) || (op_i == FMA_NMADD) || (op_i == FMA_SUB);
    x = a_op;
    y = add_sub ? ONE : b_op;
    z = add_sub ? b_op : c_op;
    prod_sign = x.sign ^ y.sign ^ neg_prod;
    // Without an addend an exact zero keeps the product's sign
    add_sign = has_addend ? (z.sign ^ neg_add) : prod_sign;
  end

  // Special results
  logic any_nan;
  logic any_snan;
  logic inf_times_zero;
  logic prod_inf;
  logic add_inf;
  logic inf_diff;

  always_comb begin : p_special
    any_nan = x.nan || y.nan || (has_addend && z.nan);
    any_snan = x.snan || y.snan || (has_addend && z.snan);
    inf_times_zero = (x.infinity && y.zero) || (x.zero && y.infinity);
    prod_inf = (x.infinity || y.infinity) && !any_nan && !inf_times_zero;
    add_inf = has_addend && z.infinity && !any_nan;
    inf_diff = prod_inf && add_inf && (prod_sign != add_sign);
    ctl_o.special.valid = any_nan || inf_times_zero || prod_inf || add_inf;
    ctl_o.special.nan = any_nan || inf_times_zero || inf_diff;
    ctl_o.special.inf_sign = prod_inf ? prod_sign : add_sign;
    ctl_o.special.nv = any_snan || inf_times_zero || inf_diff;
  end

  // Alignment. The addend's shift is the distance of its least significant bit from its
  // place at zero shift; a negative shift means that the whole product lies at least two
  // bits below the addend, and it then counts as a sticky one at window bit 0. A zero
  // product leaves the addend unshifted; a zero addend leaves the window on the product.
  logic prod_zero;
  logic add_zero;
  fma_exp_t prod_exp;
  fma_exp_t shift_raw;
  logic shift_neg;
  logic add_dominant;
  fma_exp_t win_exp;
  fma_exp_t bias;

  always_comb begin : p_align
    prod_zero = x.zero || y.zero;
    add_zero = !has_addend || z.zero;
    prod_exp = x.exp + y.exp;
    shift_raw = prod_exp - z.exp + FMA_EXP_W'(SHIFT_OFFSET);
    shift_neg = shift_raw[FMA_EXP_W-1];
    add_dominant = prod_zero || (shift_neg && !add_zero);
    proxy_o = shift_neg && !add_zero && !prod_zero;
    if (add_dominant || shift_neg) begin
      shift_o = '0;
    end else if (shift_raw > fma_exp_t'(SHIFT_MAX)) begin
      shift_o = FMA_POS_W'(SHIFT_MAX);
    end else begin
      shift_o = shift_raw[FMA_POS_W-1:0];
    end
    win_exp = add_dominant ? (z.exp - FMA_EXP_W'(ADD_BASE)) : (prod_exp - FMA_EXP_W'(PROD_BASE));
    bias = (fmt_i == FMT_S) ? FMA_EXP_W'(BIAS_S) : FMA_EXP_W'(BIAS_D);
    ctl_o.exp_base = win_exp + bias;
    // Biased exponent 1 is the minimum normal exponent in both formats
    emin_pos_o = FMA_EXP_W'(1) - ctl_o.exp_base;
    sub_o = has_addend && (prod_sign != add_sign);
    x_sig_o = x.sig;
    y_sig_o = y.sig;
    z_sig_o = has_addend ? z.sig : '0;
  end

  // Sign of an exact zero: the common sign of two zeros, else +0 (-0 when rounding down)
  always_comb begin : p_ctl
    ctl_o.fmt = fmt_i;
    ctl_o.rm = rm_i;
    ctl_o.sign = prod_sign;
    ctl_o.zero_sign = (prod_sign == add_sign) ? prod_sign : (rm_i == RM_RDN);
  end

endmodule
