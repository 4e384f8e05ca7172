// wh_model_csr: control and status registers, privilege mode, trap entry and
// interrupt state of the reference model (privileged specification, machine and
// supervisor levels; debug specification for dcsr/dpc/dscratch).
// Register set, reset values and legal-value (WARL) choices follow the project's
// register specification; the choices are properties (*_wmask) so that a change
// of the specification is one line here. Interrupt input levels come from the harness through
// set_irq(); a short history of them is kept because the core sees the inputs
// through synchronizers, some cycles late.
// F and D state: fflags, frm and fcsr (= {frm, fflags}; bits 31:8 read 0 and ignore
// writes) exist only while mstatus.FS is not Off; mstatus.FS is writable (reset Off),
// mstatus.SD reads FS == Dirty, sstatus shows and writes FS; misa has F and D set. FS
// becomes Dirty when an F or D instruction that writes an FP register or may raise a
// flag retires, and on every write of fflags, frm or fcsr (the design's rule).
class wh_model_csr;
  // mstatus fields.
  localparam int MS_SIE = 1;
  localparam int MS_MIE = 3;
  localparam int MS_SPIE = 5;
  localparam int MS_MPIE = 7;
  localparam int MS_SPP = 8;
  localparam int MS_MPRV = 17;
  localparam int MS_SUM = 18;
  localparam int MS_MXR = 19;
  localparam int MS_TVM = 20;
  localparam int MS_TW = 21;
  localparam int MS_TSR = 22;
  localparam int MS_FS_LO = 13;  // FS is bits 14:13
  localparam int MS_SD = 63;
  localparam bit [1:0] FS_OFF = 2'd0;
  localparam bit [1:0] FS_DIRTY = 2'd3;
  localparam bit [63:0] MSTATUS_WMASK = 64'h0000_0000_007E_79AA;
  localparam bit [63:0] SSTATUS_RMASK = 64'h8000_0003_000D_E762;
  localparam bit [63:0] SSTATUS_WMASK = 64'h0000_0000_000C_6122;
  localparam bit [63:0] MSTATUS_XL = 64'h0000_000A_0000_0000;  // UXL = SXL = 2 (64 bits)
  localparam bit [63:0] MISA_VALUE = 64'h8000_0000_0014_112D;  // RV64 A C D F I M S U
  // Interrupt bits.
  localparam bit [63:0] MIP_SW_WMASK = 64'h2222;  // SSIP, STIP, SEIP, LCOFIP by software
  localparam bit [63:0] MIE_WMASK = 64'h1_2AAA;
  localparam bit [63:0] MIP_INPUT_MASK = 64'hA88;  // MEIP, SEIP, MTIP, MSIP from inputs
  // dcsr fields.
  localparam int DCSR_STEP = 2;
  localparam int DCSR_MPRVEN = 4;
  localparam int DCSR_STOPCOUNT = 10;
  localparam int DCSR_STEPIE = 11;
  localparam int DCSR_EBREAKU = 12;
  localparam int DCSR_EBREAKS = 13;
  localparam int DCSR_EBREAKM = 15;

  // Legal-value choices of the Registers chapter of the specification.
  bit [63:0]   medeleg_wmask = 64'h0000_B3FF;
  bit [63:0]   mideleg_wmask = 64'h0000_2222;
  bit [63:0]   counteren_wmask = 64'h0000_07FF;
  bit [63:0]   mcountinhibit_wmask = 64'h0000_07FD;
  // EVENT (7:0), UINH, SINH, MINH and OF (63:60) of Sscofpmf
  bit [63:0]   mhpmevent_wmask = 64'hF000_0000_0000_00FF;
  bit [63:0]   xcause_wmask = 64'h8000_0000_0000_001F;  // interrupt bit and code 4:0
  bit [63:0]   mwhctl_wmask = 64'h1F;
  bit [63:0]   mwhctl_reset = 64'h1F;
  bit [63:0]   satp_wmask = 64'hF000_FFFF_0FFF_FFFF;  // MODE, 16-bit ASID, PPN 27:0
  // dcsr: ebreakm, ebreaks, ebreaku, stopcount, step, prv writable; stepie and
  // stoptime are 0; mprven is 1.
  bit [63:0]   dcsr_wmask = 64'h0000_B407;
  bit [63:0]   dcsr_reset = 64'h4000_0413;  // debugver 4, stopcount, mprven, prv = M
  // set_irq() calls kept: the synchronizers (2 cycles) plus the trace port's 2-cycle
  // delay, with margin.
  int unsigned irq_history_depth = 8;

  // Hart state.
  bit [1:0]    priv;
  bit          debug_mode;
  bit [63:0]   hart_id;

  // Registers.
  wh_model_trig trig;
  bit [63:0]   mstatus;
  bit [63:0]   medeleg;
  bit [63:0]   mideleg;
  bit [63:0]   mie;
  bit [63:0]   mip_sw;
  bit [63:0]   mtvec;
  bit [63:0]   mcounteren;
  bit [63:0]   mcountinhibit;
  bit [63:0]   mhpmevent[HPM_FIRST:HPM_LAST];
  bit [63:0]   mscratch;
  bit [63:0]   mepc;
  bit [63:0]   mcause;
  bit [63:0]   mtval;
  bit [63:0]   stvec;
  bit [63:0]   scounteren;
  bit [63:0]   sscratch;
  bit [63:0]   sepc;
  bit [63:0]   scause;
  bit [63:0]   stval;
  bit [63:0]   satp;
  bit [63:0]   mcycle;
  bit [63:0]   minstret;
  bit [63:0]   mhpmcounter[HPM_FIRST:HPM_LAST];
  bit [63:0]   mwhctl;
  bit [63:0]   mwhbuserr;
  bit [63:0]   dcsr;
  bit [63:0]   dpc;
  bit [63:0]   dscratch0;
  bit [63:0]   dscratch1;
  bit [4:0]    fflags;
  bit [2:0]    frm;
  // The accrued flags include those of an instruction whose operands the model did not
  // know (an FP register not written since reset): the next read takes the core's value.
  bit          fflags_unknown;
  // CSRs the core does not reset (data registers: scratch, epc, tval, dpc, dscratch) and
  // that have not been written since reset; a read of one takes the core's value.
  bit          unwritten[bit [11:0]];
  bit [63:0]   mtime;
  bit          mtime_valid;     // the harness has given a time value
  bit          minstret_written;  // the current instruction wrote minstret

  // Interrupt input levels as mip bits: the latest and the previous ones.
  bit [63:0]   irq_levels;
  bit [63:0]   irq_history[$];

  function new();
    trig = new();
    reset(64'd0);
  endfunction

  function void reset(bit [63:0] hart_id_i);
    hart_id = hart_id_i;
    priv = PRV_M;
    debug_mode = 1'b0;
    mstatus = '0;
    medeleg = '0;
    mideleg = '0;
    mie = '0;
    mip_sw = '0;
    mtvec = '0;
    mcounteren = '0;
    mcountinhibit = '0;
    for (int i = HPM_FIRST; i <= HPM_LAST; i++) begin
      mhpmevent[i] = '0;
      mhpmcounter[i] = '0;
    end
    mscratch = '0;
    mepc = '0;
    mcause = '0;
    mtval = '0;
    stvec = '0;
    scounteren = '0;
    sscratch = '0;
    sepc = '0;
    scause = '0;
    stval = '0;
    satp = '0;
    mcycle = '0;
    minstret = '0;
    mwhctl = mwhctl_reset;
    mwhbuserr = '0;
    dcsr = dcsr_reset;
    dpc = '0;
    dscratch0 = '0;
    dscratch1 = '0;
    fflags = '0;
    frm = '0;
    fflags_unknown = 1'b0;
    trig.reset();
    unwritten.delete();
    foreach (NOT_RESET[i]) unwritten[NOT_RESET[i]] = 1'b1;
    mtime = '0;
    mtime_valid = 1'b0;
    minstret_written = 1'b0;
    irq_levels = '0;
    irq_history.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Interrupt inputs
  // ---------------------------------------------------------------------------
  function void set_irq(bit m_ext, bit s_ext, bit m_timer, bit m_soft);
    irq_history.push_front(irq_levels);
    while (irq_history.size() > int'(irq_history_depth)) void'(irq_history.pop_back());
    irq_levels = '0;
    irq_levels[IRQ_MEI] = m_ext;
    irq_levels[IRQ_SEI] = s_ext;
    irq_levels[IRQ_MTI] = m_timer;
    irq_levels[IRQ_MSI] = m_soft;
  endfunction

  // Input-driven mip bits that were high at the latest update or in the history.
  function bit [63:0] irq_levels_any();
    bit [63:0] v;
    v = irq_levels;
    foreach (irq_history[i]) v |= irq_history[i];
    return v;
  endfunction

  // Input-driven mip bits that were high at the latest update and in all the history.
  function bit [63:0] irq_levels_all();
    bit [63:0] v;
    v = irq_levels;
    foreach (irq_history[i]) v &= irq_history[i];
    return v;
  endfunction

  // mip value for the given input levels (SEIP is the OR of the software bit and
  // the input, MBEI follows mwhbuserr.valid).
  function bit [63:0] mip_value(bit [63:0] levels);
    bit [63:0] v;
    v = mip_sw | (levels & MIP_INPUT_MASK);
    v[IRQ_MBEI] = mwhbuserr[0];
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // Derived state
  // ---------------------------------------------------------------------------
  // Privilege mode used for loads and stores (mstatus.MPRV; in debug mode only when
  // dcsr.mprven is set).
  function bit [1:0] data_priv();
    if (priv == PRV_M && mstatus[MS_MPRV] && (!debug_mode || dcsr[DCSR_MPRVEN]))
      return mstatus[12:11];
    return priv;
  endfunction

  // True when an ebreak executed now enters debug mode (dcsr.ebreakm/s/u).
  function bit ebreak_enters_debug();
    case (priv)
      PRV_M: return dcsr[DCSR_EBREAKM];
      PRV_S: return dcsr[DCSR_EBREAKS];
      default: return dcsr[DCSR_EBREAKU];
    endcase
  endfunction

  // Interrupts are masked in debug mode and while single-stepping without stepie.
  function bit irq_masked_by_debug();
    return debug_mode || (dcsr[DCSR_STEP] && !dcsr[DCSR_STEPIE]);
  endfunction

  // Interrupt bits that may be taken now, given pending bits pend.
  function bit [63:0] irq_takeable(bit [63:0] pend);
    bit [63:0] m_set;
    bit [63:0] s_set;
    bit        m_en;
    bit        s_en;
    if (irq_masked_by_debug()) return '0;
    m_en = (priv != PRV_M) || mstatus[MS_MIE];
    s_en = (priv == PRV_U) || (priv == PRV_S && mstatus[MS_SIE]);
    m_set = m_en ? (pend & mie & ~mideleg) : '0;
    s_set = s_en ? (pend & mie & mideleg) : '0;
    return m_set | s_set;
  endfunction

  // Highest-priority interrupt to take with the latest input levels, or -1.
  function int select_irq();
    bit [63:0] t;
    int        order[8] = '{IRQ_MBEI, IRQ_MEI, IRQ_MSI, IRQ_MTI, IRQ_SEI, IRQ_SSI, IRQ_STI,
                            IRQ_LCOFI};
    t = irq_takeable(mip_value(irq_levels));
    // Interrupts for M mode are taken before interrupts delegated to S mode.
    foreach (order[i]) if (t[order[i]] && !mideleg[order[i]]) return order[i];
    foreach (order[i]) if (t[order[i]]) return order[i];
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // F and D state
  // ---------------------------------------------------------------------------
  function bit [1:0] fs();
    return mstatus[MS_FS_LO+:2];
  endfunction

  function bit fs_off();
    return fs() == FS_OFF;
  endfunction

  function void set_fs_dirty();
    mstatus[MS_FS_LO+:2] = FS_DIRTY;
  endfunction

  function bit fflags_known();
    return !fflags_unknown;
  endfunction

  // Flags of a retiring F or D instruction.
  function void accrue_fflags(bit [4:0] f);
    fflags |= f;
  endfunction

  // mstatus as read: SD summarizes FS (VS and XS are 0).
  function bit [63:0] mstatus_value();
    bit [63:0] v;
    v = mstatus | MSTATUS_XL;
    v[MS_SD] = fs() == FS_DIRTY;
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // CSR access
  // ---------------------------------------------------------------------------
  function bit exists(bit [11:0] a);
    if (a >= CSR_MHPMEVENT3 && a <= CSR_MHPMEVENT31) return 1'b1;
    if (a >= CSR_MHPMCOUNTER3 && a <= CSR_MHPMCOUNTER31) return 1'b1;
    if (a >= CSR_CYCLE && a <= CSR_HPMCOUNTER31) return 1'b1;
    // pmpcfg0, 2, ... 14 and pmpaddr0..63 exist (read-only zero: no PMP entries).
    if (a >= CSR_PMPCFG0 && a <= CSR_PMPCFG15) return !a[0];
    if (a >= CSR_PMPADDR0 && a <= CSR_PMPADDR63) return 1'b1;
    case (a)
      CSR_SSTATUS, CSR_SIE, CSR_STVEC, CSR_SCOUNTEREN, CSR_SSCRATCH, CSR_SEPC, CSR_SCAUSE,
      CSR_STVAL, CSR_SIP, CSR_SATP, CSR_MSTATUS, CSR_MISA, CSR_MEDELEG, CSR_MIDELEG, CSR_MIE,
      CSR_MTVEC, CSR_MCOUNTEREN, CSR_MCOUNTINHIBIT, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE,
      CSR_MTVAL, CSR_MIP, CSR_DCSR, CSR_DPC, CSR_DSCRATCH0, CSR_DSCRATCH1, CSR_MWHCTL,
      CSR_MWHBUSERR, CSR_MCYCLE, CSR_MINSTRET, CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID,
      CSR_MHARTID, CSR_MCONFIGPTR, CSR_SENVCFG, CSR_MENVCFG, CSR_TSELECT, CSR_TDATA1,
      CSR_TDATA2, CSR_TDATA3, CSR_TINFO, CSR_SCOUNTOVF, CSR_FFLAGS, CSR_FRM, CSR_FCSR:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Access check of a CSR instruction: 1 when legal in the current mode.
  function bit access_ok(bit [11:0] a, bit do_write);
    if (!exists(a)) return 1'b0;
    if (do_write && a[11:10] == 2'b11) return 1'b0;
    if (a >= CSR_FFLAGS && a <= CSR_FCSR && fs_off()) return 1'b0;
    if (a[9:8] > priv) return 1'b0;
    if (a >= CSR_DCSR && a <= CSR_DSCRATCH1 && !debug_mode) return 1'b0;
    if (a == CSR_SATP && priv == PRV_S && mstatus[MS_TVM]) return 1'b0;
    if (a >= CSR_CYCLE && a <= CSR_HPMCOUNTER31) begin
      if (priv != PRV_M && !mcounteren[{1'b0, a[4:0]}]) return 1'b0;
      if (priv == PRV_U && !scounteren[{1'b0, a[4:0]}]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // True for the counters whose value the model does not predict.
  function bit is_unpredicted_counter(bit [11:0] a);
    if (a == CSR_MCYCLE || a == CSR_CYCLE) return 1'b1;
    if (a >= CSR_MHPMCOUNTER3 && a <= CSR_MHPMCOUNTER31 && int'(a[4:0]) <= HPM_LAST) return 1'b1;
    if (a >= CSR_HPMCOUNTER3 && a <= CSR_HPMCOUNTER31 && int'(a[4:0]) <= HPM_LAST) return 1'b1;
    return 1'b0;
  endfunction

  // CSR value. rmw selects the value a CSRRS/CSRRC modifies (mip.SEIP without the
  // input, as the privileged specification states).
  function bit [63:0] read(bit [11:0] a, bit rmw);
    bit [63:0] ip;
    int        idx;
    ip = rmw ? (mip_sw | ((irq_levels & MIP_INPUT_MASK) & ~(64'd1 << IRQ_SEI)))
             : mip_value(irq_levels);
    ip[IRQ_MBEI] = mwhbuserr[0];
    if (a >= CSR_MHPMEVENT3 && a <= CSR_MHPMEVENT31) begin
      idx = int'(a[4:0]);
      return (idx <= HPM_LAST) ? mhpmevent[idx] : 64'd0;
    end
    if ((a >= CSR_MHPMCOUNTER3 && a <= CSR_MHPMCOUNTER31) ||
        (a >= CSR_HPMCOUNTER3 && a <= CSR_HPMCOUNTER31)) begin
      idx = int'(a[4:0]);
      return (idx <= HPM_LAST) ? mhpmcounter[idx] : 64'd0;
    end
    case (a)
      CSR_FFLAGS: return {59'd0, fflags};
      CSR_FRM: return {61'd0, frm};
      CSR_FCSR: return {56'd0, frm, fflags};
      CSR_SSTATUS: return mstatus_value() & SSTATUS_RMASK;
      CSR_SIE: return mie & mideleg;
      CSR_STVEC: return stvec;
      CSR_SCOUNTEREN: return scounteren;
      CSR_SSCRATCH: return sscratch;
      CSR_SEPC: return sepc;
      CSR_SCAUSE: return scause;
      CSR_STVAL: return stval;
      CSR_SIP: return ip & mideleg;
      CSR_SATP: return satp;
      CSR_MSTATUS: return mstatus_value();
      CSR_MISA: return MISA_VALUE;
      CSR_MEDELEG: return medeleg;
      CSR_MIDELEG: return mideleg;
      CSR_MIE: return mie;
      CSR_MTVEC: return mtvec;
      CSR_MCOUNTEREN: return mcounteren;
      CSR_MCOUNTINHIBIT: return mcountinhibit;
      CSR_MSCRATCH: return mscratch;
      CSR_MEPC: return mepc;
      CSR_MCAUSE: return mcause;
      CSR_MTVAL: return mtval;
      CSR_MIP: return ip;
      CSR_DCSR: return dcsr;
      CSR_DPC: return dpc;
      CSR_DSCRATCH0: return dscratch0;
      CSR_DSCRATCH1: return dscratch1;
      CSR_MWHCTL: return mwhctl;
      CSR_MWHBUSERR: return mwhbuserr;
      CSR_MCYCLE, CSR_CYCLE: return mcycle;
      CSR_MINSTRET, CSR_INSTRET: return minstret;
      CSR_TIME: return mtime;
      CSR_MHARTID: return hart_id;
      CSR_TSELECT, CSR_TDATA1, CSR_TDATA2, CSR_TDATA3, CSR_TINFO: return trig.read(a);
      CSR_SCOUNTOVF: return scountovf();
      // mvendorid, marchid, mimpid, mconfigptr, menvcfg, senvcfg, PMP registers
      default: return 64'd0;
    endcase
  endfunction

  // CSR write with the WARL rules of each register. Access has been checked.
  // True for a CSR that the core does not reset and nothing has written since reset.
  function bit is_unwritten(bit [11:0] a);
    return unwritten.exists(a);
  endfunction

  // True for the data registers the core does not reset (scratch, EPC, TVAL, dpc,
  // dscratch): no effect on the hardware, a value the model may leave unknown.
  function bit is_data_register(bit [11:0] a);
    foreach (NOT_RESET[i]) if (NOT_RESET[i] == a) return 1'b1;
    return 1'b0;
  endfunction

  function void write(bit [11:0] a, bit [63:0] v);
    int idx;
    unwritten.delete(a);
    if (a >= CSR_MHPMEVENT3 && a <= CSR_MHPMEVENT31) begin
      idx = int'(a[4:0]);
      if (idx <= HPM_LAST) mhpmevent[idx] = v & mhpmevent_wmask;
      return;
    end
    if (a >= CSR_MHPMCOUNTER3 && a <= CSR_MHPMCOUNTER31) begin
      idx = int'(a[4:0]);
      if (idx <= HPM_LAST) mhpmcounter[idx] = v;
      return;
    end
    case (a)
      CSR_FFLAGS: begin
        fflags = v[4:0];
        fflags_unknown = 1'b0;
        set_fs_dirty();
      end
      CSR_FRM: begin
        frm = v[2:0];
        set_fs_dirty();
      end
      CSR_FCSR: begin
        fflags = v[4:0];
        frm = v[7:5];
        fflags_unknown = 1'b0;
        set_fs_dirty();
      end
      CSR_SSTATUS: mstatus = (mstatus & ~SSTATUS_WMASK) | (v & SSTATUS_WMASK);
      CSR_SIE: mie = (mie & ~mideleg) | (v & mideleg & MIE_WMASK);
      CSR_STVEC: stvec = v & ~64'h2;
      CSR_SCOUNTEREN: scounteren = v & counteren_wmask;
      CSR_SSCRATCH: sscratch = v;
      CSR_SEPC: sepc = v & ~64'h1;
      CSR_SCAUSE: scause = v & xcause_wmask;
      CSR_STVAL: stval = v;
      CSR_SIP: begin
        if (mideleg[IRQ_SSI]) mip_sw[IRQ_SSI] = v[IRQ_SSI];
        if (mideleg[IRQ_LCOFI]) mip_sw[IRQ_LCOFI] = v[IRQ_LCOFI];
      end
      CSR_SATP: begin
        // An unsupported MODE leaves the whole register unchanged.
        if (v[63:60] == 4'd0 || v[63:60] == 4'd8) satp = v & satp_wmask;
      end
      CSR_MSTATUS: write_mstatus(v);
      CSR_MEDELEG: medeleg = v & medeleg_wmask;
      CSR_MIDELEG: mideleg = v & mideleg_wmask;
      CSR_MIE: mie = v & MIE_WMASK;
      CSR_MTVEC: mtvec = v & ~64'h2;
      CSR_MCOUNTEREN: mcounteren = v & counteren_wmask;
      CSR_MCOUNTINHIBIT: mcountinhibit = v & mcountinhibit_wmask;
      CSR_MSCRATCH: mscratch = v;
      CSR_MEPC: mepc = v & ~64'h1;
      CSR_MCAUSE: mcause = v & xcause_wmask;
      CSR_MTVAL: mtval = v;
      CSR_MIP: mip_sw = v & MIP_SW_WMASK;
      CSR_DCSR: begin
        bit [63:0] n;
        n = (dcsr & ~dcsr_wmask) | (v & dcsr_wmask);
        if (n[1:0] == 2'b10) n[1:0] = dcsr[1:0];
        dcsr = n;
      end
      CSR_DPC: dpc = v & ~64'h1;
      CSR_DSCRATCH0: dscratch0 = v;
      CSR_DSCRATCH1: dscratch1 = v;
      CSR_MWHCTL: mwhctl = v & mwhctl_wmask;
      CSR_MWHBUSERR: begin
        // A write with bit 0 clear clears the record; software cannot create one.
        if (!v[0]) mwhbuserr = '0;
      end
      CSR_TSELECT, CSR_TDATA1, CSR_TDATA2, CSR_TDATA3, CSR_TINFO: trig.write(a, v, debug_mode);
      CSR_MCYCLE: mcycle = v;
      CSR_MINSTRET: begin
        minstret = v;
        minstret_written = 1'b1;
      end
      // misa, menvcfg, senvcfg, the PMP registers and the read-only-zero counters
      default: ;
    endcase
  endfunction

  // scountovf: the OF bits of mhpmevent3..10; in S-mode only where mcounteren allows.
  function bit [63:0] scountovf();
    bit [63:0] v;
    v = '0;
    for (int i = HPM_FIRST; i <= HPM_LAST; i++) v[i] = mhpmevent[i][63];
    if (priv == PRV_S && !debug_mode) v &= mcounteren;
    return v;
  endfunction

  // mstatus write; an MPP value of 2 (no hypervisor mode) keeps the old MPP.
  function void write_mstatus(bit [63:0] v);
    bit [63:0] n;
    n = (mstatus & ~MSTATUS_WMASK) | (v & MSTATUS_WMASK);
    if (n[12:11] == 2'b10) n[12:11] = mstatus[12:11];
    mstatus = n;
  endfunction

  // True when the bench has given a time value and v is above it.
  function bit time_above_mtime(bit [63:0] v);
    return mtime_valid && v > mtime;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Called when an instruction retires: minstret counts it unless the instruction
  // wrote minstret itself, counting is inhibited, or dcsr.stopcount holds it in
  // debug mode. in_debug is the mode the instruction executed in (dret executes in
  // debug mode and leaves it). mcycle counts steps (only the standalone harness reads it).
  function void retire_count(bit in_debug);
    bit stop;
    stop = in_debug && dcsr[DCSR_STOPCOUNT];
    if (!minstret_written && !mcountinhibit[2] && !stop) minstret++;
    if (!mcountinhibit[0] && !stop) mcycle++;
    minstret_written = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Traps
  // ---------------------------------------------------------------------------
  // Privilege mode a trap with this cause enters.
  function bit [1:0] trap_target(bit is_irq, bit [63:0] code);
    bit deleg;
    if (code > 63) return PRV_M;
    deleg = is_irq ? mideleg[code[5:0]] : medeleg[code[5:0]];
    if (priv != PRV_M && deleg) return PRV_S;
    return PRV_M;
  endfunction

  // Takes a trap; returns the handler address.
  function bit [63:0] trap_enter(bit is_irq, bit [63:0] code, bit [63:0] tval, bit [63:0] epc);
    bit [63:0] cause;
    bit [63:0] tvec;
    cause = {is_irq, code[62:0]};
    if (trap_target(is_irq, code) == PRV_S) begin
      scause = cause;
      sepc = epc & ~64'h1;
      stval = tval;
      unwritten.delete(CSR_SEPC);
      unwritten.delete(CSR_STVAL);
      mstatus[MS_SPP] = priv[0];
      mstatus[MS_SPIE] = mstatus[MS_SIE];
      mstatus[MS_SIE] = 1'b0;
      priv = PRV_S;
      tvec = stvec;
    end else begin
      mcause = cause;
      mepc = epc & ~64'h1;
      mtval = tval;
      unwritten.delete(CSR_MEPC);
      unwritten.delete(CSR_MTVAL);
      mstatus[12:11] = priv;
      mstatus[MS_MPIE] = mstatus[MS_MIE];
      mstatus[MS_MIE] = 1'b0;
      priv = PRV_M;
      tvec = mtvec;
    end
    // Vectored mode (MODE = 1) applies to interrupts only.
    if (is_irq && tvec[0]) return (tvec & ~64'h3) + (code << 2);
    return tvec & ~64'h3;
  endfunction

  // MRET; returns the new pc.
  function bit [63:0] do_mret();
    bit [1:0] mpp;
    mpp = mstatus[12:11];
    mstatus[MS_MIE] = mstatus[MS_MPIE];
    mstatus[MS_MPIE] = 1'b1;
    mstatus[12:11] = PRV_U;
    if (mpp != PRV_M) mstatus[MS_MPRV] = 1'b0;
    priv = mpp;
    return mepc;
  endfunction

  // SRET; returns the new pc.
  function bit [63:0] do_sret();
    bit [1:0] spp;
    spp = {1'b0, mstatus[MS_SPP]};
    mstatus[MS_SIE] = mstatus[MS_SPIE];
    mstatus[MS_SPIE] = 1'b1;
    mstatus[MS_SPP] = 1'b0;
    mstatus[MS_MPRV] = 1'b0;
    priv = spp;
    return sepc;
  endfunction

  // Debug-mode entry: dpc, dcsr.cause and dcsr.prv are written, the hart runs in M.
  function void debug_enter(bit [2:0] dcause, bit [63:0] epc);
    dpc = epc & ~64'h1;
    unwritten.delete(CSR_DPC);
    dcsr[8:6] = dcause;
    dcsr[1:0] = priv;
    priv = PRV_M;
    debug_mode = 1'b1;
  endfunction

  // DRET; returns the new pc.
  function bit [63:0] do_dret();
    priv = dcsr[1:0];
    if (priv != PRV_M) mstatus[MS_MPRV] = 1'b0;
    debug_mode = 1'b0;
    return dpc;
  endfunction
endclass
