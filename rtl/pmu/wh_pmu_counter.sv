// wh_pmu_counter: 64-bit event counter of the performance monitor.
//
// Function: adds inc (0 .. 2^16 - 1) each cycle when count_en is set; a write (wr_en) sets
//   the value and wins over the increment of that cycle. The add is split: the low 16 bits
//   add inc, and their carry selects between the upper 48 bits and the upper bits plus one,
//   which is formed from the register in parallel, so no 64-bit carry chain follows the
//   event selection. ovf flags an increment that carries out of bit 63 (the counter wraps);
//   a write is never an overflow.
// Latency: the new value is visible in the cycle after the increment or write; ovf is
//   combinational in the cycle of the increment.
// Handshakes: none.
module wh_pmu_counter
  import wh_pmu_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  input  logic         count_en,
  input  event_count_t inc,
  input  logic         wr_en,
  input  logic  [63:0] wr_data,
  output logic  [63:0] value,
  output logic         ovf
);

  localparam int unsigned LB = EVENT_COUNT_BITS;

  logic [LB-1:0] lo_q;
  logic [63:LB] hi_q;
  logic [LB:0] lo_sum;
  logic [63:LB] hi_inc;
  logic [63:LB] hi_one;
  logic hi_full;

  assign lo_sum = {1'b0, lo_q} + {1'b0, inc};
  assign hi_one = {{(63 - LB) {1'b0}}, 1'b1};
  assign hi_inc = hi_q + hi_one;
  assign hi_full = &hi_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lo_q <= '0;
      hi_q <= '0;
    end else if (wr_en) begin
      lo_q <= wr_data[LB-1:0];
      hi_q <= wr_data[63:LB];
    end else if (count_en) begin
      lo_q <= lo_sum[LB-1:0];
      hi_q <= lo_sum[LB] ? hi_inc : hi_q;
    end
  end

  assign value = {hi_q, lo_q};
  assign ovf = count_en && !wr_en && lo_sum[LB] && hi_full;

endmodule
