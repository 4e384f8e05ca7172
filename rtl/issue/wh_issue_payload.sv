// wh_issue_payload: payload store of the issue queue and the RF-stage issue registers.
//
// Function: per entry, the head (or single) instruction, the tail and the tail's link in
//   flops. Written at DS (whole entry), by a pending completion (tail and link) and by a
//   split (head from tail). Read in SL with the combinational one-hot grant of each port
//   (head on every port, tail and link on the ALU lanes) and registered in the port's
//   issue register, so that execute gets the payload from flops at the start of RF.
//   The branch masks are kept by the entry control and replace br_mask at the output.
// Latency: a grant in t gives the payload in the issue register in t+1.
// Handshakes: none; the grants are one-hot per port (age matrix).
module wh_issue_payload #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned N = CFG.iq_entries,
  localparam int unsigned W = CFG.decode_width
) (
  // Clock (datapath only, no reset)
  input logic clk,
  // Writes
  input wh_core_pkg::iq_entry_t [W-1:0] disp_entry,
  input logic [W-1:0][N-1:0] wr_slot_onehot,
  input logic [N-1:0] wr_en,
  input logic [N-1:0] pend_cpl,
  input wh_core_pkg::exe_uop_t pend_tail_uop,
  input wh_core_pkg::tail_link_t pend_tail_link,
  input logic [N-1:0] split_now,
  // Read with the SL grants
  input logic [N-1:0] grant_port[wh_core_pkg::NUM_PORTS],
  input logic [wh_core_pkg::NUM_PORTS-1:0] capture_en,
  // Issue registers (RF)
  output wh_core_pkg::exe_uop_t [wh_core_pkg::NUM_PORTS-1:0] iss_uop,
  output wh_core_pkg::exe_uop_t [1:0] iss_tail,
  output wh_core_pkg::tail_link_t [1:0] iss_tail_link
);

  import wh_core_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_issue_payload: unsupported configuration record");
  end

  exe_uop_t [N-1:0] head_q;
  exe_uop_t [N-1:0] tail_q;
  tail_link_t [N-1:0] link_q;
  exe_uop_t [N-1:0] head_d;
  exe_uop_t [N-1:0] tail_d;
  tail_link_t [N-1:0] link_d;
  logic [N-1:0] head_en;
  logic [N-1:0] tail_en;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_comb begin : p_write
    for (int unsigned e = 0; e < N; e++) begin
      head_d[e] = tail_q[e];
      tail_d[e] = pend_tail_uop;
      link_d[e] = pend_tail_link;
      if (wr_en[e]) begin
        head_d[e] = '0;
        tail_d[e] = '0;
        link_d[e] = '0;
        for (int unsigned i = 0; i < W; i++) begin
          head_d[e] |= disp_entry[i].head & exe_uop_t'({$bits(exe_uop_t) {wr_slot_onehot[i][e]}});
          tail_d[e] |= disp_entry[i].tail & exe_uop_t'({$bits(exe_uop_t) {wr_slot_onehot[i][e]}});
          link_d[e] |= disp_entry[i].tail_link & tail_link_t'({$bits(
              tail_link_t
          ) {wr_slot_onehot[i][e]}});
        end
      end
      head_en[e] = wr_en[e] || split_now[e];
      tail_en[e] = wr_en[e] || pend_cpl[e];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < N; e++) begin
      if (head_en[e]) begin
        head_q[e] <= head_d[e];
      end
      if (tail_en[e]) begin
        tail_q[e] <= tail_d[e];
        link_q[e] <= link_d[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read with the grants, issue registers
  // ---------------------------------------------------------------------------
  exe_uop_t [NUM_PORTS-1:0] head_rd;
  exe_uop_t [1:0] tail_rd;
  tail_link_t [1:0] link_rd;

  always_comb begin : p_read
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      head_rd[p] = '0;
      for (int unsigned e = 0; e < N; e++) begin
        head_rd[p] |= head_q[e] & exe_uop_t'({$bits(exe_uop_t) {grant_port[p][e]}});
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      tail_rd[p] = '0;
      link_rd[p] = '0;
      for (int unsigned e = 0; e < N; e++) begin
        tail_rd[p] |= tail_q[e] & exe_uop_t'({$bits(exe_uop_t) {grant_port[p][e]}});
        link_rd[p] |= link_q[e] & tail_link_t'({$bits(tail_link_t) {grant_port[p][e]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (capture_en[p]) begin
        iss_uop[p] <= head_rd[p];
      end
    end
    for (int unsigned p = 0; p < 2; p++) begin
      if (capture_en[p]) begin
        iss_tail[p] <= tail_rd[p];
        iss_tail_link[p] <= link_rd[p];
      end
    end
  end

endmodule
