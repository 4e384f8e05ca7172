// Unit test of wh_biu, alone (ASYNC = 0: the AXI slave on the core clock) or through
// wh_axi_async_bridge (ASYNC = 1: core clock 400 MHz, slave on the 250 MHz system clock),
// written from the bus interface chapter and the integration chapter's AXI4 usage.
//
// Requesters: an I-cache-like driver (ID_BITS = 1: line reads on ids 0 and 1) and a
// D-cache-like driver (ID_BITS = 4: line and single reads of 1 to 16 bytes, line writes
// with all strobes and single writes of 1 to 8 bytes with strobes, data beats after
// their request with random gaps). Both hold each request stable until ready and never
// have two transactions on one of their ids. A line with a write in flight is neither
// read nor written, and a line being read is not written, so every read has one
// expected value. Slave: tb_axi_mem with random latency, back-pressure on every channel,
// interleaved and out-of-order bursts, and SLVERR/DECERR by address.
// Checks: every AR and AW against the accepted requests in order (address, length,
// size, burst, cache, protection, lock, QoS), AXI IDs below 8 and never shared by two
// outstanding transactions, every W beat's strobes and strobed bytes in AW order, no W
// beat presented before its own AW (counted exactly: AWs taken against W bursts complete),
// every read beat's id, order, data, last flag and error (sticky
// from the failing beat), every write response's id and error, no request taken while
// sys_ready is low, the final memory against the reference model. Phases: random
// traffic; deep latency (8 reads and 8 writes outstanding); read and write throughput
// (at least 0.9 beat per cycle of the slower clock); drain. +w_first=1 adds, before the
// random phase, line writes to a slave that takes write data before the address (WREADY
// high, AWREADY only after W_FIRST_HOLD cycles of AWVALID): W bursts complete before their
// AW's handshake, through the bridge with the next write queued behind, which must wait
// for its own AW (the phase fails if that case did not occur). RESETS resets of both
// domains (or +resets=N) are applied in the middle of traffic; the bench then restarts its
// models. +seed=H replaces the bench's seed (the slave model's is that seed XOR 0x5A), so
// tests that differ only in the count of resets share one build.
// Line reads are WRAP bursts from the requested beat, and the requesters check the
// wrapping order. In the random phase the slave also breaks the protocol on purpose
// (tb_axi_mem_pkg viol_*): every injected beat or response must be dropped (no
// requester sees it), each violation reported on proto_err_* with its cause and AXI ID
// (every cause at least once), and a burst with RLAST early or missing must end for its
// requester at that beat with rd_resp_err, the later beats of a missing RLAST dropped.
// Every transaction ends at its requester within RESP_BOUND cycles of the slave's last
// response to it. VIOL = 1 adds, against the bus interface chapter's rule for protocol
// violations of the slave: first one directed case per kind (R or B for an idle ID or one
// outside the pool, RLAST early, RLAST missing with a fifth beat or with nothing after, B
// before the data with the write's own B later or as its only one), each injected while
// other transactions are in flight and followed by the report check and a pool check
// (8 reads and 8 writes outstanding at once, within the violation timeout of the one the
// slave left waiting); then all of them at random. A read left without RLAST keeps its ID
// for at least the violation timeout; a write answered early only completes with
// wr_resp_err after it (and within it of its response, or soon after its data).
module tb_biu;
  import wh_core_pkg::*;
  import tb_common_pkg::*;
  import tb_axi_mem_pkg::*;

  parameter int unsigned ASYNC = 0;
  parameter int unsigned RESETS = 0;
  parameter int unsigned VIOL = 0;

  localparam longint unsigned SEED = 64'hB1B1_0000_0000_0005 + 64'(ASYNC * 16 + RESETS) +
      64'(VIOL * 256);
  localparam longint unsigned MEM_SEED_XOR = 64'h5A;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned DEEP_CYCLES = 6000;
  localparam int unsigned TPUT_WINDOW = 3000;
  localparam int unsigned TXN_TIMEOUT = 20000;
  // A transaction completes at its requester within RESP_BOUND core cycles of the slave's
  // last response to it (the last beat or B; for a write answered early by its only
  // response, its last W beat at the port)
  localparam int unsigned RESP_BOUND = 64;
  // Violation timeout of the bus interface chapter: a held ID is released 1,025 to 2,048
  // core cycles after the violating beat or response reached the unit; a write answered
  // early and never again completes as a bus error then, within 8 cycles without a B
  localparam int unsigned VIOL_TIMEOUT_MIN = 1025;
  localparam int unsigned VIOL_TIMEOUT_MAX = 2048;
  localparam int unsigned TIMEOUT_SLACK = 300;  // bridge crossings, B cycles, request gaps
  localparam int unsigned DIR_WAIT = 4000;  // directed case: cycles to find its injection
  localparam int unsigned POOL_CYCLES = 6000;  // pool check: 8 reads and 8 writes at once
  localparam int unsigned NUM_AXI_IDS = 8;
  // Write data first: slave cycles of AWVALID before AWREADY, core cycles of the phase
  localparam int unsigned W_FIRST_HOLD = 24;
  localparam int unsigned W_FIRST_CYCLES = 4000;
  localparam int unsigned IC_IDS = 2;
  localparam int unsigned DC_IDS = 16;
  localparam real TPUT_TARGET = 0.9;
  localparam paddr_t MEM_BASE = 40'h00_8000_0000;
  localparam paddr_t IO_BASE = 40'h00_1000_0000;
  localparam int unsigned MEM_LINES = 128;
  localparam int unsigned IO_LINES = 32;

  typedef enum int unsigned {
    PH_DIRECTED,
    PH_RANDOM,
    PH_W_FIRST,
    PH_DEEP,
    PH_TPUT_RD,
    PH_TPUT_WR,
    PH_DRAIN,
    PH_DONE
  } phase_e;

  typedef struct packed {
    logic src;  // 0 I-cache, 1 D-cache
    logic [3:0] id;
    logic is_wr;
    paddr_t addr;
    logic line;
    logic [2:0] size;
    logic priv;
    logic [LINE_BEATS-1:0][BUS_DATA_BITS-1:0] wdata;
    logic [LINE_BEATS-1:0][BUS_STRB_BITS-1:0] wstrb;
    logic [2:0] beat;  // next response beat
    logic err_seen;
    longint unsigned t_req;
    longint unsigned seq;  // acceptance order
  } txn_t;

  typedef struct packed {
    bus_data_t data;
    bus_strb_t strb;
    logic last;
  } wbeat_t;

  // ---------------------------------------------------------------------------
  // Clocks, resets, DUT
  // ---------------------------------------------------------------------------
  logic core_clk;
  logic slave_clk;
  logic core_rst_n;
  logic sys_rst_n;
  logic sys_ready;
  logic sys_ready_tb;
  logic sys_ready_sync;
  longint unsigned cycle;

  initial begin
    core_clk = 1'b0;
    slave_clk = 1'b0;
  end
  // Core clock 2.5 ns; the slave runs on it (ASYNC = 0) or on the 4 ns system clock
  always #1.25ns begin
    core_clk = ~core_clk;
    if (ASYNC == 0) slave_clk = core_clk;
  end
  if (ASYNC != 0) begin : g_sys_clk
    always #2ns slave_clk = ~slave_clk;
  end

  initial cycle = 0;
  initial force_rd = 1'b0;
  always @(posedge core_clk) cycle <= cycle + 1;

  wh_mem_if #(.ID_BITS(1)) ic_if ();
  wh_mem_if #(.ID_BITS(4)) dc_if ();

  // The requesters make no exclusive accesses (the D-cache bench and the top level do)
  assign ic_if.rd_req_excl = 1'b0;
  assign ic_if.wr_req_excl = 1'b0;
  assign dc_if.rd_req_excl = 1'b0;
  assign dc_if.wr_req_excl = 1'b0;
  wh_axi_if axi_core ();
  wh_axi_if axi_sys ();

  assign sys_ready = (ASYNC != 0) ? sys_ready_sync : sys_ready_tb;

  logic proto_err_valid;
  buserr_cause_e proto_err_cause;
  logic [AXI_ID_BITS-1:0] proto_err_id;
  logic proto_err_more;

  wh_biu #(
      .CFG(wh_cfg_pkg::VISION_HOST)
  ) u_dut (
      .clk      (core_clk),
      .rst_n    (core_rst_n),
      .sys_ready(sys_ready),
      .icache   (ic_if),
      .dcache   (dc_if),
      .axi      (axi_core),
      .proto_err_valid(proto_err_valid),
      .proto_err_cause(proto_err_cause),
      .proto_err_id   (proto_err_id),
      .proto_err_more (proto_err_more)
  );

  if (ASYNC != 0) begin : g_bridge
    wh_axi_async_bridge u_bridge (
        .core_clk  (core_clk),
        .core_rst_n(core_rst_n),
        .core      (axi_core),
        .sys_clk   (slave_clk),
        .sys_rst_n (sys_rst_n),
        .sys       (axi_sys)
    );
    // The system side is out of reset, in the core clock (as the top level does)
    wh_sync_2ff #(
        .WIDTH      (1),
        .STAGES     (2),
        .RESET_VALUE(1'b0)
    ) u_sys_ready_sync (
        .clk  (core_clk),
        .rst_n(core_rst_n),
        .d    (sys_rst_n),
        .q    (sys_ready_sync)
    );
  end else begin : g_direct
    assign sys_ready_sync = 1'b0;
    assign axi_sys.aw_id = axi_core.aw_id;
    assign axi_sys.aw_addr = axi_core.aw_addr;
    assign axi_sys.aw_len = axi_core.aw_len;
    assign axi_sys.aw_size = axi_core.aw_size;
    assign axi_sys.aw_burst = axi_core.aw_burst;
    assign axi_sys.aw_lock = axi_core.aw_lock;
    assign axi_sys.aw_cache = axi_core.aw_cache;
    assign axi_sys.aw_prot = axi_core.aw_prot;
    assign axi_sys.aw_qos = axi_core.aw_qos;
    assign axi_sys.aw_valid = axi_core.aw_valid;
    assign axi_core.aw_ready = axi_sys.aw_ready;
    assign axi_sys.w_data = axi_core.w_data;
    assign axi_sys.w_strb = axi_core.w_strb;
    assign axi_sys.w_last = axi_core.w_last;
    assign axi_sys.w_valid = axi_core.w_valid;
    assign axi_core.w_ready = axi_sys.w_ready;
    assign axi_core.b_id = axi_sys.b_id;
    assign axi_core.b_resp = axi_sys.b_resp;
    assign axi_core.b_unknown = axi_sys.b_unknown;
    assign axi_core.r_unknown = axi_sys.r_unknown;
    assign axi_core.b_unsent = axi_sys.b_unsent;
    assign axi_core.b_valid = axi_sys.b_valid;
    assign axi_sys.b_ready = axi_core.b_ready;
    assign axi_sys.ar_id = axi_core.ar_id;
    assign axi_sys.ar_addr = axi_core.ar_addr;
    assign axi_sys.ar_len = axi_core.ar_len;
    assign axi_sys.ar_size = axi_core.ar_size;
    assign axi_sys.ar_burst = axi_core.ar_burst;
    assign axi_sys.ar_lock = axi_core.ar_lock;
    assign axi_sys.ar_cache = axi_core.ar_cache;
    assign axi_sys.ar_prot = axi_core.ar_prot;
    assign axi_sys.ar_qos = axi_core.ar_qos;
    assign axi_sys.ar_valid = axi_core.ar_valid;
    assign axi_core.ar_ready = axi_sys.ar_ready;
    assign axi_core.r_id = axi_sys.r_id;
    assign axi_core.r_data = axi_sys.r_data;
    assign axi_core.r_resp = axi_sys.r_resp;
    assign axi_core.r_last = axi_sys.r_last;
    assign axi_core.r_valid = axi_sys.r_valid;
    assign axi_sys.r_ready = axi_core.r_ready;
  end

  tb_axi_mem #(
      .SEED        (SEED ^ MEM_SEED_XOR),
      .SEED_PLUSARG("seed"),
      .SEED_XOR    (MEM_SEED_XOR)
  ) u_mem (
      .clk  (slave_clk),
      .rst_n(sys_rst_n),
      .axi  (axi_sys)
  );

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge core_clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // Reference memory and line locks
  // ---------------------------------------------------------------------------
  bus_data_t ref_mem[longint unsigned];
  int unsigned rd_lock[longint unsigned];
  bit wr_lock[longint unsigned];

  function automatic bus_data_t ref_read(paddr_t a);
    longint unsigned k;
    k = 64'(a >> 4);
    if (ref_mem.exists(k)) return ref_mem[k];
    return init_beat(a);
  endfunction

  function automatic void ref_write(paddr_t a, bus_data_t d, bus_strb_t s);
    bus_data_t v;
    v = ref_read(a);
    for (int i = 0; i < BUS_STRB_BITS; i++) begin
      if (s[i]) v[i*8+:8] = d[i*8+:8];
    end
    ref_mem[64'(a>>4)] = v;
  endfunction

  function automatic longint unsigned line_key(paddr_t a);
    return 64'(a >> 6);
  endfunction

  function automatic bit can_read(paddr_t a);
    return !(wr_lock.exists(line_key(a)) && wr_lock[line_key(a)]);
  endfunction

  function automatic bit can_write(paddr_t a);
    if (wr_lock.exists(line_key(a)) && wr_lock[line_key(a)]) return 1'b0;
    if (rd_lock.exists(line_key(a)) && rd_lock[line_key(a)] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void lock_line(paddr_t a, bit is_wr);
    if (is_wr) begin
      wr_lock[line_key(a)] = 1'b1;
    end else begin
      if (!rd_lock.exists(line_key(a))) rd_lock[line_key(a)] = 0;
      rd_lock[line_key(a)] = rd_lock[line_key(a)] + 1;
    end
  endfunction

  function automatic void unlock_line(paddr_t a, bit is_wr);
    if (is_wr) wr_lock[line_key(a)] = 1'b0;
    else rd_lock[line_key(a)] = rd_lock[line_key(a)] - 1;
  endfunction

  // Beat address of beat b of a transaction (the aligned 16 bytes of a single access). A
  // line read returns the beat of its address first and wraps at the end of the line; a
  // line write goes in address order from the line address.
  function automatic paddr_t txn_beat_addr(txn_t t, int unsigned b);
    logic [1:0] k;
    k = t.is_wr ? 2'(b) : t.addr[5:4] + 2'(b);
    if (t.line) return {t.addr[PADDR_BITS-1:6], 6'b0} + paddr_t'(k) * 16;
    return {t.addr[PADDR_BITS-1:4], 4'b0};
  endfunction

  function automatic int unsigned txn_beats(txn_t t);
    return t.line ? LINE_BEATS : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Bench state: outstanding requests per requester id, expected AXI order
  // ---------------------------------------------------------------------------
  longint unsigned viol_reported[8];
  longint unsigned viol_more;
  longint unsigned st_viol_seen;  // injected beats and responses seen on the AXI port
  longint unsigned st_viol_total[8];
  initial foreach (st_viol_total[i]) st_viol_total[i] = 0;
  initial st_viol_seen = 0;
  phase_e phase;
  longint unsigned rng_ic;
  longint unsigned rng_dc;
  longint unsigned rng_wd;
  longint unsigned rng_ctl;
  longint unsigned seq_q;
  int unsigned ic_rd_pct;
  int unsigned dc_rd_pct;
  int unsigned dc_wr_pct;
  int unsigned dc_line_pct;
  int unsigned wd_gap_pct;
  bit err_addrs;  // requests may go to error lines and the DECERR hole
  bit force_rd;  // the D-cache driver issues a line read at force_rd_addr next
  paddr_t force_rd_addr;
  int unsigned force_rd_others;  // transactions in flight at the requesters then
  bit in_reset;

  txn_t ic_rd[IC_IDS];
  bit ic_rd_busy[IC_IDS];
  txn_t dc_rd[DC_IDS];
  bit dc_rd_busy[DC_IDS];
  txn_t dc_wr[DC_IDS];
  bit dc_wr_busy[DC_IDS];
  txn_t exp_ar[$];
  txn_t exp_aw[$];
  wbeat_t exp_w[$];
  wbeat_t wd_q[$];  // data beats of accepted D-cache writes, in order
  longint unsigned last_done_seq[2];

  // AXI side
  bit axi_rd_src[NUM_AXI_IDS];  // requester and its id of each AXI read ID
  int unsigned axi_rd_req[NUM_AXI_IDS];
  int unsigned axi_rd_beats[NUM_AXI_IDS];
  int unsigned axi_wr_req[NUM_AXI_IDS];
  bit axi_wr_hang[NUM_AXI_IDS];  // answered early by its only response, data not complete
  int unsigned w_order[$];  // AXI IDs of the writes whose data is not complete, AW order
  int unsigned w_done_early;  // W bursts complete before their AW's handshake
  longint unsigned ic_rd_done_at[IC_IDS];  // cycle of the slave's last response, 0 none
  longint unsigned dc_rd_done_at[DC_IDS];
  longint unsigned dc_wr_done_at[DC_IDS];
  bit dc_wr_hung[DC_IDS];  // the write was answered early by its only response
  longint unsigned dc_wr_hang_b_at[DC_IDS];  // cycles of that response and its last W
  longint unsigned dc_wr_hang_w_at[DC_IDS];
  longint unsigned r_hang_at[NUM_AXI_IDS];  // cycle an ID was left without RLAST, 0 none
  longint unsigned w_hang_at[NUM_AXI_IDS];  // cycle of an early-only response, 0 none
  longint unsigned last_hang_at;  // the latest of these
  int unsigned win_rd_max;  // most reads and writes outstanding at once in a window
  int unsigned win_wr_max;
  longint unsigned st_hang_rd;  // line reads ended without RLAST, nothing after
  longint unsigned st_hang_wr;  // writes answered only by an early response
  longint unsigned st_pool_r;  // extra beats and responses with an ID outside the pool
  longint unsigned st_pool_b;
  int unsigned st_hang_wr_err;  // hung writes that completed with the error flag
  longint unsigned st_hang_wr_lat_min;  // cycles from the early-only response to completion
  longint unsigned st_hang_wr_lat_max;
  longint unsigned st_hang_rd_reuse_min;  // cycles from a beat without RLAST to the ID's AR
  longint unsigned st_hang_rd_reuse_max;
  bit axi_rd_busy[NUM_AXI_IDS];
  bit axi_wr_busy[NUM_AXI_IDS];
  int unsigned axi_rd_count;
  int unsigned axi_wr_count;
  // AWs taken minus W bursts complete: -1 once a W burst completed before its AW's handshake
  int axi_aw_ahead;

  // Statistics and coverage
  int unsigned st_rd_id_used[NUM_AXI_IDS];
  int unsigned st_wr_id_used[NUM_AXI_IDS];
  int unsigned st_rd_max;
  int unsigned st_wr_max;
  int unsigned st_rd_err[2];  // read transactions completed with an error, per requester
  int unsigned st_wr_err;
  int unsigned st_partial_err;  // error first seen after an OKAY beat
  int unsigned st_single_size[5];
  int unsigned st_wsingle_size[4];
  int unsigned st_ooo;  // completions before an older request of the same requester
  int unsigned st_ic_lines;
  int unsigned st_dc_lines;
  int unsigned st_dc_wlines;
  int unsigned st_sys_ready_block;
  longint unsigned st_rd_beats;
  longint unsigned st_w_beats;
  int unsigned st_w_early;  // W bursts complete before their AW's handshake
  int unsigned st_w_early_queued;  // those with another write accepted behind their AW

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%h", seed)) seed = SEED;
    rng_ic = seed ^ 64'h1;
    rng_dc = seed ^ 64'h2;
    rng_wd = seed ^ 64'h3;
    rng_ctl = seed ^ 64'h4;
    seq_q = 0;
    phase = PH_RANDOM;
    in_reset = 1'b1;
    for (int i = 0; i < NUM_AXI_IDS; i++) begin
      st_rd_id_used[i] = 0;
      st_wr_id_used[i] = 0;
    end
    for (int i = 0; i < 5; i++) st_single_size[i] = 0;
    for (int i = 0; i < 4; i++) st_wsingle_size[i] = 0;
    st_rd_max = 0;
    st_wr_max = 0;
    st_rd_err = '{0, 0};
    st_wr_err = 0;
    st_partial_err = 0;
    st_ooo = 0;
    st_ic_lines = 0;
    st_dc_lines = 0;
    st_dc_wlines = 0;
    st_sys_ready_block = 0;
    st_rd_beats = 0;
    st_w_beats = 0;
    st_w_early = 0;
    st_w_early_queued = 0;
    st_hang_rd = 0;
    st_hang_wr = 0;
    st_pool_r = 0;
    st_pool_b = 0;
    st_hang_wr_err = 0;
    last_hang_at = 0;
    st_hang_wr_lat_min = '1;
    st_hang_wr_lat_max = 0;
    st_hang_rd_reuse_min = '1;
    st_hang_rd_reuse_max = 0;
    win_rd_max = 0;
    win_wr_max = 0;
  end

  // Forget every transaction (reset of both domains); the writes that were in flight may
  // or may not have been performed, so the reference takes the slave's content of the
  // lines they wrote.
  function automatic void models_reset();
    for (int i = 0; i < DC_IDS; i++) begin
      if (dc_wr_busy[i]) begin
        for (int b = 0; b < LINE_BEATS; b++) begin
          ref_mem[64'(txn_beat_addr(dc_wr[i], b)>>4)] = read_beat(txn_beat_addr(dc_wr[i], b));
        end
      end
      dc_wr_busy[i] = 1'b0;
      dc_rd_busy[i] = 1'b0;
      dc_rd_done_at[i] = 0;
      dc_wr_done_at[i] = 0;
      dc_wr_hung[i] = 1'b0;
      dc_wr_hang_w_at[i] = 0;
    end
    for (int i = 0; i < IC_IDS; i++) begin
      ic_rd_busy[i] = 1'b0;
      ic_rd_done_at[i] = 0;
    end
    for (int i = 0; i < NUM_AXI_IDS; i++) begin
      axi_rd_busy[i] = 1'b0;
      axi_wr_busy[i] = 1'b0;
      axi_wr_hang[i] = 1'b0;
      r_hang_at[i] = 0;
      w_hang_at[i] = 0;
    end
    w_order.delete();
    w_done_early = 0;
    axi_rd_count = 0;
    axi_wr_count = 0;
    axi_aw_ahead = 0;
    exp_ar.delete();
    exp_aw.delete();
    exp_w.delete();
    wd_q.delete();
    rd_lock.delete();
    wr_lock.delete();
    last_done_seq = '{0, 0};
  endfunction

  // Transactions outstanding at the requesters
  function automatic int unsigned busy_count();
    int unsigned n;
    n = 0;
    for (int i = 0; i < IC_IDS; i++) n += int'(ic_rd_busy[i]);
    for (int i = 0; i < DC_IDS; i++) n += int'(dc_rd_busy[i]) + int'(dc_wr_busy[i]);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Request generation
  // ---------------------------------------------------------------------------
  function automatic paddr_t pick_line(ref longint unsigned rng);
    int unsigned r;
    r = rng_range(rng, 0, 99);
    if (err_addrs && r < 4) return DECERR_BASE + paddr_t'(rng_range(rng, 0, 15) * 64);
    if (r < 14) return IO_BASE + paddr_t'(rng_range(rng, 0, IO_LINES - 1) * 64);
    return MEM_BASE + paddr_t'(rng_range(rng, 0, MEM_LINES - 1) * 64);
  endfunction

  function automatic int free_id(ref longint unsigned rng, input bit busy[], input int n);
    int cand[$];
    for (int i = 0; i < n; i++) begin
      if (!busy[i]) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[rng_range(rng, 0, cand.size()-1)];
  endfunction

  // Error lines are avoided unless err_addrs is set
  function automatic bit addr_ok(paddr_t a);
    return err_addrs || line_err(a) == ERR_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Read response check (both requesters)
  // ---------------------------------------------------------------------------
  function automatic void check_rd_beat(bit src, int id, bus_data_t data, bit last, bit err);
    txn_t t;
    paddr_t ba;
    bit exp_err;
    bit busy;
    int unsigned brk_last;
    busy = src ? dc_rd_busy[id] : ic_rd_busy[id];
    if (!busy)
      tb_fail($sformatf(
              "read beat for %s id %0d with nothing outstanding", src ? "D-cache" : "I-cache", id));
    t = src ? dc_rd[id] : ic_rd[id];
    ba = txn_beat_addr(t, int'(t.beat));
    // A burst with a broken RLAST ends for the requester at that beat, with an error
    brk_last = t.line ? rlast_beat(t.addr, 3) : 0;
    if (brk_last > 3) brk_last = 3;
    exp_err = t.err_seen || beat_resp(ba) [1] ||
        (t.line && line_break(t.addr) != 0 && int'(t.beat) == brk_last);
    if (err != exp_err) begin
      tb_fail($sformatf(
              "%s id %0d beat %0d at %h: rd_resp_err %0b, expected %0b",
              src ? "D-cache" : "I-cache",
              id,
              t.beat,
              ba,
              err,
              exp_err
              ));
    end
    if (!exp_err && data != ref_read(ba)) begin
      tb_fail($sformatf(
              "%s id %0d beat %0d at %h: data %h, expected %h",
              src ? "D-cache" : "I-cache",
              id,
              t.beat,
              ba,
              data,
              ref_read(
                  ba
              )
              ));
    end
    if (last != (int'(t.beat) == (t.line ? brk_last : 0))) begin
      tb_fail($sformatf(
              "%s id %0d beat %0d: rd_resp_last %0b", src ? "D-cache" : "I-cache", id, t.beat, last
              ));
    end
    if (exp_err && !t.err_seen && t.beat != 0) st_partial_err++;
    t.err_seen = exp_err;
    t.beat = t.beat + 1;
    st_rd_beats++;
    if (last) begin
      if (exp_err) st_rd_err[src]++;
      if (t.seq < last_done_seq[src]) st_ooo++;
      last_done_seq[src] = t.seq;
      unlock_line(t.addr, 1'b0);
      if (src) dc_rd_busy[id] = 1'b0;
      else ic_rd_busy[id] = 1'b0;
    end
    if (src) dc_rd[id] = t;
    else ic_rd[id] = t;
  endfunction

  // ---------------------------------------------------------------------------
  // I-cache driver: line reads on ids 0 and 1
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin : p_icache
    txn_t t;
    int id;
    paddr_t a;
    if (!core_rst_n || in_reset) begin
      ic_if.rd_req_valid <= 1'b0;
      ic_if.wr_req_valid <= 1'b0;
      ic_if.wr_data_valid <= 1'b0;
    end else begin
      if (ic_if.rd_resp_valid) begin
        check_rd_beat(1'b0, int'(ic_if.rd_resp_id), ic_if.rd_resp_data, ic_if.rd_resp_last,
                      ic_if.rd_resp_err);
      end
      if (ic_if.rd_req_valid && ic_if.rd_req_ready) begin
        if (!sys_ready) tb_fail("I-cache read taken while sys_ready is low");
        t = ic_rd[int'(ic_if.rd_req_id)];
        t.seq = seq_q++;
        ic_rd[int'(ic_if.rd_req_id)] = t;
        exp_ar.push_back(t);
        st_ic_lines++;
      end
      if (!ic_if.rd_req_valid || ic_if.rd_req_ready) begin
        ic_if.rd_req_valid <= 1'b0;
        id = free_id(rng_ic, ic_rd_busy, IC_IDS);
        if (id >= 0 && rng_chance(rng_ic, ic_rd_pct)) begin
          a = pick_line(rng_ic);
          if (can_read(a) && addr_ok(a)) begin
            t = '0;
            t.src = 1'b0;
            t.id = 4'(id);
            t.addr = a + paddr_t'(rng_range(rng_ic, 0, 3) * 16);  // any address in the line
            t.line = 1'b1;
            t.size = 3'd4;
            t.priv = rng_chance(rng_ic, 50);
            t.t_req = cycle;
            ic_rd[id] = t;
            ic_rd_busy[id] = 1'b1;
            ic_rd_done_at[id] = 0;
            lock_line(a, 1'b0);
            ic_if.rd_req_valid <= 1'b1;
            ic_if.rd_req_addr <= t.addr;
            ic_if.rd_req_line <= 1'b1;
            ic_if.rd_req_size <= 3'd4;
            ic_if.rd_req_id <= 1'(id);
            ic_if.rd_req_priv <= t.priv;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // D-cache driver: reads, writes and write data
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin : p_dcache
    txn_t t;
    int id;
    paddr_t a;
    int unsigned s;
    bit exp_err;
    wbeat_t wb;
    if (!core_rst_n || in_reset) begin
      dc_if.rd_req_valid <= 1'b0;
      dc_if.wr_req_valid <= 1'b0;
      dc_if.wr_data_valid <= 1'b0;
    end else begin
      // Responses
      if (dc_if.rd_resp_valid) begin
        check_rd_beat(1'b1, int'(dc_if.rd_resp_id), dc_if.rd_resp_data, dc_if.rd_resp_last,
                      dc_if.rd_resp_err);
      end
      if (dc_if.wr_resp_valid) begin
        id = int'(dc_if.wr_resp_id);
        if (!dc_wr_busy[id]) tb_fail($sformatf("write response for id %0d with no write", id));
        t = dc_wr[id];
        exp_err = write_resp(t.addr)[1];
        if (dc_wr_hung[id]) begin
          // Answered by an early response only: completes at the violation timeout as a
          // bus error. The slave performed the write when its data came, unless the line
          // fails writes; the reference takes the slave's content.
          if (!dc_if.wr_resp_err) begin
            tb_fail(
                $sformatf(
                "write id %0d at %h answered early only: completed without wr_resp_err", id, t.addr
                ));
          end
          if (cycle - dc_wr_hang_b_at[id] < 64'(VIOL_TIMEOUT_MIN)) begin
            tb_fail($sformatf(
                    "write id %0d at %h answered early only: completed %0d cycles after %s",
                    id,
                    t.addr,
                    cycle - dc_wr_hang_b_at[id],
                    "its response, before the violation timeout"
                    ));
          end
          st_hang_wr_err++;
          if (cycle - dc_wr_hang_b_at[id] < st_hang_wr_lat_min) begin
            st_hang_wr_lat_min = cycle - dc_wr_hang_b_at[id];
          end
          if (cycle - dc_wr_hang_b_at[id] > st_hang_wr_lat_max) begin
            st_hang_wr_lat_max = cycle - dc_wr_hang_b_at[id];
          end
          for (int b = 0; b < int'(txn_beats(t)); b++) begin
            ref_mem[64'(txn_beat_addr(t, b)>>4)] = read_beat(txn_beat_addr(t, b));
          end
          exp_err = 1'b1;
        end else if (dc_if.wr_resp_err != exp_err) begin
          tb_fail($sformatf(
                  "write id %0d at %h: wr_resp_err %0b, expected %0b",
                  id,
                  t.addr,
                  dc_if.wr_resp_err,
                  exp_err
                  ));
        end
        if (!exp_err) begin
          for (int b = 0; b < int'(txn_beats(t)); b++) begin
            ref_write(t.line ? txn_beat_addr(t, b) : t.addr, t.wdata[b], t.wstrb[b]);
          end
        end else begin
          st_wr_err++;
        end
        unlock_line(t.addr, 1'b1);
        dc_wr_busy[id] = 1'b0;
      end
      // Requests taken
      if (dc_if.rd_req_valid && dc_if.rd_req_ready) begin
        if (!sys_ready) tb_fail("D-cache read taken while sys_ready is low");
        t = dc_rd[int'(dc_if.rd_req_id)];
        t.seq = seq_q++;
        dc_rd[int'(dc_if.rd_req_id)] = t;
        exp_ar.push_back(t);
        if (t.line) st_dc_lines++;
        else st_single_size[t.size]++;
      end
      if (dc_if.wr_req_valid && dc_if.wr_req_ready) begin
        if (!sys_ready) tb_fail("D-cache write taken while sys_ready is low");
        t = dc_wr[int'(dc_if.wr_req_id)];
        exp_aw.push_back(t);
        for (int b = 0; b < int'(txn_beats(t)); b++) begin
          wb.data = t.wdata[b];
          wb.strb = t.wstrb[b];
          wb.last = (b == int'(txn_beats(t)) - 1);
          exp_w.push_back(wb);
          wd_q.push_back(wb);
        end
        if (t.line) st_dc_wlines++;
        else st_wsingle_size[t.size[1:0]]++;
      end
      // Write data: beats of taken writes in order, never before their request is taken
      if (dc_if.wr_data_valid && dc_if.wr_data_ready) begin
        void'(wd_q.pop_front());
        st_w_beats++;
      end
      if (!dc_if.wr_data_valid || dc_if.wr_data_ready) begin
        if (wd_q.size() != 0 && !rng_chance(rng_wd, wd_gap_pct)) begin
          dc_if.wr_data_valid <= 1'b1;
          dc_if.wr_data <= wd_q[0].data;
          dc_if.wr_strb <= wd_q[0].strb;
          dc_if.wr_data_last <= wd_q[0].last;
        end else begin
          dc_if.wr_data_valid <= 1'b0;
        end
      end
      // New read request: the directed case's line read first, else a random one
      if (!dc_if.rd_req_valid || dc_if.rd_req_ready) begin
        dc_if.rd_req_valid <= 1'b0;
        id = free_id(rng_dc, dc_rd_busy, DC_IDS);
        if (force_rd && id >= 0 && can_read(force_rd_addr)) begin
          force_rd = 1'b0;
          force_rd_others = busy_count();
          t = '0;
          t.src = 1'b1;
          t.id = 4'(id);
          t.line = 1'b1;
          t.size = 3'd4;
          t.addr = force_rd_addr;
          t.priv = rng_chance(rng_dc, 50);
          t.t_req = cycle;
          dc_rd[id] = t;
          dc_rd_busy[id] = 1'b1;
          dc_rd_done_at[id] = 0;
          lock_line(t.addr, 1'b0);
          dc_if.rd_req_valid <= 1'b1;
          dc_if.rd_req_addr <= t.addr;
          dc_if.rd_req_line <= 1'b1;
          dc_if.rd_req_size <= 3'd4;
          dc_if.rd_req_id <= 4'(id);
          dc_if.rd_req_priv <= t.priv;
        end else if (id >= 0 && rng_chance(rng_dc, dc_rd_pct)) begin
          a = pick_line(rng_dc);
          if (can_read(a) && addr_ok(a)) begin
            t = '0;
            t.src = 1'b1;
            t.id = 4'(id);
            t.line = rng_chance(rng_dc, dc_line_pct);
            if (t.line) begin
              t.size = 3'd4;
              t.addr = a + paddr_t'(rng_range(rng_dc, 0, 63));
            end else begin
              s = rng_range(rng_dc, 0, 4);
              t.size = 3'(s);
              t.addr = a + (paddr_t'(rng_range(rng_dc, 0, 63)) & ~((paddr_t'(1) << s) - 1));
            end
            t.priv = rng_chance(rng_dc, 50);
            t.t_req = cycle;
            dc_rd[id] = t;
            dc_rd_busy[id] = 1'b1;
            dc_rd_done_at[id] = 0;
            lock_line(a, 1'b0);
            dc_if.rd_req_valid <= 1'b1;
            dc_if.rd_req_addr <= t.addr;
            dc_if.rd_req_line <= t.line;
            dc_if.rd_req_size <= t.size;
            dc_if.rd_req_id <= 4'(id);
            dc_if.rd_req_priv <= t.priv;
          end
        end
      end
      // New write request
      if (!dc_if.wr_req_valid || dc_if.wr_req_ready) begin
        dc_if.wr_req_valid <= 1'b0;
        id = free_id(rng_dc, dc_wr_busy, DC_IDS);
        if (id >= 0 && rng_chance(rng_dc, dc_wr_pct)) begin
          a = pick_line(rng_dc);
          if (can_write(a) && addr_ok(a)) begin
            t = '0;
            t.src = 1'b1;
            t.id = 4'(id);
            t.is_wr = 1'b1;
            t.line = rng_chance(rng_dc, dc_line_pct);
            if (t.line) begin
              t.size = 3'd4;
              t.addr = a;
              for (int b = 0; b < LINE_BEATS; b++) begin
                t.wdata[b] = {rng_next(rng_dc), rng_next(rng_dc)};
                t.wstrb[b] = '1;
              end
            end else begin
              s = rng_range(rng_dc, 0, 3);
              t.size = 3'(s);
              t.addr = a + (paddr_t'(rng_range(rng_dc, 0, 63)) & ~((paddr_t'(1) << s) - 1));
              t.wdata[0] = {rng_next(rng_dc), rng_next(rng_dc)};
              t.wstrb[0] = bus_strb_t'(((32'(1) << (1 << s)) - 1) << t.addr[3:0]);
            end
            t.priv = rng_chance(rng_dc, 50);
            t.t_req = cycle;
            dc_wr[id] = t;
            dc_wr_busy[id] = 1'b1;
            dc_wr_done_at[id] = 0;
            dc_wr_hung[id] = 1'b0;
            dc_wr_hang_w_at[id] = 0;
            lock_line(a, 1'b1);
            dc_if.wr_req_valid <= 1'b1;
            dc_if.wr_req_addr <= t.addr;
            dc_if.wr_req_line <= t.line;
            dc_if.wr_req_size <= t.size;
            dc_if.wr_req_id <= 4'(id);
            dc_if.wr_req_priv <= t.priv;
          end
        end
      end
    end
  end

  // No request is taken while the system side is not ready
  always @(posedge core_clk) begin : p_sys_ready_check
    if (core_rst_n && !sys_ready && (ic_if.rd_req_valid || dc_if.rd_req_valid
                                     || dc_if.wr_req_valid)) begin
      st_sys_ready_block++;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI monitor (slave clock): order, fields and IDs against the accepted requests
  // ---------------------------------------------------------------------------
  always @(posedge slave_clk) begin : p_axi_mon
    bit w_hung;
    txn_t t;
    wbeat_t wb;
    int unsigned id;
    bus_strb_t strb_exp;
    if (sys_rst_n && !in_reset) begin
      // W never ahead of its AW (integration chapter, "Bursts and sizes"): the beat on the
      // channel belongs to the burst after the complete ones, whose AW was taken
      // (axi_aw_ahead above 0) or is the one valid now (axi_aw_ahead 0)
      if (axi_sys.w_valid && axi_aw_ahead + int'(axi_sys.aw_valid) <= 0) begin
        tb_fail($sformatf(
                "AXI: W beat presented before the AW of its burst (%0d AWs taken %s, AWVALID %0b)",
                axi_aw_ahead,
                "minus W bursts complete",
                axi_sys.aw_valid
                ));
      end
      if (axi_sys.ar_valid && axi_sys.ar_ready) begin
        if (exp_ar.size() == 0) tb_fail("AXI: AR with no request taken");
        t = exp_ar.pop_front();
        id = int'(axi_sys.ar_id);
        if (id >= NUM_AXI_IDS) tb_fail($sformatf("AXI: ARID %0d outside the pool", id));
        if (axi_rd_busy[id]) tb_fail($sformatf("AXI: ARID %0d reused while outstanding", id));
        if (axi_sys.ar_addr != (t.line ? {t.addr[PADDR_BITS-1:4], 4'b0} : t.addr)
            || axi_sys.ar_len != (t.line ? 8'd3 : 8'd0) || axi_sys.ar_size != t.size
            || axi_sys.ar_burst != (t.line ? 2'b10 : 2'b01) || axi_sys.ar_lock != 1'b0
            || axi_sys.ar_qos != '0 || axi_sys.ar_cache != (t.line ? 4'b1111 : 4'b0000)
            || axi_sys.ar_prot != {!t.src, 1'b0, t.priv}) begin
          $display("AR %h len %0d size %0d burst %0d lock %0b cache %b prot %b qos %0d",
                   axi_sys.ar_addr, axi_sys.ar_len, axi_sys.ar_size, axi_sys.ar_burst,
                   axi_sys.ar_lock, axi_sys.ar_cache, axi_sys.ar_prot, axi_sys.ar_qos);
          tb_fail($sformatf(
                  "AXI: AR fields wrong for the %s request at %h line %0b size %0d",
                  t.src ? "D-cache" : "I-cache",
                  t.addr,
                  t.line,
                  t.size
                  ));
        end
        if (r_hang_at[id] != 0 && cycle - r_hang_at[id] < 64'(VIOL_TIMEOUT_MIN)) begin
          tb_fail($sformatf(
                  "AXI: ARID %0d reused %0d cycles after its burst ended without RLAST, %s",
                  id,
                  cycle - r_hang_at[id],
                  "before the violation timeout"
                  ));
        end
        if (r_hang_at[id] != 0 && cycle - r_hang_at[id] < st_hang_rd_reuse_min) begin
          st_hang_rd_reuse_min = cycle - r_hang_at[id];
        end
        if (r_hang_at[id] != 0 && cycle - r_hang_at[id] > st_hang_rd_reuse_max) begin
          st_hang_rd_reuse_max = cycle - r_hang_at[id];
        end
        r_hang_at[id] = 0;
        axi_rd_busy[id] = 1'b1;
        axi_rd_src[id] = t.src;
        axi_rd_req[id] = int'(t.id);
        axi_rd_beats[id] = 0;
        axi_rd_count++;
        st_rd_id_used[id]++;
        if (axi_rd_count > st_rd_max) st_rd_max = axi_rd_count;
        if (axi_rd_count > win_rd_max) win_rd_max = axi_rd_count;
      end
      if (axi_sys.r_valid && axi_sys.r_ready && u_mem.r_inj_q) begin
        st_viol_seen++;
        if (axi_sys.r_id >= 4'(NUM_AXI_IDS)) st_pool_r++;
      end else if (axi_sys.r_valid && axi_sys.r_ready) begin
        id = int'(axi_sys.r_id);
        if (!axi_rd_busy[id]) tb_fail($sformatf("AXI: R beat of idle ID %0d", id));
        // The requester's transaction ends with RLAST or with a line's fourth beat
        axi_rd_beats[id]++;
        if (axi_rd_beats[id] == LINE_BEATS || (axi_sys.r_last && axi_rd_beats[id] < LINE_BEATS))
        begin
          if (axi_rd_src[id]) dc_rd_done_at[axi_rd_req[id]] = cycle;
          else ic_rd_done_at[axi_rd_req[id]] = cycle;
        end
        // A burst that the slave ends without RLAST is over for the slave
        if (axi_sys.r_last || u_mem.r_hang_q) begin
          if (u_mem.r_hang_q) begin
            st_hang_rd++;
            r_hang_at[id] = cycle;
            last_hang_at = cycle;
          end
          axi_rd_busy[id] = 1'b0;
          axi_rd_count--;
        end
      end
      if (axi_sys.aw_valid && axi_sys.aw_ready) begin
        if (exp_aw.size() == 0) tb_fail("AXI: AW with no request taken");
        t = exp_aw.pop_front();
        id = int'(axi_sys.aw_id);
        if (id >= NUM_AXI_IDS) tb_fail($sformatf("AXI: AWID %0d outside the pool", id));
        if (axi_wr_busy[id]) tb_fail($sformatf("AXI: AWID %0d reused while outstanding", id));
        if (axi_sys.aw_addr != t.addr || axi_sys.aw_len != (t.line ? 8'd3 : 8'd0)
            || axi_sys.aw_size != t.size || axi_sys.aw_burst != 2'b01
            || axi_sys.aw_lock != 1'b0 || axi_sys.aw_qos != '0
            || axi_sys.aw_cache != (t.line ? 4'b1111 : 4'b0000)
            || axi_sys.aw_prot != {2'b00, t.priv}) begin
          $display("AW %h len %0d size %0d burst %0d lock %0b cache %b prot %b qos %0d",
                   axi_sys.aw_addr, axi_sys.aw_len, axi_sys.aw_size, axi_sys.aw_burst,
                   axi_sys.aw_lock, axi_sys.aw_cache, axi_sys.aw_prot, axi_sys.aw_qos);
          tb_fail(
              $sformatf(
              "AXI: AW fields wrong for the write at %h line %0b size %0d", t.addr, t.line, t.size
              ));
        end
        if (w_hang_at[id] != 0 && cycle - w_hang_at[id] < 64'(VIOL_TIMEOUT_MIN)) begin
          tb_fail($sformatf(
                  "AXI: AWID %0d reused %0d cycles after its early-only response, %s",
                  id,
                  cycle - w_hang_at[id],
                  "before the violation timeout"
                  ));
        end
        w_hang_at[id] = 0;
        axi_wr_busy[id] = 1'b1;
        axi_wr_req[id] = int'(t.id);
        axi_wr_hang[id] = 1'b0;
        if (w_done_early != 0) w_done_early--;
        else w_order.push_back(id);
        axi_wr_count++;
        axi_aw_ahead++;
        st_wr_id_used[id]++;
        if (axi_wr_count > st_wr_max) st_wr_max = axi_wr_count;
        if (axi_wr_count > win_wr_max) win_wr_max = axi_wr_count;
      end
      if (axi_sys.w_valid && axi_sys.w_ready) begin
        if (exp_w.size() == 0) tb_fail("AXI: W beat with no write taken");
        wb = exp_w.pop_front();
        strb_exp = wb.strb;
        if (axi_sys.w_strb != strb_exp || axi_sys.w_last != wb.last) begin
          tb_fail($sformatf(
                  "AXI: W strb %h last %0b, expected %h %0b",
                  axi_sys.w_strb,
                  axi_sys.w_last,
                  strb_exp,
                  wb.last
                  ));
        end
        for (int i = 0; i < BUS_STRB_BITS; i++) begin
          if (strb_exp[i] && axi_sys.w_data[i*8+:8] != wb.data[i*8+:8]) begin
            tb_fail($sformatf(
                    "AXI: W data %h, expected %h (strobes %h)", axi_sys.w_data, wb.data, strb_exp));
          end
        end
        if (axi_sys.w_last) begin
          axi_aw_ahead--;
          w_hung = 1'b0;
          // W may complete before the handshake of its AW (that write has no early
          // response yet); a write answered early by its only response is over with its
          // data
          if (w_order.size() == 0) begin
            w_done_early++;
            st_w_early++;
            // The case of the write-data-first phase: another write waits behind it
            if (exp_aw.size() >= 2) st_w_early_queued++;
          end else begin
            id = w_order.pop_front();
            w_hung = axi_wr_hang[id];
          end
          if (w_hung) begin
            dc_wr_hang_w_at[axi_wr_req[id]] = cycle;
            axi_wr_hang[id] = 1'b0;
            axi_wr_busy[id] = 1'b0;
            axi_wr_count--;
          end
        end
      end
      if (axi_sys.b_valid && axi_sys.b_ready && u_mem.b_inj_q) begin
        st_viol_seen++;
        if (axi_sys.b_id >= 4'(NUM_AXI_IDS)) st_pool_b++;
        if (u_mem.b_hang_q) begin
          id = int'(axi_sys.b_id);
          if (!axi_wr_busy[id]) tb_fail($sformatf("AXI: early-only B of idle ID %0d", id));
          axi_wr_hang[id] = 1'b1;
          dc_wr_hung[axi_wr_req[id]] = 1'b1;
          dc_wr_hang_b_at[axi_wr_req[id]] = cycle;
          w_hang_at[id] = cycle;
          last_hang_at = cycle;
          st_hang_wr++;
        end
      end else if (axi_sys.b_valid && axi_sys.b_ready) begin
        id = int'(axi_sys.b_id);
        if (!axi_wr_busy[id]) tb_fail($sformatf("AXI: B of idle ID %0d", id));
        dc_wr_done_at[axi_wr_req[id]] = cycle;
        axi_wr_busy[id] = 1'b0;
        axi_wr_count--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Protocol violation reports against the slave's injections: each report names a cause
  // and an AXI ID that were injected; at the end of a phase every injection was reported
  // (a second violation of one cycle only as proto_err_more)
  // ---------------------------------------------------------------------------
  function automatic void viol_reports_clear();
    foreach (st_viol_total[i]) st_viol_total[i] += viol_injected[i];
    foreach (viol_reported[i]) viol_reported[i] = 0;
    viol_more = 0;
    viol_clear();
  endfunction

  always @(posedge core_clk) begin : p_viol_reports
    int unsigned c;
    if (core_rst_n && !in_reset && proto_err_valid) begin
      c = int'(proto_err_cause);
      if (viol_trace) $display("[%0t] report cause %0d id %0d", $time, c, proto_err_id);
      if (c < CAUSE_R_NO_TXN || c > CAUSE_B_EARLY || !viol_ids[c][proto_err_id]) begin
        tb_fail($sformatf(
                "protocol violation reported, cause %0d ID %0d, none injected", c, proto_err_id));
      end
      viol_reported[c]++;
      if (proto_err_more) viol_more++;
    end
  end

  function automatic void viol_check(string what);
    longint unsigned inj;
    longint unsigned rep;
    inj = 0;
    rep = viol_more;
    for (int c = CAUSE_R_NO_TXN; c <= CAUSE_B_EARLY; c++) begin
      if (viol_reported[c] > viol_injected[c]) begin
        tb_fail($sformatf(
                "%s: cause %0d reported %0d times, injected %0d",
                what,
                c,
                viol_reported[c],
                viol_injected[c]
                ));
      end
      inj += viol_injected[c];
      rep += viol_reported[c];
    end
    if (rep != inj) tb_fail($sformatf("%s: %0d violations injected, %0d reported", what, inj, rep));
    $display(
        "%s: violations injected (cause 2..6) %0d %0d %0d %0d %0d, reported %0d %0d %0d %0d %0d",
        what, viol_injected[2], viol_injected[3], viol_injected[4], viol_injected[5],
        viol_injected[6], viol_reported[2], viol_reported[3], viol_reported[4], viol_reported[5],
        viol_reported[6]);
    for (int c = CAUSE_R_NO_TXN; c <= CAUSE_B_EARLY; c++) st_viol_total[c] += viol_injected[c];
  endfunction

  // ---------------------------------------------------------------------------
  // Hang check: every transaction completes within TXN_TIMEOUT cycles
  // ---------------------------------------------------------------------------
  always @(posedge core_clk) begin : p_hang
    if (core_rst_n && !in_reset && cycle % 256 == 0) begin
      for (int i = 0; i < IC_IDS; i++) begin
        if (ic_rd_busy[i] && cycle - ic_rd[i].t_req > 64'(TXN_TIMEOUT)) begin
          tb_fail($sformatf(
                  "I-cache read id %0d at %h not complete after %0d cycles",
                  i,
                  ic_rd[i].addr,
                  TXN_TIMEOUT
                  ));
        end
      end
      for (int i = 0; i < DC_IDS; i++) begin
        if (dc_rd_busy[i] && cycle - dc_rd[i].t_req > 64'(TXN_TIMEOUT)) begin
          tb_fail($sformatf(
                  "D-cache read id %0d at %h not complete after %0d cycles",
                  i,
                  dc_rd[i].addr,
                  TXN_TIMEOUT
                  ));
        end
        if (dc_wr_busy[i] && cycle - dc_wr[i].t_req > 64'(TXN_TIMEOUT)) begin
          tb_fail($sformatf(
                  "D-cache write id %0d at %h not complete after %0d cycles",
                  i,
                  dc_wr[i].addr,
                  TXN_TIMEOUT
                  ));
        end
      end
    end
  end

  // Completion bound: every transaction ends at its requester within RESP_BOUND cycles of
  // the slave's last response to it
  always @(posedge core_clk) begin : p_resp_bound
    if (core_rst_n && !in_reset) begin
      for (int i = 0; i < IC_IDS; i++) begin
        if (ic_rd_busy[i] && ic_rd_done_at[i] != 0 && cycle - ic_rd_done_at[i] > 64'(RESP_BOUND))
          tb_fail($sformatf(
                  "I-cache read id %0d at %h not complete %0d cycles after the slave's last beat",
                  i,
                  ic_rd[i].addr,
                  RESP_BOUND
                  ));
      end
      for (int i = 0; i < DC_IDS; i++) begin
        if (dc_rd_busy[i] && dc_rd_done_at[i] != 0 && cycle - dc_rd_done_at[i] > 64'(RESP_BOUND))
          tb_fail($sformatf(
                  "D-cache read id %0d at %h not complete %0d cycles after the slave's last beat",
                  i,
                  dc_rd[i].addr,
                  RESP_BOUND
                  ));
        if (dc_wr_busy[i] && dc_wr_done_at[i] != 0 && cycle - dc_wr_done_at[i] > 64'(RESP_BOUND))
          tb_fail($sformatf(
                  "D-cache write id %0d at %h not complete %0d cycles after its response",
                  i,
                  dc_wr[i].addr,
                  RESP_BOUND
                  ));
        // A write answered early only: by the violation timeout after that response, or
        // soon after its last data beat if that is later
        if (dc_wr_busy[i] && dc_wr_hung[i] && dc_wr_hang_w_at[i] != 0 &&
            cycle > dc_wr_hang_b_at[i] + 64'(VIOL_TIMEOUT_MAX + TIMEOUT_SLACK) &&
            cycle > dc_wr_hang_w_at[i] + 64'(TIMEOUT_SLACK)) begin
          tb_fail($sformatf(
                  "D-cache write id %0d at %h answered early only: not complete %0d cycles %s",
                  i,
                  dc_wr[i].addr,
                  cycle - dc_wr_hang_b_at[i],
                  "after that response"
                  ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  function automatic bit all_idle();
    for (int i = 0; i < IC_IDS; i++) if (ic_rd_busy[i]) return 1'b0;
    for (int i = 0; i < DC_IDS; i++) if (dc_rd_busy[i] || dc_wr_busy[i]) return 1'b0;
    return ic_if.rd_req_valid == 1'b0 && dc_if.rd_req_valid == 1'b0
        && dc_if.wr_req_valid == 1'b0 && wd_q.size() == 0;
  endfunction

  task automatic set_rates(int unsigned ic, int unsigned rd, int unsigned wr, int unsigned ln);
    ic_rd_pct = ic;
    dc_rd_pct = rd;
    dc_wr_pct = wr;
    dc_line_pct = ln;
  endtask

  task automatic wait_idle(string what);
    int unsigned n;
    n = 0;
    set_rates(0, 0, 0, 50);
    while (!all_idle()) begin
      @(posedge core_clk);
      n++;
      if (n > 64'(TXN_TIMEOUT)) tb_fail($sformatf("%s: traffic does not drain", what));
    end
    repeat (20) @(posedge core_clk);
  endtask

  // Resets of both domains asserted together; released in a random order
  task automatic reset_both(int unsigned hold);
    in_reset = 1'b1;
    core_rst_n <= 1'b0;
    sys_rst_n <= 1'b0;
    repeat (hold) @(posedge core_clk);
    models_reset();
    viol_reports_clear();
    if (rng_chance(rng_ctl, 50)) begin
      @(posedge slave_clk);
      sys_rst_n <= 1'b1;
      repeat (rng_range(rng_ctl, 0, 6)) @(posedge core_clk);
      @(posedge core_clk);
      core_rst_n <= 1'b1;
    end else begin
      @(posedge core_clk);
      core_rst_n <= 1'b1;
      repeat (rng_range(rng_ctl, 0, 6)) @(posedge slave_clk);
      @(posedge slave_clk);
      sys_rst_n <= 1'b1;
    end
    @(posedge core_clk);
    in_reset = 1'b0;
  endtask

  // sys_ready windows of the direct configuration (the bridge drives it otherwise)
  always @(posedge core_clk) begin : p_sys_ready
    if (!core_rst_n) begin
      sys_ready_tb <= 1'b0;
    end else if (phase == PH_RANDOM) begin
      if (sys_ready_tb) sys_ready_tb <= !rng_chance(rng_ctl, 1);
      else sys_ready_tb <= rng_chance(rng_ctl, 10);
    end else begin
      sys_ready_tb <= 1'b1;
    end
  end

  // Measures beats a cycle of the slower clock over TPUT_WINDOW core cycles
  task automatic measure(string what, ref longint unsigned beats, output real rate);
    longint unsigned b0;
    longint unsigned c0;
    repeat (300) @(posedge core_clk);
    b0 = beats;
    c0 = cycle;
    repeat (TPUT_WINDOW) @(posedge core_clk);
    rate = real'(beats - b0) / real'(cycle - c0);
    if (ASYNC != 0) rate = rate * 4.0 / 2.5;
    $display("%s: %0.3f beats per %s cycle", what, rate, ASYNC != 0 ? "system" : "core");
  endtask

  // Slave settings of the directed cases and the pool check: latency, back-pressure
  task automatic slave_normal();
    lat_min = 0;
    lat_max = 30;
    ar_ready_pct = 60;
    aw_ready_pct = 60;
    w_ready_pct = 60;
    r_gap_pct = 20;
    b_gap_pct = 20;
    r_switch_pct = 40;
  endtask

  // All eight read and eight write IDs usable: with a deep latency and requests on every
  // cycle, 8 reads and 8 writes are outstanding at once within POOL_CYCLES
  longint unsigned pool_full_at;

  task automatic pool_check(string what);
    int unsigned n;
    lat_min = 150;
    lat_max = 200;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    win_rd_max = 0;
    win_wr_max = 0;
    set_rates(50, 100, 100, 70);
    n = 0;
    while ((win_rd_max < NUM_AXI_IDS || win_wr_max < NUM_AXI_IDS) && n < POOL_CYCLES) begin
      @(posedge core_clk);
      n++;
    end
    if (win_rd_max < NUM_AXI_IDS || win_wr_max < NUM_AXI_IDS) begin
      tb_fail($sformatf(
              "%s: at most %0d reads and %0d writes outstanding at once in %0d cycles, not 8",
              what,
              win_rd_max,
              win_wr_max,
              POOL_CYCLES
              ));
    end
    pool_full_at = cycle;
    wait_idle({what, ", pool check"});
    slave_normal();
    $display("%s: 8 reads and 8 writes outstanding at once after %0d cycles", what, n);
  endtask

  // The first line of the memory region whose reads in the RLAST window break as cause
  function automatic paddr_t brk_line(int unsigned cause);
    paddr_t a;
    for (int unsigned k = MEM_LINES / 2; k < MEM_LINES; k++) begin
      a = MEM_BASE + paddr_t'(k) * 64;
      if (brk_kind(a) == cause) return a;
    end
    tb_fail($sformatf("no line breaks RLAST as cause %0d", cause));
    return '0;
  endfunction

  // One directed case: traffic on both requesters, one violation of the kind injected
  // while other transactions are in flight, then the report (one of the kind's cause and
  // ID, nothing else), the requesters' checks of every transaction, and the pool check
  localparam int unsigned D_R_IDLE = 0;
  localparam int unsigned D_R_POOL = 1;
  localparam int unsigned D_RLAST_EARLY = 2;
  localparam int unsigned D_RLAST_MISSING = 3;
  localparam int unsigned D_RLAST_HANG = 4;
  localparam int unsigned D_B_IDLE = 5;
  localparam int unsigned D_B_POOL = 6;
  localparam int unsigned D_B_EARLY = 7;
  localparam int unsigned D_B_HANG = 8;
  localparam int unsigned D_KINDS = 9;

  task automatic directed(int unsigned kind);
    string what;
    int unsigned cause;
    int unsigned inj_kind;
    int unsigned others;
    int unsigned n;
    paddr_t line;
    longint unsigned hang0;
    case (kind)
      D_R_IDLE: what = "directed: R for an idle ID";
      D_R_POOL: what = "directed: R with an ID outside the pool";
      D_RLAST_EARLY: what = "directed: RLAST early";
      D_RLAST_MISSING: what = "directed: RLAST missing, a fifth beat with RLAST";
      D_RLAST_HANG: what = "directed: RLAST missing, no beat after";
      D_B_IDLE: what = "directed: B for an idle ID";
      D_B_POOL: what = "directed: B with an ID outside the pool";
      D_B_EARLY: what = "directed: B before the data, its own B later";
      default: what = "directed: B before the data, no B after";
    endcase
    case (kind)
      D_R_IDLE, D_R_POOL: cause = CAUSE_R_NO_TXN;
      D_RLAST_EARLY: cause = CAUSE_RLAST_EARLY;
      D_RLAST_MISSING, D_RLAST_HANG: cause = CAUSE_RLAST_MISSING;
      D_B_IDLE, D_B_POOL: cause = CAUSE_B_NO_TXN;
      default: cause = CAUSE_B_EARLY;
    endcase
    case (kind)
      D_R_IDLE: inj_kind = INJ_R_IDLE;
      D_R_POOL: inj_kind = INJ_R_POOL;
      D_B_IDLE: inj_kind = INJ_B_IDLE;
      D_B_POOL: inj_kind = INJ_B_POOL;
      D_B_EARLY: inj_kind = INJ_B_EARLY;
      D_B_HANG: inj_kind = INJ_B_HANG;
      default: inj_kind = INJ_NONE;
    endcase
    hang0 = st_hang_rd + st_hang_wr;
    viol_reports_clear();
    slave_normal();
    set_rates(40, 40, 40, 60);
    repeat (300) @(posedge core_clk);
    n = 0;
    if (inj_kind != INJ_NONE) begin
      force_kind = inj_kind;
      while (force_kind != INJ_NONE && n < DIR_WAIT) begin
        @(posedge core_clk);
        n++;
      end
      others = force_busy;
    end else begin
      // A line read of the D-cache into a line whose reads break RLAST as the case says
      line = brk_line(kind == D_RLAST_EARLY ? CAUSE_RLAST_EARLY : CAUSE_RLAST_MISSING);
      if (kind == D_RLAST_HANG) begin
        hang_base = line;
        hang_limit = line + 63;
      end else begin
        brk_base = line;
        brk_limit = line + 63;
      end
      force_rd_addr = line + paddr_t'(rng_range(rng_ctl, 0, 63));
      force_rd = 1'b1;
      while ((force_rd || viol_injected[cause] == 0) && n < DIR_WAIT) begin
        @(posedge core_clk);
        n++;
      end
      others = force_rd_others;
    end
    if (n >= DIR_WAIT) tb_fail($sformatf("%s: not injected within %0d cycles", what, DIR_WAIT));
    repeat (400) @(posedge core_clk);
    wait_idle(what);
    repeat (20) @(posedge core_clk);
    // The windows close only with no read in flight (a burst breaks as it started)
    brk_base = '1;
    brk_limit = '0;
    hang_base = '1;
    hang_limit = '0;
    viol_check(what);
    if (viol_injected[cause] == 0) tb_fail($sformatf("%s: no violation of cause %0d", what, cause));
    if ((kind == D_RLAST_HANG || kind == D_B_HANG) && st_hang_rd + st_hang_wr == hang0) begin
      tb_fail($sformatf("%s: the slave did not stop answering", what));
    end
    if (others == 0) tb_fail($sformatf("%s: injected with no other transaction in flight", what));
    $display("%s: injected with %0d other transactions in flight", what, others);
    viol_reports_clear();
    pool_check(what);
    // The ID that the slave left waiting is back by the violation timeout
    if ((kind == D_RLAST_HANG || kind == D_B_HANG) &&
        pool_full_at > last_hang_at + 64'(VIOL_TIMEOUT_MAX + TIMEOUT_SLACK)) begin
      tb_fail($sformatf(
              "%s: every ID in use only %0d cycles after the violation",
              what,
              pool_full_at - last_hang_at
              ));
    end
  endtask

  // Write data before the address: line writes only, no errors or violations, WREADY
  // high, every AW held for W_FIRST_HOLD slave cycles. W bursts must complete before their
  // AW's handshake; through the bridge, with the next write queued behind (the unit alone
  // takes the next write's request only as the waiting AW is accepted). The random phase's
  // settings are restored after it.
  task automatic w_first_phase();
    int unsigned err_permille_0;
    bit err_addrs_0;
    bit viol_on_0;
    phase = PH_W_FIRST;
    err_permille_0 = err_permille;
    err_addrs_0 = err_addrs;
    viol_on_0 = viol_on;
    err_permille = 0;
    err_addrs = 1'b0;
    viol_on = 1'b0;
    slave_normal();
    aw_hold = W_FIRST_HOLD;
    w_ready_pct = 100;
    wd_gap_pct = 0;
    set_rates(0, 0, 100, 100);
    repeat (W_FIRST_CYCLES) @(posedge core_clk);
    wait_idle("write data first");
    aw_hold = 0;
    slave_normal();
    err_permille = err_permille_0;
    err_addrs = err_addrs_0;
    viol_on = viol_on_0;
    phase = PH_RANDOM;
    $display("write data first: %0d W bursts complete before their AW's handshake, %0d %s",
             st_w_early, st_w_early_queued, "of them with another write queued behind");
    if (st_w_early == 0) tb_fail("write data first: no W burst completed before its AW");
    if (ASYNC != 0 && st_w_early_queued == 0) begin
      tb_fail("write data first: no W burst completed before its AW with a write behind it");
    end
  endtask

  initial begin : p_main
    real rd_rate;
    real wr_rate;
    int unsigned reset_at[$];
    int unsigned resets;
    if (!$value$plusargs("resets=%d", resets)) resets = RESETS;
    core_rst_n = 1'b0;
    sys_rst_n = 1'b0;
    err_addrs = 1'b1;
    wd_gap_pct = 20;
    set_rates(0, 0, 0, 50);
    models_reset();
    for (int i = 0; i < int'(resets); i++) begin
      reset_at.push_back((i + 1) * RANDOM_CYCLES / (resets + 1));
    end
    // Phase 1: random traffic with errors, back-pressure and resets under traffic
    err_permille = 150;
    lat_min = 0;
    lat_max = 30;
    ar_ready_pct = 60;
    aw_ready_pct = 60;
    w_ready_pct = 60;
    r_gap_pct = 20;
    b_gap_pct = 20;
    r_switch_pct = 40;
    // Protocol violations: extra beats and responses, and RLAST broken on 16 lines
    viol_on = 1'b1;
    viol_pct = 1;
    viol_trace = $test$plusargs("viol_trace");
    brk_base = MEM_BASE + 40'h400;
    brk_limit = MEM_BASE + 40'h7FF;
    if (VIOL != 0) begin
      // Every kind of violation once, with traffic on other IDs, before the random phase
      phase = PH_DIRECTED;
      err_permille = 0;
      err_addrs = 1'b0;
      viol_pct = 0;
      viol_ext_on = 1'b1;
      brk_base = '1;
      brk_limit = '0;
      reset_both(10);
      for (int unsigned k = 0; k < D_KINDS; k++) directed(k);
      phase = PH_RANDOM;
      err_permille = 150;
      err_addrs = 1'b1;
      viol_pct = 1;
      slave_normal();
      // The random phase adds both forms that leave the slave silent, and IDs outside
      // the pool
      brk_base = MEM_BASE + 40'h400;
      brk_limit = MEM_BASE + 40'h7FF;
      hang_base = MEM_BASE + 40'h800;
      hang_limit = MEM_BASE + 40'hBFF;
      viol_b_hang_pct = 30;
    end
    reset_both(10);
    if ($test$plusargs("w_first")) w_first_phase();
    for (int unsigned c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % 2000 == 0) begin
        set_rates(rng_range(rng_ctl, 20, 90), rng_range(rng_ctl, 20, 90), rng_range(rng_ctl, 10, 70
                  ), rng_range(rng_ctl, 30, 90));
        wd_gap_pct = rng_range(rng_ctl, 0, 40);
      end
      if (reset_at.size() != 0 && c == reset_at[0]) begin
        void'(reset_at.pop_front());
        $display("reset under traffic at cycle %0d", cycle);
        reset_both(rng_range(rng_ctl, 3, 30));
      end
      @(posedge core_clk);
    end
    wait_idle("random traffic");
    repeat (20) @(posedge core_clk);
    viol_check("random traffic");
    viol_on = 1'b0;
    viol_ext_on = 1'b0;
    if (VIOL != 0) begin
      $display("random traffic: %0d reads ended without RLAST, %0d writes answered early only,",
               st_hang_rd, st_hang_wr);
      $display("  %0d R and %0d B with an ID outside the pool; %0d of the early-only writes %s",
               st_pool_r, st_pool_b, st_hang_wr_err, "completed with the error flag");
      if (st_hang_rd == 0 || st_hang_wr == 0 || st_pool_r == 0 || st_pool_b == 0) begin
        tb_fail("random traffic: a kind of violation of this test was not injected");
      end
    end
    for (int c = CAUSE_R_NO_TXN; c <= CAUSE_B_EARLY; c++) begin
      if (st_viol_total[c] == 0) tb_fail($sformatf("no protocol violation of cause %0d", c));
    end
    // Phase 2: deep latency, every ID in use
    phase = PH_DEEP;
    err_permille = 0;
    err_addrs = 1'b0;
    lat_min = 150;
    lat_max = 200;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct = 100;
    set_rates(50, 100, 100, 70);
    win_rd_max = 0;
    win_wr_max = 0;
    repeat (DEEP_CYCLES) @(posedge core_clk);
    wait_idle("deep latency");
    // After the random phase's violations, every ID is back in the pool
    if (win_rd_max != NUM_AXI_IDS || win_wr_max != NUM_AXI_IDS) begin
      tb_fail($sformatf(
              "deep latency: at most %0d reads and %0d writes outstanding at once",
              win_rd_max,
              win_wr_max
              ));
    end
    // Phase 3: throughput, no back-pressure, short latency
    phase = PH_TPUT_RD;
    lat_min = 4;
    lat_max = 4;
    r_gap_pct = 0;
    b_gap_pct = 0;
    r_switch_pct = 0;
    wd_gap_pct = 0;
    set_rates(100, 100, 0, 100);
    measure("read throughput", st_rd_beats, rd_rate);
    wait_idle("read throughput");
    phase = PH_TPUT_WR;
    set_rates(0, 0, 100, 100);
    measure("write throughput", st_w_beats, wr_rate);
    wait_idle("write throughput");
    phase = PH_DRAIN;
    // Final memory against the reference
    foreach (ref_mem[k]) begin
      if (ref_mem[k] != read_beat(paddr_t'(k << 4))) begin
        tb_fail($sformatf(
                "memory at %h: %h, expected %h",
                paddr_t'(k << 4),
                read_beat(
                    paddr_t'(k << 4)
                ),
                ref_mem[k]
                ));
      end
    end
    $display("reads: I-cache lines %0d, D-cache lines %0d, singles (1..16 B) %0d %0d %0d %0d %0d",
             st_ic_lines, st_dc_lines, st_single_size[0], st_single_size[1], st_single_size[2],
             st_single_size[3], st_single_size[4]);
    $display("writes: lines %0d, singles of 1..8 bytes %0d %0d %0d %0d", st_dc_wlines,
             st_wsingle_size[0], st_wsingle_size[1], st_wsingle_size[2], st_wsingle_size[3]);
    $display("errors: reads I-cache %0d, D-cache %0d (%0d after an OKAY beat), writes %0d",
             st_rd_err[0], st_rd_err[1], st_partial_err, st_wr_err);
    $display("outstanding at most: reads %0d, writes %0d", st_rd_max, st_wr_max);
    $display("out-of-order completions %0d, interleaved beats %0d, held by sys_ready %0d", st_ooo,
             u_mem.stat_interleaved, st_sys_ready_block);
    // Every feature must have been exercised
    for (int i = 0; i < NUM_AXI_IDS; i++) begin
      if (st_rd_id_used[i] == 0) tb_fail($sformatf("read ID %0d never used", i));
      if (st_wr_id_used[i] == 0) tb_fail($sformatf("write ID %0d never used", i));
    end
    for (int i = 0; i < 5; i++) begin
      if (st_single_size[i] == 0) tb_fail($sformatf("no single read of size %0d", i));
    end
    for (int i = 0; i < 4; i++) begin
      if (st_wsingle_size[i] == 0) tb_fail($sformatf("no single write of size %0d", i));
    end
    if (st_rd_max != NUM_AXI_IDS) tb_fail($sformatf("reads outstanding peaked at %0d", st_rd_max));
    if (st_wr_max != NUM_AXI_IDS) tb_fail($sformatf("writes outstanding peaked at %0d", st_wr_max));
    if (st_rd_err[0] == 0 || st_rd_err[1] == 0 || st_wr_err == 0 || st_partial_err == 0) begin
      tb_fail("an error class was not exercised");
    end
    if (st_ooo == 0 || u_mem.stat_interleaved == 0) tb_fail("no out-of-order or interleaved");
    if (ASYNC == 0 && st_sys_ready_block == 0) tb_fail("sys_ready never held a request");
    if (VIOL != 0) begin
      $display("violation timeout: early-only writes complete %0d..%0d cycles after %s",
               st_hang_wr_lat_min, st_hang_wr_lat_max, "their response");
      $display("violation timeout: IDs left without RLAST reissued %0d..%0d cycles after",
               st_hang_rd_reuse_min, st_hang_rd_reuse_max);
    end
    if (rd_rate < TPUT_TARGET) tb_fail($sformatf("read throughput %0.3f", rd_rate));
    if (wr_rate < TPUT_TARGET) tb_fail($sformatf("write throughput %0.3f", wr_rate));
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
