// fakeram7_2048x39: simulation model of the ASAP7 RAM macro of this name (2048 words of 39 bits,
// one port), for RTL simulation of WH_ASAP7 builds and for the gate-level netlist: the
// project's model wh_macro_model_1p with the macro's pins (timing there).
module fakeram7_2048x39 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [10:0]  addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  wh_macro_model_1p #(
      .WIDTH(39),
      .DEPTH(2048)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
