// wh_issue_ready_table: ready state of every wake tag of one register class, read at
// dispatch.
//
// Function: one ready bit and one speculative load set per tag (physical register of the
//   class FP_CLASS: the integer file, or the FP file). An effective broadcast of the class
//   (candidate class and tag decoded from registers, then its qualifier) sets its tag
//   ready with its set; a dispatched destination of the class clears
//   its tag (this wins over a broadcast of the same cycle); a replayed slot clears every
//   tag whose set holds it, in its cycle and in the next one (replay_clr: a broadcast of
//   the replay cycle may have set it); a hit leaves every set; a flush empties every set
//   and keeps the ready bits (the registers of the committed map are ready). Reset: every
//   tag ready with an empty set.
// Latency: reads are combinational and see the state at the start of the cycle; updates
//   are visible from the next cycle (the dispatch logic merges the same cycle's
//   broadcasts and group dependences itself).
// Handshakes: none.
module wh_issue_ready_table #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  parameter int unsigned NUM_RD = 1,
  parameter int unsigned NUM_CLR = 1,
  parameter logic FP_CLASS = 1'b0,
  localparam int unsigned NUM_TAGS = FP_CLASS ? CFG.fp_phys_regs : CFG.phys_regs
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Updates
  input wh_core_pkg::wakeup_t [wh_issue_pkg::NUM_WAKE-1:0] wake,
  input logic [wh_issue_pkg::NUM_WAKE-1:0] wake_ok,
  input logic [NUM_CLR-1:0] clr_valid,
  input logic [NUM_CLR-1:0] clr_fp,
  input wh_core_pkg::preg_t [NUM_CLR-1:0] clr_tag,
  input wh_core_pkg::ld_spec_t hits,
  input wh_core_pkg::ld_spec_t replay_clr,
  input logic flush,
  // Read ports (the caller selects the class)
  input wh_core_pkg::preg_t [NUM_RD-1:0] rd_tag,
  output logic [NUM_RD-1:0] rd_ready,
  output wh_core_pkg::ld_spec_t [NUM_RD-1:0] rd_spec
);

  import wh_core_pkg::*;
  import wh_issue_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_issue_ready_table: unsupported configuration record");
  end
  if (NUM_RD < 1 || NUM_CLR < 1) begin : g_check_ports
    $fatal(1, "wh_issue_ready_table: NUM_RD and NUM_CLR must be at least 1");
  end

  logic [NUM_TAGS-1:0] ready_q;
  ld_spec_t [NUM_TAGS-1:0] spec_q;
  logic [NUM_TAGS-1:0] ready_d;
  ld_spec_t [NUM_TAGS-1:0] spec_d;

  // A set taken from a broadcast loses the hits and keeps a slot replayed now (cleared in
  // the next cycle); a later bus position wins for the set.
  logic [NUM_TAGS-1:0][NUM_WAKE-1:0] hit;
  logic [NUM_TAGS-1:0] match;
  ld_spec_t [NUM_TAGS-1:0] match_spec;
  logic [NUM_TAGS-1:0] held_live;

  always_comb begin : p_update
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      match_spec[t] = '0;
      for (int unsigned b = 0; b < NUM_WAKE; b++) begin
        hit[t][b] = wake[b].valid && (wake[b].fp == FP_CLASS) && (wake[b].tag == preg_t'(t));
        if (hit[t][b] && wake_ok[b]) begin
          match_spec[t] = wake[b].ld_spec;
        end
      end
      match[t] = (hit[t] & wake_ok) != '0;
      held_live[t] = (spec_q[t] & replay_clr) == '0;
      if (match[t]) begin
        ready_d[t] = 1'b1;
        spec_d[t] = match_spec[t] & ~hits;
      end else begin
        ready_d[t] = ready_q[t] && held_live[t];
        spec_d[t] = held_live[t] ? (spec_q[t] & ~hits) : '0;
      end
      for (int unsigned c = 0; c < NUM_CLR; c++) begin
        if (clr_valid[c] && (clr_fp[c] == FP_CLASS) && (clr_tag[c] == preg_t'(t))) begin
          ready_d[t] = 1'b0;
          spec_d[t] = '0;
        end
      end
      if (flush) begin
        spec_d[t] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '1;
      spec_q <= '0;
    end else begin
      ready_q <= ready_d;
      spec_q <= spec_d;
    end
  end

  always_comb begin : p_read
    for (int unsigned r = 0; r < NUM_RD; r++) begin
      rd_ready[r] = 1'b0;
      rd_spec[r] = '0;
      for (int unsigned t = 0; t < NUM_TAGS; t++) begin
        if (rd_tag[r] == preg_t'(t)) begin
          rd_ready[r] = ready_q[t];
          rd_spec[r] = spec_q[t];
        end
      end
    end
  end

endmodule
