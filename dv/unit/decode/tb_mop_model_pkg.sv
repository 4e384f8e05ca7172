// tb_mop_model_pkg: reference models of the MOP detector, the training stage and the
// MOP pointer table, written from the decode chapter (sections "MOP detector",
// "Training", "MOP pointer table", "Performance events"). They are cycle models: step()
// takes the inputs of one cycle, returns the outputs that the unit shows in that cycle
// and advances the state. The pairing rule is evaluated on register numbers over the
// window (a scan for writers and readers), not on producer distances as in the RTL; a
// register is its class (integer or FP) and number.
package tb_mop_model_pkg;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  localparam int SCOPE_DIST = 7;  // largest head-to-tail distance
  localparam int POSITIONS = 8;  // pointer positions of a fetch block
  localparam int WQ_DEPTH = 4;  // training write queue
  localparam int EV_MAX = 15;  // event backlog counter limit
  localparam int TAG_BITS = 12;

  // Refusal reasons as numbered by the decode chapter (0: none)
  localparam int R_NONE = 0;
  localparam int R_CYCLE = 1;
  localparam int R_STORE_LOAD = 2;
  localparam int R_SERIAL = 3;
  localparam int R_INDIRECT = 4;
  localparam int R_TWO_TAKEN = 5;
  localparam int R_HARMFUL = 6;
  localparam int R_FP_SOURCES = 7;
  localparam int NUM_EV = 8;  // event counters: refusal reasons 1..7 and stale pointers
  localparam int EV_STALE = 7;  // event counter index of stale pointers

  typedef struct packed {
    bit valid;
    bit [2:0] offset;
    bit ctrl;
  } m_ptr_t;

  // Instruction attributes of the decoded stream (decode chapter, "Instruction
  // attributes")
  typedef struct {
    bit head_cand;
    bit tail_alu;
    bit tail_store;
    bit tail_branch;
    bit tail_fma;
    bit is_store;
    bit is_load;
    bit is_serial;
    bit is_indirect;
    bit taken;
    bit harmful;
    bit wr;
    bit rd_fp;
    int rd;
    bit rs1_v;
    bit rs1_fp;
    int rs1;
    bit rs2_v;
    bit rs2_fp;
    int rs2;
    bit rs3_v;
    int rs3;
    bit [63:4] blk;
    int ftq;
    int pos;
    m_ptr_t old_ptr;
    bit claimed;
  } m_insn_t;

  typedef struct {
    bit [63:4] blk;
    int ftq;
    int pos;
    m_ptr_t old_ptr;
    m_ptr_t new_ptr;
    int refuse;
  } m_dec_t;

  typedef struct {
    bit [63:4] blk;
    m_ptr_t ptr[POSITIONS];
    bit any_valid;
  } m_wr_t;

  function automatic bit ptr_eq(m_ptr_t a, m_ptr_t b);
    if (!a.valid && !b.valid) return 1;
    return a == b;
  endfunction

  // Attributes of a decoded instruction, from the expected decoder output
  function automatic m_insn_t attr_of(dec_uop_t u, bit [63:4] blk);
    m_insn_t a;
    bit ok;
    ok = !u.exc.valid;
    // Integer heads: single-cycle ALU ops with a destination; FP heads: FMA operations
    a.head_cand = ok && ((u.fu == FU_ALU && u.rd_valid) || u.fu == FU_FMA);
    a.tail_alu = ok && u.fu == FU_ALU;
    // FP stores are never tails
    a.tail_store = ok && u.fu == FU_STORE && !u.rs2_fp;
    a.tail_fma = ok && u.fu == FU_FMA;
    a.tail_branch = ok && u.fu == FU_BRU && u.op.br inside {BR_BEQ, BR_BNE, BR_BLT, BR_BGE,
                                                             BR_BLTU, BR_BGEU};
    a.is_store = u.fu == FU_STORE;
    a.is_load = u.fu == FU_LOAD;
    a.is_serial = u.serialize || u.exc.valid;
    a.is_indirect = u.fu == FU_BRU && u.op.br == BR_JALR;
    a.taken = u.pred_taken;
    a.harmful = u.mop_ptr.harmful;
    a.wr = u.rd_valid;
    a.rd_fp = u.rd_fp;
    a.rd = int'(u.rd);
    a.rs1_v = u.rs1_valid;
    a.rs1_fp = u.rs1_fp;
    a.rs1 = int'(u.rs1);
    a.rs2_v = u.rs2_valid;
    a.rs2_fp = u.rs2_fp;
    a.rs2 = int'(u.rs2);
    a.rs3_v = u.rs3_valid;
    a.rs3 = int'(u.rs3);
    a.blk = blk;
    a.ftq = int'(u.ftq_idx);
    a.pos = int'(u.ftq_offset);
    a.old_ptr = '{valid: u.mop_ptr.valid, offset: u.mop_ptr.offset, ctrl: u.mop_ptr.ctrl};
    a.claimed = 0;
    return a;
  endfunction

  `include "tb_mop_detect_model.sv"
  `include "tb_mop_train_model.sv"
  `include "tb_mpt_model.sv"

endpackage
