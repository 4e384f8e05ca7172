// wh_rename_pkg: types internal to the rename unit (rtl/rename).
//
// Records passed between the rename stages RN1, RN2 and DS: where each source comes
// from, the macro-op role of each slot, the pending candidate summary that a group
// carries to the check of its tail in the next group, and the port classes resolved
// at DS. A register is named by its class and number (reg_key_t), so that integer and FP
// dependences are found by one compare. The unit supports groups of at most 4 slots
// (2-bit slot indices).
package wh_rename_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  localparam int unsigned MAX_W = 4;
  localparam int unsigned SLOT_BITS = 2;
  localparam int unsigned CNT_BITS = 3;  // counts 0..MAX_W

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [CNT_BITS-1:0] cnt_t;

  // Architectural register with its class: {fp, number}; x5 and f5 are different keys
  typedef logic [5:0] reg_key_t;
  localparam int unsigned NUM_KEYS = 64;

  function automatic reg_key_t reg_key(logic fp, areg_t r);
    return {fp, r};
  endfunction

  // Where a source (or the stale destination) of a slot is read from
  typedef enum logic [1:0] {
    SRC_MAP,   // map table, physical register read in RN1
    SRC_GRP,   // an older slot of the same group
    SRC_PREV   // a slot of the group that was in RN2 (last-group registers)
  } src_from_e;

  typedef struct packed {
    src_from_e from;
    slot_t slot;
    preg_t map_preg;
  } src_ref_t;

  // Macro-op role of a slot, decided in RN1
  typedef enum logic [2:0] {
    ROLE_NONE,
    ROLE_HEAD,   // head of a pair formed in the group; partner = tail slot
    ROLE_TAIL,   // tail of a pair formed in the group; partner = head slot
    ROLE_CAND,   // pending candidate: head whose tail is in the next group
    ROLE_PTAIL   // claimed tail of the previous group's pending candidate
  } role_e;

  // Tail's own source (the operand that is not the head's result)
  typedef enum logic [1:0] {
    OWN_NONE,
    OWN_RS1,
    OWN_RS2,
    OWN_RS3    // FP tail: the FMA addend
  } own_sel_e;

  // Issue-port class of an IQ entry; ALT alternates between P0 and P1 at DS, FALT between
  // P6 and P7
  typedef enum logic [3:0] {
    PCLS_ALT,
    PCLS_P0,
    PCLS_P1,
    PCLS_P2,
    PCLS_P3,
    PCLS_P4,
    PCLS_P5,
    PCLS_FALT,
    PCLS_P6,
    PCLS_P7
  } pcls_e;

  // Summary of a group's pending candidate, for the check of its tail in the next group
  typedef struct packed {
    logic valid;
    slot_t head;           // head slot in its group
    slot_t pos;            // tail position in the next group
    logic ctrl;            // pointer's taken-transfer bit
    reg_key_t rd;          // head's destination (an FP register for an FP head)
    logic r4;              // FP head with three sources: its rs3 takes IQ source field 2
    logic consumer;        // an instruction after the head in its group reads rd
    logic store;           // a store after the head in its group
    logic taken;           // a predicted-taken transfer after the head in its group
    logic [NUM_KEYS-1:0] wmask;  // registers written after the head in its group
  } cand_t;

  // Decoded fields carried past RN1 (the MOP pointer and decode's valid bits are used in
  // RN1 only; RN2 uses the effective valid bits below)
  typedef struct packed {
    ftq_idx_t ftq_idx;
    ftq_offset_t ftq_offset;
    insn_t insn;
    logic is_rvc;
    fu_e fu;
    uop_op_u op;
    logic op32;
    mem_size_e mem_size;
    logic mem_unsigned;
    src1_sel_e src1_sel;
    src2_sel_e src2_sel;
    logic [31:0] imm;
    logic csr_imm;
    areg_t rd;
    areg_t rs1;
    areg_t rs2;
    logic rd_fp;
    logic rs1_fp;
    logic rs2_fp;
    uop_fp_fmt_e fp_fmt;
    fp_rm_t fp_rm;
    logic fp_dirty;
    logic pred_taken;
    logic serialize;
    early_exc_t exc;
    trig_action_e trig;     // execute trigger, to the ROB entry
    trig_hit_t trig_exec;   // execute trigger matches, to the LSQ entry
  } rn2_uop_t;

  // RN2 register of one slot
  typedef struct packed {
    rn2_uop_t uop;
    logic rob_only;        // FU_SYS or early exception: ROB entry only, written complete
    logic alloc;           // takes a physical register (of the class of rd_fp)
    logic is_br;           // takes a checkpoint
    logic is_load;
    logic is_squser;       // store-queue user (store, AMO)
    slot_t dst_off;        // allocating slots of the same class before this one
    slot_t br_rank;        // branch slots before this one
    slot_t ld_off;         // loads before this one
    slot_t sq_off;         // store-queue users before this one
    src_ref_t src1;
    src_ref_t src2;
    src_ref_t src3;        // FP rs3 of the R4 forms
    src_ref_t dst;         // previous mapping of rd (stale register)
    logic rs1_v;           // effective source valid bits (register not x0)
    logic rs2_v;
    logic rs3_v;
    role_e role;
    slot_t partner;
    tail_link_t link;      // for a tail: which operands are the head's result
    own_sel_e own;         // for a tail: its own source
    pcls_e tail_cls;       // for a candidate or a head: class by the tail's kind
    logic ptr_used;        // a valid MOP pointer with grouping enabled
  } rn2_slot_t;

  // Claimed pending tail of the RN2 group
  typedef struct packed {
    logic valid;
    slot_t slot;           // tail slot in this group
  } ptail_t;

  // Per-group counts
  typedef struct packed {
    cnt_t n_rob;           // instructions
    cnt_t n_alloc;         // integer physical registers
    cnt_t n_falloc;        // FP physical registers
    cnt_t n_br;            // checkpoints
    cnt_t n_iq;            // IQ entries (a pair or a pending head counts 1)
    cnt_t n_lq;
    cnt_t n_sq;
  } grp_cnt_t;

  // Counts that DS checks against the published free counts
  typedef struct packed {
    cnt_t n_rob;
    cnt_t n_iq;
    cnt_t n_lq;
    cnt_t n_sq;
  } ds_cnt_t;

  // Last-group register of one slot
  typedef struct packed {
    reg_key_t rd;
    logic alloc;
    preg_t preg;
    preg_t wake;
  } last_slot_t;

  function automatic port_e pcls_port(pcls_e cls, logic alu_port1, logic fp_port1);
    case (cls)
      PCLS_P0: return PORT_ALU0;
      PCLS_P1: return PORT_ALU1;
      PCLS_P2: return PORT_BRU;
      PCLS_P3: return PORT_MDU;
      PCLS_P4: return PORT_LOAD;
      PCLS_P5: return PORT_STORE;
      PCLS_ALT: return alu_port1 ? PORT_ALU1 : PORT_ALU0;
      PCLS_P6: return PORT_FP0;
      PCLS_P7: return PORT_FP1;
      PCLS_FALT: return fp_port1 ? PORT_FP1 : PORT_FP0;
      default: return PORT_ALU0;
    endcase
  endfunction

endpackage
