// wh_fpu_fma_booth: first half of the FMA pipe's 53 x 53 multiplier (stage 1).
//
// Function: radix-4 Booth recoding of the unsigned multiplier y into 27 digits in -2..2;
//   each digit selects 0, x or 2x, inverted when negative. Row i is {~neg_i, pp_i} at
//   window position 2i + FMA_PROD_LSB; the negation bits neg_i (the +1 of each two's
//   complement) form one more row, and the sign-extension constant -sum(2**(54 + 2i)) the
//   last, so that the rows add up to x * y at FMA_PROD_LSB modulo 2**FMA_WIN_W with no
//   sign-extension logic. FMA_TREE_S1_LEVELS levels of 3:2 compressors follow; the rows
//   left are registered into stage 2 (wh_fpu_fma_tree).
// Latency: combinational (stage 1).
// Handshakes: none.
module wh_fpu_fma_booth #(
  localparam int unsigned NOUT = wh_fpu_pkg::fma_tree_rows(
      wh_fpu_pkg::FMA_TREE_ROWS, wh_fpu_pkg::FMA_TREE_S1_LEVELS
  )
) (
  // Multiplicand and multiplier significands
  input  wh_fpu_pkg::fma_sig_t x_i,
  input  wh_fpu_pkg::fma_sig_t y_i,
  // Carry-save rows of the product, partly reduced
  output wh_fpu_pkg::fma_win_t rows_o[NOUT]
);

  import wh_fpu_pkg::*;

  localparam int unsigned PP_W = FMA_SIG_W + 1;  // 0, x or 2x
  localparam int unsigned ROW_NEG = FMA_BOOTH_DIGITS;
  localparam int unsigned ROW_CONST = FMA_BOOTH_DIGITS + 1;

  // -sum(2**(PP_W + 2i)) at FMA_PROD_LSB, modulo 2**FMA_WIN_W
  function automatic fma_win_t sign_ext_const();
    fma_win_t k;
    k = '0;
    for (int unsigned i = 0; i < FMA_BOOTH_DIGITS; i++) begin
      k = k - (fma_win_t'(1) << (PP_W + 2 * i + FMA_PROD_LSB));
    end
    return k;
  endfunction

  localparam fma_win_t SIGN_EXT = sign_ext_const();

  // Multiplier with the implicit zero below bit 0 and zeros above the top
  logic [2*FMA_BOOTH_DIGITS:0] y_ext;
  logic [PP_W:0] x_ext;  // x with a zero below bit 0, so x_ext[j] is x[j - 1]
  fma_win_t rows[FMA_TREE_ROWS];

  assign y_ext = {(2 * FMA_BOOTH_DIGITS - FMA_SIG_W)'(0), y_i, 1'b0};
  assign x_ext = {1'b0, x_i, 1'b0};

  for (genvar i = 0; i < FMA_BOOTH_DIGITS; i++) begin : g_digit
    localparam int unsigned ROW_LSB = 2 * unsigned'(i) + FMA_PROD_LSB;
    logic one;  // digit +-1
    logic two;  // digit +-2
    logic neg;  // digit negative (or -0, which the +1 of the inversion makes zero)
    logic [PP_W-1:0] pp;
    assign one = y_ext[2*i+1] ^ y_ext[2*i];
    assign two = y_ext[2*i+2] ? (!y_ext[2*i+1] && !y_ext[2*i]) : (y_ext[2*i+1] && y_ext[2*i]);
    assign neg = y_ext[2*i+2];
    for (genvar j = 0; j < PP_W; j++) begin : g_bit
      assign pp[j] = ((one && x_ext[j+1]) || (two && x_ext[j])) ^ neg;
    end
    assign rows[i] = fma_win_t'({!neg, pp}) << ROW_LSB;
  end

  always_comb begin : p_neg_row
    rows[ROW_NEG] = '0;
    for (int unsigned i = 0; i < FMA_BOOTH_DIGITS; i++) begin
      rows[ROW_NEG][2*i+FMA_PROD_LSB] = y_ext[2*i+2];
    end
  end

  assign rows[ROW_CONST] = SIGN_EXT;

  wh_fpu_fma_csa_tree #(
      .NIN   (FMA_TREE_ROWS),
      .LEVELS(FMA_TREE_S1_LEVELS)
  ) u_tree (
      .rows_i(rows),
      .rows_o(rows_o)
  );

endmodule
