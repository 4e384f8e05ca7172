// wh_isa_pkg: RISC-V encodings used by the wh_core (RV64IMAFDC, Zicsr, Zifencei,
// privileged architecture with M/S/U and Sv39, debug CSRs) and the core's custom CSRs.
//
// Names follow the RISC-V unprivileged and privileged specifications. No logic.
package wh_isa_pkg;

  localparam int unsigned XLEN = 64;
  localparam int unsigned ILEN = 32;

  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [ILEN-1:0] insn_t;
  typedef logic [4:0] areg_t;
  typedef logic [11:0] csr_addr_t;

  // ---------------------------------------------------------------------------
  // Major opcodes (bits 6:0 of a 32-bit instruction)
  // ---------------------------------------------------------------------------
  typedef enum logic [6:0] {
    OPC_LOAD     = 7'b0000011,
    OPC_MISC_MEM = 7'b0001111,
    OPC_OP_IMM   = 7'b0010011,
    OPC_AUIPC    = 7'b0010111,
    OPC_OP_IMM32 = 7'b0011011,
    OPC_STORE    = 7'b0100011,
    OPC_AMO      = 7'b0101111,
    OPC_OP       = 7'b0110011,
    OPC_LUI      = 7'b0110111,
    OPC_OP32     = 7'b0111011,
    OPC_BRANCH   = 7'b1100011,
    OPC_JALR     = 7'b1100111,
    OPC_JAL      = 7'b1101111,
    OPC_SYSTEM   = 7'b1110011,
    OPC_LOAD_FP  = 7'b0000111,
    OPC_STORE_FP = 7'b0100111,
    OPC_MADD     = 7'b1000011,
    OPC_MSUB     = 7'b1000111,
    OPC_NMSUB    = 7'b1001011,
    OPC_NMADD    = 7'b1001111,
    OPC_OP_FP    = 7'b1010011
  } opcode_e;

  // Compressed quadrants (bits 1:0 of a 16-bit parcel; 2'b11 marks a 32-bit instruction)
  localparam logic [1:0] RVC_Q0 = 2'b00;
  localparam logic [1:0] RVC_Q1 = 2'b01;
  localparam logic [1:0] RVC_Q2 = 2'b10;
  localparam logic [1:0] INSN_32BIT = 2'b11;

  // funct3 of branches
  localparam logic [2:0] F3_BEQ = 3'b000;
  localparam logic [2:0] F3_BNE = 3'b001;
  localparam logic [2:0] F3_BLT = 3'b100;
  localparam logic [2:0] F3_BGE = 3'b101;
  localparam logic [2:0] F3_BLTU = 3'b110;
  localparam logic [2:0] F3_BGEU = 3'b111;

  // funct3 of SYSTEM
  localparam logic [2:0] F3_PRIV = 3'b000;
  localparam logic [2:0] F3_CSRRW = 3'b001;
  localparam logic [2:0] F3_CSRRS = 3'b010;
  localparam logic [2:0] F3_CSRRC = 3'b011;
  localparam logic [2:0] F3_CSRRWI = 3'b101;
  localparam logic [2:0] F3_CSRRSI = 3'b110;
  localparam logic [2:0] F3_CSRRCI = 3'b111;

  // Full encodings of the fixed privileged instructions
  localparam insn_t INSN_ECALL = 32'h0000_0073;
  localparam insn_t INSN_EBREAK = 32'h0010_0073;
  localparam insn_t INSN_MRET = 32'h3020_0073;
  localparam insn_t INSN_SRET = 32'h1020_0073;
  localparam insn_t INSN_DRET = 32'h7b20_0073;
  localparam insn_t INSN_WFI = 32'h1050_0073;
  localparam logic [6:0] F7_SFENCE_VMA = 7'b0001001;

  // funct5 of AMOs (bits 31:27)
  typedef enum logic [4:0] {
    AMO5_ADD  = 5'b00000,
    AMO5_SWAP = 5'b00001,
    AMO5_LR   = 5'b00010,
    AMO5_SC   = 5'b00011,
    AMO5_XOR  = 5'b00100,
    AMO5_OR   = 5'b01000,
    AMO5_AND  = 5'b01100,
    AMO5_MIN  = 5'b10000,
    AMO5_MAX  = 5'b10100,
    AMO5_MINU = 5'b11000,
    AMO5_MAXU = 5'b11100
  } amo_funct5_e;

  // ---------------------------------------------------------------------------
  // Privilege levels
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_S = 2'b01,
    PRIV_M = 2'b11
  } priv_e;

  // ---------------------------------------------------------------------------
  // Trap causes (mcause/scause exception codes; interrupt codes use the same width)
  // ---------------------------------------------------------------------------
  typedef enum logic [4:0] {
    EXC_INSN_MISALIGNED  = 5'd0,
    EXC_INSN_ACCESS      = 5'd1,
    EXC_ILLEGAL_INSN     = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_S          = 5'd9,
    EXC_ECALL_M          = 5'd11,
    EXC_INSN_PAGE_FAULT  = 5'd12,
    EXC_LOAD_PAGE_FAULT  = 5'd13,
    EXC_STORE_PAGE_FAULT = 5'd15,
    // Internal code, never written to mcause or scause: a load or store trigger with
    // action = debug-mode entry (the ROB takes a debug entry with dcsr.cause = 2)
    EXC_TRIGGER_DEBUG    = 5'd24
  } exc_code_e;

  typedef enum logic [4:0] {
    IRQ_S_SOFT   = 5'd1,
    IRQ_M_SOFT   = 5'd3,
    IRQ_S_TIMER  = 5'd5,
    IRQ_M_TIMER  = 5'd7,
    IRQ_S_EXT    = 5'd9,
    IRQ_M_EXT    = 5'd11,
    IRQ_LCOF     = 5'd13,   // local counter overflow (Sscofpmf)
    IRQ_BUS_ERR  = 5'd16    // local interrupt: imprecise write-back bus error
  } irq_code_e;

  // Debug-mode entry causes (dcsr.cause)
  typedef enum logic [2:0] {
    DBG_CAUSE_EBREAK  = 3'd1,
    DBG_CAUSE_TRIGGER = 3'd2,
    DBG_CAUSE_HALTREQ = 3'd3,
    DBG_CAUSE_STEP    = 3'd4,
    DBG_CAUSE_RESETHALT = 3'd5   // halt request taken before any instruction retired
  } dbg_cause_e;

  // ---------------------------------------------------------------------------
  // CSR addresses
  // ---------------------------------------------------------------------------
  // Unprivileged counters
  localparam csr_addr_t CSR_CYCLE = 12'hC00;
  localparam csr_addr_t CSR_TIME = 12'hC01;
  localparam csr_addr_t CSR_INSTRET = 12'hC02;
  localparam csr_addr_t CSR_HPMCOUNTER3 = 12'hC03;
  localparam csr_addr_t CSR_HPMCOUNTER10 = 12'hC0A;
  // Floating point (F and D)
  localparam csr_addr_t CSR_FFLAGS = 12'h001;
  localparam csr_addr_t CSR_FRM = 12'h002;
  localparam csr_addr_t CSR_FCSR = 12'h003;
  // Supervisor
  localparam csr_addr_t CSR_SSTATUS = 12'h100;
  localparam csr_addr_t CSR_SIE = 12'h104;
  localparam csr_addr_t CSR_STVEC = 12'h105;
  localparam csr_addr_t CSR_SCOUNTEREN = 12'h106;
  localparam csr_addr_t CSR_SENVCFG = 12'h10A;
  localparam csr_addr_t CSR_SSCRATCH = 12'h140;
  localparam csr_addr_t CSR_SEPC = 12'h141;
  localparam csr_addr_t CSR_SCAUSE = 12'h142;
  localparam csr_addr_t CSR_STVAL = 12'h143;
  localparam csr_addr_t CSR_SIP = 12'h144;
  localparam csr_addr_t CSR_SATP = 12'h180;
  localparam csr_addr_t CSR_SCOUNTOVF = 12'hDA0;
  // Machine
  localparam csr_addr_t CSR_MVENDORID = 12'hF11;
  localparam csr_addr_t CSR_MARCHID = 12'hF12;
  localparam csr_addr_t CSR_MIMPID = 12'hF13;
  localparam csr_addr_t CSR_MHARTID = 12'hF14;
  localparam csr_addr_t CSR_MCONFIGPTR = 12'hF15;
  localparam csr_addr_t CSR_MSTATUS = 12'h300;
  localparam csr_addr_t CSR_MISA = 12'h301;
  localparam csr_addr_t CSR_MEDELEG = 12'h302;
  localparam csr_addr_t CSR_MIDELEG = 12'h303;
  localparam csr_addr_t CSR_MIE = 12'h304;
  localparam csr_addr_t CSR_MTVEC = 12'h305;
  localparam csr_addr_t CSR_MCOUNTEREN = 12'h306;
  localparam csr_addr_t CSR_MENVCFG = 12'h30A;
  localparam csr_addr_t CSR_MCOUNTINHIBIT = 12'h320;
  localparam csr_addr_t CSR_MHPMEVENT3 = 12'h323;
  localparam csr_addr_t CSR_MHPMEVENT10 = 12'h32A;
  localparam csr_addr_t CSR_MSCRATCH = 12'h340;
  localparam csr_addr_t CSR_MEPC = 12'h341;
  localparam csr_addr_t CSR_MCAUSE = 12'h342;
  localparam csr_addr_t CSR_MTVAL = 12'h343;
  localparam csr_addr_t CSR_MIP = 12'h344;
  localparam csr_addr_t CSR_MCYCLE = 12'hB00;
  localparam csr_addr_t CSR_MINSTRET = 12'hB02;
  localparam csr_addr_t CSR_MHPMCOUNTER3 = 12'hB03;
  localparam csr_addr_t CSR_MHPMCOUNTER10 = 12'hB0A;
  // Triggers (Sdtrig)
  localparam csr_addr_t CSR_TSELECT = 12'h7A0;
  localparam csr_addr_t CSR_TDATA1 = 12'h7A1;
  localparam csr_addr_t CSR_TDATA2 = 12'h7A2;
  localparam csr_addr_t CSR_TDATA3 = 12'h7A3;
  localparam csr_addr_t CSR_TINFO = 12'h7A4;
  // Debug
  localparam csr_addr_t CSR_DCSR = 12'h7B0;
  localparam csr_addr_t CSR_DPC = 12'h7B1;
  localparam csr_addr_t CSR_DSCRATCH0 = 12'h7B2;
  localparam csr_addr_t CSR_DSCRATCH1 = 12'h7B3;
  // Custom machine read/write CSRs of the wh_core
  localparam csr_addr_t CSR_MWHCTL = 12'h7C0;
  localparam csr_addr_t CSR_MWHBUSERR = 12'h7C1;

  // Fields of mwhctl (feature enables; every bit resets to 1)
  typedef struct packed {
    logic branch_pred_en;   // bit 4: 0 = every fetch block predicts fall-through
    logic prefetch_en;      // bit 3: I-cache next-line prefetch
    logic store_set_en;     // bit 2: store-set predictor
    logic load_spec_en;     // bit 1: speculative wakeup of load consumers
    logic mop_group_en;     // bit 0: macro-op detection and grouping
  } mwhctl_t;
  localparam int unsigned MWHCTL_BITS = $bits(mwhctl_t);

  // mstatus.FS (and the FP state it describes): Off makes every F and D instruction and
  // every access to fflags, frm and fcsr illegal
  typedef enum logic [1:0] {
    FS_OFF     = 2'd0,
    FS_INITIAL = 2'd1,
    FS_CLEAN   = 2'd2,
    FS_DIRTY   = 2'd3
  } fs_e;

  // Rounding-mode field values (rm, frm); 5 and 6 are reserved, 7 (DYN) selects frm
  localparam logic [2:0] RM_FIELD_DYN = 3'b111;

  // mstatus fields (RV64 with F and D: FS and SD are implemented; VS and XS are zero)
  typedef struct packed {
    logic sd;
    logic [24:0] wpri63;
    logic mbe;
    logic sbe;
    logic [1:0] sxl;
    logic [1:0] uxl;
    logic [8:0] wpri23;
    logic tsr;
    logic tw;
    logic tvm;
    logic mxr;
    logic sum;
    logic mprv;
    logic [1:0] xs;
    logic [1:0] fs;
    logic [1:0] mpp;
    logic [1:0] vs;
    logic spp;
    logic mpie;
    logic ube;
    logic spie;
    logic wpri4;
    logic mie;
    logic wpri2;
    logic sie;
    logic wpri0;
  } mstatus_t;

  // satp (Sv39)
  localparam logic [3:0] SATP_MODE_BARE = 4'd0;
  localparam logic [3:0] SATP_MODE_SV39 = 4'd8;
  typedef struct packed {
    logic [3:0] mode;
    logic [15:0] asid;
    logic [43:0] ppn;
  } satp_t;

  // Sv39 page-table entry
  localparam int unsigned PAGE_OFFSET_BITS = 12;
  localparam int unsigned SV39_VPN_BITS = 9;
  localparam int unsigned SV39_LEVELS = 3;
  localparam int unsigned SV39_VADDR_BITS = 39;
  typedef struct packed {
    logic n;
    logic [1:0] pbmt;
    logic [6:0] reserved;
    logic [43:0] ppn;
    logic [1:0] rsw;
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic v;
  } sv39_pte_t;

  // dcsr fields of the RISC-V debug specification
  typedef struct packed {
    logic [3:0] debugver;
    logic reserved27;
    logic [2:0] extcause;
    logic [3:0] reserved20;
    logic cetrig;
    logic pelp;
    logic ebreakvs;
    logic ebreakvu;
    logic ebreakm;
    logic reserved14;
    logic ebreaks;
    logic ebreaku;
    logic stepie;
    logic stopcount;
    logic stoptime;
    logic [2:0] cause;
    logic v;
    logic mprven;
    logic nmip;
    logic step;
    logic [1:0] prv;
  } dcsr_t;

endpackage
