// Unit test of wh_execute's FP ports P6 and P7, the FP register file, the FP bypass, the FP
// load write port and P5's FP store data, with a bench that plays the scheduler (the FP
// issue timing of the F and D integration chapter), the LSU (load writes, load-replay
// resolutions) and the ROB (completions, trace reads), written from that chapter and the
// execute chapter. Expected values and flags come from the FPU benches' DPI-C reference
// (tb_fpu_ref.c, the host's IEEE arithmetic with the RISC-V F and D rules).
//
// The bench issues FMA operations (singles and pairs), FMISC, FCVT, FMV, FDIV and FSQRT on
// the ports that own them, with operands read as soon as the issue timing allows (EX-stage
// and RF-stage bypass of every FP result register), keeps one result per port and cycle
// (its own result-slot reservation) and keeps the FMA input free for a pair's tail. It
// compares every completion (port, cycle, ROB index, flags) with its model, every store
// data value in P5's EX cycle, and reads registers of both files through the trace ports.
// Flushes and load-replay squashes remove operations in flight. Phases: (1) every FP and
// integer register written through ld_wb; (2) random traffic; (3) drain and a read of every
// register.
module tb_execute_fp;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import tb_fpu_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NF = CFG.fp_phys_regs;
  localparam int unsigned NX = CFG.phys_regs;
  localparam int unsigned NROB = CFG.rob_entries;
  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned FDIV_MAX = 24;  // cycles from EX to the divide's completion
  localparam int INF = 32'h3FFF_FFFF;
  localparam int unsigned P5 = 32'(PORT_STORE);
  localparam int unsigned P6 = 32'(PORT_FP0);
  localparam int unsigned P7 = 32'(PORT_FP1);
  localparam int SRC_FDIV = 2;
  // Operation classes that the random phase must issue
  localparam string REQUIRED[7] = '{
      "fdiv",
      "fsqrt",
      "fmv f.x",
      "fcvt f.x",
      "fcvt x.f",
      "fcvt f.f",
      "fma pair, two or three links"
  };

  // One register of either file in the bench's model
  typedef struct {
    bit fp;
    int unsigned idx;
  } reg_t;

  // An expected completion (src 0: P6, 1: P7, 2: divide unit) or P5 store
  typedef struct {
    int src;
    bit store;
    rob_idx_t rob;
    int cycle;             // completion or store cycle (-1: divide, not known)
    int ex;                // EX cycle
    int rf;                // RF cycle
    fflags_t flags;
    bit wr;                // writes dst
    reg_t dst;
    xlen_t value;
    xlen_t old_value;
    int old_ready;
    int old_settled;
    bit spec;              // carries load slot `slot`
    int slot;
    xlen_t base;
  } exp_t;

  logic clk;
  logic rst_n;
  int cyc;
  int unsigned errors;

  // ---------------------------------------------------------------------------
  // Interfaces and the unit
  // ---------------------------------------------------------------------------
  wh_issue_if issue_if ();
  wh_wakeup_if wakeup_if ();
  wh_complete_if complete_if ();
  wh_branch_if branch_if ();
  wh_flush_if flush_if ();
  wh_commit_if #(.WIDTH(W)) commit_if ();
  wh_lsu_issue_if lsu_if ();
  wh_csr_access_if csr_if ();
  wh_ftq_read_if #(.N(3)) ftq_if ();
  wh_prf_read_if #(.N(W)) prf_if ();
  wh_perf_if perf_if ();

  wh_execute #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue_i   (issue_if),
      .wakeup_o  (wakeup_if),
      .complete_o(complete_if),
      .branch_o  (branch_if),
      .flush_i   (flush_if),
      .commit_i  (commit_if),
      .lsu_o     (lsu_if),
      .csr_o     (csr_if),
      .ftq_i     (ftq_if),
      .prf_o     (prf_if),
      .perf_o    (perf_if)
  );

  // The FMA pipes' own checker (port rules of the issuer, local forwarding, result timing)
  bind wh_fpu_fma wh_fpu_fma_chk u_fma_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_i    (kill_i),
      .req_i     (req_i),
      .tail_i    (tail_i),
      .res_o     (res_o),
      .ws_busy_o (ws_busy_o),
      .tail_due  (tail_due),
      .tail_enter(tail_req.valid),
      .s1_valid  (s1.valid),
      .s1_mask   (s1.tag.br_mask),
      .s1_fmt    (s1.fmt),
      .s2_valid  (s2_valid_q),
      .s3_valid  (s3_valid_q),
      .s4_valid  (s4_valid_q)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign ftq_if.rd_block_pc = '0;
  assign ftq_if.rd_next_pc = '0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR (cycle %0d): %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Register model. pval is the value a register holds or will hold once its producer in
  // flight writes it; pready the first RF cycle in which a consumer may read it.
  // ---------------------------------------------------------------------------
  xlen_t fval[NF];
  int fready[NF];
  bit fpend[NF];
  int fsettled[NF];
  xlen_t xval[NX];
  int xready[NX];
  bit xpend[NX];
  int xsettled[NX];

  exp_t ex_q[$];
  int slot_taken[2][int];    // result-register cycles taken, per FP port
  int fma_in_taken[2][int];  // EX cycles in which a pair's tail takes the FMA input
  int resolve_at[int];       // cycle -> load slot resolved then
  bit resolve_replay[int];
  bit fdiv_busy;
  int unsigned rob_next;
  bit flush_now;
  bit flush_prev;

  // Statistics
  int unsigned n_ops[string];
  int unsigned n_cpl;
  int unsigned n_pairs[2];
  int unsigned n_squashed;
  int unsigned n_flushed;
  int unsigned n_flushes;
  int unsigned n_stores;
  int unsigned n_reads;

  function automatic xlen_t rval(reg_t r);
    return r.fp ? fval[r.idx] : xval[r.idx];
  endfunction

  function automatic bit readable(reg_t r, int c);
    return r.fp ? (fready[r.idx] <= c) : (xready[r.idx] <= c);
  endfunction

  // A random register of a file that a consumer in RF cycle c can read; often one that has
  // just become readable (EX-stage or RF-stage bypass)
  function automatic reg_t pick_src(bit fp, int c);
    reg_t r;
    int unsigned n;
    n = fp ? NF : NX;
    r.fp = fp;
    for (int t = 0; t < 40; t++) begin
      r.idx = $urandom_range(fp ? 0 : 1, n - 1);
      if (readable(r, c) && (t > 20 || (fp ? fready[r.idx] : xready[r.idx]) >= c - 1)) begin
        return r;
      end
    end
    for (int unsigned i = 0; i < n; i++) begin
      r.idx = (i + 1) % n;
      if (readable(r, c) && !(r.idx == 0 && !fp)) return r;
    end
    r.idx = INF;
    return r;
  endfunction

  // A destination without a producer in flight (integer register 0 is never one)
  function automatic reg_t pick_dst(bit fp);
    reg_t r;
    r.fp = fp;
    for (int t = 0; t < 40; t++) begin
      r.idx = $urandom_range(fp ? 0 : 1, (fp ? NF : NX) - 1);
      if (!(fp ? fpend[r.idx] : xpend[r.idx])) return r;
    end
    r.idx = INF;
    return r;
  endfunction

  // Claims the destination of an operation: value known now, readable from `ready`
  task automatic claim(ref exp_t e, input int ready);
    if (!e.wr) return;
    if (e.dst.fp) begin
      e.old_value = fval[e.dst.idx];
      e.old_ready = fready[e.dst.idx];
      e.old_settled = fsettled[e.dst.idx];
      fval[e.dst.idx] = e.value;
      fready[e.dst.idx] = ready;
      fpend[e.dst.idx] = 1'b1;
      fsettled[e.dst.idx] = INF;
    end else begin
      e.old_value = xval[e.dst.idx];
      e.old_ready = xready[e.dst.idx];
      e.old_settled = xsettled[e.dst.idx];
      xval[e.dst.idx] = e.value;
      xready[e.dst.idx] = ready;
      xpend[e.dst.idx] = 1'b1;
      xsettled[e.dst.idx] = INF;
    end
  endtask

  // An operation removed before its write: the register keeps its old value
  task automatic unclaim(exp_t e);
    if (!e.wr) return;
    if (e.dst.fp) begin
      fval[e.dst.idx] = e.old_value;
      fready[e.dst.idx] = e.old_ready;
      fpend[e.dst.idx] = 1'b0;
      fsettled[e.dst.idx] = e.old_settled;
    end else begin
      xval[e.dst.idx] = e.old_value;
      xready[e.dst.idx] = e.old_ready;
      xpend[e.dst.idx] = 1'b0;
      xsettled[e.dst.idx] = e.old_settled;
    end
  endtask

  function automatic exe_uop_t base_uop(fu_e fu, fp_op_e op, bit fmt_d, exp_t e);
    exe_uop_t u;
    u = '0;
    u.fu = fu;
    u.op.fp = op;
    u.fp_fmt = fmt_d ? FP_FMT_D : FP_FMT_S;
    u.fp_rm = fp_rm_t'($urandom_range(0, 4));
    u.rob_idx = e.rob;
    u.pdst = preg_t'(e.dst.idx);
    u.pdst_valid = e.wr;
    u.pdst_fp = e.dst.fp;
    return u;
  endfunction

  function automatic void set_src(ref exe_uop_t u, input int k, reg_t r);
    case (k)
      1: begin
        u.prs1 = preg_t'(r.idx);
        u.prs1_valid = 1'b1;
        u.prs1_fp = r.fp;
      end
      2: begin
        u.prs2 = preg_t'(r.idx);
        u.prs2_valid = 1'b1;
        u.prs2_fp = r.fp;
      end
      default: begin
        u.prs3 = preg_t'(r.idx);
        u.prs3_valid = 1'b1;
      end
    endcase
  endfunction

  // A ROB index that no operation in flight has
  function automatic rob_idx_t rob_alloc();
    rob_idx_t r;
    bit used;
    for (int t = 0; t < NROB; t++) begin
      r = rob_idx_t'(rob_next);
      rob_next = (rob_next + 1) % NROB;
      used = 1'b0;
      foreach (ex_q[i]) used |= (ex_q[i].rob == r);
      if (!used) break;
    end
    return r;
  endfunction

  // The non-arithmetic unit's operation of an FMISC operation (wh_fpu_pkg encoding)
  function automatic wh_fpu_pkg::misc_op_e misc_op(fp_op_e op);
    case (op)
      FP_SGNJN: return wh_fpu_pkg::MISC_SGNJN;
      FP_SGNJX: return wh_fpu_pkg::MISC_SGNJX;
      FP_MIN: return wh_fpu_pkg::MISC_MIN;
      FP_MAX: return wh_fpu_pkg::MISC_MAX;
      FP_EQ: return wh_fpu_pkg::MISC_EQ;
      FP_LT: return wh_fpu_pkg::MISC_LT;
      FP_LE: return wh_fpu_pkg::MISC_LE;
      FP_CLASS: return wh_fpu_pkg::MISC_CLASS;
      FP_MV_X_F: return wh_fpu_pkg::MISC_MV_X_F;
      default: return wh_fpu_pkg::MISC_SGNJ;
    endcase
  endfunction

  function automatic fp_op_e fma_fp_op(int k);
    fp_op_e ops[7] = '{FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD, FP_ADD, FP_SUB, FP_MUL};
    return ops[k];
  endfunction

  // Reference of an FMA operation (fp_op_e in FMA order: the fma_op_e encoding)
  function automatic xlen_t ref_fma(fp_op_e op, exe_uop_t u, xlen_t a, xlen_t b, xlen_t c,
                                    output fflags_t fl);
    int f;
    xlen_t r;
    r = fpref_fma(int'(op), int'(u.fp_fmt), int'(u.fp_rm), a, b, c, f);
    fl = fflags_t'(f);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue of one operation on P6 or P7 in RF cycle c (its EX is c+1)
  // ---------------------------------------------------------------------------
  function automatic bit slots_free(int p, int cyc_res, int cyc_ex, bit fma);
    if (slot_taken[p].exists(cyc_res)) return 1'b0;
    if (fma && fma_in_taken[p].exists(cyc_ex)) return 1'b0;
    return 1'b1;
  endfunction

  // Load-replay speculation of the operations of RF cycle c: slot c mod LD_SPEC_SLOTS,
  // resolved once, in c or c+1 (every operation of that cycle with the slot sees the same
  // resolution)
  int spec_cycle[int];

  function automatic int spec_slot(int c);
    int s;
    int at;
    s = c % LD_SPEC_SLOTS;
    if (spec_cycle.exists(c)) return s;
    at = c + $urandom_range(0, 1);
    if (resolve_at.exists(at)) at = (at == c) ? c + 1 : c;
    if (resolve_at.exists(at)) return -1;
    resolve_at[at] = s;
    resolve_replay[at] = ($urandom_range(0, 2) == 0);
    spec_cycle[c] = at;
    return s;
  endfunction

  task automatic issue_fp(int p, int c, int s);
    exe_uop_t u;
    exe_uop_t t;
    exp_t e;
    exp_t e2;
    reg_t a;
    reg_t b;
    reg_t cc;
    reg_t own;
    int kind;
    int lat;
    bit fmt_d;
    bit pair;
    logic [3:1] link;  // tail operands (a, b, c) that take the head's result
    fflags_t fl;
    xlen_t va;
    xlen_t vb;
    xlen_t vc;
    int f;
    string name;
    e = '{default: 0};
    e.src = p;
    e.rf = c;
    e.ex = c + 1;
    e.spec = (s >= 0);
    e.slot = s;
    fmt_d = 1'($urandom_range(0, 1));
    pair = 1'b0;
    // P6: 0 FMA, 1 FMISC, 2 FCVT to integer, 3 FCVT between formats; P7: 0 FMA, 1 FMV.F.X,
    // 2 FCVT from integer, 3 FDIV/FSQRT
    kind = $urandom_range(0, 3);
    if (kind == 0 && $urandom_range(0, 2) == 0) pair = 1'b1;
    if (p == 1 && kind == 3 && (fdiv_busy || !issue_if.fdiv_ready)) kind = 0;
    lat = (kind == 0) ? 4 : 2;
    if (p == 1 && kind == 3) lat = 0;
    if (lat != 0 && !slots_free(p, c + 1 + lat, c + 1, kind == 0)) return;
    if (pair && (!slots_free(p, c + 9, c + 5, 1'b1) || fma_in_taken[p].exists(c + 5))) begin
      pair = 1'b0;
    end
    a = pick_src(1'b1, c);
    b = pick_src(1'b1, c);
    cc = pick_src(1'b1, c);
    if (a.idx == INF || b.idx == INF || cc.idx == INF) return;
    va = fval[a.idx];
    vb = fval[b.idx];
    vc = fval[cc.idx];
    e.rob = rob_alloc();
    e.wr = 1'b1;
    if (kind == 0) begin
      fp_op_e op;
      op = fma_fp_op(pair ? $urandom_range(4, 6) : $urandom_range(0, 6));
      e.dst = pick_dst(1'b1);
      if (e.dst.idx == INF) return;
      u = base_uop(FU_FMA, op, fmt_d, e);
      set_src(u, 1, a);
      set_src(u, 2, b);
      if (op inside {FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD}) set_src(u, 3, cc);
      e.value = ref_fma(op, u, va, vb, vc, fl);
      e.flags = fl;
      name = pair ? "fma pair" : "fma";
    end else if (p == 0 && kind == 1) begin
      fp_op_e ops[10] = '{FP_SGNJ, FP_SGNJN, FP_SGNJX, FP_MIN, FP_MAX, FP_EQ, FP_LT, FP_LE,
                          FP_CLASS, FP_MV_X_F};
      fp_op_e op;
      op = ops[$urandom_range(0, 9)];
      e.dst = pick_dst(!(op inside {FP_EQ, FP_LT, FP_LE, FP_CLASS, FP_MV_X_F}));
      if (e.dst.idx == INF) return;
      e.wr = e.dst.fp || $urandom_range(0, 7) != 0;  // rd = x0 now and then
      u = base_uop(FU_FMISC, op, fmt_d, e);
      set_src(u, 1, a);
      if (!(op inside {FP_CLASS, FP_MV_X_F})) set_src(u, 2, b);
      e.value = fpref_misc(int'(misc_op(op)), int'(u.fp_fmt), va, vb, f);
      e.flags = fflags_t'(f);
      name = $sformatf("fmisc %s", op.name());
    end else if (p == 0) begin
      fp_op_e op;
      op = (kind == 2) ? FP_CVT_X_F : FP_CVT_F_F;
      e.dst = pick_dst(kind == 3);
      if (e.dst.idx == INF) return;
      e.wr = e.dst.fp || $urandom_range(0, 7) != 0;
      u = base_uop(FU_FCVT, op, fmt_d, e);
      u.rs2 = areg_t'($urandom_range(0, 3));
      set_src(u, 1, a);
      e.value = fpref_cvt(int'((kind == 2) ? wh_fpu_pkg::CVT_X_F : wh_fpu_pkg::CVT_F_F),
                          int'(u.fp_fmt), int'(u.rs2[1:0]), int'(u.fp_rm), va, f);
      e.flags = fflags_t'(f);
      name = (kind == 2) ? "fcvt x.f" : "fcvt f.f";
    end else if (kind == 1 || kind == 2) begin
      reg_t x;
      bit x0;
      x = pick_src(1'b0, c);
      if (x.idx == INF) return;
      x0 = ($urandom_range(0, 7) == 0);
      e.dst = pick_dst(1'b1);
      if (e.dst.idx == INF) return;
      u = base_uop((kind == 1) ? FU_FMISC : FU_FCVT, (kind == 1) ? FP_MV_F_X : FP_CVT_F_X,
                   fmt_d, e);
      u.rs2 = areg_t'($urandom_range(0, 3));
      va = x0 ? '0 : xval[x.idx];
      if (!x0) set_src(u, 1, x);
      if (kind == 1) begin
        e.value = fpref_misc(int'(wh_fpu_pkg::MISC_MV_F_X), int'(u.fp_fmt), va, '0, f);
      end else begin
        e.value = fpref_cvt(int'(wh_fpu_pkg::CVT_F_X), int'(u.fp_fmt), int'(u.rs2[1:0]),
                            int'(u.fp_rm), va, f);
      end
      e.flags = fflags_t'(f);
      name = (kind == 1) ? "fmv f.x" : "fcvt f.x";
    end else begin
      bit sq;
      sq = 1'($urandom_range(0, 1));
      e.dst = pick_dst(1'b1);
      if (e.dst.idx == INF) return;
      u = base_uop(FU_FDIV, sq ? FP_SQRT : FP_DIV, fmt_d, e);
      set_src(u, 1, a);
      if (!sq) set_src(u, 2, b);
      e.value = fpref_divsqrt(int'(sq), int'(u.fp_fmt), int'(u.fp_rm), va, vb, f);
      e.flags = fflags_t'(f);
      e.src = SRC_FDIV;
      fdiv_busy = 1'b1;
      name = sq ? "fsqrt" : "fdiv";
    end
    e.cycle = (lat == 0) ? -1 : c + 1 + lat;
    claim(e, (lat == 0) ? INF : c + lat);
    issue_if.valid[P6+p] = 1'b1;
    issue_if.uop[P6+p] = u;
    issue_if.ld_spec[P6+p] = e.spec ? (ld_spec_t'(1) << s) : '0;
    if (lat != 0) slot_taken[p][e.cycle] = 1;
    ex_q.push_back(e);
    n_ops[name]++;
    if (!pair) return;
    // The tail: an FMA reading the head's result in one operand, its own operands the
    // register of operand c (IQ source field 2)
    e2 = e;
    e2.rob = rob_alloc();
    e2.dst = pick_dst(1'b1);
    if (e2.dst.idx == INF || e2.dst.idx == e.dst.idx) begin
      e2.dst.idx = (e.dst.idx + 1) % NF;
      if (fpend[e2.dst.idx]) return;  // the head goes alone (not a pair)
    end
    own = cc;
    begin
      fp_op_e op;
      xlen_t h;
      xlen_t o;
      xlen_t ta;
      xlen_t tb;
      xlen_t tc;
      tail_link_t tl;
      op = fma_fp_op($urandom_range(0, 6));
      t = base_uop(FU_FMA, op, 1'($urandom_range(0, 1)), e2);
      link = (op inside {FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD}) ? 3'($urandom_range(1, 7)) :
          3'($urandom_range(1, 3));
      tl = '0;
      h = e.value;
      o = vc;  // read in RF before the head's write
      for (int k = 1; k <= 3; k++) begin
        if (link[k]) begin
          set_src(t, k, e.dst);
        end else if (k < 3 || op inside {FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD}) begin
          set_src(t, k, own);
        end
      end
      tl.src1 = link[1];
      tl.src2 = link[2];
      tl.src3 = link[3];
      ta = link[1] ? h : o;
      tb = link[2] ? h : o;
      tc = link[3] ? h : o;
      if (!$onehot(link)) n_ops["fma pair, two or three links"]++;
      e2.value = ref_fma(op, t, ta, tb, tc, fl);
      e2.flags = fl;
      e2.cycle = c + 9;
      claim(e2, c + 8);
      slot_taken[p][e2.cycle] = 1;
      fma_in_taken[p][c + 5] = 1;
      issue_if.fp_is_pair[p] = 1'b1;
      issue_if.fp_tail[p] = t;
      issue_if.fp_tail_link[p] = tl;
      ex_q.push_back(e2);
      n_pairs[p]++;
    end
  endtask

  // P5: an FP store, its data read from the FP file
  task automatic issue_store(int c);
    exp_t e;
    exe_uop_t u;
    reg_t d;
    reg_t x;
    d = pick_src(1'b1, c);
    x = pick_src(1'b0, c);
    if (d.idx == INF || x.idx == INF) return;
    e = '{default: 0};
    e.store = 1'b1;
    e.rob = rob_alloc();
    e.cycle = c + 1;
    e.rf = c;
    e.ex = c + 1;
    e.value = fval[d.idx];
    e.base = xval[x.idx];
    e.slot = -1;
    u = '0;
    u.fu = FU_STORE;
    u.op.mem = MEM_STORE;
    u.mem_size = MEM_SIZE_D;
    u.rob_idx = e.rob;
    set_src(u, 1, x);
    set_src(u, 2, d);
    issue_if.valid[P5] = 1'b1;
    issue_if.uop[P5] = u;
    ex_q.push_back(e);
    n_stores++;
  endtask

  // ld_wb: an FP or integer load result for a register without a producer in flight; its
  // consumers may read it in the same cycle (EX-stage bypass from R_LOAD or R_FLOAD)
  task automatic drive_load(int c, reg_t r, xlen_t v);
    lsu_if.ld_wb.valid = 1'b1;
    lsu_if.ld_wb.fp = r.fp;
    lsu_if.ld_wb.pdst = preg_t'(r.idx);
    lsu_if.ld_wb.data = v;
    if (r.fp) begin
      fval[r.idx] = v;
      fready[r.idx] = c;
      fsettled[r.idx] = c + 2;
    end else begin
      xval[r.idx] = v;
      xready[r.idx] = c;
      xsettled[r.idx] = c + 2;
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle: drive, check, update
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    issue_if.valid = '0;
    issue_if.uop = '0;
    issue_if.ld_spec = '0;
    issue_if.is_pair = '0;
    issue_if.tail = '0;
    issue_if.tail_link = '0;
    issue_if.fp_is_pair = '0;
    issue_if.fp_tail = '0;
    issue_if.fp_tail_link = '0;
    issue_if.ld_slot = '0;
    lsu_if.ld_wb = '0;
    wakeup_if.ld_resolve = '0;
  endtask

  task automatic drive_prf(int c);
    for (int i = 0; i < W; i++) begin
      reg_t r;
      r.fp = 1'($urandom_range(0, 1));
      r.idx = $urandom_range(r.fp ? 0 : 1, (r.fp ? NF : NX) - 1);
      prf_if.rd_fp[i] = r.fp;
      prf_if.rd_preg[i] = preg_t'(r.idx);
    end
  endtask

  task automatic check_prf(int c);
    for (int i = 0; i < W; i++) begin
      int unsigned r;
      r = prf_if.rd_preg[i];
      if (prf_if.rd_fp[i] ? (!fpend[r] && fsettled[r] <= c) : (!xpend[r] && xsettled[r] <= c)) begin
        xlen_t v;
        v = prf_if.rd_fp[i] ? fval[r] : xval[r];
        n_reads++;
        if (prf_if.rd_data[i] !== v) begin
          fail($sformatf(
               "%s register %0d holds %h, expected %h",
               prf_if.rd_fp[i] ? "FP" : "int",
               r,
               prf_if.rd_data[i],
               v
               ));
        end
      end
    end
  endtask

  task automatic retire(int k, int c);
    exp_t e;
    e = ex_q[k];
    if (e.wr) begin
      if (e.dst.fp) begin
        fpend[e.dst.idx] = 1'b0;
        fsettled[e.dst.idx] = c + 1;
      end else begin
        xpend[e.dst.idx] = 1'b0;
        xsettled[e.dst.idx] = c + 1;
      end
    end
    ex_q.delete(k);
  endtask

  task automatic check_complete(int src, complete_t cp, int c);
    int k;
    if (!cp.valid) return;
    k = -1;
    for (int i = 0; i < ex_q.size(); i++) begin
      if (!ex_q[i].store && ex_q[i].src == src && ex_q[i].rob == cp.rob_idx) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      fail($sformatf("unexpected completion on source %0d, ROB %0d", src, cp.rob_idx));
      return;
    end
    n_cpl++;
    if (ex_q[k].cycle >= 0 && ex_q[k].cycle != c) begin
      fail($sformatf(
           "source %0d ROB %0d completes in %0d, expected %0d", src, cp.rob_idx, c, ex_q[k].cycle));
    end
    if (cp.fflags != ex_q[k].flags) begin
      fail($sformatf(
           "source %0d ROB %0d flags %05b, expected %05b", src, cp.rob_idx, cp.fflags, ex_q[k].flags
           ));
    end
    if (cp.exc_valid) fail("FP completion with an exception");
    if (src == SRC_FDIV) fdiv_busy = 1'b0;
    retire(k, c);
  endtask

  task automatic check_outputs(int c);
    check_complete(0, complete_if.fp0, c);
    check_complete(1, complete_if.fp1, c);
    check_complete(SRC_FDIV, complete_if.fdiv, c);
    if (complete_if.alu0.valid || complete_if.alu1.valid || complete_if.bru.valid ||
        complete_if.mdu.valid) begin
      fail("completion of an integer port");
    end
    // FDIV: readable by a consumer in RF from the cycle after its wakeup
    if (wakeup_if.fdiv_wakeup.valid) begin
      if (!wakeup_if.fdiv_wakeup.fp) fail("fdiv_wakeup without the FP class");
      fready[wakeup_if.fdiv_wakeup.tag] = c + 1;
    end
    for (int i = ex_q.size() - 1; i >= 0; i--) begin
      if (ex_q[i].store && ex_q[i].cycle == c) begin
        if (!lsu_if.st_valid || lsu_if.st_uop.rob_idx != ex_q[i].rob ||
            lsu_if.st_data !== ex_q[i].value || lsu_if.st_base !== ex_q[i].base) begin
          fail($sformatf(
               "store ROB %0d: st_valid %0b data %h base %h, expected %h %h",
               ex_q[i].rob,
               lsu_if.st_valid,
               lsu_if.st_data,
               lsu_if.st_base,
               ex_q[i].value,
               ex_q[i].base
               ));
        end
        ex_q.delete(i);
      end else if (ex_q[i].cycle >= 0 && ex_q[i].cycle < c) begin
        fail($sformatf(
             "source %0d ROB %0d did not complete in %0d", ex_q[i].src, ex_q[i].rob, ex_q[i].cycle
             ));
        ex_q.delete(i);
      end else if (ex_q[i].cycle < 0 && c > ex_q[i].ex + FDIV_MAX) begin
        fail($sformatf("divide ROB %0d did not complete", ex_q[i].rob));
        fdiv_busy = 1'b0;
        ex_q.delete(i);
      end
    end
  endtask

  // Removal by a flush in cycle c (everything from RF on, and completions of c) or by a
  // replay of slot s in c (operations of that slot in their RF or EX cycle)
  task automatic remove(int c, bit flush, int s);
    for (int i = ex_q.size() - 1; i >= 0; i--) begin
      bit hit;
      if (flush) begin
        hit = (ex_q[i].cycle < 0) || (ex_q[i].cycle >= c);
      end else begin
        hit = ex_q[i].spec && ex_q[i].slot == s && ex_q[i].rf >= c - 1;
      end
      if (hit) begin
        if (!ex_q[i].store) unclaim(ex_q[i]);
        if (ex_q[i].src == SRC_FDIV && !ex_q[i].store) fdiv_busy = 1'b0;
        if (flush) n_flushed++;
        else n_squashed++;
        ex_q.delete(i);
      end
    end
  endtask

  task automatic cycle(int mode);
    @(posedge clk);
    #1;
    cyc++;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cyc);
      $fatal(1);
    end
    drive_idle();
    flush_now = (mode == 1) && !flush_prev && ($urandom_range(0, 499) == 0);
    flush_if.valid = flush_now;
    // A load result first: the consumers issued in this cycle may read it
    if (mode == 1 && $urandom_range(0, 7) == 0) begin
      reg_t r;
      r = pick_dst(1'($urandom_range(0, 3) != 0));
      if (r.idx != INF)
        drive_load(cyc, r, r.fp ? rand_fp(
                   1'($urandom_range(0, 1)) ? wh_fpu_pkg::FMT_D : wh_fpu_pkg::FMT_S) : rand64());
    end
    if (mode == 1 && !flush_now && !flush_prev) begin
      for (int p = 0; p < 2; p++) begin
        if ($urandom_range(0, 3) != 0) begin
          int s;
          s = -1;
          if ($urandom_range(0, 5) == 0) s = spec_slot(cyc);
          issue_fp(p, cyc, s);
        end
      end
      if ($urandom_range(0, 5) == 0) issue_store(cyc);
    end
    // Load resolutions after the issue: an operation of this cycle may be resolved now
    if (resolve_at.exists(cyc)) begin
      wakeup_if.ld_resolve.valid = 1'b1;
      wakeup_if.ld_resolve.slot = 2'(resolve_at[cyc]);
      wakeup_if.ld_resolve.replay = resolve_replay[cyc];
    end
    drive_prf(cyc);
    #1;
    if (flush_now) begin
      n_flushes++;
      remove(cyc, 1'b1, 0);
    end
    if (wakeup_if.ld_resolve.valid && wakeup_if.ld_resolve.replay) begin
      remove(cyc, 1'b0, int'(wakeup_if.ld_resolve.slot));
    end
    check_outputs(cyc);
    check_prf(cyc);
    flush_prev = flush_now;
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    cyc = 0;
    rob_next = 0;
    fdiv_busy = 1'b0;
    flush_prev = 1'b0;
    for (int r = 0; r < NF; r++) begin
      fval[r] = '0;
      fready[r] = INF;
      fpend[r] = 1'b0;
      fsettled[r] = INF;
    end
    for (int r = 0; r < NX; r++) begin
      xval[r] = '0;
      xready[r] = (r == 0) ? 0 : INF;
      xpend[r] = 1'b0;
      xsettled[r] = INF;
    end
    drive_idle();
    flush_if.valid = 1'b0;
    commit_if.head = '0;
    csr_if.resp_valid = 1'b0;
    prf_if.rd_fp = '0;
    prf_if.rd_preg = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    // (1) every register written through the load write ports
    for (int r = 0; r < NF + NX - 1; r++) begin
      @(posedge clk);
      #1;
      cyc++;
      drive_idle();
      if (r < NF) begin
        drive_load(cyc, '{fp: 1'b1, idx: r}, rand_fp(
                   (r % 2) ? wh_fpu_pkg::FMT_D : wh_fpu_pkg::FMT_S));
      end else begin
        drive_load(cyc, '{fp: 1'b0, idx: r - NF + 1}, rand64());
      end
      drive_prf(cyc);
      #1;
      check_prf(cyc);
    end
    // (2) random traffic, (3) drain
    for (int k = 0; k < RANDOM_CYCLES; k++) cycle(1);
    for (int k = 0; k < 40; k++) cycle(0);
    if (ex_q.size() != 0) fail($sformatf("%0d operations never completed", ex_q.size()));
    for (int r = 0; r < NF + NX; r += W) begin
      @(posedge clk);
      #1;
      cyc++;
      drive_idle();
      for (int i = 0; i < W; i++) begin
        int unsigned k;
        k = (r + i) % (NF + NX);
        prf_if.rd_fp[i] = (k < NF);
        prf_if.rd_preg[i] = preg_t'((k < NF) ? k : k - NF);
      end
      #1;
      check_prf(cyc);
    end
    foreach (n_ops[s]) $display("  %-20s %0d", s, n_ops[s]);
    $display("completions %0d, pairs P6/P7 %0d/%0d, stores %0d, register reads %0d", n_cpl,
             n_pairs[0], n_pairs[1], n_stores, n_reads);
    $display("flushes %0d (operations removed %0d), squashed by replays %0d", n_flushes, n_flushed,
             n_squashed);
    foreach (REQUIRED[i]) begin
      if (!n_ops.exists(REQUIRED[i])) fail($sformatf("no %s was issued", REQUIRED[i]));
    end
    if (n_pairs[0] == 0 || n_pairs[1] == 0 || n_flushes == 0 || n_squashed == 0 ||
        n_stores == 0) begin
      fail("an event class was not exercised");
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
