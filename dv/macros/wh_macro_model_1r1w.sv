// wh_macro_model_1r1w: simulation model of an ASAP7 one-read one-write register-file
// macro (fakeregfile_*), written for the project from the macros' interface as the RAM
// wrappers use it; the platform's own models are not used.
//
// Function: DEPTH words of WIDTH bits; a read port (rclk) and a write port (wclk) with a
//   bit write mask.
// Latency: at a rclk edge with ren_in, the word at raddr_in is put on rdata_out; a read
//   of the word written at the same edge returns the old content (read before write).
//   rdata_out is unknown (X) after an edge without a read, so a wrapper that used the
//   macro output outside the cycle after a read would be caught. At a wclk edge with
//   wen_in, the bits of wdata_in selected by wmask_in are written at waddr_in. An address
//   out of range reads X and writes nothing.
// Handshakes: none.
module wh_macro_model_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  // Derived widths, not to be overridden
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  input  logic                 rclk,
  input  logic                 ren_in,
  input  logic [ADDR_BITS-1:0] raddr_in,
  output logic [    WIDTH-1:0] rdata_out,
  input  logic                 wclk,
  input  logic                 wen_in,
  input  logic [ADDR_BITS-1:0] waddr_in,
  input  logic [    WIDTH-1:0] wdata_in,
  input  logic [    WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in && 32'(waddr_in) < DEPTH) begin
      mem_q[waddr_in] <= (wdata_in & wmask_in) | (mem_q[waddr_in] & ~wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && 32'(raddr_in) < DEPTH) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
