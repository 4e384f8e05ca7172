// wh_arb_fixed: fixed-priority arbiter.
//
// Function: grants the lowest-numbered requester; index 0 has the highest priority.
//   grant_onehot has at most one bit set and is zero only when no request is present.
// Latency: combinational.
// Handshakes: none; the user decides whether the granted requester is served.
module wh_arb_fixed #(
  parameter int unsigned N = 4
) (
  // Requests, one bit per requester
  input  logic [N-1:0] req,
  // Grant, at most one bit set
  output logic [N-1:0] grant_onehot
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (N < 1) begin : g_check_n
    $fatal(1, "wh_arb_fixed: N must be at least 1");
  end

  // Isolate the lowest set bit: req - 1 clears it and sets the bits below it
  assign grant_onehot = req & ~(req - 1'b1);

endmodule
