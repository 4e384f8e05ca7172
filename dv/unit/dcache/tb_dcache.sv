// Unit test of wh_dcache with wh_biu, wh_axi_async_bridge (core clock 400 MHz, system
// clock 250 MHz) and the bench's AXI4 slave memory (tb_axi_mem), written from the D-cache
// chapter, the interfaces chapter, the LSU chapter and the architecture's memory system.
//
// Drivers play the LSU and the MMU: a load pipeline (one load a cycle in S+3, s4_paddr
// and s4_kill in S+4, a pool of load-queue slots that wait for refill_valid of their
// MSHR, for any refill after an MSHR-full replay, or retry after a bank conflict); the
// committed-store drain (in order, random masks, a small footprint that overflows the
// sets); the head port (AMOs, LR, SC on cacheable lines, uncached loads and stores in the
// I/O region); the walker port (PTE reads and A/D compare-and-sets, one per walker; the
// cache makes a compare-and-set at memory, and this memory answers its exclusive read
// OKAY, so its write is an ordinary one); fence.i cleans;
// random flushes. Expected values come from a reference memory updated by every store
// at its done, every atomic and uncached store at its response. A load whose doubleword
// has a store or atomic in flight is killed in S+4, as the LSU's store-queue search
// does. Errors: a page of lines whose refills fail (three kinds) and a page whose
// write-backs fail; every error answer and bus_err report is checked against them. After
// each clean the bus memory must equal the reference. A reset of both domains is
// applied under traffic. AXI: no read of a line while a write of it is outstanding.
// +test=stream first measures the miss latency of isolated loads (printed, no target),
// then streaming misses (one load per line, the 100-cycle memory) in bytes per core
// cycle from AXI; under 4 at vision-host it fails.
// +test=resv: LR on a line, loads of fresh lines of its set (eviction pressure), SC after
// a random delay: within the 128-cycle hold of the D-cache chapter the line must stay (no
// eviction notice, the SC writes); after it, the SC fails exactly when the line's eviction
// notice came.
module tb_dcache;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_common_pkg::*;
  import tb_axi_mem_pkg::*;
  import tb_dcache_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned NM = CFG.dcache_mshrs;
  localparam int unsigned NWALK = CFG.page_walkers;
  localparam int unsigned NSLOT = (CFG.lq_entries < 8) ? 8 : CFG.lq_entries;
  localparam int unsigned SQ_MAX = 12;
  // Stimulus seed: SEED_BASE, or +seed=<hex> (the bus memory's seed stays SEED_BASE's)
  localparam longint unsigned SEED_BASE = 64'hDCAC_4E00_0000_0001 + 64'(CONFIG);
  longint unsigned SEED;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;
  localparam int unsigned RANDOM_CYCLES = 80000;
  localparam int unsigned CLEAN_EVERY = 12000;
  localparam int unsigned TIMEOUT = 40000;
  localparam int unsigned MAX_TRIES = 2000;
  localparam int unsigned STREAM_WINDOW = 4000;
  localparam real STREAM_TARGET = 4.0;
  localparam int unsigned MEM_LAT_SYS = 63;
  localparam int unsigned LAT_LOADS = 32;
  localparam paddr_t LAT_BASE = STREAM_BASE + 40'h8_0000;  // 252 ns: 100 core cycles and a fraction

  typedef enum int unsigned {
    LS_FREE,
    LS_READY,
    LS_ISSUED,
    LS_WAIT_M,
    LS_WAIT_ANY
  } ls_state_e;

  typedef struct {
    ls_state_e st;
    paddr_t pa;
    mem_size_e size;
    int unsigned mshr;
    int unsigned tries;
    longint unsigned t0;
    longint unsigned t_issue;  // cycle of the first S+3 request
  } lslot_t;

  typedef struct {
    paddr_t pa;
    xlen_t data;
    logic [7:0] mask;
  } st_t;

  // ---------------------------------------------------------------------------
  // Clocks, resets, DUT
  // ---------------------------------------------------------------------------
  logic core_clk;
  logic sys_clk;
  logic core_rst_n;
  logic sys_rst_n;
  logic sys_ready;
  longint unsigned cycle;
  bit in_reset;

  initial begin
    core_clk = 1'b0;
    sys_clk = 1'b0;
  end
  always #1.25ns core_clk = ~core_clk;
  always #2ns sys_clk = ~sys_clk;
  initial cycle = 0;
  always @(posedge core_clk) cycle <= cycle + 1;

  wh_dcache_ld_if ld_if ();
  wh_dcache_st_if st_if ();
  wh_dcache_head_if hd_if ();
  wh_ptw_if ptw_if ();
  wh_flush_if fl_if ();
  wh_mem_if #(.ID_BITS(4)) dmem_if ();
  wh_mem_if #(.ID_BITS(1)) imem_if ();
  wh_perf_if perf_if ();
  wh_csr_status_if csr_if ();
  wh_axi_if axi_core ();
  wh_axi_if axi_sys ();
  logic bus_err_valid;
  logic bus_err_refill;
  line_addr_t bus_err_line;
  logic proto_err_valid;

  wh_dcache #(
      .CFG(CFG)
  ) u_dut (
      .clk           (core_clk),
      .rst_n         (core_rst_n),
      .ld_i          (ld_if),
      .st_i          (st_if),
      .head_i        (hd_if),
      .ptw_i         (ptw_if),
      .flush_i       (fl_if),
      .mem_o         (dmem_if),
      .csr_i         (csr_if),
      .perf_o        (perf_if),
      .bus_err_valid (bus_err_valid),
      .bus_err_refill(bus_err_refill),
      .bus_err_line  (bus_err_line)
  );

  wh_biu #(
      .CFG(CFG)
  ) u_biu (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .sys_ready(sys_ready),
      .icache   (imem_if),
      .dcache   (dmem_if),
      .axi      (axi_core),
      .proto_err_valid(proto_err_valid),
      .proto_err_cause(),
      .proto_err_id   (),
      .proto_err_more ()
  );

  // The slave keeps to the protocol: no violation may be reported
  always @(posedge core_clk) begin : p_proto_check
    if (core_rst_n && proto_err_valid) tb_fail("bus interface reports a protocol violation");
  end

  // The privilege of the accesses changes now and then (AxPROT only; not checked here)
  initial begin : p_status
    csr_if.mwhctl = '1;
    csr_if.priv = PRIV_M;
    csr_if.ld_st_priv = PRIV_M;
    csr_if.sum = 1'b0;
    csr_if.mxr = 1'b0;
    csr_if.satp = '0;
    forever begin
      repeat (997) @(posedge core_clk);
      csr_if.ld_st_priv = (csr_if.ld_st_priv == PRIV_M) ? PRIV_U : PRIV_M;
    end
  end

  wh_axi_async_bridge u_bridge (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_n),
      .core      (axi_core),
      .sys_clk   (sys_clk),
      .sys_rst_n (sys_rst_n),
      .sys       (axi_sys)
  );

  wh_sync_2ff #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sys_ready_sync (
      .clk  (core_clk),
      .rst_n(core_rst_n),
      .d    (sys_rst_n),
      .q    (sys_ready)
  );

  tb_axi_mem #(
      .SEED(SEED_BASE ^ 64'h77)
  ) u_mem (
      .clk  (sys_clk),
      .rst_n(sys_rst_n),
      .axi  (axi_sys)
  );

  // The I-cache port of the bus interface is idle
  assign imem_if.rd_req_valid = 1'b0;
  assign imem_if.rd_req_addr = '0;
  assign imem_if.rd_req_line = 1'b0;
  assign imem_if.rd_req_size = '0;
  assign imem_if.rd_req_id = '0;
  assign imem_if.wr_req_valid = 1'b0;
  assign imem_if.wr_req_addr = '0;
  assign imem_if.wr_req_line = 1'b0;
  assign imem_if.wr_req_size = '0;
  assign imem_if.wr_req_id = '0;
  assign imem_if.rd_req_excl = 1'b0;
  assign imem_if.wr_req_excl = 1'b0;
  assign imem_if.wr_data_valid = 1'b0;
  assign imem_if.wr_data = '0;
  assign imem_if.wr_strb = '0;
  assign imem_if.wr_data_last = 1'b0;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge core_clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // Reference memory (16-byte beats, like the bus memory) and claims
  // ---------------------------------------------------------------------------
  bus_data_t ref_mem[longint unsigned];
  int unsigned sclaim[longint unsigned];  // stores in the SQ or the drain, per doubleword
  int unsigned xclaim[longint unsigned];  // atomics (head, walker OR) in flight
  int unsigned rclaim[longint unsigned];  // walker reads in flight

  function automatic xlen_t bus_rd64(paddr_t pa);
    bus_data_t b;
    b = read_beat(pa);
    return pa[3] ? b[127:64] : b[63:0];
  endfunction

  function automatic xlen_t ref_rd64(paddr_t pa);
    bus_data_t b;
    longint unsigned k;
    k = 64'(pa >> 4);
    b = ref_mem.exists(k) ? ref_mem[k] : init_beat(pa);
    return pa[3] ? b[127:64] : b[63:0];
  endfunction

  // A load served early from the refill of a failing line: every byte is the bus memory's,
  // or the reference's where a store merged into this refill's MSHR wrote it. A store
  // merged into an earlier failed refill of the line is lost with it, so per byte the
  // value is the memory's or the latest store's, never another.
  function automatic bit failed_line_data_ok(paddr_t pa, xlen_t data);
    xlen_t bus;
    xlen_t exp;
    bus = bus_rd64(pa);
    exp = ref_rd64(pa);
    for (int unsigned i = 0; i < 8; i++) begin
      if (data[8*i+:8] != bus[8*i+:8] && data[8*i+:8] != exp[8*i+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  longint unsigned trace_dw;  // +trace_dw=<hex doubleword address>: log its events

  function automatic void trace(paddr_t pa, string what);
    if (trace_dw == 1 || (trace_dw != 0 && 64'(pa >> 6) == (trace_dw >> 6)))
      $display("%0d: %h %s", cycle, pa, what);
  endfunction

  function automatic void ref_wr64(paddr_t pa, xlen_t data, logic [7:0] mask);
    bus_data_t b;
    longint unsigned k;
    trace(pa, $sformatf("reference write %h mask %h", data, mask));
    k = 64'(pa >> 4);
    b = ref_mem.exists(k) ? ref_mem[k] : init_beat(pa);
    if (pa[3]) b[127:64] = merge64(b[127:64], data, mask);
    else b[63:0] = merge64(b[63:0], data, mask);
    ref_mem[k] = b;
  endfunction

  // Where a wrong value may come from: every doubleword of the footprint and the
  // page-table page whose reference or initial value is v
  function automatic void find_value(xlen_t v);
    paddr_t pa;
    for (int p = 0; p < FP_PAGES + 1; p++) begin
      for (int d = 0; d < 512; d++) begin
        pa = (p == FP_PAGES ? PTE_PAGE : MEM_BASE + paddr_t'(p * 4096)) + paddr_t'(d * 8);
        if (ref_rd64(pa) == v) $display("  the value is the reference at %h", pa);
        if ((pa[3] ? init_beat(pa) [127:64] : init_beat(pa) [63:0]) == v) begin
          $display("  the value is the initial content at %h", pa);
        end
      end
    end
  endfunction

  function automatic longint unsigned dw(paddr_t pa);
    return 64'(pa >> 3);
  endfunction

  function automatic int unsigned cnt(ref int unsigned m[longint unsigned], input paddr_t pa);
    if (!m.exists(dw(pa))) return 0;
    return m[dw(pa)];
  endfunction

  function automatic void inc(ref int unsigned m[longint unsigned], input paddr_t pa);
    m[dw(pa)] = cnt(m, pa) + 1;
  endfunction

  function automatic void dec(ref int unsigned m[longint unsigned], input paddr_t pa);
    if (cnt(m, pa) == 0) tb_fail($sformatf("bench: claim underflow at %h", pa));
    m[dw(pa)] = m[dw(pa)] - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Control and statistics
  // ---------------------------------------------------------------------------
  longint unsigned rng_ld;
  longint unsigned rng_st;
  longint unsigned rng_hd;
  longint unsigned rng_pw;
  longint unsigned rng_ctl;
  bit stream_mode;
  bit conflict_mode;
  int unsigned conflict_next;
  longint unsigned evict_seen_cyc[line_addr_t];  // last eviction notice of a line
  longint unsigned stream_next;
  int unsigned ld_pct;
  int unsigned st_pct;
  int unsigned hd_pct;
  int unsigned pw_pct;
  int unsigned kill_pct;
  bit err_areas;  // accesses may go to the error pages
  bit stores_on;
  bit atomics_on;  // head atomics and walker ORs
  bit head_on;
  bit flush_on;

  int unsigned n_hit;
  int unsigned n_miss;
  int unsigned n_secondary;
  int unsigned n_bank;
  int unsigned n_full;
  int unsigned n_ld_err;
  int unsigned n_killed;
  int unsigned n_stores;
  int unsigned n_hd[4];  // uncached load, uncached store, LR/SC, AMO
  int unsigned n_hd_err;
  int unsigned n_pw_rd;
  int unsigned n_pw_or;
  int unsigned n_pw_cas_fail;
  int unsigned n_sc_ok;
  int unsigned n_sc_fail;
  int unsigned n_pw_err;
  int unsigned n_bus_err_refill;
  int unsigned n_bus_err_wb;
  int unsigned n_cleans;
  int unsigned n_wbb_hazard;
  int unsigned n_perf[4];  // miss, writeback, mshr full cycles, bank conflicts
  longint unsigned n_rd_beats;
  longint unsigned lat_last;  // cycles from the first S+3 request to the data of the last hit

  initial begin
    if (!$value$plusargs("seed=%h", SEED)) SEED = SEED_BASE;
    rng_ld = SEED ^ 64'h11;
    rng_st = SEED ^ 64'h22;
    rng_hd = SEED ^ 64'h33;
    rng_pw = SEED ^ 64'h44;
    rng_ctl = SEED ^ 64'h55;
    in_reset = 1'b1;
    stream_mode = 1'b0;
    conflict_mode = 1'b0;
    conflict_next = 0;
    stream_next = 0;
    ld_pct = 0;
    st_pct = 0;
    hd_pct = 0;
    pw_pct = 0;
    kill_pct = 5;
    err_areas = 1'b0;
    stores_on = 1'b0;
    atomics_on = 1'b0;
    head_on = 1'b1;
    flush_on = 1'b0;
    n_hit = 0;
    n_miss = 0;
    n_secondary = 0;
    n_bank = 0;
    n_full = 0;
    n_ld_err = 0;
    n_killed = 0;
    n_stores = 0;
    n_hd = '{0, 0, 0, 0};
    n_hd_err = 0;
    n_pw_rd = 0;
    n_pw_or = 0;
    n_pw_cas_fail = 0;
    n_sc_ok = 0;
    n_sc_fail = 0;
    n_pw_err = 0;
    n_bus_err_refill = 0;
    n_bus_err_wb = 0;
    n_cleans = 0;
    n_wbb_hazard = 0;
    n_perf = '{0, 0, 0, 0};
    n_rd_beats = 0;
  end

  // ---------------------------------------------------------------------------
  // Address choice
  // ---------------------------------------------------------------------------
  function automatic paddr_t fp_line(ref longint unsigned rng);
    int unsigned page;
    page = rng_chance(rng, 60) ? rng_range(rng, 0, HOT_PAGES - 1) : rng_range(rng, 0, FP_PAGES - 1);
    return MEM_BASE + paddr_t'(page * 4096 + rng_range(rng, 0, FP_LINES - 1) * 64);
  endfunction

  function automatic paddr_t err_line(ref longint unsigned rng, input paddr_t page);
    return page + paddr_t'(rng_range(rng, 0, FP_LINES - 1) * 64);
  endfunction

  function automatic paddr_t pte_dword(ref longint unsigned rng);
    return PTE_PAGE + paddr_t'(rng_range(rng, 0, PTE_DWORDS - 1) * 8);
  endfunction

  // Aligned access of 2**size bytes somewhere in the line
  function automatic paddr_t in_line(ref longint unsigned rng, input paddr_t line,
                                     input int unsigned size);
    return line + (paddr_t'(rng_range(rng, 0, 63)) & ~((paddr_t'(1) << size) - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Load pipeline driver (S+3 request, S+4 kill and response) and load-queue slots
  // ---------------------------------------------------------------------------
  lslot_t ls[NSLOT];
  bit p3_valid;
  int unsigned p3_slot;
  bit p3_kill;
  bit p4_valid;
  int unsigned p4_slot;
  bit p4_kill;
  bit mshr_known[NM];
  line_addr_t mshr_line[NM];

  function automatic void new_load(int unsigned i);
    paddr_t line;
    int unsigned r;
    int unsigned s;
    s = rng_range(rng_ld, 0, 3);
    if (stream_mode) begin
      line = STREAM_BASE + paddr_t'(stream_next * 64);
      stream_next++;
      s = 3;
    end else if (conflict_mode) begin
      // Fresh lines of set 0 (4 KiB apart): every one misses and is installed there
      line = STREAM_BASE + paddr_t'((conflict_next % 256) * 4096);
      conflict_next++;
      s = 3;
    end else begin
      r = rng_range(rng_ld, 0, 99);
      if (err_areas && r < 5) line = err_line(rng_ld, RD_ERR_PAGE);
      else if (r < 12) line = {pte_dword(rng_ld) [PADDR_BITS-1:6], 6'b0};
      else if (r < 15) line = IO_BASE + paddr_t'(rng_range(rng_ld, 0, IO_BYTES / 64 - 1) * 64);
      else line = fp_line(rng_ld);
    end
    ls[i].st = LS_READY;
    ls[i].pa = in_line(rng_ld, line, s);
    ls[i].size = mem_size_e'(s);
    ls[i].tries = 0;
    ls[i].t0 = cycle;
  endfunction

  function automatic void check_load_resp();
    lslot_t l;
    int unsigned nout;
    l = ls[p4_slot];
    trace(l.pa, $sformatf(
          "load S+4 kill %0b hit %0b miss %0b replay %0b err %0b data %h",
          p4_kill,
          ld_if.resp_hit,
          ld_if.resp_miss,
          ld_if.resp_replay,
          ld_if.resp_err,
          ld_if.resp_data
          ));
    if (!ld_if.resp_valid) tb_fail($sformatf("load at %h: no resp_valid in S+4", l.pa));
    nout = int'(ld_if.resp_hit) + int'(ld_if.resp_miss) + int'(ld_if.resp_replay)
        + int'(ld_if.resp_err);
    if (nout != 1) tb_fail($sformatf("load at %h: %0d outcomes in S+4", l.pa, nout));
    ls[p4_slot].tries = l.tries + 1;
    if (l.tries + 1 > MAX_TRIES) tb_fail($sformatf("load at %h: %0d tries", l.pa, MAX_TRIES));
    if (p4_kill) begin
      // An I/O load leaves for the head engine; other killed loads are sent again
      n_killed++;
      ls[p4_slot].st = (area_of(l.pa) == AREA_IO) ? LS_FREE : LS_READY;
      return;
    end
    if (ld_if.resp_hit) begin
      // Early restart serves a beat that arrived without error: only a line whose one
      // failing beat is another may answer a load
      if (area_of(
              l.pa
          ) == AREA_RD_ERR && !(line_err(
              l.pa
          ) == ERR_SLV_BEAT && int'(l.pa[5:4]) != err_beat(
              l.pa
          ))) begin
        tb_fail($sformatf("load hit on failed line %h", l.pa));
      end
      // Stores into a failing line are lost with its refill (reported as bus_err): its
      // buffer then holds the bus memory's bytes and the bytes of the stores merged into
      // the current refill, which a load served early may read
      if (ld_if.resp_data != ref_rd64(
              l.pa
          ) && !(area_of(
              l.pa
          ) == AREA_RD_ERR && failed_line_data_ok(
              l.pa, ld_if.resp_data
          ))) begin
        find_value(ld_if.resp_data);
        tb_fail($sformatf("load at %h: data %h, expected %h", l.pa, ld_if.resp_data, ref_rd64(l.pa)
                ));
      end
      n_hit++;
      lat_last = cycle - l.t_issue;
      ls[p4_slot].st = LS_FREE;
    end else if (ld_if.resp_err) begin
      if (area_of(l.pa) != AREA_RD_ERR) tb_fail($sformatf("load at %h: resp_err", l.pa));
      n_ld_err++;
      ls[p4_slot].st = LS_FREE;
    end else if (ld_if.resp_miss) begin
      if (int'(ld_if.resp_mshr) >= NM) tb_fail($sformatf("resp_mshr %0d", ld_if.resp_mshr));
      if (ld_if.refill_valid && ld_if.refill_mshr == ld_if.resp_mshr) begin
        tb_fail($sformatf("resp_miss and refill_valid of MSHR %0d in one cycle", ld_if.resp_mshr));
      end
      if (mshr_known[ld_if.resp_mshr]) begin
        if (mshr_line[ld_if.resp_mshr] != l.pa[PADDR_BITS-1:6]) begin
          tb_fail($sformatf(
                  "MSHR %0d: miss of line %h while it holds line %h",
                  ld_if.resp_mshr,
                  l.pa[PADDR_BITS-1:6],
                  mshr_line[ld_if.resp_mshr]
                  ));
        end
        n_secondary++;
      end
      mshr_known[ld_if.resp_mshr] = 1'b1;
      mshr_line[ld_if.resp_mshr] = l.pa[PADDR_BITS-1:6];
      n_miss++;
      ls[p4_slot].st = LS_WAIT_M;
      ls[p4_slot].mshr = int'(ld_if.resp_mshr);
    end else begin
      if (ld_if.resp_cause == REPLAY_BANK_CONFLICT) begin
        n_bank++;
        ls[p4_slot].st = LS_READY;
      end else if (ld_if.resp_cause == REPLAY_DCACHE_MISS) begin
        if (ld_if.refill_valid) tb_fail("no-MSHR replay in a cycle with refill_valid");
        n_full++;
        ls[p4_slot].st = LS_WAIT_ANY;
      end else begin
        tb_fail($sformatf("load at %h: replay cause %s", l.pa, ld_if.resp_cause.name()));
      end
    end
  endfunction

  // A load is killed in S+4 when a store or an atomic of its doubleword is in flight (the
  // LSU forwards or waits), when it is an I/O address, or at random (TLB miss, kill)
  function automatic bit load_kill(paddr_t pa);
    if (cnt(sclaim, pa) != 0 || cnt(xclaim, pa) != 0) return 1'b1;
    return area_of(pa) == AREA_IO;
  endfunction

  always @(posedge core_clk) begin : p_load
    int cand[$];
    int k;
    if (!core_rst_n || in_reset) begin
      ld_if.req_valid <= 1'b0;
      ld_if.s4_kill <= 1'b1;
      p3_valid = 1'b0;
      p4_valid = 1'b0;
    end else begin
      if (p4_valid) check_load_resp();
      else if (ld_if.resp_valid) tb_fail("load response with no load in S+4");
      if (ld_if.refill_valid) begin
        if (int'(ld_if.refill_mshr) >= NM) tb_fail("refill_mshr out of range");
        for (int i = 0; i < NSLOT; i++) begin
          if (ls[i].st == LS_WAIT_ANY
              || (ls[i].st == LS_WAIT_M && ls[i].mshr == int'(ld_if.refill_mshr))) begin
            ls[i].st = LS_READY;
          end
        end
        mshr_known[ld_if.refill_mshr] = 1'b0;
      end
      // S+3 -> S+4
      p4_valid = p3_valid;
      p4_slot = p3_slot;
      p4_kill = p3_kill || rng_chance(rng_ld, kill_pct);
      ld_if.s4_paddr <= p3_valid ? ls[p3_slot].pa : '0;
      ld_if.s4_kill <= p4_kill;
      // New loads and the next S+3
      cand.delete();
      for (int i = 0; i < NSLOT; i++) begin
        if (ls[i].st == LS_FREE && rng_chance(rng_ld, ld_pct)) new_load(i);
        if (ls[i].st == LS_READY) cand.push_back(i);
      end
      p3_valid = 1'b0;
      if (cand.size() != 0 && rng_chance(rng_ld, stream_mode ? 100 : 85)) begin
        k = cand[rng_range(rng_ld, 0, cand.size() - 1)];
        p3_valid = 1'b1;
        p3_slot = k;
        p3_kill = load_kill(ls[k].pa);
        if (ls[k].tries == 0) ls[k].t_issue = cycle;
        ls[k].st = LS_ISSUED;
      end
      ld_if.req_valid <= p3_valid;
      ld_if.req_vaddr <= p3_valid ? va_of(ls[p3_slot].pa) : '0;
      ld_if.req_size <= p3_valid ? ls[p3_slot].size : MEM_SIZE_B;
      // Hang check
      for (int i = 0; i < NSLOT; i++) begin
        if (ls[i].st != LS_FREE && cycle - ls[i].t0 > 64'(TIMEOUT)) begin
          tb_fail($sformatf(
                  "load at %h not complete after %0d cycles (state %s)",
                  ls[i].pa,
                  TIMEOUT,
                  ls[i].st.name()
                  ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Store drain driver
  // ---------------------------------------------------------------------------
  st_t sq[$];  // committed, not yet taken
  st_t st_out[$];  // taken, done pending
  // A cacheable head access (LR, SC, AMO) is the ROB head: the stores committed before it
  // (those in sq when it starts) still drain, no store commits after it until it answers,
  // as in the core. Without this, a stream of younger stores would keep the store pipeline
  // busy and the atomic, which the cache issues only with that pipeline empty, would starve.
  bit st_hold_atomic;
  int unsigned st_older_left;  // stores in sq that are older than the held atomic
  longint unsigned st_head_t0;
  longint unsigned rd_err_store_t[longint unsigned];  // last store taken, per failing line
  longint unsigned wr_err_store_t[longint unsigned];  // last store done, per failing line
  longint unsigned rd_err_report_t[longint unsigned];
  longint unsigned wr_err_report_t[longint unsigned];

  function automatic bit gen_store(output st_t s);
    paddr_t line;
    paddr_t pa;
    int unsigned r;
    int unsigned sz;
    r = rng_range(rng_st, 0, 99);
    if (err_areas && r < 3) line = err_line(rng_st, RD_ERR_PAGE);
    else if (err_areas && r < 6) line = err_line(rng_st, WR_ERR_PAGE);
    else if (r < 12) line = {pte_dword(rng_st) [PADDR_BITS-1:6], 6'b0};
    else line = fp_line(rng_st);
    sz = rng_range(rng_st, 0, 3);
    pa = in_line(rng_st, line, sz);
    if (cnt(xclaim, pa) != 0 || cnt(rclaim, pa) != 0) return 1'b0;
    s.pa = {pa[PADDR_BITS-1:3], 3'b0};
    s.data = {rng_next(rng_st)};
    s.mask = size_mask(pa, sz);
    return 1'b1;
  endfunction

  always @(posedge core_clk) begin : p_store
    st_t s;
    if (!core_rst_n || in_reset) begin
      st_if.req_valid <= 1'b0;
    end else begin
      if (st_if.done) begin
        if (st_out.size() == 0) tb_fail("store done with no store taken");
        s = st_out.pop_front();
        ref_wr64(s.pa, s.data, s.mask);
        dec(sclaim, s.pa);
        if (area_of(s.pa) == AREA_WR_ERR) wr_err_store_t[64'(s.pa>>6)] = cycle;
        n_stores++;
      end
      if (st_if.req_valid && st_if.req_ready) begin
        s = sq.pop_front();
        if (st_hold_atomic) begin
          if (st_older_left == 0) tb_fail("bench: a store younger than a head atomic was taken");
          st_older_left--;
        end
        trace(s.pa, $sformatf("store taken %h mask %h", s.data, s.mask));
        st_out.push_back(s);
        if (area_of(s.pa) == AREA_RD_ERR) rd_err_store_t[64'(s.pa>>6)] = cycle;
        st_head_t0 = cycle;
      end
      if (stores_on && !st_hold_atomic && sq.size() < SQ_MAX && rng_chance(rng_st, st_pct)) begin
        if (gen_store(s)) begin
          if (sq.size() == 0) st_head_t0 = cycle;
          sq.push_back(s);
          trace(s.pa, $sformatf("store queued %h mask %h", s.data, s.mask));
          inc(sclaim, s.pa);
        end
      end
      if (!st_if.req_valid || st_if.req_ready) begin
        if (sq.size() != 0 && (!st_hold_atomic || st_older_left != 0) && rng_chance(
                rng_st, 80
            )) begin
          st_if.req_valid <= 1'b1;
          st_if.req_paddr <= sq[0].pa;
          st_if.req_data <= sq[0].data;
          st_if.req_mask <= sq[0].mask;
        end else begin
          st_if.req_valid <= 1'b0;
        end
      end
      if ((sq.size() != 0 || st_out.size() != 0) && cycle - st_head_t0 > 64'(TIMEOUT)) begin
        tb_fail($sformatf("store drain stuck for %0d cycles", TIMEOUT));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head port driver: AMOs, LR, SC, uncached loads and stores, one at a time
  // ---------------------------------------------------------------------------
  bit hd_busy;
  bit hd_taken;
  mem_op_e hd_op;
  mem_size_e hd_size;
  paddr_t hd_pa;
  xlen_t hd_wdata;
  bit hd_io;
  longint unsigned hd_t0;

  function automatic bit gen_head();
    int unsigned r;
    int unsigned sz;
    paddr_t line;
    r = rng_range(rng_hd, 0, 99);
    hd_wdata = rng_next(rng_hd);
    if (r < 40) begin
      hd_io = 1'b1;
      hd_op = rng_chance(rng_hd, 50) ? MEM_LOAD : MEM_STORE;
      sz = rng_range(rng_hd, 0, 3);
      if (rng_chance(rng_hd, 15)) line = IO_ERR_BASE + paddr_t'(rng_range(rng_hd, 0, 15) * 64);
      else line = IO_BASE + paddr_t'(rng_range(rng_hd, 0, IO_BYTES / 64 - 1) * 64);
    end else begin
      if (!atomics_on) return 1'b0;
      hd_io = 1'b0;
      r = rng_range(rng_hd, 0, 99);
      if (r < 15) hd_op = MEM_LR;
      else if (r < 30) hd_op = MEM_SC;
      else hd_op = mem_op_e'(rng_range(rng_hd, int'(MEM_AMO_SWAP), int'(MEM_AMO_MAXU)));
      sz = rng_range(rng_hd, 2, 3);
      r = rng_range(rng_hd, 0, 99);
      if (err_areas && r < 10) line = err_line(rng_hd, RD_ERR_PAGE);
      else if (r < 25) line = {pte_dword(rng_hd) [PADDR_BITS-1:6], 6'b0};
      else line = fp_line(rng_hd);
    end
    hd_size = mem_size_e'(sz);
    hd_pa = in_line(rng_hd, line, sz);
    if (!hd_io) begin
      if (cnt(sclaim, hd_pa) != 0 || cnt(xclaim, hd_pa) != 0 || cnt(rclaim, hd_pa) != 0) begin
        return 1'b0;
      end
      // As the LSU does, mostly after the store queue has drained
      if (rng_chance(rng_hd, 70) && (sq.size() != 0 || st_out.size() != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_head_resp();
    bit exp_err;
    xlen_t old;
    // An SC answers 0 when it wrote and 1 when its line was not in the cache (no write, no
    // error); the memory compare after each clean checks which one happened
    if (!hd_io && hd_op == MEM_SC) begin
      if (hd_if.resp_err || hd_if.resp_rdata[63:1] != '0) begin
        tb_fail($sformatf(
                "SC at %h: resp_err %0b, resp_rdata %h", hd_pa, hd_if.resp_err, hd_if.resp_rdata));
      end
      if (hd_if.resp_rdata[0]) begin
        n_sc_fail++;
        return;
      end
      if (area_of(hd_pa) == AREA_RD_ERR) tb_fail($sformatf("SC at %h wrote a failing line", hd_pa));
      n_sc_ok++;
      ref_wr64(hd_pa, amo_new(hd_op, hd_size, hd_pa, ref_rd64(hd_pa), hd_wdata), 8'hFF);
      return;
    end
    exp_err = hd_io ? (area_of(hd_pa) == AREA_IO_ERR) : (area_of(hd_pa) == AREA_RD_ERR);
    if (hd_if.resp_err != exp_err) begin
      tb_fail(
          $sformatf(
          "head %s at %h: resp_err %0b, expected %0b", hd_op.name(), hd_pa, hd_if.resp_err, exp_err
          ));
    end
    if (exp_err) begin
      n_hd_err++;
      return;
    end
    old = ref_rd64(hd_pa);
    if (hd_op != MEM_STORE && hd_op != MEM_SC && hd_if.resp_rdata != old) begin
      tb_fail(
          $sformatf(
          "head %s at %h: resp_rdata %h, expected %h", hd_op.name(), hd_pa, hd_if.resp_rdata, old));
    end
    if (hd_io) begin
      if (hd_op == MEM_STORE) ref_wr64(hd_pa, hd_wdata, size_mask(hd_pa, int'(hd_size)));
    end else if (hd_op != MEM_LR) begin
      ref_wr64(hd_pa, amo_new(hd_op, hd_size, hd_pa, old, hd_wdata), 8'hFF);
    end
  endfunction

  always @(posedge core_clk) begin : p_head
    if (!core_rst_n || in_reset) begin
      hd_if.req_valid <= 1'b0;
      hd_busy = 1'b0;
      st_hold_atomic = 1'b0;
      hd_taken = 1'b0;
    end else begin
      if (hd_if.resp_valid) begin
        if (!hd_taken) tb_fail("head response with no request taken");
        check_head_resp();
        trace(hd_pa, "head access answered");
        if (!hd_io) dec(xclaim, hd_pa);
        st_hold_atomic = 1'b0;
        hd_busy = 1'b0;
        hd_taken = 1'b0;
      end
      if (hd_if.req_valid && hd_if.req_ready) begin
        hd_taken = 1'b1;
        if (hd_io) n_hd[hd_op==MEM_LOAD?0 : 1]++;
        else n_hd[(hd_op==MEM_LR||hd_op==MEM_SC)?2 : 3]++;
      end
      if (!hd_busy && head_on && rng_chance(rng_hd, hd_pct)) begin
        if (gen_head()) begin
          hd_busy = 1'b1;
          hd_t0 = cycle;
          trace(hd_pa, "head access requested");
          if (!hd_io) begin
            inc(xclaim, hd_pa);
            st_hold_atomic = 1'b1;
            st_older_left = sq.size();
          end
        end
      end
      hd_if.req_valid <= hd_busy && !hd_taken && !(hd_if.req_valid && hd_if.req_ready);
      hd_if.req_op <= hd_op;
      hd_if.req_size <= hd_size;
      hd_if.req_paddr <= hd_pa;
      hd_if.req_wdata <= hd_wdata;
      hd_if.req_io <= hd_io;
      if (hd_busy && cycle - hd_t0 > 64'(TIMEOUT)) begin
        tb_fail($sformatf("head %s at %h not answered", hd_op.name(), hd_pa));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walker port driver: one PTE read or A/D OR per walker
  // ---------------------------------------------------------------------------
  bit pw_busy[NWALK];
  bit pw_taken[NWALK];
  bit pw_or[NWALK];
  paddr_t pw_pa[NWALK];
  xlen_t pw_mask[NWALK];  // compare-and-set: the new value
  xlen_t pw_cmp[NWALK];
  longint unsigned pw_t0[NWALK];
  bit pw_req_valid;
  int unsigned pw_req_w;

  function automatic bit gen_walk(int unsigned w);
    int unsigned r;
    paddr_t pa;
    r = rng_range(rng_pw, 0, 99);
    if (err_areas && r < 8) pa = in_line(rng_pw, err_line(rng_pw, RD_ERR_PAGE), 3);
    else if (r < 30) pa = in_line(rng_pw, fp_line(rng_pw), 3);
    else pa = pte_dword(rng_pw);
    pw_or[w] = atomics_on && rng_chance(rng_pw, 25);
    if (cnt(sclaim, pa) != 0 || cnt(xclaim, pa) != 0) return 1'b0;
    if (pw_or[w] && cnt(rclaim, pa) != 0) return 1'b0;
    case (rng_range(
        rng_pw, 0, 3
    ))
      0: pw_mask[w] = 64'h40;
      1: pw_mask[w] = 64'h80;
      2: pw_mask[w] = 64'hC0;
      default: pw_mask[w] = rng_next(rng_pw) & rng_next(rng_pw) & rng_next(rng_pw);
    endcase
    // A compare-and-set compares with the current value (written) or, as when another
    // master changed the PTE since the walk read it, with a different one (not written);
    // the claims keep every other writer off the doubleword until the answer
    pw_cmp[w] = ref_rd64(pa);
    if (rng_chance(rng_pw, 30)) pw_cmp[w] = pw_cmp[w] ^ (64'd1 << rng_range(rng_pw, 0, 63));
    pw_mask[w] = pw_cmp[w] | pw_mask[w];
    pw_pa[w] = pa;
    return 1'b1;
  endfunction

  always @(posedge core_clk) begin : p_walk
    int unsigned w;
    bit exp_err;
    xlen_t exp_data;
    if (!core_rst_n || in_reset) begin
      ptw_if.req_valid <= 1'b0;
      pw_req_valid = 1'b0;
      for (int i = 0; i < NWALK; i++) begin
        pw_busy[i] = 1'b0;
        pw_taken[i] = 1'b0;
      end
    end else begin
      if (ptw_if.resp_valid) begin
        w = int'(ptw_if.resp_walker);
        if (w >= NWALK || !pw_taken[w]) tb_fail($sformatf("walker response for walker %0d", w));
        exp_err = area_of(pw_pa[w]) == AREA_RD_ERR;
        exp_data = ref_rd64(pw_pa[w]);
        // A compare-and-set is made at memory with one 8-byte read and, if it matches, one
        // write: in the read-error page (no line of which is ever cached, so memory holds its
        // value) it fails only when the beat of its doubleword fails or its write is made
        if (pw_or[w] && exp_err) begin
          exp_data = bus_rd64(pw_pa[w]);
          exp_err = beat_resp(pw_pa[w]) != RESP_OKAY ||
              (exp_data == pw_cmp[w] && write_resp(pw_pa[w]) != RESP_OKAY);
        end
        if (ptw_if.resp_err != exp_err) begin
          tb_fail($sformatf("walker %0d at %h: resp_err %0b", w, pw_pa[w], ptw_if.resp_err));
        end
        if (!exp_err && ptw_if.resp_data != exp_data) begin
          tb_fail(
              $sformatf(
              "walker %0d at %h: resp_data %h, expected %h", w, pw_pa[w], ptw_if.resp_data, exp_data
              ));
        end
        if (pw_or[w] && !exp_err && ptw_if.resp_retry) begin
          tb_fail($sformatf(
                  "walker %0d at %h: retry from a slave without exclusive support", w, pw_pa[w]));
        end
        if (exp_err) n_pw_err++;
        trace(pw_pa[w], $sformatf("walker %0d %s answered", w, pw_or[w] ? "CAS" : "read"));
        if (pw_or[w]) begin
          if (!exp_err && exp_data == pw_cmp[w]) ref_wr64(pw_pa[w], pw_mask[w], 8'hFF);
          else if (!exp_err) n_pw_cas_fail++;
          dec(xclaim, pw_pa[w]);
          n_pw_or++;
        end else begin
          dec(rclaim, pw_pa[w]);
          n_pw_rd++;
        end
        pw_busy[w] = 1'b0;
        pw_taken[w] = 1'b0;
      end
      if (ptw_if.req_valid && ptw_if.req_ready) begin
        pw_taken[pw_req_w] = 1'b1;
        pw_req_valid = 1'b0;
      end
      if (!pw_req_valid) begin
        w = rng_range(rng_pw, 0, NWALK - 1);
        if (!pw_busy[w] && rng_chance(rng_pw, pw_pct) && gen_walk(w)) begin
          pw_busy[w] = 1'b1;
          pw_t0[w] = cycle;
          trace(pw_pa[w], $sformatf("walker %0d %s requested", w, pw_or[w] ? "CAS" : "read"));
          if (pw_or[w]) inc(xclaim, pw_pa[w]);
          else inc(rclaim, pw_pa[w]);
          pw_req_valid = 1'b1;
          pw_req_w = w;
        end
      end
      ptw_if.req_valid <= pw_req_valid;
      ptw_if.req_paddr <= pw_pa[pw_req_w];
      ptw_if.req_cas <= pw_or[pw_req_w];
      ptw_if.req_cmp_data <= pw_cmp[pw_req_w];
      ptw_if.req_new_data <= pw_mask[pw_req_w];
      ptw_if.req_walker <= 1'(pw_req_w);
      for (int i = 0; i < NWALK; i++) begin
        if (pw_busy[i] && cycle - pw_t0[i] > 64'(TIMEOUT)) begin
          tb_fail($sformatf("walker %0d request at %h not answered", i, pw_pa[i]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flush port: random flushes (the D-cache ignores them), fence.i cleans
  // ---------------------------------------------------------------------------
  logic clean_req;

  always @(posedge core_clk) begin : p_flush
    if (!core_rst_n || in_reset) begin
      fl_if.valid <= 1'b0;
    end else begin
      fl_if.valid <= flush_on && rng_chance(rng_ctl, 1);
      fl_if.kind <= flush_kind_e'(rng_range(rng_ctl, 0, 3));
      fl_if.pc <= rng_next(rng_ctl);
    end
  end
  assign fl_if.fence_i = 1'b0;
  assign fl_if.icache_inval_done = 1'b0;
  assign fl_if.dcache_clean_req = clean_req;

  // ---------------------------------------------------------------------------
  // Bus error reports, performance events, AXI order
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin : p_bus_err
    longint unsigned k;
    if (core_rst_n && !in_reset && bus_err_valid) begin
      k = 64'(bus_err_line);
      if (bus_err_refill) begin
        if (area_of({bus_err_line, 6'b0}) != AREA_RD_ERR || !rd_err_store_t.exists(k)) begin
          tb_fail($sformatf("bus_err (refill) for line %h with no failing store", bus_err_line));
        end
        rd_err_report_t[k] = cycle;
        n_bus_err_refill++;
      end else begin
        if (area_of({bus_err_line, 6'b0}) != AREA_WR_ERR || !wr_err_store_t.exists(k)) begin
          tb_fail($sformatf("bus_err (write-back) for line %h", bus_err_line));
        end
        wr_err_report_t[k] = cycle;
        n_bus_err_wb++;
      end
    end
  end

  always @(posedge core_clk) begin : p_perf
    if (core_rst_n && !in_reset) begin
      if (perf_if.dcache.dcache_miss) n_perf[0]++;
      if (perf_if.dcache.dcache_writeback) n_perf[1]++;
      if (perf_if.dcache.mshr_full_cycle) n_perf[2]++;
      if (perf_if.dcache.bank_conflict) n_perf[3]++;
      if (dmem_if.rd_resp_valid) n_rd_beats++;
    end
  end

  // No read of a line while a write of it is outstanding (AXI orders nothing across IDs)
  line_addr_t axi_wr_line[1 << AXI_ID_BITS];
  bit axi_wr_busy[1 << AXI_ID_BITS];
  line_addr_t last_b_line;
  longint unsigned last_b_t;
  longint unsigned sys_cycle;

  always @(posedge sys_clk) begin : p_axi_order
    if (!sys_rst_n || in_reset) begin
      for (int i = 0; i < 1 << AXI_ID_BITS; i++) axi_wr_busy[i] = 1'b0;
      last_b_t = 0;
      sys_cycle = 0;
    end else begin
      sys_cycle++;
      if (axi_sys.aw_valid && axi_sys.aw_ready) begin
        axi_wr_busy[axi_sys.aw_id] = 1'b1;
        axi_wr_line[axi_sys.aw_id] = axi_sys.aw_addr[PADDR_BITS-1:6];
      end
      if (axi_sys.b_valid && axi_sys.b_ready) begin
        axi_wr_busy[axi_sys.b_id] = 1'b0;
        last_b_line = axi_wr_line[axi_sys.b_id];
        last_b_t = sys_cycle;
      end
      if (axi_sys.ar_valid && axi_sys.ar_ready) begin
        for (int i = 0; i < 1 << AXI_ID_BITS; i++) begin
          if (axi_wr_busy[i] && axi_wr_line[i] == axi_sys.ar_addr[PADDR_BITS-1:6]) begin
            tb_fail($sformatf("AXI: read of line %h while its write is outstanding", axi_wr_line[i]
                    ));
          end
        end
        if (last_b_t != 0 && last_b_line == axi_sys.ar_addr[PADDR_BITS-1:6]
            && sys_cycle - last_b_t < 40) begin
          n_wbb_hazard++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  function automatic bit loads_idle();
    for (int i = 0; i < NSLOT; i++) if (ls[i].st != LS_FREE) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit others_idle();
    for (int i = 0; i < NWALK; i++) if (pw_busy[i]) return 1'b0;
    return sq.size() == 0 && st_out.size() == 0 && !hd_busy && !st_if.req_valid;
  endfunction

  task automatic wait_until_idle(bit with_loads, string what);
    int unsigned n;
    n = 0;
    while (!(others_idle() && (!with_loads || loads_idle()))) begin
      @(posedge core_clk);
      n++;
      if (n > TIMEOUT) tb_fail($sformatf("%s: traffic does not drain", what));
    end
  endtask

  // Bus memory against the reference over the cacheable areas whose content is defined
  function automatic void check_memory(string what);
    foreach (ref_mem[k]) begin
      if (area_of(
              paddr_t'(k << 4)
          ) inside {AREA_FOOTPRINT, AREA_PTE, AREA_IO} && read_beat(
              paddr_t'(k << 4)
          ) != ref_mem[k]) begin
        tb_fail($sformatf(
                "%s: memory at %h is %h, expected %h",
                what,
                paddr_t'(k << 4),
                read_beat(
                    paddr_t'(k << 4)
                ),
                ref_mem[k]
                ));
      end
    end
    foreach (tb_axi_mem_pkg::mem[k]) begin
      if (area_of(
              paddr_t'(k << 4)
          ) inside {AREA_FOOTPRINT, AREA_PTE, AREA_IO} && !ref_mem.exists(
              k
          ) && tb_axi_mem_pkg::mem[k] != init_beat(
              paddr_t'(k << 4)
          )) begin
        tb_fail($sformatf(
                "%s: memory at %h written with %h", what, paddr_t'(k << 4), tb_axi_mem_pkg::mem[k]
                ));
      end
    end
  endfunction

  // fence.i clean: stores and atomics stop and drain, the clean is requested until done,
  // then every dirty line must be in the bus memory
  task automatic do_clean();
    bit s_on;
    bit a_on;
    int unsigned n;
    s_on = stores_on;
    a_on = atomics_on;
    stores_on = 1'b0;
    atomics_on = 1'b0;
    head_on = 1'b0;
    wait_until_idle(1'b0, "clean");
    @(posedge core_clk);
    clean_req <= 1'b1;
    n = 0;
    do begin
      @(posedge core_clk);
      n++;
      if (n > TIMEOUT) tb_fail("dcache_clean_done not given");
    end while (!fl_if.dcache_clean_done);
    check_memory("after a clean");
    clean_req <= 1'b0;
    repeat (2) @(posedge core_clk);
    if (fl_if.dcache_clean_done) tb_fail("dcache_clean_done stays after the request");
    n_cleans++;
    stores_on = s_on;
    atomics_on = a_on;
    head_on = 1'b1;
  endtask

  logic clean_req_q;

  always @(posedge core_clk) begin : p_clean_check
    if (core_rst_n && !in_reset && fl_if.dcache_clean_done && !clean_req && !clean_req_q) begin
      tb_fail("dcache_clean_done without a request");
    end
    clean_req_q <= clean_req;
  end

  // Reset of both domains: everything in flight is lost, the memory is what the bus has
  task automatic reset_all(int unsigned hold);
    in_reset = 1'b1;
    core_rst_n <= 1'b0;
    sys_rst_n <= 1'b0;
    clean_req <= 1'b0;
    repeat (hold) @(posedge core_clk);
    ref_mem = tb_axi_mem_pkg::mem;
    sclaim.delete();
    xclaim.delete();
    rclaim.delete();
    sq.delete();
    st_out.delete();
    rd_err_store_t.delete();
    wr_err_store_t.delete();
    rd_err_report_t.delete();
    wr_err_report_t.delete();
    for (int i = 0; i < NSLOT; i++) ls[i].st = LS_FREE;
    for (int i = 0; i < NM; i++) mshr_known[i] = 1'b0;
    @(posedge sys_clk);
    sys_rst_n <= 1'b1;
    repeat (rng_range(rng_ctl, 0, 5)) @(posedge core_clk);
    @(posedge core_clk);
    core_rst_n <= 1'b1;
    repeat (4) @(posedge core_clk);
    in_reset = 1'b0;
  endtask

  task automatic set_rates(int unsigned ld, int unsigned st, int unsigned hd, int unsigned pw);
    ld_pct = ld;
    st_pct = st;
    hd_pct = hd;
    pw_pct = pw;
  endtask

  task automatic final_checks();
    foreach (rd_err_store_t[k]) begin
      if (!rd_err_report_t.exists(k) || rd_err_report_t[k] <= rd_err_store_t[k]) begin
        tb_fail($sformatf("store to failing line %h not reported on bus_err", k << 6));
      end
    end
    foreach (wr_err_store_t[k]) begin
      if (!wr_err_report_t.exists(k) || wr_err_report_t[k] <= wr_err_store_t[k]) begin
        tb_fail($sformatf("write-back error of line %h not reported on bus_err", k << 6));
      end
    end
  endtask

  task automatic report();
    $display("loads: hits %0d, misses %0d (secondary %0d), bank-conflict replays %0d,", n_hit,
             n_miss, n_secondary, n_bank);
    $display("  MSHR-full replays %0d, errors %0d, killed %0d", n_full, n_ld_err, n_killed);
    $display("stores %0d; head: uncached loads %0d stores %0d, LR/SC %0d, AMOs %0d, errors %0d",
             n_stores, n_hd[0], n_hd[1], n_hd[2], n_hd[3], n_hd_err);
    $display("walker: reads %0d, ORs %0d, errors %0d; bus_err refill %0d, write-back %0d", n_pw_rd,
             n_pw_or, n_pw_err, n_bus_err_refill, n_bus_err_wb);
    $display("cleans %0d; reads after a write-back of the line %0d", n_cleans, n_wbb_hazard);
    $display("perf: misses %0d, write-backs %0d, MSHR-full cycles %0d, bank conflicts %0d",
             n_perf[0], n_perf[1], n_perf[2], n_perf[3]);
  endtask

  task automatic slave_random();
    err_permille = 0;
    lat_min = 0;
    lat_max = 40;
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    r_gap_pct = 15;
    b_gap_pct = 15;
    r_switch_pct = 30;
  endtask

  task automatic run_random();
    int unsigned next_clean;
    bit did_reset;
    rd_err_base = RD_ERR_PAGE;
    rd_err_limit = RD_ERR_PAGE + 40'hFFF;
    wr_err_base = WR_ERR_PAGE;
    wr_err_limit = WR_ERR_PAGE + 40'hFFF;
    slave_random();
    reset_all(20);
    // Warm-up without error pages and atomics
    stores_on = 1'b1;
    set_rates(30, 30, 5, 5);
    repeat (3000) @(posedge core_clk);
    // Everything
    err_areas = 1'b1;
    atomics_on = 1'b1;
    flush_on = 1'b1;
    next_clean = CLEAN_EVERY;
    did_reset = 1'b0;
    for (int unsigned c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % 4000 == 0) begin
        set_rates(rng_range(rng_ctl, 10, 90), rng_range(rng_ctl, 10, 90), rng_range(rng_ctl, 2, 30),
                  rng_range(rng_ctl, 2, 30));
        kill_pct = rng_range(rng_ctl, 0, 15);
        lat_max = rng_range(rng_ctl, 0, 60);
      end
      if (c == next_clean) begin
        do_clean();
        next_clean += CLEAN_EVERY;
      end
      if (c == RANDOM_CYCLES / 2) begin
        // Every error so far must have been reported before the reset drops the records
        do_clean();
        stores_on = 1'b0;
        atomics_on = 1'b0;
        head_on = 1'b0;
        wait_until_idle(1'b0, "before the reset");
        repeat (50) @(posedge core_clk);
        final_checks();
        stores_on = 1'b1;
        atomics_on = 1'b1;
        head_on = 1'b1;
      end
      if (!did_reset && c == RANDOM_CYCLES / 2 + 2000) begin
        $display("reset under traffic at cycle %0d", cycle);
        reset_all(rng_range(rng_ctl, 3, 30));
        did_reset = 1'b1;
      end
      @(posedge core_clk);
    end
    // Drain, clean, check
    do_clean();
    set_rates(0, 0, 0, 0);
    wait_until_idle(1'b1, "end of test");
    repeat (50) @(posedge core_clk);
    final_checks();
    report();
    if (n_hit == 0 || n_miss == 0 || n_secondary == 0 || n_bank == 0 || n_full == 0
        || n_ld_err == 0 || n_killed == 0) begin
      tb_fail("a load outcome class was not exercised");
    end
    if (n_hd[0] == 0 || n_hd[1] == 0 || n_hd[2] == 0 || n_hd[3] == 0 || n_hd_err == 0
        || n_pw_rd == 0 || n_pw_or == 0 || n_pw_err == 0) begin
      tb_fail("a head or walker class was not exercised");
    end
    if (n_bus_err_refill == 0 || n_bus_err_wb == 0 || n_wbb_hazard == 0) begin
      tb_fail("an error report or the write-back hazard was not exercised");
    end
    if (n_perf[0] == 0 || n_perf[1] == 0 || n_perf[2] == 0 || n_perf[3] == 0) begin
      tb_fail("a performance event never counted");
    end
  endtask

  // Eviction notices: the cycle of the last notice of each line
  always @(posedge core_clk) begin : p_evict
    if (core_rst_n && !in_reset && hd_if.evict_valid === 1'b1) begin
      evict_seen_cyc[hd_if.evict_line] = cycle;
    end
  end

  // One head access issued through the head driver, waited for
  task automatic head_access(mem_op_e op, paddr_t pa, xlen_t wdata);
    while (hd_busy) @(posedge core_clk);
    hd_op = op;
    hd_size = MEM_SIZE_D;
    hd_pa = pa;
    hd_wdata = wdata;
    hd_io = 1'b0;
    hd_t0 = cycle;
    inc(xclaim, pa);
    hd_busy = 1'b1;
    while (hd_busy) @(posedge core_clk);
  endtask

  task automatic run_resv();
    localparam paddr_t RES_LINE = MEM_BASE;  // set 0
    localparam int unsigned HOLD = 128;
    int unsigned n_in_ok;
    int unsigned n_late_evicted;
    int unsigned n_late_kept;
    int unsigned ok0;
    int unsigned delay;
    bit late;
    bit evicted;
    bit sc_ok;
    longint unsigned t_lr;
    err_permille = 0;
    lat_min = MEM_LAT_SYS / 4;
    lat_max = MEM_LAT_SYS;
    kill_pct = 0;
    reset_all(20);
    head_on = 1'b0;
    set_rates(0, 0, 0, 0);
    n_in_ok = 0;
    n_late_evicted = 0;
    n_late_kept = 0;
    for (int unsigned it = 0; it < 40; it++) begin
      late = (it % 4 == 3);
      // Loads of fresh lines of the set run before, during and after the LR
      conflict_mode = 1'b1;
      set_rates(60, 0, 0, 0);
      repeat (rng_range(rng_ctl, 0, 200)) @(posedge core_clk);
      head_access(MEM_LR, RES_LINE + paddr_t'(8 * rng_range(rng_ctl, 0, 7)), 64'd0);
      t_lr = cycle;
      // Constrained: the SC comes within the hold (its lookup some cycles after the
      // request); unconstrained: well after it
      delay = late ? rng_range(rng_ctl, HOLD + 100, HOLD + 600) : rng_range(rng_ctl, 0, HOLD - 30);
      repeat (delay) @(posedge core_clk);
      ok0 = n_sc_ok;
      head_access(MEM_SC, RES_LINE + paddr_t'(8 * rng_range(rng_ctl, 0, 7)), rng_next(rng_ctl));
      sc_ok = (n_sc_ok != ok0);
      evicted = evict_seen_cyc.exists(RES_LINE[PADDR_BITS-1:6]) &&
          evict_seen_cyc[RES_LINE[PADDR_BITS-1:6]] > t_lr;
      if (!late) begin
        if (evicted)
          tb_fail($sformatf(
                  "resv %0d: held line evicted %0d cycles after the LR",
                  it,
                  evict_seen_cyc[RES_LINE[PADDR_BITS-1:6]] - t_lr
                  ));
        if (!sc_ok) tb_fail($sformatf("resv %0d: SC %0d cycles after the LR failed", it, delay));
        n_in_ok++;
      end else begin
        if (evicted == sc_ok) begin
          tb_fail($sformatf(
                  "resv %0d: SC %0d cycles after the LR %s, line %s",
                  it,
                  delay,
                  sc_ok ? "wrote" : "failed",
                  evicted ? "evicted" : "kept"
                  ));
        end
        if (evicted) n_late_evicted++;
        else n_late_kept++;
      end
      set_rates(0, 0, 0, 0);
      conflict_mode = 1'b0;
      wait_until_idle(1'b1, "resv");
    end
    do_clean();
    wait_until_idle(1'b1, "resv end");
    $display("resv: %0d SCs within the hold succeeded; after it %0d evicted (SC failed), %0d kept",
             n_in_ok, n_late_evicted, n_late_kept);
    if (n_late_evicted == 0) tb_fail("resv: the eviction pressure never evicted the line");
  endtask

  // Miss latency: isolated loads (nothing else in flight) to cold lines at a random
  // doubleword, from the load's first S+3 request to its data (resp_hit), with the
  // 100-cycle memory; then a load of another doubleword of the same line (an L1 hit) for
  // reference. Printed, not checked against a target.
  task automatic run_latency();
    longint unsigned sum_miss;
    longint unsigned min_miss;
    longint unsigned max_miss;
    longint unsigned sum_hit;
    paddr_t line;
    sum_miss = 0;
    min_miss = '1;
    max_miss = 0;
    sum_hit = 0;
    for (int unsigned n = 0; n < LAT_LOADS; n++) begin
      line = LAT_BASE + paddr_t'(n * 64);
      for (int unsigned k = 0; k < 2; k++) begin
        wait_until_idle(1'b1, "latency");
        ls[0].pa = line + paddr_t'(rng_range(rng_ld, 0, 7) * 8);
        ls[0].size = MEM_SIZE_D;
        ls[0].tries = 0;
        ls[0].t0 = cycle;
        ls[0].st = LS_READY;
        @(posedge core_clk);
        while (ls[0].st != LS_FREE) @(posedge core_clk);
        if (k == 0) begin
          sum_miss += lat_last;
          if (lat_last < min_miss) min_miss = lat_last;
          if (lat_last > max_miss) max_miss = lat_last;
        end else begin
          sum_hit += lat_last;
        end
      end
    end
    $display("miss latency: %0.1f core cycles from the first S+3 request to the data (%0d..%0d,",
             real'(sum_miss) / real'(LAT_LOADS), min_miss, max_miss);
    $display("  %0d isolated loads at a random doubleword); a second load of the line %s %0.1f",
             LAT_LOADS, "right after it measures", real'(sum_hit) / real'(LAT_LOADS));
  endtask

  task automatic run_stream();
    real rate;
    string where;
    longint unsigned b0;
    longint unsigned c0;
    err_permille = 0;
    lat_min = MEM_LAT_SYS;
    lat_max = MEM_LAT_SYS;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    r_gap_pct = 0;
    b_gap_pct = 0;
    r_switch_pct = 0;
    kill_pct = 0;
    reset_all(20);
    set_rates(0, 0, 0, 0);
    run_latency();
    stream_mode = 1'b1;
    set_rates(100, 0, 0, 0);
    repeat (1000) @(posedge core_clk);
    b0 = n_rd_beats;
    c0 = cycle;
    repeat (STREAM_WINDOW) @(posedge core_clk);
    rate = real'(n_rd_beats - b0) * 16.0 / real'(cycle - c0);
    set_rates(0, 0, 0, 0);
    wait_until_idle(1'b1, "stream");
    where = (CONFIG == 0) ? "vision-host, checked here" : "vision-host only";
    $display("streaming misses: %0.2f bytes per core cycle from AXI (target %0.1f at %s)", rate,
             STREAM_TARGET, where);
    if (n_hit == 0) tb_fail("stream: no load completed");
    if (CONFIG == 0 && rate < STREAM_TARGET) begin
      tb_fail($sformatf("streaming misses at %0.2f bytes a cycle, under %0.1f", rate, STREAM_TARGET
              ));
    end
  endtask

  initial begin : p_main
    string test;
    core_rst_n = 1'b0;
    sys_rst_n = 1'b0;
    clean_req = 1'b0;
    for (int i = 0; i < NSLOT; i++) ls[i].st = LS_FREE;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("trace_dw=%h", trace_dw)) trace_dw = 0;
    if (test == "stream") run_stream();
    else if (test == "resv") run_resv();
    else run_random();
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
