// wh_bpu: branch prediction unit, stages BP0 and BP1, one fetch block a cycle.
//
// Function: BP0 picks the lookup address (redirect, else the registered next address) and
//   reads the BTB set and the direction-counter row (pc XOR folded global history). BP1
//   finds the first predicted-taken CFI at or after the block's start position, forms the
//   next pc (BTB target, or the return stack for a return, or the next block) and writes
//   the block into the FTQ; calls push and returns pop the return stack. BP0 assumes the
//   block it looks up falls through, unless the level-0 BTB (wh_btb_l0) holds a next pc
//   for its address: then the next lookup is that pc. When BP1's prediction differs from
//   that assumption, the lookup made behind the block is dropped and BP1's next pc is
//   looked up (one bubble), and BP1 updates the level-0 BTB. Training (wh_bp_train) takes
//   the RAMs in a cycle without a redirect.
// Latency: lookup in c, FTQ write in c+1; a redirect is looked up in its own cycle. A
//   taken block whose next pc the level-0 BTB gave costs no bubble.
// Handshakes: a lookup is made only when the FTQ will have room for it (ftq_space_i),
//   so BP1 never waits; a redirect drops BP1's block.
module wh_bpu #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input  logic                            clk,
  input  logic                            rst_n,
  // Reset pc (static)
  input  wh_core_pkg::vaddr_t             boot_addr,
  // mwhctl.branch_pred_en
  input  logic                            pred_en_i,
  // Redirect (flush, kill, IF2 fix) from the FTQ
  input  wh_frontend_pkg::bp_redirect_t   redirect_i,
  // FTQ: room for a lookup made this cycle, and the BP1 write
  input  logic                            ftq_space_i,
  output logic                            ftq_wr_valid_o,
  output wh_frontend_pkg::ftq_block_t     ftq_wr_block_o,
  // Training: resolutions, kill, FTQ reads
  input  wh_core_pkg::br_resolve_t        resolve_i      [2],
  input  logic                            kill_valid_i,
  input  wh_core_pkg::br_resolve_t        kill_resolve_i,
  input  wh_core_pkg::ftq_idx_t           ftq_head_idx_i,
  output wh_core_pkg::ftq_idx_t           train_rd_idx_o [2],
  input  wh_core_pkg::vaddr_t             train_rd_pc_i  [2],
  input  wh_frontend_pkg::ftq_pred_t      train_rd_pred_i[2],
  // BTB invalidation of the way behind an IF2 fix (set and way of this BTB size)
  input  logic                            btb_inv_valid_i,
  input  logic [$clog2(CFG.btb_entries / CFG.btb_ways)-1:0] btb_inv_set_i,
  input  logic [((CFG.btb_ways > 1) ? $clog2(CFG.btb_ways) : 1)-1:0] btb_inv_way_i,
  // Performance event
  output logic                            perf_btb_miss_taken_o
);

  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  localparam int unsigned WAYS = CFG.btb_ways;
  localparam int unsigned SETS = CFG.btb_entries / CFG.btb_ways;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned ROWS = CFG.bht_entries / FETCH_PARCELS;
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned TAG_LSB = BLOCK_OFFSET_BITS + SET_BITS;
  // Level-0 BTB: one entry per 32 BTB entries
  localparam int unsigned L0_ENTRIES = (CFG.btb_entries >= 64) ? CFG.btb_entries / 32 : 2;
  // History bits in the counter index
  localparam int unsigned HIST_LEN = hist_len(ROW_BITS);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_bpu: configuration record fails cfg_check");
  end
  if (WAYS > MAX_BTB_WAYS || SETS < 2) begin : g_check_btb
    $fatal(1, "wh_bpu: btb_ways must be at most 4 with at least 2 sets");
  end
  if (CFG.bht_entries < 2 * FETCH_PARCELS) begin : g_check_bht
    $fatal(1, "wh_bpu: bht_entries must be at least 16");
  end

  // BP0
  logic redirect;
  vaddr_t pc0;
  ghist_t h0;
  logic train_go;
  bp_train_op_t train_op;
  logic lookup_go;
  logic [ROW_BITS-1:0] lookup_row;
  // BP1
  logic bp1_valid_q;
  vaddr_t bp1_pc_q;
  ghist_t bp1_hist_q;
  logic bp1_fire;
  logic [WAYS-1:0] btb_valid;
  btb_entry_t btb_entry[WAYS];
  bht_row_t bht_row;
  vaddr_t ras_top;
  ras_ptr_t ras_ptr;
  pos_t start_pos;
  logic [BTB_TAG_BITS-1:0] bp1_tag;
  logic [WAYS-1:0] way_match;
  logic [WAYS-1:0] way_taken;
  logic [FETCH_PARCELS-1:0] taken_at;
  logic any_taken;
  pos_t first_pos;
  logic [WAYS-1:0] sel_candidates;
  logic [WAY_BITS-1:0] sel_way;
  logic sel_len32;
  cfi_type_e sel_cfi;
  logic [BTB_TARGET_BITS-1:0] sel_target;
  logic taken;
  vaddr_t next_block;
  vaddr_t target;
  vaddr_t next_pc;
  vaddr_t return_addr;
  logic [BLOCK_OFFSET_BITS:0] return_low;
  vaddr_t seq_next;
  ftq_pred_t pred;
  // Next lookup
  vaddr_t bp_pc_q;
  vaddr_t bp_pc_d;
  ghist_t bp_hist_q;
  ghist_t bp_hist_d;
  logic bp1_valid_d;
  // Level-0 BTB: the next lookup assumed behind a block, and BP1's check of it
  logic l0_hit;
  vaddr_t l0_next_pc;
  logic guess_taken;
  logic bp1_guess_taken_q;
  vaddr_t bp1_guess_pc_q;
  logic [WAYS-1:0] way_target_eq;
  logic ras_eq;
  logic target_eq;
  logic agree;
  logic override;

  // Fold the newest HIST_LEN history bits into ROW_BITS by XOR of consecutive ROW_BITS-bit
  // pieces (the last piece zero-padded)
  function automatic logic [ROW_BITS-1:0] fold_hist(ghist_t hist);
    logic [ROW_BITS-1:0] folded;
    ghist_t used;
    used = hist & ghist_t'((64'd1 << HIST_LEN) - 1);
    folded = '0;
    for (int unsigned lsb = 0; lsb < HIST_LEN; lsb += ROW_BITS) begin
      folded ^= ROW_BITS'(used >> lsb);
    end
    return folded;
  endfunction

  // ---------------------------------------------------------------------------
  // BP0: lookup address and RAM access (a redirect first, then training, then lookup)
  // ---------------------------------------------------------------------------
  assign redirect = redirect_i.valid;
  assign pc0 = redirect ? redirect_i.pc : bp_pc_q;
  assign h0 = (redirect && !redirect_i.keep_state) ? redirect_i.hist : bp_hist_q;
  assign lookup_go = ftq_space_i && !train_go;
  assign lookup_row = pc0[BLOCK_OFFSET_BITS+:ROW_BITS] ^ fold_hist(h0);

  wh_bp_train #(
      .BTB_SETS   (SETS),
      .BTB_WAYS   (WAYS),
      .BHT_ROWS   (ROWS),
      .FTQ_ENTRIES(CFG.ftq_entries)
  ) u_train (
      .clk                  (clk),
      .rst_n                (rst_n),
      .resolve_i            (resolve_i),
      .kill_valid_i         (kill_valid_i),
      .kill_resolve_i       (kill_resolve_i),
      .ftq_head_idx_i       (ftq_head_idx_i),
      .ftq_rd_idx_o         (train_rd_idx_o),
      .ftq_rd_pc_i          (train_rd_pc_i),
      .ftq_rd_pred_i        (train_rd_pred_i),
      .redirect_i           (redirect),
      .op_valid_o           (train_go),
      .op_o                 (train_op),
      .perf_btb_miss_taken_o(perf_btb_miss_taken_o)
  );

  wh_btb #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_btb (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_en   (lookup_go),
      .rd_set  (pc0[BLOCK_OFFSET_BITS+:SET_BITS]),
      .rd_valid(btb_valid),
      .rd_entry(btb_entry),
      .wr_en   (train_go && train_op.btb_write),
      .wr_alloc(train_op.btb_alloc),
      .wr_set  (train_op.btb_set[SET_BITS-1:0]),
      .wr_way  (train_op.btb_way[WAY_BITS-1:0]),
      .wr_entry(train_op.btb_entry),
      .inv_en  (btb_inv_valid_i),
      .inv_set (btb_inv_set_i),
      .inv_way (btb_inv_way_i)
  );

  wh_bht #(
      .ROWS(ROWS)
  ) u_bht (
      .clk        (clk),
      .rst_n      (rst_n),
      .lookup_en  (lookup_go),
      .lookup_row (lookup_row),
      .rd_row_data(bht_row),
      .train_en   (train_go && train_op.bht_update),
      .train_row  (train_op.bht_row[ROW_BITS-1:0]),
      .train_pos  (train_op.bht_pos),
      .train_taken(train_op.bht_taken)
  );

  // ---------------------------------------------------------------------------
  // BP1: ways that hit at or after the start position, and their direction
  // ---------------------------------------------------------------------------
  assign start_pos = bp1_pc_q[BLOCK_OFFSET_BITS-1:1];
  assign bp1_tag = bp1_pc_q[TAG_LSB+:BTB_TAG_BITS] ^
      bp1_pc_q[TAG_LSB+BTB_TAG_BITS+:BTB_TAG_BITS];

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic dir_taken;
    assign way_match[w] = btb_valid[w] && btb_entry[w].tag == bp1_tag;
    assign dir_taken = btb_entry[w].cfi != CFI_BRANCH || bht_row[btb_entry[w].pos][1];
    assign way_taken[w] = way_match[w] && btb_entry[w].pos >= start_pos && dir_taken;
  end

  always_comb begin : p_taken_at
    taken_at = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      taken_at[btb_entry[w].pos] |= way_taken[w];
    end
  end

  // First taken position (lowest set bit); of two ways at that position the lower way
  always_comb begin : p_first_pos
    first_pos = '0;
    for (int unsigned p = FETCH_PARCELS; p > 0; p--) begin
      if (taken_at[p-1]) first_pos = pos_t'(p - 1);
    end
  end
  assign any_taken = taken_at != '0;

  for (genvar w = 0; w < WAYS; w++) begin : g_sel
    assign sel_candidates[w] = way_taken[w] && btb_entry[w].pos == first_pos;
  end

  always_comb begin : p_sel_way
    sel_way = '0;
    for (int unsigned w = WAYS; w > 0; w--) begin
      if (sel_candidates[w-1]) sel_way = WAY_BITS'(w - 1);
    end
  end

  assign sel_len32 = btb_entry[sel_way].len32;
  assign sel_cfi = btb_entry[sel_way].cfi;
  assign sel_target = btb_entry[sel_way].target;
  assign taken = any_taken && pred_en_i;

  // ---------------------------------------------------------------------------
  // BP1: next pc and the FTQ entry
  // ---------------------------------------------------------------------------
  assign next_block = {bp1_pc_q[63:BLOCK_OFFSET_BITS] + 1'b1, BLOCK_OFFSET_BITS'(0)};
  assign target = (sel_cfi == CFI_RET) ? ras_top :
      {bp1_pc_q[63:BTB_TARGET_MSB+1], sel_target, 1'b0};
  assign next_pc = taken ? target : next_block;
  // Return address: 2 or 4 added to the offset inside the block; a carry takes the next
  // block base (from the register), so no 64-bit add follows the way select
  assign return_low = {1'b0, first_pos, 1'b0} + (sel_len32 ? 5'd4 : 5'd2);
  assign return_addr = {return_low[BLOCK_OFFSET_BITS] ? next_block[63:BLOCK_OFFSET_BITS] :
                        bp1_pc_q[63:BLOCK_OFFSET_BITS], return_low[BLOCK_OFFSET_BITS-1:0]};

  always_comb begin : p_pred
    pred = '0;
    pred.taken = taken;
    pred.pos = taken ? first_pos : pos_t'(LAST_POS);
    pred.len32 = taken && sel_len32;
    pred.cfi = taken ? sel_cfi : CFI_NONE;
    pred.btb_way = btb_way_t'(sel_way);
    pred.hist = bp1_hist_q;
    pred.ras_ptr = ras_ptr;
    pred.ras_top = ras_top;
    pred.bht_ctr = bht_row;
    for (int unsigned w = 0; w < WAYS; w++) begin
      pred.btb_match[w] = way_match[w];
      pred.btb_pos[w] = btb_entry[w].pos;
    end
  end

  // ---------------------------------------------------------------------------
  // Level-0 BTB: BP0 looks up its registered address (not a redirect's, which comes late
  // in the cycle); BP1 checks the assumed next lookup against its own next pc. The target
  // compares are made per way in parallel with the way select.
  // ---------------------------------------------------------------------------
  wh_btb_l0 #(
      .ENTRIES(L0_ENTRIES)
  ) u_btb_l0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .lookup_pc  (bp_pc_q[63:1]),
      .hit        (l0_hit),
      .hit_next_pc(l0_next_pc),
      .upd_write  (bp1_fire && taken && !(bp1_guess_taken_q && target_eq)),
      .upd_inval  (bp1_fire && !taken && bp1_guess_taken_q),
      .upd_pc     (bp1_pc_q[63:1]),
      .upd_next_pc(next_pc)
  );

  assign guess_taken = !redirect && l0_hit;

  for (genvar w = 0; w < WAYS; w++) begin : g_target_eq
    assign way_target_eq[w] = {bp1_pc_q[63:BTB_TARGET_MSB+1], btb_entry[w].target, 1'b0} ==
        bp1_guess_pc_q;
  end
  assign ras_eq = ras_top == bp1_guess_pc_q;
  assign target_eq = (sel_cfi == CFI_RET) ? ras_eq : way_target_eq[sel_way];
  assign agree = taken ? (bp1_guess_taken_q && target_eq) : !bp1_guess_taken_q;
  assign override = bp1_fire && !agree;

  assign bp1_fire = bp1_valid_q && !redirect;
  assign ftq_wr_valid_o = bp1_fire;
  assign ftq_wr_block_o = '{start_pc: bp1_pc_q, next_pc: next_pc, pred: pred};

  wh_ras #(
      .ENTRIES(CFG.ras_entries)
  ) u_ras (
      .clk         (clk),
      .rst_n       (rst_n),
      .top         (ras_top),
      .ptr         (ras_ptr),
      .push        (bp1_fire && taken && sel_cfi == CFI_CALL),
      .push_addr   (return_addr),
      .pop         (bp1_fire && taken && sel_cfi == CFI_RET),
      .restore     (redirect && !redirect_i.keep_state),
      .restore_ckpt_ptr(redirect_i.ras_ckpt_ptr),
      .restore_ckpt_top(redirect_i.ras_ckpt_top),
      .restore_ptr (redirect_i.ras_ptr),
      .restore_push(redirect_i.ras_push),
      .restore_addr(redirect_i.ras_push_addr)
  );

  // ---------------------------------------------------------------------------
  // Next lookup: BP1's next pc when it differs from what was assumed behind its block,
  // else the level-0 BTB's next pc or the block after this lookup
  // ---------------------------------------------------------------------------
  always_comb begin : p_next_lookup
    if (override) begin
      bp_pc_d   = next_pc;
      bp_hist_d = {bp1_hist_q[GHIST_BITS-2:0], taken};
    end else if (lookup_go) begin
      bp_pc_d   = guess_taken ? l0_next_pc : seq_next;
      bp_hist_d = {h0[GHIST_BITS-2:0], guess_taken};
    end else begin
      bp_pc_d   = pc0;
      bp_hist_d = h0;
    end
  end

  // The block after this lookup's block: from the redirect (formed in parallel by the FTQ)
  // or from the registered next lookup address
  assign seq_next = redirect ? redirect_i.next_block :
      {bp_pc_q[63:BLOCK_OFFSET_BITS] + 1'b1, BLOCK_OFFSET_BITS'(0)};
  assign bp1_valid_d = lookup_go && !override;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bp_pc_q <= boot_addr;
      bp_hist_q <= '0;
      bp1_valid_q <= 1'b0;
      bp1_guess_taken_q <= 1'b0;
    end else begin
      bp_pc_q <= bp_pc_d;
      bp_hist_q <= bp_hist_d;
      bp1_valid_q <= bp1_valid_d;
      if (lookup_go) begin
        bp1_guess_taken_q <= guess_taken;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_go) begin
      bp1_pc_q <= pc0;
      bp1_hist_q <= h0;
      bp1_guess_pc_q <= l0_next_pc;
    end
  end

endmodule
