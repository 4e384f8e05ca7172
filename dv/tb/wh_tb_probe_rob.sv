// wh_tb_probe_rob: bench probe of the ROB (bound into wh_rob in the top-level bench;
// nothing of it is in the RTL). It counts c03_irq_between_pair (test plan, C-03): an
// interrupt taken while a formed pair's head has retired and its tail has not. It keeps
// the number of retired pair heads whose tail has not retired (the ROB entries' pair
// flags, in program order); a trap or flush drops the unretired tails, so the number
// restarts at zero after one.
module wh_tb_probe_rob #(
  parameter int unsigned W = 4
) (
  input logic                              clk,
  input logic                              rst_n,
  input logic                 [W-1:0]      retire,
  input wh_rob_pkg::rob_static_t [W-1:0]   win_static,
  input logic                              irq_taken,
  input logic                              flush
);
  int open_heads;

  initial wh_tb_cover_pkg::declare("c03_irq_between_pair");

  always @(posedge clk) begin
    int n;
    n = open_heads;
    for (int unsigned j = 0; j < W; j++) begin
      if (retire[j] && win_static[j].pair_head) n++;
      if (retire[j] && win_static[j].pair_tail && n > 0) n--;
    end
    if (rst_n && irq_taken && n > 0) wh_tb_cover_pkg::hit("c03_irq_between_pair");
    open_heads <= (!rst_n || irq_taken || flush) ? 0 : n;
  end
endmodule

bind wh_rob wh_tb_probe_rob #(
    .W(W)
) u_tb_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .retire    (retire),
    .win_static(win_static),
    .irq_taken (perf_d.interrupt),
    .flush     (perf_d.flush)
);
