// tb_issue_insn: one instruction of the bench's program, with its dependences, its planned
// behaviour (mispredict, load replay, divide latency) and its execution record.
typedef enum int {
  K_ALU,
  K_BR,     // conditional branch (takes a checkpoint)
  K_JAL,    // jump with a link register
  K_MUL,
  K_DIV,
  K_LOAD,
  K_STORE,
  K_CSR,    // at the ROB head, lane 0
  K_AMO     // at the ROB head, store port
} tb_kind_e;

class tb_issue_insn;
  longint unsigned seq;           // program order
  tb_kind_e kind;
  bit dst_valid;
  int unsigned pdst;
  int unsigned wake_tag;          // tag its consumers wait on (the MOP tag in a pair)
  int nsrc;
  tb_issue_insn prod[2];          // producer of each source (null: an initial register)
  int unsigned src_reg[2];        // initial register when prod is null
  bit pair_head;
  bit pair_tail;
  tb_issue_insn partner;
  bit link1;                      // tail: operand 1 is the head's result
  bit link2;
  int unsigned rob_idx;
  wh_core_pkg::br_mask_t mask;
  bit has_ckpt;
  int unsigned br_tag;
  bit mispredict;
  int unsigned div_lat;
  bit ld_replay;
  int unsigned ld_replay_delay;
  bit io;
  wh_core_pkg::replay_cause_e cause;
  int unsigned chain;             // directed chain number (0: none)
  int unsigned chain_pos;
  int unsigned ftq_idx;
  int unsigned ftq_offset;
  // Execution record
  bit dispatched;
  int disp_cycle;
  bit executed;                   // executed without squash
  int rf_cycle;
  int avail;                      // first EX cycle that can use its result (-1 unknown)
  int complete_cycle;             // -1 until known
  bit resolved_load;              // load: hit or LSU wakeup done
  bit retired;
  bit killed;
  int ldres_cycle;                // load: cycle of its ld_resolve (-1 none)
  int lsu_due;                    // LSU wakeup due from this cycle (-1 none)
  int lsu_cycle;                  // LSU wakeup sent (-1 not yet)
  int br_res_cycle;               // branch: EX cycle of its resolution (-1 none)
  int res_slot;                   // resolution path: 0 branch unit, 1 lane 0's tail
  logic [1:0] ld_slot;            // load: speculative slot given at issue
  bit io_at_head_seen;

  function new();
    prod[0] = null;
    prod[1] = null;
    partner = null;
    avail = -1;
    complete_cycle = -1;
    rf_cycle = -1;
    ldres_cycle = -1;
    lsu_due = -1;
    lsu_cycle = -1;
    br_res_cycle = -1;
  endfunction

  function wh_core_pkg::fu_e fu();
    case (kind)
      K_ALU: return wh_core_pkg::FU_ALU;
      K_BR, K_JAL: return wh_core_pkg::FU_BRU;
      K_MUL: return wh_core_pkg::FU_MUL;
      K_DIV: return wh_core_pkg::FU_DIV;
      K_LOAD: return wh_core_pkg::FU_LOAD;
      K_STORE: return wh_core_pkg::FU_STORE;
      K_CSR: return wh_core_pkg::FU_CSR;
      default: return wh_core_pkg::FU_AMO;
    endcase
  endfunction

  function int unsigned port_of();
    case (kind)
      K_BR, K_JAL: return TB_P2;
      K_MUL, K_DIV: return TB_P3;
      K_LOAD: return TB_P4;
      K_STORE, K_AMO: return TB_P5;
      default: return TB_P0;
    endcase
  endfunction

  // Payload as rename would build it
  function wh_core_pkg::exe_uop_t uop();
    wh_core_pkg::exe_uop_t u;
    u = '0;
    u.fu = fu();
    u.op = wh_core_pkg::uop_op_u'(5'(seq % 8));
    u.imm = 32'(seq * 7);
    u.rs1 = 5'(seq % 31);
    u.prs1 = wh_core_pkg::preg_t'((prod[0] != null) ? prod[0].pdst : src_reg[0]);
    u.prs2 = wh_core_pkg::preg_t'((prod[1] != null) ? prod[1].pdst : src_reg[1]);
    u.prs1_valid = nsrc > 0;
    u.prs2_valid = nsrc > 1;
    u.pdst = wh_core_pkg::preg_t'(pdst);
    u.pdst_valid = dst_valid;
    u.rob_idx = wh_core_pkg::rob_idx_t'(rob_idx);
    u.br_mask = mask;
    u.br_tag = wh_core_pkg::br_tag_t'(br_tag);
    u.lq_idx = wh_core_pkg::lq_idx_t'(seq % 32);
    u.sq_idx = wh_core_pkg::sq_idx_t'(seq % 24);
    u.ftq_idx = wh_core_pkg::ftq_idx_t'(ftq_idx);
    u.ftq_offset = wh_core_pkg::ftq_offset_t'(ftq_offset);
    u.is_rvc = seq[0];
    return u;
  endfunction
endclass
