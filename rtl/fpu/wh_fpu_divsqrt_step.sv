// wh_fpu_divsqrt_step: one radix-2 SRT step of the shared division and square-root
//   recurrence, with a carry-save partial remainder and on-the-fly root conversion.
//
// Function: the partial remainder w is held as sum + carry (two's complement, FRAC_BITS
//   fraction bits, RES_BITS wide). The digit q in {-1, 0, 1} is selected from the 5-bit
//   estimate y of 2w (the top bits of 2*sum and 2*carry added, one fraction bit): q = 1 for
//   y >= 0, q = 0 for y = -1/2, q = -1 for y <= -1. Then w' = 2w - q*d for division
//   (d in [1/2, 1)), and w' = 2w - q*(2Q + q*2^-(j+1)) for the square root, whose addend is
//   a concatenation of the root forms Q and QM = Q - 2^-j with the digit position pos
//   (one-hot, 2^-(j+1)); a 3:2 carry-save adder forms w', the +1 of a negated addend enters
//   at the carry's free least significant bit. Q and QM take the new digit without a carry
//   (on-the-fly conversion). No carry-propagate adder wider than the estimate.
// Latency: combinational (wh_fpu_divsqrt chains STEPS instances in one cycle).
// Handshakes: none.
module wh_fpu_divsqrt_step #(
  parameter int unsigned RES_BITS  = 62,
  parameter int unsigned FRAC_BITS = 58,
  // Derived widths, not to be overridden
  localparam int unsigned ROOT_BITS = FRAC_BITS + 1
) (
  // Operation: square root (else division) and the divisor d
  input  logic                 sqrt,
  input  logic [RES_BITS-1:0]  divisor,
  // Partial remainder in carry-save form
  input  logic [RES_BITS-1:0]  sum_i,
  input  logic [RES_BITS-1:0]  carry_i,
  output logic [RES_BITS-1:0]  sum_o,
  output logic [RES_BITS-1:0]  carry_o,
  // Quotient or root Q, its decrement QM, and the position of this step's digit
  input  logic [ROOT_BITS-1:0] root_i,
  input  logic [ROOT_BITS-1:0] root_m_i,
  input  logic [ROOT_BITS-1:0] pos_i,
  output logic [ROOT_BITS-1:0] root_o,
  output logic [ROOT_BITS-1:0] root_m_o
);

  // The estimate covers the integer bits of 2w and its first fraction bit
  localparam int unsigned EST_BITS = RES_BITS - FRAC_BITS + 1;

  if (RES_BITS < FRAC_BITS + 4) begin : g_check_width
    $fatal(1, "wh_fpu_divsqrt_step: RES_BITS needs four integer bits above FRAC_BITS");
  end

  logic [RES_BITS-1:0] sum2;
  logic [RES_BITS-1:0] carry2;
  logic [EST_BITS-1:0] estimate;
  logic digit_pos;
  logic digit_neg;
  logic [RES_BITS-1:0] root_ext;
  logic [RES_BITS-1:0] root_m_ext;
  logic [RES_BITS-1:0] pos_ext;
  logic [RES_BITS-1:0] addend;

  always_comb begin : p_select
    sum2 = sum_i << 1;
    carry2 = carry_i << 1;
    estimate = sum2[RES_BITS-1-:EST_BITS] + carry2[RES_BITS-1-:EST_BITS];
    digit_pos = !estimate[EST_BITS-1];
    digit_neg = estimate[EST_BITS-1] && (estimate != '1);
  end

  // Addend -q*d or -q*(2Q + q*2^-(j+1)); a negated addend is inverted here and completed
  // by the carry-in
  always_comb begin : p_addend
    root_ext = RES_BITS'(root_i);
    root_m_ext = RES_BITS'(root_m_i);
    pos_ext = RES_BITS'(pos_i);
    addend = '0;
    if (sqrt) begin
      if (digit_pos) begin
        addend = ~((root_ext << 1) | pos_ext);
      end else if (digit_neg) begin
        addend = (root_m_ext << 1) | (pos_ext << 1) | pos_ext;
      end
    end else begin
      if (digit_pos) begin
        addend = ~divisor;
      end else if (digit_neg) begin
        addend = divisor;
      end
    end
  end

  always_comb begin : p_csa
    sum_o = sum2 ^ carry2 ^ addend;
    carry_o = {
      (sum2[RES_BITS-2:0] & carry2[RES_BITS-2:0])
          | (sum2[RES_BITS-2:0] & addend[RES_BITS-2:0])
          | (carry2[RES_BITS-2:0] & addend[RES_BITS-2:0]),
      digit_pos
    };
  end

  // Q' = Q + q*2^-(j+1) and QM' = Q' - 2^-(j+1), both by setting one bit of Q or QM
  always_comb begin : p_convert
    if (digit_pos) begin
      root_o = root_i | pos_i;
      root_m_o = root_i;
    end else if (digit_neg) begin
      root_o = root_m_i | pos_i;
      root_m_o = root_m_i;
    end else begin
      root_o = root_i;
      root_m_o = root_m_i | pos_i;
    end
  end

endmodule
