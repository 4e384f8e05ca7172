// wh_fpu_misc_class: decode of one FP operand (binary32 or binary64) for the non-arithmetic,
//   conversion and divide/square-root units.
//
// Function: resolves NaN-boxing (a binary32 operand whose upper 32 bits are not all ones
//   reads as the canonical NaN), then gives the sign, the biased exponent field and the
//   fraction field (binary32 exponent zero-extended to 11 bits, fraction left-aligned in 52
//   bits, so both formats share one layout), the class of the value, and the operand in its
//   own format with the NaN-boxing resolved.
// Latency: combinational.
// Handshakes: none.
module wh_fpu_misc_class (
  // Operand and its format
  input  wh_fpu_pkg::fp_fmt_e   fmt,
  input  wh_fpu_pkg::fp_reg_t   value,
  // Fields, both formats in the binary64 layout
  output logic                  sign,
  output wh_fpu_pkg::exp_d_t    exp_field,
  output wh_fpu_pkg::frac_d_t   frac_field,
  // Class (exactly one of zero, subnormal, normal, infinity, NaN is set)
  output wh_fpu_pkg::fp_class_t cls,
  // The operand with its NaN-boxing resolved (binary32: NaN-boxed, or the canonical NaN)
  output wh_fpu_pkg::fp_reg_t   resolved
);

  import wh_fpu_pkg::*;

  logic boxed;
  logic [31:0] value_s;
  logic exp_zero;
  logic exp_ones;
  logic frac_zero;

  always_comb begin : p_fields
    boxed = (value[63:32] == NAN_BOX);
    value_s = boxed ? value[31:0] : CANON_NAN_S;
    if (fmt == FMT_S) begin
      sign = value_s[31];
      exp_field = EXP_D_BITS'(value_s[30:FRAC_S_BITS]);
      frac_field = {value_s[FRAC_S_BITS-1:0], (FRAC_D_BITS - FRAC_S_BITS)'(0)};
      exp_zero = (value_s[30:FRAC_S_BITS] == '0);
      exp_ones = (value_s[30:FRAC_S_BITS] == '1);
    end else begin
      sign = value[63];
      exp_field = value[62:FRAC_D_BITS];
      frac_field = value[FRAC_D_BITS-1:0];
      exp_zero = (value[62:FRAC_D_BITS] == '0);
      exp_ones = (value[62:FRAC_D_BITS] == '1);
    end
    frac_zero = (frac_field == '0);
    resolved = (fmt == FMT_S) ? {NAN_BOX, value_s} : value;
  end

  // The quiet bit is the fraction's most significant bit in both formats
  always_comb begin : p_class
    cls.zero = exp_zero && frac_zero;
    cls.subnormal = exp_zero && !frac_zero;
    cls.normal = !exp_zero && !exp_ones;
    cls.infinity = exp_ones && frac_zero;
    cls.nan = exp_ones && !frac_zero;
    cls.snan = cls.nan && !frac_field[FRAC_D_BITS-1];
  end

endmodule
