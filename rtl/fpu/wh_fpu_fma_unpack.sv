// wh_fpu_fma_unpack: decode of one operand of the FMA pipe into the datapath layout.
//
// Function: resolves NaN-boxing (a binary32 operand whose upper 32 bits are not all ones
//   reads as the canonical NaN: quiet, not signalling), then gives the sign, the unbiased
//   exponent (the minimum normal exponent for zeros and subnormals, so that a subnormal's
//   significand needs no normalization), the 53-bit significand with its hidden bit
//   (binary32 left-aligned) and the class bits. Infinities and NaNs leave exp and sig
//   undefined for the datapath; stage 1 handles them apart.
// Latency: combinational (stage 1).
// Handshakes: none.
module wh_fpu_fma_unpack (
  // Operand and its format
  input  wh_fpu_pkg::fp_fmt_e   fmt,
  input  wh_fpu_pkg::fp_reg_t   value,
  // Decoded operand
  output wh_fpu_pkg::fma_opnd_t opnd
);

  import wh_fpu_pkg::*;

  logic boxed;
  logic [31:0] value_s;
  logic [EXP_D_BITS-1:0] exp_field;
  logic [FRAC_D_BITS-1:0] frac_field;
  logic exp_zero;
  logic exp_ones;
  logic frac_zero;
  fma_exp_t bias;

  // Both formats in the binary64 field layout: binary32 exponent zero-extended, fraction
  // left-aligned
  always_comb begin : p_fields
    boxed = (value[63:32] == NAN_BOX);
    value_s = boxed ? value[31:0] : CANON_NAN_S;
    if (fmt == FMT_S) begin
      opnd.sign = value_s[31];
      exp_field = EXP_D_BITS'(value_s[30:FRAC_S_BITS]);
      frac_field = {value_s[FRAC_S_BITS-1:0], (FRAC_D_BITS - FRAC_S_BITS)'(0)};
      exp_zero = (value_s[30:FRAC_S_BITS] == '0);
      exp_ones = (value_s[30:FRAC_S_BITS] == '1);
      bias = fma_exp_t'(BIAS_S);
    end else begin
      opnd.sign = value[63];
      exp_field = value[62:FRAC_D_BITS];
      frac_field = value[FRAC_D_BITS-1:0];
      exp_zero = (value[62:FRAC_D_BITS] == '0);
      exp_ones = (value[62:FRAC_D_BITS] == '1);
      bias = fma_exp_t'(BIAS_D);
    end
    frac_zero = (frac_field == '0);
  end

  // A subnormal has the exponent of biased field 1 and no hidden bit. The quiet bit is the
  // fraction's most significant bit in both formats.
  always_comb begin : p_decode
    opnd.exp = fma_exp_t'({1'b0, exp_field[EXP_D_BITS-1:1], exp_field[0] | exp_zero}) - bias;
    opnd.sig = {!exp_zero, frac_field};
    opnd.zero = exp_zero && frac_zero;
    opnd.infinity = exp_ones && frac_zero;
    opnd.nan = exp_ones && !frac_zero;
    opnd.snan = exp_ones && !frac_zero && !frac_field[FRAC_D_BITS-1];
  end

endmodule
