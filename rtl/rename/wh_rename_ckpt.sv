// wh_rename_ckpt: branch checkpoint allocation and branch masks.
//
// Function: busy holds the allocated, unresolved checkpoints; it is also the branch mask
//   of the next renamed instruction. The RN2 group's branches take the lowest free
//   checkpoints in slot order (wh_prio_enc_multi). Each checkpoint keeps the mask of the
//   older checkpoints (its branch's br_mask). A correct resolution frees its checkpoint
//   and clears its bit in every mask. A kill of checkpoint k sets busy to k's mask
//   (every busy checkpoint is older than k, and in that mask, or k or younger, and freed);
//   a flush frees all.
// Latency: a checkpoint freed in cycle c can be allocated from c+1; cleared is the
//   combinational set of this cycle's correct resolutions.
// Handshakes: the stage control allocates only when ok.
module wh_rename_ckpt #(
  parameter int unsigned NC = 16,
  parameter int unsigned W = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // State and allocation (RN2)
  output wh_core_pkg::br_mask_t busy,
  output logic [wh_core_pkg::BR_TAG_BITS-1:0] free_idx[W],
  input wh_rename_pkg::cnt_t need,
  output logic ok,
  input logic alloc_en,
  // Checkpoint writes: checkpoint e takes the mask ck_mask[e]
  input logic [NC-1:0] ck_we,
  input wh_core_pkg::br_mask_t [NC-1:0] ck_mask,
  // Resolution, kill, flush
  input wh_core_pkg::br_resolve_t [1:0] resolve,
  input logic kill,
  input logic [wh_core_pkg::BR_TAG_BITS-1:0] kill_tag,
  input logic flush,
  output wh_core_pkg::br_mask_t cleared
);

  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (NC < 2 || NC > wh_cfg_pkg::MAX_BR_CHECKPOINTS) begin : g_check_nc
    $fatal(1, "wh_rename_ckpt: NC out of range");
  end
  if (W < 1 || W > NC) begin : g_check_w
    $fatal(1, "wh_rename_ckpt: W must be between 1 and NC");
  end

  localparam int unsigned IDX_BITS = (NC > 1) ? $clog2(NC) : 1;

  logic [NC-1:0] busy_q;
  br_mask_t [NC-1:0] mask_q;

  assign busy = br_mask_t'(busy_q);

  // ---------------------------------------------------------------------------
  // Free checkpoints, lowest first
  // ---------------------------------------------------------------------------
  logic pe_valid[W];
  logic [IDX_BITS-1:0] pe_index[W];
  logic [NC-1:0] pe_onehot[W];

  wh_prio_enc_multi #(
      .N(NC),
      .K(W)
  ) u_free (
      .in    (~busy_q),
      .valid (pe_valid),
      .index (pe_index),
      .onehot(pe_onehot)
  );

  always_comb begin : p_alloc
    ok = 1'b1;
    for (int unsigned k = 0; k < W; k++) begin
      free_idx[k] = '0;
      free_idx[k][IDX_BITS-1:0] = pe_index[k];
      if ((cnt_t'(k) < need) && !pe_valid[k]) ok = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Resolutions
  // ---------------------------------------------------------------------------
  always_comb begin : p_cleared
    cleared = '0;
    for (int unsigned j = 0; j < 2; j++) begin
      if (resolve[j].valid && !resolve[j].mispredict) begin
        for (int unsigned e = 0; e < NC; e++) begin
          if (resolve[j].br_tag == BR_TAG_BITS'(e)) cleared[e] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Busy set
  // ---------------------------------------------------------------------------
  logic [NC-1:0] busy_d;

  always_comb begin : p_busy
    logic [NC-1:0] alloc;
    logic [NC-1:0] kill_mask;
    alloc = '0;
    for (int unsigned k = 0; k < W; k++) begin
      if (cnt_t'(k) < need) alloc |= pe_onehot[k];
    end
    kill_mask = mask_q[0][NC-1:0];
    for (int unsigned e = 0; e < NC; e++) begin
      if (kill_tag == BR_TAG_BITS'(e)) kill_mask = mask_q[e][NC-1:0];
    end
    if (flush) busy_d = '0;
    else if (kill) busy_d = kill_mask & ~cleared[NC-1:0];
    else if (alloc_en) busy_d = (busy_q | alloc) & ~cleared[NC-1:0];
    else busy_d = busy_q & ~cleared[NC-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) busy_q <= '0;
    else busy_q <= busy_d;
  end

  // Masks of the checkpoints: written at allocation, resolved bits cleared. Control
  // state, since a kill reads the mask of any checkpoint it names.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NC; e++) begin
        if (ck_we[e]) mask_q[e] <= ck_mask[e] & ~cleared;
        else mask_q[e] <= mask_q[e] & ~cleared;
      end
    end
  end

endmodule
