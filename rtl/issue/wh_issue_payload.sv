// wh_issue_payload: payload store of the issue queue and the RF-stage issue registers.
//
// Function: per entry, the head (or single) instruction, the tail and the tail's link in
//   three wh_flop_array instances. Written at DS (whole entry), by a pending completion
//   (tail and link) and by a split (head from tail). Read in SL with the combinational
//   one-hot grant of each port (head on every port, tail and link on the pair ports P0,
//   P1, P6 and P7) and registered in the port's issue register, so that execute gets the
//   payload from flops at the start of RF.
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
  output wh_core_pkg::exe_uop_t [wh_issue_pkg::NUM_PAIR_PORTS-1:0] iss_tail,
  output wh_core_pkg::tail_link_t [wh_issue_pkg::NUM_PAIR_PORTS-1:0] iss_tail_link
);

  import wh_core_pkg::*;
  import wh_issue_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_issue_payload: unsupported configuration record");
  end

  // Write ports of the three arrays: dispatch slots 0 to W-1 first, then the port of the
  // pending completion (tail and link) or of the split (head). A dispatch slot writes a
  // free entry, a pending completion the pending entry and a split a valid issued one, so
  // no two ports write one entry (the arrays' checkers assert it); the lower port would win.
  localparam int unsigned WR_PORTS = W + 1;
  localparam int unsigned LATE_PORT = W;
  // Read ports: the grant of each issue port (head), of each pair port (tail and link); the
  // tail array also serves the split
  localparam int unsigned PAIR_PORTS = NUM_PAIR_PORTS;
  localparam int unsigned SPLIT_RD = PAIR_PORTS;
  localparam int unsigned UOP_BITS = $bits(exe_uop_t);
  localparam int unsigned LINK_BITS = $bits(tail_link_t);
  // The scheduler top passes no reset to the payload; the arrays reset nothing and their
  // checkers run from the first clock edge
  localparam logic ARRAY_RST_N = 1'b1;

  logic [WR_PORTS-1:0][N-1:0] head_wr_en;
  logic [WR_PORTS-1:0][N-1:0] tail_wr_en;
  logic [WR_PORTS-1:0][UOP_BITS-1:0] head_wr_data;
  logic [WR_PORTS-1:0][UOP_BITS-1:0] tail_wr_data;
  logic [WR_PORTS-1:0][LINK_BITS-1:0] link_wr_data;
  logic [NUM_PORTS-1:0][N-1:0] head_rd_sel;
  logic [PAIR_PORTS:0][N-1:0] tail_rd_sel;
  logic [PAIR_PORTS-1:0][N-1:0] link_rd_sel;
  logic [NUM_PORTS-1:0][UOP_BITS-1:0] head_rd;
  logic [PAIR_PORTS:0][UOP_BITS-1:0] tail_rd;
  logic [PAIR_PORTS-1:0][LINK_BITS-1:0] link_rd;

  // The entry write enable is the OR of the per-slot enables, which the arrays take
  (* unused *) logic unused_wr_en;
  assign unused_wr_en = ^wr_en;

  // ---------------------------------------------------------------------------
  // Write and read selects
  // ---------------------------------------------------------------------------
  // split_now marks at most one entry (the pair whose head is the oldest in the ROB): its
  // tail, read through the tail array's third port, is written into its head.
  always_comb begin : p_select
    for (int unsigned i = 0; i < W; i++) begin
      head_wr_en[i] = wr_slot_onehot[i];
      tail_wr_en[i] = wr_slot_onehot[i];
      head_wr_data[i] = disp_entry[i].head;
      tail_wr_data[i] = disp_entry[i].tail;
      link_wr_data[i] = disp_entry[i].tail_link;
    end
    head_wr_en[LATE_PORT] = split_now;
    tail_wr_en[LATE_PORT] = pend_cpl;
    head_wr_data[LATE_PORT] = tail_rd[SPLIT_RD];
    tail_wr_data[LATE_PORT] = pend_tail_uop;
    link_wr_data[LATE_PORT] = pend_tail_link;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      head_rd_sel[p] = grant_port[p];
    end
    for (int unsigned k = 0; k < PAIR_PORTS; k++) begin
      tail_rd_sel[k] = grant_port[pair_port(k)];
      link_rd_sel[k] = grant_port[pair_port(k)];
    end
    tail_rd_sel[SPLIT_RD] = split_now;
  end

  // ---------------------------------------------------------------------------
  // Arrays: head, tail and link of each entry
  // ---------------------------------------------------------------------------
  wh_flop_array #(
      .ENTRIES     (N),
      .WIDTH       (UOP_BITS),
      .RD_PORTS    (NUM_PORTS),
      .WR_PORTS    (WR_PORTS),
      .WR_EXCLUSIVE(1'b1)
  ) u_head (
      .clk    (clk),
      .rst_n  (ARRAY_RST_N),
      .wr_en  (head_wr_en),
      .wr_data(head_wr_data),
      .rd_sel (head_rd_sel),
      .rd_data(head_rd)
  );

  wh_flop_array #(
      .ENTRIES     (N),
      .WIDTH       (UOP_BITS),
      .RD_PORTS    (PAIR_PORTS + 1),
      .WR_PORTS    (WR_PORTS),
      .WR_EXCLUSIVE(1'b1)
  ) u_tail (
      .clk    (clk),
      .rst_n  (ARRAY_RST_N),
      .wr_en  (tail_wr_en),
      .wr_data(tail_wr_data),
      .rd_sel (tail_rd_sel),
      .rd_data(tail_rd)
  );

  wh_flop_array #(
      .ENTRIES     (N),
      .WIDTH       (LINK_BITS),
      .RD_PORTS    (PAIR_PORTS),
      .WR_PORTS    (WR_PORTS),
      .WR_EXCLUSIVE(1'b1)
  ) u_link (
      .clk    (clk),
      .rst_n  (ARRAY_RST_N),
      .wr_en  (tail_wr_en),
      .wr_data(link_wr_data),
      .rd_sel (link_rd_sel),
      .rd_data(link_rd)
  );

  // ---------------------------------------------------------------------------
  // Issue registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (capture_en[p]) begin
        iss_uop[p] <= exe_uop_t'(head_rd[p]);
      end
    end
    for (int unsigned k = 0; k < PAIR_PORTS; k++) begin
      if (capture_en[pair_port(k)]) begin
        iss_tail[k] <= exe_uop_t'(tail_rd[k]);
        iss_tail_link[k] <= tail_link_t'(link_rd[k]);
      end
    end
  end

endmodule
