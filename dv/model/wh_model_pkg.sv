// wh_model_pkg: transaction-level RV64IMAFDC + Zicsr + Zifencei reference model of wh_core.
// Written from the RISC-V unprivileged and privileged specifications and the
// project's memory map, trace port and custom CSR definitions; it does not use
// the core's RTL. Untimed: one call executes one instruction or takes one trap.
// The checking API (wh_model) steps with the core's commit trace: step_check()
// per retired instruction, take_trap() per trap record. Interrupt timing, I/O
// load data and cycle/hpm counter values are taken from the core; everything
// else is predicted. The Reference model chapter of the specification describes it.
// The rounding FP arithmetic (FMA forms, divide, square root, conversions) is the DPI-C
// reference of the FP unit benches (the host's IEEE 754 arithmetic with the RISC-V rules);
// every other part of F and D is written here.
package wh_model_pkg;

  // Privilege levels as encoded in mstatus.MPP and the trace port.
  localparam bit [1:0] PRV_U = 2'd0;
  localparam bit [1:0] PRV_S = 2'd1;
  localparam bit [1:0] PRV_M = 2'd3;

  // Memory map (physical).
  localparam bit [63:0] IO_REGION_LIMIT = 64'h0000_0000_8000_0000;
  localparam bit [63:0] TEST_FINISHER_ADDR = 64'h0000_0000_0010_0000;
  localparam bit [63:0] UART_TX_ADDR = 64'h0000_0000_1000_0000;
  localparam bit [15:0] FINISHER_PASS = 16'h5555;
  localparam bit [15:0] FINISHER_FAIL = 16'h3333;

  // Debug module addresses (wh_core parameter defaults).
  localparam bit [63:0] DM_HALT_ADDR_DEFAULT = 64'h0000_0000_0000_0800;
  localparam bit [63:0] DM_EXCEPTION_ADDR_DEFAULT = 64'h0000_0000_0000_0808;

  // Exception cause codes.
  localparam bit [63:0] EXC_INSN_ACCESS = 64'd1;
  localparam bit [63:0] EXC_ILLEGAL = 64'd2;
  localparam bit [63:0] EXC_BREAKPOINT = 64'd3;
  localparam bit [63:0] EXC_LOAD_MISALIGNED = 64'd4;
  localparam bit [63:0] EXC_LOAD_ACCESS = 64'd5;
  localparam bit [63:0] EXC_STORE_MISALIGNED = 64'd6;
  localparam bit [63:0] EXC_STORE_ACCESS = 64'd7;
  localparam bit [63:0] EXC_ECALL_U = 64'd8;
  localparam bit [63:0] EXC_ECALL_S = 64'd9;
  localparam bit [63:0] EXC_ECALL_M = 64'd11;
  localparam bit [63:0] EXC_INSN_PAGE_FAULT = 64'd12;
  localparam bit [63:0] EXC_LOAD_PAGE_FAULT = 64'd13;
  localparam bit [63:0] EXC_STORE_PAGE_FAULT = 64'd15;

  // Interrupt numbers (mip/mie bit positions).
  localparam int IRQ_SSI = 1;
  localparam int IRQ_MSI = 3;
  localparam int IRQ_STI = 5;
  localparam int IRQ_MTI = 7;
  localparam int IRQ_SEI = 9;
  localparam int IRQ_MEI = 11;
  localparam int IRQ_LCOFI = 13;
  localparam int IRQ_MBEI = 16;

  // dcsr.cause values the core produces (debug specification).
  localparam bit [2:0] DCAUSE_EBREAK = 3'd1;
  localparam bit [2:0] DCAUSE_TRIGGER = 3'd2;
  localparam bit [2:0] DCAUSE_HALTREQ = 3'd3;
  localparam bit [2:0] DCAUSE_STEP = 3'd4;
  localparam bit [2:0] DCAUSE_RESETHALT = 3'd5;  // halt before the first retirement

  // CSR addresses.
  localparam bit [11:0] CSR_FFLAGS = 12'h001;
  localparam bit [11:0] CSR_FRM = 12'h002;
  localparam bit [11:0] CSR_FCSR = 12'h003;
  localparam bit [11:0] CSR_SSTATUS = 12'h100;
  localparam bit [11:0] CSR_SIE = 12'h104;
  localparam bit [11:0] CSR_STVEC = 12'h105;
  localparam bit [11:0] CSR_SCOUNTEREN = 12'h106;
  localparam bit [11:0] CSR_SENVCFG = 12'h10A;
  localparam bit [11:0] CSR_SSCRATCH = 12'h140;
  localparam bit [11:0] CSR_SEPC = 12'h141;
  localparam bit [11:0] CSR_SCAUSE = 12'h142;
  localparam bit [11:0] CSR_STVAL = 12'h143;
  localparam bit [11:0] CSR_SIP = 12'h144;
  localparam bit [11:0] CSR_SATP = 12'h180;
  localparam bit [11:0] CSR_MSTATUS = 12'h300;
  localparam bit [11:0] CSR_MISA = 12'h301;
  localparam bit [11:0] CSR_MEDELEG = 12'h302;
  localparam bit [11:0] CSR_MIDELEG = 12'h303;
  localparam bit [11:0] CSR_MIE = 12'h304;
  localparam bit [11:0] CSR_MTVEC = 12'h305;
  localparam bit [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam bit [11:0] CSR_MENVCFG = 12'h30A;
  localparam bit [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam bit [11:0] CSR_MHPMEVENT3 = 12'h323;
  localparam bit [11:0] CSR_MHPMEVENT31 = 12'h33F;
  localparam bit [11:0] CSR_MSCRATCH = 12'h340;
  localparam bit [11:0] CSR_MEPC = 12'h341;
  localparam bit [11:0] CSR_MCAUSE = 12'h342;
  localparam bit [11:0] CSR_MTVAL = 12'h343;
  localparam bit [11:0] CSR_MIP = 12'h344;
  localparam bit [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam bit [11:0] CSR_PMPCFG15 = 12'h3AF;
  localparam bit [11:0] CSR_PMPADDR0 = 12'h3B0;
  localparam bit [11:0] CSR_PMPADDR63 = 12'h3EF;
  localparam bit [11:0] CSR_TSELECT = 12'h7A0;
  localparam bit [11:0] CSR_TDATA1 = 12'h7A1;
  localparam bit [11:0] CSR_TDATA2 = 12'h7A2;
  localparam bit [11:0] CSR_TDATA3 = 12'h7A3;
  localparam bit [11:0] CSR_TINFO = 12'h7A4;
  localparam bit [11:0] CSR_SCOUNTOVF = 12'hDA0;
  localparam bit [11:0] CSR_DCSR = 12'h7B0;
  localparam bit [11:0] CSR_DPC = 12'h7B1;
  localparam bit [11:0] CSR_DSCRATCH0 = 12'h7B2;
  localparam bit [11:0] CSR_DSCRATCH1 = 12'h7B3;
  // CSRs the core does not reset (registers chapter: data registers, "not reset").
  localparam bit [11:0] NOT_RESET[9] = '{
      CSR_MSCRATCH,
      CSR_MEPC,
      CSR_MTVAL,
      CSR_SSCRATCH,
      CSR_SEPC,
      CSR_STVAL,
      CSR_DPC,
      CSR_DSCRATCH0,
      CSR_DSCRATCH1
  };
  localparam bit [11:0] CSR_MWHCTL = 12'h7C0;
  localparam bit [11:0] CSR_MWHBUSERR = 12'h7C1;
  localparam bit [11:0] CSR_MCYCLE = 12'hB00;
  localparam bit [11:0] CSR_MINSTRET = 12'hB02;
  localparam bit [11:0] CSR_MHPMCOUNTER3 = 12'hB03;
  localparam bit [11:0] CSR_MHPMCOUNTER31 = 12'hB1F;
  localparam bit [11:0] CSR_CYCLE = 12'hC00;
  localparam bit [11:0] CSR_TIME = 12'hC01;
  localparam bit [11:0] CSR_INSTRET = 12'hC02;
  localparam bit [11:0] CSR_HPMCOUNTER3 = 12'hC03;
  localparam bit [11:0] CSR_HPMCOUNTER31 = 12'hC1F;
  localparam bit [11:0] CSR_MVENDORID = 12'hF11;
  localparam bit [11:0] CSR_MARCHID = 12'hF12;
  localparam bit [11:0] CSR_MIMPID = 12'hF13;
  localparam bit [11:0] CSR_MHARTID = 12'hF14;
  localparam bit [11:0] CSR_MCONFIGPTR = 12'hF15;

  // Number of implemented programmable counters (hpmcounter3..10).
  localparam int HPM_FIRST = 3;
  localparam int HPM_LAST = 10;

  // Kind of memory access, for translation and fault causes.
  typedef enum int {
    ACC_FETCH,
    ACC_LOAD,
    ACC_STORE
  } wh_acc_e;

  // Outcome of executing one instruction when it does not retire.
  typedef struct {
    bit        exc;           // a synchronous exception is raised
    bit [63:0] cause;         // exception cause code
    bit [63:0] tval;          // value for mtval/stval
    bit        debug_ebreak;  // an ebreak that enters (or re-enters) debug mode
    bit        debug_trigger; // a trigger with action 1 fires: debug entry, cause 2
    bit        unknown;       // the instruction could not be fetched (I/O region, no trace bits)
  } wh_exc_t;

  // FP operations of the model (wh_model_fpu).
  typedef enum int {
    FPO_LOAD,
    FPO_STORE,
    FPO_MADD,
    FPO_MSUB,
    FPO_NMSUB,
    FPO_NMADD,
    FPO_ADD,
    FPO_SUB,
    FPO_MUL,
    FPO_DIV,
    FPO_SQRT,
    FPO_SGNJ,
    FPO_SGNJN,
    FPO_SGNJX,
    FPO_MIN,
    FPO_MAX,
    FPO_EQ,
    FPO_LT,
    FPO_LE,
    FPO_CLASS,
    FPO_MV_X_F,
    FPO_MV_F_X,
    FPO_CVT_F_F,
    FPO_CVT_X_F,
    FPO_CVT_F_X
  } wh_fp_op_e;

  // One decoded F or D instruction.
  typedef struct {
    wh_fp_op_e op;
    bit        dbl;      // format D (else S); for FCVT.S.D / FCVT.D.S the result format
    bit [1:0]  ifmt;     // integer format of a conversion: W, WU, L, LU
    bit [2:0]  rm;       // rounding mode, DYN resolved through frm
    bit [4:0]  rd;
    bit [4:0]  rs1;
    bit [4:0]  rs2;
    bit [4:0]  rs3;
    bit        rd_fp;    // the destination is an FP register (else an x register or none)
    bit        rd_int;   // the destination is an x register
    bit        rs1_int;  // rs1 is an x register (address base, FMV.W.X/FMV.D.X, FCVT from X)
    bit        rs1_fp;   // rs1 is an FP operand
    bit        rs2_fp;   // rs2 is an FP operand (store data included)
    bit        rs3_fp;
    bit        dirty;    // sets mstatus.FS to Dirty when it retires
    bit [63:0] imm;      // load and store offset
    int unsigned size;   // load and store bytes
  } wh_fp_insn_t;

  // DPI-C reference of the FP unit benches (dv/unit/fpu/tb_fpu_ref.c). Encodings: format
  // 0 S, 1 D; rounding mode as rm; flags as fflags; FMA op 0 MADD, 1 MSUB, 2 NMSUB, 3 NMADD,
  // 4 ADD, 5 SUB, 6 MUL; divide/sqrt op 0 DIV, 1 SQRT; conversion op 0 between the formats,
  // 1 FP to integer, 2 integer to FP, with ifmt 0 W, 1 WU, 2 L, 3 LU. Register values are
  // 64 bits (binary32 NaN-boxed); results are canonical NaNs and NaN-boxed.
  import "DPI-C" function longint unsigned fpref_fma(
    input int op,
    input int fmt,
    input int rm,
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned c,
    output int flags
  );
  import "DPI-C" function longint unsigned fpref_divsqrt(
    input int op,
    input int fmt,
    input int rm,
    input longint unsigned a,
    input longint unsigned b,
    output int flags
  );
  import "DPI-C" function longint unsigned fpref_cvt(
    input int op,
    input int fmt,
    input int ifmt,
    input int rm,
    input longint unsigned a,
    output int flags
  );

  `include "wh_commit_rec.sv"
  `include "wh_trap_rec.sv"
  `include "wh_model_mem.sv"
  `include "wh_model_rvc.sv"
  `include "wh_model_alu.sv"
  `include "wh_model_fpu.sv"
  `include "wh_model_trig.sv"
  `include "wh_model_csr.sv"
  `include "wh_model_mmu.sv"
  `include "wh_model_hart.sv"
  `include "wh_model.sv"

endpackage
