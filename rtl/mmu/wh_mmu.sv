// wh_mmu: Sv39 address translation for fetch (ITLB port) and data (DTLB port).
//
// Function: ITLB and DTLB (wh_mmu_tlb, fully associative, all page sizes, ASID and G)
//   answer every request; untranslated accesses (M-mode, MPRV-effective M for data, or
//   satp Bare) pass through with the width and memory-map checks. A miss goes to M0
//   (merged with a walk or lookup of the same port and page, else one port a cycle reads
//   the L2 TLB), M1 (L2 TLB and superpage compare; a hit fills the L1 TLB, a miss starts
//   an idle walker) and the fill stage, which writes the L1 TLB (and, for a walk, the L2
//   TLB) and raises walk_done on the port. Walkers (wh_mmu_walker) read PTEs and do the
//   A/D update (compare-and-set) through the D-cache port; D is set only for a store that
//   came with req_nonspec, a speculative store to a page with D clear gets a dirty wait. sfence.vma invalidates the TLBs, marks walks
//   under way and holds busy while the L2 TLB RAMs are cleared. A miss that could not
//   be taken on (L2 TLB busy, no idle walker, the other port chosen) gets a walk_done
//   at the next fill, or at once when nothing is in progress, so the requester retries.
// Latency: lookup answered in c+1; L2 TLB hit: walk_done in c+4; walk: walk_done two
//   cycles after the walker's last response (see the MMU chapter).
// Handshakes: wh_tlb_if has none (req_kill in c+1 cancels the miss of c); wh_ptw_if
//   valid/ready, the request held until taken; sfence.busy from the cycle after valid.
module wh_mmu #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  input logic            clk,
  input logic            rst_n,
  // Fetch translation (I-cache, IF0 request, IF1 response)
  wh_tlb_if.mmu          itlb,
  // Data translation (LSU, S+3 request, S+4 response)
  wh_tlb_if.mmu          dtlb,
  // Page-walker port into the D-cache
  wh_ptw_if.walker       ptw,
  // SFENCE.VMA from the CSR unit
  wh_sfence_if.mmu       sfence,
  // Privilege, MPRV-effective privilege and satp
  wh_csr_status_if.sink  status,
  // Performance events
  wh_perf_if.mmu_src     perf
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_mmu_pkg::*;

  localparam int unsigned WALKERS = CFG.page_walkers;
  localparam int unsigned L2_SETS = CFG.l2tlb_entries / CFG.l2tlb_ways;
  localparam int unsigned SP_ENTRIES = (CFG.l2tlb_entries >= 256) ? 16 : 4;
  localparam int unsigned WALKER_BITS = 1;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_mmu: unsupported configuration record");
  end
  if (CFG.itlb_entries < 2 || CFG.itlb_entries > 64 || CFG.dtlb_entries < 2 ||
      CFG.dtlb_entries > 64) begin : g_check_l1
    $fatal(1, "wh_mmu: ITLB and DTLB entries must be 2 to 64");
  end
  if (CFG.l2tlb_ways < 1 || CFG.l2tlb_ways > MAX_L2_WAYS || L2_SETS < 2) begin : g_check_l2
    $fatal(1, "wh_mmu: L2 TLB needs 1 to MAX_L2_WAYS ways and at least 2 sets");
  end
  if (WALKERS < 1 || WALKERS > 2) begin : g_check_walkers
    $fatal(1, "wh_mmu: one or two page walkers");
  end

  // ---------------------------------------------------------------------------
  // Translation context
  // ---------------------------------------------------------------------------
  logic sv39_enabled;
  logic fetch_translated;
  logic data_translated;
  vpn_t sfence_vpn;
  logic sfence_vaddr_canonical;
  logic sfence_go;

  assign sv39_enabled = (status.satp.mode == SATP_MODE_SV39);
  assign fetch_translated = sv39_enabled && (status.priv != PRIV_M);
  assign data_translated = sv39_enabled && (status.ld_st_priv != PRIV_M);
  assign sfence_vpn = sfence.vaddr[SV39_VADDR_BITS-1:PAGE_OFFSET_BITS];
  // An sfence.vma whose address is not a valid (canonical) virtual address has no effect;
  // the page offset does not take part
  assign sfence_vaddr_canonical = (sfence.vaddr[63:SV39_VADDR_BITS-1] == '0) ||
      (sfence.vaddr[63:SV39_VADDR_BITS-1] == '1);
  assign sfence_go = sfence.valid && (!sfence.vaddr_valid || sfence_vaddr_canonical);

  // ---------------------------------------------------------------------------
  // L1 TLBs
  // ---------------------------------------------------------------------------
  logic itlb_fill;
  logic dtlb_fill;
  tlb_entry_t l1_fill_entry;
  vpn_t miss_vpn[2];
  tlb_access_e miss_access[2];
  logic [1:0] miss_nonspec;

  wh_mmu_tlb #(
      .ENTRIES(CFG.itlb_entries)
  ) u_itlb (
      .clk               (clk),
      .rst_n             (rst_n),
      .req_valid         (itlb.req_valid),
      .req_vaddr         (itlb.req_vaddr),
      .req_access        (itlb.req_access),
      .req_nonspec       (itlb.req_nonspec),
      .translated        (fetch_translated),
      .priv              (status.priv),
      .sum               (status.sum),
      .mxr               (status.mxr),
      .asid              (status.satp.asid),
      .resp_valid        (itlb.resp_valid),
      .resp_miss         (itlb.resp_miss),
      .resp_paddr        (itlb.resp_paddr),
      .resp_io           (itlb.resp_io),
      .resp_exc_valid    (itlb.resp_exc_valid),
      .resp_exc_code     (itlb.resp_exc_code),
      .resp_dirty_wait   (itlb.resp_dirty_wait),
      .miss_vpn          (miss_vpn[PORT_FETCH]),
      .miss_access       (miss_access[PORT_FETCH]),
      .miss_nonspec      (miss_nonspec[PORT_FETCH]),
      .fill_valid        (itlb_fill),
      .fill_entry        (l1_fill_entry),
      .sfence_valid      (sfence_go),
      .sfence_vaddr_valid(sfence.vaddr_valid),
      .sfence_vpn        (sfence_vpn),
      .sfence_asid_valid (sfence.asid_valid),
      .sfence_asid       (sfence.asid)
  );

  wh_mmu_tlb #(
      .ENTRIES(CFG.dtlb_entries)
  ) u_dtlb (
      .clk               (clk),
      .rst_n             (rst_n),
      .req_valid         (dtlb.req_valid),
      .req_vaddr         (dtlb.req_vaddr),
      .req_access        (dtlb.req_access),
      .req_nonspec       (dtlb.req_nonspec),
      .translated        (data_translated),
      .priv              (status.ld_st_priv),
      .sum               (status.sum),
      .mxr               (status.mxr),
      .asid              (status.satp.asid),
      .resp_valid        (dtlb.resp_valid),
      .resp_miss         (dtlb.resp_miss),
      .resp_paddr        (dtlb.resp_paddr),
      .resp_io           (dtlb.resp_io),
      .resp_exc_valid    (dtlb.resp_exc_valid),
      .resp_exc_code     (dtlb.resp_exc_code),
      .resp_dirty_wait   (dtlb.resp_dirty_wait),
      .miss_vpn          (miss_vpn[PORT_DATA]),
      .miss_access       (miss_access[PORT_DATA]),
      .miss_nonspec      (miss_nonspec[PORT_DATA]),
      .fill_valid        (dtlb_fill),
      .fill_entry        (l1_fill_entry),
      .sfence_valid      (sfence_go),
      .sfence_vaddr_valid(sfence.vaddr_valid),
      .sfence_vpn        (sfence_vpn),
      .sfence_asid_valid (sfence.asid_valid),
      .sfence_asid       (sfence.asid)
  );

  // ---------------------------------------------------------------------------
  // Walker state seen by M0 (merging) and M1 (allocation)
  // ---------------------------------------------------------------------------
  logic [WALKERS-1:0] wk_busy;
  logic [WALKERS-1:0] wk_stale;
  logic [WALKERS-1:0] wk_done;
  logic [WALKERS-1:0] wk_done_ack;
  logic [WALKERS-1:0] wk_start;
  logic [WALKERS-1:0] wk_req_valid;
  logic [WALKERS-1:0] wk_req_taken;
  logic [WALKERS-1:0] wk_resp_valid;
  logic [WALKERS-1:0] wk_install;
  logic [WALKERS-1:0] wk_sets_d;
  vpn_t wk_vpn[WALKERS];
  mmu_port_e wk_port[WALKERS];
  asid_t wk_asid[WALKERS];
  paddr_t wk_req_paddr[WALKERS];
  logic [WALKERS-1:0] wk_req_cas;
  xlen_t wk_req_cmp_data[WALKERS];
  xlen_t wk_req_new_data[WALKERS];
  tlb_entry_t wk_result[WALKERS];
  l2_way_t wk_l2_way[WALKERS];

  // ---------------------------------------------------------------------------
  // M0: miss records of c+1, merging, L2 TLB read for one port
  // ---------------------------------------------------------------------------
  logic [1:0] miss_cand;
  logic [1:0] miss_kill;
  logic [1:0] miss_sets_d;
  logic [1:0] merged;
  logic [1:0] want_l2;
  logic l2_block;
  logic m0_go;
  mmu_port_e m0_port;
  logic m0_prio_q;
  logic [1:0] drop_m0;

  // M1 and fill-stage registers (declared here: M0 merges against them)
  logic m1_valid_q;
  mmu_port_e m1_port_q;
  vpn_t m1_vpn_q;
  tlb_access_e m1_access_q;
  logic m1_nonspec_q;
  asid_t m1_asid_q;
  priv_e m1_priv_q;
  logic m1_sum_q;
  logic m1_mxr_q;
  logic [43:0] m1_root_q;

  typedef struct packed {
    logic valid;
    mmu_port_e port;
    vpn_t req_vpn;        // VPN of the miss or walk (merging)
    logic sets_d;         // the miss or walk was for a non-speculative store (sets D)
    logic install;        // write the TLBs (not marked by sfence.vma)
    logic l2_write;       // also write the L2 TLB (walk result with A, no fault)
    l2_way_t l2_way;
    tlb_entry_t entry;
  } fill_t;

  fill_t fill_d;
  fill_t fill_q;
  logic l2_busy;

  assign miss_cand[PORT_FETCH] = itlb.resp_valid && itlb.resp_miss;
  assign miss_cand[PORT_DATA] = dtlb.resp_valid && dtlb.resp_miss;
  assign miss_kill[PORT_FETCH] = itlb.req_kill;
  assign miss_kill[PORT_DATA] = dtlb.req_kill;

  // A miss that needs D set (a non-speculative store) merges only into a lookup or walk that
  // sets D; any other miss merges into any lookup or walk of its page
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      miss_sets_d[p] = (miss_access[p] == TLB_STORE) && miss_nonspec[p];
      merged[p] = 1'b0;
      for (int unsigned w = 0; w < WALKERS; w++) begin
        if (wk_busy[w] && !wk_stale[w] && wk_port[w] == mmu_port_e'(p) &&
            wk_vpn[w] == miss_vpn[p] && wk_asid[w] == status.satp.asid &&
            (wk_sets_d[w] || !miss_sets_d[p])) begin
          merged[p] = 1'b1;
        end
      end
      if (m1_valid_q && m1_port_q == mmu_port_e'(p) && m1_vpn_q == miss_vpn[p] &&
          ((m1_access_q == TLB_STORE && m1_nonspec_q) || !miss_sets_d[p])) begin
        merged[p] = 1'b1;
      end
      if (fill_q.valid && fill_q.port == mmu_port_e'(p) && fill_q.req_vpn == miss_vpn[p] &&
          (fill_q.sets_d || !miss_sets_d[p])) begin
        merged[p] = 1'b1;
      end
      want_l2[p] = miss_cand[p] && !merged[p];
    end
  end

  // No L2 read while the RAMs are invalidated or written, in an sfence.vma cycle, or
  // while a finished walker waits for the fill stage (it gets it in the next cycle)
  assign l2_block = l2_busy || sfence_go || (fill_q.valid && fill_q.l2_write) ||
      (|wk_done);
  assign m0_go = |want_l2 && !l2_block;

  always_comb begin
    if (want_l2[PORT_FETCH] && want_l2[PORT_DATA]) begin
      m0_port = mmu_port_e'(m0_prio_q);
    end else if (want_l2[PORT_DATA]) begin
      m0_port = PORT_DATA;
    end else begin
      m0_port = PORT_FETCH;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      drop_m0[p] = want_l2[p] && !(m0_go && m0_port == mmu_port_e'(p)) && !miss_kill[p];
    end
  end

  // Round-robin between the ports: the port not served gets priority
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m0_prio_q <= 1'b0;
    end else if (m0_go) begin
      m0_prio_q <= (m0_port == PORT_FETCH);
    end
  end

  // ---------------------------------------------------------------------------
  // M1: L2 TLB result; fill from a usable hit, else start an idle walker
  // ---------------------------------------------------------------------------
  logic l2_hit;
  tlb_entry_t l2_entry;
  logic l2_hit_ram;
  l2_way_t l2_hit_way;
  l2_way_t l2_victim_way;
  logic m1_live;
  logic m1_usable;
  logic m1_fill;
  logic m1_need_walk;
  logic wk_free_any;
  logic [WALKERS-1:0] wk_free_onehot;
  logic m1_start;
  logic m1_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= m0_go && !miss_kill[m0_port];
    end
  end

  always_ff @(posedge clk) begin
    if (m0_go) begin
      m1_port_q <= m0_port;
      m1_vpn_q <= miss_vpn[m0_port];
      m1_access_q <= miss_access[m0_port];
      m1_nonspec_q <= miss_nonspec[m0_port];
      m1_asid_q <= status.satp.asid;
      m1_priv_q <= (m0_port == PORT_FETCH) ? status.priv : status.ld_st_priv;
      m1_sum_q <= status.sum;
      m1_mxr_q <= status.mxr;
      m1_root_q <= status.satp.ppn;
    end
  end

  wh_mmu_l2tlb #(
      .SETS      (L2_SETS),
      .WAYS      (CFG.l2tlb_ways),
      .SP_ENTRIES(SP_ENTRIES)
  ) u_l2tlb (
      .clk               (clk),
      .rst_n             (rst_n),
      .lk_valid          (m0_go),
      .lk_vpn            (miss_vpn[m0_port]),
      .lk_asid           (status.satp.asid),
      .lk_hit            (l2_hit),
      .lk_entry          (l2_entry),
      .lk_hit_ram        (l2_hit_ram),
      .lk_hit_way        (l2_hit_way),
      .lk_victim_way     (l2_victim_way),
      .wr_valid          (fill_q.valid && fill_q.install && fill_q.l2_write && !sfence_go),
      .wr_entry          (fill_q.entry),
      .wr_way            (fill_q.l2_way),
      .sfence_valid      (sfence_go),
      .sfence_vaddr_valid(sfence.vaddr_valid),
      .sfence_vpn        (sfence_vpn),
      .sfence_asid_valid (sfence.asid_valid),
      .sfence_asid       (sfence.asid),
      .busy              (l2_busy)
  );

  assign m1_live = m1_valid_q && !sfence_go;
  // An L2 entry with D clear serves every lookup but a non-speculative store (a speculative
  // store then gets its dirty wait from the L1 entry)
  assign m1_usable = l2_hit && !(m1_access_q == TLB_STORE && m1_nonspec_q && !l2_entry.d);
  assign m1_fill = m1_live && m1_usable;
  assign m1_need_walk = m1_live && !m1_usable;

  wh_prio_enc #(
      .N(WALKERS)
  ) u_free_enc (
      .in    (~wk_busy),
      .valid (wk_free_any),
      .index (),
      .onehot(wk_free_onehot)
  );

  assign m1_start = m1_need_walk && wk_free_any;
  assign wk_start = m1_start ? wk_free_onehot : '0;
  // Dropped in M1: no idle walker, or an sfence.vma in this cycle
  assign m1_drop = m1_valid_q && !m1_fill && !m1_start;

  // ---------------------------------------------------------------------------
  // Walkers
  // ---------------------------------------------------------------------------
  logic [WALKER_BITS-1:0] ptw_sel;

  for (genvar w = 0; w < WALKERS; w++) begin : g_walker
    wh_mmu_walker u_walker (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (wk_start[w]),
        .start_vpn     (m1_vpn_q),
        .start_port    (m1_port_q),
        .start_access  (m1_access_q),
        .start_nonspec (m1_nonspec_q),
        .start_asid    (m1_asid_q),
        .start_root_ppn(m1_root_q),
        .start_priv    (m1_priv_q),
        .start_sum     (m1_sum_q),
        .start_mxr     (m1_mxr_q),
        .start_l2_way  (l2_hit_ram ? l2_hit_way : l2_victim_way),
        .sfence_valid  (sfence_go),
        .req_valid     (wk_req_valid[w]),
        .req_paddr     (wk_req_paddr[w]),
        .req_cas       (wk_req_cas[w]),
        .req_cmp_data  (wk_req_cmp_data[w]),
        .req_new_data  (wk_req_new_data[w]),
        .req_taken     (wk_req_taken[w]),
        .resp_valid    (wk_resp_valid[w]),
        .resp_data     (ptw.resp_data),
        .resp_err      (ptw.resp_err),
        .resp_retry    (ptw.resp_retry),
        .done          (wk_done[w]),
        .done_ack      (wk_done_ack[w]),
        .result        (wk_result[w]),
        .install       (wk_install[w]),
        .l2_way        (wk_l2_way[w]),
        .busy          (wk_busy[w]),
        .stale         (wk_stale[w]),
        .walk_vpn      (wk_vpn[w]),
        .walk_port     (wk_port[w]),
        .walk_sets_d   (wk_sets_d[w]),
        .walk_asid     (wk_asid[w])
    );

    localparam logic [WALKER_BITS-1:0] WALKER_ID = WALKER_BITS'(unsigned'(w));

    assign wk_req_taken[w] = ptw.req_valid && ptw.req_ready && ptw_sel == WALKER_ID;
    assign wk_resp_valid[w] = ptw.resp_valid && ptw.resp_walker == WALKER_ID;
  end

  // ---------------------------------------------------------------------------
  // PTE port: round-robin between walkers, held on the chosen one until taken
  // ---------------------------------------------------------------------------
  if (WALKERS == 1) begin : g_ptw_one
    assign ptw_sel = '0;
  end else begin : g_ptw_two
    logic ptw_lock_q;
    logic [WALKER_BITS-1:0] ptw_lock_idx_q;
    logic ptw_rr_q;

    always_comb begin
      if (ptw_lock_q) begin
        ptw_sel = ptw_lock_idx_q;
      end else if (wk_req_valid[1] && (!wk_req_valid[0] || ptw_rr_q)) begin
        ptw_sel = 1'b1;
      end else begin
        ptw_sel = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ptw_lock_q <= 1'b0;
        ptw_lock_idx_q <= '0;
        ptw_rr_q <= 1'b0;
      end else begin
        ptw_lock_q <= ptw.req_valid && !ptw.req_ready;
        ptw_lock_idx_q <= ptw_sel;
        if (ptw.req_valid && ptw.req_ready) ptw_rr_q <= (ptw_sel == '0);
      end
    end
  end

  assign ptw.req_valid = |wk_req_valid;
  assign ptw.req_paddr = wk_req_paddr[ptw_sel];
  assign ptw.req_cas = wk_req_cas[ptw_sel];
  assign ptw.req_cmp_data = wk_req_cmp_data[ptw_sel];
  assign ptw.req_new_data = wk_req_new_data[ptw_sel];
  assign ptw.req_walker = ptw_sel;

  // ---------------------------------------------------------------------------
  // Fill stage: a usable M1 hit first, else the lowest finished walker
  // ---------------------------------------------------------------------------
  logic wk_done_any;
  logic [WALKERS-1:0] wk_done_onehot;
  logic [WALKER_BITS-1:0] wk_done_idx;

  wh_prio_enc #(
      .N(WALKERS)
  ) u_done_enc (
      .in    (wk_done),
      .valid (wk_done_any),
      .index (wk_done_idx),
      .onehot(wk_done_onehot)
  );

  assign wk_done_ack = (!m1_fill && wk_done_any) ? wk_done_onehot : '0;

  // A walk result goes to the L2 TLB only as a usable translation
  logic wk_l2_storable;

  assign wk_l2_storable = wk_result[wk_done_idx].a && !wk_result[wk_done_idx].pf &&
      !wk_result[wk_done_idx].af && !wk_result[wk_done_idx].paddr_err;

  always_comb begin
    fill_d = '0;
    if (m1_fill) begin
      fill_d.valid = 1'b1;
      fill_d.port = m1_port_q;
      fill_d.req_vpn = m1_vpn_q;
      fill_d.sets_d = (m1_access_q == TLB_STORE) && m1_nonspec_q;
      fill_d.install = 1'b1;
      fill_d.l2_write = 1'b0;
      fill_d.l2_way = l2_hit_way;
      fill_d.entry = l2_entry;
    end else if (wk_done_any) begin
      fill_d.valid = 1'b1;
      fill_d.port = wk_port[wk_done_idx];
      fill_d.req_vpn = wk_vpn[wk_done_idx];
      fill_d.sets_d = wk_sets_d[wk_done_idx];
      fill_d.install = wk_install[wk_done_idx] && !sfence_go;
      fill_d.l2_write = wk_l2_storable;
      fill_d.l2_way = wk_l2_way[wk_done_idx];
      fill_d.entry = wk_result[wk_done_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q.valid <= 1'b0;
    end else begin
      fill_q.valid <= fill_d.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_d.valid) begin
      fill_q.port <= fill_d.port;
      fill_q.req_vpn <= fill_d.req_vpn;
      fill_q.sets_d <= fill_d.sets_d;
      fill_q.install <= fill_d.install;
      fill_q.l2_write <= fill_d.l2_write;
      fill_q.l2_way <= fill_d.l2_way;
      fill_q.entry <= fill_d.entry;
    end
  end

  // F: write the L1 TLB of the port (the L2 TLB write is above); an sfence.vma in this
  // cycle cancels the writes, since the result may predate the fence
  logic fill_go;

  assign fill_go = fill_q.valid && fill_q.install && !sfence_go;
  assign itlb_fill = fill_go && fill_q.port == PORT_FETCH;
  assign dtlb_fill = fill_go && fill_q.port == PORT_DATA;
  assign l1_fill_entry = fill_q.entry;

  // ---------------------------------------------------------------------------
  // walk_done: the fill's port, and ports whose miss was dropped (retry flag)
  // ---------------------------------------------------------------------------
  logic [1:0] retry_q;
  logic [1:0] retry_set;
  logic [1:0] done_pulse;
  logic [1:0] walk_done_q;
  logic mmu_idle;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      retry_set[p] = drop_m0[p] || (m1_drop && m1_port_q == mmu_port_e'(p));
    end
  end

  assign mmu_idle = !m1_valid_q && !fill_q.valid && !(|wk_busy) && !l2_busy;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      done_pulse[p] = (fill_q.valid && fill_q.port == mmu_port_e'(p)) ||
          ((retry_q[p] || retry_set[p]) && (fill_q.valid || mmu_idle));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_q <= '0;
      walk_done_q <= '0;
    end else begin
      retry_q <= (retry_q | retry_set) & ~done_pulse;
      walk_done_q <= done_pulse;
    end
  end

  assign itlb.walk_done = walk_done_q[PORT_FETCH];
  assign dtlb.walk_done = walk_done_q[PORT_DATA];

  // ---------------------------------------------------------------------------
  // sfence.vma: busy while the L2 TLB RAMs are invalidated
  // ---------------------------------------------------------------------------
  assign sfence.busy = l2_busy;

  // ---------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------
  assign perf.mmu.itlb_miss = itlb.resp_valid && itlb.resp_miss;
  assign perf.mmu.dtlb_miss = dtlb.resp_valid && dtlb.resp_miss;
  assign perf.mmu.itlb_walk = m1_start && m1_port_q == PORT_FETCH;
  assign perf.mmu.dtlb_walk = m1_start && m1_port_q == PORT_DATA;

endmodule
