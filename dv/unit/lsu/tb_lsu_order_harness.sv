// tb_lsu_order_harness: directed memory-ordering scenarios for one wh_lsu configuration.
//
// The bench plays dispatch, the scheduler (issue order and timing chosen per scenario),
// the ROB (commit, refetch flush at a load with an ordering-violation record) and simple
// deterministic stand-ins for the DTLB (every request answered in the next cycle from the
// bench's page map, tb_lsu_pkg) and the D-cache (every load hits on the memory image;
// every drained store is taken at once and done in the next cycle). The checker is bound.
// Scenarios (expected results from the load-store unit chapter, not from the design):
//   A a load that passed an older store of unknown address and read the cache gets an
//     ordering-violation record when the store writes an overlapping address, no later
//     than the store's completion; perf order_violation pulses; refetch flush.
//   B the same load and store (the same static PCs; the predictor is indexed by PC) again,
//     in two dispatch groups and in one: the LSU sends the scheduler a hold of the load
//     (stset_hold naming the store's SQ index, DS + 2) and, as this bench issues the load
//     anyway, holds it itself (no value, ld_resolve replay) until the store's address is
//     known (st_addr to the scheduler), then forwards the store's data; no record; perf
//     load_wait_store counts both holds.
//   C with mwhctl.store_set_en = 0 the pair violates again (no hold).
//   D no record for: other bytes of the doubleword, the same page offset on another
//     physical page, forwarding from a store younger than the late store; a record for
//     forwarding from a store older than it.
//   E a load in TR in the store's WB cycle (its SQ search cannot see the address) is
//     replayed and forwards the store's data; no record.
//   F after the periodic SSIT clear (65,536 cycles) the trained pair is no longer held.
module tb_lsu_order_harness #(
  parameter int unsigned CONFIG = 0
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
  localparam int SSIT_CLEAR_CYCLES = 65536;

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

  // ---------------------------------------------------------------------------
  // Memory image and deterministic DTLB and D-cache stand-ins
  // ---------------------------------------------------------------------------
  longint unsigned mem[longint unsigned];  // doubleword index -> value
  int cycle;

  function automatic longint unsigned mem_rd(longint unsigned pa);
    longint unsigned k;
    k = pa >> 3;
    return mem.exists(k) ? mem[k] : (64'hA5A5_0000_0000_0000 | (k << 3));
  endfunction

  task automatic mem_wr(longint unsigned pa, longint unsigned data, logic [7:0] mask);
    longint unsigned v;
    v = mem_rd(pa);
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) v[8*b+:8] = data[8*b+:8];
    end
    mem[pa>>3] = v;
  endtask

  always @(posedge clk) begin : p_models
    xlate_t x;
    if (!rst_n) begin
      dtlb_if.resp_valid <= 1'b0;
      dc_ld_if.resp_valid <= 1'b0;
      dc_st_if.done <= 1'b0;
    end else begin
      // DTLB: every request answered in the next cycle, never a miss
      x = translate(dtlb_if.req_vaddr);
      dtlb_if.resp_valid <= dtlb_if.req_valid;
      dtlb_if.resp_miss <= 1'b0;
      dtlb_if.resp_paddr <= paddr_t'(x.pa);
      dtlb_if.resp_io <= x.io;
      dtlb_if.resp_exc_valid <= x.fault;
      dtlb_if.resp_exc_code <= EXC_LOAD_PAGE_FAULT;
      // D-cache load port: every request hits on the memory image
      x = translate(dc_ld_if.req_vaddr);
      dc_ld_if.resp_valid <= dc_ld_if.req_valid;
      dc_ld_if.resp_hit <= 1'b1;
      dc_ld_if.resp_data <= dc_ld_if.req_valid ? mem_rd(x.pa) : '0;
      // Drain: every store taken at once, done in the next cycle
      if (dc_st_if.req_valid) begin
        mem_wr(64'(dc_st_if.req_paddr), dc_st_if.req_data, dc_st_if.req_mask);
      end
      dc_st_if.done <= dc_st_if.req_valid;
    end
  end

  assign dtlb_if.walk_done = 1'b0;
  assign dtlb_if.resp_dirty_wait = 1'b0;
  assign dc_ld_if.resp_miss = 1'b0;
  assign dc_ld_if.resp_mshr = '0;
  assign dc_ld_if.resp_replay = 1'b0;
  assign dc_ld_if.resp_cause = REPLAY_NONE;
  assign dc_ld_if.resp_err = 1'b0;
  assign dc_ld_if.refill_valid = 1'b0;
  assign dc_ld_if.refill_mshr = '0;
  assign dc_st_if.req_ready = 1'b1;
  assign dc_hd_if.req_ready = 1'b0;
  assign dc_hd_if.resp_valid = 1'b0;
  assign dc_hd_if.resp_rdata = '0;
  assign dc_hd_if.resp_err = 1'b0;
  assign dc_hd_if.evict_valid = 1'b0;
  assign dc_hd_if.evict_line = '0;

  // ---------------------------------------------------------------------------
  // Observation: results and completions of the cycle that ends at each edge
  // ---------------------------------------------------------------------------
  longint unsigned wb_value[int];  // pdst (= ROB index) -> value written
  int wb_count[int];
  int wb_cycle[int];
  int wakeup_count[int];
  int comp_cycle[int];  // ROB index -> cycle of its (first) load or store completion
  int ov_cycle[int];  // ROB index -> cycle of its ordering-violation record
  int n_ov_event;
  int n_wait_event;
  int hold_sq[int];        // store-set holds sent: load ROB index -> store SQ index
  int st_addr_seen[int];   // store address writes reported: SQ index -> cycle
  int n_replay;

  always @(posedge clk) begin : p_observe
    complete_t c;
    if (!rst_n) begin
      cycle <= 0;
      n_ov_event <= 0;
      n_wait_event <= 0;
      n_replay <= 0;
    end else begin
      cycle <= cycle + 1;
      if (issue_if.ld_wb.valid) begin
        int p;
        p = int'(issue_if.ld_wb.pdst);
        wb_value[p] = issue_if.ld_wb.data;
        wb_count[p] = wb_count.exists(p) ? wb_count[p] + 1 : 1;
        wb_cycle[p] = cycle;
      end
      if (wakeup_if.lsu_wakeup.valid) begin
        int p;
        p = int'(wakeup_if.lsu_wakeup.tag);
        wakeup_count[p] = wakeup_count.exists(p) ? wakeup_count[p] + 1 : 1;
      end
      if (wakeup_if.ld_resolve.valid && wakeup_if.ld_resolve.replay) n_replay <= n_replay + 1;
      c = complete_if.load;
      if (c.valid && c.order_violation) begin
        if (ov_cycle.exists(int'(c.rob_idx))) fail("two ordering-violation records");
        ov_cycle[int'(c.rob_idx)] = cycle;
      end else if (c.valid && !comp_cycle.exists(int'(c.rob_idx))) begin
        comp_cycle[int'(c.rob_idx)] = cycle;
      end
      c = complete_if.store;
      if (c.valid && !comp_cycle.exists(int'(c.rob_idx))) comp_cycle[int'(c.rob_idx)] = cycle;
      if (perf_if.lsu.order_violation) n_ov_event <= n_ov_event + 1;
      n_wait_event <= n_wait_event + int'(perf_if.lsu.load_wait_store);
      // Scheduler-side store-set interface
      for (int k = 0; k < W; k++) begin
        if (wakeup_if.stset_hold[k].valid) begin
          hold_sq[int'(wakeup_if.stset_hold[k].rob_idx)] = int'(wakeup_if.stset_hold[k].sq_idx);
        end
      end
      if (wakeup_if.st_addr.valid) st_addr_seen[int'(wakeup_if.st_addr.sq_idx)] = cycle;
    end
  end

  task automatic fail(string msg);
    $display("TEST FAILED: tb_lsu_order config %0d cycle %0d: %s", CONFIG, cycle, msg);
    $fatal(1);
  endtask

  // ---------------------------------------------------------------------------
  // Driving: dispatch, issue, commit, flush (inputs change at the falling edge)
  // ---------------------------------------------------------------------------
  typedef struct {
    bit is_load;
    int rob;
    int lq;
    int sq;         // load: SQ index of the next store; store: its SQ entry
    longint unsigned pc;  // static PC (store-set predictor index)
    longint unsigned va;
    mem_size_e size;
    longint unsigned data;
  } op_t;

  int rob_tail;
  int lq_tail;
  int sq_tail;
  int lq_head;
  int sq_commit;
  int rob_head;

  task automatic idle(int n);
    repeat (n) @(negedge clk);
  endtask

  // blk and off name a static instruction: PC = CODE_BASE + 16 * blk + 2 * off
  localparam longint unsigned CODE_BASE = 64'h8000_4000;

  function automatic op_t new_op(bit is_load, int blk, int off, longint unsigned va,
                                 mem_size_e size, longint unsigned data);
    op_t o;
    o.is_load = is_load;
    o.rob = rob_tail;
    o.lq = lq_tail;
    o.sq = sq_tail;
    o.pc = CODE_BASE + 64'(16 * blk) + 64'(2 * off);
    o.va = va;
    o.size = size;
    o.data = data;
    rob_tail = (rob_tail + 1) % NROB;
    if (is_load) lq_tail = (lq_tail + 1) % NLQ;
    else sq_tail = (sq_tail + 1) % NSQ;
    return o;
  endfunction

  // One dispatch group, in program order (at most W operations)
  task automatic dispatch(op_t ops[$]);
    lsq_alloc_t [W-1:0] e;
    logic [W-1:0] v;
    if (ops.size() > W) fail("dispatch group wider than the configuration");
    e = '0;
    v = '0;
    foreach (ops[k]) begin
      v[k] = 1'b1;
      e[k].is_load = ops[k].is_load;
      e[k].is_store = !ops[k].is_load;
      e[k].mem_op = ops[k].is_load ? MEM_LOAD : MEM_STORE;
      e[k].mem_size = ops[k].size;
      e[k].rob_idx = rob_idx_t'(ops[k].rob);
      e[k].lq_idx = lq_idx_t'(ops[k].lq);
      e[k].sq_idx = sq_idx_t'(ops[k].sq);
      e[k].ssp_pc = ssp_pc_t'(ops[k].pc >> 1);
    end
    alloc_if.valid = v;
    alloc_if.entry = e;
    @(negedge clk);
    alloc_if.valid = '0;
  endtask

  task automatic issue_load(op_t o);
    exe_uop_t u;
    u = '0;
    u.fu = FU_LOAD;
    u.mem_size = o.size;
    u.imm = 32'd8;
    u.pdst = preg_t'(o.rob);
    u.pdst_valid = 1'b1;
    u.rob_idx = rob_idx_t'(o.rob);
    u.lq_idx = lq_idx_t'(o.lq);
    u.sq_idx = sq_idx_t'(o.sq);
    issue_if.ld_valid = 1'b1;
    issue_if.ld_uop = u;
    issue_if.ld_base = o.va - 8;
    issue_if.ld_slot = '0;
    @(negedge clk);
    issue_if.ld_valid = 1'b0;
  endtask

  task automatic issue_store(op_t o);
    exe_uop_t u;
    u = '0;
    u.fu = FU_STORE;
    u.op.mem = MEM_STORE;
    u.mem_size = o.size;
    u.imm = 32'd16;
    u.rob_idx = rob_idx_t'(o.rob);
    u.sq_idx = sq_idx_t'(o.sq);
    issue_if.st_valid = 1'b1;
    issue_if.st_uop = u;
    issue_if.st_base = o.va - 16;
    issue_if.st_addr_computed = 1'b0;
    issue_if.st_data_valid = 1'b1;
    issue_if.st_data = o.data;
    @(negedge clk);
    issue_if.st_valid = 1'b0;
    issue_if.st_data_valid = 1'b0;
  endtask

  // Retire the given operations (the next ones in ROB order) in one cycle
  task automatic commit(op_t ops[$]);
    commit_slot_t [W-1:0] s;
    s = '0;
    foreach (ops[k]) begin
      if (ops[k].rob != rob_head) fail($sformatf("commit of rob %0d out of order", ops[k].rob));
      s[k].valid = 1'b1;
      s[k].rob_idx = rob_idx_t'(ops[k].rob);
      s[k].is_load = ops[k].is_load;
      s[k].is_store = !ops[k].is_load;
      s[k].lq_idx = lq_idx_t'(ops[k].lq);
      s[k].sq_idx = sq_idx_t'(ops[k].sq);
      rob_head = (rob_head + 1) % NROB;
      if (ops[k].is_load) lq_head = (lq_head + 1) % NLQ;
      else sq_commit = (sq_commit + 1) % NSQ;
    end
    commit_if.slot = s;
    commit_if.head = rob_ptr_t'(ops[0].rob);
    commit_if.head_valid = 1'b1;
    @(negedge clk);
    commit_if.slot = '0;
  endtask

  // Refetch flush at the ROB head (a load with an ordering-violation record)
  task automatic flush_refetch();
    flush_if.valid = 1'b1;
    flush_if.kind = FLUSH_REFETCH;
    @(negedge clk);
    flush_if.valid = 1'b0;
    rob_tail = rob_head;
    lq_tail = lq_head;
    sq_tail = sq_commit;
  endtask

  task automatic set_store_set(bit en);
    csr_if.mwhctl = '{default: 1'b1, store_set_en: en};
    // No debug trigger: the scenarios have no breakpoints
    csr_if.trig = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Expected values and checks
  // ---------------------------------------------------------------------------
  function automatic longint unsigned load_value(op_t l);
    xlate_t x;
    x = translate(l.va);
    return extract(mem_rd(x.pa), x.pa, l.size, 1'b0);
  endfunction

  // Value of load l when it takes the bytes of store s (s covers l)
  function automatic longint unsigned fwd_value(op_t l, op_t s);
    longint unsigned dw;
    longint unsigned sdw;
    byte unsigned m;
    xlate_t xl;
    xlate_t xs;
    xl = translate(l.va);
    xs = translate(s.va);
    dw = mem_rd(xl.pa);
    sdw = s.data << (8 * (xs.pa & 7));
    m = size_mask(xs.pa, s.size);
    for (int b = 0; b < 8; b++) begin
      if (m[b]) dw[8*b+:8] = sdw[8*b+:8];
    end
    return extract(dw, xl.pa, l.size, 1'b0);
  endfunction

  task automatic expect_value(op_t l, longint unsigned v, string what);
    if (!wb_count.exists(l.rob) || wb_count[l.rob] != 1) begin
      fail($sformatf(
           "%s: load rob %0d wrote %0d times",
           what,
           l.rob,
           wb_count.exists(
               l.rob
           ) ? wb_count[l.rob] : 0
           ));
    end
    if (wb_value[l.rob] != v) begin
      fail($sformatf("%s: load rob %0d value %h, expected %h", what, l.rob, wb_value[l.rob], v));
    end
  endtask

  task automatic expect_ov(op_t l, op_t s, string what);
    if (!ov_cycle.exists(l.rob)) fail($sformatf("%s: no ordering-violation record", what));
    if (!comp_cycle.exists(s.rob)) fail($sformatf("%s: no store completion", what));
    if (ov_cycle[l.rob] > comp_cycle[s.rob]) begin
      fail($sformatf(
           "%s: record in cycle %0d after the store's completion in %0d",
           what,
           ov_cycle[l.rob],
           comp_cycle[s.rob]
           ));
    end
  endtask

  task automatic expect_no_ov(op_t l, string what);
    if (ov_cycle.exists(l.rob)) fail($sformatf("%s: unexpected ordering-violation record", what));
  endtask

  task automatic clear_records();
    wb_value.delete();
    wb_count.delete();
    wb_cycle.delete();
    wakeup_count.delete();
    comp_cycle.delete();
    ov_cycle.delete();
    hold_sq.delete();
    st_addr_seen.delete();
  endtask

  // Wait until every committed store has drained
  task automatic drain();
    int n;
    n = 0;
    while (!commit_if.sq_empty) begin
      @(negedge clk);
      if (++n > 200) fail("committed stores do not drain");
    end
    idle(2);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  localparam longint unsigned VA0 = VA_BASE + 64'h100;  // page 0 -> 0x8000_0100
  localparam longint unsigned VA2 = VA_BASE + 64'h2100;  // page 2 -> 0x8000_1100, same offset

  // A store of unknown address S, then a younger load L of the same doubleword that issues
  // first; returns with both executed (L before S)
  task automatic pair_load_first(int fs, int fl, longint unsigned data, output op_t s,
                                 output op_t l);
    s = new_op(0, fs, 1, VA0, MEM_SIZE_D, data);
    l = new_op(1, fl, 2, VA0 + 4, MEM_SIZE_W, 0);
    dispatch('{s, l});
    idle(3);  // the store-set prediction is in the LQ from DS + 3
    issue_load(l);
    idle(6);
    issue_store(s);
    idle(8);
  endtask

  task automatic run();
    op_t s;
    op_t l;
    op_t f;
    longint unsigned v;
    int w0;

    // --- A: violation, record no later than the store's completion, refetch flush
    clear_records();
    v = 0;
    pair_load_first(5, 9, 64'h1111_2222_3333_4444, s, l);
    v = load_value(l);  // the cache value the load read (the store has not drained)
    expect_value(l, v, "A");
    expect_ov(l, s, "A");
    if (n_ov_event != 1) fail($sformatf("A: %0d order_violation events", n_ov_event));
    commit('{s});
    flush_refetch();
    drain();

    // --- B: the same pair is held until the store's address is known, then forwards;
    // B1 with the store and the load in two dispatch groups (the load reads the LFST), B2 in
    // one group (the load takes the older store of its group)
    for (int g = 0; g < 2; g++) begin
      clear_records();
      w0 = n_replay;
      s = new_op(0, 5, 1, VA0, MEM_SIZE_D, 64'h5555_6666_7777_8888 + 64'(g));
      l = new_op(1, 9, 2, VA0 + 4, MEM_SIZE_W, 0);
      if (g == 0) begin
        dispatch('{s});
        dispatch('{l});
      end else begin
        dispatch('{s, l});
      end
      idle(3);
      issue_load(l);
      idle(8);
      if (wb_count.exists(l.rob)) fail($sformatf("B%0d: a held load wrote its register", g + 1));
      if (n_wait_event != 2 * (g + 1)) begin
        fail($sformatf("B%0d: %0d load_wait_store events", g + 1, n_wait_event));
      end
      if (!hold_sq.exists(l.rob) || (hold_sq[l.rob] != s.sq)) begin
        fail($sformatf("B%0d: no store-set hold of the load naming the store", g + 1));
      end
      if (st_addr_seen.exists(s.sq)) fail($sformatf("B%0d: store address reported early", g + 1));
      if (n_replay != w0 + 1)
        fail($sformatf("B%0d: no ld_resolve replay for the held load", g + 1));
      issue_store(s);
      idle(8);
      if (!st_addr_seen.exists(s.sq)) fail($sformatf("B%0d: store address not reported", g + 1));
      expect_value(l, fwd_value(l, s), "B");
      if (!wakeup_count.exists(l.rob)) fail("B: no lsu_wakeup for the re-executed load");
      expect_no_ov(l, "B");
      commit('{s});
      commit('{l});
      drain();
    end

    // --- G: a load at another static PC (not trained) with the same store is not held
    clear_records();
    w0 = n_wait_event;
    pair_load_first(5, 11, 64'h2222_4444_6666_8888, s, l);
    if (n_wait_event != w0) fail("G: a load at an untrained PC was held");
    if (hold_sq.exists(l.rob)) fail("G: a store-set hold of a load at an untrained PC");
    expect_ov(l, s, "G");
    commit('{s});
    flush_refetch();
    drain();

    // --- C: predictor disabled: the same pair violates again
    set_store_set(0);
    clear_records();
    pair_load_first(5, 9, 64'h9999_AAAA_BBBB_CCCC, s, l);
    expect_ov(l, s, "C");
    if (n_wait_event != 4) fail("C: a load was held with the predictor disabled");
    commit('{s});
    flush_refetch();
    drain();
    set_store_set(1);

    // --- D1: the store writes other bytes of the doubleword: no record
    clear_records();
    s = new_op(0, 12, 1, VA0, MEM_SIZE_W, 64'h0BAD_0BAD);
    l = new_op(1, 13, 2, VA0 + 4, MEM_SIZE_W, 0);
    dispatch('{s, l});
    idle(3);
    issue_load(l);
    idle(6);
    v = load_value(l);
    issue_store(s);
    idle(8);
    expect_value(l, v, "D1");
    expect_no_ov(l, "D1");
    commit('{s});
    commit('{l});
    drain();

    // --- D2: the same page offset on another physical page: no record
    clear_records();
    s = new_op(0, 14, 1, VA2, MEM_SIZE_D, 64'h0123_4567_89AB_CDEF);
    l = new_op(1, 15, 2, VA0, MEM_SIZE_D, 0);
    dispatch('{s, l});
    idle(3);
    issue_load(l);
    idle(6);
    v = load_value(l);
    issue_store(s);
    idle(8);
    expect_value(l, v, "D2");
    expect_no_ov(l, "D2");
    commit('{s});
    commit('{l});
    drain();

    // --- D3: the load forwards from a store F younger than the late store S: no record
    clear_records();
    s = new_op(0, 16, 1, VA0, MEM_SIZE_D, 64'hDEAD_DEAD_DEAD_DEAD);
    f = new_op(0, 17, 2, VA0, MEM_SIZE_D, 64'hFEED_FACE_CAFE_BEEF);
    dispatch('{s, f});
    l = new_op(1, 18, 3, VA0 + 4, MEM_SIZE_W, 0);
    dispatch('{l});
    idle(3);
    issue_store(f);
    idle(6);
    issue_load(l);
    idle(6);
    issue_store(s);
    idle(8);
    expect_value(l, fwd_value(l, f), "D3");
    expect_no_ov(l, "D3");
    commit('{s, f});
    commit('{l});
    drain();

    // --- D4: the load forwards from a store F older than the late store S: record
    clear_records();
    f = new_op(0, 19, 1, VA0, MEM_SIZE_D, 64'h0F0F_0F0F_0F0F_0F0F);
    s = new_op(0, 20, 2, VA0, MEM_SIZE_D, 64'h7070_7070_7070_7070);
    dispatch('{f, s});
    l = new_op(1, 21, 3, VA0 + 4, MEM_SIZE_W, 0);
    dispatch('{l});
    idle(3);
    issue_store(f);
    idle(6);
    issue_load(l);
    idle(6);
    expect_value(l, fwd_value(l, f), "D4");
    issue_store(s);
    idle(8);
    expect_ov(l, s, "D4");
    commit('{f, s});
    flush_refetch();
    drain();

    // --- E: the load is in TR while the store is in WB: replayed, then forwards
    clear_records();
    s = new_op(0, 22, 1, VA0, MEM_SIZE_D, 64'h2468_ACE0_1357_9BDF);
    l = new_op(1, 23, 2, VA0, MEM_SIZE_D, 0);
    dispatch('{s, l});
    idle(3);
    issue_store(s);
    issue_load(l);
    idle(10);
    expect_value(l, fwd_value(l, s), "E");
    expect_no_ov(l, "E");
    commit('{s});
    commit('{l});
    drain();

    // --- F: after the periodic SSIT clear the trained pair (A, B) is not held
    idle(SSIT_CLEAR_CYCLES + 10);
    clear_records();
    w0 = n_wait_event;
    pair_load_first(5, 9, 64'h1357_1357_1357_1357, s, l);
    if (n_wait_event != w0) fail("F: the load was held after the SSIT clear");
    expect_ov(l, s, "F");
    commit('{s});
    flush_refetch();
    drain();
  endtask

  initial begin : p_bench
    done = 1'b0;
    rob_tail = 0;
    lq_tail = 0;
    sq_tail = 0;
    lq_head = 0;
    sq_commit = 0;
    rob_head = 0;
    alloc_if.valid = '0;
    alloc_if.entry = '0;
    issue_if.ld_valid = 1'b0;
    issue_if.ld_uop = '0;
    issue_if.ld_base = '0;
    issue_if.ld_slot = '0;
    issue_if.st_valid = 1'b0;
    issue_if.st_uop = '0;
    issue_if.st_base = '0;
    issue_if.st_addr_computed = 1'b0;
    issue_if.st_data_valid = 1'b0;
    issue_if.st_data = '0;
    commit_if.slot = '0;
    commit_if.head = '0;
    commit_if.head_valid = 1'b0;
    branch_if.resolve = '0;
    branch_if.kill = '0;
    flush_if.valid = 1'b0;
    flush_if.kind = FLUSH_TRAP;
    set_store_set(1);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);
    run();
    $display("tb_lsu_order config %0d: scenarios A-G passed, %0d records, %0d held loads", CONFIG,
             n_ov_event, n_wait_event);
    done = 1'b1;
  end

endmodule
