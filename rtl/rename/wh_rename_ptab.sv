// wh_rename_ptab: written bit and wake tag of every physical register.
//
// Function: written[p] is set when the producer of p retires and cleared when p is
//   allocated; a set bit means the value is in the register file and a consumer needs no
//   wakeup. wake[p] is the tag the consumers of p wait on (p itself, or the MOP tag of the
//   pair p belongs to); it is written at allocation and read only while written[p] is
//   clear. A kill or flush changes neither: registers it frees are rewritten when they are
//   allocated again, and no restored mapping names them. Reset: every register written.
// Latency: reads are combinational from the registers (state at the start of the cycle).
// Handshakes: none.
module wh_rename_ptab #(
  parameter int unsigned NP = 128,
  parameter int unsigned W = 4,
  parameter int unsigned NRD = 8,
  parameter int unsigned CW = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Reads (RN2)
  input wh_core_pkg::preg_t [NRD-1:0] rd_preg,
  output logic [NRD-1:0] rd_written,
  output wh_core_pkg::preg_t [NRD-1:0] rd_wake,
  // Allocation writes (rn2_adv)
  input logic [W-1:0] wr_valid,
  input wh_core_pkg::preg_t [W-1:0] wr_preg,
  input wh_core_pkg::preg_t [W-1:0] wr_wake,
  // Retirement
  input wh_core_pkg::commit_slot_t [CW-1:0] commit
);

  import wh_core_pkg::*;

  if (NP > wh_cfg_pkg::MAX_PHYS_REGS || NP < 33) begin : g_check_np
    $fatal(1, "wh_rename_ptab: NP out of range");
  end

  logic [NP-1:0] written_q;
  preg_t [NP-1:0] wake_q;

  always_comb begin : p_read
    for (int unsigned r = 0; r < NRD; r++) begin
      rd_written[r] = 1'b1;
      rd_wake[r] = rd_preg[r];
      for (int unsigned p = 0; p < NP; p++) begin
        if (rd_preg[r] == preg_t'(p)) begin
          rd_written[r] = written_q[p];
          rd_wake[r] = wake_q[p];
        end
      end
    end
  end

  // Allocation and retirement never name the same register in one cycle: an allocated
  // register is free, a retiring one is in flight.
  logic [NP-1:0] written_d;
  logic [NP-1:0] wake_we;
  preg_t [NP-1:0] wake_d;

  always_comb begin : p_update
    written_d = written_q;
    wake_we = '0;
    wake_d = wake_q;
    for (int unsigned p = 0; p < NP; p++) begin
      for (int unsigned s = 0; s < CW; s++) begin
        if (commit[s].valid && commit[s].rd_valid && (commit[s].pdst == preg_t'(p))) begin
          written_d[p] = 1'b1;
        end
      end
      for (int unsigned i = 0; i < W; i++) begin
        if (wr_valid[i] && (wr_preg[i] == preg_t'(p))) begin
          written_d[p] = 1'b0;
          wake_we[p] = 1'b1;
          wake_d[p] = wr_wake[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) written_q <= '1;
    else written_q <= written_d;
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NP; p++) begin
      if (wake_we[p]) wake_q[p] <= wake_d[p];
    end
  end

endmodule
