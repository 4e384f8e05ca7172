// Unit test of wh_icache against a memory model behind a wh_mem_if responder and an MMU
// model, written from the I-cache chapter of the microarchitecture document.
//
// Memory: the data of a 16-byte block is a hash of its physical address and of an epoch
// that a fence.i advances (the program changed); a line may be an error line (SLVERR on
// one or all beats). The debug module's page (I/O, uncached) is a device whose content
// changes with every read: a single-beat read returns a hash of the address and of the
// read's serial number, or SLVERR for an error block. The responder takes requests under
// random back-pressure, answers after a random latency, interleaves the two ids and
// leaves gaps between beats. MMU: a page map over a 256 KiB virtual window with synonyms
// (several virtual pages on one physical page), page-fault pages, pages on the debug
// page, pages on other I/O addresses (access fault from the MMU), and random TLB misses
// whose walks end with walk_done after a random delay. The fetch driver acts like the
// fetch unit: sequential runs and jumps, random kills, a kill of the request behind a
// miss, a wait for retry before asking again, and fence.i. Every IF1 answer is checked
// against the models; a debug-page block must come from a single read of it made since
// the last fence.i and not yet used by another answer (nothing is cached).
// Phases: (1) a cold sequential stream of 48 lines with no misses in the TLB and no
// errors, where the prefetcher must serve at least half of the lines, then the same
// lines again, which must all hit; (2) 16 blocks of the debug page fetched three times:
// one single read and one miss per block each time, no line read, and with bus errors
// the third time; (3) random traffic with every feature, a reset in the middle of
// traffic and several fence.i; the test fails if any event class was not seen.
module tb_icache;
  import tb_common_pkg::*;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);

  localparam longint unsigned SEED = 64'h1CAC_4E00_0000_0017;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RANDOM_CYCLES = 160000;
  localparam int unsigned RESET_AT = 50000;
  localparam int unsigned STREAM_LINES = 48;
  localparam int unsigned RETRY_TIMEOUT = 4000;
  localparam int unsigned NPAGES = 64;
  localparam vaddr_t VA_BASE = 64'h0000_0000_8000_0000;
  localparam paddr_t IO_PA_BASE = 40'h00_1000_0000;
  localparam paddr_t DBG_PA_BASE = DEBUG_REGION_BASE;
  localparam int unsigned DBG_BLOCKS = 4096 / FETCH_BYTES;  // blocks of the debug page
  localparam int unsigned DBG_PAGE = NPAGES - 1;  // a virtual page always on the debug page
  localparam int unsigned DBG_RUN_BYTES = 256;  // directed run: 16 blocks
  localparam vaddr_t DBG_RUN_VA = VA_BASE + vaddr_t'(DBG_PAGE * 4096) + 64'h800;

  typedef enum logic [1:0] {
    PAGE_NORMAL,
    PAGE_FAULT,
    PAGE_IO,       // the debug module's page: uncached fetch
    PAGE_IO_FAULT  // another I/O page: the MMU answers with an access fault
  } page_kind_e;

  typedef enum logic [2:0] {
    DRV_RUN,
    DRV_WAIT_RETRY,
    DRV_WAIT_INVAL,
    DRV_STOP
  } drv_state_e;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  wh_icache_if icache_if ();
  wh_tlb_if tlb_if ();
  wh_mem_if #(.ID_BITS(1)) mem_if ();
  wh_flush_if flush_if ();
  wh_csr_status_if csr_if ();

  wh_icache #(
      .CFG(CFG)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch_i(icache_if),
      .tlb_o  (tlb_if),
      .mem_o  (mem_if),
      .flush_i(flush_if),
      .csr_i  (csr_if)
  );

  bind wh_ram_1p wh_ram_1p_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk  (clk),
      .rst_n(tb_icache.rst_n),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // Models: hashes, memory content, error lines, page map
  // ---------------------------------------------------------------------------
  int unsigned epoch_q;  // advanced by each fence.i
  int unsigned err_permille;  // error lines per thousand
  int unsigned fault_pct;  // page-fault pages per hundred
  int unsigned io_pct;  // pages on the debug page per hundred
  int unsigned io_fault_pct;  // pages on other I/O addresses per hundred
  int unsigned dbg_err_permille;  // debug-page reads with SLVERR per thousand
  bit synonyms;

  function automatic longint unsigned mix(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic fetch_block_t mem_block(paddr_t pa, int unsigned epoch);
    longint unsigned a;
    a = 64'(pa >> 4) ^ (64'(epoch) << 44);
    return {mix(a ^ 64'h1111), mix(a ^ 64'h2222)};
  endfunction

  function automatic bit line_err(paddr_t pa, int unsigned epoch);
    longint unsigned a;
    a = 64'(pa >> 6) ^ (64'(epoch) << 44) ^ 64'h5A5A_0000;
    return (mix(a) % 1000) < 64'(err_permille);
  endfunction

  function automatic fetch_block_t dbg_block(paddr_t pa, int unsigned serial);
    longint unsigned a;
    a = 64'(pa >> 4) ^ (64'(serial) << 20);
    return {mix(a ^ 64'h3333), mix(a ^ 64'h4444)};
  endfunction

  function automatic bit dbg_err(paddr_t pa, int unsigned serial);
    longint unsigned a;
    a = 64'(pa >> 4) ^ (64'(serial) << 20) ^ 64'hA5A5_0000;
    return (mix(a) % 1000) < 64'(dbg_err_permille);
  endfunction

  function automatic page_kind_e page_kind(int unsigned page);
    longint unsigned h;
    if (page == DBG_PAGE) return PAGE_IO;
    h = mix(64'(page) ^ 64'h7777_0000) % 100;
    if (h < 64'(fault_pct)) return PAGE_FAULT;
    if (h < 64'(fault_pct + io_pct)) return PAGE_IO;
    if (h < 64'(fault_pct + io_pct + io_fault_pct)) return PAGE_IO_FAULT;
    return PAGE_NORMAL;
  endfunction

  function automatic paddr_t translate(vaddr_t va);
    int unsigned page;
    int unsigned ppage;
    page = int'((va - VA_BASE) >> 12);
    ppage = synonyms ? (page ^ int'(mix(64'(page)) & 3)) : page;
    if (page_kind(page) == PAGE_IO) return DBG_PA_BASE + paddr_t'(va[11:0]);
    if (page_kind(page) == PAGE_IO_FAULT) return IO_PA_BASE + paddr_t'(va[11:0]);
    return paddr_t'(VA_BASE) + paddr_t'(ppage * 4096) + paddr_t'(va[11:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // MMU model: responses in the cycle after the request
  // ---------------------------------------------------------------------------
  longint unsigned tlb_rng;
  initial tlb_rng = SEED ^ 64'h1;
  bit [NPAGES-1:0] resident;
  initial resident = '0;
  bit [NPAGES-1:0] walk_pending;
  int unsigned walk_queue[$];
  int unsigned walk_count_q;
  bit all_resident;
  int unsigned evict_permille;
  logic tlb_miss_q;
  paddr_t tlb_paddr_q;
  logic tlb_io_q;
  logic tlb_exc_q;
  exc_code_e tlb_code_q;
  logic walk_done_q;

  assign tlb_if.resp_valid = 1'b1;
  assign tlb_if.resp_miss = tlb_miss_q;
  assign tlb_if.resp_paddr = tlb_paddr_q;
  assign tlb_if.resp_io = tlb_io_q;
  assign tlb_if.resp_exc_valid = tlb_exc_q;
  assign tlb_if.resp_exc_code = tlb_code_q;
  assign tlb_if.walk_done = walk_done_q;

  always @(posedge clk) begin : p_mmu
    int unsigned page;
    if (!rst_n) begin
      tlb_miss_q <= 1'b0;
      tlb_io_q <= 1'b0;
      tlb_exc_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_pending <= '0;
      walk_queue.delete();
      walk_count_q <= 0;
    end else begin
      walk_done_q <= 1'b0;
      if (tlb_if.req_valid) begin
        page = int'((tlb_if.req_vaddr - VA_BASE) >> 12);
        if (page >= NPAGES) tb_fail($sformatf("fetch outside the window: %h", tlb_if.req_vaddr));
        tlb_paddr_q <= translate(tlb_if.req_vaddr);
        tlb_miss_q <= !(resident[page] || all_resident);
        // The MMU marks every I/O address resp_io; it faults a fetch outside the debug page
        tlb_exc_q <= page_kind(page) == PAGE_FAULT || page_kind(page) == PAGE_IO_FAULT;
        tlb_code_q <= page_kind(page) == PAGE_FAULT ? EXC_INSN_PAGE_FAULT : EXC_INSN_ACCESS;
        tlb_io_q <= page_kind(page) == PAGE_IO || page_kind(page) == PAGE_IO_FAULT;
        if (!(resident[page] || all_resident) && !walk_pending[page]) begin
          walk_pending[page] <= 1'b1;
          walk_queue.push_back(page);
        end
      end else begin
        tlb_miss_q <= 1'b0;
        tlb_exc_q <= 1'b0;
        tlb_io_q <= 1'b0;
      end
      // One walk at a time, 2 to 25 cycles each
      if (walk_queue.size() != 0) begin
        if (walk_count_q == 0) begin
          walk_count_q <= rng_range(tlb_rng, 2, 25);
        end else if (walk_count_q == 1) begin
          resident[walk_queue[0]] <= 1'b1;
          walk_pending[walk_queue[0]] <= 1'b0;
          void'(walk_queue.pop_front());
          walk_done_q <= 1'b1;
          walk_count_q <= 0;
        end else begin
          walk_count_q <= walk_count_q - 1;
        end
      end
      if (rng_range(tlb_rng, 0, 999) < evict_permille) begin
        resident[rng_range(tlb_rng, 0, NPAGES-1)] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory responder behind wh_mem_if
  // ---------------------------------------------------------------------------
  longint unsigned mem_rng;
  initial mem_rng = SEED ^ 64'h2;
  int unsigned ready_pct;
  int unsigned lat_min;
  int unsigned lat_max;
  logic rd_ready_q;
  logic [1:0] busy;
  paddr_t line_q[2];
  int unsigned line_epoch_q[2];
  int unsigned wait_q[2];
  int unsigned beat_q[2];
  logic [3:0] err_beats_q[2];
  logic single_q[2];
  int unsigned serial_q[2];
  // Debug-page reads: serial of the last read of each block whose beat was sent since the
  // last fence.i (0: none), its data and error; the driver records the serial it used
  int unsigned dbg_serial_next;
  initial dbg_serial_next = 1;
  int unsigned dbg_serial[DBG_BLOCKS];
  initial foreach (dbg_serial[i]) dbg_serial[i] = 0;
  fetch_block_t dbg_data[DBG_BLOCKS];
  bit dbg_err_q[DBG_BLOCKS];
  int unsigned single_reqs;
  initial single_reqs = 0;
  logic resp_valid_q;
  logic resp_id_q;
  bus_data_t resp_data_q;
  logic resp_last_q;
  logic resp_err_q;
  int unsigned refill_reqs;
  initial refill_reqs = 0;
  // Blocks of the last refill (id 0) of each line sent without error, and the hits on
  // error lines they gave (early restart before the failing beat)
  logic [3:0] rf_good[logic [PADDR_BITS-1:6]];
  int unsigned n_err_early;
  initial n_err_early = 0;
  int unsigned prefetch_reqs;
  initial prefetch_reqs = 0;

  assign mem_if.rd_req_ready = rd_ready_q;
  assign mem_if.rd_resp_valid = resp_valid_q;
  assign mem_if.rd_resp_id = resp_id_q;
  assign mem_if.rd_resp_data = resp_data_q;
  assign mem_if.rd_resp_last = resp_last_q;
  assign mem_if.rd_resp_err = resp_err_q;
  assign mem_if.wr_req_ready = 1'b1;
  assign mem_if.wr_data_ready = 1'b1;
  assign mem_if.wr_resp_valid = 1'b0;
  assign mem_if.wr_resp_id = '0;
  assign mem_if.wr_resp_err = 1'b0;

  always @(posedge clk) begin : p_memory
    logic [1:0] can_send;
    int unsigned id;
    if (!rst_n) begin
      busy <= '0;
      resp_valid_q <= 1'b0;
      rd_ready_q <= 1'b0;
    end else begin
      rd_ready_q <= rng_chance(mem_rng, ready_pct);
      if (flush_q) begin
        foreach (dbg_serial[i]) dbg_serial[i] <= 0;
      end
      if (mem_if.rd_req_valid && mem_if.rd_req_ready) begin
        id = int'(mem_if.rd_req_id);
        if (busy[id]) tb_fail($sformatf("second request on id %0d before the first ended", id));
        if (mem_if.rd_req_line && mem_if.rd_req_addr < MEM_REGION_BASE) begin
          tb_fail($sformatf("line read of the uncached address %h", mem_if.rd_req_addr));
        end
        if (!mem_if.rd_req_line && (mem_if.rd_req_id != 1'b0 || mem_if.rd_req_size != 3'd4 ||
                                    (mem_if.rd_req_addr >> 12) != (DBG_PA_BASE >> 12))) begin
          tb_fail($sformatf(
                  "single read at %h id %0d size %0d: only 16-byte id-0 reads of the debug page",
                  mem_if.rd_req_addr,
                  mem_if.rd_req_id,
                  mem_if.rd_req_size
                  ));
        end
        if (!mem_if.rd_req_line) single_reqs <= single_reqs + 1;
        else if (mem_if.rd_req_id == 1'b0) refill_reqs <= refill_reqs + 1;
        else prefetch_reqs <= prefetch_reqs + 1;
        busy[id] <= 1'b1;
        single_q[id] <= !mem_if.rd_req_line;
        serial_q[id] <= dbg_serial_next;
        if (!mem_if.rd_req_line) dbg_serial_next <= dbg_serial_next + 1;
        // A line read starts at the beat of its address and wraps at the end of the line
        if (mem_if.rd_req_line && mem_if.rd_req_addr[3:0] != 4'd0) begin
          tb_fail($sformatf("line read at %h: not a beat address", mem_if.rd_req_addr));
        end
        line_q[id] <= mem_if.rd_req_addr & ~40'hF;
        line_epoch_q[id] <= epoch_q;
        if (mem_if.rd_req_line && id == 0) rf_good[mem_if.rd_req_addr[PADDR_BITS-1:6]] = '0;
        wait_q[id] <= rng_range(mem_rng, lat_min, lat_max);
        beat_q[id] <= 0;
        if (!mem_if.rd_req_line) begin
          err_beats_q[id] <= dbg_err(mem_if.rd_req_addr, dbg_serial_next) ? 4'h1 : 4'h0;
        end else if (line_err(mem_if.rd_req_addr, epoch_q)) begin
          err_beats_q[id] <= rng_chance(mem_rng, 50) ? 4'hF : 4'(1 << rng_range(mem_rng, 0, 3));
        end else begin
          err_beats_q[id] <= '0;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (busy[i] && wait_q[i] != 0) wait_q[i] <= wait_q[i] - 1;
      end
      can_send[0] = busy[0] && wait_q[0] == 0;
      can_send[1] = busy[1] && wait_q[1] == 0;
      resp_valid_q <= 1'b0;
      if (can_send != 0 && rng_chance(mem_rng, 80)) begin
        if (can_send == 2'b11) id = rng_range(mem_rng, 0, 1);
        else id = can_send[1] ? 1 : 0;
        resp_valid_q <= 1'b1;
        resp_id_q <= id[0];
        resp_err_q <= err_beats_q[id][beat_q[id]];
        beat_q[id] <= beat_q[id] + 1;
        if (single_q[id]) begin
          // A read made before a fence.i (or in its cycle) is not one a later fetch may use
          resp_data_q <= dbg_block(line_q[id], serial_q[id]);
          resp_last_q <= 1'b1;
          busy[id] <= 1'b0;
          if (line_epoch_q[id] == epoch_q && !flush_q) begin
            dbg_serial[line_q[id][11:4]] <= serial_q[id];
            dbg_data[line_q[id][11:4]] <= dbg_block(line_q[id], serial_q[id]);
            dbg_err_q[line_q[id][11:4]] <= err_beats_q[id][0];
          end
        end else begin
          resp_data_q <= mem_block({line_q[id][PADDR_BITS-1:6], 6'b0} +
                                   paddr_t'(2'(line_q[id][5:4] + 2'(beat_q[id]))) * 16,
                                   line_epoch_q[id]);
          resp_last_q <= beat_q[id] == 3;
          if (beat_q[id] == 3) busy[id] <= 1'b0;
          if (id == 0 && !err_beats_q[id][beat_q[id]]) begin
            rf_good[line_q[id][PADDR_BITS-1:6]][2'(line_q[id][5:4]+2'(beat_q[id]))] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch driver and response checker
  // ---------------------------------------------------------------------------
  longint unsigned drv_rng;
  initial drv_rng = SEED ^ 64'h3;
  // Commands of the test sequence: start requesting at cmd_va
  vaddr_t cmd_va;
  int unsigned cmd_count;
  initial cmd_count = 0;
  int unsigned cmd_seen_q;
  drv_state_e drv_state_q;
  logic req_valid_q;
  vaddr_t req_va_q;
  logic if1_valid_q;
  vaddr_t if1_va_q;
  logic if1_kill_q;
  vaddr_t retry_va_q;
  int unsigned wait_start_q;
  int unsigned miss_streak_q;
  logic flush_q;
  bit random_mode;
  bit stream_mode;
  vaddr_t stream_end;
  int unsigned kill_pct;
  int unsigned jump_pct;
  int unsigned fence_permille;
  int unsigned dbg_jump_pct;
  int unsigned dbg_hit_phase3;
  int unsigned dbg_fault_phase3;
  // Event counts
  int unsigned n_hit;
  initial n_hit = 0;
  int unsigned n_miss;
  initial n_miss = 0;
  int unsigned n_fault_pf;
  initial n_fault_pf = 0;
  int unsigned n_fault_io;
  initial n_fault_io = 0;
  int unsigned n_fault_bus;
  initial n_fault_bus = 0;
  int unsigned n_fence;
  initial n_fence = 0;
  int unsigned n_kill;
  initial n_kill = 0;
  int unsigned n_retry_wait;
  initial n_retry_wait = 0;
  int unsigned n_dbg_hit;
  initial n_dbg_hit = 0;
  int unsigned n_dbg_miss;
  initial n_dbg_miss = 0;
  int unsigned n_dbg_fault;
  initial n_dbg_fault = 0;
  // Serial of the debug-page read each block's last answer used
  int unsigned dbg_used[DBG_BLOCKS];
  initial foreach (dbg_used[i]) dbg_used[i] = 0;

  assign icache_if.req_valid = req_valid_q;
  assign icache_if.req_vaddr = req_va_q;
  assign icache_if.req_kill = if1_kill_q;
  assign flush_if.valid = flush_q;
  assign flush_if.fence_i = flush_q;
  assign flush_if.kind = FLUSH_REFETCH;
  assign flush_if.pc = '0;

  function automatic vaddr_t random_va();
    int unsigned page;
    // Most jumps go to a few hot pages so that lines are reused, some to the debug page
    if (rng_chance(drv_rng, dbg_jump_pct)) page = DBG_PAGE;
    else if (rng_chance(drv_rng, 70)) page = rng_range(drv_rng, 0, 7);
    else page = rng_range(drv_rng, 0, NPAGES - 1);
    return VA_BASE + vaddr_t'(page * 4096 + rng_range(drv_rng, 0, 255) * 16);
  endfunction

  function automatic vaddr_t next_va(vaddr_t va);
    vaddr_t seq;
    seq = va + 16;
    if (stream_mode) return seq;
    if (rng_chance(drv_rng, jump_pct) || seq >= VA_BASE + vaddr_t'(NPAGES * 4096)) begin
      return random_va();
    end
    return seq;
  endfunction

  // Check the IF1 answer for if1_va_q against the models
  task automatic check_response();
    logic v, m, x;
    paddr_t pa;
    logic [7:0] blk;
    v = icache_if.resp_valid;
    m = icache_if.resp_miss;
    x = icache_if.resp_exc_valid;
    if (int'(v) + int'(m) + int'(x) != 1) tb_fail($sformatf("cycle %0d: not one outcome", cycle));
    if (tlb_miss_q) begin
      if (!m) tb_fail($sformatf("cycle %0d: TLB miss answered without resp_miss", cycle));
    end else if (tlb_exc_q) begin
      if (!x || icache_if.resp_exc_code != tlb_code_q) begin
        tb_fail($sformatf(
                "cycle %0d: MMU fault %0d not reported for %h", cycle, tlb_code_q, if1_va_q));
      end
      if (tlb_code_q == EXC_INSN_PAGE_FAULT) n_fault_pf++;
      else n_fault_io++;
    end else if (tlb_io_q) begin
      // Debug page: the answer is the block of a read not used before, or its bus error
      pa = tlb_paddr_q;
      blk = pa[11:4];
      if (v || x) begin
        if (dbg_serial[blk] == 0 || dbg_serial[blk] == dbg_used[blk]) begin
          tb_fail($sformatf(
                  "cycle %0d: debug-page block %h answered without a new single read", cycle, pa));
        end
        dbg_used[blk] = dbg_serial[blk];
      end
      if (v) begin
        if (dbg_err_q[blk])
          tb_fail($sformatf("cycle %0d: read error at %h not reported", cycle, pa));
        if (icache_if.resp_data != dbg_block(pa, dbg_serial[blk])) begin
          tb_fail($sformatf(
                  "cycle %0d: debug-page data at %h is %h, expected %h",
                  cycle,
                  pa,
                  icache_if.resp_data,
                  dbg_data[blk]
                  ));
        end
        n_dbg_hit++;
      end else if (x) begin
        if (!dbg_err_q[blk] || icache_if.resp_exc_code != EXC_INSN_ACCESS) begin
          tb_fail($sformatf(
                  "cycle %0d: fault %0d at %h, the read had no error",
                  cycle,
                  icache_if.resp_exc_code,
                  pa
                  ));
        end
        n_dbg_fault++;
      end else begin
        n_dbg_miss++;
      end
    end else begin
      pa = tlb_paddr_q;
      if (v) begin
        // Early restart: an error line answers only blocks its refill sent without error
        if (line_err(
                pa, epoch_q
            ) && !(rf_good.exists(
                pa[PADDR_BITS-1:6]
            ) && rf_good[pa[PADDR_BITS-1:6]][pa[5:4]])) begin
          tb_fail($sformatf("cycle %0d: hit on an error line %h", cycle, pa));
        end
        if (line_err(pa, epoch_q)) n_err_early++;
        if (icache_if.resp_data != mem_block(pa, epoch_q)) begin
          tb_fail($sformatf(
                  "cycle %0d: data of va %h pa %h is %h, expected %h",
                  cycle,
                  if1_va_q,
                  pa,
                  icache_if.resp_data,
                  mem_block(
                      pa, epoch_q
                  )
                  ));
        end
        n_hit++;
      end else if (x) begin
        if (!line_err(pa, epoch_q) || icache_if.resp_exc_code != EXC_INSN_ACCESS) begin
          tb_fail($sformatf(
                  "cycle %0d: unexpected fault %0d at pa %h", cycle, icache_if.resp_exc_code, pa));
        end
        n_fault_bus++;
      end
    end
    if (m) n_miss++;
  endtask

  always @(posedge clk) begin : p_driver
    logic fire;
    logic live;
    logic miss;
    logic redirect;
    if (!rst_n) begin
      drv_state_q <= DRV_STOP;
      req_valid_q <= 1'b0;
      if1_valid_q <= 1'b0;
      if1_kill_q <= 1'b0;
      flush_q <= 1'b0;
      miss_streak_q <= 0;
      epoch_q <= 0;
      cmd_seen_q <= cmd_count;
    end else begin
      fire = req_valid_q && icache_if.req_ready;
      live = if1_valid_q && !if1_kill_q;
      miss = live && icache_if.resp_miss;
      if (live) check_response();
      if (flush_q) epoch_q <= epoch_q + 1;
      flush_q <= 1'b0;
      if1_valid_q <= fire;
      if (fire) if1_va_q <= req_va_q;
      if1_kill_q <= 1'b0;
      if (live && !miss) miss_streak_q <= 0;
      redirect = random_mode && rng_chance(drv_rng, kill_pct);
      unique case (drv_state_q)
        DRV_RUN: begin
          if (miss) begin
            // Back to the missed block after retry; the request behind it is killed
            if (miss_streak_q > 60) tb_fail($sformatf("va %h misses without end", if1_va_q));
            miss_streak_q <= miss_streak_q + 1;
            drv_state_q <= DRV_WAIT_RETRY;
            retry_va_q <= if1_va_q;
            wait_start_q <= cycle;
            req_valid_q <= 1'b0;
            if1_kill_q <= fire;
            n_retry_wait <= n_retry_wait + 1;
          end else if (random_mode && rng_range(drv_rng, 0, 999) < fence_permille) begin
            flush_q <= 1'b1;
            drv_state_q <= DRV_WAIT_INVAL;
            req_valid_q <= 1'b0;
            if1_kill_q <= fire;
            n_fence <= n_fence + 1;
          end else if (stream_mode && fire && req_va_q + 16 >= stream_end) begin
            req_valid_q <= 1'b0;
            drv_state_q <= DRV_STOP;
          end else if (fire || !req_valid_q) begin
            if (redirect && fire) begin
              if1_kill_q <= 1'b1;
              n_kill <= n_kill + 1;
              req_va_q <= random_va();
            end else if (fire) begin
              req_va_q <= next_va(req_va_q);
            end
            req_valid_q <= stream_mode || rng_chance(drv_rng, 85);
          end
        end
        DRV_WAIT_RETRY: begin
          if (icache_if.retry) begin
            drv_state_q <= DRV_RUN;
            req_valid_q <= 1'b1;
            req_va_q <= retry_va_q;
          end else if (redirect) begin
            drv_state_q <= DRV_RUN;
            req_valid_q <= 1'b1;
            req_va_q <= random_va();
            miss_streak_q <= 0;
          end else if (cycle - wait_start_q > RETRY_TIMEOUT) begin
            tb_fail($sformatf(
                    "no retry within %0d cycles of the miss of %h", RETRY_TIMEOUT, retry_va_q));
          end
        end
        DRV_WAIT_INVAL: begin
          if (flush_if.icache_inval_done) begin
            drv_state_q <= DRV_RUN;
            req_valid_q <= 1'b1;
            req_va_q <= random_va();
            miss_streak_q <= 0;
          end else if (!flush_q) begin
            tb_fail("icache_inval_done not in the cycle after fence.i");
          end
        end
        DRV_STOP: begin
          // The last block of a stream may still miss
          if (miss) begin
            drv_state_q <= DRV_WAIT_RETRY;
            retry_va_q <= if1_va_q;
            wait_start_q <= cycle;
          end
        end
        default: ;
      endcase
      // A command of the test sequence restarts the requests
      if (cmd_count != cmd_seen_q) begin
        cmd_seen_q <= cmd_count;
        drv_state_q <= DRV_RUN;
        req_valid_q <= 1'b1;
        req_va_q <= cmd_va;
        miss_streak_q <= 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic reset_dut(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.1ns rst_n = 1'b1;
  endtask

  task automatic start_requests(vaddr_t va);
    @(posedge clk);
    #0.1ns;
    cmd_va = va;
    cmd_count++;
    @(posedge clk);
    #0.1ns;
  endtask

  task automatic run_stream(vaddr_t start, int unsigned bytes);
    stream_end = start + vaddr_t'(bytes);
    start_requests(start);
    while (drv_state_q != DRV_STOP) @(posedge clk);
    repeat (300) @(posedge clk);
  endtask

  initial begin : p_main
    int unsigned refills_first;
    int unsigned prefetches_first;
    int unsigned misses_first;
    vaddr_t start;
    csr_if.mwhctl = '1;
    csr_if.priv = PRIV_M;
    csr_if.ld_st_priv = PRIV_M;
    csr_if.sum = 1'b0;
    csr_if.mxr = 1'b0;
    csr_if.satp = '0;

    // Phase 1: a cold sequential stream served by the prefetcher, then all hits
    random_mode = 1'b0;
    stream_mode = 1'b1;
    all_resident = 1'b1;
    evict_permille = 0;
    err_permille = 0;
    fault_pct = 0;
    io_pct = 0;
    io_fault_pct = 0;
    dbg_err_permille = 0;
    dbg_jump_pct = 0;
    synonyms = 1'b0;
    ready_pct = 100;
    lat_min = 20;
    lat_max = 40;
    reset_dut(5);
    start = VA_BASE + 64'h1000;
    run_stream(start, STREAM_LINES * 64);
    refills_first = refill_reqs;
    prefetches_first = prefetch_reqs;
    $display("stream: %0d lines, %0d refills, %0d prefetches, %0d misses, %0d hits", STREAM_LINES,
             refills_first, prefetches_first, n_miss, n_hit);
    if (refills_first > STREAM_LINES / 2) begin
      tb_fail($sformatf(
              "stream: %0d refills for %0d lines, the prefetcher served too few",
              refills_first,
              STREAM_LINES
              ));
    end
    if (prefetches_first < STREAM_LINES / 2) begin
      tb_fail($sformatf("stream: only %0d prefetches", prefetches_first));
    end
    misses_first = n_miss;
    run_stream(start, STREAM_LINES * 64);
    if (refill_reqs != refills_first || n_miss != misses_first) begin
      tb_fail($sformatf(
              "stream again: %0d refills and %0d misses, expected none",
              refill_reqs - refills_first,
              n_miss - misses_first
              ));
    end

    // Phase 2: the debug page, uncached: one single read and one miss per block every time
    for (int pass = 0; pass < 3; pass++) begin
      int unsigned singles_before;
      int unsigned lines_before;
      int unsigned hits_before;
      int unsigned misses_before;
      int unsigned faults_before;
      dbg_err_permille = (pass == 2) ? 1000 : 0;
      singles_before = single_reqs;
      lines_before = refill_reqs + prefetch_reqs;
      hits_before = n_dbg_hit;
      misses_before = n_dbg_miss;
      faults_before = n_dbg_fault;
      run_stream(DBG_RUN_VA, DBG_RUN_BYTES);
      $display(
          "debug page pass %0d: %0d single reads, %0d line reads, %0d hits, %0d misses, %0d faults",
          pass, single_reqs - singles_before, refill_reqs + prefetch_reqs - lines_before,
          n_dbg_hit - hits_before, n_dbg_miss - misses_before, n_dbg_fault - faults_before);
      if (single_reqs - singles_before != DBG_RUN_BYTES / 16 ||
          refill_reqs + prefetch_reqs != lines_before ||
          n_dbg_miss - misses_before != DBG_RUN_BYTES / 16 ||
          n_dbg_hit - hits_before != ((pass == 2) ? 0 : DBG_RUN_BYTES / 16) ||
          n_dbg_fault - faults_before != ((pass == 2) ? DBG_RUN_BYTES / 16 : 0)) begin
        tb_fail($sformatf(
                "debug page pass %0d: expected %0d single reads and misses, no line read",
                pass,
                DBG_RUN_BYTES / 16
                ));
      end
    end

    // Phase 3: random traffic with every feature
    stream_mode = 1'b0;
    random_mode = 1'b1;
    all_resident = 1'b0;
    evict_permille = 5;
    err_permille = 20;
    fault_pct = 4;
    io_pct = 4;
    io_fault_pct = 3;
    dbg_err_permille = 100;
    dbg_jump_pct = 10;
    dbg_hit_phase3 = n_dbg_hit;
    dbg_fault_phase3 = n_dbg_fault;
    synonyms = 1'b1;
    ready_pct = 70;
    lat_min = 1;
    lat_max = 60;
    kill_pct = 3;
    jump_pct = 8;
    fence_permille = 1;
    start_requests(VA_BASE + 64'h3000);
    repeat (RESET_AT) begin
      @(posedge clk);
      csr_if.mwhctl.prefetch_en = (cycle % 20000) < 15000;
    end
    // Reset in the middle of traffic; the memory and MMU models restart with it
    reset_dut(4);
    start_requests(VA_BASE + 64'h5000);
    repeat (RANDOM_CYCLES - RESET_AT) @(posedge clk);

    $display("hits %0d misses %0d retry waits %0d faults: page %0d io %0d bus %0d", n_hit, n_miss,
             n_retry_wait, n_fault_pf, n_fault_io, n_fault_bus);
    $display("debug page: hits %0d misses %0d faults %0d single reads %0d", n_dbg_hit, n_dbg_miss,
             n_dbg_fault, single_reqs);
    $display("hits on error lines from the refill buffer before the failing beat %0d", n_err_early);
    $display("fence.i %0d kills %0d refills %0d prefetches %0d", n_fence, n_kill, refill_reqs,
             prefetch_reqs);
    if (n_hit < 4000 || n_miss < 500 || n_fault_pf == 0 || n_fault_io == 0 ||
        n_fault_bus == 0 || n_fence < 3 || n_kill < 100 || n_dbg_hit - dbg_hit_phase3 < 100 ||
        n_dbg_fault - dbg_fault_phase3 < 5) begin
      tb_fail("random phase did not reach every event class");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
