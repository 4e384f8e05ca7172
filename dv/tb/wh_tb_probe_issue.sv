// wh_tb_probe_issue: bench probe of one issue-queue entry (bound into every wh_issue_entry
// of the top-level bench; nothing of it is in the RTL). It counts the scheduler corner
// cases of the test plan that the commit trace cannot show:
// - c01_pair_head_replay (C-01): a load-hit speculation fails while the woken consumer is
//   a pair's head: a pair entry holds a head source (0 or 1) whose speculative load set
//   has a slot of this cycle's replay;
// - c06_pair_tail_replay (C-06): a pair entry that issued holds a tail source (2) whose
//   load set has a slot of this cycle's replay (the tail's operand is replayed with the
//   pair, before it reaches the waiting station);
// - c06_pair_grant_s3 (C-06): a pair granted in S+3 (or S+4) of a replaying load: an
//   issued pair entry returns to waiting (S+5, the load's resolution);
// - c06_pair_grant_s4 (C-06): a pair granted in the cycle of the replay of a slot of its
//   load set (S+5; the grant does not issue).
module wh_tb_probe_issue (
  input logic                                       clk,
  input logic                                       rst_n,
  input logic                                       valid_q,
  input logic                                       is_pair_q,
  input logic                                       issued_q,
  input logic                                       grant,
  input logic                                       replay_hit,
  input wh_core_pkg::ld_spec_t [wh_core_pkg::IQ_SRCS-1:0] src_spec_q,
  input wh_core_pkg::ld_spec_t                      replayed
);
  initial begin
    wh_tb_cover_pkg::declare("c01_pair_head_replay");
    wh_tb_cover_pkg::declare("c06_pair_tail_replay");
    wh_tb_cover_pkg::declare("c06_pair_grant_s3");
    wh_tb_cover_pkg::declare("c06_pair_grant_s4");
  end

  always @(posedge clk) begin
    if (rst_n && valid_q && is_pair_q) begin
      if (((src_spec_q[0] | src_spec_q[1]) & replayed) != '0) begin
        wh_tb_cover_pkg::hit("c01_pair_head_replay");
      end
      if (issued_q && (src_spec_q[2] & replayed) != '0) begin
        wh_tb_cover_pkg::hit("c06_pair_tail_replay");
      end
      if (issued_q && replay_hit) wh_tb_cover_pkg::hit("c06_pair_grant_s3");
      if (grant && replay_hit) wh_tb_cover_pkg::hit("c06_pair_grant_s4");
    end
  end
endmodule

bind wh_issue_entry wh_tb_probe_issue u_tb_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .valid_q    (valid_q),
    .is_pair_q  (is_pair_q),
    .issued_q   (issued_q),
    .grant      (grant),
    .replay_hit (replay_hit),
    .src_spec_q (src_spec_q),
    .replayed   (replayed)
);
