// tb_issue_env: the core around the scheduler, as the bench models it, and the
// scheduler-independent scoreboard.
//
// It plays rename and dispatch (a random or directed program with pairs, pending pairs,
// releases, branch checkpoints, tags with a free list), the ROB (in-order retirement, the
// head pointer, flushes at commit), execute (squash of RF- and EX-stage instructions on a
// replay, kill, flush; branch resolution in EX with mispredicts; a divider with a random latency
// and div_ready), and the LSU (load resolution in S+5 with hits and replays, I/O loads
// performed at the ROB head, non-speculative wakeups). The scoreboard checks, from its own
// latency table and not from the scheduler's rules, that every instruction reads only
// values that exist when it executes, that it executes exactly once (a squashed issue is
// not an execution), that a pair's tail runs in the cycle after its head, and that every
// dispatched instruction is retired or removed by a kill or flush.
//
// FP traffic (F and D integration chapter): FMA, FMISC, FCVT and FMV in both directions,
// FDIV and FSQRT through the FP divider (fdiv_ready, fdiv_wakeup), FP loads and stores,
// FP pairs (with R4 heads and tails) and mixed integer/FP dependences. Its latency table
// for them is that chapter's "Timing": an FP operation granted in t executes in t+2 and
// its result register is valid in t + 2 + L (L = FMA_LATENCY for the FMA pipe, 2 for
// FMISC, FCVT and FMV); a pair's tail enters the pipe in t + 2 + FMA_LATENCY. The
// scoreboard also checks the port of each FP operation (the chapter's port table) and
// that no two executing operations of one FP port take its result register in one cycle.
typedef struct {
  string name;
  int unsigned insns;
  int unsigned directed;  // 0 random, 1 single chain, 2 pair chain, 3 load use, 4 split, 5 divides,
                          // 6 crossing pairs, 7 integer/FP chain, 8 FMA chain, 9 FP pair chain,
                          // 10 FP split, 11 FP divides, 12 FP load to use, 13 FP port mix
  int unsigned w_alu;
  int unsigned w_br;
  int unsigned w_jal;
  int unsigned w_mul;
  int unsigned w_div;
  int unsigned w_load;
  int unsigned w_store;
  int unsigned w_csr;
  int unsigned w_amo;
  int unsigned w_fp;      // FP operations, split among the FP kinds by fp_mix()
  int unsigned pct_fpair; // FMAs that head an FP pair
  int unsigned pct_r4;    // FMAs in R4 form
  int unsigned pct_pair;
  int unsigned pct_pair_br;
  int unsigned pct_pair_st;
  int unsigned max_between;
  int unsigned pct_release;
  int unsigned pct_dep;
  int unsigned pct_mispredict;
  int unsigned pct_ld_replay;
  int unsigned pct_io;
  int unsigned flush_per_mille;
  int unsigned pct_disp;
  int unsigned pct_hint;
  bit load_spec_en;
  bit reset_mid;
} tb_phase_t;

class tb_issue_env;
  int unsigned width;
  int unsigned n_iq;
  int unsigned pregs;
  int unsigned fpregs;
  int unsigned rob_n;
  int unsigned ckpts;
  int unsigned mul_lat;
  int unsigned fma_lat;
  longint unsigned rng;
  int cyc;
  string err;
  string name;

  longint unsigned next_seq;
  tb_issue_insn prog[$];  // generated, not dispatched (program order)
  tb_issue_insn rob[$];  // dispatched, not retired (program order)
  tb_issue_insn by_rob[];
  int unsigned rob_alloc;
  int unsigned free_tags[$];
  int unsigned free_ftags[$];  // FP tags
  // Per tag (key(): class and number): references, recent-producer window, owners
  int tag_refs[];
  int tag_win[];
  tb_issue_insn tag_owner[][$];
  int unsigned free_ckpt[$];
  tb_issue_insn ckpt_owner[];
  tb_issue_insn window[$];

  // Recovery
  bit kill_next;
  tb_issue_insn kill_branch;
  bit flush_next;
  // Pending pair in flight between two dispatch cycles
  tb_issue_insn pend_head;
  tb_issue_insn pend_group[$];
  bit pend_is_release;
  // Divider
  tb_issue_insn div_insn;
  int div_done;
  int div_busy_from;
  int div_busy_until;
  // FP divide and square-root unit (one operation in flight)
  tb_issue_insn fdiv_insn;
  int fdiv_done;
  int fdiv_busy_from;
  int fdiv_busy_until;
  // Result register of P6 and P7 taken by executing operations, by cycle
  tb_issue_insn res_used[2][int];
  // LSU wakeups waiting for the one wakeup port
  tb_issue_insn lsu_q[$];

  tb_phase_t ph;
  int unsigned gen_left;
  int unsigned chain_no;
  int chain_rf[$];  // directed: RF cycles of the chain in program order
  int chain_ex[$];  // directed: EX cycles of the chain's instructions in program order
  int ld_use_dist[$];
  int chain_gap[$];  // directed integer/FP chain: expected RF distance to the next link

  // Counts
  int unsigned n_exec;
  int unsigned n_squash;
  int unsigned n_killed_rf;
  int unsigned n_retired;
  int unsigned n_kills;
  int unsigned n_flushes;
  int unsigned n_pairs_disp;
  int unsigned n_pend_disp;
  int unsigned n_rel_disp;
  int unsigned n_ld_replays;
  int unsigned n_divs;
  int unsigned n_io;
  int unsigned n_holds;
  int unsigned n_fp_exec;  // FP operations (P6, P7) executed
  int unsigned n_fp_kind[TB_KINDS];  // executed, by kind
  int unsigned n_fp_pair_exec;  // FP pairs executed as pairs
  int unsigned n_fp_pairs_disp;
  int unsigned n_fp_pend_disp;
  int unsigned n_r4_disp;
  int unsigned n_fdivs;
  int unsigned n_fdiv_busy;  // cycles with fdiv_ready low
  int unsigned n_i2f;  // FP-register consumers of an integer-to-FP move or conversion
  int unsigned n_f2i;  // integer consumers of an FP compare, move or conversion
  int unsigned n_fp_squash;  // FP operations squashed by a load replay
  int unsigned n_fp_kill;  // FP operations removed in RF by a kill or flush
  int unsigned n_fp_load_use;  // FP consumers of an FP load

  function new(string nm, int unsigned w, int unsigned n, int unsigned pr, int unsigned fpr,
               int unsigned rb, int unsigned ck, int unsigned ml, int unsigned fl,
               longint unsigned seed);
    name = nm;
    width = w;
    n_iq = n;
    pregs = pr;
    fpregs = fpr;
    rob_n = rb;
    ckpts = ck;
    mul_lat = ml;
    fma_lat = fl;
    rng = seed;
    by_rob = new[rb];
    tag_refs = new[pr + fpr];
    tag_win = new[pr + fpr];
    tag_owner = new[pr + fpr];
    ckpt_owner = new[ck];
    cyc = 0;
    err = "";
    hard_reset();
  endfunction

  // Drops every instruction and returns every resource (reset of the core)
  function void hard_reset();
    prog.delete();
    rob.delete();
    foreach (by_rob[i]) by_rob[i] = null;
    rob_alloc = 0;
    free_tags.delete();
    free_ftags.delete();
    for (int unsigned t = 0; t < pregs + fpregs; t++) begin
      tag_refs[t] = 0;
      tag_win[t] = 0;
      tag_owner[t].delete();
    end
    // Registers 0 to 31 of each class hold the initial (committed) values
    for (int unsigned t = 32; t < pregs; t++) free_tags.push_back(t);
    for (int unsigned t = 32; t < fpregs; t++) free_ftags.push_back(t);
    free_ckpt.delete();
    for (int unsigned c = 0; c < ckpts; c++) begin
      free_ckpt.push_back(c);
      ckpt_owner[c] = null;
    end
    window.delete();
    kill_next = 0;
    kill_branch = null;
    flush_next = 0;
    pend_head = null;
    pend_group.delete();
    pend_is_release = 0;
    div_insn = null;
    div_done = -1;
    div_busy_from = 1;
    div_busy_until = 0;
    fdiv_insn = null;
    fdiv_done = -1;
    fdiv_busy_from = 1;
    fdiv_busy_until = 0;
    res_used[0].delete();
    res_used[1].delete();
    lsu_q.delete();
  endfunction

  // Index of a tag (class, number) in the per-tag arrays
  function int unsigned key(bit fp, int unsigned tag);
    return fp ? pregs + tag : tag;
  endfunction

  function int unsigned wkey(tb_issue_insn x);
    return key(x.wake_fp, x.wake_tag);
  endfunction

  function void fail(string msg);
    if (err == "") err = $sformatf("%s cycle %0d: %s", name, cyc, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Program generation
  // ---------------------------------------------------------------------------
  function void start_phase(tb_phase_t p);
    ph = p;
    gen_left = p.insns;
    chain_rf.delete();
    chain_ex.delete();
    ld_use_dist.delete();
    chain_no++;
  endfunction

  function bit drained();
    return (gen_left == 0) && (prog.size() == 0) && (rob.size() == 0) && (div_insn == null) &&
        (fdiv_insn == null) && (lsu_q.size() == 0) && !kill_next && !flush_next &&
        (pend_head == null);
  endfunction

  function tb_issue_insn new_insn(tb_kind_e k);
    tb_issue_insn x;
    x = new();
    x.seq = next_seq++;
    x.kind = k;
    x.ftq_idx = 32'(x.seq % 32);
    x.ftq_offset = 32'((x.seq / 32) % 8);
    x.mask = '0;
    foreach (ckpt_owner[c]) begin
      if (ckpt_owner[c] != null) x.mask[c] = 1'b1;
    end
    x.cause = wh_core_pkg::REPLAY_DCACHE_MISS;
    return x;
  endfunction

  // A destination of the instruction's class from that class's free list; with num set
  // (directed phases), that number when it is free
  function void take_dst(tb_issue_insn x, int num = -1);
    bit fp;
    fp = x.dst_is_fp();
    if ((fp ? free_ftags.size() : free_tags.size()) == 0) begin
      fail("bench: no free tag left for a destination");
      return;
    end
    x.dst_valid = 1;
    x.wake_fp = fp;
    x.pdst = fp ? free_ftags[0] : free_tags[0];
    if (num >= 0) begin
      if (fp) begin
        foreach (free_ftags[i]) if (free_ftags[i] == num) x.pdst = num;
      end else begin
        foreach (free_tags[i]) if (free_tags[i] == num) x.pdst = num;
      end
    end
    if (fp) begin
      foreach (free_ftags[i])
      if (free_ftags[i] == x.pdst) begin
        free_ftags.delete(i);
        break;
      end
    end else begin
      foreach (free_tags[i])
      if (free_tags[i] == x.pdst) begin
        free_tags.delete(i);
        break;
      end
    end
    x.wake_tag = x.pdst;
    tag_owner[wkey(x)].delete();
    tag_owner[wkey(x)].push_back(x);
  endfunction

  function void give_back_dst(tb_issue_insn x);
    if (x.wake_fp) free_ftags.push_back(x.pdst);
    else free_tags.push_back(x.pdst);
    tag_owner[wkey(x)].delete();
    x.dst_valid = 0;
  endfunction

  function void take_ckpt(tb_issue_insn x);
    x.has_ckpt = 1;
    x.br_tag = free_ckpt.pop_front();
    ckpt_owner[x.br_tag] = x;
    x.mispredict = tb_rng_chance(rng, ph.pct_mispredict);
  endfunction

  // A recent producer of the source's class, or an initial register of that class (f0 is
  // an ordinary register, x0 is never a source here)
  function void add_src(tb_issue_insn x, int s, tb_issue_insn forbid);
    tb_issue_insn cand[$];
    foreach (window[i]) begin
      if (!window[i].killed && (window[i] != forbid) && (window[i].wake_fp == x.src_fp(s)))
        cand.push_back(window[i]);
    end
    if ((cand.size() > 0) && tb_rng_chance(rng, ph.pct_dep)) begin
      x.prod[s] = cand[tb_rng_range(rng, 0, cand.size()-1)];
    end else begin
      x.prod[s] = null;
      x.src_reg[s] = tb_rng_range(rng, x.src_fp(s) ? 0 : 1, 31);
    end
  endfunction

  function void push_window(tb_issue_insn x);
    if (!x.dst_valid && !x.pair_tail) return;
    window.push_back(x);
    tag_win[wkey(x)]++;
    while (window.size() > 8) begin
      tb_issue_insn o;
      o = window.pop_front();
      tag_win[wkey(o)]--;
      try_free(wkey(o));
    end
  endfunction

  function void plan(tb_issue_insn x);
    if (x.kind == K_DIV) x.div_lat = tb_rng_range(rng, 2, 20);
    if (x.kind == K_FDIV) x.div_lat = tb_rng_range(rng, 3, 24);
    if (x.is_load()) begin
      x.io = tb_rng_chance(rng, ph.pct_io);
      x.ld_replay = x.io || tb_rng_chance(rng, ph.pct_ld_replay);
      x.ld_replay_delay = tb_rng_range(rng, 1, 12);
      x.cause = wh_core_pkg::replay_cause_e'(tb_rng_range(rng, 1, 4));
      if (x.io) x.cause = wh_core_pkg::REPLAY_DCACHE_MISS;
    end
  endfunction

  // Share of each FP kind in w_fp (percent; FMA, FSGN, FCMP, FMVXF, FCVTXF, FCVTFF, FMVFX,
  // FCVTFX, FDIV, FLOAD, FSTORE)
  static function int unsigned fp_mix(int unsigned i);
    int unsigned m[11];
    m = '{30, 7, 9, 5, 5, 5, 8, 6, 5, 12, 8};
    return m[i];
  endfunction

  function tb_kind_e pick_kind(bit in_pair);
    int unsigned tot;
    int unsigned r;
    int unsigned w[TB_KINDS];
    int unsigned sc;
    // Integer weights scaled against the FP shares (unscaled without FP operations)
    sc = (ph.w_fp == 0) ? 1 : 100;
    w[0] = sc * ph.w_alu;
    w[1] = sc * ph.w_br;
    w[2] = sc * ph.w_jal;
    w[3] = sc * ph.w_mul;
    w[4] = sc * ph.w_div;
    w[5] = sc * ph.w_load;
    w[6] = sc * ph.w_store;
    w[7] = sc * ph.w_csr;
    w[8] = sc * ph.w_amo;
    for (int unsigned i = 0; i < 11; i++) w[9+i] = ph.w_fp * fp_mix(i);
    // Between a pair's head and tail: no serializing instruction
    if (in_pair) begin
      w[7] = 0;
      w[8] = 0;
    end
    if (free_ckpt.size() == 0) w[1] = 0;
    tot = 0;
    foreach (w[i]) tot += w[i];
    if (tot == 0) return K_ALU;
    r = tb_rng_range(rng, 0, tot - 1);
    foreach (w[i]) begin
      if (r < w[i]) return tb_kind_e'(i);
      r -= w[i];
    end
    return K_ALU;
  endfunction

  function tb_issue_insn gen_simple(tb_kind_e k, tb_issue_insn forbid);
    tb_issue_insn x;
    x = new_insn(k);
    case (k)
      K_ALU: x.nsrc = tb_rng_range(rng, 0, 2);
      K_BR: x.nsrc = 2;
      K_JAL: x.nsrc = 0;
      K_MUL, K_DIV, K_STORE, K_AMO, K_FSGN, K_FSTORE: x.nsrc = 2;
      K_LOAD, K_CSR, K_FMVXF, K_FCVTXF, K_FCVTFF, K_FMVFX, K_FCVTFX, K_FLOAD: x.nsrc = 1;
      K_FMA: x.nsrc = tb_rng_chance(rng, ph.pct_r4) ? 3 : 2;
      K_FCMP, K_FDIV: x.nsrc = tb_rng_range(rng, 1, 2);  // FCLASS, FSQRT: one source
      default: x.nsrc = 0;
    endcase
    for (int s = 0; s < x.nsrc; s++) add_src(x, s, forbid);
    if (k == K_BR) take_ckpt(x);
    if ((k != K_BR) && !x.is_store()) take_dst(x);
    // A few instructions with an integer result write x0 (no destination)
    if (x.dst_valid && !x.wake_fp && (k != K_ALU) && tb_rng_chance(rng, 3)) begin
      give_back_dst(x);
    end
    plan(x);
    return x;
  endfunction

  // Operands of an FP pair's tail (F and D integration chapter, "FP pairs"): the operands
  // named by the links take the head's result; the others name at most one register
  // (the entry's source field 2), none when the head is an R4 operation.
  function void fp_tail_operands(tb_issue_insn h, tb_issue_insn t);
    bit lk[3];
    int first_own;
    for (int s = 0; s < 3; s++) lk[s] = (s < t.nsrc);
    if (!h.is_r4()) begin
      // At least one link; on the other operands one register of their own
      do begin
        for (int s = 0; s < t.nsrc; s++) lk[s] = tb_rng_chance(rng, 50);
      end while (!(lk[0] || lk[1] || (t.nsrc == 3 && lk[2])));
    end
    first_own = -1;
    for (int s = 0; s < t.nsrc; s++) begin
      if (lk[s]) begin
        t.prod[s] = h;
      end else if (first_own < 0) begin
        first_own = s;
        add_src(t, s, h);
      end else begin
        t.prod[s] = t.prod[first_own];
        t.src_reg[s] = t.src_reg[first_own];
      end
    end
    t.link1 = lk[0];
    t.link2 = lk[1];
    t.link3 = (t.nsrc == 3) && lk[2];
  endfunction

  // An FP pair bundle: an FMA head, up to 2W-2 instructions between, an FMA tail
  function void gen_fp_pair();
    tb_issue_insn h;
    tb_issue_insn t;
    int unsigned nb;
    h = new_insn(K_FMA);
    h.nsrc = tb_rng_chance(rng, ph.pct_r4) ? 3 : 2;
    for (int s = 0; s < h.nsrc; s++) add_src(h, s, null);
    take_dst(h);
    h.pair_head = 1;
    plan(h);
    prog.push_back(h);
    ref_sources(h);
    nb = tb_rng_range(rng, 0, (ph.max_between < 2 * width - 2) ? ph.max_between : 2 * width - 2);
    for (int unsigned i = 0; i < nb; i++) begin
      tb_issue_insn b;
      b = gen_simple(pick_kind(1), h);
      prog.push_back(b);
      ref_sources(b);
      push_window(b);
    end
    t = new_insn(K_FMA);
    t.nsrc = tb_rng_chance(rng, ph.pct_r4) ? 3 : 2;
    t.pair_tail = 1;
    t.partner = h;
    h.partner = t;
    fp_tail_operands(h, t);
    t.dst_valid = 0;  // its register is not a wake tag; consumers wait on the MOP tag
    t.pdst = tb_rng_range(rng, 0, fpregs - 1);
    t.wake_tag = h.pdst;
    t.wake_fp = 1;
    tag_owner[wkey(h)].push_back(t);
    prog.push_back(t);
    ref_sources(t);
    push_window(h);
    push_window(t);
  endfunction

  // One step of generation: a single instruction or a pair bundle
  function void gen_step();
    tb_kind_e k;
    // Enough tags of both classes for a whole pair bundle (head, instructions between, tail)
    if ((free_tags.size() < 2 * width + 2) || (free_ftags.size() < 2 * width + 2)) begin
      // Let the oldest recent producer go, so that its tag can be freed
      if (window.size() > 0) begin
        tb_issue_insn o;
        o = window.pop_front();
        tag_win[wkey(o)]--;
        try_free(wkey(o));
      end
      return;
    end
    k = pick_kind(0);
    if ((k == K_FMA) && tb_rng_chance(rng, ph.pct_fpair)) begin
      gen_fp_pair();
    end else if ((k == K_ALU) && tb_rng_chance(rng, ph.pct_pair)) begin
      tb_issue_insn h;
      tb_issue_insn t;
      tb_issue_insn btw[$];
      int unsigned nb;
      int r;
      h = new_insn(K_ALU);
      h.nsrc = tb_rng_range(rng, 0, 2);
      for (int s = 0; s < h.nsrc; s++) add_src(h, s, null);
      take_dst(h);
      h.pair_head = 1;
      prog.push_back(h);
      ref_sources(h);
      nb = tb_rng_range(rng, 0, (ph.max_between < 2 * width - 2) ? ph.max_between : 2 * width - 2);
      for (int unsigned i = 0; i < nb; i++) begin
        tb_issue_insn b;
        b = gen_simple(pick_kind(1), h);
        prog.push_back(b);
        ref_sources(b);
        push_window(b);
        btw.push_back(b);
      end
      r = int'(tb_rng_range(rng, 0, 99));
      if ((r < int'(ph.pct_pair_br)) && (free_ckpt.size() > 0)) begin
        t = new_insn(K_BR);
        take_ckpt(t);
      end else if (r < int'(ph.pct_pair_br + ph.pct_pair_st)) begin
        t = new_insn(K_STORE);
      end else begin
        t = new_insn(K_ALU);
      end
      t.pair_tail = 1;
      t.partner = h;
      h.partner = t;
      t.nsrc = (t.kind == K_ALU) ? tb_rng_range(rng, 1, 2) : 2;
      // Operand 1 is the link (or operand 2, for an ALU or branch tail)
      if ((t.kind != K_STORE) && (t.nsrc == 2) && tb_rng_chance(rng, 40)) begin
        t.link2 = 1;
        t.prod[1] = h;
        add_src(t, 0, h);
        if (tb_rng_chance(rng, 15)) begin
          t.link1 = 1;
          t.prod[0] = h;
        end
      end else begin
        t.link1 = 1;
        t.prod[0] = h;
        if (t.nsrc == 2) begin
          if (tb_rng_chance(rng, 15)) begin
            t.link2 = 1;
            t.prod[1] = h;
          end else begin
            add_src(t, 1, h);
          end
        end
      end
      if (t.kind == K_ALU) begin
        t.dst_valid = 0;  // its register is not a wake tag; consumers wait on the MOP tag
        t.pdst = tb_rng_range(rng, 0, pregs - 1);
      end
      t.wake_tag = h.pdst;
      if (t.kind == K_ALU) tag_owner[wkey(h)].push_back(t);
      prog.push_back(t);
      ref_sources(t);
      push_window(h);
      if (t.kind == K_ALU) push_window(t);
    end else begin
      tb_issue_insn x;
      x = gen_simple(k, null);
      prog.push_back(x);
      ref_sources(x);
      push_window(x);
    end
  endfunction

  // Directed programs, one unit at a time (a chain link, a load and its use, a split
  // case, a divide): returns 0 when the tags do not allow the next unit yet
  tb_issue_insn dir_prev;

  // A single instruction of a directed phase with sources from initial registers
  function tb_issue_insn dir_simple(tb_kind_e k, int unsigned nsrc, int unsigned r0);
    tb_issue_insn x;
    x = new_insn(k);
    x.nsrc = nsrc;
    for (int s = 0; s < int'(nsrc); s++) x.src_reg[s] = r0 + s;
    if ((k != K_BR) && !x.is_store()) take_dst(x);
    plan(x);
    return x;
  endfunction

  // Expected RF distance from a link of a dependent chain to the next one (the scheduler
  // chapter's broadcast table: a broadcast in B lets a consumer be granted in B+1)
  function int gap_after(tb_kind_e k);
    if (k == K_FMA) return int'(fma_lat);
    return 2;  // ALU, FMISC, FCVT and FMV: broadcast in t+1
  endfunction

  function bit gen_directed_step();
    int unsigned i;
    if ((free_tags.size() < 3) || (free_ftags.size() < 3)) return 0;
    i = ph.insns - gen_left;
    case (ph.directed)
      7: begin
        // Integer/FP chain: ALU -> FMV.D.X (P7) -> FMA -> FLT (P6, integer result) -> ALU
        tb_issue_insn x;
        tb_kind_e ks[4];
        ks = '{K_ALU, K_FMVFX, K_FMA, K_FCMP};
        x = new_insn(ks[i%4]);
        x.nsrc = (x.kind == K_FMA || x.kind == K_FCMP) ? 2 : 1;
        x.prod[0] = (i == 0) ? null : dir_prev;
        x.src_reg[0] = 5;
        x.src_reg[1] = 6;
        take_dst(x);
        x.chain = chain_no;
        x.chain_pos = i;
        chain_gap.push_back(gap_after(x.kind));
        prog.push_back(x);
        ref_sources(x);
        dir_prev = x;
      end
      8: begin
        // FMA chain: each FMA reads the previous one; every third is an R4 operation
        tb_issue_insn x;
        x = new_insn(K_FMA);
        x.nsrc = (i % 3 == 2) ? 3 : 2;
        x.prod[0] = (i == 0) ? null : dir_prev;
        x.src_reg[0] = 5;
        x.src_reg[1] = 6;
        x.src_reg[2] = 7;
        take_dst(x);
        x.chain = chain_no;
        x.chain_pos = i;
        prog.push_back(x);
        ref_sources(x);
        dir_prev = x;
      end
      9: begin
        // Chain of FP pairs: the head reads the previous pair's tail; the tail reads the
        // head and, unless the head is an R4 operation, one register of its own
        tb_issue_insn h;
        tb_issue_insn t;
        h = new_insn(K_FMA);
        h.nsrc = (i % 3 == 1) ? 3 : 2;
        h.prod[0] = (i == 0) ? null : dir_prev;
        h.src_reg[0] = 8;
        h.src_reg[1] = 9;
        h.src_reg[2] = 10;
        take_dst(h);
        h.pair_head = 1;
        h.chain = chain_no;
        h.chain_pos = 2 * i;
        t = new_insn(K_FMA);
        t.nsrc = (i % 2 == 0) ? 3 : 2;
        t.pair_tail = 1;
        t.partner = h;
        h.partner = t;
        for (int s = 0; s < 3; s++) t.src_reg[s] = 11;
        t.prod[0] = h;
        t.link1 = 1;
        if (h.is_r4()) begin
          for (int s = 1; s < t.nsrc; s++) t.prod[s] = h;
          t.link2 = 1;
          t.link3 = t.nsrc == 3;
        end
        t.wake_tag = h.pdst;
        t.wake_fp = 1;
        t.pdst = 12;
        tag_owner[wkey(h)].push_back(t);
        t.chain = chain_no;
        t.chain_pos = 2 * i + 1;
        prog.push_back(h);
        ref_sources(h);
        prog.push_back(t);
        ref_sources(t);
        dir_prev = t;
      end
      10: begin
        // FP deadlock breaker: the tail's own operand is an FP I/O load between head and tail
        tb_issue_insn h;
        tb_issue_insn l;
        tb_issue_insn t;
        h = dir_simple(K_FMA, 2, 13);
        h.pair_head = 1;
        l = dir_simple(K_FLOAD, 1, 10);
        l.io = 1;
        l.ld_replay = 1;
        l.ld_replay_delay = 2;
        t = new_insn(K_FMA);
        t.nsrc = (i % 2 == 1) ? 3 : 2;
        t.prod[0] = h;
        t.link1 = 1;
        t.prod[1] = l;
        t.prod[2] = (i % 4 == 1) ? h : l;
        t.link3 = (t.nsrc == 3) && (i % 4 == 1);
        t.pair_tail = 1;
        t.partner = h;
        h.partner = t;
        t.wake_tag = h.pdst;
        t.wake_fp = 1;
        t.pdst = 14;
        tag_owner[wkey(h)].push_back(t);
        prog.push_back(h);
        ref_sources(h);
        prog.push_back(l);
        ref_sources(l);
        prog.push_back(t);
        ref_sources(t);
      end
      11: begin
        // FP divides and square roots back to back, every third instruction an FMA that
        // reads the previous divide
        tb_issue_insn x;
        if (i % 3 == 2) begin
          x = dir_simple(K_FMA, 2, 16);
          x.prod[0] = dir_prev;
        end else begin
          x = dir_simple(K_FDIV, (i % 2) + 1, 16);
          dir_prev = x;
        end
        prog.push_back(x);
        ref_sources(x);
      end
      12: begin
        // FP load to use: FLD, then an FMA that reads it
        tb_issue_insn l;
        tb_issue_insn c;
        l = dir_simple(K_FLOAD, 1, 8);
        l.chain = chain_no;
        c = dir_simple(K_FMA, 2, 18);
        c.prod[0] = l;
        c.chain = chain_no;
        prog.push_back(l);
        ref_sources(l);
        prog.push_back(c);
        ref_sources(c);
      end
      13: begin
        // Independent FP operations of every P6 kind, and FP pairs, with ready operands: they
        // compete for P6's result register (FMA work is kept on P6 in this phase)
        tb_issue_insn x;
        tb_kind_e ks[6];
        ks = '{K_FMA, K_FSGN, K_FCMP, K_FCVTXF, K_FCVTFF, K_FMVXF};
        if (i % 4 == 3) begin
          tb_issue_insn t;
          x = dir_simple(K_FMA, (i % 8 == 3) ? 3 : 2, 20);
          x.pair_head = 1;
          t = new_insn(K_FMA);
          t.nsrc = 2;
          t.prod[0] = x;
          t.link1 = 1;
          t.prod[1] = x.is_r4() ? x : null;
          t.link2 = x.is_r4();
          t.src_reg[1] = 24;
          t.pair_tail = 1;
          t.partner = x;
          x.partner = t;
          t.wake_tag = x.pdst;
          t.wake_fp = 1;
          t.pdst = 25;
          tag_owner[wkey(x)].push_back(t);
          prog.push_back(x);
          ref_sources(x);
          prog.push_back(t);
          ref_sources(t);
        end else begin
          x = dir_simple(ks[tb_rng_range(rng, 0, 5)], 1, 20);
          if (x.kind == K_FMA || x.kind == K_FSGN) x.nsrc = 2;
          prog.push_back(x);
          ref_sources(x);
        end
      end
      1: begin
        tb_issue_insn x;
        x = new_insn(K_ALU);
        x.nsrc = 1;
        x.prod[0] = (i == 0) ? null : dir_prev;
        x.src_reg[0] = 5;
        take_dst(x);
        x.chain = chain_no;
        x.chain_pos = i;
        prog.push_back(x);
        ref_sources(x);
        dir_prev = x;
      end
      2: begin
        tb_issue_insn h;
        tb_issue_insn t;
        h = new_insn(K_ALU);
        h.nsrc = 1;
        h.prod[0] = (i == 0) ? null : dir_prev;
        h.src_reg[0] = 6;
        take_dst(h);
        h.pair_head = 1;
        h.chain = chain_no;
        h.chain_pos = 2 * i;
        t = new_insn(K_ALU);
        t.nsrc = 1;
        t.link1 = 1;
        t.prod[0] = h;
        t.pair_tail = 1;
        t.partner = h;
        h.partner = t;
        t.wake_tag = h.pdst;
        t.pdst = 7;
        tag_owner[h.pdst].push_back(t);
        t.chain = chain_no;
        t.chain_pos = 2 * i + 1;
        prog.push_back(h);
        ref_sources(h);
        prog.push_back(t);
        ref_sources(t);
        dir_prev = t;
      end
      3: begin
        tb_issue_insn l;
        tb_issue_insn c;
        l = new_insn(K_LOAD);
        l.nsrc = 1;
        l.src_reg[0] = 8;
        take_dst(l);
        l.chain = chain_no;
        c = new_insn(K_ALU);
        c.nsrc = 1;
        c.prod[0] = l;
        take_dst(c);
        c.chain = chain_no;
        prog.push_back(l);
        ref_sources(l);
        prog.push_back(c);
        ref_sources(c);
      end
      4: begin
        tb_issue_insn h;
        tb_issue_insn l;
        tb_issue_insn t;
        if (free_ckpt.size() == 0) return 0;
        h = new_insn(K_ALU);
        h.nsrc = 1;
        h.src_reg[0] = 9;
        take_dst(h);
        h.pair_head = 1;
        l = new_insn(K_LOAD);
        l.nsrc = 1;
        l.src_reg[0] = 10;
        take_dst(l);
        l.io = 1;
        l.ld_replay = 1;
        l.ld_replay_delay = 2;
        t = new_insn((i % 3 == 1) ? K_BR : (i % 3 == 2) ? K_STORE : K_ALU);
        if (t.kind == K_BR) begin
          take_ckpt(t);
          t.mispredict = 0;
        end
        t.nsrc = 2;
        t.link1 = 1;
        t.prod[0] = h;
        t.prod[1] = l;
        t.pair_tail = 1;
        t.partner = h;
        h.partner = t;
        t.wake_tag = h.pdst;
        if (t.kind == K_ALU) begin
          t.pdst = 11;
          tag_owner[h.pdst].push_back(t);
        end
        prog.push_back(h);
        ref_sources(h);
        prog.push_back(l);
        ref_sources(l);
        prog.push_back(t);
        ref_sources(t);
      end
      6: begin
        // Crossing pairs (hA, hB, tA, tB): tA reads hB, tB reads hA, so each pair waits on
        // the other's MOP tag. Both split at the ROB head, and the first split tail must issue
        // at the ROB head with its source not ready.
        tb_issue_insn ha;
        tb_issue_insn hb;
        tb_issue_insn ta;
        tb_issue_insn tb;
        ha = new_insn(K_ALU);
        ha.nsrc = 1;
        ha.src_reg[0] = 14;
        take_dst(ha);
        ha.pair_head = 1;
        hb = new_insn(K_ALU);
        hb.nsrc = 1;
        hb.src_reg[0] = 15;
        take_dst(hb);
        hb.pair_head = 1;
        ta = new_insn(K_ALU);
        ta.nsrc = 2;
        ta.link1 = 1;
        ta.prod[0] = ha;
        ta.prod[1] = hb;
        ta.pair_tail = 1;
        ta.partner = ha;
        ha.partner = ta;
        ta.wake_tag = ha.pdst;
        ta.pdst = 16;
        tag_owner[ha.pdst].push_back(ta);
        tb = new_insn(K_ALU);
        tb.nsrc = 2;
        tb.link1 = 1;
        tb.prod[0] = hb;
        tb.prod[1] = ha;
        tb.pair_tail = 1;
        tb.partner = hb;
        hb.partner = tb;
        tb.wake_tag = hb.pdst;
        tb.pdst = 17;
        tag_owner[hb.pdst].push_back(tb);
        prog.push_back(ha);
        ref_sources(ha);
        prog.push_back(hb);
        ref_sources(hb);
        prog.push_back(ta);
        ref_sources(ta);
        prog.push_back(tb);
        ref_sources(tb);
      end
      5: begin
        tb_issue_insn x;
        x = gen_simple((i % 3 == 2) ? K_MUL : K_DIV, null);
        x.prod[0] = null;
        x.prod[1] = null;
        x.src_reg[0] = 12;
        x.src_reg[1] = 13;
        prog.push_back(x);
        ref_sources(x);
      end
      default: ;
    endcase
    gen_left--;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------
  // t is a key (class and number); registers 0 to 31 of each class are never freed
  function void try_free(int unsigned t);
    bit fp;
    int unsigned num;
    fp = t >= pregs;
    num = fp ? t - pregs : t;
    if (num < 32) return;
    if ((tag_refs[t] != 0) || (tag_win[t] != 0) || (tag_owner[t].size() == 0)) return;
    foreach (tag_owner[t][i]) begin
      if (!tag_owner[t][i].retired && !tag_owner[t][i].killed) return;
    end
    tag_owner[t].delete();
    if (fp) free_ftags.push_back(num);
    else free_tags.push_back(num);
  endfunction

  function void release_refs(tb_issue_insn x);
    for (int s = 0; s < x.nsrc; s++) begin
      if ((x.prod[s] != null) && !(x.pair_tail && (x.prod[s] == x.partner))) begin
        tag_refs[wkey(x.prod[s])]--;
        try_free(wkey(x.prod[s]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  function wh_core_pkg::iq_src_t src_of(tb_issue_insn x, int s);
    wh_core_pkg::iq_src_t r;
    r = '0;
    if (s >= x.nsrc) return r;
    r.valid = 1;
    r.fp = x.src_fp(s);
    if (x.prod[s] == null) begin
      r.tag = wh_core_pkg::preg_t'(x.src_reg[s]);
      r.ready = tb_rng_chance(rng, 50);
    end else begin
      r.tag = wh_core_pkg::preg_t'(x.prod[s].wake_tag);
      // Rename knows a committed producer's value is ready
      r.ready = x.prod[s].retired && tb_rng_chance(rng, ph.pct_hint);
    end
    return r;
  endfunction

  // The tail's own source (IQ source 2): the operand that is not the head's result (an FP
  // tail's operands that are not links all name this one register)
  function wh_core_pkg::iq_src_t tail_src_of(tb_issue_insn t);
    if (t.kind == K_FMA) begin
      if (t.partner.is_r4()) return '0;  // every operand is the head's result
      if (!t.link1) return src_of(t, 0);
      if (!t.link2) return src_of(t, 1);
      if ((t.nsrc == 3) && !t.link3) return src_of(t, 2);
      return '0;
    end
    if (t.nsrc == 2 && !t.link2) return src_of(t, 1);
    if (t.nsrc >= 1 && !t.link1) return src_of(t, 0);
    return '0;
  endfunction

  function wh_core_pkg::iq_entry_t entry_of(tb_issue_insn x, bit pending);
    wh_core_pkg::iq_entry_t e;
    e = '0;
    e.head = x.uop();
    e.src[0] = src_of(x, 0);
    e.src[1] = src_of(x, 1);
    e.dst_tag = wh_core_pkg::preg_t'(x.wake_tag);
    e.dst_valid = x.dst_valid;
    e.dst_fp = x.wake_fp;
    e.at_head_only = (x.kind == K_CSR) || (x.kind == K_AMO);
    e.port = wh_core_pkg::port_e'(x.port_of());
    if ((x.kind == K_ALU) && tb_rng_chance(rng, 50)) e.port = wh_core_pkg::PORT_ALU1;
    if ((x.chain != 0) && (x.kind == K_ALU))
      e.port = wh_core_pkg::port_e'(x.chain_pos / (x.pair_head ? 2 : 1) % 2);
    // FMA work on either FP port (directed chains alternate; the P6 mix phase keeps it on P6)
    if ((x.kind == K_FMA) && tb_rng_chance(rng, 50)) e.port = wh_core_pkg::PORT_FP1;
    if ((x.chain != 0) && (x.kind == K_FMA) && (ph.directed != 7))
      e.port = wh_core_pkg::port_e'(TB_P6 + (x.chain_pos / (x.pair_head ? 2 : 1) % 2));
    if ((ph.directed == 13) && (x.kind == K_FMA)) e.port = wh_core_pkg::PORT_FP0;
    // R4 FMA (single or head): source 2 is its third operand
    if (x.is_r4()) e.src[2] = src_of(x, 2);
    if (x.pair_head && (x.partner != null)) begin
      tb_issue_insn t;
      t = x.partner;
      if (t.kind == K_BR) e.port = wh_core_pkg::PORT_ALU0;
      if (t.kind == K_STORE) e.port = wh_core_pkg::PORT_ALU1;
      e.pending = pending;
      e.is_pair = pending ? tb_rng_chance(rng, 50) : 1'b1;
      if (pending && !x.is_r4()) begin
        // Junk in the tail fields of a pending head: the IQ must ignore it
        e.src[2].valid = tb_rng_chance(rng, 50);
        e.src[2].tag = wh_core_pkg::preg_t'(tb_rng_range(rng, 0, fpregs - 1));
        e.src[2].fp = e.src[2].tag[0];
      end else if (!pending) begin
        if (!x.is_r4()) e.src[2] = tail_src_of(t);
        e.tail = t.uop();
        e.tail_link.src1 = t.link1;
        e.tail_link.src2 = t.link2;
        e.tail_link.src3 = t.link3;
      end
      if ((x.kind == K_FMA) && !pending) n_fp_pairs_disp++;
      if ((x.kind == K_FMA) && pending) n_fp_pend_disp++;
    end
    if (x.is_r4()) n_r4_disp++;
    x.disp_port = int'(e.port);
    return e;
  endfunction

  function void ref_sources(tb_issue_insn x);
    for (int s = 0; s < x.nsrc; s++) begin
      if ((x.prod[s] != null) && !(x.pair_tail && (x.prod[s] == x.partner))) begin
        tag_refs[wkey(x.prod[s])]++;
      end
    end
  endfunction

  function void put_in_rob(tb_issue_insn x);
    x.rob_idx = rob_alloc;
    rob_alloc = (rob_alloc + 1) % rob_n;
    x.dispatched = 1;
    x.disp_cycle = cyc;
    by_rob[x.rob_idx] = x;
    rob.push_back(x);
  endfunction

  // Slots a group of program instructions takes (a tail whose head is in the group or was
  // dispatched pending takes none)
  function int unsigned slots_of(tb_issue_insn g[$], tb_issue_insn pend);
    int unsigned n;
    n = 0;
    foreach (g[i]) begin
      if (g[i].pair_tail && ((g[i].partner == pend) || (g[i].partner.dispatched) || in_group(
              g, g[i].partner
          )))
        continue;
      n++;
    end
    return n;
  endfunction

  static function bit in_group(tb_issue_insn g[$], tb_issue_insn x);
    foreach (g[i]) if (g[i] == x) return 1;
    return 0;
  endfunction

  function void dispatch(ref tb_in_t in, input int unsigned free_count);
    tb_issue_insn g[$];
    tb_issue_insn g2[$];
    int unsigned n;
    bit ok;
    bit pending;
    bit release_h;
    tb_issue_insn ph_head;
    // Tail group of a pending pair: dispatched now, whatever else happens
    if (pend_head != null) begin
      int unsigned i;
      i = 0;
      foreach (pend_group[k]) begin
        void'(prog.pop_front());
        put_in_rob(pend_group[k]);
      end
      foreach (pend_group[k]) begin
        tb_issue_insn x;
        x = pend_group[k];
        if (x.pair_tail && (x.partner != pend_head)) continue;  // in its head's entry
        if (x.pair_tail && (x.partner == pend_head)) begin
          in.pend_tail_valid = 1;
          in.pend_tail.tail_src = tail_src_of(x);
          in.pend_tail.tail = x.uop();
          in.pend_tail.tail_link.src1 = x.link1;
          in.pend_tail.tail_link.src2 = x.link2;
          in.pend_tail.tail_link.src3 = x.link3;
        end else begin
          in.disp_valid[i] = 1;
          in.disp_entry[i] = entry_of(x, 0);
          if (x.pair_head) n_pairs_disp++;
          i++;
        end
      end
      if (pend_is_release) in.pend_release = 1;
      pend_head = null;
      pend_group.delete();
      pend_is_release = 0;
      return;
    end
    if (!tb_rng_chance(rng, ph.pct_disp)) return;
    // Largest group that the counts cover, cut before a pair head whose tail cannot be
    // placed in this group or the next
    for (int unsigned gsz = (prog.size() < width) ? prog.size() : width; gsz > 0; gsz--) begin
      g.delete();
      g2.delete();
      for (int unsigned i = 0; i < gsz; i++) g.push_back(prog[i]);
      ok = 1;
      pending = 0;
      release_h = 0;
      ph_head = null;
      foreach (g[i]) begin
        if (g[i].pair_head && !in_group(g, g[i].partner)) begin
          // At most one pending head a group (crossing pairs can leave two heads open)
          if (pending) ok = 0;
          ph_head = g[i];
          pending = 1;
        end
        if (g[i].pair_tail && !in_group(g, g[i].partner)) ok = 0;
      end
      if (!ok) continue;
      if (!pending && ((g[gsz-1].kind == K_ALU) || (g[gsz-1].kind == K_FMA)) &&
          g[gsz-1].dst_valid && !g[gsz-1].pair_head &&
          !g[gsz-1].pair_tail && (g[gsz-1].partner == null) && (g[gsz-1].chain == 0) &&
          tb_rng_chance(
              rng, ph.pct_release
          )) begin
        release_h = 1;
        ph_head = g[gsz-1];
      end
      if (pending) begin
        // The tail's group: the next instructions up to the tail, then more without a new
        // pending head
        int unsigned j;
        bit tail_in;
        j = gsz;
        tail_in = 0;
        while ((j < prog.size()) && (g2.size() < width)) begin
          if (prog[j].pair_head && !tail_in) begin
            ok = 0;
            break;
          end
          if (prog[j].pair_head) begin
            // Keep the head only with its tail inside this group
            int unsigned k;
            bit fits;
            fits = 0;
            for (k = j + 1; (k < prog.size()) && (g2.size() + (k - j) < width); k++) begin
              if (prog[k] == prog[j].partner) fits = 1;
            end
            if (!fits) break;
          end
          g2.push_back(prog[j]);
          if (prog[j] == ph_head.partner) tail_in = 1;
          j++;
        end
        if (!tail_in) ok = 0;
        if (!ok) continue;
      end
      n = slots_of(g, null) + (pending ? slots_of(g2, ph_head) : 0);
      if (n > free_count) continue;
      if (rob.size() + g.size() + g2.size() > rob_n) continue;
      break;
    end
    if (!ok || (g.size() == 0)) return;
    if (slots_of(g, null) + (pending ? slots_of(g2, ph_head) : 0) > free_count) return;
    if (rob.size() + g.size() + g2.size() > rob_n) return;
    // Write the group
    begin
      int unsigned i;
      i = 0;
      // ROB indices first: a pair's entry carries its tail's index
      foreach (g[k]) begin
        void'(prog.pop_front());
        put_in_rob(g[k]);
      end
      foreach (g[k]) begin
        tb_issue_insn x;
        x = g[k];
        if (x.pair_tail) continue;
        in.disp_valid[i] = 1;
        in.disp_entry[i] = entry_of(x, (x == ph_head) && (pending || release_h));
        if (x == ph_head && release_h) begin
          in.disp_entry[i].pending = 1;
          in.disp_entry[i].is_pair = tb_rng_chance(rng, 50);
          // A released R4 FMA keeps its third operand in source 2
          if (!x.is_r4()) in.disp_entry[i].src[2].valid = 0;
          in.disp_entry[i].port = wh_core_pkg::port_e'(tb_rng_range(rng, 0, 1) +
                                                       ((x.kind == K_FMA) ? TB_P6 : 0));
          x.disp_port = int'(in.disp_entry[i].port);
          n_rel_disp++;
        end
        if (x.pair_head && !(pending && x == ph_head)) n_pairs_disp++;
        if (pending && x == ph_head) n_pend_disp++;
        i++;
      end
    end
    if (pending) begin
      pend_head = ph_head;
      pend_group = g2;
      pend_is_release = 0;
    end else if (release_h) begin
      pend_head = ph_head;
      pend_group.delete();
      pend_is_release = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs of a cycle
  // ---------------------------------------------------------------------------
  function int unsigned oldest_index(tb_issue_insn x);
    foreach (rob[i]) if (rob[i] == x) return i;
    return rob.size();
  endfunction

  function bit kill_hits(wh_core_pkg::br_mask_t m, tb_in_t in);
    return in.kill.valid && m[in.kill.br_tag];
  endfunction

  function void begin_cycle(tb_out_t d, ref tb_in_t in);
    tb_issue_insn mis;
    in = '{default: '0};
    in.flush = flush_next;
    if (kill_next) begin
      in.kill.valid = 1;
      in.kill.br_tag = wh_core_pkg::br_tag_t'(kill_branch.br_tag);
      in.kill.rob_idx = wh_core_pkg::rob_idx_t'(kill_branch.rob_idx);
    end
    in.load_spec_en = ph.load_spec_en;
    mis = null;
    // Branch resolutions in EX
    foreach (rob[i]) begin
      tb_issue_insn b;
      int slot;
      b = rob[i];
      if (b.br_res_cycle != cyc) continue;
      if (in.flush || kill_hits(b.mask, in)) continue;
      slot = b.res_slot;
      if (in.resolve[slot].valid) fail("two branch resolutions on one path in a cycle");
      in.resolve[slot].valid = 1;
      in.resolve[slot].br_tag = wh_core_pkg::br_tag_t'(b.br_tag);
      in.resolve[slot].rob_idx = wh_core_pkg::rob_idx_t'(b.rob_idx);
      in.resolve[slot].mispredict = b.mispredict;
      in.resolve[slot].cfi_type = wh_core_pkg::CFI_BRANCH;
      if (b.mispredict && ((mis == null) || (b.seq < mis.seq))) mis = b;
    end
    if (in.resolve[0].valid && in.resolve[1].valid) fail("P2 and a branch tail resolve together");
    // Load resolution in S+5
    foreach (rob[i]) begin
      tb_issue_insn l;
      l = rob[i];
      if (l.ldres_cycle != cyc) continue;
      if (in.flush || kill_hits(l.mask, in)) continue;
      if (in.ld_resolve.valid) fail("two load resolutions in a cycle");
      in.ld_resolve.valid = 1;
      in.ld_resolve.slot = l.ld_slot;
      in.ld_resolve.replay = l.ld_replay;
      in.ld_resolve.cause = l.ld_replay ? l.cause : wh_core_pkg::REPLAY_NONE;
      if (l.ld_replay) begin
        n_ld_replays++;
        if (!l.io) begin
          l.lsu_due = cyc + 1 + int'(l.ld_replay_delay);
          lsu_q.push_back(l);
        end
      end else begin
        l.avail = cyc;
        l.complete_cycle = cyc;
        l.resolved_load = 1;
      end
    end
    // I/O loads and AMOs are performed at the ROB head
    if ((rob.size() > 0) && rob[0].io && rob[0].executed && !rob[0].resolved_load &&
        !rob[0].io_at_head_seen && (rob[0].ldres_cycle < cyc)) begin
      rob[0].io_at_head_seen = 1;
      rob[0].lsu_due = cyc + 3;
      lsu_q.push_back(rob[0]);
      n_io++;
    end
    // One LSU wakeup a cycle, oldest due first
    begin
      int sel;
      sel = -1;
      foreach (lsu_q[i]) begin
        if (lsu_q[i].killed || (lsu_q[i].lsu_due > cyc)) continue;
        if (in.flush || kill_hits(lsu_q[i].mask, in)) continue;
        if ((sel < 0) || (lsu_q[i].lsu_due < lsu_q[sel].lsu_due)) sel = i;
      end
      if (sel >= 0) begin
        tb_issue_insn l;
        l = lsu_q[sel];
        lsu_q.delete(sel);
        l.lsu_cycle = cyc;
        l.resolved_load = 1;
        l.avail = cyc + 2;
        l.complete_cycle = cyc + 1;
        if (l.dst_valid) begin
          in.lsu_wakeup.valid = 1;
          in.lsu_wakeup.fp = l.wake_fp;
          in.lsu_wakeup.tag = wh_core_pkg::preg_t'(l.wake_tag);
        end
      end
    end
    // Divider
    if ((div_insn != null) && (div_done == cyc) && !in.flush && !kill_hits(div_insn.mask, in)) begin
      div_insn.avail = cyc + 2;
      div_insn.complete_cycle = cyc + 1;
      if (div_insn.dst_valid) begin
        in.div_wakeup.valid = 1;
        // div_wakeup is integer whatever its class bit says (scheduler chapter)
        in.div_wakeup.fp = cyc[0];
        in.div_wakeup.tag = wh_core_pkg::preg_t'(div_insn.wake_tag);
      end
      div_insn = null;
    end
    in.div_ready = !((cyc >= div_busy_from) && (cyc <= div_busy_until));
    // FP divider: fdiv_wakeup one cycle before the result register is valid, FP whatever
    // its class bit says
    if ((fdiv_insn != null) && (fdiv_done == cyc) && !in.flush && !kill_hits(
            fdiv_insn.mask, in
        )) begin
      fdiv_insn.avail = cyc + 2;
      fdiv_insn.complete_cycle = cyc + 1;
      in.fdiv_wakeup.valid = 1;
      in.fdiv_wakeup.fp = tb_rng_chance(rng, 50);
      in.fdiv_wakeup.tag = wh_core_pkg::preg_t'(fdiv_insn.wake_tag);
      fdiv_insn = null;
    end
    in.fdiv_ready = !((cyc >= fdiv_busy_from) && (cyc <= fdiv_busy_until));
    if (!in.fdiv_ready) n_fdiv_busy++;
    // Store-set holds (random phases): a load dispatched two cycles ago may be held for one
    // of four store numbers; a random store address write ends the holds on its number
    if (ph.directed == 0) begin
      int unsigned nh;
      nh = 0;
      foreach (rob[i]) begin
        if (!rob[i].is_load() || !rob[i].dispatched || (rob[i].disp_cycle != cyc - 2)) begin
          continue;
        end
        if ((nh < width) && tb_rng_chance(rng, 30)) begin
          in.stset_hold[nh].valid = 1;
          in.stset_hold[nh].rob_idx = wh_core_pkg::rob_idx_t'(rob[i].rob_idx);
          in.stset_hold[nh].sq_idx = wh_core_pkg::sq_idx_t'(tb_rng_range(rng, 0, 3));
          nh++;
          n_holds++;
        end
      end
      if (tb_rng_chance(rng, 30)) begin
        in.st_addr.valid = 1;
        in.st_addr.sq_idx = wh_core_pkg::sq_idx_t'(tb_rng_range(rng, 0, 3));
      end
    end
    // ROB head
    if (rob.size() > 0) begin
      in.head_valid = 1;
      in.head = wh_core_pkg::rob_ptr_t'(rob[0].rob_idx);
    end
    // Dispatch (also in a kill or flush cycle: the IQ drops what they remove)
    if (!in.flush || tb_rng_chance(rng, 30)) begin
      if (!kill_next || tb_rng_chance(rng, 50) || (pend_head != null)) begin
        dispatch(in, d.free_count);
      end
    end
    if (mis != null) begin
      kill_next_d = 1;
      kill_branch_d = mis;
    end else begin
      kill_next_d = 0;
      kill_branch_d = null;
    end
  endfunction

  bit kill_next_d;
  tb_issue_insn kill_branch_d;

  // ---------------------------------------------------------------------------
  // RF stage: what executes, scoreboard checks
  // ---------------------------------------------------------------------------
  function void check_src(tb_issue_insn x, int s, int ex);
    tb_issue_insn p;
    p = x.prod[s];
    if (p == null) return;
    if (p.killed) begin
      fail($sformatf("seq %0d reads a killed producer seq %0d", x.seq, p.seq));
    end else if ((p.avail < 0) || (p.avail > ex)) begin
      fail($sformatf(
           {
             "seq %0d (rob %0d, %s%s) executes in %0d before its source seq %0d ",
             "(rob %0d, %s, executed %0b, rf %0d) is available (%0d)"
           },
           x.seq,
           x.rob_idx,
           x.kind.name(),
           x.pair_tail ? " tail" : "",
           ex,
           p.seq,
           p.rob_idx,
           p.kind.name(),
           p.executed,
           p.rf_cycle,
           p.avail
           ));
    end
  endfunction

  // Executes x from the RF stage of cycle rf; mode 0: on its own, 1: an integer pair's tail
  // (the lane's next cycle), 2: an FP pair's tail (its own operands read at the head's
  // issue into the unit, EX in the head's result cycle)
  function void execute(tb_issue_insn x, int rf, int mode);
    int ex;
    bit as_tail;
    as_tail = mode != 0;
    ex = (mode == 1) ? rf + 2 : (mode == 2) ? rf + 1 + int'(fma_lat) : rf + 1;
    if (x.executed) fail($sformatf("seq %0d (rob %0d) executes twice", x.seq, x.rob_idx));
    if (x.retired || x.killed) fail($sformatf("issue of a retired or killed seq %0d", x.seq));
    for (int s = 0; s < x.nsrc; s++) begin
      tb_issue_insn p;
      p = x.prod[s];
      if (as_tail && (p == x.partner)) continue;  // forwarded in the lane or the FMA pipe
      check_src(x, s, (mode == 2) ? rf + 1 : ex);
      if (p == null) continue;
      if (x.src_fp(s) && ((p.kind == K_FMVFX) || (p.kind == K_FCVTFX))) n_i2f++;
      if (!x.src_fp(s) && ((p.kind == K_FCMP) || (p.kind == K_FMVXF) || (p.kind == K_FCVTXF)))
        n_f2i++;
      if (x.src_fp(s) && (p.kind == K_FLOAD)) n_fp_load_use++;
    end
    x.executed = 1;
    x.rf_cycle = (mode == 1) ? rf + 1 : rf;
    n_exec++;
    if (x.is_fp()) n_fp_kind[x.kind]++;
    if (x.is_fp() && !x.is_load() && !x.is_store()) n_fp_exec++;
    if (x.chain != 0) begin
      chain_rf.push_back(rf);
      chain_ex.push_back(ex);
    end
    case (x.kind)
      K_ALU, K_JAL: begin
        x.avail = ex + 1;
        x.complete_cycle = ex + 1;
      end
      K_BR: begin
        x.br_res_cycle = ex;
        x.res_slot = as_tail ? 1 : 0;
        x.complete_cycle = ex + 1;
      end
      K_MUL: begin
        x.avail = ex + int'(mul_lat);
        x.complete_cycle = ex + int'(mul_lat);
      end
      K_DIV: begin
        if (div_insn != null) fail("divide issued while the divider holds one");
        div_insn = x;
        div_done = ex + int'(x.div_lat);
        div_busy_from = ex + 1;
        div_busy_until = div_done;
        n_divs++;
      end
      K_FMA: begin
        x.avail = ex + int'(fma_lat);
        x.complete_cycle = ex + int'(fma_lat);
      end
      K_FSGN, K_FCMP, K_FMVXF, K_FCVTXF, K_FCVTFF, K_FMVFX, K_FCVTFX: begin
        x.avail = ex + 2;
        x.complete_cycle = ex + 2;
      end
      K_FDIV: begin
        if (fdiv_insn != null) fail("FDIV issued while the FP divider holds one");
        fdiv_insn = x;
        fdiv_done = ex + int'(x.div_lat);
        fdiv_busy_from = ex + 1;
        fdiv_busy_until = fdiv_done;
        n_fdivs++;
      end
      K_LOAD, K_FLOAD: begin
        if (ph.load_spec_en) begin
          // The hit's data is in R_LOAD in S+5, the cycle of the resolution (sent from a
          // register), for a consumer in EX then; the consumer's RF stage precedes it.
          x.ldres_cycle = rf + 4;
          if (!x.ld_replay) x.avail = rf + 4;
        end else if (!x.io) begin
          x.lsu_due = rf + 3;
          lsu_q.push_back(x);
        end
      end
      K_STORE, K_FSTORE: x.complete_cycle = ex + 2;
      K_CSR: begin
        x.avail = ex + 2;
        x.complete_cycle = ex + 2;
      end
      K_AMO: begin
        x.lsu_due = rf + 3;
        lsu_q.push_back(x);
      end
      default: ;
    endcase
  endfunction

  function void observe(tb_out_t d, tb_in_t in);
    logic [TB_SLOTS-1:0] resolved;
    logic [TB_SLOTS-1:0] replayed;
    logic [TB_SLOTS-1:0] resolved_ex;
    logic [TB_SLOTS-1:0] replayed_ex;
    resolved = in.ld_resolve.valid ? TB_SLOTS'(1) << in.ld_resolve.slot : '0;
    replayed = in.ld_resolve.replay ? resolved : '0;
    // The resolutions of the next cycle, the EX cycle of this cycle's RF stage: the bench
    // decided them when the load executed. A replay then squashes the instruction in EX
    // (no result, no resolution, no completion), and a pair's tail with it.
    resolved_ex = '0;
    replayed_ex = '0;
    foreach (rob[i]) begin
      if (rob[i].is_load() && (rob[i].ldres_cycle == cyc + 1)) begin
        resolved_ex |= TB_SLOTS'(1) << rob[i].ld_slot;
        if (rob[i].ld_replay) replayed_ex |= TB_SLOTS'(1) << rob[i].ld_slot;
      end
    end
    for (int p = 0; p < TB_PORTS; p++) begin
      tb_issue_insn x;
      if (!d.valid[p]) continue;
      x = by_rob[d.uop[p].rob_idx];
      if (x == null) begin
        fail($sformatf("port %0d issues rob %0d, which holds no instruction", p, d.uop[p].rob_idx));
        continue;
      end
      if ((p < 2) && (lane_busy[p] == cyc)) begin
        fail($sformatf("lane %0d issues in the cycle its pair's tail needs", p));
      end
      if ((p < 2) && d.is_pair[p]) lane_busy[p] = cyc + 1;
      if (!port_ok(x, p)) begin
        fail($sformatf(
             "seq %0d (%s%s, dispatched to %0d) issued on port %0d",
             x.seq,
             x.kind.name(),
             x.pair_tail ? " split tail" : "",
             x.disp_port,
             p
             ));
      end
      if ((p >= TB_P6) && d.fp_is_pair[p-TB_P6] && !(x.pair_head && (x.kind == K_FMA))) begin
        fail($sformatf("seq %0d (%s) issued on port %0d as an FP pair", x.seq, x.kind.name(), p));
      end
      if ((d.ld_spec[p] & replayed) != '0) begin
        n_squash++;
        if (p >= TB_P6) n_fp_squash++;
        continue;
      end
      if (in.flush || kill_hits(d.uop[p].br_mask, in)) begin
        n_killed_rf++;
        if (p >= TB_P6) n_fp_kill++;
        continue;
      end
      // An instruction carries only slots that resolve in its RF or EX cycle
      if ((d.ld_spec[p] & ~resolved & ~resolved_ex) != '0) begin
        fail($sformatf(
             "port %0d: RF-stage set %b holds a slot not resolved in this or the next cycle",
             p,
             d.ld_spec[p]
             ));
      end
      if ((d.ld_spec[p] & replayed_ex) != '0) begin
        n_squash++;
        if (p >= TB_P6) n_fp_squash++;
        continue;
      end
      if (p == TB_P4) x.ld_slot = d.ld_slot;
      execute(x, cyc, 0);
      // Result register of the FP port: FMISC, FCVT and FMV in EX + 2, the FMA pipe in
      // EX + FMA_LATENCY, a pair's tail FMA_LATENCY later (F and D chapter, "Timing")
      if ((p >= TB_P6) && (x.kind != K_FDIV)) begin
        take_result(p, (x.kind == K_FMA) ? cyc + 1 + int'(fma_lat) : cyc + 3, x);
      end
      if ((p >= TB_P6) && d.fp_is_pair[p-TB_P6]) begin
        tb_issue_insn t;
        t = by_rob[d.fp_tail[p-TB_P6].rob_idx];
        if ((t == null) || (t != x.partner)) begin
          fail($sformatf(
               "port %0d FP pair tail rob %0d is not the head's tail", p, d.fp_tail[p-TB_P6].rob_idx
               ));
        end else if (!kill_hits(d.fp_tail[p-TB_P6].br_mask, in)) begin
          execute(t, cyc, 2);
          take_result(p, cyc + 1 + 2 * int'(fma_lat), t);
          n_fp_pair_exec++;
        end
      end
      if ((p < 2) && d.is_pair[p]) begin
        tb_issue_insn t;
        t = by_rob[d.tail[p].rob_idx];
        if ((t == null) || (t != x.partner)) begin
          fail($sformatf("lane %0d pair tail rob %0d is not the head's tail", p, d.tail[p].rob_idx
               ));
        end else if (!kill_hits(d.tail[p].br_mask, in)) begin
          execute(t, cyc, 1);
        end
      end
      if ((x.chain != 0) && ((x.kind == K_ALU) || (x.kind == K_FMA)) && (x.prod[0] != null) &&
          x.prod[0].is_load()) begin
        ld_use_dist.push_back(cyc - x.prod[0].rf_cycle);
      end

    end
    for (int p = 0; p < 2; p++) if (res_used[p].exists(cyc)) res_used[p].delete(cyc);
  endfunction

  int lane_busy[2];

  // The result register of FP port p in cycle c is taken by x; two executing operations in
  // one cycle are a result conflict
  function void take_result(int p, int c, tb_issue_insn x);
    if (res_used[p-TB_P6].exists(c)) begin
      fail($sformatf(
           "port %0d result register conflict in cycle %0d: seq %0d (%s) and seq %0d (%s)",
           p,
           c,
           res_used[p-TB_P6][c].seq,
           res_used[p-TB_P6][c].kind.name(),
           x.seq,
           x.kind.name()
           ));
    end
    res_used[p-TB_P6][c] = x;
  endfunction

  // The port an instruction may issue on: the F and D chapter's port table, an FMA and an
  // ALU instruction on the port given at dispatch; a split tail on its pair's lane or FP
  // port, P2 for a branch and P5 for a store
  function bit port_ok(tb_issue_insn x, int p);
    if (x.pair_tail) begin
      if (x.kind == K_BR) return p == TB_P2;
      if (x.kind == K_STORE) return p == TB_P5;
      return p == int'(x.partner.disp_port);
    end
    if (x.kind == K_ALU) return (p < 2) && (p == int'(x.disp_port));
    if (x.kind == K_FMA) return ((p == TB_P6) || (p == TB_P7)) && (p == int'(x.disp_port));
    return p == int'(x.port_of());
  endfunction

  // ---------------------------------------------------------------------------
  // End of a cycle: kill, flush, resolutions, retirement, generation
  // ---------------------------------------------------------------------------
  function void remove(tb_issue_insn x);
    x.killed = 1;
    if (x.dispatched) by_rob[x.rob_idx] = null;
    release_refs(x);
    if (x.has_ckpt && (ckpt_owner[x.br_tag] == x)) begin
      ckpt_owner[x.br_tag] = null;
      free_ckpt.push_back(x.br_tag);
    end
    if (x.dst_valid || x.pair_tail) try_free(wkey(x));
  endfunction

  function void drop_younger(longint unsigned seq_limit, bit all);
    tb_issue_insn keep[$];
    foreach (rob[i]) begin
      if (all || (rob[i].seq > seq_limit)) remove(rob[i]);
      else keep.push_back(rob[i]);
    end
    rob = keep;
    foreach (prog[i]) remove(prog[i]);
    prog.delete();
    begin
      tb_issue_insn w[$];
      foreach (window[i]) begin
        if (window[i].killed) begin
          tag_win[wkey(window[i])]--;
          try_free(wkey(window[i]));
        end else begin
          w.push_back(window[i]);
        end
      end
      window = w;
    end
    begin
      tb_issue_insn lq[$];
      foreach (lsu_q[i]) if (!lsu_q[i].killed) lq.push_back(lsu_q[i]);
      lsu_q = lq;
    end
    if ((div_insn != null) && div_insn.killed) begin
      div_insn = null;
      div_busy_until = cyc;
    end
    if ((fdiv_insn != null) && fdiv_insn.killed) begin
      fdiv_insn = null;
      fdiv_busy_until = cyc;
    end
    if ((pend_head != null) && pend_head.killed) begin
      pend_head = null;
      pend_group.delete();
    end
    // Tags whose owners died
    for (int unsigned t = 0; t < pregs + fpregs; t++) try_free(t);
  endfunction

  function void end_cycle(tb_in_t in);
    // Kill and flush
    if (in.flush) begin
      drop_younger(0, 1);
      rob_alloc = (rob_alloc + tb_rng_range(rng, 0, rob_n - 1)) % rob_n;
      flush_next = 0;
      n_flushes++;
      kill_next_d = 0;
    end else if (in.kill.valid) begin
      drop_younger(kill_branch.seq, 0);
      rob_alloc = (kill_branch.rob_idx + 1) % rob_n;
      n_kills++;
    end
    kill_next = kill_next_d;
    kill_branch = kill_branch_d;
    if (in.kill.valid && !in.flush) begin
      // The mispredicted branch's checkpoint is free after its kill
      remove_ckpt(in.kill.br_tag);
    end
    // Correct resolutions clear their bit everywhere
    for (int s = 0; s < 2; s++) begin
      if (in.resolve[s].valid && !in.resolve[s].mispredict && !in.flush) begin
        int unsigned c;
        c = in.resolve[s].br_tag;
        foreach (rob[i]) rob[i].mask[c] = 1'b0;
        foreach (prog[i]) prog[i].mask[c] = 1'b0;
        remove_ckpt(c);
      end
    end
    // Retirement
    if (!flush_next && !in.flush) begin
      for (int unsigned n = 0; (n < width) && (rob.size() > 0); n++) begin
        tb_issue_insn h;
        h = rob[0];
        if ((h.complete_cycle < 0) || (h.complete_cycle > cyc)) break;
        if (h.pair_tail && !h.partner.retired) break;
        if ((ph.flush_per_mille != 0) && (tb_rng_range(rng, 0, 999) < ph.flush_per_mille)) begin
          flush_next = 1;
          break;
        end
        h.retired = 1;
        n_retired++;
        void'(rob.pop_front());
        by_rob[h.rob_idx] = null;
        release_refs(h);
        if (h.dst_valid || h.pair_tail) try_free(wkey(h));
      end
    end
    // Generation
    if (!in.flush && !kill_next && (ph.directed != 0)) begin
      while ((gen_left > 0) && (prog.size() < 3 * width + 4)) begin
        if (!gen_directed_step()) break;
      end
    end else if (!in.flush && !kill_next) begin
      while ((gen_left > 0) && (prog.size() < 3 * width + 4)) begin
        int unsigned n_before;
        n_before = prog.size();
        gen_step();
        if (prog.size() == n_before) break;
        gen_left = (gen_left > prog.size() - n_before) ? gen_left - (prog.size() - n_before) : 0;
      end
    end
    cyc++;
  endfunction

  function void remove_ckpt(int unsigned c);
    if (ckpt_owner[c] != null) begin
      ckpt_owner[c] = null;
      free_ckpt.push_back(c);
    end
  endfunction

  // Every instruction that was dispatched and not removed has retired
  function void final_check();
    if (rob.size() != 0) fail($sformatf("%0d instructions never retired", rob.size()));
  endfunction
endclass
