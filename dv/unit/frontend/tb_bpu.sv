// Unit test of the branch prediction unit (wh_bpu: BTB, direction counters, history, return
// stack, training) with the fetch target queue (wh_ftq), against a model written from the
// front-end chapter of the microarchitecture document.
//
// The bench runs a synthetic program: fetch blocks with up to three control transfers
// (conditional branches with always, never, alternating, loop-of-four, random and
// history-correlated patterns; jumps; calls; returns; indirect jumps with two targets;
// 16- and 32-bit forms, straddling ones included). It keeps the FTQ full and lets the BPU
// predict one block at a time (it releases one entry), compares every FTQ write with the
// model's prediction (same tables, same history and return stack), then executes the block
// on the program: it sends the resolution of each control transfer in order (two in one
// cycle where it can, with a younger one behind a kill that must be ignored), a kill on a
// misprediction, and waits until training is done before the next release. So the model
// applies predictions and training in the same order as the RTL. The power-up contents of
// the counter RAM and the return stack are undefined; the model takes them from the arrays
// at the start. IF2 is emulated: a direct jump, call or return of the program before the
// predicted-taken position (or in a block predicted to fall through) gets the IF2 redirect
// of the chapter, with its target from the offset or the checkpointed return-stack top.
// Flushes name the flushed instruction's entry on the commit read port two cycles before
// (or no head, for the oldest-entry fallback). Also: IF2 fixes after the program changes
// under a trained BTB,
// prediction disabled, and a reset in the middle. After each program phase the bench
// requires low misprediction rates for the simple patterns.
module tb_bpu;
  import tb_common_pkg::*;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned WAYS = CFG.btb_ways;
  localparam int unsigned SETS = CFG.btb_entries / CFG.btb_ways;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned ROWS = CFG.bht_entries / FETCH_PARCELS;
  localparam int unsigned ROW_BITS = $clog2(ROWS);
  localparam int unsigned RAS_N = CFG.ras_entries;
  localparam int unsigned FTQ_N = CFG.ftq_entries;
  localparam int unsigned FTQ_BITS_TB = $clog2(FTQ_N);
  localparam int unsigned PTR_BITS = FTQ_BITS_TB + 1;
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned TAG_LSB = 4 + SET_BITS;

  localparam longint unsigned SEED = 64'hB0B0_0000_0000_0031;
  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned BIG_BLOCKS = (CONFIG == 0) ? 1024 : 256;
  localparam int unsigned SMALL_BLOCKS = 12;
  localparam int unsigned MAX_BLOCKS = BIG_BLOCKS;
  localparam int unsigned NFUNC = 16;
  localparam vaddr_t CODE_BASE = 64'h0000_0000_8000_0000;
  localparam vaddr_t BOOT = CODE_BASE + 64'h20;

  typedef enum int {
    K_NONE,
    K_COND,
    K_JAL,
    K_CALL,
    K_RET,
    K_JALR
  } kind_e;

  typedef enum int {
    P_ALWAYS,
    P_NEVER,
    P_ALTERNATE,
    P_LOOP4,
    P_RANDOM,
    P_CORRELATED,
    P_COUNT
  } pattern_e;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  longint unsigned rng;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // DUT: BPU and FTQ
  // ---------------------------------------------------------------------------
  logic ftq_wr_valid;
  ftq_block_t ftq_wr_block;
  logic ftq_space;
  bp_redirect_t bp_redirect;
  fetch_redirect_t fetch_redirect;
  logic [PTR_BITS-1:0] redirect_ptr;
  logic btb_inv_valid;
  logic [SET_BITS-1:0] btb_inv_set;
  logic [((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] btb_inv_way;
  logic [PTR_BITS-1:0] tail_ptr;
  ftq_idx_t head_idx;
  ftq_idx_t train_idx[2];
  vaddr_t train_pc[2];
  ftq_pred_t train_pred[2];
  vaddr_t fetch_pc;
  ftq_pred_t fetch_pred;
  br_resolve_t resolve[2];
  logic kill_valid;
  br_resolve_t kill_resolve;
  logic flush_valid;
  flush_kind_e flush_kind;
  vaddr_t flush_pc;
  logic cm_head_valid;
  if2_redirect_t if2_fix;
  logic release_valid;
  ftq_idx_t release_idx;
  logic pred_en;
  logic perf_btb_miss_taken;

  wh_ftq_read_if #(.N(3)) exe_rd ();
  wh_ftq_read_if #(.N(W)) cm_rd ();
  wh_ftq_read_if #(.N(1)) dec_rd ();
  wh_ftq_read_if #(.N(W)) rn_rd ();

  wh_ftq #(
      .CFG(CFG)
  ) u_ftq (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid_i      (ftq_wr_valid),
      .wr_block_i      (ftq_wr_block),
      .space_o         (ftq_space),
      .flush_valid_i   (flush_valid),
      .flush_kind_i    (flush_kind),
      .flush_pc_i      (flush_pc),
      .flush_fence_i_i (1'b0),
      .cm_head_valid_i (cm_head_valid),
      .kill_valid_i    (kill_valid),
      .kill_resolve_i  (kill_resolve),
      .fix_i           (if2_fix),
      .release_valid_i (release_valid),
      .release_idx_i   (release_idx),
      .bp_redirect_o   (bp_redirect),
      .fetch_redirect_o(fetch_redirect),
      .redirect_ptr_o  (redirect_ptr),
      .btb_inv_valid_o (btb_inv_valid),
      .btb_inv_set_o   (btb_inv_set),
      .btb_inv_way_o   (btb_inv_way),
      .tail_ptr_o      (tail_ptr),
      .head_idx_o      (head_idx),
      .fetch_ptr_i     ('0),
      .fetch_pc_o      (fetch_pc),
      .fetch_pred_o    (fetch_pred),
      .train_idx_i     (train_idx),
      .train_pc_o      (train_pc),
      .train_pred_o    (train_pred),
      .exe_rd          (exe_rd),
      .cm_rd           (cm_rd),
      .dec_rd          (dec_rd),
      .rn_rd           (rn_rd)
  );

  wh_bpu #(
      .CFG(CFG)
  ) u_bpu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .boot_addr            (BOOT),
      .pred_en_i            (pred_en),
      .redirect_i           (bp_redirect),
      .ftq_space_i          (ftq_space),
      .ftq_wr_valid_o       (ftq_wr_valid),
      .ftq_wr_block_o       (ftq_wr_block),
      .resolve_i            (resolve),
      .kill_valid_i         (kill_valid),
      .kill_resolve_i       (kill_resolve),
      .ftq_head_idx_i       (head_idx),
      .train_rd_idx_o       (train_idx),
      .train_rd_pc_i        (train_pc),
      .train_rd_pred_i      (train_pred),
      .btb_inv_valid_i      (btb_inv_valid),
      .btb_inv_set_i        (btb_inv_set),
      .btb_inv_way_i        (btb_inv_way),
      .perf_btb_miss_taken_o(perf_btb_miss_taken)
  );

  bind wh_ram_1p wh_ram_1p_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk  (clk),
      .rst_n(tb_bpu.rst_n),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
  bind wh_ram_1r1w wh_ram_1r1w_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk    (clk),
      .rst_n  (tb_bpu.rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  // FTQ writes, sampled at the clock edge
  ftq_block_t obs_q[$];
  always @(posedge clk) begin
    if (rst_n && ftq_wr_valid) obs_q.push_back(ftq_wr_block);
  end

  // ---------------------------------------------------------------------------
  // Model of the BPU and the FTQ
  // ---------------------------------------------------------------------------
  bit m_btb_valid[SETS][WAYS];
  btb_entry_t m_btb[SETS][WAYS];
  int unsigned m_rr[SETS];
  bht_row_t m_bht[ROWS];
  vaddr_t m_ras[RAS_N];
  int unsigned m_ras_ptr;
  vaddr_t m_bp_pc;
  ghist_t m_bp_hist;
  ftq_block_t m_ftq[FTQ_N];
  int unsigned m_head;  // FTQ pointers of the model, as counts
  int unsigned m_tail;
  bit m_pred_en;

  function automatic int unsigned set_of(vaddr_t pc);
    return int'(pc[4+:SET_BITS]);
  endfunction

  function automatic logic [BTB_TAG_BITS-1:0] tag_of(vaddr_t pc);
    return pc[TAG_LSB+:BTB_TAG_BITS] ^ pc[TAG_LSB+BTB_TAG_BITS+:BTB_TAG_BITS];
  endfunction

  // Row index: the newest min(32, 4 ROW_BITS) history bits (2 ROW_BITS below 512 rows)
  // folded by XOR into ROW_BITS
  function automatic int unsigned row_of(vaddr_t pc, ghist_t hist);
    logic [ROW_BITS-1:0] folded;
    int unsigned hist_len;
    hist_len = (ROW_BITS < 9) ? 2 * ROW_BITS : ((4 * ROW_BITS < 32) ? 4 * ROW_BITS : 32);
    folded = '0;
    for (int unsigned i = 0; i < hist_len; i++) begin
      folded[i%ROW_BITS] ^= hist[i];
    end
    return int'(pc[4+:ROW_BITS] ^ folded);
  endfunction

  function automatic int unsigned ras_wrap(int signed p);
    return int'(unsigned'((p + int'(RAS_N)) % int'(RAS_N)));
  endfunction

  // Prediction of the block at m_bp_pc; updates the next lookup and the return stack
  function automatic ftq_block_t model_predict();
    ftq_block_t b;
    vaddr_t pc;
    int unsigned set;
    int unsigned start;
    int unsigned first;
    int sel;
    bht_row_t ctr;
    logic [WAYS-1:0] taken_way;
    pc = m_bp_pc;
    set = set_of(pc);
    start = int'(pc[3:1]);
    ctr = m_bht[row_of(pc, m_bp_hist)];
    b = '0;
    b.start_pc = pc;
    b.pred.hist = m_bp_hist;
    b.pred.ras_ptr = ras_ptr_t'(m_ras_ptr);
    b.pred.ras_top = m_ras[m_ras_ptr];
    b.pred.bht_ctr = ctr;
    first = 8;
    for (int w = 0; w < WAYS; w++) begin
      btb_entry_t e;
      e = m_btb[set][w];
      b.pred.btb_match[w] = m_btb_valid[set][w] && e.tag == tag_of(pc);
      b.pred.btb_pos[w] = e.pos;
      taken_way[w] = b.pred.btb_match[w] && int'(e.pos) >= start &&
          (e.cfi != CFI_BRANCH || ctr[e.pos][1]);
      if (taken_way[w] && int'(e.pos) < first) first = int'(e.pos);
    end
    sel = -1;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (taken_way[w] && int'(m_btb[set][w].pos) == first) sel = w;
    end
    b.pred.btb_way = btb_way_t'((sel < 0) ? 0 : sel);
    b.next_pc = {pc[63:4] + 60'd1, 4'd0};
    if (sel >= 0 && m_pred_en) begin
      btb_entry_t e;
      e = m_btb[set][sel];
      b.pred.taken = 1'b1;
      b.pred.pos = e.pos;
      b.pred.len32 = e.len32;
      b.pred.cfi = e.cfi;
      b.next_pc = (e.cfi == CFI_RET) ? m_ras[m_ras_ptr] : {pc[63:40], e.target, 1'b0};
      if (e.cfi == CFI_CALL) begin
        m_ras_ptr = ras_wrap(int'(m_ras_ptr) + 1);
        m_ras[m_ras_ptr] = {pc[63:4], e.pos, 1'b0} + (e.len32 ? 64'd4 : 64'd2);
      end else if (e.cfi == CFI_RET) begin
        m_ras_ptr = ras_wrap(int'(m_ras_ptr) - 1);
      end
      m_bp_hist = {m_bp_hist[GHIST_BITS-2:0], 1'b1};
    end else begin
      b.pred.pos = pos_t'(LAST_POS);
      b.pred.cfi = CFI_NONE;
      m_bp_hist = {m_bp_hist[GHIST_BITS-2:0], 1'b0};
    end
    m_bp_pc = b.next_pc;
    m_ftq[m_tail % FTQ_N] = b;
    m_tail++;
    return b;
  endfunction

  // Training by one kept resolution (in queue order)
  function automatic void model_train(br_resolve_t r);
    ftq_block_t e;
    int hit;
    ctr_t c;
    logic pred_here;
    int unsigned set;
    int unsigned way;
    e = m_ftq[int'(r.ftq_idx)];
    hit = -1;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (e.pred.btb_match[w] && e.pred.btb_pos[w] == r.ftq_offset) hit = w;
    end
    if (r.taken && hit < 0) n_miss_taken_model++;
    c = e.pred.bht_ctr[r.ftq_offset];
    if (r.cfi_type == CFI_BRANCH && ctr_step(c, r.taken) != c) begin
      int unsigned row;
      row = row_of(e.start_pc, e.pred.hist);
      m_bht[row][r.ftq_offset] = ctr_step(m_bht[row][r.ftq_offset], r.taken);
    end
    pred_here = e.pred.taken && e.pred.pos == r.ftq_offset;
    if (r.taken && (hit < 0 || (r.mispredict && !(r.cfi_type == CFI_RET && pred_here &&
                                                   e.pred.cfi == CFI_RET)))) begin
      set = set_of(e.start_pc);
      if (hit >= 0) begin
        way = hit;
      end else begin
        way = WAYS;
        for (int w = WAYS - 1; w >= 0; w--) if (!m_btb_valid[set][w]) way = w;
        if (way == WAYS) begin
          way = m_rr[set];
          m_rr[set] = (m_rr[set] + 1) % WAYS;
        end
      end
      m_btb_valid[set][way] = 1'b1;
      m_btb[set][way].tag = tag_of(e.start_pc);
      m_btb[set][way].pos = r.ftq_offset;
      m_btb[set][way].len32 = !r.is_rvc;
      m_btb[set][way].cfi = r.cfi_type;
      m_btb[set][way].target = r.target[BTB_TARGET_MSB:BTB_TARGET_LSB];
    end
  endfunction

  // Kill at the youngest entry (the FTQ stays full)
  function automatic void model_kill(br_resolve_t r);
    int unsigned k;
    vaddr_t pc;
    vaddr_t fall;
    k = int'(r.ftq_idx);
    pc = {m_ftq[k].start_pc[63:4], r.ftq_offset, 1'b0};
    fall = pc + (r.is_rvc ? 64'd2 : 64'd4);
    m_bp_pc = r.taken ? r.target : fall;
    m_bp_hist = {m_ftq[k].pred.hist[GHIST_BITS-2:0], r.taken};
    m_ras_ptr = int'(m_ftq[k].pred.ras_ptr) % RAS_N;
    m_ras[m_ras_ptr] = m_ftq[k].pred.ras_top;
    if (r.cfi_type == CFI_CALL) begin
      m_ras_ptr = ras_wrap(int'(m_ras_ptr) + 1);
      m_ras[m_ras_ptr] = fall;
    end else if (r.cfi_type == CFI_RET) begin
      m_ras_ptr = ras_wrap(int'(m_ras_ptr) - 1);
    end
    m_ftq[k].next_pc = m_bp_pc;
    m_ftq[k].pred.taken = r.taken;
    m_ftq[k].pred.pos = r.ftq_offset;
    m_ftq[k].pred.len32 = !r.is_rvc;
    m_ftq[k].pred.cfi = r.cfi_type;
  endfunction

  function automatic void model_fix(int unsigned k);
    m_bp_pc = {m_ftq[k].start_pc[63:4] + 60'd1, 4'd0};
    m_bp_hist = {m_ftq[k].pred.hist[GHIST_BITS-2:0], 1'b0};
    m_ras_ptr = int'(m_ftq[k].pred.ras_ptr) % RAS_N;
    m_ras[m_ras_ptr] = m_ftq[k].pred.ras_top;
    m_btb_valid[set_of(m_ftq[k].start_pc)][m_ftq[k].pred.btb_way] = 1'b0;
    m_ftq[k].next_pc = m_bp_pc;
    m_ftq[k].pred.taken = 1'b0;
  endfunction

  // IF2 redirect of entry k at the direct jump, call or return r (a BTB miss there): the
  // entry ends taken at it; calls push their return address, returns pop and go to the
  // checkpointed top. A wrong prediction of the block also invalidates its BTB way.
  function automatic void model_if2(int unsigned k, if2_redirect_t r);
    vaddr_t pc;
    pc = {m_ftq[k].start_pc[63:4], r.pos, 1'b0};
    if (r.btb_inv) m_btb_valid[set_of(m_ftq[k].start_pc)][m_ftq[k].pred.btb_way] = 1'b0;
    m_bp_pc = (r.kind == IF2_RET) ? m_ftq[k].pred.ras_top :
        pc + {{(64 - JUMP_IMM_BITS) {r.imm[JUMP_IMM_BITS-1]}}, r.imm};
    m_bp_hist = {m_ftq[k].pred.hist[GHIST_BITS-2:0], 1'b1};
    m_ras_ptr = int'(m_ftq[k].pred.ras_ptr) % RAS_N;
    m_ras[m_ras_ptr] = m_ftq[k].pred.ras_top;
    if (r.kind == IF2_RET) begin
      m_ras_ptr = ras_wrap(int'(m_ras_ptr) - 1);
    end else if (r.cfi == CFI_CALL) begin
      m_ras_ptr = ras_wrap(int'(m_ras_ptr) + 1);
      m_ras[m_ras_ptr] = pc + (r.len32 ? 64'd4 : 64'd2);
    end
    m_ftq[k].next_pc = m_bp_pc;
    m_ftq[k].pred.taken = 1'b1;
    m_ftq[k].pred.pos = r.pos;
    m_ftq[k].pred.len32 = r.len32;
    m_ftq[k].pred.cfi = r.cfi;
  endfunction

  // Flush: history and return stack from the flushed instruction's entry e (head_ok: the
  // commit port named it), else from the oldest entry; a refetch in the block after e's
  // block shifts in a fall-through.
  function automatic void model_flush(vaddr_t pc, flush_kind_e kind, bit head_ok,
                                      int unsigned e_in);
    int unsigned e;
    e = head_ok ? e_in : m_head % FTQ_N;
    m_bp_pc = pc;
    m_bp_hist = m_ftq[e].pred.hist;
    if (kind == FLUSH_REFETCH && pc[4] != m_ftq[e].start_pc[4]) begin
      m_bp_hist = {m_ftq[e].pred.hist[GHIST_BITS-2:0], 1'b0};
    end
    m_ras_ptr = int'(m_ftq[e].pred.ras_ptr) % RAS_N;
    m_ras[m_ras_ptr] = m_ftq[e].pred.ras_top;
    m_head = m_tail;
  endfunction

  // Flush of this cycle (set up the commit port two cycles before)
  task automatic do_flush_step(vaddr_t pc);
    bit head_ok;
    flush_kind_e kind;
    int unsigned e;
    head_ok = rng_chance(rng, 80);
    e = (m_head + rng_range(rng, 0, FTQ_N - 1)) % FTQ_N;
    cm_head_valid = head_ok;
    cm_rd.rd_idx[0] = ftq_idx_t'(e);
    tick();
    cm_head_valid = head_ok;
    cm_rd.rd_idx[0] = ftq_idx_t'(e);
    tick();
    cm_head_valid = 1'b0;
    flush_valid = 1'b1;
    kind = rng_chance(rng, 50) ? FLUSH_REFETCH : FLUSH_TRAP;
    flush_kind = kind;
    flush_pc = pc;
    model_flush(pc, kind, head_ok, e);
    if (head_ok) n_flush_exact++;
    tick();
  endtask

  function automatic void model_reset();
    for (int s = 0; s < SETS; s++) begin
      m_rr[s] = 0;
      for (int w = 0; w < WAYS; w++) m_btb_valid[s][w] = 1'b0;
    end
    m_ras_ptr = 0;
    m_bp_pc = BOOT;
    m_bp_hist = '0;
    m_head = 0;
    m_tail = 0;
  endfunction

  // Power-up contents of the arrays that reset does not clear
  task automatic model_take_arrays();
    for (int r = 0; r < ROWS; r++) m_bht[r] = u_bpu.u_bht.u_ram.g_flop.mem_q[r];
    for (int i = 0; i < RAS_N; i++) m_ras[i] = u_bpu.u_ras.stack_q[i];
  endtask

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  int unsigned blocks;
  kind_e p_kind[MAX_BLOCKS][8];
  bit p_len32[MAX_BLOCKS][8];
  vaddr_t p_target[MAX_BLOCKS][8];
  vaddr_t p_target2[MAX_BLOCKS][8];
  pattern_e p_pattern[MAX_BLOCKS][8];
  int unsigned p_count[MAX_BLOCKS][8];
  vaddr_t func_entry[NFUNC];
  vaddr_t arch_stack[$];
  bit last_cond_taken;
  vaddr_t arch_pc;
  int unsigned pat_exec[P_COUNT];
  int unsigned pat_miss[P_COUNT];
  int unsigned n_blocks;
  int unsigned n_mispredict;
  int unsigned n_kill;
  int unsigned n_fix;
  int unsigned n_if2_jump;
  int unsigned n_if2_ret;
  int unsigned n_flush_exact;
  int unsigned n_pair;
  int unsigned n_dropped_younger;
  int unsigned n_taken_pred;
  int unsigned flush_permille;
  int unsigned other_exec;
  int unsigned other_miss;
  int unsigned n_ret_pred;
  // Taken control transfers trained while absent from the BTB: by the model, and cycles in
  // which the BPU reports the event (two in one cycle count once there)
  int unsigned n_miss_taken_model;
  int unsigned n_miss_taken_cycles;
  initial n_miss_taken_cycles = 0;
  always @(posedge clk) if (rst_n && perf_btb_miss_taken) n_miss_taken_cycles++;

  function automatic vaddr_t random_target();
    return CODE_BASE + vaddr_t'(16 * rng_range(rng, 0, blocks - 1) + 2 * rng_range(rng, 0, 7));
  endfunction

  task automatic make_program(int unsigned nblocks, bit simple);
    blocks = nblocks;
    for (int f = 0; f < NFUNC; f++) begin
      func_entry[f] = CODE_BASE + vaddr_t'(16 * rng_range(rng, 0, blocks - 1));
    end
    for (int b = 0; b < int'(MAX_BLOCKS); b++) begin
      bit [8:0] used;
      int n;
      used = '0;
      for (int p = 0; p < 8; p++) p_kind[b][p] = K_NONE;
      if (b >= int'(blocks)) continue;
      // The last block jumps back to the first, so that the program stays in its blocks
      if (b == int'(blocks) - 1) begin
        p_kind[b][6] = K_JAL;
        p_len32[b][6] = 1'b0;
        p_target[b][6] = CODE_BASE;
        p_pattern[b][6] = P_ALWAYS;
        p_count[b][6] = 0;
        continue;
      end
      // Parcel 0 is the second half of a straddling instruction of the previous block
      if (b > 0 && p_kind[b-1][7] != K_NONE && p_len32[b-1][7]) used[0] = 1'b1;
      n = rng_chance(rng, 40) ? 0 : (rng_chance(rng, 65) ? 1 : (rng_chance(rng, 75) ? 2 : 3));
      for (int i = 0; i < n; i++) begin
        int p;
        int k;
        p = rng_range(rng, 0, 7);
        if (used[p]) continue;
        k = rng_range(rng, 0, 99);
        p_len32[b][p] = rng_chance(rng, 70);
        if (p_len32[b][p] && used[p+1]) p_len32[b][p] = 1'b0;
        used[p] = 1'b1;
        if (p_len32[b][p]) used[p+1] = 1'b1;
        if (simple) begin
          p_kind[b][p] = (k < 80) ? K_COND : K_JAL;
        end else begin
          p_kind[b][p] = (k < 60) ? K_COND : (k < 75) ? K_JAL : (k < 85) ? K_CALL :
              (k < 92) ? K_RET : K_JALR;
        end
        p_target[b][p] = random_target();
        p_target2[b][p] = random_target();
        if (p_kind[b][p] == K_CALL) p_target[b][p] = func_entry[rng_range(rng, 0, NFUNC-1)];
        p_pattern[b][p] = pattern_e'(simple ? rng_range(rng, 0, 3) : rng_range(rng, 0, 5));
        p_count[b][p] = 0;
      end
    end
    arch_stack.delete();
  endtask

  // One control transfer of a hand-built kernel
  task automatic put_cfi(int unsigned b, int unsigned p, kind_e kind, bit len32, vaddr_t target,
                         pattern_e pattern);
    p_kind[b][p] = kind;
    p_len32[b][p] = len32;
    p_target[b][p] = target;
    p_target2[b][p] = target;
    p_pattern[b][p] = pattern;
    p_count[b][p] = 0;
  endtask

  // Kernels whose control flow is periodic, so the predictor must learn them:
  // 0: a loop of four inside an outer loop with an alternating branch, a never-taken and
  //    an always-taken branch and a straddling jump back;
  // 1: two calls of one function from different places and its two returns (at most two
  //    transfers a block, which fits a two-way BTB).
  task automatic make_kernel(int unsigned which);
    for (int b = 0; b < int'(MAX_BLOCKS); b++) begin
      for (int p = 0; p < 8; p++) p_kind[b][p] = K_NONE;
    end
    blocks = 12;
    if (which == 0) begin
      put_cfi(0, 2, K_COND, 1'b1, CODE_BASE, P_LOOP4);
      put_cfi(1, 5, K_COND, 1'b0, CODE_BASE + 64'h30, P_ALTERNATE);
      put_cfi(2, 0, K_COND, 1'b1, CODE_BASE + 64'h30, P_ALWAYS);
      put_cfi(3, 6, K_COND, 1'b1, CODE_BASE + 64'h10, P_NEVER);
      put_cfi(4, 7, K_JAL, 1'b1, CODE_BASE, P_ALWAYS);
    end else begin
      put_cfi(0, 1, K_CALL, 1'b0, CODE_BASE + 64'h80, P_ALWAYS);
      put_cfi(0, 4, K_CALL, 1'b1, CODE_BASE + 64'h80, P_ALWAYS);
      put_cfi(1, 0, K_JAL, 1'b0, CODE_BASE, P_ALWAYS);
      put_cfi(8, 3, K_COND, 1'b0, CODE_BASE + 64'h90, P_ALWAYS);
      put_cfi(8, 6, K_RET, 1'b0, CODE_BASE, P_ALWAYS);
      put_cfi(9, 0, K_RET, 1'b1, CODE_BASE, P_ALWAYS);
    end
    arch_stack.delete();
  endtask

  function automatic cfi_type_e cfi_of(kind_e k);
    case (k)
      K_COND: return CFI_BRANCH;
      K_JAL: return CFI_JAL;
      K_CALL: return CFI_CALL;
      K_RET: return CFI_RET;
      default: return CFI_JALR;
    endcase
  endfunction

  // Outcome of executing the control transfer at (b, p)
  function automatic void execute_cfi(int unsigned b, int unsigned p, output logic taken,
                                      output vaddr_t target);
    vaddr_t pc;
    pc = CODE_BASE + vaddr_t'(16 * b + 2 * p);
    target = p_target[b][p];
    taken = 1'b1;
    unique case (p_kind[b][p])
      K_COND: begin
        unique case (p_pattern[b][p])
          P_ALWAYS: taken = 1'b1;
          P_NEVER: taken = 1'b0;
          P_ALTERNATE: taken = p_count[b][p][0];
          P_LOOP4: taken = (p_count[b][p] % 4) != 3;
          P_RANDOM: taken = rng_chance(rng, 50);
          default: taken = last_cond_taken;
        endcase
        last_cond_taken = taken;
      end
      K_CALL: arch_stack.push_back(pc + (p_len32[b][p] ? 64'd4 : 64'd2));
      K_RET: begin
        if (arch_stack.size() != 0) target = arch_stack.pop_back();
      end
      K_JALR: if (p_count[b][p][0]) target = p_target2[b][p];
      default: ;
    endcase
    p_count[b][p]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle-level driving
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    resolve[0] = '0;
    resolve[1] = '0;
    kill_valid = 1'b0;
    kill_resolve = '0;
    flush_valid = 1'b0;
    if2_fix = '0;
    release_valid = 1'b0;
  endtask

  task automatic tick();
    @(posedge clk);
    #0.1ns;
    idle_inputs();
  endtask

  task automatic wait_cycles(int unsigned n);
    repeat (n) tick();
  endtask

  // Compare an FTQ write with the model's prediction
  task automatic check_block(ftq_block_t got, ftq_block_t exp);
    ftq_block_t g;
    g = got;
    // The position field of a way that does not match is the RAM's content: not compared
    for (int w = 0; w < MAX_BTB_WAYS; w++) begin
      if (!exp.pred.btb_match[w]) g.pred.btb_pos[w] = exp.pred.btb_pos[w];
    end
    if (g !== exp) begin
      $display("got  start %h next %h taken %0d pos %0d len32 %0d cfi %0d way %0d hist %h ras %0d",
               got.start_pc, got.next_pc, got.pred.taken, got.pred.pos, got.pred.len32,
               got.pred.cfi, got.pred.btb_way, got.pred.hist, got.pred.ras_ptr);
      $display("     ctr %h match %b", got.pred.bht_ctr, got.pred.btb_match);
      $display("want start %h next %h taken %0d pos %0d len32 %0d cfi %0d way %0d hist %h ras %0d",
               exp.start_pc, exp.next_pc, exp.pred.taken, exp.pred.pos, exp.pred.len32,
               exp.pred.cfi, exp.pred.btb_way, exp.pred.hist, exp.pred.ras_ptr);
      $display("     ctr %h match %b", exp.pred.bht_ctr, exp.pred.btb_match);
      tb_fail($sformatf("block %0d: prediction differs from the model", n_blocks));
    end
  endtask

  // The FTQ read ports return the base and the next pc of every held entry
  task automatic check_read_ports();
    for (int i = 0; i < 3; i++) begin
      int unsigned idx;
      idx = (m_head + rng_range(rng, 0, FTQ_N - 1)) % FTQ_N;
      exe_rd.rd_idx[i] = ftq_idx_t'(idx);
      #0.1ns;
      if (exe_rd.rd_block_pc[i] != {m_ftq[idx].start_pc[63:4], 4'd0} ||
          exe_rd.rd_next_pc[i] != m_ftq[idx].next_pc) begin
        tb_fail($sformatf(
                "FTQ read port: entry %0d reads %h %h, model %h %h",
                idx,
                exe_rd.rd_block_pc[i],
                exe_rd.rd_next_pc[i],
                m_ftq[idx].start_pc,
                m_ftq[idx].next_pc
                ));
      end
    end
  endtask

  // Wait for n FTQ writes and check each against the model
  task automatic expect_blocks(int unsigned n);
    int unsigned waited;
    for (int i = 0; i < int'(n); i++) begin
      ftq_block_t exp;
      waited = 0;
      while (obs_q.size() == 0) begin
        tick();
        if (++waited > 50) tb_fail($sformatf("block %0d: no FTQ write", n_blocks));
      end
      exp = model_predict();
      check_block(obs_q.pop_front(), exp);
      if (exp.pred.taken) n_taken_pred++;
      if (exp.pred.taken && exp.pred.cfi == CFI_RET) n_ret_pred++;
    end
  endtask

  // Release the oldest entry: the BPU predicts one more block
  task automatic release_one();
    release_valid = 1'b1;
    release_idx = ftq_idx_t'((m_head + 1) % FTQ_N);
    m_head++;
    tick();
  endtask

  // After a reset or a flush the BPU fills the FTQ; then the youngest entry is killed
  // (no training) to send prediction to the program's current position
  task automatic refill_step();
    br_resolve_t r;
    expect_blocks(FTQ_N);
    wait_cycles(3);
    if (obs_q.size() != 0) begin
      $display("extra write start %h, model tail %0d head %0d", obs_q[0].start_pc, m_tail, m_head);
      tb_fail("FTQ write while the FTQ is full (refill)");
    end
    r = '0;
    r.valid = 1'b1;
    r.ftq_idx = ftq_idx_t'((m_tail - 1) % FTQ_N);
    r.ftq_offset = m_ftq[(m_tail-1)%FTQ_N].start_pc[3:1];
    r.is_rvc = 1'b1;
    r.cfi_type = CFI_JAL;
    r.taken = 1'b1;
    r.target = arch_pc;
    r.mispredict = 1'b1;
    kill_valid = 1'b1;
    kill_resolve = r;
    model_kill(r);
    tick();
  endtask

  // Predict, check and execute one block of the program
  task automatic run_block();
    ftq_block_t b;
    int unsigned blk;
    int unsigned start;
    br_resolve_t rs[$];
    int kill_at;
    int unsigned k;
    vaddr_t next;
    logic fix;
    int jump_at;
    logic has_ghost;
    br_resolve_t ghost;
    br_resolve_t train[$];
    int i;
    release_one();
    expect_blocks(1);
    k = (m_tail - 1) % FTQ_N;
    b = m_ftq[k];
    if (b.start_pc != arch_pc) begin
      tb_fail($sformatf("block %0d starts at %h, program at %h", n_blocks, b.start_pc, arch_pc));
    end
    blk = int'((b.start_pc - CODE_BASE) >> 4);
    start = int'(b.start_pc[3:1]);
    // IF2 check: the predicted-taken position must hold a CFI of the predicted length
    fix = b.pred.taken && (p_kind[blk][b.pred.pos] == K_NONE ||
                           p_len32[blk][b.pred.pos] != b.pred.len32);
    // IF2 redirect: the first direct jump, call or return from the start position up to
    // the predicted-taken one (a 32-bit one at position 7 straddles and is not taken there)
    jump_at = -1;
    for (int unsigned p = start; p < 8; p++) begin
      if (b.pred.taken && !fix && p > int'(b.pred.pos)) break;
      if (b.pred.taken && !fix && p == int'(b.pred.pos)) break;
      if (!(p_kind[blk][p] inside {K_JAL, K_CALL, K_RET})) continue;
      if (p == 7 && p_len32[blk][p]) continue;
      if (blk > 0 && p == 0 && p_kind[blk-1][7] != K_NONE && p_len32[blk-1][7]) continue;
      jump_at = p;
      break;
    end
    if (jump_at >= 0) begin
      if2_redirect_t jr;
      jr = '0;
      jr.valid = 1'b1;
      jr.ftq_idx = ftq_idx_t'(k);
      jr.kind = (p_kind[blk][jump_at] == K_RET) ? IF2_RET : IF2_JUMP;
      jr.btb_inv = fix;
      jr.pos = pos_t'(jump_at);
      jr.len32 = p_len32[blk][jump_at];
      jr.cfi = cfi_of(p_kind[blk][jump_at]);
      jr.imm = JUMP_IMM_BITS'(p_target[blk][jump_at] - (CODE_BASE + vaddr_t'(16 * blk + 2 *
                                                                        jump_at)));
      if (jr.kind == IF2_RET) jr.imm = '0;
      if2_fix = jr;
      model_if2(k, jr);
      b = m_ftq[k];
      if (jr.kind == IF2_RET) n_if2_ret++;
      else n_if2_jump++;
      tick();
    end else if (fix) begin
      if2_redirect_t fr;
      fr = '0;
      fr.valid = 1'b1;
      fr.ftq_idx = ftq_idx_t'(k);
      fr.kind = IF2_FALL;
      fr.btb_inv = 1'b1;
      if2_fix = fr;
      model_fix(k);
      b = m_ftq[k];
      n_fix++;
      tick();
    end
    // Execute the block's control transfers from the start position
    kill_at = -1;
    next = {b.start_pc[63:4] + 60'd1, 4'd0};
    for (int unsigned p = start; p < 8; p++) begin
      br_resolve_t r;
      logic taken;
      vaddr_t target;
      logic pred_here;
      if (p_kind[blk][p] == K_NONE) continue;
      execute_cfi(blk, p, taken, target);
      pred_here = b.pred.taken && b.pred.pos == pos_t'(p);
      r = '0;
      r.valid = 1'b1;
      r.ftq_idx = ftq_idx_t'(k);
      r.ftq_offset = pos_t'(p);
      r.is_rvc = !p_len32[blk][p];
      r.cfi_type = cfi_of(p_kind[blk][p]);
      r.taken = taken;
      r.target = target;
      r.mispredict = (taken != pred_here) || (taken && b.next_pc != target);
      if (p_kind[blk][p] == K_COND) begin
        pat_exec[p_pattern[blk][p]]++;
        if (r.mispredict) pat_miss[p_pattern[blk][p]]++;
      end else begin
        other_exec++;
        if (r.mispredict) other_miss++;
      end
      rs.push_back(r);
      if (r.mispredict) begin
        kill_at = rs.size() - 1;
        next = taken ? target : CODE_BASE + vaddr_t'(16 * blk + 2 * p) +
            (p_len32[blk][p] ? 64'd4 : 64'd2);
        break;
      end
      if (taken) begin
        next = target;
        break;
      end
    end
    // Resolutions in program order, one or two a cycle (either port first). A younger
    // resolution of a wrong-path instruction may share the cycle of the mispredicted one;
    // it is dropped by the receiver and not trained by the model.
    has_ghost = kill_at >= 0 && rs[kill_at].ftq_offset != 3'd7 && rng_chance(rng, 30);
    if (has_ghost) begin
      ghost = rs[kill_at];
      ghost.ftq_offset = rs[kill_at].ftq_offset + 1;
      ghost.taken = !rs[kill_at].taken;
      ghost.cfi_type = CFI_BRANCH;
      n_dropped_younger++;
    end
    i = 0;
    while (i < rs.size()) begin
      br_resolve_t first_r;
      br_resolve_t second_r;
      bit two;
      bit second_trains;
      bit swap;
      first_r = rs[i];
      second_trains = 1'b1;
      if (has_ghost && i == kill_at) begin
        two = 1'b1;
        second_r = ghost;
        second_trains = 1'b0;
      end else begin
        two = (i + 1 < rs.size()) && !(has_ghost && i + 1 == kill_at) && rng_chance(rng, 50);
        if (two) second_r = rs[i+1];
      end
      swap = two && rng_chance(rng, 50);
      // The model trains in port order, as the training queue does (one call of model_train,
      // which the simulator inlines at each call)
      train.delete();
      if (swap) begin
        resolve[0] = second_r;
        resolve[1] = first_r;
        if (second_trains) train.push_back(second_r);
        train.push_back(first_r);
      end else begin
        resolve[0] = first_r;
        if (two) resolve[1] = second_r;
        train.push_back(first_r);
        if (two && second_trains) train.push_back(second_r);
      end
      foreach (train[t]) model_train(train[t]);
      if (two) n_pair++;
      tick();
      if (i == kill_at || (two && second_trains && i + 1 == kill_at)) begin
        kill_valid = 1'b1;
        kill_resolve = rs[kill_at];
        model_kill(rs[kill_at]);
        n_kill++;
        n_mispredict++;
        tick();
      end
      i += (two && second_trains) ? 2 : 1;
    end
    arch_pc = next;
    n_blocks++;
    // Training done before the next prediction
    wait_cycles(7);
    if (obs_q.size() != 0) tb_fail("FTQ write while the FTQ is full");
    if (rng_chance(rng, 10)) check_read_ports();
  endtask

  task automatic run_blocks_step(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      run_block();
      if (rng_range(rng, 0, 999) < flush_permille) begin
        // Flush from commit: a refetch at the current position, or a trap elsewhere
        if (rng_chance(rng, 50)) begin
          arch_pc = random_target();
          arch_stack.delete();
        end
        do_flush_step(arch_pc);
        refill_step();
      end
    end
  endtask

  // The main process calls run_blocks, refill_and_redirect and do_flush from several places;
  // they run in the one process p_steps, so the blocks' model, drives and checks are compiled
  // once (the simulator inlines a task at each of its calls). Each returns at the instant it
  // would have returned had the caller run it itself.
  typedef enum int {
    STEP_NONE,
    STEP_BLOCKS,
    STEP_REFILL,
    STEP_FLUSH
  } step_e;
  step_e step_req;
  int unsigned step_n;
  vaddr_t step_pc;

  task automatic run_step(step_e s);
    step_req = s;
    wait (step_req == STEP_NONE);
  endtask

  task automatic run_blocks(int unsigned n);
    step_n = n;
    run_step(STEP_BLOCKS);
  endtask

  task automatic refill_and_redirect();
    run_step(STEP_REFILL);
  endtask

  task automatic do_flush(vaddr_t pc);
    step_pc = pc;
    run_step(STEP_FLUSH);
  endtask

  initial begin : p_steps
    // Set here, before the first request (the callers make none at time 0)
    step_req = STEP_NONE;
    forever begin
      wait (step_req != STEP_NONE);
      unique case (step_req)
        STEP_BLOCKS: run_blocks_step(step_n);
        STEP_REFILL: refill_step();
        default: do_flush_step(step_pc);
      endcase
      step_req = STEP_NONE;
    end
  end

  task automatic clear_accuracy();
    for (int p = 0; p < P_COUNT; p++) begin
      pat_exec[p] = 0;
      pat_miss[p] = 0;
    end
    other_exec = 0;
    other_miss = 0;
  endtask

  task automatic check_accuracy(string phase, int unsigned max_pct[P_COUNT],
                                int unsigned max_other_pct);
    $display("%s: jumps, calls, returns executed %0d mispredicted %0d", phase, other_exec,
             other_miss);
    if (other_exec > 200 && other_miss * 100 > other_exec * max_other_pct) begin
      tb_fail(
          $sformatf(
          "%s: unconditional transfers mispredicted %0d of %0d times", phase, other_miss, other_exec
          ));
    end
    for (int p = 0; p < P_COUNT; p++) begin
      $display("%s: pattern %0d executed %0d mispredicted %0d", phase, p, pat_exec[p], pat_miss[p]);
      if (pat_exec[p] > 200 && pat_miss[p] * 100 > pat_exec[p] * max_pct[p]) begin
        tb_fail($sformatf(
                "%s: pattern %0d mispredicted %0d of %0d times", phase, p, pat_miss[p], pat_exec[p]
                ));
      end
    end
    clear_accuracy();
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #0.1ns;
    rst_n = 1'b1;
    obs_q.delete();
    model_reset();
  endtask

  initial begin : p_main
    int unsigned no_bound[P_COUNT];
    int unsigned trained[P_COUNT];
    rng = SEED;
    exe_rd.rd_idx = '0;
    cm_rd.rd_idx = '0;
    dec_rd.rd_idx = '0;
    rn_rd.rd_idx = '0;
    flush_pc = '0;
    flush_kind = FLUSH_TRAP;
    cm_head_valid = 1'b0;
    release_idx = '0;
    {n_blocks, n_mispredict, n_kill, n_fix, n_pair, n_dropped_younger} = '0;
    {n_if2_jump, n_if2_ret, n_flush_exact} = '0;
    {n_taken_pred, n_ret_pred, n_miss_taken_model} = '0;
    clear_accuracy();
    // The random program is checked against the model only; a trained kernel must be
    // predicted almost perfectly
    no_bound = '{100, 100, 100, 100, 100, 100};
    trained = '{1, 1, 2, 2, 100, 100};
    flush_permille = 5;
    pred_en = 1'b1;
    m_pred_en = 1'b1;
    last_cond_taken = 1'b0;
    reset_all();
    model_take_arrays();

    // Phase 1: large random program
    make_program(BIG_BLOCKS, 1'b0);
    arch_pc = BOOT;
    refill_and_redirect();
    run_blocks(12000);
    check_accuracy("random program", no_bound, 100);

    // Phase 2: kernels written over the trained tables (IF2 fixes), trained, then measured
    flush_permille = 0;
    for (int k = 0; k < 2; k++) begin
      make_kernel(k);
      arch_pc = CODE_BASE;
      do_flush(arch_pc);
      refill_and_redirect();
      run_blocks(600);
      clear_accuracy();
      run_blocks(4000);
      check_accuracy($sformatf("kernel %0d", k), trained, 1);
    end
    flush_permille = 5;
    make_program(SMALL_BLOCKS, 1'b1);
    run_blocks(3000);
    check_accuracy("small program", no_bound, 100);

    // Phase 3: prediction disabled, then enabled again after a reset under traffic
    pred_en = 1'b0;
    m_pred_en = 1'b0;
    run_blocks(500);
    pred_en = 1'b1;
    m_pred_en = 1'b1;
    reset_all();
    make_program(BIG_BLOCKS, 1'b0);
    arch_pc = BOOT;
    refill_and_redirect();
    run_blocks(3000);

    $display("blocks %0d mispredicts %0d kills %0d fixes %0d pairs %0d dropped %0d", n_blocks,
             n_mispredict, n_kill, n_fix, n_pair, n_dropped_younger);
    $display("taken predictions %0d return predictions %0d", n_taken_pred, n_ret_pred);
    $display("IF2 redirects: %0d jumps and calls, %0d returns; flushes from the named entry %0d",
             n_if2_jump, n_if2_ret, n_flush_exact);
    if (n_fix == 0 || n_pair < 100 || n_dropped_younger < 50 || n_ret_pred < 50 ||
        n_if2_jump < 50 || n_if2_ret < 20 || n_flush_exact < 10) begin
      tb_fail("not every event class was reached");
    end
    // The performance event of taken BTB misses (registers chapter) against the model
    $display("taken BTB misses %0d (model), event cycles %0d", n_miss_taken_model,
             n_miss_taken_cycles);
    if (n_miss_taken_model == 0 || n_miss_taken_cycles > n_miss_taken_model ||
        2 * n_miss_taken_cycles < n_miss_taken_model) begin
      tb_fail("taken-BTB-miss event cycles do not match the model's taken misses");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
