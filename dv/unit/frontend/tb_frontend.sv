// Test of the front end (wh_frontend) with the L1 instruction cache (wh_icache), a memory
// behind wh_mem_if, an MMU model, a MOP pointer table model and a back end that executes
// the program, against the program's architectural path.
//
// The code region holds random 16- and 32-bit instructions; about one in six is a control
// transfer whose behaviour the bench defines (conditional with a pattern, jump, call,
// return, indirect jump). One page of the region raises page faults, so a run into it, or a
// 32-bit instruction straddling into it, must deliver the fault. The back end takes the
// decode slots under back-pressure and checks each correct-path slot: pc, bits, length,
// fault, MOP pointer, and through the commit and execute FTQ read ports the pc and the
// predicted next pc of its entry. It resolves control transfers after a random delay
// (resolution 0 or 1), kills on a misprediction in the next cycle, ignores the wrong path
// until the kill, commits in order and releases FTQ entries. It also takes traps on
// faults, refetch flushes, and fence.i after rewriting the code at the current pc (the old
// code must not come back). It measures the cycles from a kill to the first correct-path
// slot and the fetch rate on straight code.
module tb_frontend;
  import tb_common_pkg::*;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;

  localparam longint unsigned SEED = 64'hF00D_0000_0000_0077;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned RUN_CYCLES = 150000;
  localparam int unsigned PARCELS = 16384;  // 32 KiB of code, eight pages
  localparam int unsigned FAULT_PAGE = 5;
  localparam vaddr_t CODE_BASE = 64'h0000_0000_8000_0000;
  localparam vaddr_t BOOT = CODE_BASE;

  typedef enum int {
    K_NONE,
    K_COND,
    K_JAL,
    K_CALL,
    K_RET,
    K_JALR
  } kind_e;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  longint unsigned rng;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  wh_icache_if icache_if ();
  wh_tlb_if tlb_if ();
  wh_mem_if #(.ID_BITS(1)) mem_if ();
  wh_mpt_if mpt_if ();
  wh_fetch_if #(.WIDTH(W)) fetch_if ();
  wh_ftq_read_if #(.N(3)) exe_rd ();
  wh_ftq_read_if #(.N(W)) cm_rd ();
  wh_ftq_read_if #(.N(1)) dec_rd ();
  wh_ftq_read_if #(.N(W)) rn_rd ();
  wh_branch_if branch_if ();
  wh_flush_if flush_if ();
  wh_commit_if #(.WIDTH(W)) commit_if ();
  wh_csr_status_if csr_if ();
  wh_perf_if perf_if ();

  wh_frontend #(
      .CFG(CFG)
  ) u_frontend (
      .clk       (clk),
      .rst_n     (rst_n),
      .boot_addr (BOOT),
      .icache_o  (icache_if),
      .mpt_o     (mpt_if),
      .fetch_o   (fetch_if),
      .ftq_exe_rd(exe_rd),
      .ftq_cm_rd (cm_rd),
      .ftq_dec_rd(dec_rd),
      .ftq_rn_rd (rn_rd),
      .branch_i  (branch_if),
      .flush_i   (flush_if),
      .commit_i  (commit_if),
      .csr_i     (csr_if),
      .perf_o    (perf_if)
  );

  wh_icache #(
      .CFG(CFG)
  ) u_icache (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch_i(icache_if),
      .tlb_o  (tlb_if),
      .mem_o  (mem_if),
      .flush_i(flush_if),
      .csr_i  (csr_if)
  );


  // Common cells used by the units
  bind wh_ram_1p wh_ram_1p_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk  (clk),
      .rst_n(tb_frontend.rst_n),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
  bind wh_ram_1r1w wh_ram_1r1w_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk    (clk),
      .rst_n  (tb_frontend.rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );
  bind wh_fifo_sync wh_fifo_sync_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // ---------------------------------------------------------------------------
  // Code and its behaviour
  // ---------------------------------------------------------------------------
  logic [15:0] code[PARCELS+2];
  bit is_start[PARCELS+2];
  bit is_len32[PARCELS+2];
  kind_e kind[PARCELS+2];
  vaddr_t target[PARCELS+2];
  int unsigned pattern[PARCELS+2];
  int unsigned execs[PARCELS+2];

  function automatic logic [15:0] rvc_of(kind_e k);
    logic [15:0] p;
    p = 16'(rng_next(rng));
    unique case (k)
      K_NONE: p[1:0] = 2'b00;
      K_COND: {p[15:13], p[1:0]} = {rng_chance(rng, 50) ? 3'b110 : 3'b111, 2'b01};
      K_JAL: {p[15:13], p[1:0]} = {3'b101, 2'b01};
      default: begin  // C.JR x1 (return) or C.JALR (call), C.JR other (indirect)
        p[15:12] = (k == K_CALL) ? 4'b1001 : 4'b1000;
        p[11:7] = (k == K_RET) ? 5'd1 : 5'd6;
        p[6:2] = 5'd0;
        p[1:0] = 2'b10;
      end
    endcase
    return p;
  endfunction

  function automatic logic [31:0] i32_of(kind_e k);
    logic [31:0] x;
    x = 32'(rng_next(rng));
    unique case (k)
      K_NONE: x[6:0] = 7'b0010011;
      K_COND: x[6:0] = 7'b1100011;
      K_JAL: {x[11:7], x[6:0]} = {5'd0, 7'b1101111};
      K_CALL: {x[11:7], x[6:0]} = {5'd1, 7'b1101111};
      default: {x[19:15], x[11:7], x[6:0]} = {(k == K_RET) ? 5'd1 : 5'd6, 5'd0, 7'b1100111};
    endcase
    return x;
  endfunction

  function automatic bit in_fault_page(int unsigned parcel);
    return parcel / 2048 == FAULT_PAGE;
  endfunction

  // A random instruction start outside the fault page; a few land just before it, so that
  // straight code runs into it
  function automatic int unsigned random_start();
    int unsigned p;
    if (rng_chance(rng, 2)) begin
      do p = rng_range(rng, FAULT_PAGE * 2048 - 40, FAULT_PAGE * 2048 + 40); while (!is_start[p]);
      return p;
    end
    do
    p = rng_range(rng, 0, PARCELS - 64);
    while (!is_start[p] || in_fault_page(
        p
    ) || in_fault_page(
        p + 64
    ));
    return p;
  endfunction

  // Fill [first, last) with new instructions; last is an instruction boundary
  task automatic write_code(int unsigned first, int unsigned last, int unsigned cfi_pct);
    int unsigned p;
    p = first;
    while (p < last) begin
      kind_e k;
      int unsigned r;
      r = rng_range(rng, 0, 99);
      k = (r >= cfi_pct) ? K_NONE : (r < cfi_pct * 55 / 100) ? K_COND :
          (r < cfi_pct * 70 / 100) ? K_JAL : (r < cfi_pct * 82 / 100) ? K_CALL :
          (r < cfi_pct * 92 / 100) ? K_RET : K_JALR;
      is_start[p] = 1'b1;
      kind[p] = k;
      pattern[p] = rng_range(rng, 0, 4);
      execs[p] = 0;
      if (p + 1 == last || rng_chance(rng, 50)) begin
        is_len32[p] = 1'b0;
        code[p] = rvc_of(k);
        p++;
      end else begin
        logic [31:0] x;
        x = i32_of(k);
        is_len32[p] = 1'b1;
        is_start[p+1] = 1'b0;
        code[p] = x[15:0];
        code[p+1] = x[31:16];
        p += 2;
      end
    end
  endtask

  // Targets are drawn after the code exists (they must be instruction starts); after a
  // rewrite, targets elsewhere that no longer hit a start are drawn again
  task automatic draw_targets(int unsigned first, int unsigned last);
    for (int unsigned p = 0; p < PARCELS; p++) begin
      int unsigned t;
      if (!is_start[p] || kind[p] == K_NONE) continue;
      t = int'((target[p] - CODE_BASE) >> 1);
      if ((p >= first && p < last) || t >= PARCELS || !is_start[t]) begin
        target[p] = CODE_BASE + vaddr_t'(2 * random_start());
      end
    end
  endtask

  // A jump at the last two parcels of a region back to its first instruction
  task automatic close_region(int unsigned last, int unsigned first);
    code[last-2] = 16'hA001;  // C.J
    code[last-1] = 16'hA001;
    is_start[last-2] = 1'b1;
    is_start[last-1] = 1'b1;
    is_len32[last-2] = 1'b0;
    is_len32[last-1] = 1'b0;
    kind[last-2] = K_JAL;
    kind[last-1] = K_JAL;
    target[last-2] = CODE_BASE + vaddr_t'(2 * first);
    target[last-1] = CODE_BASE + vaddr_t'(2 * first);
  endtask

  // ---------------------------------------------------------------------------
  // MMU: identity map, the fault page, random TLB misses
  // ---------------------------------------------------------------------------
  logic tlb_miss_q;
  paddr_t tlb_paddr_q;
  logic tlb_exc_q;
  logic walk_done_q;
  int unsigned walk_count_q;
  bit [7:0] resident;
  int unsigned tlb_miss_permille;

  assign tlb_if.resp_valid = 1'b1;
  assign tlb_if.resp_miss = tlb_miss_q;
  assign tlb_if.resp_paddr = tlb_paddr_q;
  assign tlb_if.resp_io = 1'b0;
  assign tlb_if.resp_exc_valid = tlb_exc_q;
  assign tlb_if.resp_exc_code = EXC_INSN_PAGE_FAULT;
  assign tlb_if.walk_done = walk_done_q;

  always @(posedge clk) begin : p_mmu
    int unsigned page;
    if (!rst_n) begin
      tlb_miss_q <= 1'b0;
      tlb_exc_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_count_q <= 0;
    end else begin
      walk_done_q <= 1'b0;
      tlb_miss_q <= 1'b0;
      tlb_exc_q <= 1'b0;
      if (walk_count_q == 1) walk_done_q <= 1'b1;
      if (walk_count_q != 0) walk_count_q <= walk_count_q - 1;
      if (tlb_if.req_valid) begin
        page = int'((tlb_if.req_vaddr - CODE_BASE) >> 12);
        tlb_paddr_q <= paddr_t'(tlb_if.req_vaddr);
        if (page >= 8) begin
          // Speculative fetch past the code region
          tlb_exc_q <= 1'b1;
        end else if (!resident[page]) begin
          tlb_miss_q <= 1'b1;
          if (walk_count_q == 0) begin
            walk_count_q <= rng_range(rng, 3, 20);
            resident[page] <= 1'b1;
          end
        end else begin
          tlb_exc_q <= page == FAULT_PAGE;
        end
      end
      if (rng_range(rng, 0, 999) < tlb_miss_permille) resident[rng_range(rng, 0, 7)] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory responder: line reads of the code, critical beat first
  // ---------------------------------------------------------------------------
  logic [1:0] busy;
  paddr_t line_q[2];
  int unsigned wait_q[2];
  int unsigned beat_q[2];
  logic resp_valid_q;
  logic resp_id_q;
  bus_data_t resp_data_q;
  logic resp_last_q;
  logic rd_ready_q;

  assign mem_if.rd_req_ready = rd_ready_q;
  assign mem_if.rd_resp_valid = resp_valid_q;
  assign mem_if.rd_resp_id = resp_id_q;
  assign mem_if.rd_resp_data = resp_data_q;
  assign mem_if.rd_resp_last = resp_last_q;
  assign mem_if.rd_resp_err = 1'b0;
  assign mem_if.wr_req_ready = 1'b1;
  assign mem_if.wr_data_ready = 1'b1;
  assign mem_if.wr_resp_valid = 1'b0;
  assign mem_if.wr_resp_id = '0;
  assign mem_if.wr_resp_err = 1'b0;
  assign mem_if.rd_resp_exokay = 1'b0;
  assign mem_if.wr_resp_exokay = 1'b0;

  function automatic bus_data_t code_beat(paddr_t pa);
    bus_data_t d;
    int unsigned p;
    p = int'((pa - paddr_t'(CODE_BASE)) >> 1);
    for (int i = 0; i < 8; i++) d[16*i+:16] = (p + i < PARCELS) ? code[p+i] : 16'd0;
    return d;
  endfunction

  always @(posedge clk) begin : p_memory
    logic [1:0] can_send;
    int unsigned id;
    if (!rst_n) begin
      busy <= '0;
      resp_valid_q <= 1'b0;
      rd_ready_q <= 1'b0;
    end else begin
      rd_ready_q <= rng_chance(rng, 80);
      if (mem_if.rd_req_valid && mem_if.rd_req_ready) begin
        id = int'(mem_if.rd_req_id);
        busy[id] <= 1'b1;
        line_q[id] <= mem_if.rd_req_addr;
        wait_q[id] <= rng_range(rng, 5, 30);
        beat_q[id] <= 0;
      end
      for (int i = 0; i < 2; i++) if (busy[i] && wait_q[i] != 0) wait_q[i] <= wait_q[i] - 1;
      can_send[0] = busy[0] && wait_q[0] == 0;
      can_send[1] = busy[1] && wait_q[1] == 0;
      resp_valid_q <= 1'b0;
      if (can_send != 0) begin
        id = (can_send == 2'b11) ? rng_range(rng, 0, 1) : (can_send[1] ? 1 : 0);
        resp_valid_q <= 1'b1;
        resp_id_q <= id[0];
        // Critical beat first (the memory interface's line read): the beat of the request
        // address, then the following ones, wrapping at the 64-byte line boundary
        resp_data_q <= code_beat({line_q[id][$bits(paddr_t)-1:6],
                                  2'(line_q[id][5:4] + 2'(beat_q[id])), 4'b0000});
        resp_last_q <= beat_q[id] == 3;
        beat_q[id] <= beat_q[id] + 1;
        if (beat_q[id] == 3) busy[id] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MOP pointer table model: a pointer per block and position, in the cycle after IF0
  // ---------------------------------------------------------------------------
  vaddr_t mpt_addr_q;

  function automatic mop_ptr_t mop_of(vaddr_t block, int unsigned pos);
    longint unsigned h;
    h = (block >> 4) * 64'h9E37_79B9_7F4A_7C15 + 64'(pos) * 64'hBF58_476D_1CE4_E5B9;
    return mop_ptr_t'(h >> 40);
  endfunction

  always @(posedge clk) if (mpt_if.rd_valid) mpt_addr_q <= mpt_if.rd_vaddr;
  for (genvar i = 0; i < FETCH_PARCELS; i++) begin : g_mpt
    assign mpt_if.rd_ptr[i] = mop_of(mpt_addr_q, i);
  end

  // ---------------------------------------------------------------------------
  // Back end
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned due;
    br_resolve_t res;
  } pending_res_t;

  typedef struct {
    int unsigned due;
    ftq_idx_t ftq_idx;
  } commit_t;

  vaddr_t arch_pc;
  vaddr_t arch_stack[$];
  bit wrong_path;
  pending_res_t res_q[$];
  commit_t commit_q[$];
  ftq_idx_t last_committed;
  bit have_committed;
  int unsigned trap_due;
  vaddr_t trap_pc;
  bit trap_fence;
  int unsigned ready_pct;
  int unsigned flush_permille;
  int unsigned fence_permille;
  int unsigned kill_cycle;
  bit measure_latency;
  int unsigned min_latency;
  // Counts
  int unsigned n_insn;
  int unsigned n_cfi;
  int unsigned n_mispredict;
  int unsigned n_straddle;
  int unsigned n_fault;
  int unsigned n_fault_second;
  int unsigned n_fence;
  int unsigned n_flush;
  int unsigned n_miss_events;
  int unsigned n_prefetch_events;
  int unsigned n_btb_miss_events;
  int unsigned miss_kind[6];
  int unsigned exec_kind[6];
  int unsigned miss_target;
  int unsigned n_ret_matched;
  int unsigned n_ret_matched_miss;

  function automatic cfi_type_e cfi_of(kind_e k);
    case (k)
      K_COND: return CFI_BRANCH;
      K_JAL: return CFI_JAL;
      K_CALL: return CFI_CALL;
      K_RET: return CFI_RET;
      default: return CFI_JALR;
    endcase
  endfunction

  function automatic logic cond_outcome(int unsigned p);
    unique case (pattern[p])
      0: return 1'b1;
      1: return 1'b0;
      2: return execs[p][0];
      3: return (execs[p] % 4) != 3;
      default: return rng_chance(rng, 50);
    endcase
  endfunction

  // Execute the correct-path instruction of decode slot i
  task automatic execute_slot(int unsigned i, fetch_slot_t s);
    int unsigned p;
    logic [31:0] bits;
    bit len32;
    bit fault;
    bit second;
    bit ret_matched;
    ret_matched = 1'b0;
    p = int'((s.pc - CODE_BASE) >> 1);
    if (s.pc != arch_pc) begin
      tb_fail($sformatf("cycle %0d: slot pc %h, program at %h", cycle, s.pc, arch_pc));
    end
    len32 = is_len32[p];
    fault = in_fault_page(p);
    second = !fault && len32 && in_fault_page(p + 1);
    // The pc read back from the FTQ entry
    if (cm_rd.rd_block_pc[i] + vaddr_t'(2 * s.ftq_offset) != s.pc) begin
      tb_fail($sformatf(
              "cycle %0d: FTQ entry %0d gives pc %h for %h",
              cycle,
              s.ftq_idx,
              cm_rd.rd_block_pc[i] + vaddr_t'(2 * s.ftq_offset),
              s.pc
              ));
    end
    if (fault || second) begin
      if (!s.exc.valid || s.exc.code != EXC_INSN_PAGE_FAULT || s.exc.second_parcel != second) begin
        tb_fail($sformatf("cycle %0d: fault at %h not delivered (exc %b)", cycle, s.pc, s.exc));
      end
      n_fault++;
      if (second) n_fault_second++;
      // Trap: flush a few cycles later to a handler
      wrong_path = 1'b1;
      trap_due = cycle + rng_range(rng, 2, 8);
      trap_pc = CODE_BASE + vaddr_t'(2 * random_start());
      trap_fence = 1'b0;
      return;
    end
    bits = len32 ? {code[p+1], code[p]} : {16'd0, code[p]};
    if (s.exc.valid || s.insn != bits || s.is_rvc != !len32 || s.mop_ptr != mop_of(
            {s.pc[63:4], 4'd0}, int'(s.pc[3:1])
        )) begin
      tb_fail($sformatf(
              "cycle %0d: slot %h has bits %h rvc %0d exc %b mop %b, expected %h",
              cycle,
              s.pc,
              s.insn,
              s.is_rvc,
              s.exc,
              s.mop_ptr,
              bits
              ));
    end
    if (len32 && s.pc[3:1] == 3'd7) n_straddle++;
    n_insn++;
    commit_q.push_back('{cycle + rng_range(rng, 2, 12), s.ftq_idx});
    if (kind[p] == K_NONE) begin
      if (s.pred_taken) tb_fail($sformatf("cycle %0d: %h predicted taken", cycle, s.pc));
      arch_pc = s.pc + (len32 ? 64'd4 : 64'd2);
    end else begin
      br_resolve_t r;
      logic taken;
      vaddr_t tgt;
      vaddr_t fall;
      fall = s.pc + (len32 ? 64'd4 : 64'd2);
      taken = 1'b1;
      tgt = target[p];
      unique case (kind[p])
        K_COND: taken = cond_outcome(p);
        K_CALL: begin
          arch_stack.push_back(fall);
          if (arch_stack.size() > 30) void'(arch_stack.pop_front());
        end
        K_RET: begin
          ret_matched = arch_stack.size() != 0;
          if (ret_matched) tgt = arch_stack.pop_back();
        end
        K_JALR: if (rng_chance(rng, 25)) tgt = CODE_BASE + vaddr_t'(2 * random_start());
        default: ;
      endcase
      execs[p]++;
      if (kind[p] == K_RET && ret_matched) begin
        n_ret_matched++;
        if ((taken != s.pred_taken) || (taken && cm_rd.rd_next_pc[i] != tgt)) n_ret_matched_miss++;
      end
      r = '0;
      r.valid = 1'b1;
      r.ftq_idx = s.ftq_idx;
      r.ftq_offset = s.ftq_offset;
      r.is_rvc = !len32;
      r.cfi_type = cfi_of(kind[p]);
      r.taken = taken;
      r.target = tgt;
      r.mispredict = (taken != s.pred_taken) || (taken && cm_rd.rd_next_pc[i] != tgt);
      res_q.push_back('{cycle + rng_range(rng, 1, 10), r});
      n_cfi++;
      arch_pc = taken ? tgt : fall;
      if (r.mispredict) begin
        wrong_path = 1'b1;
        n_mispredict++;
        miss_kind[kind[p]]++;
        if (taken == s.pred_taken) miss_target++;
      end
      exec_kind[kind[p]]++;
    end
  endtask

  task automatic idle_inputs();
    branch_if.resolve = '0;
    branch_if.kill = '0;
    branch_if.kill_resolve = '0;
    flush_if.valid = 1'b0;
    flush_if.fence_i = 1'b0;
    commit_if.ftq_release = 1'b0;
  endtask

  task automatic run_cycles(int unsigned n);
    for (int unsigned c = 0; c < n; c++) begin
      bit do_kill;
      br_resolve_t kill_r;
      int sent;
      idle_inputs();
      do_kill = 1'b0;
      // Flush: a trap, a refetch or a fence.i with new code at the pc
      if (trap_due == cycle) begin
        flush_if.valid = 1'b1;
        flush_if.kind = trap_fence ? FLUSH_REFETCH : FLUSH_TRAP;
        flush_if.pc = trap_pc;
        flush_if.fence_i = trap_fence;
        arch_pc = trap_pc;
        wrong_path = 1'b0;
        res_q.delete();
        commit_q.delete();
        have_committed = 1'b0;
        arch_stack.delete();
        trap_due = 0;
        n_flush++;
        if (trap_fence) n_fence++;
      end else if (trap_due == 0 && !wrong_path) begin
        if (rng_range(rng, 0, 9999) < fence_permille) begin
          // New code from the next instruction on, then fence.i
          int unsigned p0;
          p0 = int'((arch_pc - CODE_BASE) >> 1);
          if (p0 + 200 < PARCELS - 2 && !in_fault_page(
                  p0 + 200
              ) && !(p0 < FAULT_PAGE * 2048 && p0 + 200 > FAULT_PAGE * 2048 - 8)) begin
            int unsigned p1;
            p1 = p0 + 150;
            while (!is_start[p1]) p1++;
            write_code(p0, p1, 18);
            draw_targets(p0, p1);
            trap_due = cycle + 1;
            trap_pc = arch_pc;
            trap_fence = 1'b1;
            wrong_path = 1'b1;
          end
        end else if (rng_range(rng, 0, 9999) < flush_permille) begin
          trap_due = cycle + 1;
          trap_pc = arch_pc;
          trap_fence = 1'b0;
          wrong_path = 1'b1;
        end
      end
      // Resolutions whose time has come, at most two; a misprediction kills next cycle
      sent = 0;
      while (!flush_if.valid && sent < 2 && res_q.size() != 0 && res_q[0].due <= cycle) begin
        pending_res_t pr;
        pr = res_q.pop_front();
        branch_if.resolve[sent] = pr.res;
        sent++;
        if (pr.res.mispredict) begin
          do_kill = 1'b1;
          kill_r = pr.res;
          break;
        end
      end
      // Commit and FTQ release
      while (!flush_if.valid && commit_q.size() != 0 && commit_q[0].due <= cycle) begin
        last_committed = commit_q[0].ftq_idx;
        have_committed = 1'b1;
        void'(commit_q.pop_front());
      end
      if (!flush_if.valid && (commit_q.size() != 0 || have_committed)) begin
        commit_if.ftq_release = 1'b1;
        commit_if.ftq_release_idx = (commit_q.size() != 0) ? commit_q[0].ftq_idx : last_committed;
      end
      fetch_if.ready = rng_chance(rng, ready_pct);
      #0.5ns;
      // Decode slots of this cycle, each with its FTQ entry
      for (int i = 0; i < int'(W); i++) cm_rd.rd_idx[i] = fetch_if.slot[i].ftq_idx;
      #0.5ns;
      if (fetch_if.ready && !flush_if.valid) begin
        for (int i = 0; i < int'(W); i++) begin
          if (!fetch_if.valid[i]) break;
          if (measure_latency && kill_cycle != 0 && !wrong_path) begin
            if (cycle - kill_cycle < min_latency) min_latency = cycle - kill_cycle;
            kill_cycle = 0;
          end
          if (!wrong_path) execute_slot(i, fetch_if.slot[i]);
        end
      end
      n_miss_events += int'(perf_if.frontend.icache_miss);
      n_prefetch_events += int'(perf_if.frontend.icache_prefetch);
      n_btb_miss_events += int'(perf_if.frontend.btb_miss_taken);
      @(posedge clk);
      #0.1ns;
      if (do_kill) begin
        // Kill in the cycle after the resolution
        idle_inputs();
        branch_if.kill.valid = 1'b1;
        branch_if.kill_resolve = kill_r;
        wrong_path = 1'b0;
        // Resolutions of older transfers may still come; the wrong path sent none
        kill_cycle = cycle;
        #1ns;
        if (fetch_if.valid != '0) tb_fail("valid decode slot in the kill cycle");
        n_miss_events += int'(perf_if.frontend.icache_miss);
        n_prefetch_events += int'(perf_if.frontend.icache_prefetch);
        n_btb_miss_events += int'(perf_if.frontend.btb_miss_taken);
        @(posedge clk);
        #0.1ns;
      end
    end
  endtask

  initial begin : p_main
    int unsigned start_cycle;
    int unsigned start_insn;
    real rate;
    rng = SEED;
    {n_insn, n_cfi, n_mispredict, n_straddle, n_fault, n_fault_second, n_fence, n_flush} = '0;
    {n_miss_events, n_prefetch_events, n_btb_miss_events, miss_target} = '0;
    {n_ret_matched, n_ret_matched_miss} = '0;
    for (int k = 0; k < 6; k++) begin
      miss_kind[k] = 0;
      exec_kind[k] = 0;
    end
    csr_if.mwhctl = '1;
    csr_if.priv = PRIV_M;
    csr_if.ld_st_priv = PRIV_M;
    csr_if.sum = 1'b0;
    csr_if.mxr = 1'b0;
    csr_if.satp = '0;
    exe_rd.rd_idx = '0;
    dec_rd.rd_idx = '0;
    rn_rd.rd_idx = '0;
    cm_rd.rd_idx = '0;
    commit_if.slot = '0;
    commit_if.head = '0;
    commit_if.head_valid = 1'b0;
    commit_if.sq_empty = 1'b1;
    commit_if.ftq_release_idx = '0;
    flush_if.kind = FLUSH_TRAP;
    flush_if.pc = '0;
    idle_inputs();
    fetch_if.ready = 1'b0;
    for (int i = 0; i < PARCELS + 2; i++) is_start[i] = 1'b0;
    for (int i = 0; i < PARCELS + 2; i++) target[i] = CODE_BASE;
    write_code(0, PARCELS - 2, 16);
    close_region(PARCELS, 0);
    // A 32-bit instruction whose second half is the first parcel of the fault page
    begin
      int unsigned a;
      int unsigned b;
      a = FAULT_PAGE * 2048 - 60;
      while (!is_start[a]) a++;
      b = FAULT_PAGE * 2048 + 30;
      while (!is_start[b]) b++;
      write_code(a, FAULT_PAGE * 2048 - 1, 16);
      is_start[FAULT_PAGE*2048-1] = 1'b1;
      is_len32[FAULT_PAGE*2048-1] = 1'b1;
      kind[FAULT_PAGE*2048-1] = K_NONE;
      code[FAULT_PAGE*2048-1] = 16'h0013;
      code[FAULT_PAGE*2048] = 16'h0000;
      is_start[FAULT_PAGE*2048] = 1'b0;
      write_code(FAULT_PAGE * 2048 + 1, b, 16);
    end
    draw_targets(0, PARCELS - 2);
    code[PARCELS] = 16'h0001;
    code[PARCELS+1] = 16'h0001;
    resident = '0;
    trap_due = 0;
    wrong_path = 1'b0;
    have_committed = 1'b0;
    kill_cycle = 0;
    min_latency = 1000;
    measure_latency = 1'b1;
    ready_pct = 80;
    flush_permille = 20;
    fence_permille = 2;
    tlb_miss_permille = 2;
    arch_pc = BOOT;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1ns;
    rst_n = 1'b1;
    run_cycles(RUN_CYCLES);
    $display("instructions %0d control transfers %0d mispredicts %0d straddles %0d", n_insn, n_cfi,
             n_mispredict, n_straddle);
    $display("faults %0d (%0d second half) flushes %0d fence.i %0d", n_fault, n_fault_second,
             n_flush, n_fence);
    $display("perf: icache misses %0d prefetches %0d btb misses %0d", n_miss_events,
             n_prefetch_events, n_btb_miss_events);
    $display("kill to first correct-path slot: %0d cycles at least", min_latency);
    for (int k = 1; k < 6; k++)
    $display("kind %0d executed %0d mispredicted %0d", k, exec_kind[k], miss_kind[k]);
    $display("target mispredicts %0d; returns with a call %0d, mispredicted %0d", miss_target,
             n_ret_matched, n_ret_matched_miss);
    if (min_latency != 4) tb_fail($sformatf("kill to decode in %0d cycles, not 4", min_latency));
    if (n_insn < 20000 || n_mispredict < 1000 || n_straddle < 500 || n_fault_second < 3 ||
        n_fault - n_fault_second < 3 ||
        n_fence < 5 || n_miss_events == 0 || n_prefetch_events == 0 || n_btb_miss_events == 0)
    begin
      tb_fail("not every event class was reached");
    end

    // Straight code: fetch rate with no back-pressure, a 1 KiB loop without other transfers
    write_code(0, 510, 0);
    draw_targets(0, 510);
    close_region(512, 0);
    ready_pct = 100;
    flush_permille = 0;
    fence_permille = 0;
    tlb_miss_permille = 0;
    trap_due = cycle + 2;
    trap_pc = CODE_BASE;
    trap_fence = 1'b1;
    wrong_path = 1'b1;
    run_cycles(1500);
    start_cycle = cycle;
    start_insn = n_insn;
    run_cycles(1000);
    rate = real'(n_insn - start_insn) / real'(cycle - start_cycle);
    $display("straight code: %0.2f instructions a cycle, decode width %0d", rate, W);
    if (rate < 0.9 * W) tb_fail($sformatf("straight-code fetch rate %0.2f", rate));
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
