// Unit test of the FP state of the trap and CSR unit (wh_csr, with wh_pmu behind it):
// fflags, frm, fcsr, mstatus.FS and SD, the sstatus view, misa, and the accrual of flags
// from the ROB's commit interface, against a model of its own written from the
// registers chapter (sections "Access rules", "misa", "mstatus and sstatus",
// "Floating-point registers"), the chapter "F and D in the core" (section "Completion,
// commit, fflags and mstatus.FS") and the privileged manual's FS rules (section
// "Extension Context Status in mstatus Register").
//
// Directed part: reset values; every FP CSR with every operation while FS is Off (illegal,
// nothing changes) in M, S, U and debug mode; reads that leave FS unchanged; FS written
// with each value through mstatus and sstatus (every value kept, SD = FS Dirty); reserved
// bits of fflags, frm and fcsr; a csrrs/csrrc that writes an unchanged value (FS Dirty);
// misa writes ignored; commit cycles with and without flags and fp_dirty. Random part:
// accesses to fflags, frm, fcsr, mstatus, sstatus and misa with every operation in M, S,
// U and debug mode (privilege changed by mret, exceptions, debug entry and dret), commit
// cycles with flags and fp_dirty, idle cycles.
// Checks: each response (valid, illegal, read data) in the cycle after its request, and
// every cycle the published FS and frm (csr_status) and the privilege.
module tb_csr_fp;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_common_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned OPS = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam longint unsigned SEED = 64'hF5C5_0000_0000_0021;
  localparam xlen_t MISA = 64'h8000_0000_0014_112D;  // RV64 A C D F I M S U
  localparam csr_addr_t A_FFLAGS = 12'h001;
  localparam csr_addr_t A_FRM = 12'h002;
  localparam csr_addr_t A_FCSR = 12'h003;
  localparam csr_addr_t A_SSTATUS = 12'h100;
  localparam csr_addr_t A_MSTATUS = 12'h300;
  localparam csr_addr_t A_MISA = 12'h301;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic debug_mode;
  logic debug_halted;

  wh_trap_if trap ();
  wh_csr_access_if access ();
  wh_csr_status_if status ();
  wh_sfence_if sfence ();
  wh_pmu_csr_if pmu ();
  wh_perf_if perf ();
  wh_branch_if branch ();
  wh_issue_if issue ();
  wh_commit_if #(.WIDTH(CFG.decode_width)) commit ();
  wh_flush_if flush ();

  wh_csr #(
      .CFG              (CFG),
      .DM_HALT_ADDR     (64'h800),
      .DM_EXCEPTION_ADDR(64'h808)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .hart_id        (64'd0),
      .core_mtime     (64'd0),
      // No interrupt, halt request or bus error: the bench keeps to the FP state
      .irq_m_ext      (1'b0),
      .irq_s_ext      (1'b0),
      .irq_m_timer    (1'b0),
      .irq_m_soft     (1'b0),
      .debug_req      (1'b0),
      .bus_err_valid  (1'b0),
      .bus_err_refill (1'b0),
      .bus_err_line   ('0),
      .proto_err_valid(1'b0),
      .proto_err_cause(wh_core_pkg::BUSERR_WRITEBACK),
      .proto_err_id   ('0),
      .proto_err_more (1'b0),
      .debug_mode     (debug_mode),
      .debug_halted   (debug_halted),
      .trap           (trap),
      .access         (access),
      .status         (status),
      .sfence         (sfence),
      .pmu            (pmu)
  );

  wh_pmu #(
      .CFG(CFG)
  ) u_pmu (
      .clk   (clk),
      .rst_n (rst_n),
      .perf  (perf),
      .csr   (pmu),
      .branch(branch),
      .issue (issue),
      .commit(commit),
      .flush (flush)
  );

  initial begin : p_idle_inputs
    branch.resolve = '0;
    branch.kill = '0;
    branch.kill_resolve = '0;
    issue.valid = '0;
    issue.uop = '0;
    commit.slot = '0;
    commit.head = '0;
    commit.head_valid = 1'b0;
    commit.ftq_release = 1'b0;
    commit.ftq_release_idx = '0;
    flush.valid = 1'b0;
    flush.kind = FLUSH_REFETCH;
    flush.pc = '0;
    flush.fence_i = 1'b0;
    flush.icache_inval_done = 1'b0;
    flush.dcache_clean_req = 1'b0;
    flush.dcache_clean_done = 1'b0;
    perf.frontend = '0;
    perf.decode = '0;
    perf.rename = '0;
    perf.issue = '0;
    perf.execute = '0;
    perf.lsu = '0;
    perf.dcache = '0;
    perf.mmu = '0;
    perf.rob = '0;
    sfence.busy = 1'b0;
  end

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  longint unsigned rng;
  int unsigned cycle;
  priv_e m_priv;
  bit m_dmode;                      // debug mode (M privilege)
  priv_e m_dprv;                    // dcsr.prv: the privilege debug mode returns to
  bit m_sie, m_mie, m_spie, m_mpie, m_spp, m_mprv, m_sum, m_mxr, m_tvm, m_tw, m_tsr;
  bit [1:0] m_mpp;
  bit [1:0] m_fs;
  bit [4:0] m_fflags;
  bit [2:0] m_frm;

  // Coverage
  int unsigned n_fp_off[3];         // FS Off accesses per privilege (U, S, M)
  int unsigned n_fp_legal[3];       // legal FP CSR accesses per privilege
  int unsigned n_dirty_by_write;    // FS Initial or Clean made Dirty by an FP CSR write
  int unsigned n_dirty_same_value;  // ... by a write of the value it held
  int unsigned n_dirty_by_commit;   // ... by fp_dirty at commit
  int unsigned n_accrue;            // commit cycles with flags
  int unsigned n_fs_written[4];     // FS values written through mstatus or sstatus
  int unsigned n_priv_illegal;      // mstatus, misa or sstatus below their privilege
  int unsigned n_ops;
  int unsigned n_dmode_fp_off;      // FP CSR accesses in debug mode with FS Off
  int unsigned n_dmode_fp_legal;

  function automatic bit chance(int unsigned pct);
    return rng_chance(rng, pct);
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return rng_range(rng, lo, hi);
  endfunction

  task automatic fail(string msg);
    tb_fail($sformatf("cycle %0d: %s", cycle, msg));
  endtask

  function automatic xlen_t m_mstatus();
    xlen_t v;
    v = '0;
    v[1] = m_sie;
    v[3] = m_mie;
    v[5] = m_spie;
    v[7] = m_mpie;
    v[8] = m_spp;
    v[12:11] = m_mpp;
    v[14:13] = m_fs;
    v[17] = m_mprv;
    v[18] = m_sum;
    v[19] = m_mxr;
    v[20] = m_tvm;
    v[21] = m_tw;
    v[22] = m_tsr;
    v[33:32] = 2'd2;  // UXL
    v[35:34] = 2'd2;  // SXL
    v[63] = m_fs == 2'd3;  // SD: VS and XS are 0
    return v;
  endfunction

  // sstatus: SIE, SPIE, UBE, SPP, VS, FS, XS, SUM, MXR, UXL, SD of mstatus
  function automatic xlen_t m_sstatus();
    xlen_t v;
    xlen_t m;
    m = m_mstatus();
    v = '0;
    v[1] = m[1];
    v[5] = m[5];
    v[6] = m[6];
    v[8] = m[8];
    v[10:9] = m[10:9];
    v[14:13] = m[14:13];
    v[16:15] = m[16:15];
    v[18] = m[18];
    v[19] = m[19];
    v[33:32] = m[33:32];
    v[63] = m[63];
    return v;
  endfunction

  function automatic bit is_fp_csr(csr_addr_t a);
    return a == A_FFLAGS || a == A_FRM || a == A_FCSR;
  endfunction

  function automatic bit m_illegal(csr_addr_t a);
    if (is_fp_csr(a)) return m_fs == 2'd0;
    if (a == A_SSTATUS) return m_priv == PRIV_U;
    return m_priv != PRIV_M;  // mstatus, misa
  endfunction

  function automatic xlen_t m_read(csr_addr_t a);
    case (a)
      A_FFLAGS: return 64'(m_fflags);
      A_FRM: return 64'(m_frm);
      A_FCSR: return 64'({m_frm, m_fflags});
      A_SSTATUS: return m_sstatus();
      A_MSTATUS: return m_mstatus();
      default: return MISA;
    endcase
  endfunction

  function automatic void m_write(csr_addr_t a, xlen_t v);
    case (a)
      A_FFLAGS: m_fflags = v[4:0];
      A_FRM: m_frm = v[2:0];
      A_FCSR: {m_frm, m_fflags} = v[7:0];
      A_MSTATUS: begin
        m_sie = v[1];
        m_mie = v[3];
        m_spie = v[5];
        m_mpie = v[7];
        m_spp = v[8];
        if (v[12:11] != 2'd2) m_mpp = v[12:11];
        m_fs = v[14:13];
        m_mprv = v[17];
        m_sum = v[18];
        m_mxr = v[19];
        m_tvm = v[20];
        m_tw = v[21];
        m_tsr = v[22];
        n_fs_written[v[14:13]]++;
      end
      A_SSTATUS: begin
        m_sie = v[1];
        m_spie = v[5];
        m_spp = v[8];
        m_fs = v[14:13];
        m_sum = v[18];
        m_mxr = v[19];
        n_fs_written[v[14:13]]++;
      end
      default: ;  // misa: writes ignored
    endcase
    // Any write of fflags, frm or fcsr makes the FP state Dirty
    if (is_fp_csr(a)) m_fs = 2'd3;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle: inputs driven after the rising edge, combinational outputs checked before the
  // next one, the model's registered state updated at it, registered outputs checked
  // after it.
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    access.req_valid = 1'b0;
    access.req_op = CSR_OP_RW;
    access.req_addr = '0;
    access.req_wdata = '0;
    access.req_write = 1'b0;
    access.sfence_vaddr_valid = 1'b0;
    access.sfence_asid_valid = 1'b0;
    access.sfence_asid = '0;
    trap.trap_valid = 1'b0;
    trap.trap_interrupt = 1'b0;
    trap.trap_cause = '0;
    trap.trap_tval = '0;
    trap.trap_epc = '0;
    trap.xret_valid = 1'b0;
    trap.xret_op = SYS_MRET;
    trap.debug_entry = 1'b0;
    trap.debug_cause = DBG_CAUSE_HALTREQ;
    trap.debug_pc = '0;
    trap.wfi_wait = 1'b0;
    trap.retire_count = '0;
    trap.fflags_accrue = '0;
    trap.fp_dirty = 1'b0;
    trap.sq_empty = 1'b1;
  endtask

  task automatic check_registered();
    if (status.fs !== fs_e'(m_fs)) begin
      fail($sformatf("csr_status.fs %0d, model %0d", status.fs, m_fs));
    end
    if (status.frm !== m_frm) fail($sformatf("csr_status.frm %0d, model %0d", status.frm, m_frm));
    if (trap.priv !== m_priv) fail($sformatf("priv %0d, model %0d", trap.priv, m_priv));
    if (debug_mode !== m_dmode || trap.debug_mode !== m_dmode) begin
      fail($sformatf("debug mode %0d, model %0d", debug_mode, m_dmode));
    end
  endtask

  // Ends the cycle: the edge, then the registered outputs
  task automatic next_cycle();
    @(posedge clk);
    cycle++;
    #0.2ns;
    check_registered();
  endtask

  // One CSR access: request in cycle t, response in t + 1 (its write takes effect at the
  // end of t + 1). The phases call access_csr from many places; the access itself runs in
  // the one process p_access, so the model's read and write and the checks are compiled
  // once (the simulator inlines a task at each of its calls). access_csr returns when the
  // access is done, at the instant the access would have returned had the caller run it.
  bit acc_req;
  csr_addr_t acc_addr;
  csr_op_e acc_op;
  xlen_t acc_wdata;
  bit acc_write;

  task automatic access_csr(csr_addr_t a, csr_op_e op, xlen_t wd, bit write);
    acc_addr = a;
    acc_op = op;
    acc_wdata = wd;
    acc_write = write;
    acc_req = 1'b1;
    wait (!acc_req);
  endtask

  initial begin : p_access
    acc_req = 1'b0;
    forever begin
      wait (acc_req);
      run_access(acc_addr, acc_op, acc_wdata, acc_write);
      acc_req = 1'b0;
    end
  end

  task automatic run_access(csr_addr_t a, csr_op_e op, xlen_t wd, bit write);
    bit ill;
    xlen_t old;
    xlen_t nv;
    int unsigned pi;
    bit [1:0] fs_before;
    drive_idle();
    access.req_valid = 1'b1;
    access.req_op = op;
    access.req_addr = a;
    access.req_wdata = wd;
    access.req_write = write;
    next_cycle();
    drive_idle();
    #0.2ns;
    ill = m_illegal(a);
    pi = (m_priv == PRIV_M) ? 2 : (m_priv == PRIV_S) ? 1 : 0;
    if (access.resp_valid !== 1'b1) fail($sformatf("csr %h: no response", a));
    if (access.resp_illegal !== ill) begin
      fail($sformatf(
           "csr %h op %0d write %0d priv %0d FS %0d: illegal %0d, model %0d",
           a,
           op,
           write,
           m_priv,
           m_fs,
           access.resp_illegal,
           ill
           ));
    end
    if (is_fp_csr(a)) begin
      if (ill) n_fp_off[pi]++;
      else n_fp_legal[pi]++;
      if (m_dmode && ill) n_dmode_fp_off++;
      if (m_dmode && !ill) n_dmode_fp_legal++;
    end else if (ill) begin
      n_priv_illegal++;
    end
    if (!ill) begin
      old = m_read(a);
      if (access.resp_rdata !== old) begin
        fail($sformatf("csr %h op %0d read %h, model %h", a, op, access.resp_rdata, old));
      end
      if (write) begin
        case (op)
          CSR_OP_RS: nv = old | wd;
          CSR_OP_RC: nv = old & ~wd;
          default: nv = wd;
        endcase
        fs_before = m_fs;
        m_write(a, nv);
        if (is_fp_csr(a) && fs_before inside {2'd1, 2'd2}) begin
          n_dirty_by_write++;
          if (nv == old) n_dirty_same_value++;
        end
      end
    end
    next_cycle();
    n_ops++;
  endtask

  // A commit cycle of the ROB: flags of the F and D instructions retired ORed into fflags,
  // FS Dirty when one of them writes FP state. The ROB sends flags only with fp_dirty (an
  // instruction that raises a flag writes FP state) and nothing while FS is Off (decode
  // makes F and D instructions illegal then).
  task automatic commit_fp(fflags_t acc, bit dirty);
    if (m_fs == 2'd0) return;
    drive_idle();
    trap.retire_count = 3'(rnd(0, CFG.decode_width));
    trap.fflags_accrue = acc;
    trap.fp_dirty = dirty;
    #0.2ns;
    if (m_fs != 2'd3 && dirty) n_dirty_by_commit++;
    if (acc != 0) n_accrue++;
    m_fflags = m_fflags | acc;
    if (dirty) m_fs = 2'd3;
    next_cycle();
    n_ops++;
  endtask

  // An exception taken to M (medeleg is 0): MPIE = MIE, MIE = 0, MPP = the privilege
  task automatic take_exception();
    if (m_dmode) begin
      // An exception in debug mode changes no trap CSR: the bench leaves debug mode instead
      dret();
      if (m_priv == PRIV_M) return;
    end
    drive_idle();
    trap.trap_valid = 1'b1;
    trap.trap_cause = EXC_ILLEGAL_INSN;
    trap.trap_tval = rng_next(rng);
    trap.trap_epc = {rng_next(rng)[63:1], 1'b0};
    #0.2ns;
    if (trap.target_priv !== PRIV_M) fail("exception not taken to M");
    m_mpie = m_mie;
    m_mie = 1'b0;
    m_mpp = 2'(m_priv);
    m_priv = PRIV_M;
    next_cycle();
    n_ops++;
  endtask

  // mret to the privilege in MPP (written first); MIE = MPIE, MPIE = 1, MPP = U, MPRV
  // cleared below M
  task automatic mret_to(priv_e p);
    xlen_t v;
    if (m_dmode) dret();
    if (m_priv != PRIV_M) take_exception();
    v = m_mstatus();
    v[12:11] = 2'(p);
    access_csr(A_MSTATUS, CSR_OP_RW, v, 1'b1);
    drive_idle();
    trap.xret_valid = 1'b1;
    trap.xret_op = SYS_MRET;
    #0.2ns;
    if (trap.target_priv !== p) fail($sformatf("mret to %0d, target %0d", p, trap.target_priv));
    m_priv = p;
    m_mie = m_mpie;
    m_mpie = 1'b1;
    m_mpp = 2'd0;
    if (p != PRIV_M) m_mprv = 1'b0;
    next_cycle();
    n_ops++;
  endtask

  // Debug entry (a halt request taken at the head): dcsr.prv = the privilege, M privilege
  task automatic enter_debug();
    drive_idle();
    trap.debug_entry = 1'b1;
    trap.debug_cause = DBG_CAUSE_HALTREQ;
    trap.debug_pc = {rng_next(rng)[63:1], 1'b0};
    #0.2ns;
    if (trap.target_priv !== PRIV_M) fail("debug entry not at M privilege");
    m_dprv = m_priv;
    m_priv = PRIV_M;
    m_dmode = 1'b1;
    next_cycle();
    n_ops++;
  endtask

  // dret: back to dcsr.prv; MPRV cleared below M
  task automatic dret();
    drive_idle();
    trap.xret_valid = 1'b1;
    trap.xret_op = SYS_DRET;
    #0.2ns;
    if (trap.target_priv !== m_dprv) fail("dret to another privilege than dcsr.prv");
    m_priv = m_dprv;
    if (m_dprv != PRIV_M) m_mprv = 1'b0;
    m_dmode = 1'b0;
    next_cycle();
    n_ops++;
  endtask

  // mstatus or sstatus written with FS = fs and the other fields as they are (from M)
  task automatic set_fs(bit [1:0] fs, bit through_sstatus);
    xlen_t v;
    if (m_priv != PRIV_M) take_exception();
    v = through_sstatus ? m_sstatus() : m_mstatus();
    v[14:13] = fs;
    access_csr(through_sstatus ? A_SSTATUS : A_MSTATUS, CSR_OP_RW, v, 1'b1);
  endtask

  function automatic xlen_t pick_data();
    case (rnd(
        0, 5
    ))
      0: return '0;
      1: return '1;
      2: return 64'(1) << rnd(0, 63);
      3: return 64'(rnd(0, 255));
      default: return rng_next(rng);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Directed part
  // ---------------------------------------------------------------------------
  task automatic directed();
    csr_addr_t fpa[3];
    fpa = '{A_FFLAGS, A_FRM, A_FCSR};
    // Reset values: mstatus 0xA_0000_0000 (FS Off), sstatus 0x2_0000_0000, misa
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    access_csr(A_SSTATUS, CSR_OP_RS, '0, 1'b0);
    access_csr(A_MISA, CSR_OP_RS, '0, 1'b0);
    if (m_mstatus() != 64'h0000_000A_0000_0000 || m_sstatus() != 64'h0000_0002_0000_0000) begin
      fail("bench: the model's reset values differ from the registers chapter");
    end
    // FS Off: every FP CSR, every operation, read and write, is illegal and changes nothing
    foreach (fpa[k]) begin
      access_csr(fpa[k], CSR_OP_RW, '1, 1'b1);
      access_csr(fpa[k], CSR_OP_RS, '0, 1'b0);
      access_csr(fpa[k], CSR_OP_RS, 64'h1F, 1'b1);
      access_csr(fpa[k], CSR_OP_RC, '1, 1'b1);
      access_csr(fpa[k], CSR_OP_RC, '0, 1'b0);
    end
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    // FS Initial: reads return the reset values 0 and leave FS Initial
    set_fs(2'd1, 1'b0);
    foreach (fpa[k]) access_csr(fpa[k], CSR_OP_RS, '0, 1'b0);
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    // A write makes it Dirty; reserved bits of fcsr, frm and fflags are ignored
    access_csr(A_FCSR, CSR_OP_RW, '1, 1'b1);
    access_csr(A_FCSR, CSR_OP_RS, '0, 1'b0);
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    access_csr(A_SSTATUS, CSR_OP_RS, '0, 1'b0);
    access_csr(A_FFLAGS, CSR_OP_RW, 64'hFFFF_FFFF_FFFF_FFE0, 1'b1);
    access_csr(A_FCSR, CSR_OP_RS, '0, 1'b0);
    access_csr(A_FRM, CSR_OP_RW, 64'hFFFF_FFFF_FFFF_FFF8, 1'b1);
    access_csr(A_FCSR, CSR_OP_RS, '0, 1'b0);
    // Every frm value is kept and published, the reserved ones too
    for (int unsigned f = 0; f < 8; f++) begin
      access_csr(A_FRM, CSR_OP_RW, 64'(f), 1'b1);
      access_csr(A_FCSR, CSR_OP_RS, '0, 1'b0);
    end
    // Every FS value through mstatus and through sstatus, read back from both
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned f = 0; f < 4; f++) begin
        set_fs(2'(f), s != 0);
        access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
        access_csr(A_SSTATUS, CSR_OP_RS, '0, 1'b0);
      end
    end
    // FS Clean: a csrrs / csrrc that writes the value the register holds is a write
    foreach (fpa[k]) begin
      set_fs(2'd2, 1'b0);
      access_csr(fpa[k], CSR_OP_RS, '0, 1'b1);
      access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
      set_fs(2'd2, 1'b1);
      access_csr(fpa[k], CSR_OP_RC, '0, 1'b1);
      access_csr(A_SSTATUS, CSR_OP_RS, '0, 1'b0);
    end
    // misa: F (bit 5) and D (bit 3) set; writes ignored
    access_csr(A_MISA, CSR_OP_RW, '0, 1'b1);
    access_csr(A_MISA, CSR_OP_RC, '1, 1'b1);
    access_csr(A_MISA, CSR_OP_RS, '0, 1'b0);
    // Commit: flags ORed in and FS Dirty; fp_dirty without flags; nothing without fp_dirty
    set_fs(2'd1, 1'b0);
    access_csr(A_FFLAGS, CSR_OP_RS, '0, 1'b0);
    commit_fp(5'b00000, 1'b0);
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    commit_fp(5'b10001, 1'b1);
    access_csr(A_FFLAGS, CSR_OP_RS, '0, 1'b0);
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    set_fs(2'd2, 1'b0);
    commit_fp(5'b00000, 1'b1);
    access_csr(A_SSTATUS, CSR_OP_RS, '0, 1'b0);
    set_fs(2'd1, 1'b1);
    commit_fp(5'b00110, 1'b1);
    commit_fp(5'b01000, 1'b1);
    access_csr(A_FCSR, CSR_OP_RS, '0, 1'b0);
    // FS Off in S and in U: the FP CSRs are illegal there too
    set_fs(2'd0, 1'b0);
    mret_to(PRIV_S);
    foreach (fpa[k]) access_csr(fpa[k], CSR_OP_RS, '0, 1'b0);
    access_csr(A_SSTATUS, CSR_OP_RS, '0, 1'b0);
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    mret_to(PRIV_U);
    foreach (fpa[k]) access_csr(fpa[k], CSR_OP_RW, pick_data(), 1'b1);
    access_csr(A_SSTATUS, CSR_OP_RS, '0, 1'b0);
    // ... and in debug mode, entered from U
    enter_debug();
    foreach (fpa[k]) access_csr(fpa[k], CSR_OP_RS, '0, 1'b0);
    set_fs(2'd2, 1'b0);
    foreach (fpa[k]) access_csr(fpa[k], CSR_OP_RW, pick_data(), 1'b1);
    access_csr(A_MSTATUS, CSR_OP_RS, '0, 1'b0);
    dret();
    take_exception();
  endtask

  // ---------------------------------------------------------------------------
  // Random part
  // ---------------------------------------------------------------------------
  task automatic random_op();
    int unsigned pick;
    csr_addr_t a;
    csr_op_e op;
    bit write;
    xlen_t wd;
    pick = rnd(0, 99);
    if (pick < 60) begin
      case (rnd(
          0, 9
      ))
        0, 1, 2: a = A_FFLAGS;
        3, 4: a = A_FRM;
        5, 6: a = A_FCSR;
        7: a = A_MSTATUS;
        8: a = A_SSTATUS;
        default: a = A_MISA;
      endcase
      op = csr_op_e'(rnd(0, 2));
      write = op == CSR_OP_RW || chance(70);
      wd = write ? pick_data() : '0;
      // mstatus writes from M keep MPP and the FS mix of the test mostly
      access_csr(a, op, wd, write);
    end else if (pick < 78) begin
      commit_fp(chance(60) ? fflags_t'(rnd(1, 31)) : '0, 1'b1);
    end else if (pick < 82) begin
      commit_fp('0, 1'b0);
    end else if (pick < 88) begin
      set_fs(2'(rnd(0, 3)), chance(50));
    end else if (pick < 92) begin
      mret_to(priv_e'(chance(50) ? PRIV_S : PRIV_U));
    end else if (pick < 94) begin
      take_exception();
    end else if (pick < 96) begin
      if (m_dmode) dret();
      else enter_debug();
    end else begin
      drive_idle();
      next_cycle();
    end
  endtask

  initial begin : p_main
    rng = SEED;
    cycle = 0;
    n_ops = 0;
    n_dirty_by_write = 0;
    n_dirty_same_value = 0;
    n_dirty_by_commit = 0;
    n_accrue = 0;
    n_priv_illegal = 0;
    n_fp_off = '{0, 0, 0};
    n_fp_legal = '{0, 0, 0};
    n_fs_written = '{0, 0, 0, 0};
    m_priv = PRIV_M;
    m_dmode = 1'b0;
    m_dprv = PRIV_M;
    n_dmode_fp_off = 0;
    n_dmode_fp_legal = 0;
    {m_sie, m_mie, m_spie, m_mpie, m_spp, m_mprv, m_sum, m_mxr, m_tvm, m_tw, m_tsr} = '0;
    m_mpp = 2'd0;
    m_fs = 2'd0;
    m_fflags = '0;
    m_frm = '0;
    drive_idle();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.2ns rst_n = 1'b1;
    next_cycle();
    directed();
    for (int unsigned i = 0; i < OPS; i++) random_op();
    $display("tb_csr_fp CONFIG=%0d: %0d operations in %0d cycles", CONFIG, n_ops, cycle);
    $display("  FP CSR accesses legal U/S/M %0d/%0d/%0d, with FS Off U/S/M %0d/%0d/%0d",
             n_fp_legal[0], n_fp_legal[1], n_fp_legal[2], n_fp_off[0], n_fp_off[1], n_fp_off[2]);
    $display("  FS made Dirty: %0d by writes (%0d of an unchanged value), %0d at commit",
             n_dirty_by_write, n_dirty_same_value, n_dirty_by_commit);
    $display("  %0d commit cycles with flags; FS written 0/1/2/3: %0d/%0d/%0d/%0d;", n_accrue,
             n_fs_written[0], n_fs_written[1], n_fs_written[2], n_fs_written[3]);
    $display("  %0d status accesses below their privilege; in debug mode %0d FP CSR accesses",
             n_priv_illegal, n_dmode_fp_legal);
    $display("  with FS on, %0d with FS Off", n_dmode_fp_off);
    for (int unsigned p = 0; p < 3; p++) begin
      if (n_fp_off[p] == 0 || n_fp_legal[p] == 0) fail("an FP CSR access case never happened");
    end
    if (n_dirty_by_write == 0 || n_dirty_same_value == 0 || n_dirty_by_commit == 0 ||
        n_accrue == 0 || n_priv_illegal == 0 || n_dmode_fp_off == 0 || n_dmode_fp_legal == 0) begin
      fail("an FS or accrual case never happened");
    end
    foreach (n_fs_written[f]) if (n_fs_written[f] == 0) fail("an FS value was never written");
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
