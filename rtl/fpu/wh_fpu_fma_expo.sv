// wh_fpu_fma_expo: exponent arithmetic of the FMA pipe's alignment (stage 2).
//
// Function: the addend's right shift from its zero-shift place in the window is the
//   distance of its least significant bit from there (saturated to the shifter's range).
//   A negative shift means that the whole product lies at least two bits below the
//   addend: the window is then placed on the addend, and the product, unless zero, counts
//   as a one at window bit 0 (the sticky proxy). A zero product leaves the addend
//   unshifted; a zero (or no) addend leaves the window on the product. Gives the biased
//   exponent of window bit 0 in the result format, and where the format's minimum normal
//   exponent lies in the window: inside (its position, for the leading-one detectors),
//   above it (every result is subnormal; the position, saturated, is the normalization
//   position itself), or below it (no limit).
// Latency: combinational (stage 2), in parallel with the product tree.
// Handshakes: none.
module wh_fpu_fma_expo (
  // Operand exponents (unbiased), zeros and format
  input  wh_fpu_pkg::fma_exp_t x_exp_i,
  input  wh_fpu_pkg::fma_exp_t y_exp_i,
  input  wh_fpu_pkg::fma_exp_t z_exp_i,
  input  logic                 prod_zero_i,
  input  logic                 add_zero_i,
  input  wh_fpu_pkg::fp_fmt_e  fmt_i,
  // Alignment
  output wh_fpu_pkg::fma_pos_t shift_o,
  output logic                 proxy_o,
  // Biased exponent of window bit 0, and the minimum normal exponent's place
  output wh_fpu_pkg::fma_exp_t exp_base_o,
  output logic                 emin_in_o,
  output logic                 emin_above_o,
  output wh_fpu_pkg::fma_pos_t emin_pos_o
);

  import wh_fpu_pkg::*;

  localparam int unsigned SHIFT_MAX = (1 << FMA_POS_W) - 1;
  // Exponent offsets of window bit 0: below the product's least significant bit, or below
  // the addend's at zero shift
  localparam int signed PROD_BASE = 2 * (FMA_SIG_W - 1) + FMA_PROD_LSB;
  localparam int signed ADD_BASE = (FMA_SIG_W - 1) + FMA_ADD_LSB;
  localparam int signed SHIFT_OFFSET = ADD_BASE - PROD_BASE;
  localparam fma_exp_t WIN_TOP = fma_exp_t'(FMA_WIN_W - 1);
  localparam fma_exp_t POS_MAX = fma_exp_t'(SHIFT_MAX);

  fma_exp_t prod_exp;
  fma_exp_t shift_raw;
  logic shift_neg;
  logic add_dominant;

  always_comb begin : p_shift
    prod_exp = x_exp_i + y_exp_i;
    shift_raw = prod_exp - z_exp_i + fma_exp_t'(SHIFT_OFFSET);
    shift_neg = shift_raw[FMA_EXP_W-1];
    add_dominant = prod_zero_i || (shift_neg && !add_zero_i);
    proxy_o = shift_neg && !add_zero_i && !prod_zero_i;
    if (add_dominant || shift_neg) begin
      shift_o = '0;
    end else if (shift_raw > POS_MAX) begin
      shift_o = '1;
    end else begin
      shift_o = shift_raw[FMA_POS_W-1:0];
    end
  end

  // Both window placements are computed in parallel and selected
  fma_exp_t bias;
  fma_exp_t base_prod;
  fma_exp_t base_add;
  fma_exp_t emin_exp;

  always_comb begin : p_base
    bias = (fmt_i == FMT_S) ? fma_exp_t'(BIAS_S) : fma_exp_t'(BIAS_D);
    base_prod = prod_exp + (bias - fma_exp_t'(PROD_BASE));
    base_add = z_exp_i + (bias - fma_exp_t'(ADD_BASE));
    exp_base_o = add_dominant ? base_add : base_prod;
    // Biased exponent 1 is the minimum normal exponent in both formats
    emin_exp = fma_exp_t'(1) - exp_base_o;
    emin_above_o = (emin_exp > WIN_TOP);
    emin_in_o = !emin_exp[FMA_EXP_W-1] && !emin_above_o;
    if (emin_exp > POS_MAX) begin
      emin_pos_o = '1;
    end else begin
      emin_pos_o = emin_exp[FMA_POS_W-1:0];
    end
  end

endmodule
