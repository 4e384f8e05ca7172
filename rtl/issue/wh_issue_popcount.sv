// wh_issue_popcount: population count of N bits as a balanced adder tree.
//
// Function: count = the number of set bits of in. Up to 3 bits are counted by one full
//   adder (a 2-bit sum); wider inputs are split into two halves that are counted by two
//   instances of this module and added, so that the tree has ceil(log2(N / 3)) adder
//   levels above the full adders and every input has the same depth. Used for the free
//   entry count of the issue queue, whose inputs are late (kill, load resolution).
// Latency: combinational.
// Handshakes: none.
module wh_issue_popcount #(
  parameter int unsigned N = 48,
  localparam int unsigned COUNT_BITS = $clog2(N + 1)
) (
  // Bits to count
  input logic [N-1:0] in,
  // Number of set bits
  output logic [COUNT_BITS-1:0] count
);

  if (N < 1) begin : g_check_width
    $fatal(1, "wh_issue_popcount: N must be at least 1");
  end

  if (N <= 3) begin : g_leaf
    always_comb begin : p_leaf
      count = '0;
      for (int unsigned i = 0; i < N; i++) begin
        count += COUNT_BITS'(in[i]);
      end
    end
  end else begin : g_split
    localparam int unsigned N_LO = N / 2;
    localparam int unsigned N_HI = N - N_LO;
    localparam int unsigned LO_BITS = $clog2(N_LO + 1);
    localparam int unsigned HI_BITS = $clog2(N_HI + 1);
    logic [LO_BITS-1:0] count_lo;
    logic [HI_BITS-1:0] count_hi;

    wh_issue_popcount #(
        .N(N_LO)
    ) u_lo (
        .in   (in[N_LO-1:0]),
        .count(count_lo)
    );

    wh_issue_popcount #(
        .N(N_HI)
    ) u_hi (
        .in   (in[N-1:N_LO]),
        .count(count_hi)
    );

    assign count = COUNT_BITS'(count_lo) + COUNT_BITS'(count_hi);
  end

endmodule
