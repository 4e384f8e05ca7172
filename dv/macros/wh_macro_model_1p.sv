// wh_macro_model_1p: simulation model of an ASAP7 one-port RAM macro (fakeram7_* and
// fakeram_*), written for the project from the macros' interface as the RAM wrappers use
// it; the platform's own models are not used.
//
// Function: DEPTH words of WIDTH bits, one port; no write mask (as the macros' views
//   have none).
// Latency: at a clock edge with ce_in, a write (we_in) stores wd_in at addr_in, a read
//   (!we_in) puts the word at addr_in on rd_out from that edge on. rd_out is unknown (X)
//   after an edge with a write or without ce_in, so a wrapper that used the macro output
//   outside the cycle after a read would be caught; an address out of range reads X and
//   writes nothing.
// Handshakes: none.
module wh_macro_model_1p #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256,
  // Derived widths, not to be overridden
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  input  logic                 clk,
  input  logic                 ce_in,
  input  logic                 we_in,
  input  logic [ADDR_BITS-1:0] addr_in,
  input  logic [    WIDTH-1:0] wd_in,
  output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in && 32'(addr_in) < DEPTH) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in && 32'(addr_in) < DEPTH) begin
      rd_out <= mem_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
