// wh_tb_probe_rob: bench probe of the ROB (bound into wh_rob in the top-level bench;
// nothing of it is in the RTL). It counts c03_irq_between_pair (test plan, C-03): an
// interrupt taken while a formed pair's head has retired and its tail has not. It keeps
// the number of retired pair heads whose tail has not retired (the ROB entries' pair
// flags, in program order); a trap or flush drops the unretired tails, so the number
// restarts at zero after one.
// It also counts the FP pairs that the core formed, by operation class of head and tail
// (test plan, FPC-12: c_fp_pair_formed_<head>_<tail>, classes add (FADD, FSUB), mul
// (FMUL) and fma (the four fused multiply-add forms), decoded by the bench from the
// retired instructions): a retired pair tail of the FMA class is matched with the
// youngest retired, still unmatched FMA-class pair head whose FP destination it reads.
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
  localparam int NUM_CLASSES = 3;
  localparam string CLASS_NAME[NUM_CLASSES] = '{"add", "mul", "fma"};

  int open_heads;
  // Retired FMA-class pair heads whose tail has not retired: instruction words, oldest
  // first
  bit [31:0] fp_heads[$];

  initial begin
    wh_tb_cover_pkg::declare("c03_irq_between_pair");
    for (int h = 0; h < NUM_CLASSES; h++) begin
      for (int t = 0; t < NUM_CLASSES; t++) begin
        wh_tb_cover_pkg::declare($sformatf("c_fp_pair_formed_%s_%s", CLASS_NAME[h], CLASS_NAME[t]));
      end
    end
  end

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

  // FP pairs by class, in retirement order within the cycle
  always @(posedge clk) begin
    int hc;
    int tc;
    int fd;
    bit [31:0] insn;
    if (!rst_n) begin
      fp_heads.delete();
    end else begin
      for (int unsigned j = 0; j < W; j++) begin
        if (!retire[j]) continue;
        insn = win_static[j].insn;
        tc = wh_tb_pkg::wh_tb_cov_fp::fma_class(insn);
        if (win_static[j].pair_tail && tc >= 0) begin
          for (int k = fp_heads.size() - 1; k >= 0; k--) begin
            fd = wh_tb_pkg::wh_tb_cov_fp::fp_dest(fp_heads[k]);
            if (!wh_tb_pkg::wh_tb_cov_fp::reads_fp(insn, fd)) continue;
            hc = wh_tb_pkg::wh_tb_cov_fp::fma_class(fp_heads[k]);
            wh_tb_cover_pkg::hit($sformatf("c_fp_pair_formed_%s_%s", CLASS_NAME[hc], CLASS_NAME[tc]
                                 ));
            fp_heads.delete(k);
            break;
          end
        end
        if (win_static[j].pair_head && tc >= 0) begin
          fp_heads.push_back(insn);
          // A head whose tail never retires (the tail split off and killed) leaves the
          // list after eight younger heads
          if (fp_heads.size() > 8) void'(fp_heads.pop_front());
        end
      end
      if (irq_taken || flush) fp_heads.delete();
    end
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
