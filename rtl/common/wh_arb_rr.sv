// wh_arb_rr: round-robin arbiter.
//
// Function: a priority mask marks the requesters at or after the one that follows the
//   last served requester. The grant goes to the lowest masked requester if there is
//   one, otherwise to the lowest requester. After reset index 0 has top priority.
// Latency: grant_onehot is combinational from req and the registered mask.
// Handshakes: advance says that the granted requester was served this cycle; the mask
//   then moves past it from the next cycle. Without advance the priority stays, so the
//   grant stays with a requester that keeps requesting. advance with no request present
//   is ignored. A requester that keeps requesting is granted within N advances.
module wh_arb_rr #(
  parameter int unsigned N = 4
) (
  // Clock and synchronous reset
  input  logic         clk,
  input  logic         rst_n,
  // Requests, one bit per requester
  input  logic [N-1:0] req,
  // Grant, at most one bit set; one bit set whenever a request is present
  output logic [N-1:0] grant_onehot,
  // The granted requester was served this cycle
  input  logic         advance
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (N < 1) begin : g_check_n
    $fatal(1, "wh_arb_rr: N must be at least 1");
  end

  logic [N-1:0] mask_q;  // requesters with priority over the unmasked ones
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] unmasked_grant;

  // ---------------------------------------------------------------------------
  // Grant: two fixed-priority arbiters, the masked one wins when it has a request
  // ---------------------------------------------------------------------------
  assign masked_req = req & mask_q;

  wh_arb_fixed #(
      .N(N)
  ) u_arb_masked (
      .req         (masked_req),
      .grant_onehot(masked_grant)
  );

  wh_arb_fixed #(
      .N(N)
  ) u_arb_unmasked (
      .req         (req),
      .grant_onehot(unmasked_grant)
  );

  assign grant_onehot = (masked_req != '0) ? masked_grant : unmasked_grant;

  // ---------------------------------------------------------------------------
  // Priority mask: after a served grant, only the requesters above it keep priority;
  // past the top requester the mask is empty and the unmasked arbiter starts at 0
  // ---------------------------------------------------------------------------
  always_comb begin : p_mask
    mask_d = mask_q;
    if (advance && (req != '0)) begin
      mask_d = ~(grant_onehot | (grant_onehot - 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

endmodule
