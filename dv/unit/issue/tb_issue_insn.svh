// tb_issue_insn: one instruction of the bench's program, with its dependences, its planned
// behaviour (mispredict, load replay, divide latency) and its execution record. The FP
// kinds follow the F and D integration chapter's functional-unit classes and port table;
// each source and destination has a register class.
typedef enum int {
  K_ALU,
  K_BR,     // conditional branch (takes a checkpoint)
  K_JAL,    // jump with a link register
  K_MUL,
  K_DIV,
  K_LOAD,
  K_STORE,
  K_CSR,    // at the ROB head, lane 0
  K_AMO,    // at the ROB head, store port
  K_FMA,    // FADD, FSUB, FMUL (two FP sources) or an R4 form (three): P6 or P7
  K_FSGN,   // FMISC with an FP result: sign injection, FMIN, FMAX (P6)
  K_FCMP,   // FMISC with an integer result: FEQ, FLT, FLE, FCLASS (P6)
  K_FMVXF,  // FMV.X.D: FP to integer move (P6)
  K_FCVTXF, // FCVT to an integer format (P6)
  K_FCVTFF, // FCVT between the FP formats (P6)
  K_FMVFX,  // FMV.D.X: integer to FP move (P7)
  K_FCVTFX, // FCVT from an integer format (P7)
  K_FDIV,   // FDIV (two FP sources) or FSQRT (one): P7, fdiv_ready and fdiv_wakeup
  K_FLOAD,  // FLW, FLD: integer base, FP destination (P4)
  K_FSTORE  // FSW, FSD: integer base, FP store data (P5)
} tb_kind_e;

localparam int unsigned TB_KINDS = 20;

class tb_issue_insn;
  longint unsigned seq;           // program order
  tb_kind_e kind;
  bit dst_valid;
  int unsigned pdst;
  int unsigned wake_tag;          // tag its consumers wait on (the MOP tag in a pair)
  bit wake_fp;                    // class of wake_tag and pdst
  int nsrc;
  tb_issue_insn prod[3];          // producer of each source (null: an initial register)
  int unsigned src_reg[3];        // initial register when prod is null
  bit pair_head;
  bit pair_tail;
  tb_issue_insn partner;
  bit link1;                      // tail: operand 1 is the head's result
  bit link2;
  bit link3;                      // FP tail: operand 3 (the addend) is the head's result
  int unsigned disp_port;         // port given at dispatch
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
    prod[2] = null;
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
      K_LOAD, K_FLOAD: return wh_core_pkg::FU_LOAD;
      K_STORE, K_FSTORE: return wh_core_pkg::FU_STORE;
      K_CSR: return wh_core_pkg::FU_CSR;
      K_FMA: return wh_core_pkg::FU_FMA;
      K_FDIV: return wh_core_pkg::FU_FDIV;
      K_FSGN, K_FCMP, K_FMVXF, K_FMVFX: return wh_core_pkg::FU_FMISC;
      K_FCVTXF, K_FCVTFF, K_FCVTFX: return wh_core_pkg::FU_FCVT;
      default: return wh_core_pkg::FU_AMO;
    endcase
  endfunction

  // Port of the F and D integration chapter's table (an FMA: either FP port, bound at
  // dispatch; an ALU instruction: either lane)
  function int unsigned port_of();
    case (kind)
      K_BR, K_JAL: return TB_P2;
      K_MUL, K_DIV: return TB_P3;
      K_LOAD, K_FLOAD: return TB_P4;
      K_STORE, K_AMO, K_FSTORE: return TB_P5;
      K_FMA, K_FSGN, K_FCMP, K_FMVXF, K_FCVTXF, K_FCVTFF: return TB_P6;
      K_FMVFX, K_FCVTFX, K_FDIV: return TB_P7;
      default: return TB_P0;
    endcase
  endfunction

  function bit is_load();
    return (kind == K_LOAD) || (kind == K_FLOAD);
  endfunction

  function bit is_store();
    return (kind == K_STORE) || (kind == K_FSTORE);
  endfunction

  function bit is_fp();
    return kind >= K_FMA;
  endfunction

  // An FP operation of P6 or P7 whose result takes the port's result register
  function bit fp_short();
    return (kind >= K_FSGN) && (kind <= K_FCVTFX);
  endfunction

  // Register class of source s
  function bit src_fp(int s);
    case (kind)
      K_FMA, K_FSGN, K_FCMP, K_FMVXF, K_FCVTXF, K_FCVTFF, K_FDIV: return 1'b1;
      K_FSTORE: return s == 1;  // the store data; the base is integer
      default: return 1'b0;
    endcase
  endfunction

  // Register class of the destination
  function bit dst_is_fp();
    case (kind)
      K_FMA, K_FSGN, K_FCVTFF, K_FMVFX, K_FCVTFX, K_FDIV, K_FLOAD: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit is_r4();
    return (kind == K_FMA) && (nsrc == 3);
  endfunction

  function wh_core_pkg::fp_op_e fp_op();
    case (kind)
      K_FMA: return is_r4() ? wh_core_pkg::FP_MADD : wh_core_pkg::FP_ADD;
      K_FSGN: return wh_core_pkg::FP_SGNJ;
      K_FCMP: return (nsrc == 1) ? wh_core_pkg::FP_CLASS : wh_core_pkg::FP_LT;
      K_FMVXF: return wh_core_pkg::FP_MV_X_F;
      K_FCVTXF: return wh_core_pkg::FP_CVT_X_F;
      K_FCVTFF: return wh_core_pkg::FP_CVT_F_F;
      K_FMVFX: return wh_core_pkg::FP_MV_F_X;
      K_FCVTFX: return wh_core_pkg::FP_CVT_F_X;
      default: return (nsrc == 1) ? wh_core_pkg::FP_SQRT : wh_core_pkg::FP_DIV;
    endcase
  endfunction

  function int unsigned src_tag(int s);
    return (prod[s] != null) ? prod[s].wake_tag : src_reg[s];
  endfunction

  // Payload as rename would build it
  function wh_core_pkg::exe_uop_t uop();
    wh_core_pkg::exe_uop_t u;
    u = '0;
    u.fu = fu();
    u.op = wh_core_pkg::uop_op_u'(5'(seq % 8));
    if (kind >= K_FMA && kind <= K_FDIV) u.op.fp = fp_op();
    u.imm = 32'(seq * 7);
    u.rs1 = 5'(seq % 31);
    u.prs1 = wh_core_pkg::preg_t'((prod[0] != null) ? prod[0].pdst : src_reg[0]);
    u.prs2 = wh_core_pkg::preg_t'((prod[1] != null) ? prod[1].pdst : src_reg[1]);
    u.prs1_valid = nsrc > 0;
    u.prs2_valid = nsrc > 1;
    u.prs1_fp = src_fp(0);
    u.prs2_fp = src_fp(1);
    u.prs3 = wh_core_pkg::preg_t'((prod[2] != null) ? prod[2].pdst : src_reg[2]);
    u.prs3_valid = is_r4();
    u.fp_fmt = wh_core_pkg::uop_fp_fmt_e'(seq[1]);
    u.pdst = wh_core_pkg::preg_t'(pdst);
    u.pdst_valid = dst_valid;
    u.pdst_fp = dst_is_fp();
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
