// wh_core_pkg: widths, index types, micro-op formats and inter-unit records of the wh_core.
//
// Index types are sized for the largest configuration record (wh_cfg_pkg::MAX_*); a
// smaller record uses the low entries. Every record passed between units through the
// interfaces in rtl/if is defined here, so that all units agree on field names and
// encodings. No logic, except the address compares and firing rules of the debug triggers
// (trig_compare to trig_action), which decode and the LSU share.
package wh_core_pkg;

  import wh_isa_pkg::*;
  import wh_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // Address and data widths
  // ---------------------------------------------------------------------------
  localparam int unsigned PADDR_BITS = 40;
  localparam int unsigned FETCH_BYTES = 16;  // fetch block
  localparam int unsigned FETCH_PARCELS = FETCH_BYTES / 2;  // 16-bit parcels in a block
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 8 * LINE_BYTES;
  localparam int unsigned BUS_DATA_BITS = 128;  // AXI data width
  localparam int unsigned BUS_STRB_BITS = BUS_DATA_BITS / 8;
  localparam int unsigned LINE_BEATS = LINE_BYTES / (BUS_DATA_BITS / 8);
  localparam int unsigned AXI_ID_BITS = 4;
  localparam int unsigned AXI_ADDR_BITS = PADDR_BITS;
  localparam int unsigned ASID_BITS = 16;

  typedef logic [63:0] vaddr_t;  // effective / virtual address, full width
  typedef logic [PADDR_BITS-1:0] paddr_t;
  typedef logic [PADDR_BITS-1:6] line_addr_t;  // 64-byte line address
  typedef logic [8*FETCH_BYTES-1:0] fetch_block_t;
  typedef logic [BUS_DATA_BITS-1:0] bus_data_t;
  typedef logic [BUS_STRB_BITS-1:0] bus_strb_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [ASID_BITS-1:0] asid_t;

  // Memory map: the I/O region is uncached and accessed only at the ROB head.
  localparam paddr_t IO_REGION_BASE = 40'h00_0000_0000;
  localparam paddr_t IO_REGION_LIMIT = 40'h00_7FFF_FFFF;  // inclusive
  localparam paddr_t MEM_REGION_BASE = 40'h00_8000_0000;
  // Debug module page inside the I/O region (DM_HALT_ADDR, DM_EXCEPTION_ADDR): the only
  // I/O addresses from which instructions are fetched, uncached, one 16-byte beat a block.
  localparam paddr_t DEBUG_REGION_BASE = 40'h00_0000_0000;
  localparam paddr_t DEBUG_REGION_LIMIT = 40'h00_0000_0FFF;  // inclusive

  // Access type of a translation request
  typedef enum logic [1:0] {
    TLB_FETCH,
    TLB_LOAD,
    TLB_STORE  // stores and AMOs (write permission, D bit)
  } tlb_access_e;

  // ---------------------------------------------------------------------------
  // Index types (sized for the largest configuration)
  // ---------------------------------------------------------------------------
  localparam int unsigned PREG_BITS = $clog2(MAX_PHYS_REGS);
  localparam int unsigned ROB_IDX_BITS = $clog2(MAX_ROB_ENTRIES);
  localparam int unsigned IQ_IDX_BITS = $clog2(MAX_IQ_ENTRIES);
  localparam int unsigned LQ_IDX_BITS = $clog2(MAX_LQ_ENTRIES);
  localparam int unsigned SQ_IDX_BITS = $clog2(MAX_SQ_ENTRIES);
  localparam int unsigned BR_TAG_BITS = $clog2(MAX_BR_CHECKPOINTS);
  localparam int unsigned FTQ_IDX_BITS = $clog2(MAX_FTQ_ENTRIES);
  localparam int unsigned FTQ_OFFSET_BITS = $clog2(FETCH_PARCELS);
  localparam int unsigned MSHR_IDX_BITS = $clog2(MAX_MSHRS);
  // In-flight speculative loads tracked by the scheduler (one slot per load between
  // its speculative wakeup and its hit/miss resolution; see the load timing).
  localparam int unsigned LD_SPEC_SLOTS = 4;

  typedef logic [PREG_BITS-1:0] preg_t;  // physical register, also the wake tag
  // ROB index with a wrap bit above the index, so that age compares work on a full ROB
  typedef logic [ROB_IDX_BITS:0] rob_ptr_t;
  typedef logic [ROB_IDX_BITS-1:0] rob_idx_t;
  typedef logic [IQ_IDX_BITS-1:0] iq_idx_t;
  typedef logic [LQ_IDX_BITS-1:0] lq_idx_t;
  typedef logic [SQ_IDX_BITS-1:0] sq_idx_t;
  typedef logic [BR_TAG_BITS-1:0] br_tag_t;
  typedef logic [MAX_BR_CHECKPOINTS-1:0] br_mask_t;
  typedef logic [FTQ_IDX_BITS-1:0] ftq_idx_t;
  typedef logic [FTQ_OFFSET_BITS-1:0] ftq_offset_t;  // parcel position inside the block
  // PC bits [SSP_PC_BITS:1] of a load or store, the store-set predictor's index source
  localparam int unsigned SSP_PC_BITS = 20;
  typedef logic [SSP_PC_BITS-1:0] ssp_pc_t;
  typedef logic [MSHR_IDX_BITS-1:0] mshr_idx_t;
  typedef logic [LD_SPEC_SLOTS-1:0] ld_spec_t;  // speculative load dependence set

  // Cause of an imprecise bus error recorded in mwhbuserr (registers chapter). Causes 2 to
  // 6 are AXI protocol violations of the slave, found by the bus interface unit.
  typedef enum logic [2:0] {
    BUSERR_WRITEBACK = 3'd0,     // error response to a dirty-line write-back
    BUSERR_STORE_FILL = 3'd1,    // error response to a refill holding committed store bytes
    BUSERR_R_NO_TXN = 3'd2,      // read data with an ID that has no outstanding read
    BUSERR_RLAST_EARLY = 3'd3,   // RLAST before the last beat of the burst
    BUSERR_RLAST_MISSING = 3'd4, // the last beat of the burst without RLAST
    BUSERR_B_NO_TXN = 3'd5,      // write response with an ID that has no outstanding write
    BUSERR_B_EARLY = 3'd6        // write response before the write's last data beat was sent
  } buserr_cause_e;

  // ---------------------------------------------------------------------------
  // Micro-op encoding
  // ---------------------------------------------------------------------------
  // Functional-unit class of a decoded instruction
  typedef enum logic [3:0] {
    FU_ALU,     // single-cycle integer op (OP, OP-IMM, OP-32, OP-IMM-32, LUI, AUIPC)
    FU_BRU,     // conditional branch, JAL, JALR
    FU_MUL,     // pipelined multiplier
    FU_DIV,     // iterative divider
    FU_LOAD,
    FU_STORE,
    FU_AMO,     // LR, SC, AMOs: executed at the ROB head
    FU_CSR,     // CSR access and SFENCE.VMA: executed at the ROB head through lane 0
    FU_SYS,     // no execution: FENCE, FENCE.I, ECALL, EBREAK, xRET, WFI (handled at commit)
    FU_FMA,     // FMA pipe (P6 or P7): FADD, FSUB, FMUL, FMADD, FMSUB, FNMSUB, FNMADD
    FU_FDIV,    // divide and square root (P7): FDIV, FSQRT
    FU_FMISC,   // non-arithmetic FP unit: sign injection, min/max, compares, FCLASS, FMV
    FU_FCVT     // conversion unit: FCVT between the formats and to and from integers
  } fu_e;

  // Issue ports
  typedef enum logic [2:0] {
    PORT_ALU0  = 3'd0,  // ALU lane 0 (also branch tails and CSR/SFENCE head-only ops)
    PORT_ALU1  = 3'd1,  // ALU lane 1 (also store-tail address generation)
    PORT_BRU   = 3'd2,  // branch unit
    PORT_MDU   = 3'd3,  // multiply / divide
    PORT_LOAD  = 3'd4,
    PORT_STORE = 3'd5,  // store address and data, AMOs
    PORT_FP0   = 3'd6,  // FP port P6: FMA pipe 0, FMISC, FCVT to integer and between formats
    PORT_FP1   = 3'd7   // FP port P7: FMA pipe 1, FDIV/FSQRT, FMV.F.X, FCVT from integer
  } port_e;
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned NUM_INT_PORTS = 6;  // P0 .. P5

  typedef enum logic [4:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_SLL,
    ALU_SLT,
    ALU_SLTU,
    ALU_XOR,
    ALU_SRL,
    ALU_SRA,
    ALU_OR,
    ALU_AND
  } alu_op_e;

  typedef enum logic [4:0] {
    BR_BEQ,
    BR_BNE,
    BR_BLT,
    BR_BGE,
    BR_BLTU,
    BR_BGEU,
    BR_JAL,
    BR_JALR
  } br_op_e;

  typedef enum logic [4:0] {
    MDU_MUL,
    MDU_MULH,
    MDU_MULHSU,
    MDU_MULHU,
    MDU_DIV,
    MDU_DIVU,
    MDU_REM,
    MDU_REMU
  } mdu_op_e;

  typedef enum logic [4:0] {
    MEM_LOAD,
    MEM_STORE,
    MEM_LR,
    MEM_SC,
    MEM_AMO_SWAP,
    MEM_AMO_ADD,
    MEM_AMO_XOR,
    MEM_AMO_AND,
    MEM_AMO_OR,
    MEM_AMO_MIN,
    MEM_AMO_MAX,
    MEM_AMO_MINU,
    MEM_AMO_MAXU
  } mem_op_e;

  typedef enum logic [4:0] {
    CSR_OP_RW,
    CSR_OP_RS,
    CSR_OP_RC,
    CSR_OP_SFENCE_VMA
  } csr_op_e;

  typedef enum logic [4:0] {
    SYS_FENCE,
    SYS_FENCE_I,
    SYS_ECALL,
    SYS_EBREAK,
    SYS_MRET,
    SYS_SRET,
    SYS_DRET,
    SYS_WFI
  } sys_op_e;

  // FP operations (FU_FMA, FU_FDIV, FU_FMISC, FU_FCVT). Execute maps them onto the requests of
  // the FP units (wh_fpu_pkg). FP_CVT_X_F and FP_CVT_F_X take the integer format from the
  // rs2 field (W, WU, L, LU in rs2[1:0]); FP_CVT_F_F converts to fp_fmt from the other format.
  typedef enum logic [4:0] {
    FP_MADD,
    FP_MSUB,
    FP_NMSUB,
    FP_NMADD,
    FP_ADD,
    FP_SUB,
    FP_MUL,
    FP_DIV,
    FP_SQRT,
    FP_SGNJ,
    FP_SGNJN,
    FP_SGNJX,
    FP_MIN,
    FP_MAX,
    FP_EQ,        // integer result
    FP_LT,        // integer result
    FP_LE,        // integer result
    FP_CLASS,     // integer result
    FP_MV_X_F,    // FMV.X.W, FMV.X.D: integer result
    FP_MV_F_X,    // FMV.W.X, FMV.D.X: FP result from an integer source
    FP_CVT_F_F,   // FCVT.S.D, FCVT.D.S
    FP_CVT_X_F,   // FCVT.{W,WU,L,LU}.{S,D}: integer result
    FP_CVT_F_X    // FCVT.{S,D}.{W,WU,L,LU}: FP result from an integer source
  } fp_op_e;

  // FP format of an FP operation (the fmt field of OP-FP and the R4 forms)
  typedef enum logic [1:0] {
    FP_FMT_S = 2'b00,
    FP_FMT_D = 2'b01
  } uop_fp_fmt_e;

  // Rounding mode of an FP operation, resolved at decode (frm substituted for DYN): one of
  // RNE 0, RTZ 1, RDN 2, RUP 3, RMM 4; never DYN in a uop
  typedef logic [2:0] fp_rm_t;

  // Accrued exception flags in fflags order: NV, DZ, OF, UF, NX (bit 4 to bit 0)
  typedef logic [4:0] fflags_t;

  // The operation, interpreted by the functional-unit class
  typedef union packed {
    alu_op_e alu;
    br_op_e br;
    mdu_op_e mdu;
    mem_op_e mem;
    csr_op_e csr;
    sys_op_e sys;
    fp_op_e fp;
  } uop_op_u;

  typedef enum logic [1:0] {
    MEM_SIZE_B = 2'd0,
    MEM_SIZE_H = 2'd1,
    MEM_SIZE_W = 2'd2,
    MEM_SIZE_D = 2'd3
  } mem_size_e;

  // First ALU/branch operand: register, the instruction's PC (AUIPC, JAL, JALR link) or 0
  typedef enum logic [1:0] {
    SRC1_REG,
    SRC1_PC,
    SRC1_ZERO
  } src1_sel_e;

  // Second operand: register or immediate
  typedef enum logic [0:0] {
    SRC2_REG,
    SRC2_IMM
  } src2_sel_e;

  // MOP pointer of one instruction position: the tail is `offset` instructions later in
  // the decoded stream (1..7); `ctrl` is set when a taken direct transfer lies between.
  // `harmful`: the position was marked by last-arriving-operand feedback (valid is then
  // 0); read by the MOP detector only, formation ignores it.
  typedef struct packed {
    logic valid;
    logic [2:0] offset;
    logic ctrl;
    logic harmful;
  } mop_ptr_t;

  // ---------------------------------------------------------------------------
  // Debug triggers (Sdtrig, mcontrol6): configuration published by the CSR unit
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_TRIGGERS = 4;

  typedef enum logic [1:0] {
    TRIG_MATCH_EQ    = 2'd0,   // equal
    TRIG_MATCH_NAPOT = 2'd1,   // naturally aligned power-of-two range (mask)
    TRIG_MATCH_GE    = 2'd2,   // greater or equal, unsigned
    TRIG_MATCH_LT    = 2'd3    // less than, unsigned
  } trig_match_e;

  // Action of the triggers that fire on one instruction or access
  typedef enum logic [1:0] {
    TRIG_NONE,
    TRIG_BREAK,                // breakpoint exception
    TRIG_DEBUG                 // debug-mode entry, dcsr.cause = 2
  } trig_action_e;

  // One trigger as the matching units see it: exec, load, store already qualified by the
  // privilege mode, debug mode and (M-mode breakpoints) mstatus.MIE; mask selects the
  // address bits an equal or NAPOT compare looks at
  typedef struct packed {
    logic exec;
    logic load;
    logic store;
    trig_match_e match;
    logic chain;               // fires only together with the next trigger
    logic action_debug;
    xlen_t tdata2;
    xlen_t mask;
  } trig_cfg_t;

  // One bit per trigger: which triggers matched (or fired on) one instruction or access
  typedef logic [NUM_TRIGGERS-1:0] trig_hit_t;

  // Address compares of every trigger against one address, whatever its kind (equal and
  // NAPOT through the mask, greater or equal and less than unsigned)
  function automatic trig_hit_t trig_compare(trig_cfg_t [NUM_TRIGGERS-1:0] cfg, xlen_t addr);
    trig_hit_t cmp;
    for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
      if (cfg[i].match == TRIG_MATCH_GE) begin
        cmp[i] = addr >= cfg[i].tdata2;
      end else if (cfg[i].match == TRIG_MATCH_LT) begin
        cmp[i] = addr < cfg[i].tdata2;
      end else begin
        cmp[i] = ((addr ^ cfg[i].tdata2) & cfg[i].mask) == '0;
      end
    end
    return cmp;
  endfunction

  // Execute matches of an instruction's PC: the compares of the triggers with execute set
  function automatic trig_hit_t trig_exec_hits(trig_cfg_t [NUM_TRIGGERS-1:0] cfg, trig_hit_t cmp);
    trig_hit_t hit;
    for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
      hit[i] = cmp[i] && cfg[i].exec;
    end
    return hit;
  endfunction

  // Load and store matches of an access's virtual address (an AMO is both)
  function automatic trig_hit_t trig_access_hits(trig_cfg_t [NUM_TRIGGERS-1:0] cfg, trig_hit_t cmp,
                                                 logic load, logic store);
    trig_hit_t hit;
    for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
      hit[i] = cmp[i] && ((load && cfg[i].load) || (store && cfg[i].store));
    end
    return hit;
  endfunction

  // Triggers fired by the execute matches alone (decode): an unchained trigger that
  // matches, and trigger i + 1 of a chain when i and i + 1 both match the PC
  function automatic trig_hit_t trig_fire_exec(trig_cfg_t [NUM_TRIGGERS-1:0] cfg,
                                               trig_hit_t exec_hit);
    trig_hit_t fire;
    for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
      if (i % 2 == 0) begin
        fire[i] = exec_hit[i] && !cfg[i].chain;
      end else begin
        fire[i] = exec_hit[i] && (!cfg[i-1].chain || exec_hit[i-1]);
      end
    end
    return fire;
  endfunction

  // Triggers fired at an access (LSU): an unchained trigger whose load or store match
  // succeeds, and trigger i + 1 of a chain when i and i + 1 both match the instruction (by
  // its PC or by this access) and at least one of the two matches is of this access; a
  // chain of two execute matches has fired at decode already
  function automatic trig_hit_t trig_fire_access(trig_cfg_t [NUM_TRIGGERS-1:0] cfg,
                                                 trig_hit_t acc_hit, trig_hit_t exec_hit);
    trig_hit_t fire;
    for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
      if (i % 2 == 0) begin
        fire[i] = acc_hit[i] && !cfg[i].chain;
      end else if (cfg[i-1].chain) begin
        fire[i] = (acc_hit[i] || exec_hit[i]) && (acc_hit[i-1] || exec_hit[i-1]) &&
            (acc_hit[i] || acc_hit[i-1]);
      end else begin
        fire[i] = acc_hit[i];
      end
    end
    return fire;
  endfunction

  // Action of the fired triggers: a debug-mode entry before a breakpoint exception (a
  // chain takes the action of its trigger i + 1, the one that fires)
  function automatic trig_action_e trig_action(trig_cfg_t [NUM_TRIGGERS-1:0] cfg, trig_hit_t fire);
    logic brk;
    logic dbg;
    brk = 1'b0;
    dbg = 1'b0;
    for (int unsigned i = 0; i < NUM_TRIGGERS; i++) begin
      if (fire[i] && cfg[i].action_debug) dbg = 1'b1;
      if (fire[i] && !cfg[i].action_debug) brk = 1'b1;
    end
    return dbg ? TRIG_DEBUG : (brk ? TRIG_BREAK : TRIG_NONE);
  endfunction

  // Exception recorded before execution (fetch or decode)
  typedef struct packed {
    logic valid;
    exc_code_e code;
    logic second_parcel;  // fetch fault on the second half of a straddling instruction:
                          // tval is pc + 2
  } early_exc_t;

  // Decoded instruction (ID to RN1)
  typedef struct packed {
    ftq_idx_t ftq_idx;
    ftq_offset_t ftq_offset;
    insn_t insn;            // instruction bits; a 16-bit parcel in [15:0] for RVC
    logic is_rvc;
    fu_e fu;
    uop_op_u op;
    logic op32;             // W form (32-bit operation, sign-extended result)
    mem_size_e mem_size;
    logic mem_unsigned;
    src1_sel_e src1_sel;
    src2_sel_e src2_sel;
    logic [31:0] imm;       // sign-extended to 64 bits at execution; CSR address for CSRs
    logic csr_imm;          // CSR immediate form: rs1 field is the zero-extended uimm
    areg_t rd;
    areg_t rs1;
    areg_t rs2;
    areg_t rs3;             // third FP source of the R4 forms (FMADD .. FNMADD)
    logic rd_valid;         // writes rd: an integer rd != x0, or any FP rd (f0 too)
    logic rs1_valid;        // reads rs1 (false for x0: x0 reads as zero, never renamed)
    logic rs2_valid;
    logic rs3_valid;
    logic rd_fp;            // rd, rs1, rs2 name FP registers (rs3 is always one)
    logic rs1_fp;
    logic rs2_fp;
    uop_fp_fmt_e fp_fmt;
    fp_rm_t fp_rm;
    logic fp_dirty;         // sets mstatus.FS to Dirty when it retires (writes FP state)
    logic pred_taken;       // the BPU predicted this control transfer taken
    logic serialize;        // executed alone at the ROB head, flush after commit
    early_exc_t exc;
    mop_ptr_t mop_ptr;      // pointer read from the MPT for this instruction
    trig_action_e trig;     // an execute trigger fired on this instruction's PC
    trig_hit_t trig_exec;   // execute matches of its PC, for chains completed at the LSU
  } dec_uop_t;

  // Instruction as held in the payload RAM and sent to a functional unit
  typedef struct packed {
    fu_e fu;
    uop_op_u op;
    logic op32;
    mem_size_e mem_size;
    logic mem_unsigned;
    src1_sel_e src1_sel;
    src2_sel_e src2_sel;
    logic [31:0] imm;
    logic csr_imm;
    areg_t rs1;             // architectural rs1 (CSR uimm, SFENCE.VMA rs1 = x0 test)
    areg_t rs2;
    areg_t rd;              // architectural rd (branch unit: call/return classification)
    preg_t prs1;            // physical source registers (regfile read addresses)
    preg_t prs2;
    logic prs1_valid;
    logic prs2_valid;
    preg_t prs3;            // third FP source (R4 forms)
    logic prs3_valid;
    logic prs1_fp;          // the source or destination is in the FP register file
    logic prs2_fp;
    preg_t pdst;
    logic pdst_valid;
    logic pdst_fp;
    uop_fp_fmt_e fp_fmt;
    fp_rm_t fp_rm;
    rob_idx_t rob_idx;
    br_mask_t br_mask;      // older unresolved branches
    br_tag_t br_tag;        // checkpoint of this branch (FU_BRU only)
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    ftq_idx_t ftq_idx;
    ftq_offset_t ftq_offset;
    logic is_rvc;
    logic pred_taken;
  } exe_uop_t;

  // Which operands of a pair's tail are the head's result (local forwarding); src3 only for
  // an FP tail (the FMA addend)
  typedef struct packed {
    logic src1;
    logic src2;
    logic src3;
  } tail_link_t;

  // ---------------------------------------------------------------------------
  // Rename to dispatch
  // ---------------------------------------------------------------------------
  // Scheduler source: `tag` is the wake tag the entry waits on (the MOP tag for a source
  // produced by a pair); `ready` is set when the value is already available.
  typedef struct packed {
    logic valid;
    logic fp;               // the tag is an FP physical register
    preg_t tag;
    logic ready;
  } iq_src_t;

  localparam int unsigned IQ_SRCS = 3;

  // One issue-queue entry written at DS: a single instruction or a pair
  typedef struct packed {
    logic is_pair;
    logic pending;          // head waits for its tail from the next rename group
    port_e port;
    iq_src_t [IQ_SRCS-1:0] src;   // [0],[1] head (or single) sources, [2] tail's own
    preg_t dst_tag;         // broadcast tag: the single op's pdst or the head's (MOP tag)
    logic dst_valid;
    logic dst_fp;           // the broadcast tag is an FP physical register
    logic at_head_only;     // issue only when the head is the oldest ROB entry
    exe_uop_t head;         // the single instruction, or the pair's head
    exe_uop_t tail;
    tail_link_t tail_link;
  } iq_entry_t;

  // Tail completing a pending pair (same IQ entry, one rename group later)
  typedef struct packed {
    iq_src_t tail_src;      // tail's own source (IQ source 2)
    exe_uop_t tail;
    tail_link_t tail_link;
  } iq_tail_t;

  // ROB entry written at DS
  typedef struct packed {
    ftq_idx_t ftq_idx;
    ftq_offset_t ftq_offset;
    insn_t insn;
    logic is_rvc;
    fu_e fu;
    uop_op_u op;
    areg_t rd;
    logic rd_valid;
    logic rd_fp;            // rd, pdst and stale_pdst are FP registers
    logic fp_dirty;         // sets mstatus.FS to Dirty at retirement
    preg_t pdst;
    preg_t stale_pdst;      // previous mapping of rd, freed at retirement
    logic serialize;
    logic is_branch;        // allocated checkpoint br_tag
    br_tag_t br_tag;
    logic is_load;
    logic is_store;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    early_exc_t exc;
    logic complete;         // nothing to execute (FU_SYS, early exception)
    logic pair_head;        // head of a formed pair (for trace and counters)
    logic pair_tail;
    trig_action_e trig;     // execute trigger: taken at the head instead of retiring
  } rob_entry_t;

  // Load- and store-queue allocation at DS
  typedef struct packed {
    logic is_load;
    logic is_store;         // stores, SC and AMOs take a store-queue entry
    logic is_amo;           // LR, SC, AMO (executed at the ROB head)
    logic fp;               // FLW/FLD (FP destination, FLW NaN-boxed) or FSW/FSD (FP data)
    mem_op_e mem_op;
    mem_size_e mem_size;
    logic mem_unsigned;
    rob_idx_t rob_idx;
    br_mask_t br_mask;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    ssp_pc_t ssp_pc;        // PC bits [SSP_PC_BITS:1] (store-set predictor index)
    trig_hit_t trig_exec;   // execute trigger matches of the instruction's PC
  } lsq_alloc_t;

  // ---------------------------------------------------------------------------
  // Branch resolution, kills and flushes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CFI_NONE,
    CFI_BRANCH,
    CFI_JAL,
    CFI_JALR,
    CFI_CALL,   // JAL/JALR writing x1 or x5
    CFI_RET     // JALR reading x1 or x5 and not writing them
  } cfi_type_e;

  // One branch resolved in EX (branch unit, or lane 0 for a branch tail)
  typedef struct packed {
    logic valid;
    br_tag_t br_tag;
    rob_idx_t rob_idx;
    ftq_idx_t ftq_idx;
    ftq_offset_t ftq_offset;
    logic is_rvc;
    cfi_type_e cfi_type;
    logic taken;
    vaddr_t target;         // taken target (computed even when not taken)
    logic mispredict;       // direction or target differs from the prediction
  } br_resolve_t;

  // Kill by branch mask (mispredict) in every queue, applied in one cycle
  typedef struct packed {
    logic valid;
    br_tag_t br_tag;        // kill every instruction whose br_mask has this bit
    rob_idx_t rob_idx;      // the mispredicted branch
  } br_kill_t;

  // Flush at commit
  typedef enum logic [2:0] {
    FLUSH_TRAP,             // exception or interrupt: redirect to the trap vector
    FLUSH_REFETCH,          // serializing instruction, ordering violation: refetch at pc
    FLUSH_XRET,             // MRET, SRET, DRET: redirect to xepc / dpc
    FLUSH_DEBUG             // debug-mode entry: redirect to the debug halt address
  } flush_kind_e;

  // ---------------------------------------------------------------------------
  // Completion to the ROB
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    logic exc_valid;
    exc_code_e exc_code;
    vaddr_t tval;
    logic order_violation;  // load marked by an older store: flush from this load
    logic is_io;            // memory access to the I/O region (performed at the head)
    fflags_t fflags;        // FP exception flags of the instruction, accrued at commit
  } complete_t;

  // Register write (to the physical register file) and non-speculative wakeup
  typedef struct packed {
    logic valid;
    logic fp;               // write to the FP register file
    preg_t pdst;
    xlen_t data;
  } reg_write_t;

  // Scheduler broadcast: the tag becomes ready; `ld_spec` is the producer's speculative
  // load dependence set, inherited by the consumers that this broadcast wakes.
  typedef struct packed {
    logic valid;
    logic fp;               // the tag is an FP physical register
    preg_t tag;
    ld_spec_t ld_spec;
  } wakeup_t;

  // Hit/miss resolution of a speculatively woken load (load pipeline stage S+4)
  typedef enum logic [2:0] {
    REPLAY_NONE,
    REPLAY_DCACHE_MISS,
    REPLAY_BANK_CONFLICT,
    REPLAY_DTLB_MISS,
    REPLAY_FORWARD_FAIL     // partial overlap, or data of an older store not ready
  } replay_cause_e;

  typedef struct packed {
    logic valid;
    logic [$clog2(LD_SPEC_SLOTS)-1:0] slot;
    logic replay;           // 0: hit, the slot's dependants are confirmed
    replay_cause_e cause;
  } ld_resolve_t;

  // Store-set hold of a load (LSU to scheduler, DS+2): the IQ entry of the load at rob_idx
  // stays out of select until the store at sq_idx has written its address (st_addr_t)
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    sq_idx_t sq_idx;
  } stset_hold_t;

  // A store's address (or its fault) written into the SQ in this cycle
  typedef struct packed {
    logic valid;
    sq_idx_t sq_idx;
  } st_addr_t;

  // ---------------------------------------------------------------------------
  // Front end to decode, commit records
  // ---------------------------------------------------------------------------
  // One instruction delivered by the aligner (IF2) to decode
  typedef struct packed {
    insn_t insn;            // 32-bit instruction, or a 16-bit parcel in [15:0]
    logic is_rvc;
    vaddr_t pc;
    ftq_idx_t ftq_idx;
    ftq_offset_t ftq_offset;
    logic pred_taken;       // predicted-taken control transfer ending its fetch block
    early_exc_t exc;        // instruction access fault or page fault from fetch
    mop_ptr_t mop_ptr;
  } fetch_slot_t;

  // One retired instruction (ROB to rename, LSU, CSR and trace)
  typedef struct packed {
    logic valid;
    rob_idx_t rob_idx;
    areg_t rd;
    logic rd_valid;
    logic rd_fp;            // rd, pdst and stale_pdst are FP registers
    preg_t pdst;
    preg_t stale_pdst;
    logic is_load;
    logic is_store;
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    ftq_idx_t ftq_idx;
  } commit_slot_t;

  // ---------------------------------------------------------------------------
  // Performance events (pulses or per-cycle counts), one record per producing unit
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic fetch_bubble;             // no instruction delivered to decode this cycle
    logic icache_miss;
    logic icache_prefetch;
    logic btb_miss_taken;           // taken transfer found only at resolution
    logic if2_redirect;             // IF2 delivered a block as fall-through, redirected
  } perf_frontend_t;

  typedef struct packed {
    logic refuse_cycle;             // detector refusals, by reason
    logic refuse_store_load;
    logic refuse_serializing;
    logic refuse_indirect;
    logic refuse_two_taken;
    logic refuse_harmful;
    logic mpt_pointer_stale;        // pointer did not validate at formation
    logic refuse_fp_sources;        // FP pair needing more than the entry's source fields
  } perf_decode_t;

  typedef struct packed {
    logic [2:0] pairs_formed;       // pairs dispatched as one IQ entry this cycle
    logic dispatch_stall_rob;
    logic dispatch_stall_iq;
    logic dispatch_stall_lq;
    logic dispatch_stall_sq;
    logic dispatch_stall_preg;
    logic dispatch_stall_checkpoint;
    logic [2:0] pointers_rejected;  // valid MOP pointers that formed no pair (0..5)
    logic [2:0] fp_pairs_formed;    // FP pairs among pairs_formed
    logic dispatch_stall_fp_preg;   // no free FP physical register
  } perf_rename_t;

  typedef struct packed {
    logic pair_split;               // deadlock breaker split a pair
    logic pair_harmful_feedback;    // last-arriving tail operand reported
    logic [3:0] issued;             // instructions issued this cycle, a pair counts 2 (0..12)
    logic [1:0] fp_issued;          // issued on P6 and P7 this cycle (a pair counts 1)
    logic replay_dcache_miss;       // scheduler replays by cause
    logic replay_bank_conflict;
    logic replay_dtlb_miss;
    logic replay_forward_fail;
  } perf_issue_t;

  typedef struct packed {
    logic br_resolved;
    logic br_mispredict;
    logic [3:0] replay_squashed;    // dropped in RF or EX by a load replay, a pair counts 2
  } perf_execute_t;

  typedef struct packed {
    logic order_violation;
    logic store_forward;
    logic [2:0] load_wait_store;    // loads held by the store-set predictor (0..5)
    logic io_access;                // uncached access sent from the ROB head
  } perf_lsu_t;

  typedef struct packed {
    logic dcache_miss;
    logic dcache_writeback;
    logic mshr_full_cycle;
    logic bank_conflict;
    logic [1:0] secondary_miss;     // misses merged into a held MSHR (load, store)
  } perf_dcache_t;

  typedef struct packed {
    logic itlb_miss;
    logic dtlb_miss;
    logic itlb_walk;
    logic dtlb_walk;
  } perf_mmu_t;

  typedef struct packed {
    logic [2:0] insn_committed;     // 0..4 a cycle
    logic [2:0] fp_committed;       // F and D instructions retired, 0..4 a cycle
    logic [1:0] pairs_committed;    // tails of pairs retired, 0..2 a cycle
    logic exception;
    logic interrupt;
    logic flush;
    logic order_violation_flush;
    logic [2:0] loads_committed;
    logic [2:0] stores_committed;
    // Top-down slot accounting (registers chapter, "Top-down slots")
    logic [2:0] dispatched;         // entries written at DS
    logic [ROB_IDX_BITS:0] removed; // entries removed without retiring (kill or flush)
    logic recovery;                 // recovery cycle: empty slots are bad speculation
    logic head_mem_wait;            // head is a load, store or AMO not yet completed
  } perf_rob_t;

endpackage
