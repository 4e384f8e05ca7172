// wh_sync_2ff: multi-stage bit synchronizer for levels and Gray-coded values.
//
// Function: each bit of d is sampled by a chain of STAGES flops in the clk domain. Bits are
//   synchronized independently, so a multi-bit value is coherent only if at most one bit
//   changes between two samples (Gray code) or if it is a set of unrelated levels.
// Latency: STAGES clk cycles from a stable d to q (plus up to one cycle of sampling
//   uncertainty, since d is asynchronous to clk).
// Handshakes: none.
// Reset: synchronous, active low; q and all stages take RESET_VALUE.
// Timing: the first stage is the only flop that may go metastable; the synthesis
//   constraints treat the path into it as an asynchronous crossing (no timing check), and
//   placement keeps the chain together so that each stage has a full cycle to resolve.
module wh_sync_2ff #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned STAGES = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  // Clock and reset of the destination domain
  input  logic             clk,
  input  logic             rst_n,
  // Asynchronous input and synchronized output
  input  logic [WIDTH-1:0] d,
  output logic [WIDTH-1:0] q
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 1) begin : g_check_width
    $fatal(1, "wh_sync_2ff: WIDTH must be at least 1");
  end
  if (STAGES < 2) begin : g_check_stages
    $fatal(1, "wh_sync_2ff: STAGES must be at least 2");
  end

  // ---------------------------------------------------------------------------
  // Synchronizer chain: stage 0 samples d, stage STAGES-1 drives q
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] sync_q[STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        sync_q[s] <= RESET_VALUE;
      end
    end else begin
      sync_q[0] <= d;
      for (int unsigned s = 1; s < STAGES; s++) begin
        sync_q[s] <= sync_q[s-1];
      end
    end
  end

  assign q = sync_q[STAGES-1];

endmodule
