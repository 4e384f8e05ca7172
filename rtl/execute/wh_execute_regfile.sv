// wh_execute_regfile: physical integer register file, N_REGS x 64 bits in a wh_flop_array.
//
// Function: NUM_RD combinational read ports (rd_data[i] = entry rd_addr[i] in the same cycle;
//   an address at or above N_REGS reads zero) and NUM_WR write ports (entry wr[k].pdst takes
//   wr[k].data at the clock edge when wr[k].valid). No two write ports write one entry in a
//   cycle (each physical register has one producer in flight; the flop array's checker
//   asserts it). Addresses are decoded into the array's one-hot selects.
// Latency: a write in cycle w is read from cycle w+1 on; the bypass network covers cycle w.
// The entries are datapath registers: written with an enable, not reset.
module wh_execute_regfile #(
  parameter int unsigned N_REGS = 128,
  parameter int unsigned NUM_RD = 11,
  parameter int unsigned NUM_WR = 5
) (
  // Clock and synchronous reset (the entries are not reset; see wh_flop_array)
  input logic clk,
  input logic rst_n,
  // Read ports
  input wh_core_pkg::preg_t [NUM_RD-1:0] rd_addr,
  output wh_isa_pkg::xlen_t [NUM_RD-1:0] rd_data,
  // Write ports
  input wh_core_pkg::reg_write_t [NUM_WR-1:0] wr
);

  import wh_isa_pkg::*;

  if (N_REGS < 2 || N_REGS > wh_cfg_pkg::MAX_PHYS_REGS) begin : g_check_regs
    $fatal(1, "wh_execute_regfile: N_REGS must be between 2 and MAX_PHYS_REGS");
  end
  if (NUM_RD < 1 || NUM_WR < 1) begin : g_check_ports
    $fatal(1, "wh_execute_regfile: at least one read and one write port");
  end

  // Address decode: one-hot selects of the flop array (an address at or above N_REGS
  // matches no entry and reads zero)
  logic [NUM_RD-1:0][N_REGS-1:0] rd_sel;
  logic [NUM_WR-1:0][N_REGS-1:0] wr_en;
  xlen_t [NUM_WR-1:0] wr_data;

  always_comb begin : p_decode
    for (int unsigned i = 0; i < NUM_RD; i++) begin
      for (int unsigned r = 0; r < N_REGS; r++) begin
        rd_sel[i][r] = (32'(rd_addr[i]) == r);
      end
    end
    for (int unsigned k = 0; k < NUM_WR; k++) begin
      for (int unsigned r = 0; r < N_REGS; r++) begin
        wr_en[k][r] = wr[k].valid && (32'(wr[k].pdst) == r);
      end
      wr_data[k] = wr[k].data;
    end
  end

  wh_flop_array #(
      .ENTRIES     (N_REGS),
      .WIDTH       (XLEN),
      .RD_PORTS    (NUM_RD),
      .WR_PORTS    (NUM_WR),
      .WR_EXCLUSIVE(1'b1)
  ) u_array (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_data(wr_data),
      .rd_sel (rd_sel),
      .rd_data(rd_data)
  );

endmodule
