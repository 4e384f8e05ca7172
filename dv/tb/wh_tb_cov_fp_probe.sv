// wh_tb_cov_fp_probe: bench probe of one issue-queue entry for the FP pairs (bound into
// every wh_issue_entry of the top-level bench; nothing of it is in the RTL). It counts
// what the commit trace cannot show of an FP pair (an entry holding a pair whose
// destination tag is an FP register):
// - c_fp_pair_split: the deadlock breaker splits the pair (a split grant that issues
//   the head alone and keeps the tail);
// - c_fp_pair_tail_killed: a branch kill removes the pair's tail and not its head while
//   the pair waits in the queue (the entry becomes a single instruction).
module wh_tb_cov_fp_probe (
  input logic clk,
  input logic rst_n,
  input logic valid_q,
  input logic is_pair_q,
  input logic dst_fp_q,
  input logic split_now,
  input logic kill_head,
  input logic kill_tail,
  input logic flush
);
  initial begin
    wh_tb_cover_pkg::declare("c_fp_pair_split");
    wh_tb_cover_pkg::declare("c_fp_pair_tail_killed");
  end

  always @(posedge clk) begin
    if (rst_n && valid_q && is_pair_q && dst_fp_q) begin
      if (split_now) wh_tb_cover_pkg::hit("c_fp_pair_split");
      if (kill_tail && !kill_head && !flush) wh_tb_cover_pkg::hit("c_fp_pair_tail_killed");
    end
  end
endmodule

bind wh_issue_entry wh_tb_cov_fp_probe u_tb_cov_fp (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid_q  (valid_q),
    .is_pair_q(is_pair_q),
    .dst_fp_q (dst_fp_q),
    .split_now(split_now),
    .kill_head(kill_head),
    .kill_tail(kill_tail),
    .flush    (flush)
);
