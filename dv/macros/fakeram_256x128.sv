// fakeram_256x128: simulation model of the ASAP7 RAM macro of this name (256 words of 128 bits,
// one port), for RTL simulation of WH_ASAP7 builds and for the gate-level netlist: the
// project's model wh_macro_model_1p with the macro's pins (timing there).
module fakeram_256x128 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [7:0]  addr_in,
  input  logic [127:0] wd_in,
  output logic [127:0] rd_out
);

  wh_macro_model_1p #(
      .WIDTH(128),
      .DEPTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
