// wh_rename_map: speculative map table, committed map and checkpoint maps of one register
//   class.
//
// Function: the map table holds the physical register of each renamed architectural
//   register FIRST..31 (integer: FIRST = 1, x0 is never renamed; FP: FIRST = 0). The RN2
//   group writes its destinations of this class in slot order (the youngest slot wins); a
//   branch slot's checkpoint receives the map with the writes of the slots up to and
//   including the branch (a JAL's link register included). The checkpoints are a
//   wh_flop_array (one write port per slot, one read port for the kill). A kill restores
//   the map from the checkpoint in one cycle; a flush restores it from the committed map,
//   which retirement writes with rd -> pdst for the slots of this class. Reset: register
//   i -> physical register i, both maps.
// Latency: writes and restores are visible in the next cycle; map is the register.
// Handshakes: none. Priority: flush, kill, RN2 write.
module wh_rename_map #(
  parameter int unsigned W = 4,
  parameter int unsigned NC = 16,
  parameter int unsigned CW = 4,
  parameter int unsigned FIRST = 1
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Map table
  output wh_core_pkg::preg_t [31:FIRST] map,
  // RN2 group writes (rn2_adv), slot order; wr_valid only for slots of this class
  input logic wr_en,
  input logic [W-1:0] wr_valid,
  input wh_isa_pkg::areg_t [W-1:0] wr_rd,
  input wh_core_pkg::preg_t [W-1:0] wr_preg,
  // Checkpoint writes: checkpoint e takes the map after slot ck_slot[e]
  input logic [NC-1:0] ck_we,
  input wh_rename_pkg::slot_t [NC-1:0] ck_slot,
  // Recovery
  input logic kill,
  input logic [wh_core_pkg::BR_TAG_BITS-1:0] kill_tag,
  input logic flush,
  // Retirement (rd_valid only for slots of this class)
  input wh_core_pkg::commit_slot_t [CW-1:0] commit
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (W < 1 || W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename_map: W must be between 1 and 4");
  end
  if (NC < 2 || NC > wh_cfg_pkg::MAX_BR_CHECKPOINTS) begin : g_check_nc
    $fatal(1, "wh_rename_map: NC out of range");
  end
  if (FIRST > 1) begin : g_check_first
    $fatal(1, "wh_rename_map: FIRST must be 0 or 1");
  end

  localparam int unsigned NA = 32 - FIRST;
  localparam int unsigned CK_BITS = NA * PREG_BITS;

  typedef preg_t [31:FIRST] map_t;
  typedef logic [CK_BITS-1:0] ck_word_t;

  map_t map_q;
  map_t cmap_q;
  map_t cmap_d;
  map_t [W-1:0] snap;
  map_t ck_rd;
  map_t map_d;

  assign map = map_q;

  // ---------------------------------------------------------------------------
  // Snapshots: the map after each slot of the RN2 group
  // ---------------------------------------------------------------------------
  always_comb begin : p_snapshots
    map_t cur;
    cur = map_q;
    for (int unsigned i = 0; i < W; i++) begin
      for (int unsigned a = FIRST; a < 32; a++) begin
        if (wr_valid[i] && (wr_rd[i] == areg_t'(a))) cur[a] = wr_preg[i];
      end
      snap[i] = cur;
    end
  end

  // ---------------------------------------------------------------------------
  // Committed map: retirement writes, youngest slot wins
  // ---------------------------------------------------------------------------
  always_comb begin : p_cmap
    cmap_d = cmap_q;
    for (int unsigned s = 0; s < CW; s++) begin
      for (int unsigned a = FIRST; a < 32; a++) begin
        if (commit[s].valid && commit[s].rd_valid && (commit[s].rd == areg_t'(a))) begin
          cmap_d[a] = commit[s].pdst;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Map table next state
  // ---------------------------------------------------------------------------
  always_comb begin : p_map_next
    if (flush) map_d = cmap_d;
    else if (kill) map_d = ck_rd;
    else if (wr_en) map_d = snap[W-1];
    else map_d = map_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned a = FIRST; a < 32; a++) begin
        map_q[a] <= preg_t'(a);
        cmap_q[a] <= preg_t'(a);
      end
    end else begin
      map_q <= map_d;
      cmap_q <= cmap_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Checkpoint maps (datapath, written before use): port i writes the snapshot after
  // slot i into the checkpoints that slot i's branch takes; the kill reads one.
  // ---------------------------------------------------------------------------
  logic [W-1:0][NC-1:0] ck_wr_en;
  logic [W-1:0][CK_BITS-1:0] ck_wr_data;
  logic [0:0][NC-1:0] ck_rd_sel;
  logic [0:0][CK_BITS-1:0] ck_rd_data;

  always_comb begin : p_ck_ports
    for (int unsigned i = 0; i < W; i++) begin
      ck_wr_data[i] = ck_word_t'(snap[i]);
      for (int unsigned e = 0; e < NC; e++) begin
        ck_wr_en[i][e] = ck_we[e] && (ck_slot[e] == slot_t'(i));
      end
    end
    for (int unsigned e = 0; e < NC; e++) begin
      ck_rd_sel[0][e] = (kill_tag == BR_TAG_BITS'(e));
    end
    ck_rd = map_t'(ck_rd_data[0]);
  end

  wh_flop_array #(
      .ENTRIES     (NC),
      .WIDTH       (CK_BITS),
      .RD_PORTS    (1),
      .WR_PORTS    (W),
      .WR_EXCLUSIVE(1'b1)
  ) u_ck (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ck_wr_en),
      .wr_data(ck_wr_data),
      .rd_sel (ck_rd_sel),
      .rd_data(ck_rd_data)
  );

endmodule
