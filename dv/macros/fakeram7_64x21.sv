// fakeram7_64x21: simulation model of the ASAP7 RAM macro of this name (64 words of 21 bits,
// one port), for RTL simulation of WH_ASAP7 builds and for the gate-level netlist: the
// project's model wh_macro_model_1p with the macro's pins (timing there).
module fakeram7_64x21 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [5:0]  addr_in,
  input  logic [20:0] wd_in,
  output logic [20:0] rd_out
);

  wh_macro_model_1p #(
      .WIDTH(21),
      .DEPTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
