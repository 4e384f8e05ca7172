// wh_csr_file: CSR registers of the trap and CSR unit (all but the counters).
//
// Function: holds privilege, debug mode and every stored CSR field (csr_state_t). The read
//   port decodes an address combinationally: rd_hit (the address is held here), rd_value
//   (the value a CSR instruction returns) and rd_rmw (the value csrrs/csrrc modify: for mip
//   and sip the software SEIP bit without the irq_s_ext input). The write port takes the
//   new value of a CSR instruction and legalizes it per register (registers chapter write
//   masks and WARL rules). Trap entry, xRET and debug entry update the state from upd.
//   Write-back bus errors are recorded in mwhbuserr. The FP flags of the instructions
//   retiring in a cycle are ORed into fflags, and FS set to Dirty, in that cycle.
// Latency: reads combinational; writes and updates take effect at the end of the cycle. A
//   CSR write and a trap update never come in the same cycle (checked by wh_csr_chk); a
//   CSR write of the same cycle as an FP accrual is applied after it.
// Handshakes: none.
module wh_csr_file
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_csr_pkg::*;
(
  input  logic       clk,
  input  logic       rst_n,
  // Static and synchronized inputs
  input  xlen_t      hart_id,
  input  logic       irq_m_ext,
  input  logic       irq_s_ext,
  input  logic       irq_m_timer,
  input  logic       irq_m_soft,
  // Write-back bus error (pulse)
  input  logic       bus_err_valid,
  input  logic       bus_err_refill,
  input  line_addr_t bus_err_line,
  // AXI protocol violation of the slave (pulse), from the bus interface unit
  input  logic       proto_err_valid,
  input  buserr_cause_e proto_err_cause,
  input  logic [AXI_ID_BITS-1:0] proto_err_id,
  input  logic       proto_err_more,
  // Counter overflow of the performance monitor (pulse): sets mip.LCOFIP
  input  logic       lcof_set,
  // FP state of the instructions retiring this cycle (ROB)
  input  fflags_t    fflags_accrue,
  input  logic       fp_dirty,
  // Read port
  input  csr_addr_t  rd_addr,
  output logic       rd_hit,
  output xlen_t      rd_value,
  output xlen_t      rd_rmw,
  // Write port (CSR instruction, already checked)
  input  logic       wr_en,
  input  csr_addr_t  wr_addr,
  input  xlen_t      wr_data,
  // Trap entry, xRET, debug entry
  input  trap_upd_t  upd,
  // State
  output csr_state_t state,
  output xlen_t      mip
);

  localparam csr_addr_t CSR_PMPCFG0 = 12'h3A0;
  localparam csr_addr_t CSR_PMPCFG14 = 12'h3AE;
  localparam csr_addr_t CSR_PMPADDR0 = 12'h3B0;
  localparam csr_addr_t CSR_PMPADDR63 = 12'h3EF;

  csr_state_t s_q;
  csr_state_t s_d;

  assign state = s_q;

  // ---------------------------------------------------------------------------
  // mip: software bits and the synchronized interrupt inputs
  // ---------------------------------------------------------------------------
  xlen_t mip_rmw;

  always_comb begin
    mip_rmw = '0;
    mip_rmw[IRQ_BIT_SSI] = s_q.ssip;
    mip_rmw[IRQ_BIT_MSI] = irq_m_soft;
    mip_rmw[IRQ_BIT_STI] = s_q.stip;
    mip_rmw[IRQ_BIT_MTI] = irq_m_timer;
    mip_rmw[IRQ_BIT_SEI] = s_q.seip_sw;
    mip_rmw[IRQ_BIT_MEI] = irq_m_ext;
    mip_rmw[IRQ_BIT_LCOF] = s_q.lcofip;
    mip_rmw[IRQ_BIT_MBEI] = s_q.buserr_valid;
    mip = mip_rmw;
    mip[IRQ_BIT_SEI] = s_q.seip_sw || irq_s_ext;
  end

  // ---------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------
  xlen_t mstatus_value;
  xlen_t dcsr_value;
  xlen_t buserr_value;

  // mstatus as read: UXL and SXL fixed at 64 bits; SD set by a dirty FS (VS and XS are
  // zero); UBE, SBE, MBE zero
  always_comb begin
    mstatus_t m;
    m = '0;
    m.sie = s_q.sie;
    m.mie = s_q.mie;
    m.spie = s_q.spie;
    m.mpie = s_q.mpie;
    m.spp = s_q.spp;
    m.mpp = s_q.mpp;
    m.mprv = s_q.mprv;
    m.sum = s_q.sum_perm;
    m.mxr = s_q.mxr;
    m.tvm = s_q.tvm;
    m.tw = s_q.tw;
    m.tsr = s_q.tsr;
    m.fs = s_q.fs;
    m.sd = s_q.fs == FS_DIRTY;
    m.uxl = XL_64;
    m.sxl = XL_64;
    mstatus_value = xlen_t'(m);
  end

  always_comb begin
    dcsr_t d;
    d = '0;
    d.debugver = DCSR_DEBUGVER;
    d.ebreakm = s_q.dcsr_ebreakm;
    d.ebreaks = s_q.dcsr_ebreaks;
    d.ebreaku = s_q.dcsr_ebreaku;
    d.stopcount = s_q.dcsr_stopcount;
    d.cause = s_q.dcsr_cause;
    d.mprven = 1'b1;
    d.step = s_q.dcsr_step;
    d.prv = s_q.dcsr_prv;
    dcsr_value = xlen_t'(d);
    buserr_value = '0;
    buserr_value[0] = s_q.buserr_valid;
    buserr_value[1] = s_q.buserr_overflow;
    buserr_value[4:2] = s_q.buserr_cause;
    buserr_value[PADDR_BITS-1:6] = s_q.buserr_line;
  end

  always_comb begin
    rd_hit = 1'b1;
    rd_value = '0;
    case (rd_addr)
      // The access check makes these illegal while FS is Off
      CSR_FFLAGS:     rd_value = {59'd0, s_q.fflags};
      CSR_FRM:        rd_value = {61'd0, s_q.frm};
      CSR_FCSR:       rd_value = {56'd0, s_q.frm, s_q.fflags};
      CSR_SSTATUS:    rd_value = mstatus_value & SSTATUS_RMASK;
      CSR_SIE:        rd_value = s_q.mie_r & s_q.mideleg;
      CSR_STVEC:      rd_value = {s_q.stvec_base, 1'b0, s_q.stvec_vectored};
      CSR_SCOUNTEREN: rd_value = {53'd0, s_q.scounteren};
      CSR_SENVCFG:    rd_value = '0;
      CSR_SSCRATCH:   rd_value = s_q.sscratch;
      CSR_SEPC:       rd_value = {s_q.sepc, 1'b0};
      CSR_SCAUSE:     rd_value = {s_q.scause_irq, 58'd0, s_q.scause_code};
      CSR_STVAL:      rd_value = s_q.stval;
      CSR_SIP:        rd_value = mip & s_q.mideleg;
      CSR_SATP: begin
        rd_value = {s_q.satp_sv39 ? SATP_MODE_SV39 : SATP_MODE_BARE, s_q.satp_asid, 16'd0,
                    s_q.satp_ppn};
      end
      CSR_MSTATUS:    rd_value = mstatus_value;
      CSR_MISA:       rd_value = MISA_VALUE;
      CSR_MEDELEG:    rd_value = s_q.medeleg;
      CSR_MIDELEG:    rd_value = s_q.mideleg;
      CSR_MIE:        rd_value = s_q.mie_r;
      CSR_MTVEC:      rd_value = {s_q.mtvec_base, 1'b0, s_q.mtvec_vectored};
      CSR_MCOUNTEREN: rd_value = {53'd0, s_q.mcounteren};
      CSR_MENVCFG:    rd_value = '0;
      CSR_MSCRATCH:   rd_value = s_q.mscratch;
      CSR_MEPC:       rd_value = {s_q.mepc, 1'b0};
      CSR_MCAUSE:     rd_value = {s_q.mcause_irq, 58'd0, s_q.mcause_code};
      CSR_MTVAL:      rd_value = s_q.mtval;
      CSR_MIP:        rd_value = mip;
      CSR_DCSR:       rd_value = dcsr_value;
      CSR_DPC:        rd_value = {s_q.dpc, 1'b0};
      CSR_DSCRATCH0:  rd_value = s_q.dscratch0;
      CSR_DSCRATCH1:  rd_value = s_q.dscratch1;
      CSR_MWHCTL:     rd_value = xlen_t'(s_q.mwhctl);
      CSR_MWHBUSERR:  rd_value = buserr_value;
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MCONFIGPTR: rd_value = '0;
      CSR_MHARTID:    rd_value = hart_id;
      default: begin
        // PMP: no entries; the even pmpcfg registers and every pmpaddr read 0
        rd_hit = (rd_addr >= CSR_PMPCFG0 && rd_addr <= CSR_PMPCFG14 && !rd_addr[0]) ||
            (rd_addr >= CSR_PMPADDR0 && rd_addr <= CSR_PMPADDR63);
      end
    endcase
    // csrrs / csrrc modify the software SEIP bit, not the input
    rd_rmw = rd_value;
    if (rd_addr == CSR_MIP) begin
      rd_rmw = mip_rmw;
    end else if (rd_addr == CSR_SIP) begin
      rd_rmw = mip_rmw & s_q.mideleg;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state: FP accrual, CSR write, then trap update, then the bus-error record
  // ---------------------------------------------------------------------------
  // Fields of a mstatus / sstatus write (sstatus writes only the bits of its mask)
  logic status_wr;
  xlen_t status_mask;

  assign status_wr = wr_en && (wr_addr == CSR_MSTATUS || wr_addr == CSR_SSTATUS);
  assign status_mask = (wr_addr == CSR_MSTATUS) ? MSTATUS_WMASK : SSTATUS_WMASK;
  // Only the mask bits of stored fields are read
  (* unused *) logic unused_status_mask;
  assign unused_status_mask = ^status_mask;

  always_comb begin
    xlen_t v;
    v = wr_data;
    s_d = s_q;
    // Retiring FP instructions are older than any CSR instruction written in the same
    // cycle (it is at the head, nothing retires while it executes), so the write wins
    s_d.fflags = s_q.fflags | fflags_accrue;
    if (fp_dirty) s_d.fs = FS_DIRTY;
    if (status_wr) begin
      if (status_mask[1]) s_d.sie = v[1];
      if (status_mask[3]) s_d.mie = v[3];
      if (status_mask[5]) s_d.spie = v[5];
      if (status_mask[7]) s_d.mpie = v[7];
      if (status_mask[8]) s_d.spp = v[8];
      // MPP is WARL: 2 is not a privilege and leaves the field unchanged
      if (status_mask[11] && v[12:11] != 2'd2) s_d.mpp = priv_e'(v[12:11]);
      // FS: every value is legal
      if (status_mask[13]) s_d.fs = fs_e'(v[14:13]);
      if (status_mask[17]) s_d.mprv = v[17];
      if (status_mask[18]) s_d.sum_perm = v[18];
      if (status_mask[19]) s_d.mxr = v[19];
      if (status_mask[20]) s_d.tvm = v[20];
      if (status_mask[21]) s_d.tw = v[21];
      if (status_mask[22]) s_d.tsr = v[22];
    end
    if (wr_en) begin
      case (wr_addr)
        // A write of the FP state makes it Dirty
        CSR_FFLAGS: begin
          s_d.fflags = v[4:0];
          s_d.fs = FS_DIRTY;
        end
        CSR_FRM: begin
          s_d.frm = v[2:0];
          s_d.fs = FS_DIRTY;
        end
        CSR_FCSR: begin
          s_d.fflags = v[4:0];
          s_d.frm = v[7:5];
          s_d.fs = FS_DIRTY;
        end
        CSR_SIE: begin
          s_d.mie_r = (s_q.mie_r & ~s_q.mideleg) | (v & s_q.mideleg & MIE_WMASK);
        end
        CSR_MIE:        s_d.mie_r = v & MIE_WMASK;
        CSR_STVEC: begin
          s_d.stvec_base = v[63:2];
          s_d.stvec_vectored = v[0];
        end
        CSR_MTVEC: begin
          s_d.mtvec_base = v[63:2];
          s_d.mtvec_vectored = v[0];
        end
        CSR_SCOUNTEREN: s_d.scounteren = v[10:0] & COUNTEREN_WMASK;
        CSR_MCOUNTEREN: s_d.mcounteren = v[10:0] & COUNTEREN_WMASK;
        CSR_SSCRATCH:   s_d.sscratch = v;
        CSR_MSCRATCH:   s_d.mscratch = v;
        CSR_SEPC:       s_d.sepc = v[63:1];
        CSR_MEPC:       s_d.mepc = v[63:1];
        CSR_SCAUSE: begin
          s_d.scause_irq = v[63];
          s_d.scause_code = v[4:0];
        end
        CSR_MCAUSE: begin
          s_d.mcause_irq = v[63];
          s_d.mcause_code = v[4:0];
        end
        CSR_STVAL:      s_d.stval = v;
        CSR_MTVAL:      s_d.mtval = v;
        CSR_SIP: begin
          // Only SSIP and LCOFIP are writable through sip, each only when delegated
          if (s_q.mideleg[IRQ_BIT_SSI]) s_d.ssip = v[IRQ_BIT_SSI];
          if (s_q.mideleg[IRQ_BIT_LCOF]) s_d.lcofip = v[IRQ_BIT_LCOF];
        end
        CSR_MIP: begin
          // Writable bits: SSIP, STIP, the software SEIP and LCOFIP
          s_d.ssip = v[IRQ_BIT_SSI];
          s_d.stip = v[IRQ_BIT_STI];
          s_d.seip_sw = v[IRQ_BIT_SEI];
          s_d.lcofip = v[IRQ_BIT_LCOF];
        end
        CSR_MEDELEG:    s_d.medeleg = v & MEDELEG_WMASK;
        CSR_MIDELEG:    s_d.mideleg = v & MIDELEG_WMASK;
        CSR_SATP: begin
          // MODE is WARL: a mode other than Bare and Sv39 leaves the register unchanged
          if (v[63:60] == SATP_MODE_BARE || v[63:60] == SATP_MODE_SV39) begin
            s_d.satp_sv39 = v[63:60] == SATP_MODE_SV39;
            s_d.satp_asid = v[59:44];
            s_d.satp_ppn = v[27:0];
          end
        end
        CSR_DCSR: begin
          s_d.dcsr_ebreakm = v[15];
          s_d.dcsr_ebreaks = v[13];
          s_d.dcsr_ebreaku = v[12];
          s_d.dcsr_stopcount = v[10];
          s_d.dcsr_step = v[2];
          // prv is WARL: 2 is not a privilege and leaves the field unchanged
          if (v[1:0] != 2'd2) s_d.dcsr_prv = priv_e'(v[1:0]);
        end
        CSR_DPC:        s_d.dpc = v[63:1];
        CSR_DSCRATCH0:  s_d.dscratch0 = v;
        CSR_DSCRATCH1:  s_d.dscratch1 = v;
        CSR_MWHCTL:     s_d.mwhctl = mwhctl_t'(v[MWHCTL_BITS-1:0]);
        CSR_MWHBUSERR: begin
          // A write with bit 0 clear clears the record; software cannot create one
          if (!v[0]) begin
            s_d.buserr_valid = 1'b0;
            s_d.buserr_overflow = 1'b0;
            s_d.buserr_cause = BUSERR_WRITEBACK;
            s_d.buserr_line = '0;
          end
        end
        default: ;
      endcase
    end

    // Trap entry into M or S, debug entry, xRET
    if (upd.to_m) begin
      s_d.mepc = upd.epc[63:1];
      s_d.mcause_irq = upd.irq;
      s_d.mcause_code = upd.code;
      s_d.mtval = upd.tval;
      s_d.mpie = s_q.mie;
      s_d.mie = 1'b0;
      s_d.mpp = s_q.priv;
      s_d.priv = PRIV_M;
    end
    if (upd.to_s) begin
      s_d.sepc = upd.epc[63:1];
      s_d.scause_irq = upd.irq;
      s_d.scause_code = upd.code;
      s_d.stval = upd.tval;
      s_d.spie = s_q.sie;
      s_d.sie = 1'b0;
      s_d.spp = s_q.priv == PRIV_S;
      s_d.priv = PRIV_S;
    end
    if (upd.dbg_enter) begin
      s_d.dpc = upd.dpc[63:1];
      s_d.dcsr_cause = upd.dbg_cause;
      s_d.dcsr_prv = s_q.priv;
      s_d.priv = PRIV_M;
      s_d.debug_mode = 1'b1;
    end
    if (upd.mret) begin
      s_d.priv = s_q.mpp;
      s_d.mie = s_q.mpie;
      s_d.mpie = 1'b1;
      s_d.mpp = PRIV_U;
      if (s_q.mpp != PRIV_M) s_d.mprv = 1'b0;
    end
    if (upd.sret) begin
      s_d.priv = s_q.spp ? PRIV_S : PRIV_U;
      s_d.sie = s_q.spie;
      s_d.spie = 1'b1;
      s_d.spp = 1'b0;
      s_d.mprv = 1'b0;
    end
    if (upd.dret) begin
      s_d.priv = s_q.dcsr_prv;
      if (s_q.dcsr_prv != PRIV_M) s_d.mprv = 1'b0;
      s_d.debug_mode = 1'b0;
    end

    // Counter overflow: set after a software write of the same cycle
    if (lcof_set) begin
      s_d.lcofip = 1'b1;
    end

    // Imprecise bus error: recorded after a clearing write of the same cycle; the D-cache's
    // before a protocol violation of the same cycle, whose AXI ID goes to LINE bits 3:0
    if (bus_err_valid || proto_err_valid) begin
      if (s_d.buserr_valid) begin
        s_d.buserr_overflow = 1'b1;
      end else begin
        s_d.buserr_valid = 1'b1;
        s_d.buserr_cause = !bus_err_valid ? proto_err_cause :
            (bus_err_refill ? BUSERR_STORE_FILL : BUSERR_WRITEBACK);
        s_d.buserr_line = bus_err_valid ? bus_err_line : line_addr_t'(proto_err_id);
      end
      if ((bus_err_valid && proto_err_valid) || (proto_err_valid && proto_err_more)) begin
        s_d.buserr_overflow = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers: control fields take their reset values; scratch, epc, tval and dpc are data
  // fields, not assigned in reset (the registers chapter marks them "not reset"), so they
  // are enabled flops without reset
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_q.priv <= PRIV_M;
      s_q.debug_mode <= 1'b0;
      s_q.sie <= 1'b0;
      s_q.mie <= 1'b0;
      s_q.spie <= 1'b0;
      s_q.mpie <= 1'b0;
      s_q.spp <= 1'b0;
      s_q.mpp <= PRIV_U;
      s_q.mprv <= 1'b0;
      s_q.sum_perm <= 1'b0;
      s_q.mxr <= 1'b0;
      s_q.tvm <= 1'b0;
      s_q.tw <= 1'b0;
      s_q.tsr <= 1'b0;
      s_q.fs <= FS_OFF;
      s_q.fflags <= '0;
      s_q.frm <= '0;
      s_q.mtvec_base <= '0;
      s_q.mtvec_vectored <= 1'b0;
      s_q.stvec_base <= '0;
      s_q.stvec_vectored <= 1'b0;
      s_q.medeleg <= '0;
      s_q.mideleg <= '0;
      s_q.mie_r <= '0;
      s_q.mcounteren <= '0;
      s_q.scounteren <= '0;
      s_q.mcause_irq <= 1'b0;
      s_q.mcause_code <= '0;
      s_q.scause_irq <= 1'b0;
      s_q.scause_code <= '0;
      s_q.ssip <= 1'b0;
      s_q.stip <= 1'b0;
      s_q.seip_sw <= 1'b0;
      s_q.lcofip <= 1'b0;
      s_q.satp_sv39 <= 1'b0;
      s_q.satp_asid <= '0;
      s_q.satp_ppn <= '0;
      s_q.dcsr_ebreakm <= 1'b0;
      s_q.dcsr_ebreaks <= 1'b0;
      s_q.dcsr_ebreaku <= 1'b0;
      s_q.dcsr_stopcount <= 1'b1;
      s_q.dcsr_cause <= dbg_cause_e'(3'd0);
      s_q.dcsr_step <= 1'b0;
      s_q.dcsr_prv <= PRIV_M;
      s_q.mwhctl <= '1;
      s_q.buserr_valid <= 1'b0;
      s_q.buserr_overflow <= 1'b0;
      s_q.buserr_cause <= BUSERR_WRITEBACK;
      s_q.buserr_line <= '0;
    end else begin
      s_q <= s_d;
    end
  end

endmodule
