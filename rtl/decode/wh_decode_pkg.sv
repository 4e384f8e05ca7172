// wh_decode_pkg: types and constants internal to the decode unit (rtl/decode).
//
// Decoder operation fields, the MOP detector's instruction attributes and window
// entries, its per-instruction decisions, and the training write to the MOP pointer
// table. The boundaries of the unit itself use the records of wh_core_pkg. No logic
// besides small pure functions.
package wh_decode_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // ---------------------------------------------------------------------------
  // MOP detection and pointer table constants
  // ---------------------------------------------------------------------------
  localparam int unsigned MOP_SCOPE = 8;  // a head and the next 7 instructions
  localparam int unsigned MOP_DIST = MOP_SCOPE - 1;  // largest head-to-tail distance
  localparam int unsigned MPT_TAG_BITS = 12;  // partial tag of an MPT entry
  localparam int unsigned MPT_WQ_DEPTH = 4;  // training write queue entries
  localparam int unsigned EVENT_CNT_BITS = 4;  // event backlog counter width
  localparam int unsigned BLOCK_POS = FETCH_PARCELS;  // pointer positions per block

  // Fetch-block address: virtual address bits 63:4
  typedef logic [63:4] blk_addr_t;

  // One bit per head-to-tail distance: bit d-1 stands for distance d (1..7)
  typedef logic [MOP_DIST-1:0] dist_vec_t;

  // Pointer fields kept in the MPT RAM (the harmful bit lives in flops)
  typedef struct packed {
    logic valid;
    logic [2:0] offset;
    logic ctrl;
  } mpt_ptr_t;
  localparam int unsigned MPT_PTR_BITS = $bits(mpt_ptr_t);

  // ---------------------------------------------------------------------------
  // Decoder output of the 32-bit decoder (wh_decode_insn)
  // ---------------------------------------------------------------------------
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
    logic rd_used;      // writes the rd field
    logic rs1_used;     // reads the rs1 field
    logic rs2_used;     // reads the rs2 field
    logic rs3_used;     // reads the rs3 field (R4 forms)
    logic rd_fp;        // the rd, rs1, rs2 fields name FP registers (rs3 always does)
    logic rs1_fp;
    logic rs2_fp;
    logic is_fp;        // F or D instruction: illegal while mstatus.FS is Off
    logic rm_dyn;       // the rm field is DYN: the rounding mode is frm
    uop_fp_fmt_e fp_fmt;
    fp_rm_t fp_rm;      // static rounding mode (0 for instructions without an rm field)
    logic fp_dirty;     // writes an FP register or may raise a flag
    logic serialize;
  } dec_fields_t;

  // ---------------------------------------------------------------------------
  // MOP detector
  // ---------------------------------------------------------------------------
  // Attributes of one decoded instruction, as the detector uses them
  typedef struct packed {
    logic head_cand;    // single-cycle ALU op with a destination or FMA op, no exception
    logic tail_alu;     // single-cycle ALU op, no exception
    logic tail_store;   // integer store, no exception (link through rs1)
    logic tail_branch;  // conditional branch, no exception
    logic tail_fma;     // FMA op, no exception (an FP pair's tail)
    logic is_store;
    logic is_load;
    logic is_serial;    // serialize or an exception
    logic is_indirect;  // JALR
    logic taken;        // predicted taken
    logic harmful;      // pointer position marked harmful at fetch
    logic wr;           // writes rd (an integer rd != x0, or an FP rd)
    logic rd_fp;        // rd is an FP register
    areg_t rd;
    logic rs1_v;
    logic rs1_fp;
    areg_t rs1;
    logic rs2_v;
    logic rs2_fp;
    areg_t rs2;
    logic rs3_v;        // reads rs3 (always an FP register): an R4 form
    areg_t rs3;
    logic eq12;         // source register numbers equal: rs1 and rs2, rs1 and rs3, rs2
    logic eq13;         // and rs3 (the FP pair's source-field rule)
    logic eq23;
    blk_addr_t blk;     // fetch-block address of the instruction
    ftq_idx_t ftq_idx;
    ftq_offset_t pos;   // parcel position of its first parcel in the block
    mpt_ptr_t old_ptr;  // pointer delivered with the instruction
  } mop_attr_t;

  // Window entry: attributes, producer distances of the three sources, claimed mark
  typedef struct packed {
    mop_attr_t attr;
    dist_vec_t prod1;   // one-hot distance to the nearest earlier writer of rs1, or 0
    dist_vec_t prod2;
    dist_vec_t prod3;
    logic claimed;      // taken as a tail by an older head
  } mop_entry_t;

  // Refusal reasons, in the order in which a refusal is counted
  typedef enum logic [2:0] {
    REFUSE_NONE,
    REFUSE_CYCLE,       // rule 1: cycle heuristic
    REFUSE_STORE_LOAD,  // rule 2: a store and a later load between
    REFUSE_SERIAL,      // rule 3: serializing instruction between
    REFUSE_INDIRECT,    // rule 4: indirect jump between
    REFUSE_TWO_TAKEN,   // rule 5: two or more taken transfers between
    REFUSE_HARMFUL,     // rule 6: head marked harmful
    REFUSE_FP_SOURCES   // rule 7: FP pair needing more source fields than an entry has
  } refuse_e;

  // Decision for one instruction of the stream
  typedef struct packed {
    blk_addr_t blk;
    ftq_idx_t ftq_idx;
    ftq_offset_t pos;
    mpt_ptr_t old_ptr;  // delivered pointer
    mpt_ptr_t new_ptr;  // computed pointer (valid only for a head with a tail)
    refuse_e refuse;
  } mop_dec_t;

  // Training write of one MPT entry
  typedef struct packed {
    blk_addr_t blk;
    mpt_ptr_t [BLOCK_POS-1:0] ptr;
    logic any_valid;    // at least one valid pointer (a miss allocates only then)
  } mpt_wr_t;

  // Two pointers are equal when both are invalid or both valid with the same fields.
  function automatic logic ptr_equal(mpt_ptr_t a, mpt_ptr_t b);
    return (a.valid == b.valid) && (!a.valid || ((a.offset == b.offset) && (a.ctrl == b.ctrl)));
  endfunction

endpackage
