// wh_fpu_fma_tree: second half of the FMA pipe's multiplier and the addend alignment
//   (stage 2).
//
// Function: reduces the product rows of stage 1 to two; in parallel shifts the addend's
//   significand right from its zero-shift place in the window (bits shifted below window
//   bit 0 give the addend's sticky bit) and inverts it for an effective subtraction. When
//   the addend dominates, the product rows are replaced by a one at window bit 0 (the
//   product's sticky proxy). A last 3:2 compressor adds the addend, so that stage 3 adds
//   two rows. The carry-in of the subtraction's two's complement is left to stage 3: it is
//   one unless addend bits were shifted out, in which case the sum is the truncated
//   difference and the sticky bit stands for the fraction below it.
// Latency: combinational (stage 2).
// Handshakes: none.
module wh_fpu_fma_tree #(
  parameter int unsigned NIN = 2
) (
  // Product rows from stage 1
  input  wh_fpu_pkg::fma_win_t rows_i   [NIN],
  // Addend and alignment
  input  wh_fpu_pkg::fma_sig_t z_sig_i,
  input  wh_fpu_pkg::fma_pos_t shift_i,
  input  logic                 sub_i,
  input  logic                 proxy_i,
  // Two rows of the sum, and the addend's sticky bit
  output wh_fpu_pkg::fma_win_t sum_o,
  output wh_fpu_pkg::fma_win_t carry_o,
  output logic                 sticky_o
);

  import wh_fpu_pkg::*;

  localparam int unsigned LEVELS = fma_tree_levels(NIN);

  fma_win_t prod[2];

  wh_fpu_fma_csa_tree #(
      .NIN   (NIN),
      .LEVELS(LEVELS)
  ) u_tree (
      .rows_i(rows_i),
      .rows_o(prod)
  );

  fma_win_t addend;
  fma_sig_t out_mask;  // addend bits that the shift moves below window bit 0
  fma_win_t prod_sum;
  fma_win_t prod_carry;
  fma_csa_t sc;

  always_comb begin : p_align
    addend = (fma_win_t'(z_sig_i) << FMA_ADD_LSB) >> shift_i;
    for (int unsigned j = 0; j < FMA_SIG_W; j++) begin
      out_mask[j] = (shift_i > FMA_POS_W'(j + FMA_ADD_LSB));
    end
    sticky_o = (z_sig_i & out_mask) != '0;
  end

  // The product rows have their two lowest bits clear (the product starts at FMA_PROD_LSB),
  // so the proxy's one takes bit 0 of the carry row
  always_comb begin : p_sum
    prod_sum = proxy_i ? '0 : prod[0];
    prod_carry = proxy_i ? fma_win_t'(1) : prod[1];
    sc = fma_csa(prod_sum, prod_carry, addend ^ {FMA_WIN_W{sub_i}});
    sum_o = sc[1];
    carry_o = sc[0];
  end

endmodule
