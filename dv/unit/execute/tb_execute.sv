// Unit test of wh_execute through its interfaces, with a bench that plays the scheduler, the
// FTQ, the LSU, the CSR unit and the ROB head, written from the execute chapter.
//
// The bench issues instructions on the six ports under the scheduler's rules (a pair blocks
// its lane for a cycle, a branch-tailed pair blocks P2, a store-tailed pair P5, a CSR access
// P0; divides only with div_ready and not within two cycles of the previous one; nothing in
// the cycle after a flush) and at the earliest cycles its broadcast table allows (consumers of
// single-cycle results, pairs, multiplies, loads, divides, CSR reads and late load writes), so
// that every bypass path is used. It keeps the value of every physical register and computes
// each result with the reference computations of tb_execute_ref_pkg. Every cycle it compares
// the completions (source, cycle, ROB index, exception), the branch resolutions and the kill,
// the LSU load and store requests, the CSR requests, div_wakeup, div_ready and the
// performance events with its model, and reads registers through the trace ports. Pairs must
// complete head then tail on consecutive cycles with the tail using the head's value.
// Phases: (1) every register written with a known value; (2) directed dependent chains: an
// ungrouped chain (one ALU instruction every 2 cycles) and a grouped chain (a pair every 2
// cycles, one instruction a cycle) with the completion cycles checked; (3) random traffic
// with mispredicts and kills, load replays and squashes, late load writes, divides,
// multiplies, CSR accesses (also illegal) and flushes; (4) drain and a read of every register.
module tb_execute;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import tb_execute_ref_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NREG = CFG.phys_regs;
  localparam int unsigned NTAG = CFG.br_checkpoints;
  localparam int unsigned NROB = CFG.rob_entries;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int INF = 32'h3FFF_FFFF;
  localparam int unsigned FTQ_N = 32;

  typedef enum int {
    K_ALU,
    K_BR,
    K_MUL,
    K_DIV,
    K_LOAD,
    K_STORE,
    K_CSR
  } kind_e;

  localparam int SRC_ALU0 = 0;
  localparam int SRC_ALU1 = 1;
  localparam int SRC_BRU = 2;
  localparam int SRC_MDU = 3;

  // One instruction in flight in the bench's model
  typedef struct {
    int unsigned id;
    kind_e kind;
    int port;
    bit is_tail;
    exe_uop_t uop;
    br_mask_t mask;        // current mask (bits of correct resolutions removed)
    ld_spec_t spec;
    int rf;                // RF cycle
    bit alive;
    int last;              // last cycle at which a kill or flush can still remove it
    int cpl_src;           // -1: no completion from execute
    int cpl_cycle;
    bit exc;
    bit wr;                // writes pdst
    xlen_t value;
    xlen_t old_value;
    int res_cycle;         // branch resolution (-1: none)
    int res_idx;
    bit owns_tag;          // the branch's checkpoint tag is still allocated to it
    ref_branch_t br;
    int lsu_cycle;         // ld_valid / st_valid cycle
    xlen_t base;
    xlen_t data;
    bit computed;
    int slot;
    bit replay;
    int refill_at;         // earliest cycle of a replayed load's late write
    int div_iters;
    xlen_t csr_rdata;
    bit csr_illegal;
  } tinsn_t;

  logic clk;
  logic rst_n;
  int cyc;
  int unsigned errors;

  // ---------------------------------------------------------------------------
  // Interfaces and the unit
  // ---------------------------------------------------------------------------
  wh_issue_if issue_if ();
  wh_wakeup_if wakeup_if ();
  wh_complete_if complete_if ();
  wh_branch_if branch_if ();
  wh_flush_if flush_if ();
  wh_commit_if #(.WIDTH(W)) commit_if ();
  wh_lsu_issue_if lsu_if ();
  wh_csr_access_if csr_if ();
  wh_ftq_read_if #(.N(3)) ftq_if ();
  wh_prf_read_if #(.N(W)) prf_if ();
  wh_perf_if perf_if ();

  wh_execute #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue_i   (issue_if),
      .wakeup_o  (wakeup_if),
      .complete_o(complete_if),
      .branch_o  (branch_if),
      .flush_i   (flush_if),
      .commit_i  (commit_if),
      .lsu_o     (lsu_if),
      .csr_o     (csr_if),
      .ftq_i     (ftq_if),
      .prf_o     (prf_if),
      .perf_o    (perf_if)
  );


  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR (cycle %0d): %s", cyc, msg);
  endtask

  // ---------------------------------------------------------------------------
  // FTQ model: combinational reads of a table the bench writes
  // ---------------------------------------------------------------------------
  vaddr_t ftq_block[FTQ_N];
  vaddr_t ftq_next[FTQ_N];
  int unsigned ftq_ptr;

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      ftq_if.rd_block_pc[i] = ftq_block[ftq_if.rd_idx[i]];
      ftq_if.rd_next_pc[i] = ftq_next[ftq_if.rd_idx[i]];
    end
  end

  // A fresh FTQ entry with a random block base; next_pc is set by the caller.
  function automatic ftq_idx_t ftq_alloc();
    ftq_idx_t idx;
    idx = ftq_idx_t'(ftq_ptr);
    ftq_ptr = (ftq_ptr + 1) % FTQ_N;
    ftq_block[idx] = {$urandom(), $urandom()} & ~64'hF;
    if ($urandom_range(0, 7) == 0) ftq_block[idx] = 64'hFFFF_FFFF_FFFF_FFF0;
    ftq_next[idx] = {$urandom(), $urandom()} & ~64'h1;
    return idx;
  endfunction

  function automatic vaddr_t pc_of(ftq_idx_t idx, ftq_offset_t off);
    return {ftq_block[idx][63:4], off, 1'b0};
  endfunction

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  xlen_t pval[NREG];          // value the register holds (or will hold once written)
  int pready[NREG];           // first RF cycle at which a consumer may read it
  bit pending[NREG];          // a producer in flight will write it
  int settled_at[NREG];       // first cycle at which the register file holds pval
  int last_read[NREG];        // last EX cycle of a reader
  int load_rf[NREG];          // RF cycle of the load that produces it (speculative wakeup)
  preg_t recent[$];           // recently produced registers (bypass candidates)

  tinsn_t fl[$];              // instructions in flight
  tail_link_t tail_links[2];  // link of the tail generated last on each lane
  int unsigned next_id;
  int unsigned rob_next;
  bit tag_busy[NTAG];

  // Port rules for the next RF cycle
  bit block_p0;
  bit block_p1;
  bit block_p2;
  bit block_p5;
  int last_div_rf;
  bit issue_off;              // nothing issued in this cycle (after a flush)
  bit kill_expected;
  br_resolve_t kill_expected_rec;
  bit div_busy;
  int div_insn_id;
  int div_first_fin;
  bit res_seen;

  // Statistics
  int unsigned n_issued;
  int unsigned n_pairs[3];
  int unsigned n_mispredict;
  int unsigned n_killed;
  int unsigned n_squashed;
  int unsigned n_flush;
  int unsigned n_refill;
  int unsigned n_div;
  int unsigned n_div_aborted;
  int unsigned n_csr_illegal;
  int unsigned n_bypass_ex;
  int unsigned n_prf_checks;
  int unsigned n_cpl;

  function automatic bit usable(preg_t p, int c);
    return 32'(p) < NREG && pready[p] <= c;
  endfunction

  // A source register that may be read in RF cycle c, preferably one produced recently.
  function automatic preg_t pick_src(int c);
    preg_t p;
    if (recent.size() > 0 && $urandom_range(0, 9) < 7) begin
      for (int t = 0; t < 6; t++) begin
        p = recent[$urandom_range(0, recent.size()-1)];
        if (usable(p, c)) return p;
      end
    end
    for (int t = 0; t < 200; t++) begin
      p = preg_t'($urandom_range(0, NREG - 1));
      if (usable(p, c)) return p;
    end
    return '1;  // none found
  endfunction

  // A register that nothing in flight reads or writes, for a producer with RF in cycle c.
  function automatic preg_t pick_dst(int c);
    preg_t p;
    for (int t = 0; t < 200; t++) begin
      p = preg_t'($urandom_range(0, NREG - 1));
      if (!pending[p] && last_read[p] < c && pready[p] <= c) return p;
    end
    return '1;
  endfunction

  function automatic br_mask_t current_mask();
    br_mask_t m;
    m = '0;
    for (int t = 0; t < NTAG; t++) if (tag_busy[t]) m[t] = 1'b1;
    return m;
  endfunction

  function automatic int free_tag();
    int cand[$];
    for (int t = 0; t < NTAG; t++) if (!tag_busy[t]) cand.push_back(t);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(0, cand.size()-1)];
  endfunction

  // A blank instruction record for RF cycle c.
  function automatic tinsn_t new_insn(kind_e kind, int port, int c);
    tinsn_t t;
    t.id = next_id++;
    t.kind = kind;
    t.port = port;
    t.is_tail = 1'b0;
    t.uop = '0;
    t.uop.rob_idx = rob_idx_t'(rob_next);
    rob_next = (rob_next + 1) % NROB;
    t.uop.ftq_idx = ftq_idx_t'($urandom_range(0, FTQ_N - 1));
    t.uop.ftq_offset = ftq_offset_t'($urandom());
    t.uop.is_rvc = 1'($urandom_range(0, 1));
    t.uop.lq_idx = lq_idx_t'($urandom());
    t.uop.sq_idx = sq_idx_t'($urandom());
    t.mask = current_mask();
    t.uop.br_mask = t.mask;
    t.spec = '0;
    t.rf = c;
    t.alive = 1'b1;
    t.last = INF;
    t.cpl_src = -1;
    t.cpl_cycle = -1;
    t.exc = 1'b0;
    t.wr = 1'b0;
    t.res_cycle = -1;
    t.res_idx = 0;
    t.owns_tag = 1'b0;
    t.lsu_cycle = -1;
    t.computed = 1'b0;
    t.slot = 0;
    t.replay = 1'b0;
    t.refill_at = INF;
    t.div_iters = 0;
    t.csr_illegal = 1'b0;
    return t;
  endfunction

  // Source operand s (1 or 2) of t: register p read in RF cycle c (EX in ex), or x0.
  function automatic xlen_t use_src(ref tinsn_t t, input int s, input preg_t p, input bit valid,
                                    input int c, input int ex);
    if (!valid) begin
      if (s == 1) begin
        t.uop.prs1_valid = 1'b0;
        t.uop.rs1 = 5'd0;
      end else begin
        t.uop.prs2_valid = 1'b0;
        t.uop.rs2 = 5'd0;
      end
      return '0;
    end
    if (s == 1) begin
      t.uop.prs1 = p;
      t.uop.prs1_valid = 1'b1;
      t.uop.rs1 = areg_t'($urandom_range(1, 31));
    end else begin
      t.uop.prs2 = p;
      t.uop.prs2_valid = 1'b1;
      t.uop.rs2 = areg_t'($urandom_range(1, 31));
    end
    if (ex > last_read[p]) last_read[p] = ex;
    // Woken by the load's speculative broadcast: granted in S+3 (RF S+4) or S+4 (RF S+5),
    // the load's resolution (S+5) comes in the consumer's EX or RF cycle
    if (load_rf[p] + 3 == c || load_rf[p] + 4 == c) begin
      t.spec |= ld_spec_t'(1) << ((load_rf[p] - 1) & 3);
    end
    if (pready[p] == c) n_bypass_ex++;
    return pval[p];
  endfunction

  // Destination: t writes value into a fresh register, readable from RF cycle ready_at.
  function automatic bit set_dst(ref tinsn_t t, input xlen_t value, input int ready_at,
                                 input int c);
    preg_t p;
    p = pick_dst(c);
    if (p == '1 || 32'(p) >= NREG) return 1'b0;
    t.uop.pdst = p;
    t.uop.pdst_valid = 1'b1;
    t.uop.rd = areg_t'($urandom_range(1, 31));
    t.wr = 1'b1;
    t.value = value;
    t.old_value = pval[p];
    pval[p] = value;
    pending[p] = 1'b1;
    pready[p] = ready_at;
    load_rf[p] = -100;
    recent.push_back(p);
    if (recent.size() > 12) void'(recent.pop_front());
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction generation
  // ---------------------------------------------------------------------------
  localparam alu_op_e ALU_OPS[10] = '{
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
  };
  localparam alu_op_e ALU_W_OPS[5] = '{ALU_ADD, ALU_SUB, ALU_SLL, ALU_SRL, ALU_SRA};

  // An ALU instruction (single or head) on lane `port`; returns 0 when no register is free.
  function automatic bit gen_alu(ref tinsn_t t, input int c, input int ex, input int wb,
                                 input bit force_dst);
    xlen_t a;
    xlen_t b;
    preg_t s1;
    preg_t s2;
    t.uop.fu = FU_ALU;
    t.uop.op32 = ($urandom_range(0, 4) == 0);
    t.uop.op.alu = t.uop.op32 ? ALU_W_OPS[$urandom_range(0, 4)] : ALU_OPS[$urandom_range(0, 9)];
    case ($urandom_range(
        0, 9
    ))
      0: t.uop.src1_sel = SRC1_PC;
      1: t.uop.src1_sel = SRC1_ZERO;
      default: t.uop.src1_sel = SRC1_REG;
    endcase
    t.uop.src2_sel = ($urandom_range(0, 1) == 0) ? SRC2_IMM : SRC2_REG;
    t.uop.imm = ($urandom_range(0, 3) == 0) ? $urandom() :
        32'($signed(12'($urandom())));
    if (t.uop.src1_sel == SRC1_PC) t.uop.ftq_idx = ftq_alloc();
    case (t.uop.src1_sel)
      SRC1_PC: a = pc_of(t.uop.ftq_idx, t.uop.ftq_offset);
      SRC1_ZERO: a = '0;
      default: begin
        s1 = pick_src(c);
        a = use_src(t, 1, s1, s1 != '1 && $urandom_range(0, 15) != 0, c, ex);
      end
    endcase
    if (t.uop.src2_sel == SRC2_REG) begin
      s2 = pick_src(c);
      b = use_src(t, 2, s2, s2 != '1 && $urandom_range(0, 15) != 0, c, ex);
    end else begin
      b = sext32(t.uop.imm);
    end
    t.cpl_src = t.port;
    t.cpl_cycle = wb;
    t.last = wb;
    if (force_dst || $urandom_range(0, 15) != 0) begin
      if (!set_dst(t, ref_alu(t.uop.op.alu, t.uop.op32, a, b), c + 2, c)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The tail of a pair on lane `lane` whose head h (RF cycle c) produces hv.
  function automatic bit gen_tail(ref tinsn_t t, ref tinsn_t h, input int lane, input int c,
                                  input int tail_kind);
    xlen_t a;
    xlen_t b;
    xlen_t own;
    preg_t so;
    bit own_valid;
    tail_link_t link;
    so = pick_src(c);
    own_valid = (so != '1) && ($urandom_range(0, 7) != 0);
    t.is_tail = 1'b1;
    link = '0;
    if (tail_kind == 0) begin
      // ALU tail
      t.uop.fu = FU_ALU;
      t.uop.op32 = ($urandom_range(0, 4) == 0);
      t.uop.op.alu = t.uop.op32 ? ALU_W_OPS[$urandom_range(0, 4)] :
          ALU_OPS[$urandom_range(0, 9)];
      t.uop.imm = 32'($signed(12'($urandom())));
      case ($urandom_range(
          0, 3
      ))
        0: begin  // head's value in rs2
          link.src2 = 1'b1;
          t.uop.src2_sel = SRC2_REG;
          t.uop.src1_sel = SRC1_REG;
          a = use_src(t, 1, so, own_valid, c, c + 2);
          b = h.value;
        end
        1: begin  // both operands
          link.src1 = 1'b1;
          link.src2 = 1'b1;
          t.uop.src1_sel = SRC1_REG;
          t.uop.src2_sel = SRC2_REG;
          a = h.value;
          b = h.value;
        end
        2: begin  // rs1 and an immediate
          link.src1 = 1'b1;
          t.uop.src1_sel = SRC1_REG;
          t.uop.src2_sel = SRC2_IMM;
          a = h.value;
          b = sext32(t.uop.imm);
        end
        default: begin  // rs1 and the own source in rs2
          link.src1 = 1'b1;
          t.uop.src1_sel = SRC1_REG;
          t.uop.src2_sel = SRC2_REG;
          a = h.value;
          b = use_src(t, 2, so, own_valid, c, c + 2);
        end
      endcase
      if (link.src1) begin
        t.uop.prs1 = h.uop.pdst;
        t.uop.prs1_valid = 1'b1;
        t.uop.rs1 = h.uop.rd;
      end
      if (link.src2) begin
        t.uop.prs2 = h.uop.pdst;
        t.uop.prs2_valid = 1'b1;
        t.uop.rs2 = h.uop.rd;
      end
      t.cpl_src = lane;
      t.cpl_cycle = c + 3;
      t.last = c + 3;
      if ($urandom_range(0, 7) != 0) begin
        void'(set_dst(t, ref_alu(t.uop.op.alu, t.uop.op32, a, b), c + 2, c));
      end
    end else if (tail_kind == 1) begin
      // Branch tail (lane 0): conditional branch with the head's value in rs1 and/or rs2
      br_op_e op;
      vaddr_t pc;
      op = br_op_e'($urandom_range(0, 5));
      t.kind = K_BR;
      t.uop.fu = FU_BRU;
      t.uop.op.br = op;
      t.uop.imm = 32'($signed({12'($urandom()), 1'b0}));
      t.uop.ftq_idx = ftq_alloc();
      pc = pc_of(t.uop.ftq_idx, t.uop.ftq_offset);
      case ($urandom_range(
          0, 2
      ))
        0: begin
          link.src1 = 1'b1;
          a = h.value;
          b = use_src(t, 2, so, own_valid, c, c + 2);
        end
        1: begin
          link.src2 = 1'b1;
          a = use_src(t, 1, so, own_valid, c, c + 2);
          b = h.value;
        end
        default: begin
          link.src1 = 1'b1;
          link.src2 = 1'b1;
          a = h.value;
          b = h.value;
        end
      endcase
      if (link.src1) begin
        t.uop.prs1 = h.uop.pdst;
        t.uop.prs1_valid = 1'b1;
        t.uop.rs1 = h.uop.rd;
      end
      if (link.src2) begin
        t.uop.prs2 = h.uop.pdst;
        t.uop.prs2_valid = 1'b1;
        t.uop.rs2 = h.uop.rd;
      end
      set_branch(t, a, b, pc, c + 2, 1);
      t.cpl_src = SRC_ALU0;
      t.cpl_cycle = c + 3;
      t.last = c + 3;
    end else begin
      // Store tail (lane 1): base is the head's value; data own source or the head's value
      t.kind = K_STORE;
      t.uop.fu = FU_STORE;
      t.uop.op.mem = MEM_STORE;
      t.uop.src2_sel = SRC2_IMM;
      t.uop.mem_size = mem_size_e'($urandom_range(0, 3));
      t.uop.imm = 32'($signed(12'($urandom())));
      link.src1 = 1'b1;
      t.uop.prs1 = h.uop.pdst;
      t.uop.prs1_valid = 1'b1;
      t.uop.rs1 = h.uop.rd;
      if ($urandom_range(0, 3) == 0) begin
        link.src2 = 1'b1;
        t.uop.prs2 = h.uop.pdst;
        t.uop.prs2_valid = 1'b1;
        t.uop.rs2 = h.uop.rd;
        t.data = h.value;
      end else begin
        t.data = use_src(t, 2, so, own_valid, c, c + 2);
      end
      t.base = h.value + sext32(t.uop.imm);
      t.computed = 1'b1;
      t.lsu_cycle = c + 2;
      t.last = c + 2;
    end
    t.rf = c + 1;
    tail_links[lane] = link;
    return 1'b1;
  endfunction

  // Branch outcome and prediction: correct most of the time.
  function automatic void set_branch(ref tinsn_t t, input xlen_t a, input xlen_t b,
                                     input vaddr_t pc, input int ex, input int idx);
    ref_branch_t r;
    int tag;
    bit want_ok;
    tag = free_tag();
    t.uop.br_tag = br_tag_t'(tag);
    tag_busy[tag] = 1'b1;
    t.owns_tag = 1'b1;
    want_ok = ($urandom_range(0, 99) < 85);
    t.uop.pred_taken = 1'($urandom_range(0, 1));
    r = ref_branch(t.uop.op.br, a, b, pc, t.uop.imm, t.uop.pred_taken, ftq_next[t.uop.ftq_idx],
                   t.uop.is_rvc, t.uop.rd, t.uop.rs1);
    if (want_ok) begin
      t.uop.pred_taken = r.taken;
      if (r.taken) ftq_next[t.uop.ftq_idx] = r.target;
    end else if ($urandom_range(0, 1) == 0) begin
      t.uop.pred_taken = !r.taken;
    end else begin
      t.uop.pred_taken = r.taken;
      if (r.taken) ftq_next[t.uop.ftq_idx] = r.target ^ (64'd1 << $urandom_range(1, 63));
    end
    t.br = ref_branch(t.uop.op.br, a, b, pc, t.uop.imm, t.uop.pred_taken,
                      ftq_next[t.uop.ftq_idx], t.uop.is_rvc, t.uop.rd, t.uop.rs1);
    t.res_cycle = ex;
    t.res_idx = idx;
  endfunction

  // P2: conditional branch, JAL or JALR.
  function automatic bit gen_bru(ref tinsn_t t, input int c);
    br_op_e op;
    xlen_t a;
    xlen_t b;
    preg_t s1;
    preg_t s2;
    vaddr_t pc;
    op = br_op_e'($urandom_range(0, 7));
    t.uop.fu = FU_BRU;
    t.uop.op.br = op;
    t.uop.ftq_idx = ftq_alloc();
    pc = pc_of(t.uop.ftq_idx, t.uop.ftq_offset);
    a = '0;
    b = '0;
    case (op)
      BR_JAL: t.uop.imm = 32'($signed({20'($urandom()), 1'b0}));
      BR_JALR: t.uop.imm = 32'($signed(12'($urandom())));
      default: t.uop.imm = 32'($signed({12'($urandom()), 1'b0}));
    endcase
    if (op != BR_JAL) begin
      s1 = pick_src(c);
      a = use_src(t, 1, s1, s1 != '1 && $urandom_range(0, 15) != 0, c, c + 1);
    end
    if (op != BR_JAL && op != BR_JALR) begin
      s2 = pick_src(c);
      b = use_src(t, 2, s2, s2 != '1 && $urandom_range(0, 7) != 0, c, c + 1);
    end
    if (op == BR_JAL || op == BR_JALR) begin
      t.uop.rd = ($urandom_range(0, 2) == 0) ? areg_t'(1) : areg_t'($urandom_range(0, 31));
      if (op == BR_JALR && $urandom_range(0, 2) == 0) t.uop.rs1 = areg_t'(5);
    end
    set_branch(t, a, b, pc, c + 1, 0);
    t.cpl_src = SRC_BRU;
    t.cpl_cycle = c + 2;
    t.last = c + 2;
    if ((op == BR_JAL || op == BR_JALR) && t.uop.rd != 0) begin
      areg_t rd;
      rd = t.uop.rd;
      if (!set_dst(t, pc + (t.uop.is_rvc ? 64'd2 : 64'd4), c + 2, c)) return 1'b0;
      t.uop.rd = rd;
      t.br = ref_branch(t.uop.op.br, a, b, pc, t.uop.imm, t.uop.pred_taken,
                        ftq_next[t.uop.ftq_idx], t.uop.is_rvc, t.uop.rd, t.uop.rs1);
    end
    return 1'b1;
  endfunction

  // P3: multiply or divide.
  function automatic bit gen_mdu(ref tinsn_t t, input int c, input bit divide);
    xlen_t a;
    xlen_t b;
    preg_t s1;
    preg_t s2;
    s1 = pick_src(c);
    s2 = pick_src(c);
    a = use_src(t, 1, s1, s1 != '1 && $urandom_range(0, 15) != 0, c, c + 1);
    b = use_src(t, 2, s2, s2 != '1 && $urandom_range(0, 15) != 0, c, c + 1);
    t.uop.op32 = ($urandom_range(0, 3) == 0);
    if (divide) begin
      t.kind = K_DIV;
      t.uop.fu = FU_DIV;
      t.uop.op.mdu = mdu_op_e'($urandom_range(4, 7));
      t.div_iters = int'(ref_div_iterations(t.uop.op.mdu, t.uop.op32, a, b));
      t.cpl_src = SRC_MDU;
      if ($urandom_range(0, 7) != 0) begin
        if (!set_dst(t, ref_div(t.uop.op.mdu, t.uop.op32, a, b), INF, c)) return 1'b0;
      end
    end else begin
      t.kind = K_MUL;
      t.uop.fu = FU_MUL;
      t.uop.op.mdu = mdu_op_e'($urandom_range(0, 3));
      if (t.uop.op.mdu != MDU_MUL) t.uop.op32 = 1'b0;
      t.cpl_src = SRC_MDU;
      t.cpl_cycle = c + 4;
      t.last = c + 4;
      if ($urandom_range(0, 15) != 0) begin
        if (!set_dst(t, ref_mul(t.uop.op.mdu, t.uop.op32, a, b), c + 3, c)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // P4: load; the LSU answers with the hash of its address.
  function automatic xlen_t mem_data(xlen_t addr);
    return (addr * 64'h9E37_79B9_7F4A_7C15) ^ (addr >> 29) ^ 64'h5555_0000_AAAA_0000;
  endfunction

  function automatic bit gen_load(ref tinsn_t t, input int c);
    preg_t s1;
    t.uop.fu = FU_LOAD;
    t.uop.op.mem = MEM_LOAD;
    t.uop.src2_sel = SRC2_IMM;
    t.uop.mem_size = mem_size_e'($urandom_range(0, 3));
    t.uop.imm = 32'($signed(12'($urandom())));
    s1 = pick_src(c);
    t.base = use_src(t, 1, s1, s1 != '1 && $urandom_range(0, 15) != 0, c, c + 1);
    t.slot = (c - 1) & 3;
    t.replay = ($urandom_range(0, 4) == 0);
    t.refill_at = c + 4 + $urandom_range(1, 12);
    t.lsu_cycle = c + 1;
    t.last = t.replay ? INF : c + 3;
    if ($urandom_range(0, 15) != 0) begin
      if (!set_dst(t, mem_data(t.base + sext32(t.uop.imm)), c + 3, c)) return 1'b0;
      load_rf[t.uop.pdst] = c;
    end
    return 1'b1;
  endfunction

  // P5: store or AMO.
  function automatic bit gen_store(ref tinsn_t t, input int c);
    preg_t s1;
    preg_t s2;
    bit amo;
    amo = ($urandom_range(0, 7) == 0);
    t.uop.fu = amo ? FU_AMO : FU_STORE;
    t.uop.op.mem = amo ? MEM_AMO_ADD : MEM_STORE;
    t.uop.src2_sel = SRC2_IMM;
    t.uop.imm = 32'($signed(12'($urandom())));
    s1 = pick_src(c);
    s2 = pick_src(c);
    t.base = use_src(t, 1, s1, s1 != '1 && $urandom_range(0, 15) != 0, c, c + 1);
    t.data = use_src(t, 2, s2, s2 != '1 && $urandom_range(0, 7) != 0, c, c + 1);
    t.lsu_cycle = c + 1;
    t.last = c + 1;
    return 1'b1;
  endfunction

  // P0: CSR access or SFENCE.VMA (issued only with no branch in flight: it is the oldest).
  function automatic bit gen_csr(ref tinsn_t t, input int c);
    preg_t s1;
    preg_t s2;
    t.kind = K_CSR;
    t.uop.fu = FU_CSR;
    t.mask = '0;
    t.uop.br_mask = '0;
    if ($urandom_range(0, 4) == 0) begin
      t.uop.op.csr = CSR_OP_SFENCE_VMA;
      s1 = pick_src(c);
      s2 = pick_src(c);
      t.base = use_src(t, 1, s1, s1 != '1 && $urandom_range(0, 2) != 0, c, c + 1);
      t.data = use_src(t, 2, s2, s2 != '1 && $urandom_range(0, 2) != 0, c, c + 1);
    end else begin
      t.uop.op.csr = csr_op_e'($urandom_range(0, 2));
      t.uop.src2_sel = SRC2_IMM;
      t.uop.imm = {20'b0, 12'($urandom())};
      t.uop.csr_imm = 1'($urandom_range(0, 1));
      if (t.uop.csr_imm) begin
        t.uop.rs1 = areg_t'($urandom_range(0, 31));
        t.base = {59'b0, t.uop.rs1};
      end else begin
        s1 = pick_src(c);
        t.base = use_src(t, 1, s1, s1 != '1 && $urandom_range(0, 3) != 0, c, c + 1);
      end
    end
    t.csr_rdata = {$urandom(), $urandom()};
    t.csr_illegal = ($urandom_range(0, 7) == 0);
    t.exc = t.csr_illegal;
    if (t.csr_illegal) n_csr_illegal++;
    t.cpl_src = SRC_ALU0;
    t.cpl_cycle = c + 3;
    t.last = c + 3;
    if (t.uop.op.csr != CSR_OP_SFENCE_VMA && $urandom_range(0, 7) != 0) begin
      xlen_t old;
      if (!set_dst(t, t.csr_rdata, c + 3, c)) return 1'b0;
      if (t.csr_illegal) begin
        // No write: the register keeps its value (the trap flushes its consumers).
        old = t.old_value;
        pval[t.uop.pdst] = old;
        t.value = old;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue of one RF cycle
  // ---------------------------------------------------------------------------
  int mode;            // 0 random, 1 ungrouped chain, 2 grouped chain, 3 idle
  preg_t chain_reg;
  int chain_next;
  int chain_log[$];

  task automatic drive_issue(int c);
    tinsn_t t;
    tinsn_t h;
    bit ok;
    bit new_block_p0;
    bit new_block_p1;
    bit new_block_p2;
    bit new_block_p5;
    issue_if.valid = '0;
    issue_if.uop = '0;
    issue_if.ld_spec = '0;
    issue_if.is_pair = '0;
    issue_if.fp_is_pair = '0;
    issue_if.tail = '0;
    issue_if.tail_link = '0;
    issue_if.ld_slot = 2'((c - 1) & 3);
    new_block_p0 = 1'b0;
    new_block_p1 = 1'b0;
    new_block_p2 = 1'b0;
    new_block_p5 = 1'b0;
    if (issue_off || mode == 3) begin
      block_p0 = 1'b0;
      block_p1 = 1'b0;
      block_p2 = 1'b0;
      block_p5 = 1'b0;
      return;
    end
    if (mode == 1 || mode == 2) begin
      // Dependent chain on lane 0: each instruction reads the previous result as soon as
      // its broadcast allows.
      if (c >= chain_next && !block_p0) begin
        t = new_insn(K_ALU, 0, c);
        t.uop.fu = FU_ALU;
        t.uop.op.alu = ALU_ADD;
        t.uop.src1_sel = SRC1_REG;
        t.uop.src2_sel = SRC2_IMM;
        t.uop.imm = 32'd3;
        void'(use_src(t, 1, chain_reg, 1'b1, c, c + 1));
        t.cpl_src = 0;
        t.cpl_cycle = c + 2;
        t.last = c + 2;
        ok = set_dst(t, pval[chain_reg] + 64'd3, c + 2, c);
        chain_log.push_back(c + 2);
        issue_if.valid[0] = 1'b1;
        issue_if.uop[0] = t.uop;
        issue_if.ld_spec[0] = t.spec;
        fl.push_back(t);
        n_issued++;
        chain_reg = t.uop.pdst;
        if (mode == 2) begin
          // The tail adds 5 to the head's value; the next pair reads the tail.
          h = t;
          t = new_insn(K_ALU, 0, c);
          t.is_tail = 1'b1;
          t.uop.fu = FU_ALU;
          t.uop.op.alu = ALU_ADD;
          t.uop.src1_sel = SRC1_REG;
          t.uop.src2_sel = SRC2_IMM;
          t.uop.imm = 32'd5;
          t.uop.prs1 = h.uop.pdst;
          t.uop.prs1_valid = 1'b1;
          t.uop.rs1 = h.uop.rd;
          t.cpl_src = 0;
          t.cpl_cycle = c + 3;
          t.last = c + 3;
          ok = set_dst(t, h.value + 64'd5, c + 2, c);
          t.rf = c + 1;
          chain_log.push_back(c + 3);
          issue_if.is_pair[0] = 1'b1;
          issue_if.tail[0] = t.uop;
          issue_if.tail_link[0] = '{src1: 1'b1, src2: 1'b0, src3: 1'b0};
          fl.push_back(t);
          n_issued++;
          chain_reg = t.uop.pdst;
          new_block_p0 = 1'b1;
        end
        chain_next = c + 2;
      end
      block_p0 = new_block_p0;
      block_p1 = 1'b0;
      block_p2 = 1'b0;
      block_p5 = 1'b0;
      return;
    end

    // Lanes 0 and 1
    for (int l = 0; l < 2; l++) begin
      bit blocked;
      blocked = (l == 0) ? block_p0 : block_p1;
      if (blocked || $urandom_range(0, 9) < 2) continue;
      if (l == 0 && current_mask() == '0 && $urandom_range(0, 40) == 0) begin
        t = new_insn(K_CSR, 0, c);
        if (!gen_csr(t, c)) continue;
        issue_if.valid[0] = 1'b1;
        issue_if.uop[0] = t.uop;
        issue_if.ld_spec[0] = t.spec;
        fl.push_back(t);
        n_issued++;
        new_block_p0 = 1'b1;
        continue;
      end
      t = new_insn(K_ALU, l, c);
      if ($urandom_range(0, 1) == 0) begin
        // Pair: head and tail
        int tail_kind;
        if (!gen_alu(t, c, c + 1, c + 2, 1'b1)) continue;
        h = t;
        tail_kind = 0;
        if (l == 0 && !block_p2 && $urandom_range(0, 2) == 0 && free_tag() >= 0) tail_kind = 1;
        if (l == 1 && !block_p5 && $urandom_range(0, 2) == 0) tail_kind = 2;
        t = new_insn(K_ALU, l, c);
        t.spec = h.spec;
        if (!gen_tail(t, h, l, c, tail_kind)) continue;
        h.spec |= t.spec;
        t.spec = h.spec;
        issue_if.valid[l] = 1'b1;
        issue_if.uop[l] = h.uop;
        issue_if.ld_spec[l] = h.spec;
        issue_if.is_pair[l] = 1'b1;
        issue_if.tail[l] = t.uop;
        issue_if.tail_link[l] = tail_links[l];
        fl.push_back(h);
        fl.push_back(t);
        n_issued += 2;
        n_pairs[tail_kind]++;
        if (l == 0) new_block_p0 = 1'b1;
        else new_block_p1 = 1'b1;
        if (tail_kind == 1) new_block_p2 = 1'b1;
        if (tail_kind == 2) new_block_p5 = 1'b1;
      end else begin
        if (!gen_alu(t, c, c + 1, c + 2, 1'b0)) continue;
        issue_if.valid[l] = 1'b1;
        issue_if.uop[l] = t.uop;
        issue_if.ld_spec[l] = t.spec;
        fl.push_back(t);
        n_issued++;
      end
    end
    // P2
    if (!block_p2 && $urandom_range(0, 9) < 4 && free_tag() >= 0) begin
      t = new_insn(K_BR, 2, c);
      if (gen_bru(t, c)) begin
        issue_if.valid[2] = 1'b1;
        issue_if.uop[2] = t.uop;
        issue_if.ld_spec[2] = t.spec;
        fl.push_back(t);
        n_issued++;
      end else begin
        tag_busy[t.uop.br_tag] = 1'b0;
      end
    end
    // P3
    if ($urandom_range(0, 9) < 6) begin
      bit divide;
      divide = ($urandom_range(0, 5) == 0) && !div_busy && last_div_rf < c - 2 &&
          issue_if.div_ready;
      t = new_insn(K_MUL, 3, c);
      if (gen_mdu(t, c, divide)) begin
        issue_if.valid[3] = 1'b1;
        issue_if.uop[3] = t.uop;
        issue_if.ld_spec[3] = t.spec;
        fl.push_back(t);
        n_issued++;
        if (divide) last_div_rf = c;
      end
    end
    // P4
    if ($urandom_range(0, 9) < 5) begin
      t = new_insn(K_LOAD, 4, c);
      if (gen_load(t, c)) begin
        issue_if.valid[4] = 1'b1;
        issue_if.uop[4] = t.uop;
        issue_if.ld_spec[4] = t.spec;
        fl.push_back(t);
        n_issued++;
      end
    end
    // P5
    if (!block_p5 && $urandom_range(0, 9) < 4) begin
      t = new_insn(K_STORE, 5, c);
      if (gen_store(t, c)) begin
        issue_if.valid[5] = 1'b1;
        issue_if.uop[5] = t.uop;
        issue_if.ld_spec[5] = t.spec;
        fl.push_back(t);
        n_issued++;
      end
    end
    block_p0 = new_block_p0;
    block_p1 = new_block_p1;
    block_p2 = new_block_p2;
    block_p5 = new_block_p5;
  endtask

  // ---------------------------------------------------------------------------
  // LSU and CSR unit outputs of a cycle
  // ---------------------------------------------------------------------------
  bit flush_now;

  function automatic bit killed_now(br_mask_t mask);
    return flush_now || (branch_if.kill.valid && mask[branch_if.kill.br_tag]);
  endfunction

  task automatic drive_lsu_csr(int c);
    wakeup_if.ld_resolve = '0;
    lsu_if.ld_wb = '0;
    csr_if.resp_valid = 1'b0;
    csr_if.resp_rdata = 'x;
    csr_if.resp_illegal = 1'b0;
    foreach (fl[i]) begin
      if (!fl[i].alive) continue;
      // Load result in S+4 (RF + 3); its resolution from the LSU's register in S+5
      // (RF + 4); no answer for a load removed in that cycle
      if (fl[i].kind == K_LOAD && fl[i].rf + 3 == c && !killed_now(fl[i].mask)) begin
        if (!fl[i].replay && fl[i].wr) begin
          lsu_if.ld_wb.valid = 1'b1;
          lsu_if.ld_wb.pdst = fl[i].uop.pdst;
          lsu_if.ld_wb.data = fl[i].value;
        end
      end
      if (fl[i].kind == K_LOAD && fl[i].rf + 4 == c && !killed_now(fl[i].mask)) begin
        wakeup_if.ld_resolve.valid = 1'b1;
        wakeup_if.ld_resolve.slot = 2'(fl[i].slot);
        wakeup_if.ld_resolve.replay = fl[i].replay;
        wakeup_if.ld_resolve.cause = fl[i].replay ?
            replay_cause_e'($urandom_range(1, 4)) : REPLAY_NONE;
      end
      if (fl[i].kind == K_CSR && fl[i].rf + 2 == c) begin
        csr_if.resp_valid = 1'b1;
        csr_if.resp_rdata = fl[i].csr_rdata;
        csr_if.resp_illegal = fl[i].csr_illegal;
      end
    end
    // A replayed load's late write in a cycle without a hit
    if (!lsu_if.ld_wb.valid) begin
      foreach (fl[i]) begin
        if (fl[i].alive && fl[i].kind == K_LOAD && fl[i].replay && fl[i].refill_at <= c &&
            !killed_now(
                fl[i].mask
            )) begin
          if (fl[i].wr) begin
            lsu_if.ld_wb.valid = 1'b1;
            lsu_if.ld_wb.pdst = fl[i].uop.pdst;
            lsu_if.ld_wb.data = fl[i].value;
            pready[fl[i].uop.pdst] = c;
          end
          fl[i].last = c;
          fl[i].replay = 1'b0;  // written
          fl[i].refill_at = INF;
          n_refill++;
          break;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle's outputs
  // ---------------------------------------------------------------------------
  bit m3_busy_model;

  function automatic bit live_at(tinsn_t t, int c);
    return t.alive && !killed_now(t.mask);
  endfunction

  task automatic check_complete(int src, complete_t got, int c);
    bit found;
    found = 1'b0;
    foreach (fl[i]) begin
      if (fl[i].cpl_src == src && fl[i].cpl_cycle == c && live_at(fl[i], c)) begin
        found = 1'b1;
        if (!got.valid || got.rob_idx !== fl[i].uop.rob_idx || got.exc_valid !== fl[i].exc ||
            (fl[i].exc && got.exc_code !== EXC_ILLEGAL_INSN)) begin
          fail($sformatf(
               "completion %0d: got v%0d rob %0d exc %0d, expected rob %0d exc %0d",
               src,
               got.valid,
               got.rob_idx,
               got.exc_valid,
               fl[i].uop.rob_idx,
               fl[i].exc
               ));
        end
        n_cpl++;
      end
    end
    if (!found && got.valid) fail($sformatf("unexpected completion %0d rob %0d", src, got.rob_idx));
  endtask

  task automatic check_outputs(int c);
    bit exp_res[2];
    bit exp_ld;
    bit exp_st;
    bit exp_csr;
    exp_res = '{default: 0};
    exp_ld = 1'b0;
    exp_st = 1'b0;
    exp_csr = 1'b0;
    check_complete(SRC_ALU0, complete_if.alu0, c);
    check_complete(SRC_ALU1, complete_if.alu1, c);
    check_complete(SRC_BRU, complete_if.bru, c);
    check_complete(SRC_MDU, complete_if.mdu, c);
    foreach (fl[i]) begin
      if (!live_at(fl[i], c)) continue;
      if (fl[i].res_cycle == c) begin
        br_resolve_t r;
        r = branch_if.resolve[fl[i].res_idx];
        exp_res[fl[i].res_idx] = 1'b1;
        if (!r.valid || r.br_tag !== fl[i].uop.br_tag || r.rob_idx !== fl[i].uop.rob_idx ||
            r.ftq_idx !== fl[i].uop.ftq_idx || r.ftq_offset !== fl[i].uop.ftq_offset ||
            r.is_rvc !== fl[i].uop.is_rvc || r.cfi_type !== fl[i].br.cfi ||
            r.taken !== fl[i].br.taken || r.target !== fl[i].br.target ||
            r.mispredict !== fl[i].br.mispredict) begin
          fail($sformatf(
               "resolve[%0d] %s: got v%0d t%0d %h m%0d %s, expected t%0d %h m%0d %s",
               fl[i].res_idx,
               fl[i].uop.op.br.name(),
               r.valid,
               r.taken,
               r.target,
               r.mispredict,
               r.cfi_type.name(),
               fl[i].br.taken,
               fl[i].br.target,
               fl[i].br.mispredict,
               fl[i].br.cfi.name()
               ));
        end
      end
      if (fl[i].kind == K_LOAD && fl[i].lsu_cycle == c) begin
        exp_ld = 1'b1;
        if (!lsu_if.ld_valid || lsu_if.ld_base !== fl[i].base ||
            lsu_if.ld_uop.rob_idx !== fl[i].uop.rob_idx || lsu_if.ld_uop.imm !== fl[i].uop.imm ||
            lsu_if.ld_uop.pdst !== fl[i].uop.pdst || lsu_if.ld_slot !== 2'(fl[i].slot) ||
            lsu_if.ld_uop.br_mask !== fl[i].mask) begin
          fail($sformatf(
               "load: got v%0d base %h slot %0d rob %0d, expected base %h slot %0d rob %0d",
               lsu_if.ld_valid,
               lsu_if.ld_base,
               lsu_if.ld_slot,
               lsu_if.ld_uop.rob_idx,
               fl[i].base,
               fl[i].slot,
               fl[i].uop.rob_idx
               ));
        end
      end
      if (fl[i].kind == K_STORE && fl[i].lsu_cycle == c) begin
        exp_st = 1'b1;
        if (!lsu_if.st_valid || lsu_if.st_base !== fl[i].base ||
            lsu_if.st_data !== fl[i].data || lsu_if.st_addr_computed !== fl[i].computed ||
            !lsu_if.st_data_valid || lsu_if.st_uop.rob_idx !== fl[i].uop.rob_idx ||
            lsu_if.st_uop.fu !== fl[i].uop.fu) begin
          fail($sformatf(
               "store: got v%0d base %h data %h comp %0d rob %0d, %s %h %h %0d rob %0d",
               lsu_if.st_valid,
               lsu_if.st_base,
               lsu_if.st_data,
               lsu_if.st_addr_computed,
               lsu_if.st_uop.rob_idx,
               "expected",
               fl[i].base,
               fl[i].data,
               fl[i].computed,
               fl[i].uop.rob_idx
               ));
        end
      end
      if (fl[i].kind == K_CSR && fl[i].rf + 1 == c) begin
        bit write;
        exp_csr = 1'b1;
        case (fl[i].uop.op.csr)
          CSR_OP_RW: write = 1'b1;
          CSR_OP_RS, CSR_OP_RC: write = (fl[i].uop.rs1 != 0);
          default: write = 1'b0;
        endcase
        if (!csr_if.req_valid || csr_if.req_op !== fl[i].uop.op.csr ||
            csr_if.req_wdata !== fl[i].base || csr_if.req_write !== write ||
            (fl[i].uop.op.csr != CSR_OP_SFENCE_VMA && csr_if.req_addr !== fl[i].uop.imm[11:0]) ||
            (fl[i].uop.op.csr == CSR_OP_SFENCE_VMA &&
             (csr_if.sfence_asid !== fl[i].data ||
              csr_if.sfence_vaddr_valid !== (fl[i].uop.rs1 != 0) ||
              csr_if.sfence_asid_valid !== (fl[i].uop.rs2 != 0)))) begin
          fail($sformatf(
               "CSR request: got v%0d op %0d wdata %h write %0d, expected %0d %h %0d",
               csr_if.req_valid,
               csr_if.req_op,
               csr_if.req_wdata,
               csr_if.req_write,
               fl[i].uop.op.csr,
               fl[i].base,
               write
               ));
        end
      end
    end
    for (int k = 0; k < 2; k++) begin
      if (!exp_res[k] && branch_if.resolve[k].valid) fail($sformatf("unexpected resolve[%0d]", k));
    end
    if (!exp_ld && lsu_if.ld_valid) fail("unexpected load request");
    if (!exp_st && lsu_if.st_valid) fail("unexpected store request");
    if (!exp_csr && csr_if.req_valid) begin
      fail("unexpected CSR request");
      foreach (fl[i]) begin
        if (fl[i].kind == K_CSR) begin
          $display("  CSR id %0d rf %0d alive %0d mask %h spec %h", fl[i].id, fl[i].rf,
                   fl[i].alive, fl[i].mask, fl[i].spec);
        end
      end
    end
    // Kill of this cycle
    if (branch_if.kill.valid !== kill_expected) begin
      fail($sformatf("kill valid %0d expected %0d", branch_if.kill.valid, kill_expected));
    end else if (kill_expected) begin
      if (branch_if.kill.br_tag !== kill_expected_rec.br_tag ||
          branch_if.kill.rob_idx !== kill_expected_rec.rob_idx ||
          branch_if.kill_resolve.target !== kill_expected_rec.target ||
          branch_if.kill_resolve.taken !== kill_expected_rec.taken ||
          !branch_if.kill_resolve.mispredict || !branch_if.kill_resolve.valid) begin
        fail("kill record differs from the mispredicted resolution");
      end
    end
    // Performance events of the previous cycle's resolutions and this cycle's kill
    if (perf_if.execute.br_resolved !== res_seen) fail("perf br_resolved");
    if (perf_if.execute.br_mispredict !== kill_expected) fail("perf br_mispredict");
    // Divider
    check_divider(c);
  endtask

  // Divider model: accept in EX, FIN from e + 2 + n, result in the first free cycle.
  task automatic check_divider(int c);
    bit exp_wake;
    if (issue_if.div_ready !== !div_busy) begin
      fail($sformatf("div_ready %0d, divider model busy %0d", issue_if.div_ready, div_busy));
    end
    m3_busy_model = 1'b0;
    foreach (fl[i]) begin
      if (fl[i].alive && fl[i].kind == K_MUL && fl[i].rf + 3 == c) m3_busy_model = 1'b1;
    end
    exp_wake = 1'b0;
    if (div_busy) begin
      foreach (fl[i]) begin
        if (fl[i].id == div_insn_id && fl[i].alive && !killed_now(
                fl[i].mask
            ) && c >= div_first_fin && !m3_busy_model) begin
          exp_wake = fl[i].wr;
          if (fl[i].wr && (!wakeup_if.div_wakeup.valid ||
              wakeup_if.div_wakeup.tag !== fl[i].uop.pdst || wakeup_if.div_wakeup.ld_spec !== '0)) begin
            fail($sformatf(
                 "div_wakeup: got v%0d tag %0d, expected tag %0d",
                 wakeup_if.div_wakeup.valid,
                 wakeup_if.div_wakeup.tag,
                 fl[i].uop.pdst
                 ));
          end
        end
      end
    end
    if (!exp_wake && wakeup_if.div_wakeup.valid) fail("unexpected div_wakeup");
  endtask

  // Trace read ports: registers whose value is in the register file.
  preg_t just_written[$];  // registers written in the previous cycle

  task automatic drive_prf(int c);
    prf_if.rd_fp = '0;
    for (int i = 0; i < W; i++) begin
      preg_t p;
      p = '0;
      // First the registers written in the previous cycle, then random settled ones.
      if (just_written.size() > 0) begin
        p = just_written.pop_front();
        if (!pending[p] && settled_at[p] <= c) begin
          prf_if.rd_preg[i] = p;
          continue;
        end
      end
      for (int t = 0; t < 20; t++) begin
        p = preg_t'($urandom_range(0, NREG - 1));
        if (!pending[p] && settled_at[p] <= c) break;
      end
      prf_if.rd_preg[i] = p;
    end
  endtask

  task automatic check_prf(int c);
    for (int i = 0; i < W; i++) begin
      preg_t p;
      p = prf_if.rd_preg[i];
      if (!pending[p] && settled_at[p] <= c) begin
        n_prf_checks++;
        if (prf_if.rd_data[i] !== pval[p]) begin
          fail($sformatf("register %0d holds %h, expected %h", p, prf_if.rd_data[i], pval[p]));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model update at the end of a cycle
  // ---------------------------------------------------------------------------
  function automatic void remove(int i);
    fl[i].alive = 1'b0;
    if (fl[i].wr) begin
      pval[fl[i].uop.pdst] = fl[i].old_value;
      pending[fl[i].uop.pdst] = 1'b0;
      pready[fl[i].uop.pdst] = 0;
      load_rf[fl[i].uop.pdst] = -100;
    end
    if (fl[i].owns_tag) begin
      tag_busy[fl[i].uop.br_tag] = 1'b0;
      fl[i].owns_tag = 1'b0;
    end
    if (fl[i].kind == K_DIV && div_busy && div_insn_id == int'(fl[i].id)) begin
      div_busy = 1'b0;
      n_div_aborted++;
    end
  endfunction

  // Load resolution of this cycle: squash of RF- and EX-stage instructions before the
  // outputs are checked (a squashed EX instruction sends nothing), replays
  task automatic apply_replay(int c);
    ld_spec_t replayed;
    // A pair's tail is in the waiting station with its head in RF, or in RF with its head
    // in EX
    replayed = (wakeup_if.ld_resolve.valid && wakeup_if.ld_resolve.replay) ?
        (ld_spec_t'(1) << wakeup_if.ld_resolve.slot) : '0;
    foreach (fl[i]) begin
      if (!fl[i].alive) continue;
      if ((fl[i].rf == c || fl[i].rf == c - 1 || (fl[i].is_tail && fl[i].rf == c + 1)) &&
          (fl[i].spec & replayed) != '0) begin
        remove(i);
        n_squashed++;
      end else if (fl[i].kind == K_LOAD && fl[i].rf + 4 == c && fl[i].replay && fl[i].wr) begin
        pready[fl[i].uop.pdst] = INF;
      end
    end
  endtask

  task automatic update_model(int c);
    br_mask_t cleared;
    bit mis;
    br_resolve_t mis_rec;
    int done_wr[$];
    // Kill and flush of this cycle
    foreach (fl[i]) begin
      if (fl[i].alive && fl[i].last >= c && killed_now(fl[i].mask)) begin
        remove(i);
        n_killed++;
      end
    end
    if (flush_now) begin
      for (int t = 0; t < NTAG; t++) tag_busy[t] = 1'b0;
      foreach (fl[i]) fl[i].owns_tag = 1'b0;
      div_busy = 1'b0;
    end
    if (kill_expected) begin
      foreach (fl[i]) begin
        if (fl[i].owns_tag && fl[i].uop.br_tag == kill_expected_rec.br_tag) begin
          fl[i].owns_tag = 1'b0;
        end
      end
      tag_busy[kill_expected_rec.br_tag] = 1'b0;
    end
    // Resolutions of this cycle
    cleared = '0;
    mis = 1'b0;
    res_seen = 1'b0;
    foreach (fl[i]) begin
      if (fl[i].alive && fl[i].res_cycle == c) begin
        res_seen = 1'b1;
        if (fl[i].br.mispredict) begin
          mis = 1'b1;
          mis_rec = branch_if.resolve[fl[i].res_idx];
          n_mispredict++;
        end else begin
          cleared[fl[i].uop.br_tag] = 1'b1;
          tag_busy[fl[i].uop.br_tag] = 1'b0;
          fl[i].owns_tag = 1'b0;
        end
      end
    end
    kill_expected = mis && !flush_now;
    kill_expected_rec = mis_rec;
    foreach (fl[i]) fl[i].mask &= ~cleared;
    // Divider: accept in EX, finish or wait in FIN
    foreach (fl[i]) begin
      if (!fl[i].alive || fl[i].kind != K_DIV) continue;
      if (fl[i].rf + 1 == c && !div_busy) begin
        div_busy = 1'b1;
        div_insn_id = int'(fl[i].id);
        div_first_fin = c + 2 + fl[i].div_iters;
        n_div++;
      end else if (div_busy && div_insn_id == int'(fl[i].id) && c >= div_first_fin &&
                   !m3_busy_model) begin
        fl[i].cpl_cycle = c + 1;
        fl[i].last = c + 1;
        if (fl[i].wr) pready[fl[i].uop.pdst] = c + 2;
        div_busy = 1'b0;
      end
    end
    // Register writes of this cycle (WB); the value is in the register file from c + 1
    foreach (fl[i]) begin
      if (!fl[i].alive || !fl[i].wr) continue;
      if ((fl[i].kind != K_LOAD && fl[i].cpl_cycle == c) ||
          (fl[i].kind == K_LOAD && fl[i].last == c - 1 && !fl[i].replay)) begin
        pending[fl[i].uop.pdst] = 1'b0;
        settled_at[fl[i].uop.pdst] = c + 1;
        just_written.push_back(fl[i].uop.pdst);
      end
    end
    // Stores, loads and branches without a register write are done after their last cycle
    for (int i = fl.size() - 1; i >= 0; i--) begin
      if (!fl[i].alive || (fl[i].last != INF && fl[i].last < c - 1)) begin
        fl.delete(i);
      end
    end
    while (just_written.size() > 8) void'(just_written.pop_front());
    issue_off = flush_now;
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  task automatic run_cycles(int n, int m);
    mode = m;
    for (int k = 0; k < n; k++) begin
      @(posedge clk);
      #1;
      cyc++;
      if (cyc > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog after %0d cycles", cyc);
        $fatal(1);
      end
      flush_now = (mode == 0) && ($urandom_range(0, 599) == 0);
      if (flush_now) n_flush++;
      flush_if.valid = flush_now;
      drive_lsu_csr(cyc);
      drive_issue(cyc);
      drive_prf(cyc);
      commit_if.head = '0;
      #1;
      apply_replay(cyc);
      check_outputs(cyc);
      check_prf(cyc);
      update_model(cyc);
    end
  endtask

  // Every register gets a known value: LUI-like ALU singles on both lanes.
  task automatic init_registers();
    int r;
    r = 0;
    while (r < NREG) begin
      @(posedge clk);
      #1;
      cyc++;
      flush_now = 1'b0;
      flush_if.valid = 1'b0;
      drive_lsu_csr(cyc);
      issue_if.valid = '0;
      issue_if.is_pair = '0;
      issue_if.fp_is_pair = '0;
      issue_if.ld_spec = '0;
      for (int l = 0; l < 2 && r < NREG; l++) begin
        tinsn_t t;
        t = new_insn(K_ALU, l, cyc);
        t.uop.fu = FU_ALU;
        t.uop.op.alu = ALU_ADD;
        t.uop.src1_sel = SRC1_ZERO;
        t.uop.src2_sel = SRC2_IMM;
        t.uop.imm = $urandom();
        t.uop.pdst = preg_t'(r);
        t.uop.pdst_valid = 1'b1;
        t.wr = 1'b1;
        t.value = sext32(t.uop.imm);
        t.old_value = '0;
        t.cpl_src = l;
        t.cpl_cycle = cyc + 2;
        t.last = cyc + 2;
        pval[r] = t.value;
        pending[r] = 1'b1;
        pready[r] = cyc + 2;
        issue_if.valid[l] = 1'b1;
        issue_if.uop[l] = t.uop;
        fl.push_back(t);
        r++;
      end
      drive_prf(cyc);
      #1;
      check_outputs(cyc);
      update_model(cyc);
    end
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    next_id = 0;
    rob_next = 0;
    ftq_ptr = 0;
    for (int i = 0; i < FTQ_N; i++) begin
      ftq_block[i] = '0;
      ftq_next[i] = '0;
    end
    for (int r = 0; r < NREG; r++) begin
      pval[r] = '0;
      pready[r] = INF;
      pending[r] = 1'b1;
      settled_at[r] = INF;
      last_read[r] = -1;
      load_rf[r] = -100;
    end
    for (int t = 0; t < NTAG; t++) tag_busy[t] = 1'b0;
    block_p0 = 1'b0;
    block_p1 = 1'b0;
    block_p2 = 1'b0;
    block_p5 = 1'b0;
    last_div_rf = -10;
    issue_off = 1'b0;
    kill_expected = 1'b0;
    div_busy = 1'b0;
    res_seen = 1'b0;
    n_pairs = '{default: 0};
    issue_if.valid = '0;
    issue_if.is_pair = '0;
    issue_if.fp_is_pair = '0;
    flush_if.valid = 1'b0;
    flush_now = 1'b0;
    wakeup_if.ld_resolve = '0;
    lsu_if.ld_wb = '0;
    csr_if.resp_valid = 1'b0;
    commit_if.head = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    init_registers();
    run_cycles(6, 3);
    // Ungrouped chain: one instruction every 2 cycles
    chain_reg = preg_t'(3);
    chain_next = 0;
    chain_log.delete();
    run_cycles(24, 1);
    run_cycles(6, 3);
    check_chain(2, "ungrouped");
    // Grouped chain: a pair every 2 cycles, one instruction a cycle
    chain_log.delete();
    run_cycles(24, 2);
    run_cycles(6, 3);
    check_chain(1, "grouped");
    // Random traffic
    run_cycles(RANDOM_CYCLES, 0);
    run_cycles(200, 3);
    final_check();
    $display("issued %0d; pairs with ALU/branch/store tails %0d/%0d/%0d; completions %0d",
             n_issued, n_pairs[0], n_pairs[1], n_pairs[2], n_cpl);
    $display("mispredicts %0d, killed %0d, squashed %0d, flushes %0d, late load writes %0d",
             n_mispredict, n_killed, n_squashed, n_flush, n_refill);
    $display("divides %0d (aborted %0d), illegal CSR %0d, earliest-cycle reads %0d", n_div,
             n_div_aborted, n_csr_illegal, n_bypass_ex);
    $display("register reads through the trace ports %0d", n_prf_checks);
    if (n_pairs[0] == 0 || n_pairs[1] == 0 || n_pairs[2] == 0 || n_mispredict == 0 ||
        n_squashed == 0 || n_flush == 0 || n_refill == 0 || n_div == 0 || n_div_aborted == 0) begin
      fail("an event class was not exercised");
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

  // The completion cycles of a chain are `step` apart (the instruction interval).
  task automatic check_chain(int step, string name);
    for (int i = 1; i < chain_log.size(); i++) begin
      if (chain_log[i] - chain_log[i-1] != step) begin
        fail($sformatf("%s chain: completions in %0d and %0d", name, chain_log[i-1], chain_log[i]));
      end
    end
    $display("%s chain: %0d instructions, one every %0d cycles", name, chain_log.size(), step);
    if (chain_log.size() < 10) fail($sformatf("%s chain too short", name));
  endtask

  // Every register whose value is settled is read back through the trace ports.
  task automatic final_check();
    int r;
    r = 0;
    while (r < NREG) begin
      @(posedge clk);
      #1;
      cyc++;
      prf_if.rd_fp = '0;
      for (int i = 0; i < W; i++) begin
        prf_if.rd_preg[i] = preg_t'((r + i) % NREG);
      end
      #1;
      check_prf(cyc);
      r += W;
    end
  endtask

endmodule
