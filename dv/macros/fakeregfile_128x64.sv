// fakeregfile_128x64: simulation model of the ASAP7 register-file macro of this name (128 words of
// 64 bits, one read and one write port), for RTL simulation of WH_ASAP7 builds and for
// the gate-level netlist: the project's model wh_macro_model_1r1w with the macro's pins
// (timing there).
module fakeregfile_128x64 (
  input  logic         rclk,
  input  logic         ren_in,
  input  logic [6:0]  raddr_in,
  output logic [63:0] rdata_out,
  input  logic         wclk,
  input  logic         wen_in,
  input  logic [6:0]  waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  wh_macro_model_1r1w #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
