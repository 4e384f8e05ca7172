// wh_ftq: fetch target queue, the predicted blocks from BP1 until their last instruction
// commits.
//
// Function: a circular queue of ENTRIES blocks in flops (start pc, next pc, prediction
//   state) with head and tail pointers carrying a wrap bit. BP1 writes at the tail; commit
//   releases entries older than ftq_release_idx. A kill truncates the queue after the
//   killed instruction's entry and rewrites that entry's prediction with the resolution;
//   an IF2 redirect truncates after its entry and makes it fall through or end at the
//   jump or return that IF2 found; a flush empties the queue (storage kept). For each of
//   these the FTQ forms the BPU restart (pc, history and return-stack pointer and top
//   entry from the checkpoints of the entry of the instruction that caused it) and the
//   fetch restart pointer. The flushed instruction's entry is the ROB head's (commit read
//   port slot 0) in the ROB's event cycle, two cycles before the flush.
//   Read ports return the block base (pc of offset 0) and the next pc, combinationally.
// Latency: redirects and reads are combinational; updates take effect in the next cycle.
// Handshakes: priority flush, kill, fix, BP1 write. space_o tells the BPU whether a lookup
//   made in this cycle will find room when it reaches BP1.
module wh_ftq #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  // Derived widths, not to be overridden
  localparam int unsigned IDX_BITS = $clog2(CFG.ftq_entries),
  localparam int unsigned PTR_BITS = IDX_BITS + 1,
  localparam int unsigned BTB_SET_BITS = $clog2(CFG.btb_entries / CFG.btb_ways),
  localparam int unsigned BTB_WAY_BITS = (CFG.btb_ways > 1) ? $clog2(CFG.btb_ways) : 1
) (
  // Clock and synchronous reset
  input  logic                                  clk,
  input  logic                                  rst_n,
  // BP1 write and room for the next lookup
  input  logic                                  wr_valid_i,
  input  wh_frontend_pkg::ftq_block_t           wr_block_i,
  output logic                                  space_o,
  // Flush from commit
  input  logic                                  flush_valid_i,
  input  wh_core_pkg::flush_kind_e              flush_kind_i,
  input  wh_core_pkg::vaddr_t                   flush_pc_i,
  input  logic                                  flush_fence_i_i,
  // The ROB head is valid (commit read port slot 0 names its entry)
  input  logic                                  cm_head_valid_i,
  // Kill from branch resolution
  input  logic                                  kill_valid_i,
  input  wh_core_pkg::br_resolve_t              kill_resolve_i,
  // IF2 redirect (registered by the aligner)
  input  wh_frontend_pkg::if2_redirect_t        fix_i,
  // Release from commit
  input  logic                                  release_valid_i,
  input  wh_core_pkg::ftq_idx_t                 release_idx_i,
  // Restart of the BPU and of the fetch stages
  output wh_frontend_pkg::bp_redirect_t         bp_redirect_o,
  output wh_frontend_pkg::fetch_redirect_t      fetch_redirect_o,
  output logic                   [PTR_BITS-1:0] redirect_ptr_o,
  // BTB set and way to invalidate after a fix
  output logic                                  btb_inv_valid_o,
  output logic [BTB_SET_BITS-1:0]               btb_inv_set_o,
  output logic [BTB_WAY_BITS-1:0]               btb_inv_way_o,
  // Pointers
  output logic                   [PTR_BITS-1:0] tail_ptr_o,
  output wh_core_pkg::ftq_idx_t                 head_idx_o,
  // Fetch read (IF0)
  input  logic                   [PTR_BITS-1:0] fetch_ptr_i,
  output wh_core_pkg::vaddr_t                   fetch_pc_o,
  output wh_frontend_pkg::ftq_pred_t            fetch_pred_o,
  // Training reads (T1)
  input  wh_core_pkg::ftq_idx_t                 train_idx_i   [2],
  output wh_core_pkg::vaddr_t                   train_pc_o    [2],
  output wh_frontend_pkg::ftq_pred_t            train_pred_o  [2],
  // PC read ports: execute, commit, decode, rename (store-set predictor index)
  wh_ftq_read_if.ftq                            exe_rd,
  wh_ftq_read_if.ftq                            cm_rd,
  wh_ftq_read_if.ftq                            dec_rd,
  wh_ftq_read_if.ftq                            rn_rd
);

  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  localparam int unsigned ENTRIES = CFG.ftq_entries;
  localparam int unsigned IDX_PAD = FTQ_IDX_BITS - IDX_BITS;
  // Read ports of the interfaces (wh_ftq_read_if N): execute, commit, decode, rename
  localparam int unsigned EXE_N = 3;
  localparam int unsigned CM_N = CFG.decode_width;
  localparam int unsigned DEC_N = 1;
  localparam int unsigned RN_N = CFG.decode_width;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_ftq: configuration record fails cfg_check");
  end
  if (ENTRIES < 4) begin : g_check_entries
    $fatal(1, "wh_ftq: ftq_entries must be at least 4");
  end

  vaddr_t start_pc_q[ENTRIES];
  vaddr_t next_pc_q[ENTRIES];
  // Prediction state of each entry: a flop array (32 x 142 bits at vision-host is over the
  // synthesis flow's limit for an inferred memory). Read ports: the kill, fix and flush
  // entries, fetch and the two training reads. Write ports in priority order: the fix and
  // the kill rewrite their entry's resolution fields (read, modify, write), BP1 writes at
  // the tail.
  localparam int unsigned PRED_RD_KILL = 0;
  localparam int unsigned PRED_RD_FIX = 1;
  localparam int unsigned PRED_RD_FLUSH = 2;
  localparam int unsigned PRED_RD_FETCH = 3;
  localparam int unsigned PRED_RD_TRAIN = 4;  // and 5
  localparam int unsigned PRED_RD_PORTS = 6;
  localparam int unsigned PRED_WR_FIX = 0;
  localparam int unsigned PRED_WR_KILL = 1;
  localparam int unsigned PRED_WR_BP1 = 2;
  localparam int unsigned PRED_WR_PORTS = 3;
  logic [PRED_RD_PORTS-1:0][ENTRIES-1:0] pred_rd_sel;
  logic [PRED_RD_PORTS-1:0][$bits(ftq_pred_t)-1:0] pred_rd;
  logic [PRED_WR_PORTS-1:0][ENTRIES-1:0] pred_wr_en;
  logic [PRED_WR_PORTS-1:0][$bits(ftq_pred_t)-1:0] pred_wr;
  ftq_pred_t pred_fix_new;
  ftq_pred_t pred_kill_new;
  ftq_pred_t pred_kill;
  ftq_pred_t pred_fix;
  ftq_pred_t pred_flush;
  logic [PTR_BITS-1:0] head_q;
  logic [PTR_BITS-1:0] tail_q;
  logic [PTR_BITS-1:0] head_d;
  logic [PTR_BITS-1:0] tail_d;
  logic [PTR_BITS-1:0] count_d;
  logic [IDX_BITS-1:0] head_idx;
  logic [IDX_BITS-1:0] tail_idx;
  logic [IDX_BITS-1:0] kill_idx;
  logic [IDX_BITS-1:0] fix_idx;
  logic [PTR_BITS-1:0] kill_ptr;
  logic [PTR_BITS-1:0] fix_ptr;
  logic [PTR_BITS-1:0] release_ptr;
  logic do_kill;
  logic do_fix;
  logic do_write;
  // Kill
  logic [GHIST_BITS-2:0] kill_hist;  // history bits kept after the shift
  ras_ptr_t kill_ras_ckpt;
  block_base_t kill_base;
  block_base_t kill_base_1;
  block_base_t kill_base_2;
  logic [BLOCK_OFFSET_BITS:0] kill_fall_low;  // offset of the fall-through, carry on top
  vaddr_t kill_fall;
  vaddr_t kill_fall_block;
  vaddr_t kill_next;
  vaddr_t kill_next_block;
  ras_ptr_t kill_ras_ptr;
  // IF2 redirect
  logic [GHIST_BITS-2:0] fix_hist;
  ras_ptr_t fix_ras_ckpt;
  vaddr_t fix_ras_top;
  block_base_t fix_base;
  block_base_t fix_base_1;
  vaddr_t fix_next;
  vaddr_t fix_next_block;
  vaddr_t jump_pc;
  vaddr_t jump_imm;
  vaddr_t jump_target;
  block_base_t jump_target_next;
  vaddr_t jump_target_block;
  logic [BLOCK_OFFSET_BITS:0] fix_link_low;
  vaddr_t fix_link;
  logic fix_taken;
  vaddr_t fix_target;
  vaddr_t fix_target_block;
  ras_ptr_t fix_ras_ptr;
  // Flush
  logic [1:0] cm_head_valid_q;
  logic [IDX_BITS-1:0] cm_head_idx_q[2];
  logic [IDX_BITS-1:0] flush_idx;
  logic [IDX_BITS-1:0] flush_dist;
  logic flush_next_seq;
  ghist_t flush_hist;
  vaddr_t flush_next_block;

  // Full pointer of an entry index held in the queue: the head plus the distance from
  // the head, taken modulo the queue size (IDX_BITS wide) before it is widened
  function automatic logic [PTR_BITS-1:0] ptr_of(logic [IDX_BITS-1:0] idx,
                                                 logic [PTR_BITS-1:0] head);
    logic [IDX_BITS-1:0] distance;
    distance = idx - head[IDX_BITS-1:0];
    return head + PTR_BITS'(distance);
  endfunction

  function automatic ftq_idx_t to_ftq_idx(logic [IDX_BITS-1:0] idx);
    return ftq_idx_t'({{IDX_PAD{1'b0}}, idx});
  endfunction

  assign head_idx = head_q[IDX_BITS-1:0];
  assign tail_idx = tail_q[IDX_BITS-1:0];
  assign kill_idx = kill_resolve_i.ftq_idx[IDX_BITS-1:0];
  assign fix_idx = fix_i.ftq_idx[IDX_BITS-1:0];
  assign kill_ptr = ptr_of(kill_idx, head_q);
  assign fix_ptr = ptr_of(fix_idx, head_q);
  assign release_ptr = ptr_of(release_idx_i[IDX_BITS-1:0], head_q);

  assign do_kill = kill_valid_i && !flush_valid_i;
  assign do_fix = fix_i.valid && !flush_valid_i && !kill_valid_i;
  assign do_write = wr_valid_i && !flush_valid_i && !kill_valid_i && !fix_i.valid;

  // ---------------------------------------------------------------------------
  // Pointers and room for a lookup of this cycle (it writes in the next cycle)
  // ---------------------------------------------------------------------------
  always_comb begin : p_tail
    tail_d = tail_q;
    if (flush_valid_i) begin
      tail_d = tail_q;
    end else if (do_kill) begin
      tail_d = kill_ptr + 1'b1;
    end else if (do_fix) begin
      tail_d = fix_ptr + 1'b1;
    end else if (do_write) begin
      tail_d = tail_q + 1'b1;
    end
  end

  always_comb begin : p_head
    head_d = head_q;
    if (flush_valid_i) begin
      head_d = tail_q;
    end else if (release_valid_i) begin
      head_d = release_ptr;
    end
  end

  assign count_d = tail_d - head_d;
  assign space_o = count_d < PTR_BITS'(ENTRIES);

  // ---------------------------------------------------------------------------
  // Kill: next pc, history and return stack of the resolved instruction
  // ---------------------------------------------------------------------------
  assign kill_hist = pred_kill.hist[GHIST_BITS-2:0];
  assign kill_ras_ckpt = pred_kill.ras_ptr;
  // The fall-through adds 2 or 4 to the offset inside the block; a carry selects the next
  // block base, computed in parallel, so that no 64-bit add follows the entry read
  assign kill_base = start_pc_q[kill_idx][63:BLOCK_OFFSET_BITS];
  assign kill_base_1 = kill_base + 1'b1;
  assign kill_base_2 = kill_base + BASE_BITS'(2'd2);
  assign kill_fall_low = {1'b0, kill_resolve_i.ftq_offset, 1'b0} +
      (kill_resolve_i.is_rvc ? 5'd2 : 5'd4);
  assign kill_fall = {kill_fall_low[BLOCK_OFFSET_BITS] ? kill_base_1 : kill_base,
                      kill_fall_low[BLOCK_OFFSET_BITS-1:0]};
  assign kill_fall_block = {kill_fall_low[BLOCK_OFFSET_BITS] ? kill_base_2 : kill_base_1,
                            BLOCK_OFFSET_BITS'(0)};
  assign kill_next = kill_resolve_i.taken ? kill_resolve_i.target : kill_fall;
  assign kill_next_block = kill_resolve_i.taken ?
      {kill_resolve_i.target[63:BLOCK_OFFSET_BITS] + 1'b1, BLOCK_OFFSET_BITS'(0)} :
      kill_fall_block;

  always_comb begin : p_kill_ras
    kill_ras_ptr = kill_ras_ckpt;
    if (kill_resolve_i.cfi_type == CFI_CALL) begin
      kill_ras_ptr = kill_ras_ckpt + 1'b1;
    end else if (kill_resolve_i.cfi_type == CFI_RET) begin
      kill_ras_ptr = kill_ras_ckpt - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // IF2 redirect: the entry falls through to the next block, or ends at the jump or
  // return found in IF2 (target from the jump's offset or the checkpointed return-stack
  // top; a call pushes its return address)
  // ---------------------------------------------------------------------------
  assign fix_hist = pred_fix.hist[GHIST_BITS-2:0];
  assign fix_ras_ckpt = pred_fix.ras_ptr;
  assign fix_ras_top = pred_fix.ras_top;
  assign fix_base = start_pc_q[fix_idx][63:BLOCK_OFFSET_BITS];
  assign fix_base_1 = fix_base + 1'b1;
  assign fix_next = {fix_base_1, BLOCK_OFFSET_BITS'(0)};
  assign fix_next_block = {fix_base + BASE_BITS'(2'd2), BLOCK_OFFSET_BITS'(0)};
  assign jump_pc = {fix_base, fix_i.pos, 1'b0};
  assign jump_imm = {{(64 - JUMP_IMM_BITS) {fix_i.imm[JUMP_IMM_BITS-1]}}, fix_i.imm};
  // Two adds in parallel (the second with a third operand), so that the next block base
  // does not wait for the target
  assign jump_target = jump_pc + jump_imm;
  assign jump_target_next = BASE_BITS'((jump_pc + jump_imm + vaddr_t'(FETCH_BYTES)) >>
                                       BLOCK_OFFSET_BITS);
  assign jump_target_block = {jump_target_next, BLOCK_OFFSET_BITS'(0)};
  assign fix_link_low = {1'b0, fix_i.pos, 1'b0} + (fix_i.len32 ? 5'd4 : 5'd2);
  assign fix_link = {fix_link_low[BLOCK_OFFSET_BITS] ? fix_base_1 : fix_base,
                     fix_link_low[BLOCK_OFFSET_BITS-1:0]};
  assign fix_taken = fix_i.kind != IF2_FALL;

  always_comb begin : p_fix_target
    if (fix_i.kind == IF2_JUMP) begin
      fix_target = jump_target;
      fix_target_block = jump_target_block;
    end else if (fix_i.kind == IF2_RET) begin
      fix_target = fix_ras_top;
      fix_target_block = {fix_ras_top[63:BLOCK_OFFSET_BITS] + 1'b1, BLOCK_OFFSET_BITS'(0)};
    end else begin
      fix_target = fix_next;
      fix_target_block = fix_next_block;
    end
  end

  always_comb begin : p_fix_ras
    fix_ras_ptr = fix_ras_ckpt;
    if (fix_i.kind == IF2_RET) begin
      fix_ras_ptr = fix_ras_ckpt - 1'b1;
    end else if (fix_i.kind == IF2_JUMP && fix_i.cfi == CFI_CALL) begin
      fix_ras_ptr = fix_ras_ckpt + 1'b1;
    end
  end

  assign btb_inv_valid_o = do_fix && fix_i.btb_inv;
  assign btb_inv_set_o = start_pc_q[fix_idx][BLOCK_OFFSET_BITS+:BTB_SET_BITS];
  assign btb_inv_way_o = pred_fix.btb_way[BTB_WAY_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Flush: the checkpoints of the flushed instruction's entry. The ROB chooses the event
  // in cycle c with the instruction at its head, whose entry the ROB reads on the commit
  // port's slot 0 in that cycle, and flushes in c+2 (ROB chapter); the FTQ keeps that
  // read for two cycles. Without a head in c (an interrupt on an empty ROB, a withheld
  // head) or when the sampled entry is no longer held, the oldest entry is used: on an
  // empty ROB that is the block of the last retired instruction. A refetch that starts
  // in the next block (after a serializing instruction at the end of its block) takes the
  // history of that block: the entry fell through.
  // ---------------------------------------------------------------------------
  assign flush_dist = cm_head_idx_q[1] - head_idx;
  assign flush_idx = (cm_head_valid_q[1] && PTR_BITS'(flush_dist) < (tail_q - head_q)) ?
      cm_head_idx_q[1] : head_idx;
  assign flush_next_seq = flush_kind_i == FLUSH_REFETCH &&
      flush_pc_i[BLOCK_OFFSET_BITS] != start_pc_q[flush_idx][BLOCK_OFFSET_BITS];
  assign flush_hist = flush_next_seq ? {pred_flush.hist[GHIST_BITS-2:0], 1'b0} :
      pred_flush.hist;
  assign flush_next_block = {flush_pc_i[63:BLOCK_OFFSET_BITS] + 1'b1, BLOCK_OFFSET_BITS'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cm_head_valid_q <= '0;
    end else begin
      cm_head_valid_q <= {cm_head_valid_q[0], cm_head_valid_i};
    end
  end

  always_ff @(posedge clk) begin
    if (cm_head_valid_i) begin
      cm_head_idx_q[0] <= cm_rd.rd_idx[0][IDX_BITS-1:0];
    end
    if (cm_head_valid_q[0]) begin
      cm_head_idx_q[1] <= cm_head_idx_q[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Restarts
  // ---------------------------------------------------------------------------
  always_comb begin : p_bp_redirect
    bp_redirect_o = '0;
    bp_redirect_o.valid = flush_valid_i || kill_valid_i || fix_i.valid;
    if (flush_valid_i) begin
      // Checkpoints of the flushed instruction's entry; the BPU's own state when the
      // queue is empty
      bp_redirect_o.pc = flush_pc_i;
      bp_redirect_o.next_block = flush_next_block;
      bp_redirect_o.keep_state = head_q == tail_q;
      bp_redirect_o.hist = flush_hist;
      bp_redirect_o.ras_ptr = pred_flush.ras_ptr;
      bp_redirect_o.ras_ckpt_ptr = pred_flush.ras_ptr;
      bp_redirect_o.ras_ckpt_top = pred_flush.ras_top;
    end else if (kill_valid_i) begin
      bp_redirect_o.pc = kill_next;
      bp_redirect_o.next_block = kill_next_block;
      bp_redirect_o.hist = {kill_hist, kill_resolve_i.taken};
      bp_redirect_o.ras_ptr = kill_ras_ptr;
      bp_redirect_o.ras_ckpt_ptr = kill_ras_ckpt;
      bp_redirect_o.ras_ckpt_top = pred_kill.ras_top;
      bp_redirect_o.ras_push = kill_resolve_i.cfi_type == CFI_CALL;
      bp_redirect_o.ras_push_addr = kill_fall;
    end else begin
      bp_redirect_o.pc = fix_target;
      bp_redirect_o.next_block = fix_target_block;
      bp_redirect_o.hist = {fix_hist, fix_taken};
      bp_redirect_o.ras_ptr = fix_ras_ptr;
      bp_redirect_o.ras_ckpt_ptr = fix_ras_ckpt;
      bp_redirect_o.ras_ckpt_top = fix_ras_top;
      bp_redirect_o.ras_push = fix_i.kind == IF2_JUMP && fix_i.cfi == CFI_CALL;
      bp_redirect_o.ras_push_addr = fix_link;
    end
  end

  assign fetch_redirect_o.valid = flush_valid_i || kill_valid_i || fix_i.valid;
  assign fetch_redirect_o.clear_all = flush_valid_i || kill_valid_i;
  assign fetch_redirect_o.fence_i = flush_valid_i && flush_fence_i_i;
  assign redirect_ptr_o = tail_d;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  assign tail_ptr_o = tail_q;
  assign head_idx_o = to_ftq_idx(head_idx);
  assign fetch_pc_o = start_pc_q[fetch_ptr_i[IDX_BITS-1:0]];
  assign fetch_pred_o = ftq_pred_t'(pred_rd[PRED_RD_FETCH]);

  for (genvar i = 0; i < 2; i++) begin : g_train_rd
    assign train_pc_o[i] = start_pc_q[train_idx_i[i][IDX_BITS-1:0]];
    assign train_pred_o[i] = ftq_pred_t'(pred_rd[PRED_RD_TRAIN+i]);
  end

  for (genvar i = 0; i < EXE_N; i++) begin : g_exe_rd
    logic [IDX_BITS-1:0] idx;
    assign idx = exe_rd.rd_idx[i][IDX_BITS-1:0];
    assign exe_rd.rd_block_pc[i] = {start_pc_q[idx][63:BLOCK_OFFSET_BITS],
                                    BLOCK_OFFSET_BITS'(0)};
    assign exe_rd.rd_next_pc[i] = next_pc_q[idx];
  end

  for (genvar i = 0; i < CM_N; i++) begin : g_cm_rd
    logic [IDX_BITS-1:0] idx;
    assign idx = cm_rd.rd_idx[i][IDX_BITS-1:0];
    assign cm_rd.rd_block_pc[i] = {start_pc_q[idx][63:BLOCK_OFFSET_BITS],
                                   BLOCK_OFFSET_BITS'(0)};
    assign cm_rd.rd_next_pc[i] = next_pc_q[idx];
  end

  for (genvar i = 0; i < RN_N; i++) begin : g_rn_rd
    logic [IDX_BITS-1:0] idx;
    assign idx = rn_rd.rd_idx[i][IDX_BITS-1:0];
    assign rn_rd.rd_block_pc[i] = {start_pc_q[idx][63:BLOCK_OFFSET_BITS],
                                   BLOCK_OFFSET_BITS'(0)};
    assign rn_rd.rd_next_pc[i] = next_pc_q[idx];
  end

  for (genvar i = 0; i < DEC_N; i++) begin : g_dec_rd
    logic [IDX_BITS-1:0] idx;
    assign idx = dec_rd.rd_idx[i][IDX_BITS-1:0];
    assign dec_rd.rd_block_pc[i] = {start_pc_q[idx][63:BLOCK_OFFSET_BITS],
                                    BLOCK_OFFSET_BITS'(0)};
    assign dec_rd.rd_next_pc[i] = next_pc_q[idx];
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // Storage (not reset): BP1 writes at the tail; a kill or a fix rewrites one entry
  always_ff @(posedge clk) begin
    if (do_write) begin
      start_pc_q[tail_idx] <= wr_block_i.start_pc;
      next_pc_q[tail_idx]  <= wr_block_i.next_pc;
    end
    if (do_kill) begin
      next_pc_q[kill_idx] <= kill_next;
    end
    if (do_fix) begin
      next_pc_q[fix_idx] <= fix_target;
    end
  end

  // Prediction state: selects and the kill's and fix's rewritten words
  always_comb begin : p_pred_ports
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      pred_rd_sel[PRED_RD_KILL][e] = 32'(kill_idx) == e;
      pred_rd_sel[PRED_RD_FIX][e] = 32'(fix_idx) == e;
      pred_rd_sel[PRED_RD_FLUSH][e] = 32'(flush_idx) == e;
      pred_rd_sel[PRED_RD_FETCH][e] = 32'(fetch_ptr_i[IDX_BITS-1:0]) == e;
      pred_rd_sel[PRED_RD_TRAIN][e] = 32'(train_idx_i[0][IDX_BITS-1:0]) == e;
      pred_rd_sel[PRED_RD_TRAIN+1][e] = 32'(train_idx_i[1][IDX_BITS-1:0]) == e;
      pred_wr_en[PRED_WR_FIX][e] = do_fix && 32'(fix_idx) == e;
      pred_wr_en[PRED_WR_KILL][e] = do_kill && 32'(kill_idx) == e;
      pred_wr_en[PRED_WR_BP1][e] = do_write && 32'(tail_idx) == e;
    end
    pred_fix_new = pred_fix;
    pred_fix_new.taken = fix_taken;
    if (fix_taken) begin
      pred_fix_new.pos = fix_i.pos;
      pred_fix_new.len32 = fix_i.len32;
      pred_fix_new.cfi = fix_i.cfi;
    end
    pred_kill_new = pred_kill;
    pred_kill_new.taken = kill_resolve_i.taken;
    pred_kill_new.pos = kill_resolve_i.ftq_offset;
    pred_kill_new.len32 = !kill_resolve_i.is_rvc;
    pred_kill_new.cfi = kill_resolve_i.cfi_type;
    pred_wr[PRED_WR_FIX] = pred_fix_new;
    pred_wr[PRED_WR_KILL] = pred_kill_new;
    pred_wr[PRED_WR_BP1] = wr_block_i.pred;
  end

  assign pred_kill = ftq_pred_t'(pred_rd[PRED_RD_KILL]);
  assign pred_fix = ftq_pred_t'(pred_rd[PRED_RD_FIX]);
  assign pred_flush = ftq_pred_t'(pred_rd[PRED_RD_FLUSH]);
  // The flush reads only the history and the return-stack checkpoint of its entry
  (* unused *) logic unused_pred_flush;
  assign unused_pred_flush = ^pred_flush;

  wh_flop_array #(
      .ENTRIES     (ENTRIES),
      .WIDTH       ($bits(ftq_pred_t)),
      .RD_PORTS    (PRED_RD_PORTS),
      .WR_PORTS    (PRED_WR_PORTS),
      .WR_EXCLUSIVE(1'b0)
  ) u_pred (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (pred_wr_en),
      .wr_data(pred_wr),
      .rd_sel (pred_rd_sel),
      .rd_data(pred_rd)
  );

endmodule
