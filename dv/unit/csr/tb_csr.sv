// Unit test of the trap and CSR unit (wh_csr) with the performance monitor (wh_pmu).
//
// A reference model written from the privileged architecture and the registers chapter
// holds every CSR: an access table (implemented addresses, privilege from address bits
// 9:8, read-only from bits 11:10, debug-only CSRs, satp with TVM, counter enables), the
// write masks and WARL rules of each register, trap entry with medeleg / mideleg
// delegation and vectored targets, mret / sret / dret, debug entry, interrupt selection
// and priority, wfi wake-up, the bus-error record, the FP state (fflags, frm, fcsr, FS with
// its accrual at commit and the FS-Off access rule), and the counters (mcycle, minstret with
// its writer not counted, mhpmcounter3..10 with the event table and their writer not
// counted by events 2, 81 and 67, mcountinhibit, stopcount: for mcycle by the cycle's debug
// mode, for the event counts by the one registered with them). The bench drives random
// CSR accesses in every privilege mode and in debug mode (privilege changes through traps
// and xRETs), SFENCE.VMA with a busy MMU, trap events, interrupt inputs, halt requests,
// bus errors, time and performance events on fixed seeds, and checks each response, each
// redirect target and, every cycle, the outputs to the ROB, the status outputs and the
// debug outputs.
module tb_csr;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_common_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned OPS = 60000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam longint unsigned SEED = 64'h0C5B_5EED_0000_0006;
  localparam vaddr_t DM_HALT = 64'h0000_0000_0000_0800;
  localparam vaddr_t DM_EXC = 64'h0000_0000_0000_0808;
  localparam xlen_t HART_ID = 64'h0000_0000_0000_0003;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  xlen_t mtime;
  logic irq_m_ext, irq_s_ext, irq_m_timer, irq_m_soft, debug_req;
  logic bus_err_valid, bus_err_refill;
  line_addr_t bus_err_line;
  logic debug_mode, debug_halted;

  wh_trap_if trap ();
  wh_csr_access_if access ();
  wh_csr_status_if status ();
  wh_sfence_if sfence ();
  wh_pmu_csr_if pmu ();
  wh_perf_if perf ();
  // Kill, issue and commit inputs of the monitor (misprediction restarts): idle here; the
  // restart measurement is checked at the top level against the bench's measurement
  wh_branch_if branch ();
  wh_issue_if issue ();
  wh_commit_if #(.WIDTH(CFG.decode_width)) commit ();
  wh_flush_if flush ();

  wh_csr #(
      .CFG              (CFG),
      .DM_HALT_ADDR     (DM_HALT),
      .DM_EXCEPTION_ADDR(DM_EXC)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hart_id       (HART_ID),
      .core_mtime    (mtime),
      .irq_m_ext     (irq_m_ext),
      .irq_s_ext     (irq_s_ext),
      .irq_m_timer   (irq_m_timer),
      .irq_m_soft    (irq_m_soft),
      .debug_req     (debug_req),
      .bus_err_valid (bus_err_valid),
      .bus_err_refill(bus_err_refill),
      .bus_err_line  (bus_err_line),
      // AXI protocol violations are not driven by this bench (bus interface benches)
      .proto_err_valid(1'b0),
      .proto_err_cause(wh_core_pkg::BUSERR_WRITEBACK),
      .proto_err_id  ('0),
      .proto_err_more(1'b0),
      .debug_mode    (debug_mode),
      .debug_halted  (debug_halted),
      .trap          (trap),
      .access        (access),
      .status        (status),
      .sfence        (sfence),
      .pmu           (pmu)
  );

  wh_pmu #(
      .CFG(CFG)
  ) u_pmu (
      .clk  (clk),
      .rst_n(rst_n),
      .perf  (perf),
      .csr   (pmu),
      .branch(branch),
      .issue (issue),
      .commit(commit),
      .flush (flush)
  );

  initial begin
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
  end



  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  longint unsigned rng;
  int cycle;
  int unsigned m_priv;            // 0 U, 1 S, 3 M
  bit m_dmode;
  bit m_sie, m_mie, m_spie, m_mpie, m_spp, m_mprv, m_sum, m_mxr, m_tvm, m_tw, m_tsr;
  int unsigned m_mpp;
  int unsigned m_fs;              // mstatus.FS: 0 Off, 1 Initial, 2 Clean, 3 Dirty
  logic [4:0] m_fflags;
  logic [2:0] m_frm;
  xlen_t m_mtvec, m_stvec, m_medeleg, m_mideleg, m_mie_r;
  logic [10:0] m_mcounteren, m_scounteren;
  xlen_t m_mscratch, m_sscratch, m_mepc, m_sepc, m_mtval, m_stval, m_dpc;
  xlen_t m_dscratch0, m_dscratch1;
  bit k_mscratch, k_sscratch, k_mepc, k_sepc, k_mtval, k_stval, k_dpc, k_ds0, k_ds1;
  xlen_t m_mcause, m_scause;
  bit m_ssip, m_stip, m_seip;
  xlen_t m_satp;
  bit m_ebm, m_ebs, m_ebu, m_stopcount, m_step;
  logic [2:0] m_dcause;
  int unsigned m_dprv;
  logic [4:0] m_mwhctl;
  bit m_be_valid, m_be_ovf, m_be_refill;
  line_addr_t m_be_line;
  bit m_halted;
  // Counters
  xlen_t m_mcycle, m_minstret;
  xlen_t m_hpm[8];
  xlen_t m_event[8];             // mhpmevent: OF, MINH, SINH, UINH, EVENT
  logic [10:0] m_inhibit;
  bit m_skip;
  bit m_hpm_skip[8];             // mhpmcounterN written: its writer's retirement not counted
  bit m_hpm_fskip[8];            // mhpmcounterN written: its writer's flush not counted
  bit m_stop_q;                  // debug mode with stopcount, registered with the events
  bit m_lcofip;                  // mip.LCOFIP
  bit m_lcof_pend;               // an overflow of the last cycle: LCOFIP set at this one's end
  bit of_check_pending;
  int unsigned m_cpriv_q;        // counting privilege registered with the events
  perf_frontend_t perf_frontend_q;
  perf_lsu_t perf_lsu_q;
  perf_dcache_t perf_dcache_q;
  perf_execute_t perf_execute_q;
  perf_mmu_t perf_mmu_q;
  // Triggers (registers chapter, "Triggers"): tselect and the mcontrol6 fields kept
  int unsigned m_tsel;
  bit m_t_en[4], m_t_dmode[4], m_t_dbg[4], m_t_chain[4];
  int unsigned m_t_match[4];
  bit m_t_m[4], m_t_s[4], m_t_u[4], m_t_x[4], m_t_st[4], m_t_ld[4];
  xlen_t m_tdata2[4];
  perf_rob_t perf_rob_q;         // the monitor's registered copy
  perf_issue_t perf_issue_q;
  perf_rename_t perf_rename_q;
  perf_decode_t perf_decode_q;
  // Registered outputs expected in the next cycle
  bit exp_irq_pending;
  logic [4:0] exp_irq_cause;
  bit exp_wfi_wakeup;
  bit sq_empty_in;
  int sf_busy_cycles;

  // Coverage
  int unsigned n_access, n_illegal, n_writes, n_traps_m, n_traps_s, n_vectored, n_debug;
  int unsigned n_mret, n_sret, n_dret, n_sfence, n_sfence_illegal, n_be, n_ovf;
  int unsigned n_cnt_denied, n_priv_low, n_ro_write, n_dbg_only, n_tvm;
  int unsigned n_priv_u_access, n_priv_s_access, n_dmode_access;
  int unsigned n_fp_off, n_fp_access, n_fp_accrue, n_fp_dirty_set;

  function automatic bit chance(int unsigned pct);
    return rng_chance(rng, pct);
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return rng_range(rng, lo, hi);
  endfunction

  task automatic fail(string msg);
    tb_fail($sformatf("cycle %0d: %s", cycle, msg));
  endtask

  // ---------------------------------------------------------------------------
  // Access table (privileged architecture, chapter "Control and Status Registers",
  // and the registers chapter's list of implemented addresses)
  // ---------------------------------------------------------------------------
  function automatic bit m_exists(csr_addr_t a);
    if (a inside {12'h001, 12'h002, 12'h003}) return 1'b1;  // fflags, frm, fcsr
    if (a inside {12'h100, 12'h104, 12'h105, 12'h106, 12'h10A, 12'h140, 12'h141, 12'h142,
                  12'h143, 12'h144, 12'h180})
      return 1'b1;
    if (a inside {[12'h300 : 12'h306], 12'h30A, 12'h320, [12'h323 : 12'h33F], [12'h340 : 12'h344]})
      return 1'b1;
    if (a >= 12'h3A0 && a <= 12'h3AE && !a[0]) return 1'b1;  // even pmpcfg (RV64)
    if (a >= 12'h3B0 && a <= 12'h3EF) return 1'b1;  // pmpaddr0..63
    if (a inside {[12'h7B0 : 12'h7B3], 12'h7C0, 12'h7C1}) return 1'b1;
    if (a == 12'hDA0) return 1'b1;  // scountovf
    if (a >= 12'h7A0 && a <= 12'h7A4) return 1'b1;  // tselect, tdata1..3, tinfo
    if (a == 12'hB00 || (a >= 12'hB02 && a <= 12'hB1F)) return 1'b1;
    if (a >= 12'hC00 && a <= 12'hC1F) return 1'b1;
    if (a >= 12'hF11 && a <= 12'hF15) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit counter_enabled(logic [10:0] en, int unsigned idx);
    return idx < 11 && en[idx];
  endfunction

  // 0 legal, else the reason (for coverage)
  function automatic int m_illegal(csr_addr_t a, bit write);
    if (!m_exists(a)) return 1;
    if (m_priv < int'(a[9:8])) return 2;
    if (write && a[11:10] == 2'b11) return 3;
    if (a >= 12'h7B0 && a <= 12'h7BF && !m_dmode) return 4;
    if (a == 12'h180 && m_priv == 1 && m_tvm) return 5;
    if (a >= 12'hC00 && a <= 12'hC1F) begin
      int unsigned idx;
      idx = int'(a[4:0]);
      if (m_priv == 1 && !counter_enabled(m_mcounteren, idx)) return 6;
      if (m_priv == 0 && !(counter_enabled(
              m_mcounteren, idx
          ) && counter_enabled(
              m_scounteren, idx
          )))
        return 6;
    end
    if (a inside {12'h001, 12'h002, 12'h003} && m_fs == 0) return 7;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Register values
  // ---------------------------------------------------------------------------
  function automatic xlen_t m_mstatus();
    xlen_t v;
    v = '0;
    v[1] = m_sie;
    v[3] = m_mie;
    v[5] = m_spie;
    v[7] = m_mpie;
    v[8] = m_spp;
    v[12:11] = 2'(m_mpp);
    v[17] = m_mprv;
    v[18] = m_sum;
    v[19] = m_mxr;
    v[20] = m_tvm;
    v[21] = m_tw;
    v[22] = m_tsr;
    v[14:13] = 2'(m_fs);
    v[33:32] = 2'd2;            // UXL = 64
    v[35:34] = 2'd2;            // SXL = 64
    v[63] = m_fs == 3;          // SD: FS dirty (VS and XS are 0)
    return v;
  endfunction

  // sstatus: SIE, SPIE, UBE, SPP, VS, FS, XS, SUM, MXR, UXL, SD
  localparam xlen_t SSTATUS_VIEW = 64'h8000_0003_000D_E762;

  function automatic xlen_t m_mip(bit rmw);
    xlen_t v;
    v = '0;
    v[1] = m_ssip;
    v[3] = irq_m_soft;
    v[5] = m_stip;
    v[7] = irq_m_timer;
    v[9] = m_seip || (!rmw && irq_s_ext);
    v[11] = irq_m_ext;
    v[13] = m_lcofip;
    v[16] = m_be_valid;
    return v;
  endfunction

  function automatic xlen_t m_dcsr();
    xlen_t v;
    v = '0;
    v[31:28] = 4'd4;
    v[15] = m_ebm;
    v[13] = m_ebs;
    v[12] = m_ebu;
    v[10] = m_stopcount;
    v[8:6] = m_dcause;
    v[4] = 1'b1;                // mprven
    v[2] = m_step;
    v[1:0] = 2'(m_dprv);
    return v;
  endfunction

  // Read value; known = 0 for a data register never written
  function automatic xlen_t m_read(csr_addr_t a, bit rmw, output bit known);
    known = 1'b1;
    if (a == 12'h001) return 64'(m_fflags);
    if (a == 12'h002) return 64'(m_frm);
    if (a == 12'h003) return {56'd0, m_frm, m_fflags};
    if (a == 12'h100) return m_mstatus() & SSTATUS_VIEW;
    if (a == 12'h104) return m_mie_r & m_mideleg;
    if (a == 12'h105) return m_stvec;
    if (a == 12'h106) return 64'(m_scounteren);
    if (a == 12'h140) begin
      known = k_sscratch;
      return m_sscratch;
    end
    if (a == 12'h141) begin
      known = k_sepc;
      return m_sepc;
    end
    if (a == 12'h142) return m_scause;
    if (a == 12'h143) begin
      known = k_stval;
      return m_stval;
    end
    if (a == 12'h144) return m_mip(rmw) & m_mideleg;
    if (a == 12'h180) return m_satp;
    if (a == 12'h300) return m_mstatus();
    if (a == 12'h301) return 64'h8000_0000_0014_112D;  // RV64 A C D F I M S U
    if (a == 12'h302) return m_medeleg;
    if (a == 12'h303) return m_mideleg;
    if (a == 12'h304) return m_mie_r;
    if (a == 12'h305) return m_mtvec;
    if (a == 12'h306) return 64'(m_mcounteren);
    if (a == 12'h320) return 64'(m_inhibit);
    if (a >= 12'h323 && a <= 12'h32A) return m_event[3'(a-12'h323)];
    if (a == 12'hDA0) begin
      // OF bits of mhpmevent3..10; in S-mode only those mcounteren gives to S
      xlen_t v;
      v = '0;
      for (int k = 0; k < 8; k++) v[3+k] = m_event[k][63];
      if (m_priv == 1 && !m_dmode) v = v & 64'(m_mcounteren);
      return v;
    end
    if (a == 12'h340) begin
      known = k_mscratch;
      return m_mscratch;
    end
    if (a == 12'h341) begin
      known = k_mepc;
      return m_mepc;
    end
    if (a == 12'h342) return m_mcause;
    if (a == 12'h343) begin
      known = k_mtval;
      return m_mtval;
    end
    if (a == 12'h344) return m_mip(rmw);
    if (a == 12'h7B0) return m_dcsr();
    if (a == 12'h7B1) begin
      known = k_dpc;
      return m_dpc;
    end
    if (a == 12'h7B2) begin
      known = k_ds0;
      return m_dscratch0;
    end
    if (a == 12'h7B3) begin
      known = k_ds1;
      return m_dscratch1;
    end
    if (a == 12'h7C0) return 64'(m_mwhctl);
    if (a == 12'h7C1) begin
      xlen_t v;
      v = '0;
      v[0] = m_be_valid;
      v[1] = m_be_ovf;
      v[2] = m_be_refill;
      v[39:6] = m_be_line;
      return v;
    end
    if (a == 12'hB00 || a == 12'hC00) return m_mcycle;
    if (a == 12'hC01) return mtime;
    if (a == 12'hB02 || a == 12'hC02) return m_minstret;
    if ((a >= 12'hB03 && a <= 12'hB0A) || (a >= 12'hC03 && a <= 12'hC0A)) begin
      return m_hpm[3'(a[4:0]-5'd3)];
    end
    if (a == 12'hF14) return HART_ID;
    if (a == 12'h7A0) return 64'(m_tsel);
    if (a == 12'h7A1) return m_tdata1(m_tsel);
    if (a == 12'h7A2) return m_tdata2[m_tsel];
    if (a == 12'h7A4) return 64'h0100_8040;
    return '0;  // other implemented addresses read 0
  endfunction

  // Counter write pending for the end of this cycle (the monitor's write port)
  bit cnt_wr;
  csr_addr_t cnt_wr_addr;
  xlen_t cnt_wr_data;

  function automatic xlen_t m_tdata1(int unsigned t);
    xlen_t v;
    v = '0;
    v[59] = m_t_dmode[t];
    if (!m_t_en[t]) begin
      v[63:60] = 4'd15;
      return v;
    end
    v[63:60] = 4'd6;
    v[15:12] = m_t_dbg[t] ? 4'd1 : 4'd0;
    v[11] = m_t_chain[t];
    v[10:7] = 4'(m_t_match[t]);
    v[6] = m_t_m[t];
    v[4] = m_t_s[t];
    v[3] = m_t_u[t];
    v[2] = m_t_x[t];
    v[1] = m_t_st[t];
    v[0] = m_t_ld[t];
    return v;
  endfunction

  // Writes of the trigger registers; a dmode trigger is written only in debug mode
  task automatic m_write_trig(csr_addr_t a, xlen_t v);
    int unsigned t;
    bit ok;
    t = m_tsel;
    ok = m_dmode || !m_t_dmode[t];
    if (a == 12'h7A0 && v < 4) m_tsel = int'(v[1:0]);
    if (a == 12'h7A2 && ok) m_tdata2[t] = v;
    if (a == 12'h7A1 && ok) begin
      m_t_dmode[t] = m_dmode && v[59];
      m_t_en[t] = v[63:60] == 4'd6;
      m_t_dbg[t] = m_t_en[t] && m_t_dmode[t] && v[15:12] == 4'd1;
      m_t_chain[t] = m_t_en[t] && (t == 0 || t == 2) && v[11];
      m_t_match[t] = (m_t_en[t] && v[10:7] <= 4'd3) ? int'(v[10:7]) : 0;
      m_t_m[t] = m_t_en[t] && v[6];
      m_t_s[t] = m_t_en[t] && v[4];
      m_t_u[t] = m_t_en[t] && v[3];
      m_t_x[t] = m_t_en[t] && v[2];
      m_t_st[t] = m_t_en[t] && v[1];
      m_t_ld[t] = m_t_en[t] && v[0];
    end
  endtask

  // The configuration the units see: qualified by the mode, debug mode and, for an
  // M-mode breakpoint, mstatus.MIE; the compare mask of equal and NAPOT
  task automatic check_trig_status();
    for (int t = 0; t < 4; t++) begin
      bit mode_ok;
      xlen_t mask;
      trig_cfg_t c;
      mode_ok = (m_priv == 3) ? (m_t_m[t] && (m_t_dbg[t] || m_mie)) :
          (m_priv == 1) ? m_t_s[t] : m_t_u[t];
      mode_ok = mode_ok && m_t_en[t] && !m_dmode;
      mask = '1;
      if (m_t_match[t] == 1) begin
        int lz;
        lz = 64;
        for (int b = 63; b >= 0; b--) if (!m_tdata2[t][b]) lz = b;
        mask = (lz >= 63) ? '0 : ~((64'd2 << lz) - 64'd1);
      end
      c = status.trig[t];
      if (c.exec != (mode_ok && m_t_x[t]) || c.load != (mode_ok && m_t_ld[t]) ||
          c.store != (mode_ok && m_t_st[t]) || int'(c.match) != m_t_match[t] ||
          c.chain != m_t_chain[t] || c.action_debug != m_t_dbg[t] ||
          c.tdata2 != m_tdata2[t] || c.mask != mask) begin
        fail($sformatf("trigger %0d configuration differs from the model", t));
      end
    end
  endtask

  task automatic m_write(csr_addr_t a, xlen_t v);
    if (a >= 12'h7A0 && a <= 12'h7A4) begin
      m_write_trig(a, v);
      return;
    end
    unique case (a)
      // A write of the FP state makes it Dirty
      12'h001: begin
        m_fflags = v[4:0];
        m_fs = 3;
      end
      12'h002: begin
        m_frm = v[2:0];
        m_fs = 3;
      end
      12'h003: begin
        m_fflags = v[4:0];
        m_frm = v[7:5];
        m_fs = 3;
      end
      12'h300, 12'h100: begin
        bit m;
        m = a == 12'h300;
        m_sie = v[1];
        m_spie = v[5];
        m_spp = v[8];
        m_sum = v[18];
        m_mxr = v[19];
        m_fs = int'(v[14:13]);
        if (m) begin
          m_mie = v[3];
          m_mpie = v[7];
          if (v[12:11] != 2'd2) m_mpp = int'(v[12:11]);  // WARL: 2 keeps the old value
          m_mprv = v[17];
          m_tvm = v[20];
          m_tw = v[21];
          m_tsr = v[22];
        end
      end
      12'h104: m_mie_r = (m_mie_r & ~m_mideleg) | (v & m_mideleg);
      12'h304: m_mie_r = v & 64'h1_2AAA;
      12'h105: m_stvec = {v[63:2], 1'b0, v[0]};
      12'h305: m_mtvec = {v[63:2], 1'b0, v[0]};
      12'h106: m_scounteren = v[10:0];
      12'h306: m_mcounteren = v[10:0];
      12'h140: begin
        m_sscratch = v;
        k_sscratch = 1'b1;
      end
      12'h340: begin
        m_mscratch = v;
        k_mscratch = 1'b1;
      end
      12'h141: begin
        m_sepc = {v[63:1], 1'b0};
        k_sepc = 1'b1;
      end
      12'h341: begin
        m_mepc = {v[63:1], 1'b0};
        k_mepc = 1'b1;
      end
      12'h142: m_scause = v & 64'h8000_0000_0000_001F;
      12'h342: m_mcause = v & 64'h8000_0000_0000_001F;
      12'h143: begin
        m_stval = v;
        k_stval = 1'b1;
      end
      12'h343: begin
        m_mtval = v;
        k_mtval = 1'b1;
      end
      12'h144: begin
        if (m_mideleg[1]) m_ssip = v[1];
        if (m_mideleg[13]) m_lcofip = v[13];
      end
      12'h344: begin
        m_ssip = v[1];
        m_stip = v[5];
        m_seip = v[9];
        m_lcofip = v[13];
      end
      12'h302: m_medeleg = v & 64'hB3FF;
      12'h303: m_mideleg = v & 64'h2222;
      12'h180: if (v[63:60] == 4'd0 || v[63:60] == 4'd8) m_satp = v & 64'hFFFF_F000_0FFF_FFFF;
      12'h7B0: begin
        m_ebm = v[15];
        m_ebs = v[13];
        m_ebu = v[12];
        m_stopcount = v[10];
        m_step = v[2];
        if (v[1:0] != 2'd2) m_dprv = int'(v[1:0]);
      end
      12'h7B1: begin
        m_dpc = {v[63:1], 1'b0};
        k_dpc = 1'b1;
      end
      12'h7B2: begin
        m_dscratch0 = v;
        k_ds0 = 1'b1;
      end
      12'h7B3: begin
        m_dscratch1 = v;
        k_ds1 = 1'b1;
      end
      12'h7C0: m_mwhctl = v[4:0];
      12'h7C1: begin
        // A write with bit 0 clear clears the whole register
        if (!v[0]) begin
          m_be_valid = 1'b0;
          m_be_ovf = 1'b0;
          m_be_refill = 1'b0;
          m_be_line = '0;
        end
      end
      12'h320: m_inhibit = v[10:0] & 11'h7FD;
      default: begin
        if ((a >= 12'h323 && a <= 12'h32A)) begin
          m_event[3'(a-12'h323)] = v & 64'hF000_0000_0000_00FF;
        end
        if (a == 12'hB00 || a == 12'hB02 || (a >= 12'hB03 && a <= 12'hB0A)) begin
          cnt_wr = 1'b1;
          cnt_wr_addr = a;
          cnt_wr_data = v;
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt selection (privileged architecture, "Machine Interrupt Registers": priority
  // MEI, MSI, MTI, SEI, SSI, STI; the local bus-error interrupt 16 above them; M-level
  // interrupts before S-level ones)
  // ---------------------------------------------------------------------------
  function automatic void m_irq(output bit take, output logic [4:0] cause, output bit wake);
    xlen_t pend, mset, sset;
    bit m_ok, s_ok;
    int unsigned order[8];
    order = '{16, 11, 3, 7, 9, 1, 5, 13};
    pend = m_mip(1'b0) & m_mie_r;
    wake = (pend != 0) || debug_req;
    m_ok = m_priv != 3 || m_mie;
    s_ok = m_priv == 0 || (m_priv == 1 && m_sie);
    mset = (m_ok && !m_dmode && !m_step) ? pend & ~m_mideleg : '0;
    sset = (s_ok && !m_dmode && !m_step && m_priv != 3) ? pend & m_mideleg : '0;
    take = 1'b0;
    cause = '0;
    foreach (order[k]) begin
      if (!take && mset[order[k]]) begin
        take = 1'b1;
        cause = 5'(order[k]);
      end
    end
    foreach (order[k]) begin
      if (!take && sset[order[k]]) begin
        take = 1'b1;
        cause = 5'(order[k]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Event table of the counters (the performance monitor's event numbers)
  // ---------------------------------------------------------------------------
  function automatic int unsigned m_event_count(logic [7:0] e);
    unique case (e)
      8'd1: return 1;
      8'd2: return int'(perf_rob_q.insn_committed);
      8'd3: return int'(perf_issue_q.issued);
      8'd8: return int'(perf_rename_q.pairs_formed);
      8'd9: return int'(perf_rob_q.pairs_committed);
      8'd10: return int'(perf_decode_q.refuse_cycle);
      8'd15: return int'(perf_decode_q.refuse_harmful);
      8'd16: return int'(perf_rename_q.pointers_rejected);
      8'd17: return int'(perf_issue_q.pair_split);
      8'd20: return int'(perf_issue_q.replay_dcache_miss);
      8'd24: return int'(perf_execute_q.replay_squashed);
      8'd31: return int'(perf_dcache_q.secondary_miss);
      8'd36: return int'(perf_lsu_q.io_access);
      8'd50: return int'(perf_frontend_q.if2_redirect);
      8'd56: return int'(perf_rename_q.dispatch_stall_rob);
      8'd57: return int'(perf_rename_q.dispatch_stall_iq);
      8'd58: return int'(perf_rename_q.dispatch_stall_lq);
      8'd59: return int'(perf_rename_q.dispatch_stall_sq);
      8'd60: return int'(perf_rename_q.dispatch_stall_preg);
      8'd61: return int'(perf_rename_q.dispatch_stall_checkpoint);
      8'd64: return int'(perf_rob_q.order_violation_flush);
      8'd65: return int'(perf_rob_q.exception);
      8'd66: return int'(perf_rob_q.interrupt);
      8'd67: return int'(perf_rob_q.flush);
      8'd68: return int'(perf_rob_q.loads_committed);
      8'd69: return int'(perf_rob_q.stores_committed);
      8'd80: return W;
      8'd81: return int'(perf_rob_q.insn_committed);
      8'd82: return int'(perf_rob_q.removed) + (perf_rob_q.recovery ? td_empty() : 0);
      8'd83: return (!perf_rob_q.recovery && !td_backend()) ? td_empty() : 0;
      8'd84: return (!perf_rob_q.recovery && td_backend() && td_memory()) ? td_empty() : 0;
      8'd85: return (!perf_rob_q.recovery && td_backend() && !td_memory()) ? td_empty() : 0;
      default: return 0;
    endcase
  endfunction

  // Top-down slots (registers chapter, "Top-down slots"): the empty dispatch slots of the
  // cycle, whether a back-end resource stopped dispatch, and whether that is memory bound
  function automatic int unsigned td_empty();
    return W - int'(perf_rob_q.dispatched);
  endfunction

  function automatic bit td_backend();
    return perf_rename_q.dispatch_stall_rob || perf_rename_q.dispatch_stall_iq ||
        perf_rename_q.dispatch_stall_lq || perf_rename_q.dispatch_stall_sq ||
        perf_rename_q.dispatch_stall_preg || perf_rename_q.dispatch_stall_checkpoint;
  endfunction

  function automatic bit td_memory();
    return perf_rob_q.head_mem_wait || perf_rename_q.dispatch_stall_lq ||
        perf_rename_q.dispatch_stall_sq;
  endfunction

  // Mode filter of mhpmevent (Sscofpmf) for the registered counting privilege
  function automatic bit mode_inhibited(xlen_t ev, int unsigned p);
    return (p == 3 && ev[62]) || (p == 1 && ev[61]) || (p == 0 && ev[60]);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle structure: drive -> settle (combinational checks; registered expectations taken
  // from the state of the cycle) -> model updates of the cycle -> end_cycle
  // ---------------------------------------------------------------------------
  bit dmode_pre;
  int unsigned priv_pre;
  bit ev_dbg_enter;
  bit ev_dret;
  bit entry_wait_q;

  task automatic settle_step();
    bit take, wake;
    logic [4:0] cause;
    #0.2ns;
    // The unit registers irq_pending, irq_cause and wfi_wakeup from this cycle's state
    m_irq(take, cause, wake);
    exp_irq_pending = take;
    exp_irq_cause = cause;
    exp_wfi_wakeup = wake;
    dmode_pre = m_dmode;
    priv_pre = m_priv;
  endtask

  task automatic end_cycle_step();
    bit stop;
    int unsigned inc;
    bit [7:0] hpm_on;
    // Debug halted: set once the entry and its flush cycle are past and the SQ is empty
    if (ev_dret) begin
      m_halted = 1'b0;
    end else if (dmode_pre && !entry_wait_q && !ev_dbg_enter && sq_empty_in) begin
      m_halted = 1'b1;
    end
    entry_wait_q = ev_dbg_enter;
    ev_dbg_enter = 1'b0;
    ev_dret = 1'b0;
    // Bus-error record, after a clearing write of the same cycle
    if (bus_err_valid) begin
      n_be++;
      if (m_be_valid) begin
        m_be_ovf = 1'b1;
      end else begin
        m_be_valid = 1'b1;
        m_be_refill = bus_err_refill;
        m_be_line = bus_err_line;
      end
    end
    // Counters: the write of the cycle wins over the increment. stopcount applies to
    // mcycle with the debug mode of this cycle, and to the counts of the registered events
    // (retirements among them) with the debug mode registered with them, as the counting
    // privilege: a retirement is counted by the mode its instruction retired in
    stop = dmode_pre && m_stopcount_pre;
    if (cnt_wr && cnt_wr_addr == 12'hB00) m_mcycle = cnt_wr_data;
    else if (!m_inhibit_pre[0] && !stop) m_mcycle++;
    inc = int'(perf_rob_q.insn_committed);
    if (m_skip && inc != 0) inc--;
    if (cnt_wr && cnt_wr_addr == 12'hB02) m_minstret = cnt_wr_data;
    else if (!m_inhibit_pre[2] && !m_stop_q) m_minstret += 64'(inc);
    if (cnt_wr && cnt_wr_addr == 12'hB02) m_skip = 1'b1;
    else if (perf_rob_q.insn_committed != 0) m_skip = 1'b0;
    // An overflow of the last cycle sets LCOFIP now, after this cycle's software write
    if (m_lcof_pend) m_lcofip = 1'b1;
    m_lcof_pend = 1'b0;
    for (int k = 0; k < 8; k++) begin
      hpm_on[k] = !m_inhibit_pre[3+k] && !m_stop_q && !mode_inhibited(m_event_pre[k], m_cpriv_q);
    end
    for (int k = 0; k < 8; k++) begin
      if (cnt_wr && cnt_wr_addr == 12'hB03 + 12'(k)) begin
        m_hpm[k] = cnt_wr_data;
      end else if (hpm_on[k]) begin
        logic [64:0] sum;
        int unsigned n;
        n = m_event_count(m_event_pre[k][7:0]);
        // The writer of this counter is not counted by its retirement events (2 and 81):
        // its retirement is the first nonzero retire count after the write, as for minstret
        if (m_hpm_skip[k] && m_event_pre[k][7:0] inside {8'd2, 8'd81} &&
            perf_rob_q.insn_committed != 0) begin
          n--;
        end
        // Nor by event 67: its flush at commit is the first flush record after the write
        if (m_hpm_fskip[k] && m_event_pre[k][7:0] == 8'd67) begin
          n = 0;
        end
        sum = {1'b0, m_hpm[k]} + 65'(n);
        m_hpm[k] = sum[63:0];
        if (sum[64]) begin
          // Overflow: OF set (after a write of this cycle); an interrupt request if OF was 0
          n_ovf++;
          if (!m_event_pre[k][63]) m_lcof_pend = 1'b1;
          m_event[k][63] = 1'b1;
        end
      end
    end
    for (int k = 0; k < 8; k++) begin
      if (cnt_wr && cnt_wr_addr == 12'hB03 + 12'(k)) m_hpm_skip[k] = 1'b1;
      else if (perf_rob_q.insn_committed != 0) m_hpm_skip[k] = 1'b0;
      if (cnt_wr && cnt_wr_addr == 12'hB03 + 12'(k)) m_hpm_fskip[k] = 1'b1;
      else if (perf_rob_q.flush) m_hpm_fskip[k] = 1'b0;
    end
    cnt_wr = 1'b0;
    m_cpriv_q = dmode_pre ? 3 : priv_pre;
    m_stop_q = stop;
    // Overflow flags of the monitor after this cycle (seen at the next edge)
    of_check_pending = 1'b1;
    // The monitor registers the records driven in this cycle
    perf_rob_q = perf.rob;
    perf_issue_q = perf.issue;
    perf_rename_q = perf.rename;
    perf_decode_q = perf.decode;
    perf_frontend_q = perf.frontend;
    perf_lsu_q = perf.lsu;
    perf_dcache_q = perf.dcache;
    perf_execute_q = perf.execute;
    perf_mmu_q = perf.mmu;
    // Next cycle
    @(posedge clk);
    #0.2ns;
    cycle++;
    check_outputs();
    if (of_check_pending) begin
      for (int k = 0; k < 8; k++) begin
        if (u_pmu.event_q[k].of != m_event[k][63]) begin
          fail($sformatf(
               "mhpmevent%0d.OF %0d, model %0d (counter %h)",
               k + 3,
               u_pmu.event_q[k].of,
               m_event[k][63],
               m_hpm[k]
               ));
        end
      end
    end
    irq_check_valid = 1'b1;
    m_inhibit_pre = m_inhibit;
    m_stopcount_pre = m_stopcount;
    m_event_pre = m_event;
  endtask

  // The operations call drive_cycle, settle and end_cycle for every cycle; those steps
  // run in the one process p_cycle, so the drives, the model updates and the checks they
  // hold are compiled once (the simulator inlines a task at each of its calls, and these
  // have many). Each step returns at the instant it would have returned had the caller run
  // it itself. The inputs stay blocking assignments: a cycle drives each input twice (idle,
  // then the operation's value), and Verilator 5.052 commits two nonblocking assignments to
  // one variable in one time step in the order of their statements, not in the order they
  // ran.
  typedef enum int {
    STEP_NONE,
    STEP_DRIVE,
    STEP_SETTLE,
    STEP_END
  } step_e;
  step_e step_req;

  task automatic run_step(step_e s);
    step_req = s;
    wait (step_req == STEP_NONE);
  endtask

  task automatic drive_cycle();
    run_step(STEP_DRIVE);
  endtask

  task automatic settle();
    run_step(STEP_SETTLE);
  endtask

  task automatic end_cycle();
    run_step(STEP_END);
  endtask

  initial begin : p_cycle
    // Set here, before the first request (the callers make none at time 0)
    step_req = STEP_NONE;
    forever begin
      wait (step_req != STEP_NONE);
      unique case (step_req)
        STEP_DRIVE: begin
          drive_idle();
          drive_background();
        end
        STEP_SETTLE: settle_step();
        default: end_cycle_step();
      endcase
      step_req = STEP_NONE;
    end
  end

  // Selector and inhibit state of the cycle (writes take effect at its end)
  logic [10:0] m_inhibit_pre;
  bit m_stopcount_pre;
  xlen_t m_event_pre[8];

  // Outputs checked every cycle
  bit irq_check_valid;
  task automatic check_outputs();
    bit ebd;
    if (trap.priv != priv_e'(m_priv)) fail("priv differs");
    if (status.priv != priv_e'(m_priv)) fail("status priv differs");
    if (trap.debug_mode != m_dmode || debug_mode != m_dmode) fail("debug_mode differs");
    if (trap.tsr != m_tsr || trap.tw != m_tw) fail("tsr / tw differ");
    ebd = m_dmode || (m_priv == 3 && m_ebm) || (m_priv == 1 && m_ebs) || (m_priv == 0 && m_ebu);
    if (trap.ebreak_debug != ebd) fail("ebreak_debug differs");
    if (trap.debug_step != (m_step && !m_dmode)) fail("debug_step differs");
    if (trap.debug_req != (debug_req && !m_dmode)) fail("debug_req differs");
    if (status.ld_st_priv != (m_mprv ? priv_e'(m_mpp) : priv_e'(m_priv))) fail("ld_st_priv");
    if (status.sum != m_sum || status.mxr != m_mxr) fail("sum / mxr differ");
    if (xlen_t'(status.satp) != m_satp) fail("satp status differs");
    if (status.mwhctl != mwhctl_t'(m_mwhctl)) fail("mwhctl status differs");
    if (status.fs != fs_e'(m_fs) || status.frm != m_frm) fail("fs / frm status differs");
    check_trig_status();
    if (pmu.stop_count != (m_dmode && m_stopcount)) fail("stop_count differs");
    if (debug_halted != m_halted) fail("debug_halted differs");
    if (irq_check_valid) begin
      if (trap.irq_pending != exp_irq_pending) begin
        fail($sformatf("irq_pending %0d, model %0d", trap.irq_pending, exp_irq_pending));
      end
      if (exp_irq_pending && trap.irq_cause != exp_irq_cause) begin
        fail($sformatf("irq_cause %0d, model %0d", trap.irq_cause, exp_irq_cause));
      end
      if (trap.wfi_wakeup != exp_wfi_wakeup) fail("wfi_wakeup differs");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle and stimulus helpers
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
    bus_err_valid = 1'b0;
  endtask

  // Random background of every cycle: inputs, events, MMU busy, store queue
  task automatic drive_background();
    perf_rob_t pr;
    perf_issue_t pi;
    perf_rename_t pn;
    perf_decode_t pd;
    perf_frontend_t pf;
    perf_lsu_t pl;
    perf_dcache_t pc;
    perf_execute_t px;
    if (chance(3)) irq_m_ext = !irq_m_ext;
    if (chance(3)) irq_s_ext = !irq_s_ext;
    if (chance(3)) irq_m_timer = !irq_m_timer;
    if (chance(3)) irq_m_soft = !irq_m_soft;
    if (chance(2)) debug_req = !debug_req;
    if (chance(30)) mtime = mtime + 64'(rnd(0, 3));
    if (chance(2)) begin
      bus_err_valid = 1'b1;
      bus_err_refill = chance(50);
      bus_err_line = line_addr_t'(rng_next(rng));
    end
    if (chance(10)) sq_empty_in = !sq_empty_in;
    pr = '0;
    pi = '0;
    pn = '0;
    pd = '0;
    pr.insn_committed = 3'(rnd(0, 4));
    pr.pairs_committed = 2'(rnd(0, 2));
    pr.loads_committed = 3'(rnd(0, 4));
    pr.stores_committed = 3'(rnd(0, 4));
    pr.exception = chance(10);
    pr.interrupt = chance(5);
    pr.flush = chance(10);
    pr.order_violation_flush = chance(5);
    pi.issued = 3'(rnd(0, 6));
    pi.pair_split = chance(10);
    pi.replay_dcache_miss = chance(20);
    pn.pairs_formed = 3'(rnd(0, 3));
    pn.pointers_rejected = 3'(rnd(0, 5));
    pn.dispatch_stall_rob = chance(20);
    pd.refuse_cycle = chance(20);
    pd.refuse_harmful = chance(10);
    pr.dispatched = 3'(rnd(0, W));
    pr.removed = (ROB_IDX_BITS + 1)'(chance(10) ? rnd(0, CFG.rob_entries) : 0);
    pr.recovery = chance(20);
    pr.head_mem_wait = chance(30);
    pn.dispatch_stall_iq = chance(10);
    pn.dispatch_stall_lq = chance(10);
    pn.dispatch_stall_sq = chance(10);
    pn.dispatch_stall_preg = chance(10);
    pn.dispatch_stall_checkpoint = chance(5);
    pf = '0;
    pl = '0;
    pc = '0;
    px = '0;
    pf.if2_redirect = chance(10);
    pl.io_access = chance(10);
    pc.secondary_miss = 2'(rnd(0, 2));
    px.replay_squashed = 4'(rnd(0, 8));
    perf.frontend = pf;
    perf.lsu = pl;
    perf.dcache = pc;
    perf.execute = px;
    perf.mmu = '0;
    perf.rob = pr;
    perf.issue = pi;
    perf.rename = pn;
    perf.decode = pd;
    trap.sq_empty = sq_empty_in;
    sfence.busy = sf_busy_cycles > 0;
  endtask

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  csr_addr_t addr_list[$];

  function automatic csr_addr_t pick_addr();
    if (chance(80)) return addr_list[rnd(0, addr_list.size()-1)];
    unique case (rnd(
        0, 5
    ))
      0: return csr_addr_t'(rnd(0, 4095));
      1: return 12'h7A5 + csr_addr_t'(rnd(0, 10));     // trigger and context CSRs not built
      2: return 12'h3A1 + csr_addr_t'(2 * rnd(0, 7));  // odd pmpcfg
      3: return csr_addr_t'(12'hB01);
      4: return 12'h321 + csr_addr_t'(rnd(0, 1));
      default: return 12'h7B4 + csr_addr_t'(rnd(0, 11));
    endcase
  endfunction

  function automatic xlen_t pick_data();
    unique case (rnd(
        0, 5
    ))
      0: return '0;
      1: return '1;
      2: return 64'(1) << rnd(0, 63);
      3: return 64'(rnd(0, 15)) << 60;            // satp modes, mcause interrupt bit
      default: return rng_next(rng);
    endcase
  endfunction

  task automatic op_access();
    csr_op_e op;
    csr_addr_t a;
    xlen_t wd, old, old_rmw, nv;
    bit write, known, known_rmw;
    int ill;
    a = pick_addr();
    op = csr_op_e'(rnd(0, 2));
    wd = pick_data();
    // tdata1: mostly mcontrol6 values, so that the fields are exercised
    if (a == 12'h7A1 && chance(70)) wd = {4'd6, 60'(rng_next(rng))};
    // mhpmevent3..10: often an event with a writer rule (2, 81: retirements; 67: flushes)
    if (a >= 12'h323 && a <= 12'h32A && chance(50)) begin
      wd[7:0] = chance(50) ? 8'd67 : (chance(50) ? 8'd2 : 8'd81);
    end
    write = (op == CSR_OP_RW) || chance(75);
    if (!write) wd = '0;
    // Cycle t: request
    drive_cycle();
    access.req_valid = 1'b1;
    access.req_op = op;
    access.req_addr = a;
    access.req_wdata = wd;
    access.req_write = write;
    settle();
    end_cycle();
    // Cycle t+1: response
    drive_cycle();
    settle();
    ill = m_illegal(a, write);
    n_access++;
    if (m_priv == 0) n_priv_u_access++;
    if (m_priv == 1) n_priv_s_access++;
    if (m_dmode) n_dmode_access++;
    if (!access.resp_valid) fail("no response in the cycle after the request");
    if (access.resp_illegal != (ill != 0)) begin
      fail($sformatf(
           "csr %h op %0d write %0d priv %0d dmode %0d: illegal %0d, model %0d",
           a,
           op,
           write,
           m_priv,
           m_dmode,
           access.resp_illegal,
           ill
           ));
    end
    if (ill != 0) begin
      n_illegal++;
      unique case (ill)
        2: n_priv_low++;
        3: n_ro_write++;
        4: n_dbg_only++;
        5: n_tvm++;
        6: n_cnt_denied++;
        7: n_fp_off++;
        default: ;
      endcase
    end else begin
      if (a inside {12'h001, 12'h002, 12'h003}) n_fp_access++;
      old = m_read(a, 1'b0, known);
      old_rmw = m_read(a, 1'b1, known_rmw);
      if (known && access.resp_rdata != old) begin
        fail($sformatf(
             "csr %h read %h, model %h (priv %0d debug %0d mcounteren %h event %h)",
             a,
             access.resp_rdata,
             old,
             m_priv,
             m_dmode,
             m_mcounteren,
             (a[11:8] == 4'hB || a[11:8] == 4'hC) && a[4:0] >= 5'd3 && a[4:0] <= 5'd10 ?
                 m_event[3'(a[4:0]-5'd3)] : 64'd0
             ));
      end
      if (write) begin
        unique case (op)
          CSR_OP_RS: nv = old_rmw | wd;
          CSR_OP_RC: nv = old_rmw & ~wd;
          default: nv = wd;
        endcase
        // csrrs / csrrc on a data register never written leaves it undefined
        if (known_rmw || op == CSR_OP_RW) m_write(a, nv);
        n_writes++;
      end
    end
    end_cycle();
  endtask

  task automatic op_sfence();
    bit ill;
    int waited;
    drive_cycle();
    access.req_valid = 1'b1;
    access.req_op = CSR_OP_SFENCE_VMA;
    access.req_addr = '0;
    access.req_wdata = rng_next(rng);
    access.req_write = 1'b0;
    access.sfence_vaddr_valid = chance(50);
    access.sfence_asid_valid = chance(50);
    access.sfence_asid = rng_next(rng);
    settle();
    end_cycle();
    drive_cycle();
    settle();
    ill = m_priv == 0 || (m_priv == 1 && m_tvm);
    n_sfence++;
    if (ill) begin
      n_sfence_illegal++;
      if (!access.resp_valid || !access.resp_illegal || sfence.valid) fail("sfence illegal");
      end_cycle();
      return;
    end
    if (!sfence.valid || access.resp_valid) fail("sfence.valid missing or early response");
    sf_busy_cycles = int'(rnd(0, 6));
    end_cycle();
    waited = 0;
    forever begin
      drive_cycle();
      settle();
      if (sfence.valid) fail("second sfence.valid pulse");
      if (access.resp_valid) begin
        if (sfence.busy || access.resp_illegal) fail("sfence answered while busy");
        end_cycle();
        break;
      end
      if (!sfence.busy) fail("sfence not answered with busy low");
      if (sf_busy_cycles > 0) sf_busy_cycles--;
      end_cycle();
      waited++;
      if (waited > 20) fail("sfence never answered");
    end
  endtask

  task automatic op_trap();
    bit irq, deleg;
    logic [4:0] cause;
    vaddr_t epc, exp_pc;
    xlen_t tval;
    int unsigned exc_codes[13];
    exc_codes = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 12, 13, 15};
    irq = chance(30);
    cause = irq ? 5'(chance(50) ? 11 : (chance(50) ? 1 : (chance(50) ? 5 : 9))) :
        5'(exc_codes[rnd(0, 12)]);
    epc = {rng_next(rng)[63:1], 1'b0};
    tval = irq ? '0 : rng_next(rng);
    drive_cycle();
    trap.trap_valid = 1'b1;
    trap.trap_interrupt = irq;
    trap.trap_cause = cause;
    trap.trap_tval = tval;
    trap.trap_epc = epc;
    settle();
    deleg = m_priv != 3 && (irq ? m_mideleg[{1'b0, cause}] : m_medeleg[{1'b0, cause}]);
    if (m_dmode) begin
      exp_pc = DM_EXC;
      if (trap.target_pc != exp_pc || trap.target_priv != PRIV_M) fail("trap in debug mode");
    end else begin
      xlen_t tv;
      tv = deleg ? m_stvec : m_mtvec;
      exp_pc = {tv[63:2], 2'b00} + ((irq && tv[0]) ? 64'(cause) * 4 : 64'd0);
      if (irq && tv[0]) n_vectored++;
      if (trap.target_pc != exp_pc || trap.target_priv != (deleg ? PRIV_S : PRIV_M)) begin
        fail($sformatf(
             "trap cause %0d irq %0d deleg %0d: target %h priv %0d, model %h",
             cause,
             irq,
             deleg,
             trap.target_pc,
             trap.target_priv,
             exp_pc
             ));
      end
      if (deleg) begin
        n_traps_s++;
        m_sepc = epc;
        k_sepc = 1'b1;
        m_scause = {irq, 58'd0, cause};
        m_stval = tval;
        k_stval = 1'b1;
        m_spie = m_sie;
        m_sie = 1'b0;
        m_spp = m_priv == 1;
        m_priv = 1;
      end else begin
        n_traps_m++;
        m_mepc = epc;
        k_mepc = 1'b1;
        m_mcause = {irq, 58'd0, cause};
        m_mtval = tval;
        k_mtval = 1'b1;
        m_mpie = m_mie;
        m_mie = 1'b0;
        m_mpp = m_priv;
        m_priv = 3;
      end
    end
    end_cycle();
  endtask

  task automatic op_xret();
    sys_op_e op;
    vaddr_t exp_pc;
    int unsigned np;
    if (m_dmode && chance(60)) op = SYS_DRET;
    else if (m_priv == 3) op = chance(60) ? SYS_MRET : SYS_SRET;
    else if (m_priv == 1 && !m_tsr) op = SYS_SRET;
    else return;  // no legal xRET in this state (the ROB traps illegal ones)
    drive_cycle();
    trap.xret_valid = 1'b1;
    trap.xret_op = op;
    settle();
    unique case (op)
      SYS_MRET: begin
        n_mret++;
        exp_pc = m_mepc;
        np = m_mpp;
        if (k_mepc && trap.target_pc != exp_pc) fail("mret target differs");
        if (trap.target_priv != priv_e'(np)) fail("mret priv differs");
        m_priv = np;
        m_mie = m_mpie;
        m_mpie = 1'b1;
        m_mpp = 0;
        if (np != 3) m_mprv = 1'b0;
      end
      SYS_SRET: begin
        n_sret++;
        exp_pc = m_sepc;
        np = m_spp ? 1 : 0;
        if (k_sepc && trap.target_pc != exp_pc)
          fail($sformatf("sret target %h, model %h", trap.target_pc, exp_pc));
        if (trap.target_priv != priv_e'(np)) fail("sret priv differs");
        m_priv = np;
        m_sie = m_spie;
        m_spie = 1'b1;
        m_spp = 1'b0;
        m_mprv = 1'b0;
      end
      default: begin
        n_dret++;
        exp_pc = m_dpc;
        if (k_dpc && trap.target_pc != exp_pc) fail("dret target differs");
        if (trap.target_priv != priv_e'(m_dprv)) fail("dret priv differs");
        m_priv = m_dprv;
        if (m_dprv != 3) m_mprv = 1'b0;
        m_dmode = 1'b0;
        ev_dret = 1'b1;
      end
    endcase
    end_cycle();
  endtask

  // A commit cycle that retires F and D instructions: their flags ORed into fflags and FS
  // set to Dirty at its end. The ROB sends them only while FS is not Off (decode makes F and
  // D instructions illegal then), never in the cycle of a CSR response.
  task automatic op_fp_retire();
    fflags_t acc;
    bit dirty;
    if (m_fs == 0) return;
    acc = chance(50) ? fflags_t'(rnd(0, 31)) : '0;
    dirty = chance(60);
    drive_cycle();
    trap.fflags_accrue = acc;
    trap.fp_dirty = dirty;
    settle();
    m_fflags = m_fflags | acc;
    if (dirty) begin
      if (m_fs != 3) n_fp_dirty_set++;
      m_fs = 3;
    end
    if (acc != '0) n_fp_accrue++;
    end_cycle();
  endtask

  task automatic op_debug();
    dbg_cause_e c;
    vaddr_t pc;
    c = chance(50) ? DBG_CAUSE_HALTREQ : (chance(50) ? DBG_CAUSE_STEP : DBG_CAUSE_EBREAK);
    pc = {rng_next(rng)[63:1], 1'b0};
    drive_cycle();
    trap.debug_entry = 1'b1;
    trap.debug_cause = c;
    trap.debug_pc = pc;
    settle();
    if (trap.target_pc != DM_HALT || trap.target_priv != PRIV_M) fail("debug entry target");
    if (!m_dmode) begin
      n_debug++;
      m_dpc = pc;
      k_dpc = 1'b1;
      m_dcause = 3'(c);
      m_dprv = m_priv;
      m_priv = 3;
      m_dmode = 1'b1;
      ev_dbg_enter = 1'b1;
    end
    end_cycle();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  initial begin : p_main
    rng = SEED;
    cycle = 0;
    rst_n = 1'b0;
    mtime = 64'h0000_0123_4567_0000;
    irq_m_ext = 1'b0;
    irq_s_ext = 1'b0;
    irq_m_timer = 1'b0;
    irq_m_soft = 1'b0;
    debug_req = 1'b0;
    bus_err_refill = 1'b0;
    bus_err_line = '0;
    sq_empty_in = 1'b1;
    sf_busy_cycles = 0;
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
    drive_idle();
    trap.sq_empty = 1'b1;
    // Reset values of the registers chapter
    m_priv = 3;
    m_dmode = 1'b0;
    {m_sie, m_mie, m_spie, m_mpie, m_spp, m_mprv, m_sum, m_mxr, m_tvm, m_tw, m_tsr} = '0;
    m_mpp = 0;
    m_fs = 0;
    m_fflags = '0;
    m_frm = '0;
    m_mtvec = '0;
    m_stvec = '0;
    m_medeleg = '0;
    m_mideleg = '0;
    m_mie_r = '0;
    m_mcounteren = '0;
    m_scounteren = '0;
    {k_mscratch, k_sscratch, k_mepc, k_sepc, k_mtval, k_stval, k_dpc, k_ds0, k_ds1} = '0;
    m_mcause = '0;
    m_scause = '0;
    {m_ssip, m_stip, m_seip} = '0;
    m_satp = '0;
    {m_ebm, m_ebs, m_ebu, m_step} = '0;
    m_stopcount = 1'b1;
    m_dcause = '0;
    m_dprv = 3;
    m_mwhctl = 5'h1F;
    {m_be_valid, m_be_ovf, m_be_refill} = '0;
    m_be_line = '0;
    m_halted = 1'b0;
    m_mcycle = '0;
    m_minstret = '0;
    foreach (m_hpm[k]) m_hpm[k] = '0;
    foreach (m_event[k]) m_event[k] = '0;
    m_tsel = 0;
    foreach (m_t_en[t]) begin
      {m_t_en[t], m_t_dmode[t], m_t_dbg[t], m_t_chain[t]} = '0;
      {m_t_m[t], m_t_s[t], m_t_u[t], m_t_x[t], m_t_st[t], m_t_ld[t]} = '0;
      m_t_match[t] = 0;
      m_tdata2[t] = '0;
    end
    m_inhibit = '0;
    m_lcofip = 1'b0;
    m_lcof_pend = 1'b0;
    m_cpriv_q = 3;
    n_ovf = 0;
    perf_frontend_q = '0;
    perf_lsu_q = '0;
    perf_dcache_q = '0;
    perf_execute_q = '0;
    perf_mmu_q = '0;
    m_skip = 1'b0;
    m_stop_q = 1'b0;
    foreach (m_hpm_skip[k]) m_hpm_skip[k] = 1'b0;
    foreach (m_hpm_fskip[k]) m_hpm_fskip[k] = 1'b0;
    perf_rob_q = '0;
    perf_issue_q = '0;
    perf_rename_q = '0;
    perf_decode_q = '0;
    cnt_wr = 1'b0;
    irq_check_valid = 1'b0;
    ev_dbg_enter = 1'b0;
    ev_dret = 1'b0;
    entry_wait_q = 1'b0;
    // Addresses of the access table, plus the counters
    addr_list = {12'h100, 12'h104, 12'h105, 12'h106, 12'h10A, 12'h140, 12'h141, 12'h142,
                 12'h143, 12'h144, 12'h180, 12'h300, 12'h301, 12'h302, 12'h303, 12'h304,
                 12'h305, 12'h306, 12'h30A, 12'h320, 12'h323, 12'h324, 12'h32A, 12'h32B,
                 12'h33F, 12'h340, 12'h341, 12'h342, 12'h343, 12'h344, 12'h3A0, 12'h3AE,
                 12'h3B0, 12'h3EF, 12'h7B0, 12'h7B1, 12'h7B2, 12'h7B3, 12'h7C0, 12'h7C1,
                 12'hB00, 12'hB02, 12'hB03, 12'hB06, 12'hB0A, 12'hB0B, 12'hB1F, 12'hC00,
                 12'hC01, 12'hC02, 12'hC03, 12'hC07, 12'hC0A, 12'hC0B, 12'hC1F, 12'hF11,
                 12'hF12, 12'hF13, 12'hF14, 12'hF15, 12'h305, 12'h300, 12'h344, 12'h304,
                 12'hDA0, 12'h325, 12'h326, 12'hB04, 12'hB05, 12'h7A0, 12'h7A1, 12'h7A1,
                 12'h7A2, 12'h7A2, 12'h7A3, 12'h7A4, 12'h7A0, 12'h7A1, 12'h001, 12'h002,
                 12'h003, 12'h001, 12'h003, 12'h300, 12'h100};
    repeat (4) @(posedge clk);
    #0.1ns rst_n = 1'b1;
    // The first cycle out of reset: the edge that ended it counted one cycle
    @(posedge clk);
    #0.2ns;
    m_mcycle = 64'd1;
    m_inhibit_pre = m_inhibit;
    m_stopcount_pre = m_stopcount;
    m_event_pre = m_event;
    for (int unsigned i = 0; i < OPS; i++) begin
      int unsigned pick;
      pick = rnd(0, 99);
      if (pick < 62) op_access();
      else if (pick < 72) op_trap();
      else if (pick < 82) op_xret();
      else if (pick < 85) op_debug();
      else if (pick < 88) op_sfence();
      else if (pick < 93) op_fp_retire();
      else begin
        drive_cycle();
        settle();
        end_cycle();
      end
    end
    $display("tb_csr CONFIG=%0d: %0d accesses (%0d illegal: %0d privilege, %0d read-only,", CONFIG,
             n_access, n_illegal, n_priv_low, n_ro_write);
    $display("  %0d debug-only, %0d TVM, %0d counter enable; %0d writes; %0d in U, %0d in S,",
             n_dbg_only, n_tvm, n_cnt_denied, n_writes, n_priv_u_access, n_priv_s_access);
    $display("  %0d in debug mode), traps %0d to M %0d to S %0d vectored, %0d debug entries,",
             n_dmode_access, n_traps_m, n_traps_s, n_vectored, n_debug);
    $display("  mret %0d sret %0d dret %0d, sfence %0d (%0d illegal), %0d bus errors", n_mret,
             n_sret, n_dret, n_sfence, n_sfence_illegal, n_be);
    $display("  %0d counter overflows", n_ovf);
    $display("  FP: %0d accesses, %0d with FS Off, %0d accruals, %0d FS set dirty by commit",
             n_fp_access, n_fp_off, n_fp_accrue, n_fp_dirty_set);
    if (n_fp_access == 0 || n_fp_off == 0 || n_fp_accrue == 0 || n_fp_dirty_set == 0) begin
      fail("an FP state path was never exercised");
    end
    if (n_ovf == 0) fail("no counter overflow was exercised");
    if (n_priv_low == 0 || n_ro_write == 0 || n_dbg_only == 0 || n_tvm == 0 ||
        n_cnt_denied == 0) begin
      fail("an access rule was never exercised");
    end
    if (n_traps_s == 0 || n_vectored == 0 || n_sret == 0 || n_dret == 0 ||
        n_priv_u_access == 0 || n_priv_s_access == 0 || n_dmode_access == 0) begin
      fail("a privilege path was never exercised");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
