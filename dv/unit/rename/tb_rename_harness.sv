// tb_rename_harness: one wh_rename with the bench's stand-ins for decode, the ROB, the
// scheduler, the LSU, execute (branch resolution) and the CSR unit, and the checks.
//
// Each cycle: at the falling edge the bench drives decode (a group held until taken),
// retirement, branch resolutions, kills and flushes, and the published tails and free
// counts from its queue models; 0.3 ns later it samples the unit and checks, then updates
// its models. The checks come from the rename chapter: every dispatched instruction in
// program order with its physical sources equal to the registers of its producers (the
// youngest older writer, or the committed one), its stale register, branch mask, ROB, LQ
// and SQ indices; a destination never in use; ready bits exactly when the producer retired
// before the group left RN2, otherwise the producer's wake tag (the MOP tag for an
// instruction of a pair); the pairs exactly those the formation rules choose (written from
// the chapter in tb_rename_rules, with the pending tail checked across the two groups);
// the pending-pair protocol; port alternation; the performance events. Registers are
// modelled as (class, number) keys (tb_rename_rules): integer and FP destinations come
// from their own free lists, FP sources carry their class bit, an R4 FMA's rs3 is IQ
// source field 2, FP pairs follow the integration chapter's source-field rule, FMA
// entries alternate between P6 and P7 and the other FP operations have fixed ports. The
// bench reads
// two strobes of the unit (the RN2 advance) to know which group is in RN2 in a cycle, and
// the free-list count, checkpoint state and map after a drain.
module tb_rename_harness #(
  parameter int unsigned CONFIG = 0,
  parameter int unsigned SEED = 1,
  parameter int unsigned RANDOM_CYCLES = 20000
) (
  input logic clk,
  output logic done,
  output int unsigned errors
);

  timeunit 1ns; timeprecision 1ps;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_rename_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NP = CFG.phys_regs;
  localparam int unsigned NPF = CFG.fp_phys_regs;
  localparam int unsigned NC = CFG.br_checkpoints;
  localparam int unsigned ROB_N = CFG.rob_entries;
  localparam int unsigned IQ_N = CFG.iq_entries;
  localparam int unsigned LQ_N = CFG.lq_entries;
  localparam int unsigned SQ_N = CFG.sq_entries;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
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

  // FTQ stand-in: the block start address of FTQ entry i is a fixed function of i (16-byte
  // aligned, with varied bits up to 20); the LSQ entries carry PC bits 20:1 of each load and
  // store, the block's bits above the parcel offset and the offset itself.
  function automatic vaddr_t block_pc_of(ftq_idx_t i);
    return vaddr_t'(64'h8000_0000 + 64'(i) * 64'h0001_2340);
  endfunction

  always_comb begin : p_ftq
    for (int i = 0; i < int'(W); i++) begin
      ftq_if.rd_block_pc[i] = block_pc_of(ftq_if.rd_idx[i]);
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
  // Bench state
  // ---------------------------------------------------------------------------
  int unsigned cyc;
  tb_rename_stream stream;
  dec_uop_t dec_grp[$];
  // Rename's input skid buffer (rename chapter, "Stage control"): a group accepted from
  // decode while RN1 cannot take it
  dec_uop_t skid_grp[$];
  int unsigned grp_id;
  tb_rename_group rn2_grp;
  tb_rename_group ds_grp;
  rob_rec_t rob[$];
  rob_ptr_t rob_tail;
  cm_rec_t cmap[64];              // by register key: x0..x31 at 0..31, f0..f31 at 32..63
  bit inuse[NP];
  bit finuse[NPF];
  int unsigned iq_held[$];    // head sequence number of each held IQ entry
  int unsigned lq_head;
  int unsigned lq_occ;
  int unsigned sq_head;
  int unsigned sq_occ;
  int unsigned sq_committed;
  bit alu_next;
  bit fp_next;
  bit group_en;
  preg_t stale_of[int unsigned];  // previous mapping of each dispatched destination
  int unsigned last_latency;      // decode-to-dispatch cycles of the last dispatched group

  // Per-cycle decisions
  bit kill_now;
  br_tag_t kill_tag_now;
  int kill_seq_now;
  bit kill_next;
  int kill_seq_next;
  bit flush_now;
  bit flush_next;
  int n_commit;
  int res_seq[2];
  bit res_mis[2];
  br_mask_t resolving;

  // Knobs
  int unsigned dec_rate;
  int unsigned full_rate;
  int unsigned commit_rate;
  int unsigned issue_rate;
  int unsigned resolve_rate;
  int unsigned mispredict_rate;
  int unsigned flush_rate;
  int unsigned done_max;
  bit stop_decode;
  bit no_commit;
  bit no_resolve;
  bit no_recovery;
  bit commit_all;

  // Expected performance events of the previous cycle
  int unsigned exp_pairs;
  int unsigned exp_rejected;
  int unsigned exp_fp_pairs;
  int unsigned nx_pairs;
  int unsigned nx_rejected;
  int unsigned nx_fp_pairs;

  // Statistics
  int unsigned st_dispatched;
  int unsigned st_pairs;
  int unsigned st_pending;
  int unsigned st_released;
  int unsigned st_kills;
  int unsigned st_flushes;
  int unsigned st_ready_src;
  int unsigned st_mop_tag_src;
  int unsigned st_fp_dispatched;
  int unsigned st_fp_pairs;
  int unsigned last_disp_cycle;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0s] cycle %0d: ERROR: %s", CFG_NAME(), cyc, msg);
  endfunction

  function automatic string CFG_NAME();
    return (CONFIG == 0) ? "vision-host" : "bringup-min";
  endfunction

  // ---------------------------------------------------------------------------
  // Index helpers
  // ---------------------------------------------------------------------------
  function automatic rob_ptr_t rob_add(rob_ptr_t p, int unsigned k);
    int unsigned idx;
    rob_ptr_t r;
    idx = int'(p[ROB_IDX_BITS-1:0]) + k;
    r = p;
    if (idx >= ROB_N) begin
      idx -= ROB_N;
      r[ROB_IDX_BITS] = ~p[ROB_IDX_BITS];
    end
    r[ROB_IDX_BITS-1:0] = ROB_IDX_BITS'(idx);
    return r;
  endfunction

  function automatic int unsigned rob_dist(rob_ptr_t from, rob_idx_t to);
    int unsigned a;
    int unsigned b;
    a = from[ROB_IDX_BITS-1:0];
    b = to;
    return (b >= a) ? (b - a) : (b + ROB_N - a);
  endfunction

  function automatic int unsigned lq_tail();
    return (lq_head + lq_occ) % LQ_N;
  endfunction

  function automatic int unsigned sq_tail();
    return (sq_head + sq_occ) % SQ_N;
  endfunction

  function automatic int rob_find(int unsigned seq);
    foreach (rob[i]) if (rob[i].seq == seq) return i;
    return -1;
  endfunction

  // Producer of register key a for the next instruction in program order
  function automatic void lookup(int a, output preg_t pdst, output preg_t wake, output bit retired,
                                 output int unsigned cycle, output bit at_reset);
    for (int i = rob.size() - 1; i >= 0; i--) begin
      if (rob[i].alloc && (tb_rename_rules::rd_key(rob[i].u) == a)) begin
        pdst = rob[i].pdst;
        wake = rob[i].wake;
        retired = 0;
        cycle = 0;
        at_reset = 0;
        return;
      end
    end
    pdst = cmap[a].pdst;
    wake = cmap[a].wake;
    retired = 1;
    cycle = cmap[a].cycle;
    at_reset = cmap[a].at_reset;
  endfunction

  // ---------------------------------------------------------------------------
  // Model reset
  // ---------------------------------------------------------------------------
  function automatic void model_reset();
    dec_grp.delete();
    skid_grp.delete();
    rn2_grp = null;
    ds_grp = null;
    rob.delete();
    rob_tail = '0;
    for (int a = 0; a < 64; a++) begin
      cmap[a].pdst = preg_t'(a % 32);
      cmap[a].wake = preg_t'(a % 32);
      cmap[a].cycle = 0;
      cmap[a].at_reset = 1;
    end
    for (int p = 0; p < int'(NP); p++) inuse[p] = (p >= 1) && (p < 32);
    for (int p = 0; p < int'(NPF); p++) finuse[p] = (p < 32);
    iq_held.delete();
    lq_head = 0;
    lq_occ = 0;
    sq_head = 0;
    sq_occ = 0;
    sq_committed = 0;
    alu_next = 0;
    fp_next = 0;
    kill_next = 0;
    flush_next = 0;
    exp_pairs = 0;
    exp_rejected = 0;
    exp_fp_pairs = 0;
    nx_pairs = 0;
    nx_rejected = 0;
    nx_fp_pairs = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive (falling edge)
  // ---------------------------------------------------------------------------
  task automatic drive();
    commit_slot_t [W-1:0] cs;
    logic [W-1:0] dec_valid;
    dec_uop_t [W-1:0] dec_uop;
    wh_isa_pkg::mwhctl_t mwhctl;
    br_resolve_t [1:0] rs;
    br_kill_t kl;
    // Kill and flush decided in the previous cycle
    kill_now = kill_next;
    kill_seq_now = kill_seq_next;
    kill_next = 0;
    flush_now = flush_next;
    flush_next = 0;
    kl = '0;
    if (kill_now) begin
      int k;
      k = rob_find(kill_seq_now);
      if (k < 0) begin
        fail("kill of a branch not in flight");
        kill_now = 0;
      end else begin
        kl.valid = 1;
        kl.br_tag = rob[k].tag;
        kl.rob_idx = rob[k].ptr[ROB_IDX_BITS-1:0];
        kill_tag_now = rob[k].tag;
      end
    end
    // Retirement: oldest complete instructions, never in a flush cycle, never past a
    // branch being killed
    cs = '0;
    n_commit = 0;
    if (!flush_now && !no_commit && ($urandom_range(99) < commit_rate)) begin
      int lim;
      lim = commit_all ? W : $urandom_range(W);
      for (int i = 0; (i < int'(rob.size())) && (n_commit < lim); i++) begin
        if (rob[i].done_cycle > cyc) break;
        if (rob[i].is_br && !rob[i].resolved) break;
        if (kill_now && (i > rob_find(kill_seq_now))) break;
        cs[n_commit].valid = 1;
        cs[n_commit].rob_idx = rob[i].ptr[ROB_IDX_BITS-1:0];
        cs[n_commit].rd = rob[i].u.rd;
        cs[n_commit].rd_valid = rob[i].alloc;
        cs[n_commit].rd_fp = rob[i].alloc && rob[i].u.rd_fp;
        cs[n_commit].pdst = rob[i].pdst;
        cs[n_commit].stale_pdst = '0;
        cs[n_commit].is_load = rob[i].is_load;
        cs[n_commit].is_store = rob[i].is_sq;
        n_commit++;
      end
    end
    // Stale registers come from the bench's own record of the previous mapping
    for (int s = 0; s < n_commit; s++) begin
      if (rob[s].alloc) cs[s].stale_pdst = stale_of[rob[s].seq];
    end
    // Branch resolutions: at most one a cycle, two at times in a kill cycle
    rs = '0;
    res_seq[0] = -1;
    res_seq[1] = -1;
    res_mis[0] = 0;
    res_mis[1] = 0;
    resolving = '0;
    if (!flush_now && !no_resolve) begin
      int nres;
      nres = kill_now ?
          (($urandom_range(3) == 0) ? 2 : 0) : (($urandom_range(99) < resolve_rate) ? 1 : 0);
      for (int j = 0; j < nres; j++) begin
        int cand[$];
        foreach (rob[i]) begin
          if (rob[i].is_br && !rob[i].resolved && !rob[i].mispredicting &&
              (rob[i].disp_cycle + 2 <= cyc) && (rob[i].seq != res_seq[0])) begin
            cand.push_back(i);
          end
        end
        if (cand.size() != 0) begin
          int k;
          k = cand[$urandom_range(cand.size() - 1)];
          rs[j].valid = 1;
          rs[j].br_tag = rob[k].tag;
          rs[j].rob_idx = rob[k].ptr[ROB_IDX_BITS-1:0];
          res_seq[j] = rob[k].seq;
          if (!kill_now && !kill_next && !no_recovery && !flush_next && ($urandom_range(
                  999
              ) < mispredict_rate)) begin
            rs[j].mispredict = 1;
            res_mis[j] = 1;
          end else begin
            resolving[rob[k].tag] = 1'b1;
          end
        end
      end
    end
    // A flush after this cycle's retirement
    if (!no_recovery && !kill_now && !flush_now && ($urandom_range(9999) < flush_rate)) begin
      flush_next = 1;
    end
    // Decode: a new group when the previous one was taken
    if ((dec_grp.size() == 0) && !stop_decode && ($urandom_range(99) < dec_rate)) begin
      int n;
      n = ($urandom_range(99) < full_rate) ? W : $urandom_range(W, 1);
      for (int i = 0; i < n; i++) dec_grp.push_back(stream.pop());
    end
    dec_valid = '0;
    dec_uop = '0;
    foreach (dec_grp[i]) begin
      dec_valid[i] = 1'b1;
      dec_uop[i] = dec_grp[i];
    end
    dec_if.valid <= dec_valid;
    dec_if.uop <= dec_uop;
    cm_if.slot <= cs;
    br_if.resolve <= rs;
    br_if.kill <= kl;
    br_if.kill_resolve <= '0;
    fl_if.valid <= flush_now;
    rob_if.tail <= rob_tail;
    rob_if.free_count <= (ROB_IDX_BITS + 1)'(ROB_N - rob.size());
    iq_if.free_count <= (IQ_IDX_BITS + 1)'(IQ_N - iq_held.size());
    lsq_if.lq_tail <= lq_idx_t'(lq_tail());
    lsq_if.sq_tail <= sq_idx_t'(sq_tail());
    lsq_if.lq_free_count <= (LQ_IDX_BITS + 1)'(LQ_N - lq_occ);
    lsq_if.sq_free_count <= (SQ_IDX_BITS + 1)'(SQ_N - sq_occ);
    mwhctl = '0;
    mwhctl.mop_group_en = group_en;
    cs_if.mwhctl <= mwhctl;
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch check
  // ---------------------------------------------------------------------------
  function automatic iq_src_t exp_src(bit v, int a, int unsigned exit_cycle, output preg_t prs);
    iq_src_t s;
    preg_t pdst;
    preg_t wake;
    bit retired;
    bit at_reset;
    int unsigned cycle;
    s = '{valid: 1'b0, fp: 1'b0, tag: '0, ready: 1'b1};
    prs = '0;
    if (!v) return s;
    lookup(a, pdst, wake, retired, cycle, at_reset);
    prs = pdst;
    s.valid = 1;
    s.fp = (a >= 32);
    s.ready = retired && (at_reset || (cycle < exit_cycle));
    s.tag = s.ready ? pdst : wake;
    return s;
  endfunction

  function automatic void check_exe(
      string what, exe_uop_t e, dec_uop_t u, rob_ptr_t ptr, preg_t prs1, preg_t prs2, preg_t prs3,
      bit alloc, preg_t pdst, br_mask_t mask, br_tag_t tag, int unsigned lqi, int unsigned sqi);
    bit r1v;
    bit r2v;
    r1v = tb_rename_rules::src_v(u, 0);
    r2v = tb_rename_rules::src_v(u, 1);
    if ((e.prs1_fp != (r1v && u.rs1_fp)) || (e.prs2_fp != (r2v && u.rs2_fp)) ||
        (e.pdst_fp != (alloc && u.rd_fp)) || (e.prs3_valid != u.rs3_valid) ||
        (u.rs3_valid && (e.prs3 != prs3)) || (e.fp_fmt != u.fp_fmt) || (e.fp_rm != u.fp_rm)) begin
      fail($sformatf(
           "%s seq %0d: FP fields (classes %0b%0b%0b, prs3 %0d/%0b, expected %0d/%0b)",
           what,
           u.insn,
           e.prs1_fp,
           e.prs2_fp,
           e.pdst_fp,
           e.prs3,
           e.prs3_valid,
           prs3,
           u.rs3_valid
           ));
    end
    if ((e.fu != u.fu) || (e.op != u.op) || (e.op32 != u.op32) || (e.mem_size != u.mem_size) ||
        (e.mem_unsigned != u.mem_unsigned) || (e.src1_sel != u.src1_sel) ||
        (e.src2_sel != u.src2_sel) || (e.imm != u.imm) || (e.csr_imm != u.csr_imm) ||
        (e.rs1 != u.rs1) || (e.rs2 != u.rs2) || (e.ftq_idx != u.ftq_idx) ||
        (e.ftq_offset != u.ftq_offset) || (e.is_rvc != u.is_rvc) ||
        (e.pred_taken != u.pred_taken)) begin
      fail($sformatf("%s seq %0d: decoded fields differ", what, u.insn));
    end
    if ((e.prs1_valid != r1v) || (e.prs2_valid != r2v) || (e.prs1 != prs1) || (e.prs2 != prs2)) begin
      fail($sformatf(
           "%s seq %0d: sources %0d/%0d (%0b%0b), expected %0d/%0d (%0b%0b)",
           what,
           u.insn,
           e.prs1,
           e.prs2,
           e.prs1_valid,
           e.prs2_valid,
           prs1,
           prs2,
           r1v,
           r2v
           ));
    end
    if ((e.pdst_valid != alloc) || (e.pdst != pdst)) begin
      fail($sformatf(
           "%s seq %0d: pdst %0d/%0b, expected %0d/%0b",
           what,
           u.insn,
           e.pdst,
           e.pdst_valid,
           pdst,
           alloc
           ));
    end
    if (e.rob_idx != ptr[ROB_IDX_BITS-1:0]) begin
      fail($sformatf(
           "%s seq %0d: rob_idx %0d, expected %0d", what, u.insn, e.rob_idx, ptr[ROB_IDX_BITS-1:0]
           ));
    end
    if (e.br_mask != mask) begin
      fail($sformatf("%s seq %0d: br_mask %h, expected %h", what, u.insn, e.br_mask, mask));
    end
    if (e.br_tag != tag)
      fail($sformatf("%s seq %0d: br_tag %0d, expected %0d", what, u.insn, e.br_tag, tag));
    if ((32'(e.lq_idx) != lqi) || (32'(e.sq_idx) != sqi)) begin
      fail($sformatf(
           "%s seq %0d: lq/sq idx %0d/%0d, expected %0d/%0d",
           what,
           u.insn,
           e.lq_idx,
           e.sq_idx,
           lqi,
           sqi
           ));
    end
  endfunction

  function automatic void check_src(string what, int unsigned seq, iq_src_t got, iq_src_t exp);
    if ((got.valid != exp.valid) || (got.ready != exp.ready) || (got.fp != exp.fp) ||
        (exp.valid && (got.tag != exp.tag))) begin
      fail($sformatf(
           "%s seq %0d: source {v %0b, r %0b, tag %0d}, expected {v %0b, r %0b, tag %0d}",
           what,
           seq,
           got.valid,
           got.ready,
           got.tag,
           exp.valid,
           exp.ready,
           exp.tag
           ));
    end
    if (exp.valid && exp.ready) st_ready_src++;
  endfunction

  typedef struct {
    iq_src_t s1;
    iq_src_t s2;
    iq_src_t s3;
    preg_t prs1;
    preg_t prs2;
    preg_t prs3;
    rob_ptr_t ptr;
    br_mask_t mask;
    br_tag_t tag;
    int unsigned lqi;
    int unsigned sqi;
    preg_t pdst;
    bit alloc;
  } slot_exp_t;

  function automatic void check_dispatch(tb_rename_group g);
    int unsigned n;
    int iq_slot_of[W];           // IQ write index of each slot's entry, -1 none
    int pair_tail_of[W];         // tail slot of an in-group pair head, -1 none
    bit pend_obs;
    int pend_slot;
    bit completes;
    slot_exp_t ex[W];
    int exp_iq[$];
    int exp_lsq[$];
    int unsigned n_iq_w;
    int unsigned n_pairs;
    dec_uop_t hu;
    preg_t head_pdst_prev;
    int unsigned lq_t0;
    int unsigned sq_t0;
    n = 0;
    for (int i = 0; i < int'(W); i++) if (rob_if.valid[i]) n++;
    if (n != g.n()) begin
      fail($sformatf("group %0d: %0d ROB writes, expected %0d", g.id, n, g.n()));
      return;
    end
    completes = (g.claim_pos >= 0) && g.prev.pend_written;
    if (iq_if.pend_tail_valid != completes) begin
      fail($sformatf(
           "group %0d: pend_tail_valid %0b, expected %0b", g.id, iq_if.pend_tail_valid, completes));
    end
    head_pdst_prev = '0;
    if (completes) head_pdst_prev = g.prev.head_pdst;
    // IQ entries: which slot each belongs to
    for (int i = 0; i < int'(W); i++) begin
      iq_slot_of[i] = -1;
      pair_tail_of[i] = -1;
    end
    pend_obs = 0;
    pend_slot = -1;
    n_iq_w = 0;
    n_pairs = 0;
    for (int k = 0; k < int'(W); k++) begin
      if (iq_if.valid[k]) begin
        int s;
        n_iq_w++;
        s = rob_dist(rob_tail, iq_if.entry[k].head.rob_idx);
        if (s >= int'(n)) begin
          fail($sformatf("group %0d: IQ entry %0d outside the group", g.id, k));
          continue;
        end
        iq_slot_of[s] = k;
        if (iq_if.entry[k].is_pair) begin
          int t;
          t = rob_dist(rob_tail, iq_if.entry[k].tail.rob_idx);
          pair_tail_of[s] = t;
          n_pairs++;
        end
        if (iq_if.entry[k].pending) begin
          pend_obs = 1;
          pend_slot = s;
        end
      end
    end
    // Expected IQ entries and pairs
    for (int i = 0; i < int'(n); i++) begin
      bit needs;
      needs = !tb_rename_rules::rob_only(g.u[i]) && (g.role[i] != tb_rename_group::ROLE_TAIL) &&
          !((g.role[i] == tb_rename_group::ROLE_PTAIL) && completes);
      if (needs) exp_iq.push_back(i);
      if ((g.role[i] == tb_rename_group::ROLE_HEAD) != (pair_tail_of[i] >= 0)) begin
        fail($sformatf(
             "group %0d slot %0d seq %0d: pair %0b, formation rules say %0b",
             g.id,
             i,
             g.u[i].insn,
             pair_tail_of[i] >= 0,
             g.role[i] == tb_rename_group::ROLE_HEAD
             ));
      end else if ((pair_tail_of[i] >= 0) && (pair_tail_of[i] != g.partner[i])) begin
        fail($sformatf(
             "group %0d slot %0d: pair tail slot %0d, expected %0d",
             g.id,
             i,
             pair_tail_of[i],
             g.partner[i]
             ));
      end
    end
    if (exp_iq.size() != n_iq_w) begin
      fail($sformatf("group %0d: %0d IQ writes, expected %0d", g.id, n_iq_w, exp_iq.size()));
      return;
    end
    foreach (exp_iq[k]) begin
      if (iq_slot_of[exp_iq[k]] != k) begin
        fail($sformatf("group %0d: IQ entry %0d is not slot %0d", g.id, k, exp_iq[k]));
        return;
      end
    end
    // Pending head
    if ((g.cand_slot >= 0) && g.cand_claimed) begin
      if (!pend_obs) begin
        if (iq_if.pend_tail_valid) begin
          g.released = 1;
          st_released++;
          // A release is right only when the tail group cannot go with this one
          if (u_dut.rn2_adv && (rn2_grp != null) && (rn2_grp.prev == g) &&
              (g.n() + rn2_grp.n() <= ROB_N - rob.size()) &&
              (g.n_iq() + rn2_grp.n_iq() <= IQ_N - iq_held.size()) &&
              (g.n_lq() + rn2_grp.n_lq() <= LQ_N - lq_occ) &&
              (g.n_sq() + rn2_grp.n_sq() <= SQ_N - sq_occ)) begin
            fail($sformatf("group %0d: pending candidate released although both groups fit", g.id));
          end
        end else begin
          fail($sformatf(
               "group %0d: candidate slot %0d claimed but not written pending", g.id, g.cand_slot));
        end
      end else if (pend_slot != g.cand_slot) begin
        fail($sformatf("group %0d: pending slot %0d, expected %0d", g.id, pend_slot, g.cand_slot));
      end
    end else if (pend_obs) begin
      fail($sformatf("group %0d: pending head in slot %0d without a claimed tail", g.id, pend_slot
           ));
    end
    g.pend_written = pend_obs;
    if (pend_obs) begin
      st_pending++;
      // The pending rule: this group and the tail's group fit together
      if ((rn2_grp == null) || (rn2_grp.prev != g) || !u_dut.rn2_adv) begin
        fail($sformatf("group %0d: pending head without its tail group leaving RN2", g.id));
      end else begin
        if ((g.n() + rn2_grp.n() > ROB_N - rob.size()) ||
            (g.n_iq() + rn2_grp.n_iq() > IQ_N - iq_held.size()) ||
            (g.n_lq() + rn2_grp.n_lq() > LQ_N - lq_occ) ||
            (g.n_sq() + rn2_grp.n_sq() > SQ_N - sq_occ)) begin
          fail($sformatf("group %0d: pending head written without room for both groups", g.id));
        end
      end
    end
    // Per slot, in program order
    lq_t0 = lq_tail();
    sq_t0 = sq_tail();
    for (int i = 0; i < int'(n); i++) begin
      rob_entry_t re;
      dec_uop_t u;
      rob_rec_t r;
      int unsigned nld;
      int unsigned nsq;
      preg_t stale;
      preg_t wk;
      bit rt;
      bit ar;
      int unsigned cy;
      bit pair_head;
      bit pair_tail;
      re = rob_if.entry[i];
      u = g.u[i];
      if (re.insn != u.insn) begin
        fail($sformatf(
             "group %0d slot %0d: ROB insn %0d, expected seq %0d", g.id, i, re.insn, u.insn));
        return;
      end
      nld = 0;
      nsq = 0;
      for (int m = 0; m < i; m++) begin
        if (!tb_rename_rules::rob_only(g.u[m]) && (g.u[m].fu == FU_LOAD)) nld++;
        if (!tb_rename_rules::rob_only(
                g.u[m]
            ) && ((g.u[m].fu == FU_STORE) || (g.u[m].fu == FU_AMO)))
          nsq++;
      end
      ex[i].ptr = rob_add(rob_tail, i);
      ex[i].lqi = (lq_t0 + nld) % LQ_N;
      ex[i].sqi = (sq_t0 + nsq) % SQ_N;
      ex[i].alloc = tb_rename_rules::alloc(u);
      ex[i].s1 = exp_src(tb_rename_rules::src_v(u, 0), tb_rename_rules::src_key(u, 0),
                         g.exit_cycle, ex[i].prs1);
      ex[i].s2 = exp_src(tb_rename_rules::src_v(u, 1), tb_rename_rules::src_key(u, 1),
                         g.exit_cycle, ex[i].prs2);
      ex[i].s3 = exp_src(tb_rename_rules::src_v(u, 2), tb_rename_rules::src_key(u, 2),
                         g.exit_cycle, ex[i].prs3);
      if (ex[i].s1.valid && !ex[i].s1.ready && (ex[i].s1.tag != ex[i].prs1)) st_mop_tag_src++;
      stale = '0;
      if (ex[i].alloc) lookup(tb_rename_rules::rd_key(u), stale, wk, rt, cy, ar);
      ex[i].mask = '0;
      foreach (rob[m]) if (rob[m].is_br && !rob[m].resolved) ex[i].mask[rob[m].tag] = 1'b1;
      ex[i].mask &= ~resolving;
      // ROB entry
      r.seq = u.insn;
      r.u = u;
      r.ptr = ex[i].ptr;
      r.alloc = ex[i].alloc;
      r.pdst = re.pdst;
      r.is_br = !tb_rename_rules::rob_only(u) && (u.fu == FU_BRU);
      r.tag = re.br_tag;
      r.resolved = 0;
      r.mispredicting = 0;
      r.is_load = !tb_rename_rules::rob_only(u) && (u.fu == FU_LOAD);
      r.is_sq = !tb_rename_rules::rob_only(u) && ((u.fu == FU_STORE) || (u.fu == FU_AMO));
      r.disp_cycle = cyc;
      r.done_cycle = cyc + 1 + $urandom_range(done_max);
      ex[i].pdst = ex[i].alloc ? re.pdst : '0;
      ex[i].tag = r.is_br ? re.br_tag : '0;
      pair_head = (g.role[i] == tb_rename_group::ROLE_HEAD) ||
          ((g.role[i] == tb_rename_group::ROLE_CAND) && pend_obs);
      pair_tail = (g.role[i] == tb_rename_group::ROLE_TAIL) ||
          ((g.role[i] == tb_rename_group::ROLE_PTAIL) && completes);
      if ((re.ftq_idx != u.ftq_idx) || (re.ftq_offset != u.ftq_offset) ||
          (re.is_rvc != u.is_rvc) || (re.fu != u.fu) || (re.op != u.op) || (re.rd != u.rd) ||
          (re.serialize != u.serialize) || (re.exc != u.exc) || (re.fp_dirty != u.fp_dirty) ||
          (re.rd_fp != (ex[i].alloc && u.rd_fp))) begin
        fail($sformatf("seq %0d: ROB decoded fields differ", u.insn));
      end
      if ((re.rd_valid != ex[i].alloc) || (re.complete != tb_rename_rules::rob_only(
              u
          )) || (re.is_branch != r.is_br) || (re.is_load != r.is_load) || (re.is_store != r.is_sq)
              || (32'(re.lq_idx) != ex[i].lqi) || (32'(re.sq_idx) != ex[i].sqi) ||
              (re.pair_head != pair_head) || (re.pair_tail != pair_tail)) begin
        fail($sformatf(
             "seq %0d: ROB control fields differ (rd_valid %0b/%0b complete %0b br %0b ld %0b st %0b lq %0d/%0d sq %0d/%0d pair %0b%0b/%0b%0b)",
             u.insn,
             re.rd_valid,
             ex[i].alloc,
             re.complete,
             re.is_branch,
             re.is_load,
             re.is_store,
             re.lq_idx,
             ex[i].lqi,
             re.sq_idx,
             ex[i].sqi,
             re.pair_head,
             re.pair_tail,
             pair_head,
             pair_tail
             ));
      end
      if (ex[i].alloc && u.rd_fp) begin
        if ((32'(re.pdst) >= NPF) || finuse[re.pdst]) begin
          fail($sformatf("seq %0d: FP destination %0d is in use or out of range", u.insn, re.pdst));
        end else begin
          finuse[re.pdst] = 1;
        end
        if (re.stale_pdst != stale) begin
          fail($sformatf(
               "seq %0d: stale FP register %0d, expected %0d", u.insn, re.stale_pdst, stale));
        end
        stale_of[u.insn] = stale;
        st_fp_dispatched++;
      end else if (ex[i].alloc) begin
        if ((re.pdst == '0) || (32'(re.pdst) >= NP) || inuse[re.pdst]) begin
          fail($sformatf("seq %0d: destination %0d is in use or out of range", u.insn, re.pdst));
        end
        inuse[re.pdst] = 1;
        if (re.stale_pdst != stale) begin
          fail($sformatf("seq %0d: stale register %0d, expected %0d", u.insn, re.stale_pdst, stale
               ));
        end
        stale_of[u.insn] = stale;
      end else if (re.pdst != '0) begin
        fail($sformatf("seq %0d: pdst %0d without a destination", u.insn, re.pdst));
      end
      if (r.is_br) begin
        foreach (rob[m]) begin
          if (rob[m].is_br && !rob[m].resolved && (rob[m].tag == re.br_tag)) begin
            fail($sformatf("seq %0d: checkpoint %0d already busy", u.insn, re.br_tag));
          end
        end
        if (32'(re.br_tag) >= NC) fail($sformatf("seq %0d: checkpoint out of range", u.insn));
      end else if (re.br_tag != '0) begin
        fail($sformatf("seq %0d: br_tag without a branch", u.insn));
      end
      // Wake tag of this instruction for its consumers
      r.wake = re.pdst;
      if (g.role[i] == tb_rename_group::ROLE_TAIL) r.wake = rob[rob.size()-(i-g.partner[i])].pdst;
      if ((g.role[i] == tb_rename_group::ROLE_PTAIL) && completes) r.wake = head_pdst_prev;
      rob.push_back(r);
      if (r.is_load) lq_occ++;
      if (r.is_sq) sq_occ++;
      st_dispatched++;
    end
    if (n_pairs + (completes ? 1 : 0) > 0) st_pairs += n_pairs + (completes ? 1 : 0);
    nx_pairs = n_pairs + (completes ? 1 : 0);
    nx_fp_pairs = 0;
    for (int i = 0; i < int'(n); i++) begin
      if ((pair_tail_of[i] >= 0) && g.u[i].rd_fp) nx_fp_pairs++;
    end
    if (completes) begin
      if (g.prev.u[g.prev.cand_slot].rd_fp) nx_fp_pairs++;
    end
    st_fp_pairs += nx_fp_pairs;
    if (g.released) nx_rejected++;
    // IQ entry contents
    foreach (exp_iq[k]) begin
      iq_entry_t e;
      int i;
      int unsigned cls;  // 0 ALT, 1 P0, 2 P1, 3 fixed
      port_e fixed;
      e = iq_if.entry[k];
      i = exp_iq[k];
      hu = g.u[i];
      check_exe("IQ head", e.head, hu, ex[i].ptr, ex[i].prs1, ex[i].prs2, ex[i].prs3, ex[i].alloc,
                ex[i].pdst, ex[i].mask, ex[i].tag, ex[i].lqi, ex[i].sqi);
      check_src("IQ src0", hu.insn, e.src[0], ex[i].s1);
      check_src("IQ src1", hu.insn, e.src[1], ex[i].s2);
      if ((e.dst_valid != ex[i].alloc) || (ex[i].alloc && (e.dst_tag != ex[i].pdst)) ||
          (e.dst_fp != (ex[i].alloc && hu.rd_fp))) begin
        fail($sformatf("seq %0d: IQ destination differs", hu.insn));
      end
      if (e.at_head_only != ((hu.fu == FU_CSR) || (hu.fu == FU_AMO))) begin
        fail($sformatf("seq %0d: at_head_only %0b", hu.insn, e.at_head_only));
      end
      cls = 3;
      fixed = PORT_ALU0;
      // FP: 4 alternating P6/P7 (FMA), 5 P6, 6 P7
      case (hu.fu)
        FU_BRU: fixed = PORT_BRU;
        FU_MUL, FU_DIV: fixed = PORT_MDU;
        FU_LOAD: fixed = PORT_LOAD;
        FU_STORE, FU_AMO: fixed = PORT_STORE;
        FU_CSR: cls = 1;
        FU_FMA: cls = 4;
        FU_FDIV: cls = 6;
        FU_FMISC: cls = (hu.op.fp == FP_MV_F_X) ? 6 : 5;
        FU_FCVT: cls = (hu.op.fp == FP_CVT_F_X) ? 6 : 5;
        default: cls = 0;
      endcase
      if (g.role[i] == tb_rename_group::ROLE_HEAD) begin
        int t;
        iq_src_t own;
        bit l1;
        bit l2;
        bit l3;
        int os;
        t = g.partner[i];
        check_exe("IQ tail", e.tail, g.u[t], ex[t].ptr, ex[t].prs1, ex[t].prs2, ex[t].prs3,
                  ex[t].alloc, ex[t].pdst, ex[t].mask, ex[t].tag, ex[t].lqi, ex[t].sqi);
        void'(tb_rename_rules::tail_cand3(hu, g.u[t], l1, l2, l3, os));
        own = (os == 1) ? ex[t].s1 : (os == 2) ? ex[t].s2 : (os == 3) ? ex[t].s3 : '{
            valid: 1'b0,
            fp: 1'b0,
            tag: '0,
            ready: 1'b1
        };
        // An R4 head keeps its rs3 in field 2
        if (hu.rs3_valid) own = ex[i].s3;
        check_src("IQ src2", g.u[t].insn, e.src[2], own);
        if ((e.tail_link.src1 != l1) || (e.tail_link.src2 != l2) || (e.tail_link.src3 != l3)) begin
          fail($sformatf("seq %0d: tail_link differs", g.u[t].insn));
        end
        cls = (hu.fu == FU_FMA) ? 4 : (g.u[t].fu == FU_BRU) ? 1 : (g.u[t].fu == FU_STORE) ? 2 : 0;
      end else begin
        iq_src_t exp2;
        exp2 = hu.rs3_valid ? ex[i].s3 : '{valid: 1'b0, fp: 1'b0, tag: '0, ready: 1'b1};
        check_src("IQ src2 (single)", hu.insn, e.src[2], exp2);
        if ((g.role[i] == tb_rename_group::ROLE_CAND) && pend_obs) begin
          dec_uop_t tu;
          tu = rn2_grp.u[g.cand_pos];
          cls = (hu.fu == FU_FMA) ? 4 : (tu.fu == FU_BRU) ? 1 : (tu.fu == FU_STORE) ? 2 : 0;
        end
      end
      // Port: ALT entries alternate from alu_next; P0/P1 bindings steer it; the FP ports
      // likewise with fp_next
      if (cls == 4) begin
        if (e.port != (fp_next ? PORT_FP1 : PORT_FP0)) begin
          fail($sformatf("seq %0d: port %0d, expected FP%0d", hu.insn, e.port, fp_next));
        end
        fp_next = ~fp_next;
      end else if (cls == 5) begin
        if (e.port != PORT_FP0) fail($sformatf("seq %0d: port %0d, expected P6", hu.insn, e.port));
        fp_next = 1;
      end else if (cls == 6) begin
        if (e.port != PORT_FP1) fail($sformatf("seq %0d: port %0d, expected P7", hu.insn, e.port));
        fp_next = 0;
      end else if (cls == 0) begin
        if (e.port != (alu_next ? PORT_ALU1 : PORT_ALU0)) begin
          fail($sformatf("seq %0d: port %0d, expected ALU%0d", hu.insn, e.port, alu_next));
        end
        alu_next = ~alu_next;
      end else if (cls == 1) begin
        if (e.port != PORT_ALU0) fail($sformatf("seq %0d: port %0d, expected P0", hu.insn, e.port));
        alu_next = 1;
      end else if (cls == 2) begin
        if (e.port != PORT_ALU1) fail($sformatf("seq %0d: port %0d, expected P1", hu.insn, e.port));
        alu_next = 0;
      end else if (e.port != fixed) begin
        fail($sformatf("seq %0d: port %0d, expected %0d", hu.insn, e.port, fixed));
      end
      iq_held.push_back(hu.insn);
    end
    // Pending completion
    if (completes) begin
      int p;
      bit l1;
      bit l2;
      bit l3;
      int os;
      iq_src_t own;
      dec_uop_t ph;
      p = g.claim_pos;
      ph = g.prev.u[g.prev.cand_slot];
      check_exe("pend tail", iq_if.pend_tail.tail, g.u[p], ex[p].ptr, ex[p].prs1, ex[p].prs2,
                ex[p].prs3, ex[p].alloc, ex[p].pdst, ex[p].mask, ex[p].tag, ex[p].lqi, ex[p].sqi);
      void'(tb_rename_rules::tail_cand3(ph, g.u[p], l1, l2, l3, os));
      own = (os == 1) ? ex[p].s1 : (os == 2) ? ex[p].s2 : (os == 3) ? ex[p].s3 : '{
          valid: 1'b0,
          fp: 1'b0,
          tag: '0,
          ready: 1'b1
      };
      // An R4 head's completion repeats the head's rs3 source (rename chapter, "Pending pairs")
      if (ph.rs3_valid) own = g.prev.head_s3;
      check_src("pend tail src", g.u[p].insn, iq_if.pend_tail.tail_src, own);
      if ((iq_if.pend_tail.tail_link.src1 != l1) || (iq_if.pend_tail.tail_link.src2 != l2) ||
          (iq_if.pend_tail.tail_link.src3 != l3)) begin
        fail($sformatf("seq %0d: pending tail_link differs", g.u[p].insn));
      end
    end
    // LSQ entries
    for (int i = 0; i < int'(n); i++) begin
      if (!tb_rename_rules::rob_only(
              g.u[i]
          ) && ((g.u[i].fu == FU_LOAD) || (g.u[i].fu == FU_STORE) || (g.u[i].fu == FU_AMO))) begin
        exp_lsq.push_back(i);
      end
    end
    for (int k = 0; k < int'(W); k++) begin
      if (lsq_if.valid[k] != (k < exp_lsq.size())) begin
        fail($sformatf("group %0d: LSQ slot %0d valid %0b", g.id, k, lsq_if.valid[k]));
      end else if (lsq_if.valid[k]) begin
        lsq_alloc_t le;
        int i;
        le = lsq_if.entry[k];
        i = exp_lsq[k];
        if ((le.is_load != (g.u[i].fu == FU_LOAD)) ||
            (le.is_store != ((g.u[i].fu == FU_STORE) || (g.u[i].fu == FU_AMO))) ||
            (le.is_amo != (g.u[i].fu == FU_AMO)) || (le.mem_op != g.u[i].op.mem) ||
            (le.fp != (((g.u[i].fu == FU_LOAD) && g.u[i].rd_fp) ||
                       ((g.u[i].fu == FU_STORE) && tb_rename_rules::src_v(
                g.u[i], 1
            ) && g.u[i].rs2_fp))) || (le.mem_size != g.u[i].mem_size) ||
                (le.mem_unsigned != g.u[i].mem_unsigned) ||
                (le.rob_idx != ex[i].ptr[ROB_IDX_BITS-1:0]) || (le.br_mask != ex[i].mask) ||
                (32'(le.lq_idx) != ex[i].lqi) || (32'(le.sq_idx) != ex[i].sqi) ||
                (le.ssp_pc != ssp_pc_t'((block_pc_of(
                g.u[i].ftq_idx
            ) + 64'(2 * int'(g.u[i].ftq_offset))) >> 1))) begin
          fail($sformatf("seq %0d: LSQ entry differs", g.u[i].insn));
        end
      end
    end
    // The candidate's head register, for the wake tag of its tail in the next group
    if (pend_obs) begin
      g.head_pdst = rob[rob.size()-n+g.cand_slot].pdst;
      g.head_s3 = ex[g.cand_slot].s3;
    end
    rob_tail = rob_add(rob_tail, n);
    last_disp_cycle = cyc;
    last_latency = cyc - g.xfer_cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample and update (0.3 ns after the falling edge)
  // ---------------------------------------------------------------------------
  function automatic void sample ();
    bit take;
    bit xfer;
    bit adv;
    tb_rename_group prev_rn2;
    tb_rename_group g;
    bit any_write;
    // Decode hands a group over when valid and ready; RN1 takes the buffered group first,
    // and decode's group directly when the buffer is empty and RN2 is free or advances.
    xfer = dec_if.valid[0] && dec_if.ready && !kill_now && !flush_now;
    adv = u_dut.rn2_adv;
    if (dec_if.ready != (skid_grp.size() == 0)) fail("decode ready is not 'skid buffer empty'");
    take = ((skid_grp.size() != 0) || xfer) && ((rn2_grp == null) || adv) && !kill_now &&
        !flush_now;
    any_write = (rob_if.valid != '0) || (iq_if.valid != '0) || (lsq_if.valid != '0) ||
        iq_if.pend_tail_valid;
    // Performance events of the previous cycle
    if (32'(pf_if.rename.fp_pairs_formed) != exp_fp_pairs) begin
      fail($sformatf(
           "perf: fp_pairs_formed %0d (expected %0d)", pf_if.rename.fp_pairs_formed, exp_fp_pairs));
    end
    if ((32'(pf_if.rename.pairs_formed) != exp_pairs) ||
        (32'(pf_if.rename.pointers_rejected) != exp_rejected)) begin
      fail($sformatf(
           "perf: pairs_formed %0d (expected %0d), pointers_rejected %0d (expected %0d)",
           pf_if.rename.pairs_formed,
           exp_pairs,
           pf_if.rename.pointers_rejected,
           exp_rejected
           ));
    end
    nx_pairs = 0;
    nx_rejected = 0;
    nx_fp_pairs = 0;
    prev_rn2 = rn2_grp;
    if (kill_now || flush_now) begin
      if (any_write) fail("dispatch write in a kill or flush cycle");
      if (adv) fail("RN2 advanced in a kill or flush cycle");
    end else begin
      if (any_write) begin
        if (ds_grp == null) begin
          fail("dispatch write without a group in DS");
        end else begin
          check_dispatch(ds_grp);
          ds_grp = null;
        end
      end
      if (take) begin
        g = new(grp_id++, W, group_en, cyc);
        if (skid_grp.size() != 0) begin
          foreach (skid_grp[i]) g.u.push_back(skid_grp[i]);
          skid_grp.delete();
        end else begin
          foreach (dec_grp[i]) g.u.push_back(dec_grp[i]);
          dec_grp.delete();
        end
        g.form(adv ? prev_rn2 : null);
      end else if (xfer) begin
        foreach (dec_grp[i]) skid_grp.push_back(dec_grp[i]);
        dec_grp.delete();
      end
      if (adv) begin
        if (rn2_grp == null) fail("RN2 advanced without a group");
        else if (ds_grp != null) fail("RN2 advanced into an occupied DS");
        else begin
          rn2_grp.exit_cycle = cyc;
          nx_rejected += rn2_grp.rejected();
          ds_grp = rn2_grp;
          rn2_grp = null;
        end
      end
      if (take) rn2_grp = g;
      // A released candidate's claimed tail is no longer claimed
      if ((rn2_grp != null) && (rn2_grp.prev != null) && rn2_grp.prev.released &&
          (rn2_grp.claim_pos >= 0)) begin
        rn2_grp.role[rn2_grp.claim_pos] = tb_rename_group::ROLE_NONE;
        rn2_grp.claim_pos = -1;
      end
      if ((ds_grp != null) && (ds_grp.prev != null) && ds_grp.prev.released &&
          (ds_grp.claim_pos >= 0)) begin
        ds_grp.role[ds_grp.claim_pos] = tb_rename_group::ROLE_NONE;
        ds_grp.claim_pos = -1;
      end
    end
    // Retirement
    for (int s = 0; s < n_commit; s++) begin
      rob_rec_t r;
      r = rob.pop_front();
      if (r.alloc) begin
        preg_t st;
        int a;
        st = stale_of[r.seq];
        a = tb_rename_rules::rd_key(r.u);
        if (r.u.rd_fp) begin
          if (!finuse[st]) fail($sformatf("seq %0d: stale FP register %0d freed twice", r.seq, st));
          finuse[st] = 0;
        end else begin
          if (!inuse[st]) fail($sformatf("seq %0d: stale register %0d freed twice", r.seq, st));
          inuse[st] = 0;
        end
        cmap[a].pdst = r.pdst;
        cmap[a].wake = r.wake;
        cmap[a].cycle = cyc;
        cmap[a].at_reset = 0;
        stale_of.delete(r.seq);
      end
      if (r.is_load) begin
        lq_head = (lq_head + 1) % LQ_N;
        lq_occ--;
      end
      if (r.is_sq) sq_committed++;
    end
    // Resolutions
    for (int j = 0; j < 2; j++) begin
      int k;
      if (res_seq[j] < 0) continue;
      k = rob_find(res_seq[j]);
      if (k < 0) continue;
      if (kill_now && (k > rob_find(kill_seq_now))) continue;
      if (res_mis[j]) begin
        rob[k].mispredicting = 1;
        kill_next = 1;
        kill_seq_next = rob[k].seq;
      end else begin
        rob[k].resolved = 1;
      end
    end
    // Recovery
    if (flush_now) begin
      flush_model();
      st_flushes++;
    end else if (kill_now) begin
      kill_model(kill_seq_now);
      st_kills++;
    end
    // Scheduler and store drain
    for (int i = iq_held.size() - 1; i >= 0; i--) begin
      if ($urandom_range(99) < issue_rate) iq_held.delete(i);
    end
    if ((sq_committed > 0) && ($urandom_range(3) == 0)) begin
      sq_committed--;
      sq_occ--;
      sq_head = (sq_head + 1) % SQ_N;
    end
    exp_pairs = nx_pairs;
    exp_rejected = nx_rejected;
    exp_fp_pairs = nx_fp_pairs;
  endfunction

  function automatic void remove_from(int first);
    while (int'(rob.size()) > first) begin
      rob_rec_t r;
      r = rob.pop_back();
      if (r.alloc) begin
        if (r.u.rd_fp) finuse[r.pdst] = 0;
        else inuse[r.pdst] = 0;
        stale_of.delete(r.seq);
      end
      if (r.is_load) lq_occ--;
      if (r.is_sq) sq_occ--;
      for (int i = iq_held.size() - 1; i >= 0; i--) if (iq_held[i] == r.seq) iq_held.delete(i);
    end
  endfunction

  function automatic void flush_model();
    // The ROB tail after a flush: the entry after the last retired one
    if (rob.size() != 0) rob_tail = rob[0].ptr;
    remove_from(0);
    iq_held.delete();
    dec_grp.delete();
    skid_grp.delete();
    rn2_grp = null;
    ds_grp = null;
    kill_next = 0;
    if ($urandom_range(3) == 0) group_en = ~group_en;
  endfunction

  function automatic void kill_model(int seq);
    int k;
    k = rob_find(seq);
    if (k < 0) return;
    remove_from(k + 1);
    rob[k].resolved = 1;
    rob[k].mispredicting = 0;
    rob_tail = rob_add(rob[k].ptr, 1);
    dec_grp.delete();
    skid_grp.delete();
    rn2_grp = null;
    ds_grp = null;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // The bench's cycle: one process, so that the checks exist once in the compiled model
  bit running;
  int unsigned cycles_left;

  always @(negedge clk) begin : p_cycle
    if (running) begin
      logic r_a;
      logic r_b;
      logic [W-1:0] v;
      cyc++;
      drive();
      #0.2ns;
      // Decode ready must not depend on decode valid
      v = dec_if.valid;
      r_a = dec_if.ready;
      dec_if.valid <= ~v;
      #0.05ns;
      r_b = dec_if.ready;
      dec_if.valid <= v;
      #0.05ns;
      if (r_a != r_b) fail("decode ready depends on decode valid");
      sample ();
    end
  end

  task automatic step();
    @(posedge clk);
  endtask

  task automatic set_knobs(int unsigned dec, int unsigned full, int unsigned cmt, int unsigned iss,
                           int unsigned res, int unsigned mis, int unsigned fl, int unsigned dmax);
    dec_rate = dec;
    full_rate = full;
    commit_rate = cmt;
    issue_rate = iss;
    resolve_rate = res;
    mispredict_rate = mis;
    flush_rate = fl;
    done_max = dmax;
  endtask

  task automatic drain(string why);
    int unsigned t;
    stop_decode = 1;
    no_recovery = 1;
    no_commit = 0;
    no_resolve = 0;
    set_knobs(0, 0, 100, 60, 100, 0, 0, 2);
    t = 0;
    while ((rob.size() != 0) || (dec_grp.size() != 0) || (skid_grp.size() != 0) ||
           (rn2_grp != null) || (ds_grp != null) ||
           kill_next || flush_next || (iq_held.size() != 0) || (sq_committed != 0)) begin
      step();
      if (++t > 5000) begin
        fail($sformatf("drain (%s) did not finish", why));
        break;
      end
    end
    repeat (3) step();
    // State after a drain: every register free but the 31 of the committed map
    if (32'(u_dut.fl_count) != NP - 32) begin
      fail($sformatf(
           "after drain (%s): free-list count %0d, expected %0d", why, u_dut.fl_count, NP - 32));
    end
    if (u_dut.ckpt_busy != '0) fail($sformatf("after drain (%s): checkpoints still busy", why));
    for (int a = 1; a < 32; a++) begin
      if (u_dut.u_map.map_q[a] != cmap[a].pdst) begin
        fail($sformatf(
             "after drain (%s): map x%0d = %0d, committed %0d",
             why,
             u_dut.u_map.map_q[a],
             a,
             cmap[a].pdst
             ));
      end
    end
    if (32'(u_dut.fp_fl_count) != NPF - 32) begin
      fail(
          $sformatf(
          "after drain (%s): FP free-list count %0d, expected %0d", why, u_dut.fp_fl_count, NPF - 32
          ));
    end
    for (int a = 0; a < 32; a++) begin
      if (u_dut.u_fmap.map_q[a] != cmap[32+a].pdst) begin
        fail($sformatf(
             "after drain (%s): map f%0d = %0d, committed %0d",
             why,
             a,
             u_dut.u_fmap.map_q[a],
             cmap[32+a].pdst
             ));
      end
    end
    begin
      int unsigned k;
      k = 0;
      for (int p = 0; p < int'(NP); p++) if (inuse[p]) k++;
      if (k != 31) fail($sformatf("after drain (%s): %0d registers in use", why, k));
      k = 0;
      for (int p = 0; p < int'(NPF); p++) if (finuse[p]) k++;
      if (k != 32) fail($sformatf("after drain (%s): %0d FP registers in use", why, k));
    end
    stop_decode = 0;
    no_recovery = 0;
  endtask

  task automatic random_phase(int unsigned cycles, int unsigned bias);
    stream.pair_bias = bias;
    stream.only_alu_dst = 0;
    stream.only_branches = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      if ((c % 500) == 0) begin
        // Vary the pressure: decode rate, retirement, issue, resolution and recovery
        set_knobs($urandom_range(100, 50), $urandom_range(90, 40), $urandom_range(100, 30),
                  $urandom_range(60, 5), $urandom_range(60, 10), $urandom_range(80, 5),
                  $urandom_range(40, 0), $urandom_range(12, 0));
      end
      step();
      if (cyc > last_disp_cycle + 3000) begin
        fail("no dispatch for 3000 cycles");
        last_disp_cycle = cyc;
      end
    end
  endtask

  // Every free register is allocated exactly once before RN2 stalls for registers
  task automatic preg_exhaustion();
    int unsigned disp_before;
    int unsigned alloc_seen;
    drain("before register exhaustion");
    stream.clear();
    stream.only_alu_dst = 1;
    stream.pair_bias = 0;
    no_commit = 1;
    no_recovery = 1;
    set_knobs(100, 100, 0, 100, 0, 0, 0, 0);
    alloc_seen = 0;
    disp_before = st_dispatched;
    for (int c = 0; c < 200; c++) begin
      int n_before;
      n_before = rob.size();
      step();
      for (int i = n_before; i < int'(rob.size()); i++) if (rob[i].alloc) alloc_seen++;
    end
    if (alloc_seen != NP - 32) begin
      fail($sformatf(
           "register exhaustion: %0d destinations dispatched, expected %0d", alloc_seen, NP - 32));
    end
    if (u_dut.fl_count != '0) fail("register exhaustion: free list not empty");
    if (!u_dut.rn2_valid || u_dut.rn2_adv) fail("register exhaustion: RN2 does not stall");
    $display("[%0s] register exhaustion: %0d registers allocated, then RN2 stalls", CFG_NAME(),
             alloc_seen);
    no_commit = 0;
    stream.only_alu_dst = 0;
    drain("after register exhaustion");
    stream.clear();
  endtask

  // Every checkpoint is allocated once; the next branch waits for a resolution
  task automatic ckpt_exhaustion();
    int unsigned br_seen;
    drain("before checkpoint exhaustion");
    stream.clear();
    stream.only_branches = 1;
    no_resolve = 1;
    no_recovery = 1;
    set_knobs(100, 100, 100, 100, 0, 0, 0, 0);
    br_seen = 0;
    for (int c = 0; c < 100; c++) begin
      int n_before;
      n_before = rob.size();
      step();
      for (int i = n_before; i < int'(rob.size()); i++) if (rob[i].is_br) br_seen++;
    end
    if (br_seen != NC) begin
      fail($sformatf("checkpoint exhaustion: %0d branches dispatched, expected %0d", br_seen, NC));
    end
    if (u_dut.ckpt_busy[NC-1:0] != '1) fail("checkpoint exhaustion: not every checkpoint busy");
    $display("[%0s] checkpoint exhaustion: %0d branches dispatched, then RN2 stalls", CFG_NAME(),
             br_seen);
    no_resolve = 0;
    stream.only_branches = 0;
    drain("after checkpoint exhaustion");
    stream.clear();
  endtask

  // Throughput and latency without back-pressure
  task automatic throughput();
    int unsigned first;
    int unsigned n0;
    int unsigned c0;
    int unsigned lat;
    drain("before throughput");
    stream.clear();
    stream.only_alu_dst = 1;
    stream.pair_bias = 0;
    no_recovery = 1;
    commit_all = 1;
    set_knobs(100, 100, 100, 100, 100, 0, 0, 0);
    // Latency: a group taken into an empty pipeline is written two cycles later
    lat = 0;
    first = st_dispatched;
    for (int c = 0; c < 10; c++) begin
      step();
      if ((lat == 0) && (st_dispatched != first)) lat = last_latency;
    end
    repeat (50) step();
    n0 = st_dispatched;
    c0 = cyc;
    repeat (400) step();
    $display(
        "[%0s] throughput: %0d instructions in %0d cycles (%0d.%02d a cycle, width %0d), latency %0d cycles",
        CFG_NAME(), st_dispatched - n0, cyc - c0, (st_dispatched - n0) / (cyc - c0),
        ((st_dispatched - n0) * 100 / (cyc - c0)) % 100, W, lat);
    if (st_dispatched - n0 < W * (cyc - c0) * 98 / 100) fail("throughput below the group width");
    if (lat != 2) fail($sformatf("latency from decode to dispatch %0d, expected 2", lat));
    stream.only_alu_dst = 0;
    commit_all = 0;
    drain("after throughput");
    stream.clear();
  endtask

  task automatic do_reset(int unsigned cycles);
    running = 0;
    @(posedge clk);
    // The reset is applied at this edge, as the checkers sample it (a blocking assignment)
    rst_n = 0;
    dec_if.valid <= '0;
    cm_if.slot <= '0;
    br_if.resolve <= '0;
    br_if.kill <= '0;
    fl_if.valid <= 0;
    repeat (cycles) @(negedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1;
    @(posedge clk);
    running = 1;
  endtask

  initial begin : p_main
    void'($urandom(SEED));
    errors = 0;
    done = 0;
    cyc = 0;
    grp_id = 0;
    stream = new();
    group_en = 1;
    stop_decode = 0;
    no_commit = 0;
    no_resolve = 0;
    no_recovery = 0;
    commit_all = 0;
    st_dispatched = 0;
    st_pairs = 0;
    st_pending = 0;
    st_released = 0;
    st_kills = 0;
    st_flushes = 0;
    st_ready_src = 0;
    st_mop_tag_src = 0;
    st_fp_dispatched = 0;
    st_fp_pairs = 0;
    last_disp_cycle = 0;
    running = 0;
    fl_if.kind <= FLUSH_TRAP;
    fl_if.pc <= '0;
    fl_if.fence_i <= 0;
    fl_if.icache_inval_done <= 0;
    cm_if.ftq_release <= 0;
    cm_if.ftq_release_idx <= '0;
    cm_if.head <= '0;
    cm_if.head_valid <= 0;
    set_knobs(80, 70, 80, 30, 30, 20, 10, 6);
    do_reset(5);
    throughput();
    random_phase(RANDOM_CYCLES / 2, 30);
    drain("after the first random phase");
    preg_exhaustion();
    ckpt_exhaustion();
    // Formation-heavy traffic: chains and pair tails, then head-between-tail patterns that
    // meet or break each formation rule
    random_phase(RANDOM_CYCLES / 8, 70);
    stream.pattern_pct = 85;
    random_phase(RANDOM_CYCLES / 4, 30);
    stream.pattern_pct = 0;
    drain("after the formation phases");
    // F and D: mixed integer and FP traffic, FP chains and FP head-between-tail patterns
    stream.fp_pct = 35;
    random_phase(RANDOM_CYCLES / 4, 40);
    stream.pattern_pct = 85;
    stream.fp_pct = 70;
    random_phase(RANDOM_CYCLES / 4, 30);
    stream.pattern_pct = 0;
    stream.fp_pct = 20;
    drain("after the FP phases");
    // Reset under traffic
    random_phase(300, 40);
    do_reset(3);
    random_phase(RANDOM_CYCLES / 4, 40);
    drain("at the end");
    $display(
        "[%0s] %0d instructions dispatched (%0d with an FP destination), %0d pairs (%0d FP, %0d pending, %0d released), %0d kills, %0d flushes, %0d ready sources, %0d sources on a MOP tag, %0d errors",
        CFG_NAME(), st_dispatched, st_fp_dispatched, st_pairs, st_fp_pairs, st_pending,
        st_released, st_kills, st_flushes, st_ready_src, st_mop_tag_src, errors);
    if (st_pairs == 0 || st_pending == 0 || st_kills == 0 || st_flushes == 0 ||
        st_fp_pairs == 0 || st_fp_dispatched == 0) begin
      fail("a stimulus class never occurred");
    end
    done = 1;
  end

endmodule
