// wh_fpu_fma_add: carry-propagate addition and leading-one detection of the FMA pipe
//   (stage 3).
//
// Function: a Kogge-Stone compound adder forms T = sum + carry and T + 1 over the window.
//   With the subtraction's carry-in the difference is T + 1; when it is negative (its top
//   bit set; only possible with the carry-in) the magnitude is ~T. Two leading-one
//   detectors, on both candidates in parallel, give the position of the magnitude's most
//   significant bit; the window position of the minimum normal exponent is ORed into both
//   as a one, so that normalization never shifts past it (subnormal results), and when
//   that position lies above the window it is the position itself.
// Latency: combinational (stage 3).
// Handshakes: none.
module wh_fpu_fma_add (
  // Two rows of the sum and the carry-in
  input  wh_fpu_pkg::fma_win_t sum_i,
  input  wh_fpu_pkg::fma_win_t carry_i,
  input  logic                 cin_i,
  // Minimum normal exponent's window position: a one ORed in at emin_pos_i when emin_in_i,
  // or the result position when emin_above_i (it lies above the window)
  input  logic                 emin_in_i,
  input  logic                 emin_above_i,
  input  wh_fpu_pkg::fma_pos_t emin_pos_i,
  // Magnitude of the sum, its sign, zero, and the normalization position
  output wh_fpu_pkg::fma_win_t mag_o,
  output logic                 neg_o,
  output logic                 zero_o,
  output wh_fpu_pkg::fma_pos_t pos_o
);

  import wh_fpu_pkg::*;

  localparam int unsigned LEVELS = $clog2(FMA_WIN_W);

  // Prefix generate and propagate of bits [i:0]
  fma_win_t gen[LEVELS+1];
  fma_win_t prop[LEVELS+1];
  fma_win_t half_sum;

  assign half_sum = sum_i ^ carry_i;
  assign gen[0] = sum_i & carry_i;
  assign prop[0] = half_sum;

  for (genvar l = 0; l < LEVELS; l++) begin : g_prefix
    localparam int unsigned SPAN = 1 << l;
    localparam fma_win_t LOW = {FMA_WIN_W{1'b1}} >> (FMA_WIN_W - SPAN);
    assign gen[l+1] = gen[l] | (prop[l] & (gen[l] << SPAN));
    assign prop[l+1] = prop[l] & ((prop[l] << SPAN) | LOW);
  end

  fma_win_t sum0;  // T
  fma_win_t sum1;  // T + 1
  fma_win_t pos_cand;  // the sum when it is not negative
  fma_win_t emin_bit;

  always_comb begin : p_sum
    sum0 = half_sum ^ {gen[LEVELS][FMA_WIN_W-2:0], 1'b0};
    sum1 = half_sum ^ {gen[LEVELS][FMA_WIN_W-2:0] | prop[LEVELS][FMA_WIN_W-2:0], 1'b1};
    pos_cand = cin_i ? sum1 : sum0;
    neg_o = cin_i && sum1[FMA_WIN_W-1];
    mag_o = neg_o ? ~sum0 : pos_cand;
    zero_o = neg_o ? (sum0 == '1) : (pos_cand == '0);
    emin_bit = emin_in_i ? (fma_win_t'(1) << emin_pos_i) : '0;
  end

  fma_pos_t pos_lead;
  fma_pos_t neg_lead;

  wh_fpu_fma_lzc #(
      .WIDTH(FMA_WIN_W),
      .POS_W(FMA_POS_W)
  ) u_lzc_pos (
      .in_i   (pos_cand | emin_bit),
      .valid_o(),
      .pos_o  (pos_lead)
  );

  wh_fpu_fma_lzc #(
      .WIDTH(FMA_WIN_W),
      .POS_W(FMA_POS_W)
  ) u_lzc_neg (
      .in_i   (~sum0 | emin_bit),
      .valid_o(),
      .pos_o  (neg_lead)
  );

  // A zero magnitude leaves the position undefined: stage 4 returns the zero result
  always_comb begin : p_pos
    if (emin_above_i) begin
      pos_o = emin_pos_i;
    end else begin
      pos_o = neg_o ? neg_lead : pos_lead;
    end
  end

endmodule
