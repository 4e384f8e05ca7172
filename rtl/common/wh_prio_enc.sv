// wh_prio_enc: priority encoder, lowest set bit first.
//
// Function: valid is high when any bit of in is set; onehot marks the lowest set bit and
//   index is its position. With no bit set, onehot and index are zero.
// Latency: combinational.
// Handshakes: none.
module wh_prio_enc #(
  parameter int unsigned N = 8,
  // Derived widths, not to be overridden
  localparam int unsigned INDEX_BITS = (N > 1) ? $clog2(N) : 1
) (
  // Input vector
  input  logic [         N-1:0] in,
  // Lowest set bit
  output logic                  valid,
  output logic [INDEX_BITS-1:0] index,
  output logic [         N-1:0] onehot
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (N < 1) begin : g_check_n
    $fatal(1, "wh_prio_enc: N must be at least 1");
  end

  assign valid  = (in != '0);
  // Isolate the lowest set bit: in - 1 clears it and sets the bits below it
  assign onehot = in & ~(in - 1'b1);

  // Encode the one-hot vector: each index bit is the OR of the positions that have it set
  always_comb begin : p_encode
    index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      index |= onehot[i] ? INDEX_BITS'(i) : '0;
    end
  end

endmodule
