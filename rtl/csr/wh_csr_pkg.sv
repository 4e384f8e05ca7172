// wh_csr_pkg: register state, write masks and trap-update record of the trap and CSR unit.
//
// The masks are the registers chapter's write masks (mip's writable bits SSIP, STIP and
// SEIP are written field by field). csr_state_t holds every CSR field the unit stores
// (read-only and zero fields are not stored); trap_upd_t is the state change of one trap
// entry, xRET or debug entry, computed by wh_csr_trap and applied by wh_csr_file. No logic.
package wh_csr_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // Write masks
  localparam xlen_t MSTATUS_WMASK = 64'h0000_0000_007E_79AA;
  localparam xlen_t SSTATUS_WMASK = 64'h0000_0000_000C_6122;
  // sstatus read view: SIE, SPIE, UBE, SPP, VS, FS, XS, SUM, MXR, UXL, SD
  localparam xlen_t SSTATUS_RMASK = 64'h8000_0003_000D_E762;
  localparam xlen_t MIE_WMASK = 64'h0000_0000_0001_2AAA;
  localparam xlen_t MEDELEG_WMASK = 64'h0000_0000_0000_B3FF;
  localparam xlen_t MIDELEG_WMASK = 64'h0000_0000_0000_2222;
  localparam logic [10:0] COUNTEREN_WMASK = 11'h7FF;
  // MXL 64; extensions A, C, D, F, I, M, S, U
  localparam xlen_t MISA_VALUE = 64'h8000_0000_0014_112D;
  localparam logic [1:0] XL_64 = 2'd2;
  localparam logic [3:0] DCSR_DEBUGVER = 4'd4;

  // mip / mie bit positions
  localparam int unsigned IRQ_BIT_SSI = 1;
  localparam int unsigned IRQ_BIT_MSI = 3;
  localparam int unsigned IRQ_BIT_STI = 5;
  localparam int unsigned IRQ_BIT_MTI = 7;
  localparam int unsigned IRQ_BIT_SEI = 9;
  localparam int unsigned IRQ_BIT_MEI = 11;
  localparam int unsigned IRQ_BIT_LCOF = 13;
  localparam int unsigned IRQ_BIT_MBEI = 16;

  typedef struct packed {
    // Privilege and debug mode
    priv_e priv;
    logic debug_mode;
    // mstatus fields that are stored
    logic sie;
    logic mie;
    logic spie;
    logic mpie;
    logic spp;
    priv_e mpp;
    logic mprv;
    logic sum_perm;             // mstatus.SUM
    logic mxr;
    logic tvm;
    logic tw;
    logic tsr;
    fs_e fs;                    // mstatus.FS
    // Floating point (fcsr)
    fflags_t fflags;
    logic [2:0] frm;
    // Trap setup
    logic [63:2] mtvec_base;
    logic mtvec_vectored;
    logic [63:2] stvec_base;
    logic stvec_vectored;
    xlen_t medeleg;
    xlen_t mideleg;
    xlen_t mie_r;          // mie register (bits of MIE_WMASK)
    logic [10:0] mcounteren;
    logic [10:0] scounteren;
    // Trap handling
    xlen_t mscratch;
    xlen_t sscratch;
    logic [63:1] mepc;
    logic [63:1] sepc;
    logic mcause_irq;
    logic [4:0] mcause_code;
    logic scause_irq;
    logic [4:0] scause_code;
    xlen_t mtval;
    xlen_t stval;
    // Software bits of mip
    logic ssip;
    logic stip;
    logic seip_sw;
    logic lcofip;               // local counter overflow (Sscofpmf)
    // Translation
    logic satp_sv39;
    asid_t satp_asid;
    logic [27:0] satp_ppn;
    // Debug
    logic dcsr_ebreakm;
    logic dcsr_ebreaks;
    logic dcsr_ebreaku;
    logic dcsr_stopcount;
    dbg_cause_e dcsr_cause;
    logic dcsr_step;
    priv_e dcsr_prv;
    logic [63:1] dpc;
    xlen_t dscratch0;
    xlen_t dscratch1;
    // Custom
    mwhctl_t mwhctl;
    logic buserr_valid;
    logic buserr_overflow;
    buserr_cause_e buserr_cause;
    line_addr_t buserr_line;
  } csr_state_t;

  // State change of a trap entry, xRET or debug entry (at most one a cycle)
  typedef struct packed {
    logic to_m;            // trap into M
    logic to_s;            // trap into S (delegated)
    logic dbg_enter;       // debug-mode entry
    logic mret;
    logic sret;
    logic dret;
    logic irq;             // the trap is an interrupt
    logic [4:0] code;      // exception or interrupt code
    vaddr_t epc;
    xlen_t tval;
    dbg_cause_e dbg_cause;
    vaddr_t dpc;
  } trap_upd_t;

endpackage
