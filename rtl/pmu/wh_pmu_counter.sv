// wh_pmu_counter: 64-bit event counter of the performance monitor.
//
// Function: adds inc (0..7) each cycle when count_en is set; a write (wr_en) sets the value
//   and wins over the increment of that cycle. The add is split: the low 8 bits add inc,
//   and their carry selects between the upper 56 bits and the upper bits plus one, which
//   is formed from the register in parallel, so no 64-bit carry chain follows the event
//   selection.
// Latency: the new value is visible in the cycle after the increment or write.
// Handshakes: none.
module wh_pmu_counter (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        count_en,
  input  logic [ 2:0] inc,
  input  logic        wr_en,
  input  logic [63:0] wr_data,
  output logic [63:0] value
);

  logic [ 7:0] lo_q;
  logic [63:8] hi_q;
  logic [ 8:0] lo_sum;
  logic [63:8] hi_inc;

  assign lo_sum = {1'b0, lo_q} + {6'd0, inc};
  assign hi_inc = hi_q + 56'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lo_q <= '0;
      hi_q <= '0;
    end else if (wr_en) begin
      lo_q <= wr_data[7:0];
      hi_q <= wr_data[63:8];
    end else if (count_en) begin
      lo_q <= lo_sum[7:0];
      hi_q <= lo_sum[8] ? hi_inc : hi_q;
    end
  end

  assign value = {hi_q, lo_q};

endmodule
