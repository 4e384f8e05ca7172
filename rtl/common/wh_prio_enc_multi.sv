// wh_prio_enc_multi: multiple priority encoder, the K lowest set bits.
//
// Function: output k (0 <= k < K) marks the (k+1)-th lowest set bit of in: valid[k],
//   its position index[k] and onehot[k]; positions increase with k. Outputs beyond the
//   number of set bits are zero. Built as a prefix count: for every position the number
//   of set bits below it (saturated at K) comes from a log2(N)-level parallel prefix
//   network, and a set bit whose count is k belongs to output k. The depth therefore
//   grows with log2(N), not with K.
// Latency: combinational.
// Handshakes: none.
module wh_prio_enc_multi #(
  parameter int unsigned N = 8,
  parameter int unsigned K = 2,
  // Derived widths, not to be overridden
  localparam int unsigned INDEX_BITS = (N > 1) ? $clog2(N) : 1
) (
  // Input vector
  input  logic [         N-1:0] in,
  // The K lowest set bits, in increasing order
  output logic                  valid [K],
  output logic [INDEX_BITS-1:0] index [K],
  output logic [         N-1:0] onehot[K]
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (N < 1) begin : g_check_n
    $fatal(1, "wh_prio_enc_multi: N must be at least 1");
  end
  if (K < 1 || K > N) begin : g_check_k
    $fatal(1, "wh_prio_enc_multi: K must be between 1 and N");
  end

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 0;
  // Counts saturate at K: every count of K or more selects no output
  localparam int unsigned COUNT_BITS = $clog2(K + 1);
  localparam logic [COUNT_BITS-1:0] COUNT_SAT = COUNT_BITS'(K);

  typedef logic [COUNT_BITS-1:0] count_t;

  function automatic count_t sat_add(count_t a, count_t b);
    logic [COUNT_BITS:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > {1'b0, COUNT_SAT}) ? COUNT_SAT : sum[COUNT_BITS-1:0];
  endfunction

  count_t prefix[LEVELS+1][N];  // prefix[l][i]: set bits in a window ending at i
  count_t below [N];  // set bits below position i, saturated

  // ---------------------------------------------------------------------------
  // Parallel prefix count: at level l, a position whose bit l is set adds the count of
  // the last position of the preceding block of 2**l positions
  // ---------------------------------------------------------------------------
  always_comb begin : p_prefix
    for (int unsigned i = 0; i < N; i++) begin
      prefix[0][i] = count_t'(in[i]);
    end
    for (int l = 0; l < int'(LEVELS); l++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (((i >> l) & 1) != 0) begin
          prefix[l+1][i] = sat_add(prefix[l][i], prefix[l][((i>>l)<<l)-1]);
        end else begin
          prefix[l+1][i] = prefix[l][i];
        end
      end
    end
  end

  always_comb begin : p_below
    below[0] = '0;
    for (int unsigned i = 1; i < N; i++) begin
      below[i] = prefix[LEVELS][i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs: a set bit with k set bits below it is output k
  // ---------------------------------------------------------------------------
  always_comb begin : p_outputs
    for (int unsigned k = 0; k < K; k++) begin
      index[k] = '0;
      for (int unsigned i = 0; i < N; i++) begin
        onehot[k][i] = in[i] && (below[i] == count_t'(k));
        index[k] |= onehot[k][i] ? INDEX_BITS'(i) : '0;
      end
      valid[k] = (onehot[k] != '0);
    end
  end

endmodule
