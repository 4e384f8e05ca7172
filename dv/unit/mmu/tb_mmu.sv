// tb_mmu: unit bench of wh_mmu against the Sv39 model of tb_mmu_pkg (written from the
// privileged architecture and the MMU chapters, not from the RTL).
//
// Page tables: four address spaces (ASIDs), each with a root of random entries (1 GiB,
// 2 MiB and 4 KiB leaves with random R/W/X/U, A and D clear or set, misaligned
// superpages, invalid and reserved PTEs, pointers into bus-error pages, into the I/O
// region and beyond 40 bits, leaves beyond 40 bits and in the I/O region), global
// mappings linked identically into every root, and one fully populated 4 KiB table.
// PTE responder behind wh_ptw_if.dcache: random back-pressure and latency, bus errors by
// address, the atomic OR with the old value returned, responses in order per walker.
// Requesters on the ITLB and DTLB: random access types, privilege (priv, ld_st_priv),
// SUM, MXR, satp mode and ASID; retries after walk_done on resp_miss; kills. Every
// response is checked against the model; a final translation must find A (and D for a
// store) set in memory; every A/D update must be justified by an access the model
// permits on that leaf. Software changes PTEs (also while a walk reads them) and fences
// with sfence.vma by address, ASID or all: until the fence completes a lookup may see the
// old or the new PTE; after it, only the new one. Phases: directed L1 and L2 TLB capacity
// and L2 hit latency, random traffic with a reset in the middle, drain; the test fails
// if an event class was not seen. DTLB lookups carry a random req_nonspec; a dirty wait is
// retried as non-speculative. +ad_exact=1 also fails when D is set without a live
// non-speculative store lookup that justifies it, or when an A/D update writes a PTE that
// changed since its walk read it (both are counted and reported without it).
module tb_mmu;
  import tb_common_pkg::*;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_mmu_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);

  localparam longint unsigned SEED = 64'h3A11_0000_0000_0039;
  localparam int unsigned WATCHDOG_CYCLES = 900000;
  localparam int unsigned RANDOM_CYCLES = 160000;
  localparam int unsigned EPOCH_CYCLES = 4000;
  localparam int unsigned RESET_AT = 80000;
  localparam int unsigned RESET_LEN = 6;
  localparam int unsigned WAIT_TIMEOUT = 6000;
  localparam int unsigned MAX_RETRIES = 400;
  localparam int unsigned SFENCE_TIMEOUT = 3000;
  localparam int unsigned DRAIN_LIMIT = 40000;
  localparam int unsigned NCTX = 4;
  localparam int unsigned NPORT = 2;
  localparam int unsigned PORT_I = 0;
  localparam int unsigned PORT_D = 1;
  localparam int unsigned MAX_SLOTS = 4;
  localparam int unsigned MAX_PENDING = 3;
  localparam int unsigned RECENT_WINDOW = 30000;
  localparam int unsigned RACE_WINDOW = 1500;
  localparam int unsigned CHANGE_KEEP = 3000;
  localparam int unsigned PATH_RING = 64;
  localparam int unsigned MAX_COMBOS = 64;
  localparam int unsigned PTW_QUEUE_MAX = 12;
  localparam longint unsigned TABLE_BASE_PAGE = 64'h0_9000_0000 >> 12;
  localparam longint unsigned ERROR_BASE_PAGE = 64'h0_9F00_0000 >> 12;
  localparam int unsigned FULL_ROOT_IDX = 1;
  localparam int unsigned GLOBAL_PTR_IDX = 5;
  localparam int unsigned GLOBAL_GIGA_IDX = 6;
  localparam int unsigned GLOBAL_PTR_IDX2 = 509;
  localparam vaddr_t FULL_VA_BASE = 64'h0000_0000_4000_0000;
  localparam longint unsigned AD_MASK = 64'hC0;

  typedef enum int {
    M_IDLE,
    M_DIRECTED,
    M_RANDOM,
    M_DRAIN
  } mode_e;

  // A lookup in the request pipeline of one port
  typedef struct {
    bit valid;
    lookup_t lk;
    int slot;
    bit retry;
    bit killed;
    int probe_id;  // change whose fence this lookup probes, -1 if none
    longint unsigned rkey;
    int unsigned cyc;
  } req_t;

  // A lookup of a requester until its final answer (or kill, or flush)
  typedef struct {
    bit used;
    bit in_flight;
    bit waiting;
    bit done_seen;
    bit strict;  // only a walk_done after the miss response's cycle counts
    bit dir;
    lookup_t lk;
    int probe_id;
    int unsigned miss_cyc;
    int unsigned retry_at;
    int unsigned first_cyc;
    int unsigned retries;
    bit dwaited;  // got a dirty wait and was retried as non-speculative
  } slot_t;

  // A PTE that software changed
  typedef struct {
    longint unsigned addr;
    longint unsigned old_val;
    longint unsigned new_val;
    int owner;  // context of the table, -1: global mappings
    bit leaf_type;  // neither value is a pointer: an sfence.vma by address may cover it
    int unsigned t_mut;
    bit covered;
    int unsigned t_cover;  // last cycle whose lookups may still see the old value
    bit has_va;
    vaddr_t va;
    int va_ctx;
  } change_t;

  typedef struct {
    lookup_t lk;
    int unsigned last_cyc;
    bit live;  // issued at least once without a kill
  } recent_t;

  typedef struct {
    lookup_t lk;
    int ctx;
  } ring_t;

  typedef struct {
    int unsigned ready;
    longint unsigned data;
    bit err;
    bit retry;
  } ptw_resp_t;

  typedef struct {
    bit valid;
    bit miss;
    paddr_t paddr;
    bit io;
    bit exc;
    exc_code_e code;
    bit done;
    bit dwait;
  } tlb_obs_t;

  typedef struct {
    asid_t asid;
    longint unsigned root;  // page number
  } ctx_t;

  logic clk;
  logic rst_n;

  wh_tlb_if itlb_if ();
  wh_tlb_if dtlb_if ();
  wh_ptw_if ptw_if ();
  wh_sfence_if sfence_if ();
  wh_csr_status_if status_if ();
  wh_perf_if perf_if ();

  wh_mmu #(
      .CFG(CFG)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .itlb  (itlb_if),
      .dtlb  (dtlb_if),
      .ptw   (ptw_if),
      .sfence(sfence_if),
      .status(status_if),
      .perf  (perf_if)
  );

  bind wh_ram_1p wh_ram_1p_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk  (clk),
      .rst_n(tb_mmu.rst_n),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  tb_mmu_model model;
  longint unsigned rs;
  int unsigned cyc;
  mode_e mode;
  bit ad_exact;
  bit trace;

  // Page tables
  ctx_t ctx[NCTX];
  longint unsigned next_tbl;
  longint unsigned next_err;
  int tbl_level[longint unsigned];
  int tbl_owner[longint unsigned];
  int unsigned tbl_used[longint unsigned][$];
  longint unsigned tbl_by_kind[int][$];  // key: level * 16 + owner + 1
  // Tables that a changed pointer may reach from a second virtual region: an sfence.vma by
  // address does not fence their PTEs for the other region
  bit tbl_aliased[longint unsigned];

  // Status (driven every cycle)
  int cur_ctx;
  priv_e cur_priv;
  priv_e cur_ldst;
  bit cur_sum;
  bit cur_mxr;
  satp_t cur_satp;
  bit quiesce;
  logic status_sum_q;

  // Requesters
  req_t rq_c1[NPORT];  // request of the previous cycle (its c+1 cycle is this one)
  req_t rq_c2[NPORT];  // request two cycles back (its answer is observed now)
  slot_t slots[NPORT][MAX_SLOTS];
  int unsigned max_slots[NPORT];
  vaddr_t hot[NPORT][$];
  int unsigned hot_max[NPORT];
  lookup_t dir_q[NPORT][$];
  int unsigned dir_miss_cnt;
  int unsigned dir_max_lat;  // cycles from a directed lookup to its final answer
  int unsigned dens[NPORT];
  int unsigned kill_pct;
  int unsigned hot_pct;
  int unsigned status_pm;
  int unsigned mut_pm;
  int unsigned inwalk_pct;
  int unsigned sfence_pm;
  recent_t recent[longint unsigned];
  ring_t ring[$];
  lookup_t last_iss[$];
  int unsigned last_iss_cyc[$];
  int unsigned reset_release_cyc;
  int probe_q[$];
  int race_stage;  // 0: none, 1: lookup of the changed page wanted, 2: fence due
  int race_id;
  int unsigned race_cyc;
  int unsigned race_delay;

  // Changes and sfence.vma
  change_t chg[int];
  int next_chg_id;
  bit mut_sched;
  int unsigned mut_sched_cyc;
  longint unsigned mut_sched_addr;
  bit sf_out;
  int unsigned sf_s;
  int sf_cover[$];
  bit sf_sched;
  int unsigned sf_sched_cyc;
  bit busy_prev;

  // PTE responder
  ptw_resp_t pq[2][$];
  int unsigned pq_last[2];
  bit ptw_ready_q;
  bit prev_wait;
  paddr_t prev_pa;
  bit prev_amo;
  xlen_t prev_cmp;
  xlen_t prev_mask;
  bit prev_walker;
  int unsigned bp_pct;
  int unsigned bp_burst_pm;
  int unsigned bp_left;
  int unsigned lat_long_pct;
  bit last_rd_valid[2];
  longint unsigned last_rd_addr[2];
  longint unsigned last_rd_val[2];
  int unsigned ptw_idle_cycles;

  // Reset
  bit reset_req;
  int unsigned reset_left;
  bit in_reset;

  // Statistics and coverage
  int unsigned cov[string];
  int unsigned n_req[NPORT];
  int unsigned n_miss[NPORT];
  int unsigned n_final[NPORT];
  int unsigned n_walk_ev[NPORT];
  int unsigned n_ptw;
  int unsigned n_amo;
  int unsigned n_ad_race;
  int unsigned n_spec_d;
  int unsigned n_cas_fail;
  int unsigned n_cas_lost;
  int unsigned hw_d_cyc[longint unsigned];  // PTE address: cycle its D was set by a walk
  int unsigned n_dwait;
  int unsigned n_sfence;
  int unsigned n_mut;

  // ---------------------------------------------------------------------------
  // Random helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return rng_range(rs, lo, hi);
  endfunction

  function automatic bit chance(int unsigned pct);
    return rng_chance(rs, pct);
  endfunction

  function automatic bit chance_pm(int unsigned permille);
    return (rng_next(rs) % 1000) < 64'(permille);
  endfunction

  function automatic longint unsigned rand64();
    return rng_next(rs);
  endfunction

  function automatic longint unsigned mix(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic void hit(string name);
    if (cov.exists(name)) cov[name]++;
    else cov[name] = 1;
  endfunction

  function automatic string lk_str(lookup_t lk);
    return $sformatf(
        "%s va=%h priv=%s sum=%0d mxr=%0d satp=%h ns=%0d",
        lk.access.name(),
        lk.va,
        lk.priv.name(),
        lk.sum,
        lk.mxr,
        lk.satp,
        lk.nonspec
    );
  endfunction

  function automatic string xl_str(xlate_t x, tlb_access_e access);
    case (x.kind)
      XL_OK: return $sformatf("pa=%h io=%0d (%s)", x.pa, x.io, x.why.name());
      XL_PAGE_FAULT:
      return $sformatf("%s (%s)", page_fault_code(access).name(), x.why.name());
      default: return $sformatf("%s (%s)", access_fault_code(access).name(), x.why.name());
    endcase
  endfunction

  `include "tb_mmu_tables.svh"

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  function automatic void set_status(int c, bit sv39, priv_e priv, priv_e ldst, bit sum, bit mxr);
    cur_ctx = c;
    cur_satp.mode = sv39 ? SATP_MODE_SV39 : SATP_MODE_BARE;
    cur_satp.asid = ctx[c].asid;
    cur_satp.ppn = 44'(ctx[c].root);
    cur_priv = priv;
    cur_ldst = ldst;
    cur_sum = sum;
    cur_mxr = mxr;
  endfunction

  function automatic priv_e rand_priv();
    int unsigned k;
    k = urand(0, 99);
    if (k < 50) return PRIV_S;
    if (k < 88) return PRIV_U;
    return PRIV_M;
  endfunction

  function automatic void pick_status();
    priv_e p;
    priv_e d;
    p = rand_priv();
    d = p;
    if (p == PRIV_M) d = rand_priv();  // MPRV with MPP
    set_status(int'(urand(0, NCTX - 1)), !chance(8), p, d, chance(50), chance(35));
  endfunction

  function automatic lookup_t make_lookup(int p, vaddr_t va, tlb_access_e access);
    lookup_t lk;
    lk.access = access;
    lk.va = va;
    lk.priv = (p == PORT_I) ? cur_priv : cur_ldst;
    lk.sum = cur_sum;
    lk.mxr = cur_mxr;
    lk.satp = cur_satp;
    // Only a store can be non-speculative in the core; the mark is random on every DTLB
    // lookup, so that a load with it set is also seen
    lk.nonspec = (p == PORT_D) && chance(50);
    return lk;
  endfunction

  function automatic bit is_translated(lookup_t lk);
    return lk.satp.mode == SATP_MODE_SV39 && lk.priv != PRIV_M;
  endfunction

  `include "tb_mmu_checks.svh"

  `include "tb_mmu_software.svh"

  `include "tb_mmu_ptw.svh"

  `include "tb_mmu_requesters.svh"

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    req_t none;
    none = empty_req();
    for (int p = 0; p < NPORT; p++) begin
      drive_req(p, none);
      drive_kill(p, 1'b0);
    end
    ptw_if.req_ready <= 1'b0;
    ptw_if.resp_valid <= 1'b0;
    ptw_if.resp_walker <= 1'b0;
    ptw_if.resp_data <= 64'd0;
    ptw_if.resp_err <= 1'b0;
    sfence_if.valid <= 1'b0;
    sfence_if.vaddr_valid <= 1'b0;
    sfence_if.vaddr <= 64'd0;
    sfence_if.asid_valid <= 1'b0;
    sfence_if.asid <= '0;
  endtask

  task automatic reset_step();
    if (reset_req) begin
      reset_req = 1'b0;
      reset_left = RESET_LEN;
      in_reset = 1'b1;
      rst_n <= 1'b0;
      for (int p = 0; p < NPORT; p++) begin
        if (rq_c1[p].valid || rq_c2[p].valid) hit("reset_traffic");
        rq_c1[p].valid = 1'b0;
        rq_c2[p].valid = 1'b0;
        for (int s = 0; s < MAX_SLOTS; s++) slots[p][s].used = 1'b0;
      end
      if (pq[0].size() + pq[1].size() > 0) hit("reset_walks");
      pq[0].delete();
      pq[1].delete();
      prev_wait = 1'b0;
      ptw_ready_q = 1'b0;
      sf_out = 1'b0;
      sf_sched = 1'b0;
      mut_sched = 1'b0;
      race_stage = 0;
      quiesce = 1'b0;
      last_rd_valid[0] = 1'b0;
      last_rd_valid[1] = 1'b0;
    end else begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        in_reset = 1'b0;
        reset_release_cyc = cyc;
        // The TLBs are empty after reset: every change is fenced.
        foreach (chg[id]) begin
          if (!chg[id].covered) begin
            chg[id].covered = 1'b1;
            chg[id].t_cover = cyc;
          end
        end
      end
    end
    drive_idle();
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of the bench: observe cycle cyc-1, drive cycle cyc
  // ---------------------------------------------------------------------------
  task automatic step();
    cyc++;
    step_body();
    // The status of this cycle, after a change made in this step
    status_if.priv <= cur_priv;
    status_if.ld_st_priv <= cur_ldst;
    status_sum_q <= cur_sum;
    status_if.mxr <= cur_mxr;
    status_if.satp <= cur_satp;
    status_if.mwhctl <= '1;
  endtask

  task automatic step_body();
    tlb_obs_t obs[NPORT];
    perf_mmu_t pm;
    bit busy;
    req_t nr;
    bit k;
    if (reset_req || in_reset) begin
      reset_step();
      return;
    end
    for (int p = 0; p < NPORT; p++) obs[p] = sample (p);
    busy = sfence_if.busy;
    pm = perf_if.mmu;
    sfence_if.valid <= 1'b0;
    // PTE port
    ptw_step(ptw_if.req_valid === 1'b1, ptw_if.req_paddr, ptw_if.req_cas, ptw_if.req_cmp_data,
             ptw_if.req_new_data, ptw_if.req_walker);
    // Answers and walk_done
    for (int p = 0; p < NPORT; p++) check_response(p, obs[p]);
    for (int p = 0; p < NPORT; p++) if (obs[p].done === 1'b1) walk_done_seen(p);
    // Performance events: a miss event in each cycle with a miss response
    if (pm.itlb_miss !== (obs[PORT_I].valid && obs[PORT_I].miss))
      tb_fail($sformatf(
              "cycle %0d: perf itlb_miss=%0d with ITLB resp_valid=%0d resp_miss=%0d",
              cyc - 1,
              pm.itlb_miss,
              obs[PORT_I].valid,
              obs[PORT_I].miss
              ));
    if (pm.dtlb_miss !== (obs[PORT_D].valid && obs[PORT_D].miss))
      tb_fail($sformatf(
              "cycle %0d: perf dtlb_miss=%0d with DTLB resp_valid=%0d resp_miss=%0d",
              cyc - 1,
              pm.dtlb_miss,
              obs[PORT_D].valid,
              obs[PORT_D].miss
              ));
    if (pm.itlb_walk === 1'b1) n_walk_ev[PORT_I]++;
    if (pm.dtlb_walk === 1'b1) n_walk_ev[PORT_D]++;
    sfence_track(busy);
    slot_timeouts();
    if (cyc % 1024 == 0) begin
      longint unsigned old_keys[$];
      prune_changes();
      foreach (recent[key]) if (recent[key].last_cyc + RECENT_WINDOW < cyc) old_keys.push_back(key);
      foreach (old_keys[i]) recent.delete(old_keys[i]);
    end
    // Software: PTE changes and sfence.vma
    if (mode == M_RANDOM) begin
      if (mut_sched && cyc >= mut_sched_cyc) begin
        mut_sched = 1'b0;
        if (!sf_out) mutate_inwalk(mut_sched_addr);
      end else if (!sf_out && pending_changes() < MAX_PENDING && chance_pm(mut_pm)) begin
        mutate_recent();
      end
      // A fence racing a lookup of a changed page: the fence comes 0 to 5 cycles after
      // the lookup (in its M0, M1, fill or walk), so that the walk or L2 hit under way must
      // not install.
      if (race_stage == 0 && sf_sched && cyc >= sf_sched_cyc && chance(50)) begin
        int ids[$];
        foreach (chg[id]) if (!chg[id].covered && chg[id].has_va) ids.push_back(id);
        if (ids.size() > 0) begin
          race_id = ids[urand(0, ids.size() - 1)];
          race_stage = 1;
          race_cyc = cyc;
        end
      end
      if (race_stage == 1 && cyc > race_cyc + 200) race_stage = 0;
      if (!sf_out && !busy && !busy_prev && cyc > reset_release_cyc + 8) begin
        if (race_stage == 2) begin
          if (cyc >= race_cyc + race_delay) begin
            issue_sfence();
            race_stage = 0;
            hit("sfence_race");
          end
        end else if (race_stage == 0 && ((sf_sched && cyc >= sf_sched_cyc) || chance_pm(
                sfence_pm
            ) || pending_changes() >= MAX_PENDING)) begin
          issue_sfence();
        end
      end
      if (!quiesce && chance_pm(status_pm)) quiesce = 1'b1;
    end
    busy_prev = busy;
    // A status change (after a flush): nothing in flight on either port
    if (quiesce && !rq_c1[PORT_I].valid && !rq_c1[PORT_D].valid) begin
      drop_waiters();
      pick_status();
      // Walks of the last lookups may start after the change and take satp (ASID and
      // root), and perhaps the privilege, SUM and MXR, from the new status.
      foreach (last_iss[i]) begin
        lookup_t mixed;
        mixed = last_iss[i];
        mixed.satp = cur_satp;
        mixed.satp.mode = SATP_MODE_SV39;
        void'(record_recent(mixed, 1'b1));
        mixed.priv = (mixed.access == TLB_FETCH) ? cur_priv : cur_ldst;
        mixed.sum = cur_sum;
        mixed.mxr = cur_mxr;
        void'(record_recent(mixed, 1'b1));
      end
      quiesce = 1'b0;
      hit("status_change");
    end
    // Kill of the previous cycle's requests, then this cycle's requests
    for (int p = 0; p < NPORT; p++) begin
      k = 1'b0;
      if (rq_c1[p].valid && mode == M_RANDOM && chance(kill_pct)) k = 1'b1;
      rq_c1[p].killed = k;
      if (rq_c1[p].valid && !k) recent[rq_c1[p].rkey].live = 1'b1;
      if (k) hit("kill");
      drive_kill(p, k);
      rq_c2[p] = rq_c1[p];
      nr = gen_request(p);
      rq_c1[p] = nr;
      drive_req(p, nr);
    end
  endtask

  always @(posedge clk) step();

  // SUM through a register of the bench (the same timing as the other status fields)
  always_comb status_if.sum = status_sum_q;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(int p);
    int unsigned t;
    t = 0;
    while (dir_q[p].size() > 0 || !port_idle(
        p
    )) begin
      @(posedge clk);
      t++;
      if (t > 200000) tb_fail("directed lookups did not finish");
    end
  endtask

  task automatic run_pages(int p, tlb_access_e acc, int unsigned npages);
    for (int unsigned i = 0; i < npages; i++)
      dir_q[p].push_back(make_lookup(p, FULL_VA_BASE + 64'(i) * 4096 + 64'(urand(0, 4095)), acc));
    wait_idle(p);
  endtask

  // L1 capacity: as many pages as entries, twice; the second pass must hit every time.
  // L2 capacity: half as many consecutive pages as L2 entries (the same number in every
  // set), twice; the second pass must walk no PTE.
  task automatic directed_capacity();
    int unsigned m;
    int unsigned w;
    int unsigned n2;
    set_status(0, 1'b1, PRIV_S, PRIV_S, 1'b0, 1'b0);
    wait_cycles(4);
    run_pages(PORT_D, TLB_LOAD, CFG.dtlb_entries);
    m = dir_miss_cnt;
    run_pages(PORT_D, TLB_LOAD, CFG.dtlb_entries);
    if (dir_miss_cnt != m)
      tb_fail($sformatf(
              "DTLB capacity: %0d of %0d lookups of resident pages missed",
              dir_miss_cnt - m,
              CFG.dtlb_entries
              ));
    run_pages(PORT_I, TLB_FETCH, CFG.itlb_entries);
    m = dir_miss_cnt;
    run_pages(PORT_I, TLB_FETCH, CFG.itlb_entries);
    if (dir_miss_cnt != m)
      tb_fail($sformatf(
              "ITLB capacity: %0d of %0d lookups of resident pages missed",
              dir_miss_cnt - m,
              CFG.itlb_entries
              ));
    n2 = CFG.l2tlb_entries / 2;
    if (n2 > 512) n2 = 512;
    run_pages(PORT_D, TLB_LOAD, n2);
    w = n_ptw;
    m = dir_miss_cnt;
    dir_max_lat = 0;
    run_pages(PORT_D, TLB_LOAD, n2);
    if (n_ptw != w)
      tb_fail($sformatf("L2 TLB capacity: %0d PTE reads for %0d resident pages", n_ptw - w, n2));
    if (dir_miss_cnt == m) tb_fail("L2 TLB capacity: no DTLB miss in the second pass");
    // An L2 TLB hit: miss response in c+1, walk_done in c+4, the retry in c+5 hits (MMU
    // chapter, Timing): the final answer comes 6 cycles after the first lookup.
    $display("directed: L1 miss and L2 TLB hit answered after at most %0d cycles", dir_max_lat);
    if (dir_max_lat > 6)
      tb_fail($sformatf(
              "L2 TLB hit: final answer %0d cycles after the lookup (6 expected)", dir_max_lat));
    $display("directed: L1 and L2 TLB capacity passed (%0d, %0d, %0d pages)", CFG.dtlb_entries,
             CFG.itlb_entries, n2);
  endtask

  task automatic new_epoch(int unsigned e);
    int unsigned k;
    k = e % 4;
    dens[PORT_I] = (k == 0) ? 95 : urand(20, 90);
    dens[PORT_D] = (k == 0) ? 95 : urand(20, 90);
    kill_pct = (k == 1) ? 0 : urand(2, 25);
    bp_pct = (k == 0) ? 0 : urand(0, 70);
    bp_burst_pm = (k == 2) ? 20 : 2;
    lat_long_pct = (k == 3) ? 10 : 2;
    hot_pct = urand(50, 90);
    status_pm = urand(0, 2);
    mut_pm = urand(1, 6);
    inwalk_pct = urand(1, 10);
    sfence_pm = urand(1, 4);
  endtask

  function automatic bit drained();
    for (int p = 0; p < NPORT; p++) if (!port_idle(p)) return 1'b0;
    return pq[0].size() == 0 && pq[1].size() == 0 && !sf_out && ptw_idle_cycles > 300;
  endfunction

  task automatic final_checks();
    string need[$];
    string missing;
    need = '{
        "ok_4k",
        "ok_2m",
        "ok_1g",
        "ok_io",
        "ok_fetch",
        "ok_load",
        "ok_store",
        "ok_sum",
        "ok_mxr",
        "ok_user",
        "ok_global",
        "bare_ok",
        "bare_io",
        "bare_af_WHY_PA_RANGE",
        "bare_af_WHY_FETCH_IO",
        "af_WHY_PA_RANGE",
        "af_WHY_FETCH_IO",
        "af_WHY_PTE_BUS_ERROR",
        "af_WHY_PTE_IO",
        "af_WHY_PTE_RANGE",
        "pf_WHY_NONCANONICAL",
        "pf_WHY_INVALID",
        "pf_WHY_RESERVED_WR",
        "pf_WHY_RESERVED_BITS",
        "pf_WHY_POINTER_AT_L0",
        "pf_WHY_PERM_RWX",
        "pf_WHY_PERM_USER",
        "pf_WHY_MISALIGNED",
        "mprv",
        "amo_a",
        "amo_d",
        "dirty_wait",
        "dirty_wait_retry_final",
        "ad_checked",
        "ptw_error",
        "ptw_backpressure",
        "kill",
        "kill_after_miss",
        "retry",
        "final_after_walk",
        "final_first_lookup",
        "sfence_all",
        "sfence_va",
        "sfence_asid",
        "sfence_va_asid",
        "sfence_covering",
        "sfence_race",
        "mutation",
        "mutation_inwalk",
        "mutation_leaf",
        "mutation_pointer",
        "probe_after_fence",
        "status_change",
        "reset_traffic",
        "cas_lost"
    };
    if (CFG.page_walkers > 1) need.push_back("walkers_concurrent");
    missing = "";
    foreach (need[i]) if (!cov.exists(need[i])) missing = {missing, " ", need[i]};
    $display("coverage:");
    foreach (cov[name]) $display("  %-24s %0d", name, cov[name]);
    $display("lookups ITLB %0d (misses %0d, final %0d), DTLB %0d (misses %0d, final %0d)",
             n_req[PORT_I], n_miss[PORT_I], n_final[PORT_I], n_req[PORT_D], n_miss[PORT_D],
             n_final[PORT_D]);
    $display("PTE accesses %0d, A/D updates %0d, sfence.vma %0d, PTE changes %0d", n_ptw, n_amo,
             n_sfence, n_mut);
    $display("walk events ITLB %0d DTLB %0d", n_walk_ev[PORT_I], n_walk_ev[PORT_D]);
    $display("D set without a live non-speculative store %0d, A/D write on a changed PTE %0d",
             n_spec_d, n_ad_race);
    $display("compare-and-set not written (PTE changed) %0d, (exclusive write lost) %0d, %s %0d",
             n_cas_fail, n_cas_lost, "dirty waits", n_dwait);
    if (missing != "") tb_fail($sformatf("event classes not seen:%s", missing));
    for (int p = 0; p < NPORT; p++) begin
      if (n_walk_ev[p] == 0) tb_fail($sformatf("no walk event on port %0d", p));
      if (n_walk_ev[p] > n_miss[p])
        tb_fail($sformatf(
                "port %0d: %0d walk events for %0d miss responses", p, n_walk_ev[p], n_miss[p]));
    end
  endtask

  initial begin : p_control
    int unsigned t;
    bit reset_done;
    reset_done = 1'b0;
    rs = SEED ^ (64'(CONFIG) << 56);
    begin
      longint unsigned seed_arg;
      if ($value$plusargs("seed=%d", seed_arg)) rs = rs ^ mix(seed_arg);
    end
    model = new();
    model.fetch_io_fault = 1'b1;
    ad_exact = 1'b0;
    trace = $test$plusargs("trace");
    if ($test$plusargs("ad_exact")) begin
      int v;
      if ($value$plusargs("ad_exact=%d", v)) ad_exact = (v != 0);
    end
    cyc = 0;
    mode = M_IDLE;
    quiesce = 1'b0;
    next_chg_id = 0;
    mut_sched = 1'b0;
    race_stage = 0;
    sf_out = 1'b0;
    sf_sched = 1'b0;
    busy_prev = 1'b0;
    bp_left = 0;
    ptw_ready_q = 1'b0;
    prev_wait = 1'b0;
    ptw_idle_cycles = 0;
    reset_release_cyc = 0;
    dir_miss_cnt = 0;
    n_ptw = 0;
    n_amo = 0;
    n_ad_race = 0;
    n_spec_d = 0;
    n_cas_fail = 0;
    n_cas_lost = 0;
    n_dwait = 0;
    n_sfence = 0;
    n_mut = 0;
    for (int p = 0; p < NPORT; p++) begin
      rq_c1[p] = empty_req();
      rq_c2[p] = empty_req();
      for (int s = 0; s < MAX_SLOTS; s++) slots[p][s] = empty_slot();
      n_req[p] = 0;
      n_miss[p] = 0;
      n_final[p] = 0;
      n_walk_ev[p] = 0;
    end
    max_slots[PORT_I] = 1;
    max_slots[PORT_D] = MAX_SLOTS;
    hot_max[PORT_I] = CFG.itlb_entries + CFG.itlb_entries / 2;
    hot_max[PORT_D] = CFG.dtlb_entries + CFG.dtlb_entries / 2;
    last_rd_valid[0] = 1'b0;
    last_rd_valid[1] = 1'b0;
    build_tables();
    set_status(0, 1'b1, PRIV_S, PRIV_S, 1'b0, 1'b0);
    new_epoch(1);
    reset_req = 1'b1;
    in_reset = 1'b0;
    @(posedge clk);
    while (reset_req || in_reset) @(posedge clk);
    mode = M_DIRECTED;
    directed_capacity();
    mode = M_RANDOM;
    for (t = 0; t < RANDOM_CYCLES; t++) begin
      @(posedge clk);
      if (t % EPOCH_CYCLES == 0) new_epoch(t / EPOCH_CYCLES);
      // Reset under traffic: while PTE accesses and lookups are in flight
      if (t >= RESET_AT && !reset_done && pq[0].size() + pq[1].size() > 0 &&
          (rq_c1[PORT_I].valid || rq_c1[PORT_D].valid)) begin
        reset_req = 1'b1;
        reset_done = 1'b1;
      end
    end
    mode = M_DRAIN;
    t = 0;
    while (!drained()) begin
      @(posedge clk);
      t++;
      if (t > DRAIN_LIMIT) tb_fail("drain: lookups or PTE accesses still outstanding");
    end
    final_checks();
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
