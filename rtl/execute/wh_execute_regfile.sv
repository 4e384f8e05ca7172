// wh_execute_regfile: physical integer register file, N_REGS x 64 bits in flops.
//
// Function: NUM_RD combinational read ports (rd_data[i] = entry rd_addr[i] in the same cycle;
//   an address at or above N_REGS reads zero) and NUM_WR write ports (entry wr[k].pdst takes
//   wr[k].data at the clock edge when wr[k].valid). No two write ports write one entry in a
//   cycle (each physical register has one producer in flight; the checker asserts it).
// Latency: a write in cycle w is read from cycle w+1 on; the bypass network covers cycle w.
// The entries are datapath registers: written with an enable, not reset.
module wh_execute_regfile #(
  parameter int unsigned N_REGS = 128,
  parameter int unsigned NUM_RD = 11,
  parameter int unsigned NUM_WR = 5
) (
  // Clock
  input logic clk,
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

  localparam int unsigned IDX_BITS = $clog2(N_REGS);

  xlen_t regs_q[N_REGS];
  logic [N_REGS-1:0] wr_en;
  xlen_t wr_data[N_REGS];

  // Write decode: one-hot per port, AND-OR over the ports (at most one port hits an entry).
  always_comb begin : p_write_decode
    for (int unsigned r = 0; r < N_REGS; r++) begin
      wr_en[r] = 1'b0;
      wr_data[r] = '0;
      for (int unsigned k = 0; k < NUM_WR; k++) begin
        if (wr[k].valid && (32'(wr[k].pdst) == r)) begin
          wr_en[r] = 1'b1;
          wr_data[r] |= wr[k].data;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < N_REGS; r++) begin
      if (wr_en[r]) begin
        regs_q[r] <= wr_data[r];
      end
    end
  end

  always_comb begin : p_read
    for (int unsigned i = 0; i < NUM_RD; i++) begin
      rd_data[i] = (32'(rd_addr[i]) < N_REGS) ? regs_q[rd_addr[i][IDX_BITS-1:0]] : '0;
    end
  end

endmodule
