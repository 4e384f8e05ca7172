// wh_fpu_fma_prep: operation mapping, operand decode and special cases of the FMA pipe
//   (stage 1).
//
// Function: maps the operation onto +-(x * y) +- z: the FMA forms take (a, b, c), ADD and
//   SUB (a, 1.0, b), MUL (a, b) with no addend. Decodes the operands (NaN-boxing, class),
//   fixes the special results (canonical NaN for a NaN operand, an infinity times zero,
//   or infinities of opposite effective signs; an infinity otherwise) and the invalid
//   flag: a signalling NaN operand, infinity times zero (also when the addend is a quiet
//   NaN, as the RISC-V F chapter requires), or the difference of infinities. For the
//   finite datapath it gives the significands, exponents and zeros of x, y and z, and the
//   effective subtraction; the exponent arithmetic follows in stage 2 (wh_fpu_fma_expo).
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
  // Exponents (unbiased) and zeros of the product's operands and the addend
  output wh_fpu_pkg::fma_exp_t   x_exp_o,
  output wh_fpu_pkg::fma_exp_t   y_exp_o,
  output wh_fpu_pkg::fma_exp_t   z_exp_o,
  output logic                   prod_zero_o,
  output logic                   add_zero_o,  // zero addend, or none
  output logic                   sub_o,       // effective subtraction
  // Rounding control and special result
  output wh_fpu_pkg::fma_rnd_ctl_t ctl_o
);

  import wh_fpu_pkg::*;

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

  // Operands of the datapath; the exponent arithmetic of the alignment is stage 2's
  always_comb begin : p_datapath
    prod_zero_o = x.zero || y.zero;
    add_zero_o = !has_addend || z.zero;
    x_exp_o = x.exp;
    y_exp_o = y.exp;
    z_exp_o = z.exp;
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
