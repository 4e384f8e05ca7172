// wh_sync_2ff_chk: assertions for wh_sync_2ff (bound, black-box: cell ports only).
//
// Checks: q holds RESET_VALUE for the first STAGES cycles after reset and afterwards
//   equals d sampled STAGES cycles earlier. In simulation d is sampled at the clock, so
//   the latency is exact; the cycle of uncertainty of a real asynchronous input is not
//   modelled.
// Bind:
//   bind wh_sync_2ff wh_sync_2ff_chk #(
//       .WIDTH(WIDTH), .STAGES(STAGES), .RESET_VALUE(RESET_VALUE)) u_chk (
//       .clk(clk), .rst_n(rst_n), .d(d), .q(q));
module wh_sync_2ff_chk #(
  parameter int unsigned WIDTH = 1,
  parameter int unsigned STAGES = 2,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  // Clock and synchronous reset
  input logic             clk,
  input logic             rst_n,
  // Cell ports
  input logic [WIDTH-1:0] d,
  input logic [WIDTH-1:0] q
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam int unsigned CYCLE_BITS = $clog2(STAGES + 1);

  logic [CYCLE_BITS-1:0] cycles_q;  // clock edges since reset, saturated at STAGES
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (!settled) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

  assign settled = (cycles_q == CYCLE_BITS'(STAGES));

  a_reset_value :
  assert property (@(posedge clk) disable iff (!chk_en) !settled |-> q == RESET_VALUE)
  else $error("wh_sync_2ff_chk: q left its reset value too early");

  a_latency :
  assert property (@(posedge clk) disable iff (!chk_en) settled |-> q == $past(d, STAGES))
  else $error("wh_sync_2ff_chk: q is not d delayed by STAGES cycles");

endmodule
