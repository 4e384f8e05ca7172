// tb_lsu_harness: LSU bench for one configuration.
//
// Plays dispatch (random groups of loads, stores, LR/SC/AMOs, branches, fences and other
// instructions with LQ/SQ indices from the published tails; word and doubleword loads and
// stores are FLW, FLD, FSW, FSD at random, drawn from a random stream of their own), the
// scheduler and execute (loads and stores issued out of order with random delays; store
// tails with computed addresses; LR/SC/AMOs at the ROB head; load-hit speculation on or
// off), the ROB (completion tracking, in-order commit with random stalls, traps, FENCE on
// sq_empty, random flushes, a refetch flush at a load with an ordering-violation record),
// the branch unit (random correct resolutions and mispredict kills) and a reset under
// traffic, around one wh_lsu with the MMU and D-cache stand-ins. Each memory instruction
// has a static identity from a small pool as its FTQ index (store-set training); the
// store-set enable is toggled at random flushes.
// Checks, against a program-order model written from the LSU chapter: every committed
// load's and head access's value (FLW NaN-boxed; a stale value without an ordering-violation
// record fails here), the register class of ld_wb and lsu_wakeup, exceptions (code, tval),
// drained stores in commit order, ld_resolve at S+5 of every speculative load, ld_wb once
// per issued instruction, lsu_wakeup after every non-speculative write, completions only
// for live instructions, records only for loads with a value, the published tails and the
// final memory image. A minimum count of each interesting case is required.
module tb_lsu_harness #(
  parameter int unsigned CONFIG = 0,
  parameter int unsigned SEED = 1,
  parameter int unsigned N_COMMIT = 4000
) (
  input  logic clk,
  output logic done
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_lsu_pkg::*;
  import tb_lsu_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int W = CFG.decode_width;
  localparam int NLQ = CFG.lq_entries;
  localparam int NSQ = CFG.sq_entries;
  localparam int NROB = CFG.rob_entries;
  localparam int NBR = CFG.br_checkpoints;
  localparam int STALL_LIMIT = 20000;
  // Share of the LRs followed by a constrained sequence ending in an SC of the same address
  localparam int LR_PAIR_PCT = 60;

  logic rst_n;

  wh_lsq_alloc_if #(.WIDTH(W)) alloc_if ();
  wh_lsu_issue_if issue_if ();
  wh_tlb_if dtlb_if ();
  wh_dcache_ld_if dc_ld_if ();
  wh_dcache_st_if dc_st_if ();
  wh_dcache_head_if dc_hd_if ();
  wh_wakeup_if wakeup_if ();
  wh_complete_if complete_if ();
  wh_commit_if #(.WIDTH(W)) commit_if ();
  wh_branch_if branch_if ();
  wh_flush_if flush_if ();
  wh_csr_status_if csr_if ();
  wh_perf_if perf_if ();

  wh_lsu #(
      .CFG(CFG)
  ) u_lsu (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_i      (alloc_if),
      .issue_i      (issue_if),
      .dtlb_o       (dtlb_if),
      .dcache_ld_o  (dc_ld_if),
      .dcache_st_o  (dc_st_if),
      .dcache_head_o(dc_hd_if),
      .wakeup_o     (wakeup_if),
      .complete_o   (complete_if),
      .commit_i     (commit_if),
      .branch_i     (branch_if),
      .flush_i      (flush_if),
      .csr_status_i (csr_if),
      .perf_o       (perf_if)
  );

  tb_lsu_mmu #(
      .SEED(SEED)
  ) u_mmu (
      .clk  (clk),
      .rst_n(rst_n),
      .dtlb (dtlb_if)
  );

  tb_lsu_dcache #(
      .SEED (SEED),
      .NMSHR(CFG.dcache_mshrs)
  ) u_dc (
      .clk  (clk),
      .rst_n(rst_n),
      .ld   (dc_ld_if),
      .st   (dc_st_if),
      .hd   (dc_hd_if)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int seq;
    kind_e kind;
    mem_op_e op;
    mem_size_e size;
    bit uns;
    longint unsigned va;
    logic [31:0] imm;
    longint unsigned data;
    bit pdst_valid;
    bit fp;           // FLW, FLD (FP destination) or FSW, FSD (FP data)
    int lq_idx;
    int sq_idx;
    br_mask_t mask;
    int br_tag;
    int disp_cycle;
    bit issued;
    bit spec;
    int slot;
    int resolve_at;
    bit done;
    bit exc;
    exc_code_e code;
    longint unsigned tval;
    bit io_seen;
    int wb_count;
    longint unsigned wb_value;
    int br_resolve_at;
    bit br_mispredict;
    int head_since;
    bit ov;           // ordering-violation record received: flush from here at commit
    int pc_id;        // static instruction of a small pool (PC = 4 x pc_id for the LSU)
  } insn_t;

  typedef struct {
    longint unsigned pa;
    longint unsigned data;
    byte unsigned mask;
  } drain_t;

  insn_t rob[NROB];
  int head_cnt;
  int tail_cnt;
  int seq;
  int cycle;
  int unsigned rng;
  int unsigned rng_fp;  // FP choice: a stream of its own, so the rest of the stream is kept
  tb_lsu_mem arch;
  bit res_valid;
  longint unsigned res_line;
  longint unsigned last_lr_va;
  // Constrained LR/SC sequence: the retired LR's address and size, and the instructions
  // still to generate before its SC (-1: none)
  longint unsigned pair_va;
  mem_size_e pair_size;
  int lr_pair_left;
  drain_t exp_drain[$];
  bit br_busy[NBR];
  br_mask_t live_mask;
  int lq_head_m;
  int lq_tail_m;
  int sq_commit_m;
  int sq_tail_m;
  int lq_tail_exp;
  int sq_tail_exp;
  int alloc_ld_prev;
  bit st_commit_prev;  // a store was committed in the previous cycle
  int alloc_st_prev;
  int event_countdown;
  flush_kind_e event_kind;
  bit kill_next;
  int kill_tag_next;
  int kill_rob_next;
  bit late_next;
  longint unsigned late_data_next;
  bit load_spec_en;
  bit store_set_en;
  bit stop_dispatch;
  int committed_mem;
  int committed_all;
  int last_commit_cycle;
  int reset_count;
  bit reset_done_once;
  bit finished;

  // Coverage of the cases the bench must reach
  int n_fwd;
  int n_fwd_fail;
  int n_staddr;
  int n_ov;
  int n_ov_flush;
  int n_refill_wait;
  int n_mshr_wait;
  int n_walk_wait;
  int n_io_head;
  int n_bump;
  int n_kill;
  int n_flush;
  int n_trap;
  int n_amo;
  int n_sc_ok;
  int n_sc_fail;
  int n_io_ld;
  int n_io_st;
  int n_misaligned;
  int n_late;
  int n_computed;
  int n_spec_hit;
  int n_spec_replay;
  int n_ld_commit;
  int n_st_commit;
  int n_drain;
  int n_fp_ld;
  int n_fp_st;
  int n_fp_io_ld;
  int n_flw_fwd_int;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit pct(int p);
    return int'(rnd() % 100) < p;
  endfunction

  function automatic bit pct_fp(int p);
    rng_fp ^= rng_fp << 13;
    rng_fp ^= rng_fp >> 17;
    rng_fp ^= rng_fp << 5;
    return int'(rng_fp % 100) < p;
  endfunction

  // FLW writes the word NaN-boxed (bits 63:32 all ones), whatever the sign of the word
  function automatic longint unsigned load_value(longint unsigned dw, longint unsigned pa,
                                                 mem_size_e s, bit uns, bit fp);
    longint unsigned v;
    v = extract(dw, pa, s, uns);
    if (fp && s == MEM_SIZE_W) v = {32'hFFFF_FFFF, v[31:0]};
    return v;
  endfunction

  task automatic fail(string msg);
    $display("TEST FAILED: config %0d seed %0d cycle %0d: %s", CONFIG, SEED, cycle, msg);
    $fatal(1);
  endtask

  function automatic int rob_count();
    return tail_cnt - head_cnt;
  endfunction

  function automatic int ridx(int cnt);
    return cnt % NROB;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected exception of a memory instruction at the ROB head (program-order model)
  // ---------------------------------------------------------------------------
  function automatic bit exp_exception(insn_t i, output exc_code_e code);
    xlate_t x;
    bit is_lr;
    bit sc_ok;
    x = translate(i.va);
    is_lr = (i.kind == K_AMO) && (i.op == MEM_LR);
    code = EXC_LOAD_ACCESS;
    if (misaligned(i.va, i.size)) begin
      code = (i.kind == K_LOAD || is_lr) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      return 1;
    end
    if (x.fault) begin
      code = (i.kind == K_LOAD || is_lr) ? EXC_LOAD_PAGE_FAULT : EXC_STORE_PAGE_FAULT;
      return 1;
    end
    case (i.kind)
      K_LOAD: begin
        code = EXC_LOAD_ACCESS;
        return is_err_pa(x.pa);
      end
      K_STORE: begin
        code = EXC_STORE_ACCESS;
        return is_err_pa(x.pa);
      end
      default: begin
        code = is_lr ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
        if (x.io) return 1;
        if (i.op == MEM_SC) begin
          sc_ok = res_valid && (res_line == (x.pa >> 6));
          return sc_ok && is_err_pa(x.pa);
        end
        return is_err_pa(x.pa);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction generation
  // ---------------------------------------------------------------------------
  function automatic longint unsigned gen_va(kind_e k, mem_size_e s, bit amo);
    int page;
    int r;
    longint unsigned off;
    r = int'(rnd() % 100);
    if (amo) begin
      page = (r < 30) ? 0 : (r < 55) ? 1 : (r < 80) ? 2 : (r < 86) ? PAGE_IO : (r < 92) ?
          PAGE_FAULT : PAGE_ERR;
    end else if (k == K_LOAD) begin
      page = (r < 30) ? 0 : (r < 50) ? 1 : (r < 70) ? 2 : (r < 80) ? PAGE_IO : (r < 84) ?
          PAGE_FAULT : (r < 90) ? PAGE_ERR : (r < 93) ? PAGE_IO_ERR : 0;
    end else begin
      page = (r < 35) ? 0 : (r < 60) ? 1 : (r < 85) ? 2 : (r < 93) ? PAGE_IO : (r < 96) ?
          PAGE_FAULT : (r < 97) ? PAGE_IO_ERR : 0;
    end
    // A few doublewords so that accesses overlap, sometimes anywhere in the page
    if (pct(92)) off = longint'(int'(rnd() % 4) * 8);
    else off = longint'(int'(rnd() % 512) * 8);
    off += longint'(unsigned'((int'(rnd() % 8) / size_bytes(s)) * size_bytes(s)));
    if (pct(3)) off = (off & ~64'h7) + longint'(unsigned'(rnd() % 8));  // may be misaligned
    return VA_BASE + longint'(page) * 4096 + off;
  endfunction

  function automatic insn_t blank_insn();
    insn_t i;
    i.valid = 0;
    i.seq = 0;
    i.kind = K_NOP;
    i.op = MEM_LOAD;
    i.size = MEM_SIZE_B;
    i.uns = 0;
    i.va = 0;
    i.imm = '0;
    i.data = 0;
    i.pdst_valid = 0;
    i.fp = 0;
    i.lq_idx = 0;
    i.sq_idx = 0;
    i.mask = '0;
    i.br_tag = -1;
    i.disp_cycle = 0;
    i.issued = 0;
    i.spec = 0;
    i.slot = 0;
    i.resolve_at = -1;
    i.done = 0;
    i.exc = 0;
    i.code = EXC_LOAD_ACCESS;
    i.tval = 0;
    i.io_seen = 0;
    i.wb_count = 0;
    i.wb_value = 0;
    i.br_resolve_at = 0;
    i.br_mispredict = 0;
    i.head_since = 0;
    i.ov = 0;
    i.pc_id = 0;
    return i;
  endfunction

  function automatic insn_t gen_insn();
    insn_t i;
    int r;
    bit fp_pick;
    i = blank_insn();
    i.valid = 1;
    i.seq = seq++;
    i.size = mem_size_e'(rnd() % 4);
    i.uns = pct(40);
    i.imm = 32'(int'(rnd() % 64) - 32);
    i.data = {rnd(), rnd()};
    i.pdst_valid = pct(92);
    i.br_tag = -1;
    // A constrained LR/SC sequence: after an LR has retired (and its refetch flush), a few
    // instructions that cannot trap, then an SC of the LR's address and size; the SC
    // succeeds unless a trap or a debug entry comes in between
    if (lr_pair_left > 0) begin
      lr_pair_left--;
      i.kind = K_NOP;
      return i;
    end
    if (lr_pair_left == 0) begin
      lr_pair_left = -1;
      i.kind = K_AMO;
      i.op = MEM_SC;
      i.size = pair_size;
      i.uns = 0;
      i.pc_id = int'(rnd() % 8);
      i.va = pair_va;
      return i;
    end
    r = int'(rnd() % 100);
    if (r < 38) begin
      i.kind = K_LOAD;
      i.op = MEM_LOAD;
    end else if (r < 68) begin
      i.kind = K_STORE;
      i.op = MEM_STORE;
    end else if (r < 72) begin
      i.kind = K_AMO;
      i.size = pct(50) ? MEM_SIZE_W : MEM_SIZE_D;
      i.uns = 0;
      r = int'(rnd() % 10);
      i.op = (r < 3) ? MEM_LR : (r < 6) ? MEM_SC : mem_op_e'(int'(MEM_AMO_SWAP) + int'(rnd() % 9));
    end else if (r < 84) begin
      i.kind = K_BRANCH;
    end else if (r < 86) begin
      i.kind = K_FENCE;
    end else begin
      i.kind = K_NOP;
    end
    if (i.kind == K_LOAD || i.kind == K_STORE || i.kind == K_AMO) begin
      i.pc_id = int'(rnd() % 8);
      i.va = gen_va(i.kind, i.size, i.kind == K_AMO);
      // FP loads and stores are words and doublewords; an FP rd is always written (f0 too)
      fp_pick = pct_fp(35);
      if ((i.kind == K_LOAD || i.kind == K_STORE) && i.size inside {MEM_SIZE_W, MEM_SIZE_D} &&
          fp_pick) begin
        i.fp = 1;
        if (i.kind == K_LOAD) i.pdst_valid = 1;
      end
      if (i.kind == K_AMO && i.op == MEM_SC && pct(70)) i.va = last_lr_va;
      if (i.kind == K_AMO && i.op == MEM_LR) last_lr_va = i.va;
    end
    return i;
  endfunction

  // ---------------------------------------------------------------------------
  // Model updates
  // ---------------------------------------------------------------------------
  // Slots whose load was removed after its WB: their resolution may still come
  logic [wh_core_pkg::LD_SPEC_SLOTS-1:0] late_slot_ok = '0;
  int late_ok_cycle = -1;

  // Remove every in-flight instruction from position pos on (kill or flush)
  task automatic remove_from(int pos);
    bit lq_set;
    bit sq_set;
    lq_set = 0;
    sq_set = 0;
    for (int c = pos; c < tail_cnt; c++) begin
      insn_t i;
      i = rob[ridx(c)];
      if (i.kind == K_LOAD && !lq_set) begin
        lq_tail_m = i.lq_idx;
        lq_set = 1;
      end
      if ((i.kind == K_STORE || i.kind == K_AMO) && !sq_set) begin
        sq_tail_m = i.sq_idx;
        sq_set = 1;
      end
      if (i.kind == K_BRANCH && i.br_tag >= 0) begin
        br_busy[i.br_tag] = 0;
        live_mask[i.br_tag] = 0;
      end
      // The resolution of a load that was live in its WB is registered and comes in the
      // next cycle even when that cycle's kill or flush removes the load
      if (i.valid && i.kind == K_LOAD && i.spec && i.resolve_at == cycle + 1) begin
        late_slot_ok[i.slot] = 1'b1;
        late_ok_cycle = cycle + 1;
      end
      rob[ridx(c)].valid = 0;
    end
    tail_cnt = pos;
  endtask

  task automatic do_flush(flush_kind_e kind);
    remove_from(head_cnt);
    lq_tail_m = lq_head_m;
    sq_tail_m = sq_commit_m;
    if (kind == FLUSH_TRAP || kind == FLUSH_DEBUG) res_valid = 0;
    n_flush++;
    if (pct(30)) load_spec_en = !load_spec_en;
    if (pct(10)) store_set_en = !store_set_en;
  endtask

  // Effects and checks of one retiring instruction
  task automatic retire(insn_t i);
    xlate_t x;
    longint unsigned dw;
    longint unsigned v;
    longint unsigned rs2;
    exc_code_e code;
    bit sc_ok;
    if ((i.kind == K_LOAD || i.kind == K_STORE || i.kind == K_AMO) && exp_exception(i, code)) begin
      fail($sformatf("seq %0d retires but expects exception %0d", i.seq, code));
    end
    x = translate(i.va);
    if (i.kind == K_LOAD) begin
      n_ld_commit++;
      if (x.io) n_io_ld++;
      v = load_value(arch.read_dw(x.pa), x.pa, i.size, i.uns, i.fp);
      if (i.fp) n_fp_ld++;
      if (i.fp && x.io) n_fp_io_ld++;
      if (i.pdst_valid && (i.wb_count != 1 || i.wb_value != v)) begin
        fail($sformatf(
             "load seq %0d fp %0d va %h pa %h size %0d: %0d writes, value %h, expected %h",
             i.seq,
             i.fp,
             i.va,
             x.pa,
             i.size,
             i.wb_count,
             i.wb_value,
             v
             ));
      end
      if (!i.pdst_valid && i.wb_count != 0) fail($sformatf("load seq %0d writes x0", i.seq));
      lq_head_m = (lq_head_m + 1) % NLQ;
    end else if (i.kind == K_STORE) begin
      n_st_commit++;
      if (i.fp) n_fp_st++;
      arch.write_dw(x.pa, i.data << (8 * (x.pa & 7)), size_mask(x.pa, i.size));
      if (x.io) n_io_st++;
      else begin
        exp_drain.push_back('{pa: x.pa & ~64'h7, data: i.data << (8 * (x.pa & 7)),
                            mask: size_mask(x.pa, i.size)});
      end
      sq_commit_m = (sq_commit_m + 1) % NSQ;
    end else if (i.kind == K_AMO) begin
      n_amo++;
      dw = arch.read_dw(x.pa);
      case (i.op)
        MEM_LR: begin
          v = extract(dw, x.pa, i.size, 1'b0);
          res_valid = 1;
          res_line = x.pa >> 6;
          if (pct(LR_PAIR_PCT)) begin
            pair_va = i.va;
            pair_size = i.size;
            lr_pair_left = int'(rnd() % 5);
          end
        end
        MEM_SC: begin
          sc_ok = res_valid && (res_line == (x.pa >> 6));
          res_valid = 0;
          v = sc_ok ? 0 : 1;
          if (sc_ok) begin
            arch.write_dw(x.pa, i.data << (8 * (x.pa & 7)), size_mask(x.pa, i.size));
            n_sc_ok++;
          end else begin
            n_sc_fail++;
          end
        end
        default: begin
          v = extract(dw, x.pa, i.size, 1'b0);
          rs2 = extract(i.data, 0, i.size, 1'b1);
          arch.write_dw(x.pa, amo_new(i.op, i.size, extract(dw, x.pa, i.size, 1'b1), rs2
                        ) << (8 * (x.pa & 7)), size_mask(x.pa, i.size));
        end
      endcase
      if (i.pdst_valid && (i.wb_count != 1 || i.wb_value != v)) begin
        fail($sformatf(
             "AMO seq %0d op %0d va %h: %0d writes, value %h, expected %h",
             i.seq,
             i.op,
             i.va,
             i.wb_count,
             i.wb_value,
             v
             ));
      end
      if (!i.pdst_valid && i.wb_count != 0) fail($sformatf("AMO seq %0d writes x0", i.seq));
      sq_commit_m = (sq_commit_m + 1) % NSQ;
    end
    committed_all++;
    if (i.kind == K_LOAD || i.kind == K_STORE || i.kind == K_AMO) committed_mem++;
    last_commit_cycle = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Observation of the cycle that ends at this edge
  // ---------------------------------------------------------------------------
  bit debug;

  task automatic observe_completion(complete_t c, int src);
    insn_t i;
    int idx;
    if (!c.valid) return;
    idx = int'(c.rob_idx);
    i = rob[idx];
    if (debug) begin
      $display("%0d cfg%0d complete src %0d rob %0d seq %0d exc %0d code %0d io %0d", cycle,
               CONFIG, src, idx, i.seq, c.exc_valid, c.exc_code, c.is_io);
    end
    if (!i.valid || !i.issued)
      fail($sformatf("completion (source %0d) for rob %0d, not live", src, idx));
    if (src == 0 && i.kind != K_LOAD) fail($sformatf("load completion for rob %0d", idx));
    if (c.order_violation) begin
      // The record of a load that has already produced its value (it may follow the load's
      // own completion); the load is flushed and refetched when it reaches commit
      if (src != 0 || c.exc_valid) fail($sformatf("ordering-violation record for rob %0d", idx));
      if (!i.done || (i.pdst_valid && i.wb_count == 0)) begin
        fail($sformatf("ordering violation of load seq %0d before it has a value", i.seq));
      end
      rob[idx].ov = 1;
      n_ov++;
      return;
    end
    if (src == 1 && i.kind != K_STORE && i.kind != K_AMO) begin
      fail($sformatf("store completion for rob %0d", idx));
    end
    if (c.exc_valid) begin
      rob[idx].exc = 1;
      rob[idx].code = c.exc_code;
      rob[idx].tval = c.tval;
      rob[idx].done = 1;
    end else if (c.is_io && src != 2) begin
      rob[idx].io_seen = 1;
    end else begin
      rob[idx].done = 1;
    end
  endtask

  // The register write of the previous cycle: a speculative hit writes in S+4 and is
  // resolved, from the LSU's register, in S+5
  bit wb_prev;
  int wb_prev_idx;
  bit wb_prev_wake;
  bit wb_prev_fp;

  task automatic observe();
    int n;
    insn_t i;
    int idx;
    bit wb_now;
    int wb_idx;
    if (debug && cycle >= 48 && cycle <= 54) begin
      $display("%0d cfg%0d lq head %0d states %0d %0d %0d %0d valid %b", cycle, CONFIG,
               u_lsu.u_lq.head_q.idx, u_lsu.u_lq.state_q[0], u_lsu.u_lq.state_q[1],
               u_lsu.u_lq.state_q[2], u_lsu.u_lq.state_q[3], u_lsu.u_lq.valid_q);
    end
    // Published tails
    if (int'(alloc_if.lq_tail) != lq_tail_exp || int'(alloc_if.sq_tail) != sq_tail_exp) begin
      fail($sformatf(
           "tails lq %0d sq %0d, expected %0d %0d",
           alloc_if.lq_tail,
           alloc_if.sq_tail,
           lq_tail_exp,
           sq_tail_exp
           ));
    end
    observe_completion(complete_if.load, 0);
    observe_completion(complete_if.store, 1);
    observe_completion(complete_if.lsu_head, 2);
    // Register writes
    wb_now = issue_if.ld_wb.valid;
    wb_idx = int'(issue_if.ld_wb.pdst);
    if (wb_now) begin
      i = rob[wb_idx];
      if (!i.valid || !i.issued || !(i.kind == K_LOAD || i.kind == K_AMO)) begin
        fail($sformatf("ld_wb for p%0d, not an issued load or AMO", wb_idx));
      end
      if (issue_if.ld_wb.fp != (i.kind == K_LOAD && i.fp)) begin
        fail($sformatf(
             "ld_wb for p%0d (seq %0d): class fp %0d, expected %0d",
             wb_idx,
             i.seq,
             issue_if.ld_wb.fp,
             i.kind == K_LOAD && i.fp
             ));
      end
      rob[wb_idx].wb_count++;
      rob[wb_idx].wb_value = issue_if.ld_wb.data;
      // Coverage: an FLW that forwarded from an integer store still in the bench's window
      if (i.kind == K_LOAD && i.fp && i.size == MEM_SIZE_W &&
          u_lsu.wb_op.op.kind == OP_LOAD && u_lsu.wb_op.fwd.sel) begin
        for (int c = head_cnt; c < tail_cnt; c++) begin
          insn_t st;
          st = rob[ridx(c)];
          if (st.valid && st.kind == K_STORE && !st.fp && st.sq_idx == int'(u_lsu.wb_op.fwd.idx))
            n_flw_fwd_int++;
        end
      end
    end
    // Load resolution at S+5 of every speculative load
    n = 0;
    for (int c = head_cnt; c < tail_cnt; c++) begin
      i = rob[ridx(c)];
      if (i.valid && i.kind == K_LOAD && i.spec && i.resolve_at == cycle) begin
        n++;
        if (!wakeup_if.ld_resolve.valid || int'(wakeup_if.ld_resolve.slot) != i.slot) begin
          fail($sformatf("no ld_resolve for load seq %0d (slot %0d)", i.seq, i.slot));
        end
        if (!wakeup_if.ld_resolve.replay) begin
          n_spec_hit++;
          if (i.pdst_valid && !(wb_prev && wb_prev_idx == ridx(c))) begin
            fail($sformatf("load seq %0d resolves as a hit without its ld_wb", i.seq));
          end
        end else begin
          n_spec_replay++;
        end
      end
    end
    if (wakeup_if.ld_resolve.valid && n == 0 &&
        !(late_ok_cycle == cycle && late_slot_ok[wakeup_if.ld_resolve.slot])) begin
      fail("ld_resolve for no speculative load");
    end
    if (late_ok_cycle <= cycle) late_slot_ok = '0;
    // lsu_wakeup in the cycle after every register write that the scheduler did not time
    // (not a speculative hit, which resolves in the next cycle)
    if (wb_prev) begin
      if (wb_prev_wake &&
          !(wakeup_if.lsu_wakeup.valid && int'(wakeup_if.lsu_wakeup.tag) == wb_prev_idx &&
            wakeup_if.lsu_wakeup.fp == wb_prev_fp)) begin
        fail($sformatf(
             "non-speculative write of p%0d (fp %0d) without lsu_wakeup", wb_prev_idx, wb_prev_fp));
      end
      if (!wb_prev_wake && wakeup_if.lsu_wakeup.valid) fail("lsu_wakeup for a speculative hit");
    end else if (wakeup_if.lsu_wakeup.valid) begin
      fail("lsu_wakeup without ld_wb in the previous cycle");
    end
    wb_prev = wb_now;
    wb_prev_idx = wb_idx;
    wb_prev_fp = issue_if.ld_wb.fp;
    if (wb_now) begin
      i = rob[wb_idx];
      wb_prev_wake = !(i.kind == K_LOAD && i.spec && i.resolve_at == cycle + 1);
    end
    // Drained stores, in commit order
    if (dc_st_if.req_valid && dc_st_if.req_ready) begin
      drain_t d;
      n_drain++;
      if (exp_drain.size() == 0)
        fail($sformatf("drain of %h, no committed store left", dc_st_if.req_paddr));
      d = exp_drain.pop_front();
      if (longint'(dc_st_if.req_paddr) != d.pa || dc_st_if.req_mask != d.mask) begin
        fail($sformatf(
             "drain %h mask %h, expected %h mask %h",
             dc_st_if.req_paddr,
             dc_st_if.req_mask,
             d.pa,
             d.mask
             ));
      end
      for (int b = 0; b < 8; b++) begin
        if (d.mask[b] && dc_st_if.req_data[8*b+:8] != d.data[8*b+:8]) begin
          fail($sformatf("drain %h data %h, expected %h", d.pa, dc_st_if.req_data, d.data));
        end
      end
    end
    // Coverage from the design's WB decisions (counts only; not used for checking)
    if (perf_if.lsu.store_forward) n_fwd++;
    if (u_lsu.u_pipe.bumped) n_bump++;
    if (u_lsu.capture.valid && u_lsu.capture.kind == HK_IO_LOAD) n_io_head++;
    if (u_lsu.lq_upd.valid && u_lsu.lq_upd.state == LQ_WAIT) begin
      case (u_lsu.lq_upd.cause)
        WAIT_REFILL: n_refill_wait++;
        WAIT_MSHR:   n_mshr_wait++;
        WAIT_WALK:   n_walk_wait++;
        WAIT_STSET:  n_staddr++;
        WAIT_SQFREE: n_fwd_fail++;
        default: ;
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driving the next cycle
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    alloc_if.valid <= '0;
    issue_if.ld_valid <= 1'b0;
    issue_if.st_valid <= 1'b0;
    issue_if.st_data_valid <= 1'b0;
    commit_if.slot <= '0;
    commit_if.head_valid <= 1'b0;
    branch_if.resolve <= '0;
    branch_if.kill <= '0;
    flush_if.valid <= 1'b0;
  endtask

  task automatic decide();
    logic [W-1:0] a_valid;
    lsq_alloc_t [W-1:0] a_entry;
    commit_slot_t [W-1:0] c_slot;
    br_resolve_t [1:0] b_res;
    br_kill_t b_kill;
    logic f_valid;
    flush_kind_e f_kind;
    logic l_valid;
    exe_uop_t l_uop;
    xlen_t l_base;
    ld_slot_t l_slot;
    logic s_valid;
    exe_uop_t s_uop;
    xlen_t s_base;
    logic s_comp;
    logic s_dv;
    xlen_t s_data;
    rob_ptr_t h_ptr;
    logic h_valid;
    bit flush_now;
    bit kill_now;
    int ncommit;
    bit stop;
    int lq_avail;
    int sq_avail;
    int n_ld;
    int n_st;
    int k;
    insn_t i;
    int cand[$];
    flush_now = 0;
    kill_now = 0;
    a_valid = '0;
    a_entry = '0;
    c_slot = '0;
    b_res = '0;
    b_kill = '0;
    f_valid = 1'b0;
    f_kind = FLUSH_TRAP;
    l_valid = 1'b0;
    l_uop = '0;
    l_base = '0;
    l_slot = '0;
    s_valid = 1'b0;
    s_uop = '0;
    s_base = '0;
    s_comp = 1'b0;
    s_dv = 1'b0;
    s_data = '0;
    lq_tail_exp = lq_tail_m;
    sq_tail_exp = sq_tail_m;
    // --- flush at the end of a trap or refetch window
    if (event_countdown > 0) begin
      event_countdown--;
      if (event_countdown == 0) begin
        f_valid = 1'b1;
        f_kind = event_kind;
        if (debug) $display("%0d cfg%0d flush kind %0d", cycle, CONFIG, event_kind);
        do_flush(event_kind);
        flush_now = 1;
        kill_next = 0;
      end
    end
    // --- kill of a mispredicted branch resolved in the previous cycle
    if (!flush_now && kill_next) begin
      b_kill.valid = 1'b1;
      b_kill.br_tag = br_tag_t'(kill_tag_next);
      b_kill.rob_idx = rob_idx_t'(kill_rob_next);
      for (int c = head_cnt; c < tail_cnt; c++) begin
        if (rob[ridx(c)].valid && rob[ridx(c)].mask[kill_tag_next]) begin
          remove_from(c);
          break;
        end
      end
      kill_next = 0;
      kill_now = 1;
      n_kill++;
    end
    // --- random interrupt-like flush: not while the head is a memory access
    if (!flush_now && event_countdown == 0 && pct(1) && pct(40)) begin
      if (rob_count() == 0 || !(rob[ridx(head_cnt)].kind inside {K_LOAD, K_STORE, K_AMO})) begin
        event_countdown = 2;
        event_kind = flush_kind_e'(rnd() % 4);
      end
    end
    // --- ROB head for the cycle (before its retirements)
    h_ptr = rob_ptr_t'({1'(head_cnt / NROB), rob_idx_t'(ridx(head_cnt))});
    h_valid = (rob_count() > 0) && (event_countdown == 0) && !flush_now;
    for (int c = head_cnt; c < tail_cnt; c++) begin
      if (c == head_cnt && event_countdown == 0) rob[ridx(c)].head_since++;
      else rob[ridx(c)].head_since = 0;
    end
    // --- branch resolution (one a cycle)
    if (!flush_now && !kill_now && event_countdown == 0 && !kill_next) begin
      for (int c = head_cnt; c < tail_cnt; c++) begin
        i = rob[ridx(c)];
        if (i.valid && i.kind == K_BRANCH && !i.done && i.br_resolve_at <= cycle) begin
          b_res[0].valid = 1'b1;
          b_res[0].br_tag = br_tag_t'(i.br_tag);
          b_res[0].rob_idx = rob_idx_t'(ridx(c));
          b_res[0].mispredict = i.br_mispredict;
          rob[ridx(c)].done = 1;
          if (i.br_mispredict) begin
            kill_next = 1;
            kill_tag_next = i.br_tag;
            kill_rob_next = ridx(c);
          end else begin
            for (int y = c + 1; y < tail_cnt; y++) rob[ridx(y)].mask[i.br_tag] = 1'b0;
          end
          br_busy[i.br_tag] = 0;
          live_mask[i.br_tag] = 0;
          break;
        end
      end
    end
    // --- commit
    ncommit = 0;
    stop = flush_now || event_countdown > 0 || pct(15);
    while (!stop && ncommit < W && rob_count() > 0) begin
      i = rob[ridx(head_cnt)];
      if (!i.done) break;
      if (i.ov) begin
        // Ordering violation: the load and everything younger are flushed and refetched
        if (ncommit > 0) break;
        n_ov_flush++;
        event_countdown = 2;
        event_kind = FLUSH_REFETCH;
        break;
      end
      if (i.exc) begin
        exc_code_e code;
        if (ncommit > 0) break;
        if (!(i.kind inside {K_LOAD, K_STORE, K_AMO}) || !exp_exception(i, code)) begin
          fail($sformatf(
               "seq %0d kind %0d op %0d va %h: exception %0d not expected",
               i.seq,
               i.kind,
               i.op,
               i.va,
               i.code
               ));
        end
        if (code != i.code || i.tval != i.va) begin
          fail($sformatf(
               "seq %0d va %h: exception %0d tval %h, expected %0d",
               i.seq,
               i.va,
               i.code,
               i.tval,
               code
               ));
        end
        if (i.code == EXC_LOAD_MISALIGNED || i.code == EXC_STORE_MISALIGNED) n_misaligned++;
        n_trap++;
        event_countdown = 2;
        event_kind = FLUSH_TRAP;
        last_commit_cycle = cycle;
        break;
      end
      if (i.kind == K_FENCE) begin
        // sq_empty is registered: a store committed in the previous cycle is not in it yet
        if (ncommit > 0 || !commit_if.sq_empty || st_commit_prev) break;
        if (exp_drain.size() != 0) fail("sq_empty with committed stores not drained");
      end
      if ((i.kind == K_FENCE || i.kind == K_AMO) && ncommit > 0) break;
      if (debug) begin
        $display("%0d cfg%0d commit rob %0d seq %0d kind %0d lq %0d sq %0d (lq head %0d)", cycle,
                 CONFIG, ridx(head_cnt), i.seq, i.kind, i.lq_idx, i.sq_idx, lq_head_m);
      end
      retire(i);
      c_slot[ncommit].valid = 1'b1;
      c_slot[ncommit].rob_idx = rob_idx_t'(ridx(head_cnt));
      c_slot[ncommit].is_load = (i.kind == K_LOAD);
      c_slot[ncommit].is_store = (i.kind == K_STORE || i.kind == K_AMO);
      c_slot[ncommit].lq_idx = lq_idx_t'(i.lq_idx);
      c_slot[ncommit].sq_idx = sq_idx_t'(i.sq_idx);
      rob[ridx(head_cnt)].valid = 0;
      head_cnt++;
      ncommit++;
      if (i.kind == K_FENCE || i.kind == K_AMO) begin
        // Serializing: a refetch flush follows
        event_countdown = 2;
        event_kind = FLUSH_REFETCH;
        break;
      end
    end
    st_commit_prev = 0;
    for (int j = 0; j < W; j++) begin
      if (c_slot[j].valid && c_slot[j].is_store) st_commit_prev = 1;
    end
    // --- dispatch
    lq_avail = int'(alloc_if.lq_free_count) - alloc_ld_prev;
    sq_avail = int'(alloc_if.sq_free_count) - alloc_st_prev;
    n_ld = 0;
    n_st = 0;
    k = 0;
    if (!flush_now && !kill_now && !kill_next && event_countdown == 0 && !stop_dispatch && pct(
            80
        )) begin
      for (int s = 0; s < W; s++) begin
        i = gen_insn();
        if (rob_count() >= NROB) break;
        if (i.kind == K_LOAD && n_ld >= lq_avail) break;
        if ((i.kind == K_STORE || i.kind == K_AMO) && n_st >= sq_avail) break;
        if (i.kind == K_BRANCH) begin
          for (int t = 0; t < NBR; t++) begin
            if (!br_busy[t]) begin
              i.br_tag = t;
              break;
            end
          end
          if (i.br_tag < 0) break;
        end
        i.mask = live_mask;
        i.disp_cycle = cycle + 1;
        i.lq_idx = lq_tail_m;
        i.sq_idx = sq_tail_m;
        if (i.kind == K_NOP) i.done = 1;
        if (i.kind == K_FENCE) i.done = 1;
        if (i.kind == K_BRANCH) begin
          br_busy[i.br_tag] = 1;
          live_mask[i.br_tag] = 1;
          i.br_resolve_at = cycle + 2 + int'(rnd() % 30);
          i.br_mispredict = pct(25);
        end
        if (i.kind == K_LOAD || i.kind == K_STORE || i.kind == K_AMO) begin
          a_valid[k] = 1'b1;
          a_entry[k].is_load = (i.kind == K_LOAD);
          a_entry[k].is_store = (i.kind != K_LOAD);
          a_entry[k].is_amo = (i.kind == K_AMO);
          a_entry[k].mem_op = i.op;
          a_entry[k].mem_size = i.size;
          a_entry[k].mem_unsigned = i.uns;
          a_entry[k].fp = i.fp;
          a_entry[k].rob_idx = rob_idx_t'(ridx(tail_cnt));
          a_entry[k].br_mask = i.mask;
          a_entry[k].lq_idx = lq_idx_t'(lq_tail_m);
          a_entry[k].sq_idx = sq_idx_t'(sq_tail_m);
          a_entry[k].ssp_pc = ssp_pc_t'(2 * i.pc_id);  // PC bits 20:1
          k++;
        end
        if (i.kind == K_LOAD) begin
          n_ld++;
          lq_tail_m = (lq_tail_m + 1) % NLQ;
        end
        if (i.kind == K_STORE || i.kind == K_AMO) begin
          n_st++;
          sq_tail_m = (sq_tail_m + 1) % NSQ;
        end
        rob[ridx(tail_cnt)] = i;
        tail_cnt++;
      end
    end
    alloc_ld_prev = n_ld;
    alloc_st_prev = n_st;
    // --- load issue (P4, AG in the next cycle)
    if (!flush_now) begin
      cand.delete();
      for (int c = head_cnt; c < tail_cnt; c++) begin
        i = rob[ridx(c)];
        if (i.valid && i.kind == K_LOAD && !i.issued && i.disp_cycle <= cycle) cand.push_back(c);
      end
      if (cand.size() > 0 && pct(65)) begin
        int c;
        c = cand[rnd() % cand.size()];
        i = rob[ridx(c)];
        l_valid = 1'b1;
        l_uop = '0;
        l_uop.fu = FU_LOAD;
        l_uop.imm = i.imm;
        l_uop.mem_size = i.size;
        l_uop.mem_unsigned = i.uns;
        l_uop.pdst = preg_t'(ridx(c));
        l_uop.pdst_valid = i.pdst_valid;
        l_uop.pdst_fp = i.fp;
        l_uop.rob_idx = rob_idx_t'(ridx(c));
        l_uop.br_mask = i.mask;
        l_uop.lq_idx = lq_idx_t'(i.lq_idx);
        l_uop.sq_idx = sq_idx_t'(i.sq_idx);
        l_base = i.va - {{32{i.imm[31]}}, i.imm};

        l_slot = ld_slot_t'((cycle + 1) % 4);
        if (debug) begin
          $display("%0d cfg%0d issue load rob %0d seq %0d va %h size %0d", cycle, CONFIG, ridx(c),
                   i.seq, i.va, i.size);
        end
        rob[ridx(c)].issued = 1;
        rob[ridx(c)].spec = load_spec_en;
        rob[ridx(c)].slot = (cycle + 1) % 4;
        rob[ridx(c)].resolve_at = cycle + 4;
      end
    end
    // --- store issue (P5 or a store tail), LR/SC/AMO only at the ROB head
    if (late_next) begin
      s_dv = 1'b1;
      s_data = late_data_next;
      late_next = 0;
    end else if (!flush_now) begin
      cand.delete();
      for (int c = head_cnt; c < tail_cnt; c++) begin
        i = rob[ridx(c)];
        if (i.valid && !i.issued && i.disp_cycle <= cycle && (i.kind == K_STORE ||
            (i.kind == K_AMO && c == head_cnt && i.head_since >= 2 && event_countdown == 0))) begin
          cand.push_back(c);
        end
      end
      if (cand.size() > 0 && pct(65)) begin
        int c;
        bit computed;
        c = cand[rnd() % cand.size()];
        i = rob[ridx(c)];
        // An FP store is never a pair's tail: its address is never computed by lane 1
        computed = (i.kind == K_STORE) && pct(30);
        computed = computed && !i.fp;
        s_valid = 1'b1;
        s_uop = '0;
        s_uop.fu = (i.kind == K_AMO) ? FU_AMO : FU_STORE;
        s_uop.op.mem = i.op;
        s_uop.imm = (i.kind == K_AMO) ? 32'd0 : i.imm;
        s_uop.mem_size = i.size;
        s_uop.pdst = preg_t'(ridx(c));
        s_uop.pdst_valid = (i.kind == K_AMO) && i.pdst_valid;
        s_uop.prs2_fp = i.fp;
        s_uop.rob_idx = rob_idx_t'(ridx(c));
        s_uop.br_mask = i.mask;
        s_uop.lq_idx = lq_idx_t'(i.lq_idx);
        s_uop.sq_idx = sq_idx_t'(i.sq_idx);
        s_comp = computed;
        s_base = (computed || i.kind == K_AMO) ? i.va :
            i.va - {{32{i.imm[31]}}, i.imm};
        s_data = i.data;
        s_dv = 1'b1;
        if (computed) n_computed++;
        if (i.kind == K_STORE && pct(3) && !i.fp) begin
          s_dv = 1'b0;
          late_next = 1;
          late_data_next = i.data;
          n_late++;
        end
        if (debug) begin
          $display("%0d cfg%0d issue store rob %0d seq %0d kind %0d op %0d va %h size %0d", cycle,
                   CONFIG, ridx(c), i.seq, i.kind, i.op, i.va, i.size);
        end
        rob[ridx(c)].issued = 1;
        if (i.kind == K_AMO) rob[ridx(c)].pdst_valid = i.pdst_valid;
        else rob[ridx(c)].pdst_valid = 0;
      end
    end
    // Each signal is written once a cycle, as a whole
    alloc_if.valid <= a_valid;
    alloc_if.entry <= a_entry;
    commit_if.slot <= c_slot;
    commit_if.head <= h_ptr;
    commit_if.head_valid <= h_valid;
    branch_if.resolve <= b_res;
    branch_if.kill <= b_kill;
    flush_if.valid <= f_valid;
    flush_if.kind <= f_kind;
    issue_if.ld_valid <= l_valid;
    issue_if.ld_uop <= l_uop;
    issue_if.ld_base <= l_base;
    issue_if.ld_slot <= l_slot;
    issue_if.st_valid <= s_valid;
    issue_if.st_uop <= s_uop;
    issue_if.st_base <= s_base;
    issue_if.st_addr_computed <= s_comp;
    issue_if.st_data_valid <= s_dv;
    issue_if.st_data <= s_data;
    csr_if.mwhctl <= '{default: 1'b1, load_spec_en: load_spec_en, store_set_en: store_set_en};
    // No debug trigger: the stream has no breakpoints
    csr_if.trig <= '0;
  endtask

  // ---------------------------------------------------------------------------
  // End of the run
  // ---------------------------------------------------------------------------
  task automatic finish_run();
    int diffs;
    diffs = arch.compare(u_dc.mem, 8);
    if (diffs != 0) fail($sformatf("%0d bytes of the final memory image differ", diffs));
    $display("tb_lsu config %0d seed %0d: %0d cycles, %0d instructions retired (%0d loads,",
             CONFIG, SEED, cycle, committed_all, n_ld_commit);
    $display("  %0d stores, %0d LR/SC/AMO), %0d drained, %0d resets", n_st_commit, n_amo, n_drain,
             reset_count);
    $display("  forwards %0d, forward waits %0d, store-set waits %0d, refill waits %0d,", n_fwd,
             n_fwd_fail, n_staddr, n_refill_wait);
    $display("  ordering violations %0d (flushes %0d),", n_ov, n_ov_flush);
    $display("  MSHR waits %0d, walk waits %0d, bumped %0d, spec hits %0d, spec replays %0d,",
             n_mshr_wait, n_walk_wait, n_bump, n_spec_hit, n_spec_replay);
    $display("  uncached loads %0d stores %0d (head %0d), SC ok %0d fail %0d, traps %0d,", n_io_ld,
             n_io_st, n_io_head, n_sc_ok, n_sc_fail, n_trap);
    $display("  misaligned %0d, kills %0d, flushes %0d, late data %0d, computed addresses %0d",
             n_misaligned, n_kill, n_flush, n_late, n_computed);
    $display("  FP loads %0d (uncached %0d, FLW forwarded from an integer store %0d),", n_fp_ld,
             n_fp_io_ld, n_flw_fwd_int);
    $display("  FP stores %0d", n_fp_st);
    // A bump needs new loads in STARVE_LIMIT + 1 consecutive cycles, each with its own LQ
    // entry: not possible with an LQ of STARVE_LIMIT entries or fewer
    if (n_fwd == 0 || n_fwd_fail == 0 || n_staddr == 0 || n_refill_wait == 0 ||
        n_mshr_wait == 0 || n_walk_wait == 0 || (n_bump == 0 && NLQ > STARVE_LIMIT) ||
        n_spec_hit == 0 ||
        n_spec_replay == 0 || n_io_ld == 0 || n_io_st == 0 || n_sc_ok == 0 ||
        n_sc_fail == 0 || n_trap == 0 || n_misaligned == 0 || n_kill == 0 || n_amo == 0 ||
        n_late == 0 || n_computed == 0 || reset_count == 0 || n_ov == 0 || n_ov_flush == 0 ||
        n_fp_ld == 0 || n_fp_st == 0 || n_fp_io_ld == 0 || n_flw_fwd_int == 0) begin
      fail("a required case was not reached (see the counts above)");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clocked bench
  // ---------------------------------------------------------------------------
  task automatic clear_state();
    for (int r = 0; r < NROB; r++) rob[r].valid = 0;
    for (int t = 0; t < NBR; t++) br_busy[t] = 0;
    head_cnt = 0;
    tail_cnt = 0;
    live_mask = '0;
    lq_head_m = 0;
    lq_tail_m = 0;
    sq_commit_m = 0;
    sq_tail_m = 0;
    lq_tail_exp = 0;
    sq_tail_exp = 0;
    alloc_ld_prev = 0;
    alloc_st_prev = 0;
    st_commit_prev = 0;
    event_countdown = 0;
    kill_next = 0;
    late_next = 0;
    res_valid = 0;
    exp_drain.delete();
  endtask

  int reset_cycles;

  assign done = finished;

  // One process drives every input of the design and owns every bench variable
  initial begin : p_bench
    rng = SEED * 32'h2545_F491 + CONFIG * 32'h9E37_79B9 + 1;
    rng_fp = SEED * 32'h6C07_8965 + CONFIG * 32'h85EB_CA6B + 7;
    debug = $test$plusargs("lsu_debug");
    arch = new();
    seq = 0;
    cycle = 0;
    load_spec_en = 1;
    store_set_en = 1;
    last_lr_va = VA_BASE;
    pair_va = VA_BASE;
    pair_size = MEM_SIZE_D;
    lr_pair_left = -1;
    reset_cycles = 5;
    finished = 0;
    stop_dispatch = 0;
    committed_mem = 0;
    committed_all = 0;
    reset_count = 0;
    reset_done_once = 0;
    last_commit_cycle = 0;
    clear_state();
    rst_n = 1'b0;
    forever begin
      @(posedge clk);
      cycle++;
      if (reset_cycles > 0) begin
        reset_cycles--;
        rst_n <= 1'b0;
        drive_idle();
        clear_state();
        wb_prev = 1'b0;  // the reset clears the registered lsu_wakeup
        if (reset_cycles == 0) begin
          // The memory after a reset is what the D-cache holds
          arch = new();
          foreach (u_dc.mem.bytes[a]) arch.bytes[a] = u_dc.mem.bytes[a];
          rst_n <= 1'b1;
          reset_count++;
          last_commit_cycle = cycle;
        end
      end else if (!finished) begin
        observe();
        if (!reset_done_once && committed_mem >= int'(N_COMMIT) / 2 && pct(20)) begin
          reset_done_once = 1;
          reset_cycles = 4;
          rst_n <= 1'b0;
          drive_idle();
        end else begin
          if (committed_mem >= int'(N_COMMIT)) stop_dispatch = 1;
          decide();
          if (cycle - last_commit_cycle > STALL_LIMIT) begin
            if (rob_count() > 0) begin
              insn_t h;
              h = rob[ridx(head_cnt)];
              fail({
                   $sformatf(
                       "no retirement for %0d cycles; head seq %0d kind %0d op %0d",
                       STALL_LIMIT,
                       h.seq,
                       h.kind,
                       h.op
                   ),
                   $sformatf(" va %h issued %0d done %0d io %0d", h.va, h.issued, h.done, h.io_seen)
                   });
            end else begin
              fail($sformatf("no retirement for %0d cycles with an empty ROB", STALL_LIMIT));
            end
          end
          if (stop_dispatch && rob_count() == 0 && exp_drain.size() == 0 &&
              commit_if.sq_empty && event_countdown == 0 && u_dc.idle()) begin
            drive_idle();
            finish_run();
            finished = 1;
          end
        end
      end
    end
  end

endmodule
