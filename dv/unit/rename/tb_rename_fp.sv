// Directed F and D test of the rename unit (wh_rename), one configuration per build, with a
// program-order reference of its own written from the rename chapter and the chapter "F and
// D in the core": an integer and an FP map table, committed maps and circular free lists
// (reset order 32.., allocation in program order, release of the previous mapping at
// commit), written bits by class, the wake tag of each destination (the MOP tag for both
// instructions of an FP pair) and branch checkpoints holding both maps and both heads.
// Phases: the separate name spaces after reset (x5 and f5, f0 renamed, x0 not); mixed
// instructions (FCVT.S.W, FMV.W.X, FEQ, FCVT.W.S, FMV.X.W, FLW, FSW with an integer base and
// FP data); release at commit; the FP free list empty while integer registers remain and the
// reverse (the stalled class only, with its stall event); a kill restoring both maps and
// heads, the next group taken in the cycle after the kill; a flush restoring the committed
// maps with a retirement in the flush cycle; FP pairs in one group and across two groups
// (pending), and refused pairs. Every dispatched ROB, IQ and LSQ entry is compared with the
// reference (registers with their class bits, stale register, wake tags and ready bits,
// branch tags and masks, FP ports, pair fields). The decode handshake: a group is held until ready; the ROB, LQ and SQ tails
// are the bench's; IQ, LQ and SQ free counts are held at their sizes. Bound checker on.
module tb_rename_fp;

  timeunit 1ns; timeprecision 1ps;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NP = CFG.phys_regs;
  localparam int unsigned NPF = CFG.fp_phys_regs;
  localparam int unsigned NC = CFG.br_checkpoints;
  localparam int unsigned ROB_N = CFG.rob_entries;
  localparam int unsigned IQ_N = CFG.iq_entries;
  localparam int unsigned LQ_N = CFG.lq_entries;
  localparam int unsigned SQ_N = CFG.sq_entries;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned DISPATCH_TIMEOUT = 40;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  wh_decode_if #(.WIDTH(W)) dec_if ();
  wh_rob_alloc_if #(.WIDTH(W)) rob_if ();
  wh_iq_alloc_if #(.WIDTH(W)) iq_if ();
  wh_lsq_alloc_if #(.WIDTH(W)) lsq_if ();
  wh_branch_if br_if ();
  wh_flush_if fl_if ();
  wh_commit_if #(.WIDTH(W)) cm_if ();
  wh_csr_status_if cs_if ();
  wh_perf_if pf_if ();
  wh_ftq_read_if #(.N(W)) ftq_if ();

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  bind wh_prio_enc_multi wh_prio_enc_multi_chk #(
      .N(N),
      .K(K)
  ) u_chk (
      .clk   (wh_rename_ckpt.clk),
      .rst_n (wh_rename_ckpt.rst_n),
      .in    (in),
      .valid (valid),
      .index (index),
      .onehot(onehot)
  );

  always_comb begin : p_ftq
    for (int i = 0; i < int'(W); i++) begin
      ftq_if.rd_block_pc[i] = 64'h8000_0000;
      ftq_if.rd_next_pc[i] = '0;
    end
  end

  wh_rename #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .decode_i    (dec_if),
      .rob_o       (rob_if),
      .iq_o        (iq_if),
      .lsq_o       (lsq_if),
      .ftq_o       (ftq_if),
      .branch_i    (br_if),
      .flush_i     (fl_if),
      .commit_i    (cm_if),
      .csr_status_i(cs_if),
      .perf_o      (pf_if)
  );

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // One instruction renamed by the reference, in program order
  typedef struct {
    dec_uop_t u;
    bit alloc;
    bit fp;              // destination class
    preg_t pdst;
    preg_t stale;
    iq_src_t s1;
    iq_src_t s2;
    iq_src_t s3;
    preg_t prs1;
    preg_t prs2;
    preg_t prs3;
    bit is_br;
    br_tag_t tag;
    br_mask_t mask;
    int unsigned rob_idx;
    bit pair_head;
    bit pair_tail;
    int unsigned sent_cycle;
  } rec_t;

  // Expected IQ entry: the record of its single or head, and of its tail
  typedef struct {
    int head;
    int tail;
    bit check_port;
    port_e port;
    bit pending;         // a pending head: its tail comes with the next group
  } iq_exp_t;

  // Per register class (0: integer, 1: FP): map, committed map, free list by absolute
  // position (allocation head, committed head, release tail), written bits and wake tags
  localparam int unsigned FL_SPAN = 4096;
  preg_t map_a[2][32];
  preg_t cmap_a[2][32];
  preg_t fl_buf[2][FL_SPAN];
  int unsigned head_a[2];
  int unsigned chead_a[2];
  int unsigned tail_a[2];
  bit written_a[2][128];
  preg_t wake_a[2][128];
  // Checkpoints: both maps and both heads after the branch
  preg_t ck_map[NC][2][32];
  int unsigned ck_head[NC][2];
  br_mask_t busy;
  rec_t recs[$];                 // renamed, not retired, not removed
  rec_t exp_q[$];                // renamed by the reference, not yet dispatched
  iq_exp_t iq_exp[$];
  rec_t disp_queue[$];           // dispatched records whose IQ entry is still to be seen
  rec_t lsq_queue[$];            // loads and stores whose LSQ entry is still to be seen
  bit nopair[$];                 // an empty pair list
  int pend_head_at;              // index in ref_rename's list of a pending head, or -1
  bit pend_wait;                 // a pending head was dispatched, its tail not yet
  rec_t pend_head;
  bit fp_next;                   // 0: P6, 1: P7
  int unsigned rob_next;         // ROB index the reference gives the next instruction
  int unsigned rob_tail;         // the bench ROB's tail (index)
  int unsigned lq_tail;
  int unsigned sq_tail;

  // Bench-side traffic
  dec_uop_t dec_q[$][$];         // groups for decode, in order
  commit_slot_t cm_next[$];      // slots to retire in the next cycle
  br_kill_t kill_next;
  br_resolve_t res_next;
  bit flush_next;

  // Observation
  int unsigned cyc;
  int unsigned errors;
  int unsigned n_disp;
  int unsigned last_disp_cycle;
  int unsigned last_take_cycle;
  int unsigned fp_pairs_seen;
  int unsigned fp_pairs_exp;
  bit seen_stall_preg;
  bit seen_stall_fp_preg;
  int unsigned n_fp_disp;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("cycle %0d: ERROR: %s", cyc, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Decoded instructions (fields as the decode chapter and the chapter "F and D in the core"
  // give them)
  // ---------------------------------------------------------------------------
  function automatic dec_uop_t base(fu_e fu);
    dec_uop_t u;
    u = '0;
    u.fu = fu;
    u.mem_size = MEM_SIZE_D;
    u.trig = TRIG_NONE;
    return u;
  endfunction

  function automatic void set_rd(ref dec_uop_t u, input areg_t r, input bit fp);
    u.rd = r;
    u.rd_fp = fp;
    u.rd_valid = fp || (r != 0);
  endfunction

  function automatic void set_rs1(ref dec_uop_t u, input areg_t r, input bit fp);
    u.rs1 = r;
    u.rs1_fp = fp;
    u.rs1_valid = fp || (r != 0);
  endfunction

  function automatic void set_rs2(ref dec_uop_t u, input areg_t r, input bit fp);
    u.rs2 = r;
    u.rs2_fp = fp;
    u.rs2_valid = fp || (r != 0);
  endfunction

  function automatic dec_uop_t i_add(areg_t rd, areg_t rs1, areg_t rs2);
    dec_uop_t u;
    u = base(FU_ALU);
    u.op.alu = ALU_ADD;
    set_rd(u, rd, 0);
    set_rs1(u, rs1, 0);
    set_rs2(u, rs2, 0);
    return u;
  endfunction

  function automatic dec_uop_t i_beq(areg_t rs1, areg_t rs2);
    dec_uop_t u;
    u = base(FU_BRU);
    u.op.br = BR_BEQ;
    set_rs1(u, rs1, 0);
    set_rs2(u, rs2, 0);
    return u;
  endfunction

  // FADD, FSUB, FMUL (two sources) or FMADD (three)
  function automatic dec_uop_t i_fma(fp_op_e op, areg_t fd, areg_t fs1, areg_t fs2, int fs3 = -1);
    dec_uop_t u;
    u = base(FU_FMA);
    u.op.fp = op;
    u.fp_fmt = FP_FMT_D;
    u.fp_dirty = 1;
    set_rd(u, fd, 1);
    set_rs1(u, fs1, 1);
    set_rs2(u, fs2, 1);
    if (fs3 >= 0) begin
      u.rs3 = areg_t'(fs3);
      u.rs3_valid = 1;
    end
    return u;
  endfunction

  function automatic dec_uop_t i_fadd(areg_t fd, areg_t fs1, areg_t fs2);
    return i_fma(FP_ADD, fd, fs1, fs2);
  endfunction

  // FCVT.S.W (FP destination, integer source)
  function automatic dec_uop_t i_fcvt_s_w(areg_t fd, areg_t xs1);
    dec_uop_t u;
    u = base(FU_FCVT);
    u.op.fp = FP_CVT_F_X;
    u.fp_dirty = 1;
    set_rd(u, fd, 1);
    set_rs1(u, xs1, 0);
    return u;
  endfunction

  // FMV.W.X (FP destination, integer source)
  function automatic dec_uop_t i_fmv_w_x(areg_t fd, areg_t xs1);
    dec_uop_t u;
    u = base(FU_FMISC);
    u.op.fp = FP_MV_F_X;
    u.fp_dirty = 1;
    set_rd(u, fd, 1);
    set_rs1(u, xs1, 0);
    return u;
  endfunction

  // FEQ.S (integer destination, two FP sources)
  function automatic dec_uop_t i_feq(areg_t xd, areg_t fs1, areg_t fs2);
    dec_uop_t u;
    u = base(FU_FMISC);
    u.op.fp = FP_EQ;
    u.fp_dirty = 1;
    set_rd(u, xd, 0);
    set_rs1(u, fs1, 1);
    set_rs2(u, fs2, 1);
    return u;
  endfunction

  // FCVT.W.S (integer destination, FP source)
  function automatic dec_uop_t i_fcvt_w_s(areg_t xd, areg_t fs1);
    dec_uop_t u;
    u = base(FU_FCVT);
    u.op.fp = FP_CVT_X_F;
    u.fp_dirty = 1;
    set_rd(u, xd, 0);
    set_rs1(u, fs1, 1);
    return u;
  endfunction

  // FMV.X.W (integer destination, FP source; writes no FP state)
  function automatic dec_uop_t i_fmv_x_w(areg_t xd, areg_t fs1);
    dec_uop_t u;
    u = base(FU_FMISC);
    u.op.fp = FP_MV_X_F;
    set_rd(u, xd, 0);
    set_rs1(u, fs1, 1);
    return u;
  endfunction

  function automatic dec_uop_t i_fdiv(areg_t fd, areg_t fs1, areg_t fs2);
    dec_uop_t u;
    u = base(FU_FDIV);
    u.op.fp = FP_DIV;
    u.fp_dirty = 1;
    set_rd(u, fd, 1);
    set_rs1(u, fs1, 1);
    set_rs2(u, fs2, 1);
    return u;
  endfunction

  function automatic dec_uop_t i_flw(areg_t fd, areg_t xbase);
    dec_uop_t u;
    u = base(FU_LOAD);
    u.op.mem = MEM_LOAD;
    u.mem_size = MEM_SIZE_W;
    u.fp_dirty = 1;
    set_rd(u, fd, 1);
    set_rs1(u, xbase, 0);
    return u;
  endfunction

  // FSW: integer base (rs1), FP data (rs2)
  function automatic dec_uop_t i_fsw(areg_t xbase, areg_t fdata);
    dec_uop_t u;
    u = base(FU_STORE);
    u.op.mem = MEM_STORE;
    u.mem_size = MEM_SIZE_W;
    u.insn = 32'h0000_2027;  // STORE-FP opcode, funct3 = W
    set_rs1(u, xbase, 0);
    set_rs2(u, fdata, 1);
    return u;
  endfunction

  // MOP pointer to the next instruction (offset 1, no taken transfer between)
  function automatic dec_uop_t with_ptr(dec_uop_t u);
    dec_uop_t v;
    v = u;
    v.mop_ptr = '{valid: 1'b1, offset: 3'd1, ctrl: 1'b0, harmful: 1'b0};
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  function automatic void ref_reset();
    for (int c = 0; c < 2; c++) begin
      int unsigned n;
      n = (c == 0) ? NP : NPF;
      for (int a = 0; a < 32; a++) begin
        map_a[c][a] = preg_t'(a);
        cmap_a[c][a] = preg_t'(a);
      end
      for (int k = 0; k < int'(n) - 32; k++) fl_buf[c][k] = preg_t'(32 + k);
      head_a[c] = 0;
      chead_a[c] = 0;
      tail_a[c] = n - 32;
      for (int p = 0; p < 128; p++) begin
        written_a[c][p] = 1;
        wake_a[c][p] = preg_t'(p);
      end
    end
    busy = '0;
    recs.delete();
    exp_q.delete();
    iq_exp.delete();
    fp_next = 0;
    rob_next = 0;
    rob_tail = 0;
    lq_tail = 0;
    sq_tail = 0;
  endfunction

  function automatic int unsigned free_of(int c);
    return tail_a[c] - head_a[c];
  endfunction

  function automatic iq_src_t src_of(bit v, int c, areg_t a, output preg_t prs);
    iq_src_t s;
    s = '{valid: 1'b0, fp: 1'b0, tag: '0, ready: 1'b1};
    prs = '0;
    if (!v) return s;
    prs = map_a[c][a];
    s.valid = 1;
    s.fp = (c == 1);
    s.ready = written_a[c][prs];
    s.tag = s.ready ? prs : wake_a[c][prs];
    return s;
  endfunction

  function automatic bit is_fp_op(fu_e fu);
    return fu inside {FU_FMA, FU_FDIV, FU_FMISC, FU_FCVT};
  endfunction

  // Port of an FP entry (rename chapter, "Port binding"); loads P4 and stores P5
  function automatic bit exp_port(rec_t r, output port_e p);
    p = PORT_ALU0;
    if (r.u.fu == FU_LOAD) begin
      p = PORT_LOAD;
      return 1;
    end
    if (r.u.fu == FU_STORE) begin
      p = PORT_STORE;
      return 1;
    end
    if (r.u.fu == FU_FMA) begin
      p = fp_next ? PORT_FP1 : PORT_FP0;
      fp_next = !fp_next;
      return 1;
    end
    if ((r.u.fu == FU_FDIV) || (r.u.fu == FU_FMISC && r.u.op.fp == FP_MV_F_X) ||
        (r.u.fu == FU_FCVT && r.u.op.fp == FP_CVT_F_X)) begin
      p = PORT_FP1;
      fp_next = 0;
      return 1;
    end
    if (r.u.fu inside {FU_FMISC, FU_FCVT}) begin
      p = PORT_FP0;
      fp_next = 1;
      return 1;
    end
    return 0;
  endfunction

  // Renames a list of instructions in program order; pair[i] says that instruction i is
  // expected to form an FP pair with instruction i + 1 (same group).
  function automatic void ref_rename(dec_uop_t us[$], bit pair[$]);
    foreach (us[i]) begin
      rec_t r;
      int c;
      r.u = us[i];
      r.sent_cycle = cyc;
      r.pair_head = (i < pair.size()) && pair[i];
      r.pair_tail = (i > 0) && (i - 1 < pair.size()) && pair[i-1];
      r.s1 = src_of(r.u.rs1_valid, r.u.rs1_fp ? 1 : 0, r.u.rs1, r.prs1);
      r.s2 = src_of(r.u.rs2_valid, r.u.rs2_fp ? 1 : 0, r.u.rs2, r.prs2);
      r.s3 = src_of(r.u.rs3_valid, 1, r.u.rs3, r.prs3);
      r.alloc = r.u.rd_valid && (r.u.rd_fp || r.u.rd != 0);
      r.fp = r.alloc && r.u.rd_fp;
      c = r.fp ? 1 : 0;
      r.pdst = '0;
      r.stale = '0;
      r.mask = busy;
      r.rob_idx = rob_next;
      rob_next = (rob_next + 1) % ROB_N;
      if (r.alloc) begin
        r.stale = map_a[c][r.u.rd];
        r.pdst = fl_buf[c][head_a[c] % FL_SPAN];
        head_a[c]++;
        map_a[c][r.u.rd] = r.pdst;
        written_a[c][r.pdst] = 0;
        // Both instructions of a pair wake their consumers with the head's register
        wake_a[c][r.pdst] = r.pair_tail ? recs[recs.size()-1].pdst : r.pdst;
      end
      r.is_br = (r.u.fu == FU_BRU);
      r.tag = '0;
      if (r.is_br) begin
        int t;
        t = -1;
        for (int k = 0; k < int'(NC); k++) begin
          if (!busy[k] && t < 0) t = k;
        end
        if (t < 0) $fatal(1, "bench: no free checkpoint in a directed phase");
        r.tag = br_tag_t'(t);
        busy[t] = 1;
        for (int cc = 0; cc < 2; cc++) begin
          for (int a = 0; a < 32; a++) ck_map[t][cc][a] = map_a[cc][a];
          ck_head[t][cc] = head_a[cc];
        end
      end
      if (is_fp_op(r.u.fu) || r.u.rd_fp || r.u.rs2_fp) n_fp_disp++;
      recs.push_back(r);
      exp_q.push_back(r);
      if (!r.pair_tail) begin
        iq_exp_t e;
        e.head = recs.size() - 1;
        e.tail = r.pair_head ? int'(recs.size()) : -1;
        e.check_port = exp_port(r, e.port);
        e.pending = r.pair_head && (i == pend_head_at);
        iq_exp.push_back(e);
      end
      if (r.pair_head) fp_pairs_exp++;
    end
  endfunction

  // Retires the n oldest instructions (at most W) in the next cycle
  function automatic void ref_commit(int n);
    if (n > int'(W) || n > recs.size()) $fatal(1, "bench: commit of %0d", n);
    for (int j = 0; j < n; j++) begin
      rec_t r;
      commit_slot_t s;
      int c;
      r = recs.pop_front();
      s = '0;
      s.valid = 1;
      s.rob_idx = rob_idx_t'(r.rob_idx);
      s.rd = r.u.rd;
      s.rd_valid = r.alloc;
      s.rd_fp = r.fp;
      s.pdst = r.pdst;
      s.stale_pdst = r.stale;
      s.is_load = (r.u.fu == FU_LOAD);
      s.is_store = (r.u.fu == FU_STORE);
      cm_next.push_back(s);
      if (r.alloc) begin
        c = r.fp ? 1 : 0;
        cmap_a[c][r.u.rd] = r.pdst;
        written_a[c][r.pdst] = 1;
        fl_buf[c][tail_a[c] % FL_SPAN] = r.stale;
        tail_a[c]++;
        chead_a[c]++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: drive at the falling edge, sample 0.3 ns later
  // ---------------------------------------------------------------------------
  // The phases call tick() for every cycle after the reset; the cycle itself runs in the
  // one process p_cycle, so the checks it calls are compiled once (the simulator inlines a
  // task at each of its calls, and tick has many). tick returns when the cycle's checks
  // are done, 0.3 ns after the falling edge, as a task that ran them itself would. The
  // unit's inputs are driven with nonblocking assignments (built in variables first): its
  // combinational logic then reads only variables written in the NBA region and is
  // evaluated there alone, not also in the active region.
  bit tick_req;

  task automatic tick();
    tick_req = 1'b1;
    wait (!tick_req);
  endtask

  initial begin : p_cycle
    int unsigned nd;
    logic [W-1:0] dec_valid;
    dec_uop_t [W-1:0] dec_uop;
    commit_slot_t [W-1:0] cm_slot;
    br_resolve_t [1:0] br_resolve;
    forever begin
      wait (tick_req);
      @(negedge clk);
      cyc++;
      dec_valid = '0;
      dec_uop = '0;
      if (dec_q.size() > 0) begin
        foreach (dec_q[0][i]) begin
          dec_valid[i] = 1'b1;
          dec_uop[i] = dec_q[0][i];
        end
      end
      dec_if.valid <= dec_valid;
      dec_if.uop <= dec_uop;
      cm_slot = '0;
      for (int j = 0; j < int'(W); j++) begin
        if (cm_next.size() > 0) cm_slot[j] = cm_next.pop_front();
      end
      cm_if.slot <= cm_slot;
      br_if.kill <= kill_next;
      br_resolve = '0;
      br_resolve[0] = res_next;
      br_if.resolve <= br_resolve;
      fl_if.valid <= flush_next;
      kill_next = '0;
      res_next = '0;
      flush_next = 0;
      rob_if.tail <= rob_ptr_t'(rob_tail);
      rob_if.free_count <= (ROB_IDX_BITS + 1)'(ROB_N - recs.size());
      lsq_if.lq_tail <= lq_idx_t'(lq_tail);
      lsq_if.sq_tail <= sq_idx_t'(sq_tail);
      #0.3ns;
      if (dec_q.size() > 0 && dec_if.ready && !br_if.kill.valid && !fl_if.valid) begin
        void'(dec_q.pop_front());
        last_take_cycle = cyc;
      end
      if (pf_if.rename.dispatch_stall_preg) seen_stall_preg = 1;
      if (pf_if.rename.dispatch_stall_fp_preg) seen_stall_fp_preg = 1;
      fp_pairs_seen += int'(pf_if.rename.fp_pairs_formed);
      nd = 0;
      for (int i = 0; i < int'(W); i++) begin
        if (rob_if.valid[i]) begin
          check_rob(rob_if.entry[i]);
          nd++;
        end
      end
      // A pending tail is the first instruction of its group, ahead of the group's IQ entries
      if (iq_if.pend_tail_valid) check_pend_tail(iq_if.pend_tail);
      for (int k = 0; k < int'(W); k++) begin
        if (iq_if.valid[k]) check_iq(iq_if.entry[k]);
      end
      for (int k = 0; k < int'(W); k++) begin
        if (lsq_if.valid[k]) check_lsq(lsq_if.entry[k]);
      end
      if (nd > 0) last_disp_cycle = cyc;
      n_disp += nd;
      rob_tail = (rob_tail + nd) % ROB_N;
      tick_req = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks of the dispatched entries
  // ---------------------------------------------------------------------------
  function automatic void check_rob(rob_entry_t e);
    rec_t r;
    if (exp_q.size() == 0) begin
      fail("ROB entry dispatched that the reference did not rename");
      return;
    end
    r = exp_q[0];
    if (e.fu != r.u.fu || e.rd != r.u.rd)
      fail($sformatf("ROB entry fu %0d rd %0d, expected fu %0d rd %0d", e.fu, e.rd, r.u.fu, r.u.rd
           ));
    if (e.rd_valid != r.alloc || e.rd_fp != r.fp)
      fail($sformatf(
           "ROB entry rd %0d: rd_valid %0b rd_fp %0b, expected %0b %0b",
           r.u.rd,
           e.rd_valid,
           e.rd_fp,
           r.alloc,
           r.fp
           ));
    if (r.alloc && (e.pdst != r.pdst || e.stale_pdst != r.stale))
      fail($sformatf(
           "ROB entry %s%0d: pdst %0d stale %0d, expected %0d %0d",
           r.fp ? "f" : "x",
           r.u.rd,
           e.pdst,
           e.stale_pdst,
           r.pdst,
           r.stale
           ));
    if (e.fp_dirty != r.u.fp_dirty) fail("ROB entry fp_dirty differs from decode's");
    if (e.is_branch != r.is_br || (r.is_br && e.br_tag != r.tag))
      fail(
          $sformatf(
          "ROB entry is_branch %0b tag %0d, expected %0b %0d", e.is_branch, e.br_tag, r.is_br, r.tag
          ));
    if (e.pair_head != r.pair_head || e.pair_tail != r.pair_tail)
      fail($sformatf(
           "ROB entry pair_head %0b pair_tail %0b, expected %0b %0b",
           e.pair_head,
           e.pair_tail,
           r.pair_head,
           r.pair_tail
           ));
    if (e.is_load != (r.u.fu == FU_LOAD) || e.is_store != (r.u.fu == FU_STORE))
      fail("ROB entry is_load / is_store");
    disp_queue.push_back(r);
    void'(exp_q.pop_front());
  endfunction

  function automatic void check_uop(string what, exe_uop_t x, rec_t r);
    if (x.prs1_valid != r.s1.valid || (r.s1.valid && (x.prs1 != r.prs1 ||
        x.prs1_fp != r.s1.fp)) || (!x.prs1_valid && x.prs1_fp))
      fail($sformatf(
           "%s rs1: prs1 %0d valid %0b fp %0b, expected %0d %0b %0b",
           what,
           x.prs1,
           x.prs1_valid,
           x.prs1_fp,
           r.prs1,
           r.s1.valid,
           r.s1.fp
           ));
    if (x.prs2_valid != r.s2.valid || (r.s2.valid && (x.prs2 != r.prs2 ||
        x.prs2_fp != r.s2.fp)) || (!x.prs2_valid && x.prs2_fp))
      fail($sformatf(
           "%s rs2: prs2 %0d valid %0b fp %0b, expected %0d %0b %0b",
           what,
           x.prs2,
           x.prs2_valid,
           x.prs2_fp,
           r.prs2,
           r.s2.valid,
           r.s2.fp
           ));
    if (x.prs3_valid != r.s3.valid || (r.s3.valid && x.prs3 != r.prs3))
      fail($sformatf(
           "%s rs3: prs3 %0d valid %0b, expected %0d %0b",
           what,
           x.prs3,
           x.prs3_valid,
           r.prs3,
           r.s3.valid
           ));
    if (x.pdst_valid != r.alloc || (r.alloc && (x.pdst != r.pdst || x.pdst_fp != r.fp)) ||
        (!x.pdst_valid && x.pdst_fp))
      fail($sformatf(
           "%s pdst %0d valid %0b fp %0b, expected %0d %0b %0b",
           what,
           x.pdst,
           x.pdst_valid,
           x.pdst_fp,
           r.pdst,
           r.alloc,
           r.fp
           ));
    if (int'(x.rob_idx) != int'(r.rob_idx))
      fail($sformatf("%s rob_idx %0d, expected %0d", what, x.rob_idx, r.rob_idx));
    if (x.br_mask != r.mask) fail($sformatf("%s br_mask %h, expected %h", what, x.br_mask, r.mask));
    if (r.is_br && x.br_tag != r.tag)
      fail($sformatf("%s br_tag %0d, expected %0d", what, x.br_tag, r.tag));
  endfunction

  function automatic void check_src(string what, iq_src_t got, iq_src_t exp);
    if (got.valid != exp.valid || (exp.valid && (got.fp != exp.fp || got.tag != exp.tag ||
        got.ready != exp.ready)))
      fail($sformatf(
           "%s: valid %0b fp %0b tag %0d ready %0b, expected %0b %0b %0d %0b",
           what,
           got.valid,
           got.fp,
           got.tag,
           got.ready,
           exp.valid,
           exp.fp,
           exp.tag,
           exp.ready
           ));
  endfunction

  function automatic void check_iq(iq_entry_t e);
    rec_t h;
    rec_t t;
    iq_exp_t x;
    iq_src_t s2;
    tail_link_t lk;
    bit pair;
    if (iq_exp.size() == 0 || disp_queue.size() == 0) begin
      fail("IQ entry dispatched that the reference did not expect");
      return;
    end
    x = iq_exp.pop_front();
    h = disp_queue.pop_front();
    pair = (x.tail >= 0) && !x.pending;
    if (e.pending != x.pending)
      fail($sformatf("IQ entry pending %0b, expected %0b", e.pending, x.pending));
    if (x.pending) begin
      pend_head = h;
      pend_wait = 1;
    end
    if (h.u.fu inside {FU_LOAD, FU_STORE}) lsq_queue.push_back(h);
    if (pair) begin
      t = disp_queue.pop_front();
    end
    check_uop(pair ? "pair head" : "IQ entry", e.head, h);
    if (e.is_pair != pair) fail($sformatf("IQ is_pair %0b, expected %0b", e.is_pair, pair));
    if (x.check_port && e.port != x.port)
      fail($sformatf(
           "IQ entry (fu %0d op %0d) port %0d, expected %0d", h.u.fu, h.u.op.fp, e.port, x.port));
    if (e.dst_valid != h.alloc || (h.alloc && (e.dst_tag != h.pdst || e.dst_fp != h.fp)))
      fail($sformatf(
           "IQ dst_tag %0d valid %0b fp %0b, expected %0d %0b %0b",
           e.dst_tag,
           e.dst_valid,
           e.dst_fp,
           h.pdst,
           h.alloc,
           h.fp
           ));
    check_src("IQ src[0]", e.src[0], h.s1);
    check_src("IQ src[1]", e.src[1], h.s2);
    s2 = h.s3;
    if (pair) begin
      // The tail's own source takes field 2 unless the head is an R4 head
      lk = '{
          src1: t.u.rs1_valid && t.u.rs1 == h.u.rd,
          src2: t.u.rs2_valid && t.u.rs2 == h.u.rd,
          src3: t.u.rs3_valid && t.u.rs3 == h.u.rd
      };
      if (!h.u.rs3_valid) begin
        if (t.u.rs1_valid && !lk.src1) s2 = t.s1;
        else if (t.u.rs2_valid && !lk.src2) s2 = t.s2;
        else if (t.u.rs3_valid && !lk.src3) s2 = t.s3;
      end
      if (e.tail_link != lk) fail($sformatf("FP pair tail_link %b, expected %b", e.tail_link, lk));
      if (e.tail.pdst != t.pdst || !e.tail.pdst_valid || !e.tail.pdst_fp)
        fail($sformatf("FP pair tail pdst %0d, expected %0d (FP)", e.tail.pdst, t.pdst));
      if (int'(e.tail.rob_idx) != int'(t.rob_idx)) fail("FP pair tail rob_idx");
    end
    check_src("IQ src[2]", e.src[2], s2);
  endfunction

  // The completion of a pending FP pair, written with the tail's group: the tail's own
  // source, its exe_uop_t and its link bits
  function automatic void check_pend_tail(iq_tail_t pt);
    rec_t h;
    rec_t t;
    iq_src_t own;
    tail_link_t lk;
    if (!pend_wait || disp_queue.size() == 0) begin
      fail("pend_tail_valid with no pending head waiting for its tail");
      return;
    end
    h = pend_head;
    t = disp_queue.pop_front();
    pend_wait = 0;
    if (!t.pair_tail) fail("the pending tail is not the first instruction of its group");
    check_uop("pending tail", pt.tail, t);
    lk = '{
        src1: t.u.rs1_valid && t.u.rs1 == h.u.rd,
        src2: t.u.rs2_valid && t.u.rs2 == h.u.rd,
        src3: t.u.rs3_valid && t.u.rs3 == h.u.rd
    };
    own = h.s3;
    if (!h.u.rs3_valid) begin
      own = '{valid: 1'b0, fp: 1'b0, tag: '0, ready: 1'b1};
      if (t.u.rs1_valid && !lk.src1) own = t.s1;
      else if (t.u.rs2_valid && !lk.src2) own = t.s2;
      else if (t.u.rs3_valid && !lk.src3) own = t.s3;
    end
    if (pt.tail_link != lk)
      fail($sformatf("pending FP pair tail_link %b, expected %b", pt.tail_link, lk));
    check_src("pending FP pair tail_src", pt.tail_src, own);
  endfunction

  function automatic void check_lsq(lsq_alloc_t e);
    rec_t r;
    bit fp;
    if (lsq_queue.size() == 0) begin
      // The LSQ entry is written with the IQ entry of the same instruction; the IQ check
      // of this cycle has queued it
      fail("LSQ entry without an expected load or store");
      return;
    end
    r = lsq_queue.pop_front();
    fp = (r.u.fu == FU_LOAD) ? r.u.rd_fp : r.u.rs2_fp;
    if (e.fp != fp || e.is_load != (r.u.fu == FU_LOAD) || e.is_store != (r.u.fu == FU_STORE))
      fail($sformatf(
           "LSQ entry fp %0b load %0b store %0b, expected %0b %0b %0b",
           e.fp,
           e.is_load,
           e.is_store,
           fp,
           r.u.fu == FU_LOAD,
           r.u.fu == FU_STORE
           ));
    if (int'(e.rob_idx) != int'(r.rob_idx)) fail("LSQ entry rob_idx");
    if (r.u.fu == FU_LOAD) lq_tail = (lq_tail + 1) % LQ_N;
    else sq_tail = (sq_tail + 1) % SQ_N;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  // Sends instructions in groups of W and renames them in the reference
  task automatic send(dec_uop_t us[$]);
    dec_uop_t g[$];
    ref_rename(us, nopair);
    foreach (us[i]) begin
      g.push_back(us[i]);
      if (g.size() == W || i == us.size() - 1) begin
        dec_q.push_back(g);
        g.delete();
      end
    end
  endtask

  // Sends one group as it is (pairs must be in one group)
  task automatic send_group(dec_uop_t us[$], bit pair[$]);
    if (us.size() > W) $fatal(1, "bench: group larger than W");
    ref_rename(us, pair);
    dec_q.push_back(us);
  endtask

  task automatic wait_dispatched(string what);
    int unsigned t0;
    t0 = cyc;
    while ((exp_q.size() > 0 || dec_q.size() > 0) && cyc - t0 < DISPATCH_TIMEOUT * 8) tick();
    if (exp_q.size() > 0)
      fail($sformatf("%s: %0d instructions not dispatched", what, exp_q.size()));
    if (iq_exp.size() > 0) fail($sformatf("%s: %0d IQ entries not seen", what, iq_exp.size()));
    if (pend_wait) fail($sformatf("%s: a pending head's tail was never completed", what));
    repeat (2) tick();
  endtask

  task automatic commit_all();
    while (recs.size() > 0) begin
      ref_commit((recs.size() > W) ? W : recs.size());
      tick();
    end
    tick();
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  task automatic ph_name_spaces();
    dec_uop_t us[$];
    // x5 and f5 are different registers; f0 is renamed, x0 is not
    us = '{
        i_add(5, 1, 2),
        i_fadd(5, 1, 2),
        i_fadd(0, 5, 0),
        i_feq(6, 0, 5),
        i_add(0, 5, 6),
        i_fadd(7, 0, 0),
        i_add(7, 5, 0),
        i_fadd(5, 5, 7)
    };
    send(us);
    wait_dispatched("name spaces");
    if (recs[0].pdst != 32 || recs[1].pdst != 32)
      fail("first integer and FP allocations are not both register 32 of their file");
    commit_all();
  endtask

  task automatic ph_mixed();
    dec_uop_t us[$];
    us = '{
        i_add(5, 0, 0),
        i_fcvt_s_w(3, 5),
        i_fmv_w_x(4, 5),
        i_fcvt_w_s(7, 3),
        i_fmv_x_w(8, 4),
        i_flw(9, 7),
        i_fsw(8, 9),
        i_feq(9, 9, 3),
        i_fcvt_s_w(10, 0),
        i_feq(0, 9, 10),
        i_fsw(0, 10),
        i_fdiv(11, 9, 10),
        i_fcvt_w_s(9, 11),
        i_fmv_w_x(12, 9),
        i_fmv_x_w(0, 12),
        i_flw(0, 9)
    };
    send(us);
    wait_dispatched("mixed classes");
    // Half retire, then a second round reads the committed and the speculative mappings
    ref_commit(W);
    tick();
    us = '{i_fadd(3, 3, 4), i_feq(10, 3, 9), i_fcvt_s_w(4, 9), i_fsw(9, 4)};
    send(us);
    wait_dispatched("mixed classes after a retirement");
    commit_all();
  endtask

  // Register exhaustion of one class while the other has free registers
  task automatic ph_exhaust(bit fp_class);
    dec_uop_t us[$];
    int unsigned n;
    int c;
    c = fp_class ? 1 : 0;
    n = free_of(c);
    seen_stall_preg = 0;
    seen_stall_fp_preg = 0;
    for (int k = 0; k < int'(n); k++) begin
      areg_t a;
      a = areg_t'(1 + (k % 8));
      us.push_back(fp_class ? i_fadd(a, 20, 21) : i_add(a, 20, 21));
    end
    send(us);
    wait_dispatched(fp_class ? "FP free list emptied" : "integer free list emptied");
    if (free_of(c) != 0) fail("bench: the free list was not emptied");
    // The other class still allocates
    us = '{fp_class ? i_add(9, 20, 21) : i_fadd(9, 20, 21)};
    send(us);
    wait_dispatched(
        fp_class ? "integer write with the FP list empty" : "FP write with the integer list empty");
    if (seen_stall_preg || seen_stall_fp_preg)
      fail("a register stall event while the written class had free registers");
    // The empty class stalls and names its stall event
    us = '{fp_class ? i_fadd(10, 20, 21) : i_add(10, 20, 21)};
    dec_q.push_back(us);
    repeat (12) tick();
    if (exp_q.size() != 0 || disp_queue.size() != 0) fail("bench: queue not empty");
    if (fp_class && (!seen_stall_fp_preg || seen_stall_preg))
      fail($sformatf(
           "FP list empty: dispatch_stall_fp_preg %0b dispatch_stall_preg %0b",
           seen_stall_fp_preg,
           seen_stall_preg
           ));
    if (!fp_class && (!seen_stall_preg || seen_stall_fp_preg))
      fail($sformatf(
           "integer list empty: dispatch_stall_preg %0b dispatch_stall_fp_preg %0b",
           seen_stall_preg,
           seen_stall_fp_preg
           ));
    begin
      int unsigned d0;
      d0 = n_disp;
      repeat (4) tick();
      if (n_disp != d0) fail("an instruction dispatched with no free register of its class");
    end
    // One retirement frees the oldest writer's previous mapping, which the held
    // instruction then takes
    ref_commit(1);
    ref_rename(us, nopair);
    wait_dispatched("held write after one release");
    commit_all();
  endtask

  // A kill restores both maps and both heads; the next group is taken right after it
  task automatic ph_kill();
    dec_uop_t us[$];
    int br1;
    int br2;
    int unsigned kc;
    preg_t killed_x;
    preg_t killed_f;
    dec_uop_t g[$];
    us = '{
        i_fadd(1, 2, 3),
        i_add(1, 2, 3),
        i_beq(1, 2),
        i_fadd(1, 1, 4),
        i_fadd(2, 1, 2),
        i_beq(1, 0),
        i_add(1, 1, 1),
        i_fcvt_s_w(3, 1),
        i_fadd(1, 3, 2),
        i_flw(4, 1)
    };
    send(us);
    br1 = recs.size() - 8;
    br2 = recs.size() - 5;
    wait_dispatched("before the kill");
    // The older branch resolves correctly, the younger one mispredicts
    res_next = '0;
    res_next.valid = 1;
    res_next.br_tag = recs[br1].tag;
    res_next.rob_idx = rob_idx_t'(recs[br1].rob_idx);
    busy[recs[br1].tag] = 0;
    tick();
    kill_next = '{valid: 1'b1, br_tag: recs[br2].tag, rob_idx: rob_idx_t'(recs[br2].rob_idx)};
    // Reference: maps and heads from the branch's checkpoint, younger records removed
    for (int c = 0; c < 2; c++) begin
      for (int a = 0; a < 32; a++) map_a[c][a] = ck_map[recs[br2].tag][c][a];
      head_a[c] = ck_head[recs[br2].tag][c];
    end
    killed_x = recs[br2+1].pdst;
    killed_f = recs[br2+2].pdst;
    busy[recs[br2].tag] = 0;
    while (recs.size() > br2 + 1) void'(recs.pop_back());
    rob_next = (recs[br2].rob_idx + 1) % ROB_N;
    rob_tail = rob_next;
    tick();
    kc = cyc;
    // Sources after the kill read the mappings at the branch, in both classes
    g.push_back(i_fadd(5, 1, 2));
    g.push_back(i_add(6, 1, 0));
    if (W >= 4) begin
      g.push_back(i_feq(7, 3, 1));
      g.push_back(i_fcvt_s_w(3, 1));
    end
    send_group(g, nopair);
    tick();
    if (last_take_cycle != kc + 1)
      fail($sformatf(
           "the group after the kill was taken in cycle %0d, expected %0d", last_take_cycle, kc + 1
           ));
    wait_dispatched("after the kill");
    // The first registers allocated after the kill are those the killed instructions took
    if (recs[br2+1].pdst != killed_f || recs[br2+2].pdst != killed_x)
      fail($sformatf(
           "after the kill f%0d took %0d and x%0d took %0d, expected %0d and %0d",
           5,
           recs[br2+1].pdst,
           6,
           recs[br2+2].pdst,
           killed_f,
           killed_x
           ));
    if (last_disp_cycle != kc + 3)
      fail($sformatf(
           "the group after the kill was dispatched in cycle %0d, expected %0d",
           last_disp_cycle,
           kc + 3
           ));
    // A new branch takes the lowest free checkpoint
    us = '{i_beq(6, 0), i_fadd(8, 5, 5)};
    send(us);
    wait_dispatched("branch after the kill");
    res_next = '0;
    res_next.valid = 1;
    res_next.br_tag = recs[recs.size()-2].tag;
    res_next.rob_idx = rob_idx_t'(recs[recs.size()-2].rob_idx);
    busy[recs[recs.size()-2].tag] = 0;
    tick();
    commit_all();
  endtask

  // A flush restores the committed maps and heads, with one retirement in the flush cycle
  task automatic ph_flush();
    dec_uop_t us[$];
    us = '{
        i_fadd(1, 1, 2),
        i_add(1, 1, 2),
        i_fadd(2, 1, 1),
        i_fcvt_s_w(3, 1),
        i_fadd(1, 2, 3),
        i_add(2, 1, 1),
        i_beq(2, 1),
        i_fadd(4, 1, 1)
    };
    send(us);
    wait_dispatched("before the flush");
    ref_commit(2);
    tick();
    // The flush cycle retires one more instruction (the FP write of f2)
    ref_commit(1);
    flush_next = 1;
    for (int c = 0; c < 2; c++) begin
      map_a[c] = cmap_a[c];
      head_a[c] = chead_a[c];
    end
    busy = '0;
    recs.delete();
    rob_next = 0;
    rob_tail = 0;
    tick();
    us = '{i_fadd(5, 1, 2), i_feq(6, 2, 3), i_add(7, 1, 2), i_fsw(1, 2)};
    send(us);
    wait_dispatched("after the flush");
    commit_all();
  endtask

  // A group of two: head candidate a (with a pointer to b) and b; pr: a pair is expected
  task automatic grp2(dec_uop_t a, dec_uop_t b, bit pr);
    dec_uop_t g[$];
    bit p[$];
    g.push_back(with_ptr(a));
    g.push_back(b);
    p.push_back(pr);
    send_group(g, p);
  endtask

  task automatic ph_fp_pairs();
    dec_uop_t g[$];
    bit p[$];
    cs_if.mwhctl.mop_group_en <= 1;
    // FADD head, FMUL tail reading it as a (own source f5 in field 2)
    grp2(i_fma(FP_ADD, 1, 2, 3), i_fma(FP_MUL, 4, 1, 5), 1);
    // A consumer of the tail waits on the MOP tag (the head's register)
    g.push_back(i_fma(FP_SUB, 6, 4, 7));
    send_group(g, nopair);
    wait_dispatched("FP pair and a consumer of its tail");
    // R4 head (rs3 in field 2), tail reading only the head's result
    grp2(i_fma(FP_MADD, 8, 2, 3, 9), i_fma(FP_ADD, 10, 8, 8), 1);
    // R4 head and a tail with an own operand: refused
    grp2(i_fma(FP_MADD, 11, 2, 3, 9), i_fma(FP_ADD, 12, 11, 13), 0);
    // FMA tail reading the head's result as c, own operands naming one register: accepted
    grp2(i_fma(FP_MUL, 16, 1, 2), i_fma(FP_MADD, 17, 3, 3, 16), 1);
    // FMADD tail with two other registers: refused
    grp2(i_fma(FP_MUL, 18, 1, 2), i_fma(FP_MADD, 19, 3, 4, 18), 0);
    wait_dispatched("R4 and three-source FP pairs");
    // FMISC tail, integer head with an FP tail, FP head with an integer reader of x<i>
    grp2(i_fma(FP_ADD, 14, 1, 2), i_feq(5, 14, 1), 0);
    grp2(i_add(5, 1, 2), i_fcvt_s_w(15, 5), 0);
    grp2(i_fma(FP_ADD, 5, 1, 2), i_add(6, 5, 1), 0);
    // An FP pair beside integer work in one group, a store of the tail's result after it
    if (W >= 4) begin
      g.delete();
      g.push_back(i_add(7, 5, 6));
      g.push_back(with_ptr(i_fma(FP_SUB, 20, 1, 2)));
      g.push_back(i_fma(FP_ADD, 21, 20, 3));
      g.push_back(i_fsw(7, 21));
      p.push_back(0);
      p.push_back(1);
      send_group(g, p);
    end
    wait_dispatched("refused pairs");
    // Retire everything first: the next four FP destinations must find free registers
    commit_all();
    // A pending FP pair: the head is the last instruction of its group, the tail the first
    // of the next; a consumer of the tail in the tail's group waits on the MOP tag
    g.delete();
    p.delete();
    g.push_back(i_fma(FP_SUB, 23, 1, 2));
    g.push_back(with_ptr(i_fma(FP_ADD, 22, 1, 2)));
    g.push_back(i_fma(FP_MUL, 24, 22, 5));
    g.push_back(i_fma(FP_SUB, 25, 24, 1));
    p.push_back(0);
    p.push_back(1);
    pend_head_at = 1;
    ref_rename(g, p);
    pend_head_at = -1;
    begin
      dec_uop_t ga[$];
      dec_uop_t gb[$];
      ga.push_back(g[0]);
      ga.push_back(g[1]);
      gb.push_back(g[2]);
      gb.push_back(g[3]);
      dec_q.push_back(ga);
      dec_q.push_back(gb);
    end
    wait_dispatched("pending FP pair");
    commit_all();
    repeat (3) tick();
    if (fp_pairs_seen != fp_pairs_exp)
      fail($sformatf(
           "fp_pairs_formed counted %0d FP pairs, expected %0d", fp_pairs_seen, fp_pairs_exp));
    cs_if.mwhctl.mop_group_en <= 0;
  endtask

  // After each phase everything has retired: both free lists are full again
  task automatic check_idle(string what);
    if (free_of(0) != NP - 32 || free_of(1) != NPF - 32)
      fail($sformatf("%s: reference free counts %0d / %0d", what, free_of(0), free_of(1)));
    if (exp_q.size() != 0 || disp_queue.size() != 0 || iq_exp.size() != 0 || lsq_queue.size() != 0)
      fail($sformatf(
           "%s: entries left (%0d %0d %0d %0d)",
           what,
           exp_q.size(),
           disp_queue.size(),
           iq_exp.size(),
           lsq_queue.size()
           ));
  endtask

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin : p_main
    errors = 0;
    cyc = 0;
    n_disp = 0;
    n_fp_disp = 0;
    fp_pairs_seen = 0;
    fp_pairs_exp = 0;
    kill_next = '0;
    res_next = '0;
    flush_next = 0;
    pend_head_at = -1;
    pend_wait = 0;
    rst_n <= 0;
    dec_if.valid <= '0;
    dec_if.uop <= '0;
    cm_if.slot <= '0;
    cm_if.ftq_release <= 0;
    cm_if.ftq_release_idx <= '0;
    cm_if.head <= '0;
    cm_if.head_valid <= 0;
    br_if.resolve <= '0;
    br_if.kill <= '0;
    br_if.kill_resolve <= '0;
    fl_if.valid <= 0;
    fl_if.kind <= FLUSH_TRAP;
    fl_if.pc <= '0;
    fl_if.fence_i <= 0;
    fl_if.icache_inval_done <= 0;
    cs_if.priv <= PRIV_M;
    cs_if.ld_st_priv <= PRIV_M;
    {cs_if.sum, cs_if.mxr} <= 2'b00;
    cs_if.satp <= '0;
    cs_if.mwhctl <= '0;
    cs_if.trig <= '0;
    cs_if.fs <= FS_DIRTY;
    cs_if.frm <= '0;
    rob_if.tail <= '0;
    rob_if.free_count <= (ROB_IDX_BITS + 1)'(ROB_N);
    iq_if.free_count <= (IQ_IDX_BITS + 1)'(IQ_N);
    lsq_if.lq_tail <= '0;
    lsq_if.sq_tail <= '0;
    lsq_if.lq_free_count <= (LQ_IDX_BITS + 1)'(LQ_N);
    lsq_if.sq_free_count <= (SQ_IDX_BITS + 1)'(SQ_N);
    ref_reset();
    repeat (4) @(negedge clk);
    rst_n <= 1;
    ph_name_spaces();
    check_idle("name spaces");
    ph_mixed();
    check_idle("mixed classes");
    ph_exhaust(1);
    check_idle("FP list empty");
    ph_exhaust(0);
    check_idle("integer list empty");
    ph_kill();
    check_idle("kill");
    ph_flush();
    check_idle("flush");
    ph_fp_pairs();
    check_idle("FP pairs");
    $display("[%s] %0d instructions dispatched (%0d F and D), %0d FP pairs, %0d errors",
             (CONFIG == 0) ? "vision-host" : "bringup-min", n_disp, n_fp_disp, fp_pairs_exp,
             errors);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
