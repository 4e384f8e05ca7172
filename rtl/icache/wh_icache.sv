// wh_icache: L1 instruction cache, virtually indexed and physically tagged.
//
// Function: IF0 reads the tags and one fetch block of every way and asks the ITLB; IF1
//   compares the physical tag and answers with the block (resp_valid), a miss (resp_miss,
//   refill or prefetch claim started by wh_icache_miss, retry pulsed later) or a fault
//   (resp_exc_*: translation fault, or the error line of a refill that got a bus error).
//   A fetch the ITLB marks I/O (the debug module's page) is not looked up: it misses, one
//   single-beat read fetches the block, and the re-request gets it or its bus error.
//   Lines are installed whole in one cycle; a next-line prefetch has its own buffer and
//   bus id. fence.i invalidates every line.
// Latency: response in the cycle after the request; a miss is followed by retry (one-cycle
//   registered pulse) after the line is installed, the uncached block has arrived or the
//   page walk is done.
// Handshakes: req_valid/req_ready (req_ready low in a line write or invalidation cycle,
//   independent of req_valid); req_kill in IF1 drops the response's side effects; bus
//   reads through wh_mem_if (id 0 refill or uncached beat, 1 prefetch); icache_inval_done
//   pulses in the cycle after the fence.i flush.
module wh_icache #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic                 clk,
  input logic                 rst_n,
  // Fetch unit (IF0 request, IF1 response)
  wh_icache_if.icache         fetch_i,
  // Instruction TLB lookup through the MMU
  wh_tlb_if.requester         tlb_o,
  // Line reads from the bus interface unit
  wh_mem_if.requester         mem_o,
  // fence.i invalidation
  wh_flush_if.icache          flush_i,
  // Prefetch enable (mwhctl)
  wh_csr_status_if.sink       csr_i
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_icache_pkg::*;

  localparam int unsigned WAYS = CFG.icache_ways;
  localparam int unsigned SETS = CFG.icache_bytes / (CFG.icache_ways * LINE_BYTES);
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned TAG_LSB = tag_lsb(SET_BITS);
  localparam int unsigned TAG_BITS = PADDR_BITS - TAG_LSB;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_icache: configuration record fails cfg_check");
  end
  if (WAYS != 2 && WAYS != 4) begin : g_check_ways
    $fatal(1, "wh_icache: icache_ways must be 2 or 4");
  end
  if (SETS < 2 || CFG.icache_bytes / CFG.icache_ways > 8192) begin : g_check_sets
    $fatal(1, "wh_icache: a way must hold 2 to 128 lines");
  end

  // IF0
  logic inval_now;
  logic fetch_go;
  logic probe_issue;
  logic tag_rd_en;
  logic [SET_BITS-1:0] req_set;
  logic [SET_BITS-1:0] tag_rd_set;
  // IF1
  logic if1_valid_q;
  logic if1_probe_q;
  logic [SET_BITS-1:0] if1_set_q;
  logic [TAG_BITS-1:0] way_tag[WAYS];
  fetch_block_t way_data[WAYS];
  logic [WAYS-1:0] valid_row;
  logic [TAG_BITS-1:0] cmp_tag;
  logic [WAYS-1:0] hit_onehot;
  logic [WAY_BITS-1:0] hit_way;
  logic hit;
  line_addr_t if1_line;
  logic tlb_miss;
  logic tlb_exc;
  logic io_fetch;
  logic cached_hit;
  logic ub_hit;
  logic err_hit;
  logic err_taken;
  logic killed;
  logic dm_valid;
  logic touch_en;
  logic tlb_wait_q;
  logic retry_q;
  logic inval_done_q;
  logic perf_miss_q;
  logic perf_prefetch_q;
  // Miss unit
  logic probe_req;
  logic [SET_BITS-1:0] probe_set;
  logic [TAG_BITS-1:0] probe_tag;
  logic probe_present;
  logic install_req;
  logic [SET_BITS-1:0] install_set;
  logic [TAG_BITS-1:0] install_tag;
  logic [WAY_BITS-1:0] install_way;
  line_data_t install_line;
  logic err_valid;
  line_addr_t err_line;
  logic ub_valid;
  line_addr_t ub_line;
  logic [BANK_BITS-1:0] ub_blk;
  logic ub_err;
  fetch_block_t ub_data;
  logic ub_clear;
  logic rb_valid;
  line_addr_t rb_line;
  logic [BANKS-1:0] rb_blocks;
  fetch_block_t rb_data;
  logic [BANK_BITS-1:0] if1_blk;
  logic rb_hit;
  logic retry_event;
  logic perf_miss;
  logic perf_prefetch;

  // ---------------------------------------------------------------------------
  // IF0: fetch request, or the prefetch probe in a cycle without one
  // ---------------------------------------------------------------------------
  assign inval_now = flush_i.valid && flush_i.fence_i;
  assign fetch_i.req_ready = !install_req && !inval_now;
  assign fetch_go = fetch_i.req_valid && fetch_i.req_ready;
  assign probe_issue = probe_req && !fetch_go && !install_req && !inval_now;
  assign req_set = fetch_i.req_vaddr[LINE_OFFSET_BITS+:SET_BITS];
  assign tag_rd_en = fetch_go || probe_issue;
  assign tag_rd_set = fetch_go ? req_set : probe_set;

  assign tlb_o.req_valid = fetch_go;
  assign tlb_o.req_vaddr = fetch_i.req_vaddr;
  assign tlb_o.req_access = TLB_FETCH;
  assign tlb_o.req_nonspec = 1'b0;
  assign tlb_o.req_kill = if1_valid_q && fetch_i.req_kill;

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  wh_icache_tags #(
      .WAYS    (WAYS),
      .SETS    (SETS),
      .TAG_BITS(TAG_BITS)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      (tag_rd_en),
      .rd_set     (tag_rd_set),
      .rd_tag     (way_tag),
      .valid_set  (if1_set_q),
      .valid_row  (valid_row),
      .touch_en   (touch_en),
      .touch_set  (if1_set_q),
      .touch_way  (hit_way),
      .install_en (install_req),
      .install_set(install_set),
      .install_tag(install_tag),
      .install_way(install_way),
      .inval_all  (inval_now)
  );

  wh_icache_data #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_data (
      .clk     (clk),
      .rd_en   (fetch_go),
      .rd_set  (req_set),
      .rd_blk  (fetch_i.req_vaddr[BLOCK_OFFSET_BITS+:BANK_BITS]),
      .way_data(way_data),
      .wr_en   (install_req),
      .wr_set  (install_set),
      .wr_way  (install_way),
      .wr_line (install_line)
  );

  // ---------------------------------------------------------------------------
  // IF1: tag compare and way select
  // ---------------------------------------------------------------------------
  assign cmp_tag = if1_probe_q ? probe_tag : tlb_o.resp_paddr[PADDR_BITS-1:TAG_LSB];
  for (genvar w = 0; w < WAYS; w++) begin : g_hit
    assign hit_onehot[w] = valid_row[w] && (way_tag[w] == cmp_tag);
  end
  assign hit = |hit_onehot;

  always_comb begin : p_hit_way
    hit_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      hit_way |= hit_onehot[w] ? WAY_BITS'(w) : '0;
    end
  end

  // An I/O address is never installed, so no way hits for it and the uncached block is
  // the only source then; its compare runs beside the tag compare
  assign ub_hit = ub_valid && ub_line == if1_line &&
      ub_blk == tlb_o.resp_paddr[BLOCK_OFFSET_BITS+:BANK_BITS];

  // A block of the refill under way that has arrived (early restart); the array cannot
  // hold that line yet, so this is one more input of the response multiplexer
  assign if1_blk = tlb_o.resp_paddr[BLOCK_OFFSET_BITS+:BANK_BITS];
  assign rb_hit = rb_valid && rb_line == if1_line && rb_blocks[if1_blk];

  always_comb begin : p_resp_data
    fetch_i.resp_data = (tlb_o.resp_io && ub_hit) ? ub_data : '0;
    fetch_i.resp_data |= (!tlb_o.resp_io && !hit && rb_hit) ? rb_data : '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      fetch_i.resp_data |= hit_onehot[w] ? way_data[w] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // IF1: outcome of a fetch request
  // ---------------------------------------------------------------------------
  assign killed = fetch_i.req_kill;
  assign if1_line = tlb_o.resp_paddr[PADDR_BITS-1:LINE_OFFSET_BITS];
  assign tlb_miss = tlb_o.resp_miss;
  assign tlb_exc = !tlb_miss && tlb_o.resp_exc_valid;
  // An uncached fetch (I/O region: only the debug module's page passes the MMU) bypasses
  // the ways and the error line: the uncached block answers it, else it misses
  assign io_fetch = !tlb_miss && !tlb_exc && tlb_o.resp_io;
  assign cached_hit = !tlb_miss && !tlb_exc && !tlb_o.resp_io && (hit || rb_hit);
  assign err_hit = !hit && !rb_hit && err_valid && (err_line == if1_line);

  assign fetch_i.resp_valid = if1_valid_q && (cached_hit || (io_fetch && ub_hit && !ub_err));
  assign fetch_i.resp_exc_valid = if1_valid_q && (tlb_exc || (io_fetch && ub_hit && ub_err) ||
                                                  (!tlb_miss && !tlb_o.resp_io && err_hit));
  assign fetch_i.resp_exc_code = tlb_exc ? tlb_o.resp_exc_code : EXC_INSN_ACCESS;
  assign fetch_i.resp_miss = if1_valid_q && (tlb_miss || (io_fetch && !ub_hit) ||
                                             (!tlb_exc && !tlb_o.resp_io && !hit && !rb_hit &&
                                              !err_hit));

  // The error line answers one unkilled fetch (the demand that waited on the failed read)
  assign err_taken = if1_valid_q && !killed && !tlb_miss && !tlb_exc && !tlb_o.resp_io &&
      err_hit;

  assign dm_valid = if1_valid_q && !killed && !tlb_miss && !tlb_exc &&
      (tlb_o.resp_io ? !ub_hit : (!hit && !rb_hit && !err_hit));
  assign touch_en = if1_valid_q && !killed && cached_hit && hit;
  // Every fetch that reaches IF1 unkilled ends the uncached block's life
  assign ub_clear = if1_valid_q && !killed;
  assign probe_present = if1_probe_q && hit;

  // ---------------------------------------------------------------------------
  // Miss handling
  // ---------------------------------------------------------------------------
  wh_icache_miss #(
      .SETS    (SETS),
      .TAG_BITS(TAG_BITS)
  ) u_miss (
      .clk          (clk),
      .rst_n        (rst_n),
      .dm_valid     (dm_valid),
      .dm_line      (if1_line),
      .dm_set       (if1_set_q),
      .dm_io        (tlb_o.resp_io),
      .dm_blk       (tlb_o.resp_paddr[BLOCK_OFFSET_BITS+:BANK_BITS]),
      .probe_req    (probe_req),
      .probe_set    (probe_set),
      .probe_tag    (probe_tag),
      .probe_issue  (probe_issue),
      .probe_present(probe_present),
      .install_req  (install_req),
      .install_set  (install_set),
      .install_tag  (install_tag),
      .install_line (install_line),
      .err_valid    (err_valid),
      .err_line     (err_line),
      .err_taken    (err_taken),
      .ub_valid     (ub_valid),
      .ub_line      (ub_line),
      .ub_blk       (ub_blk),
      .ub_err       (ub_err),
      .ub_data      (ub_data),
      .ub_clear     (ub_clear),
      .rb_valid     (rb_valid),
      .rb_line      (rb_line),
      .rb_blocks    (rb_blocks),
      .rb_sel       (if1_blk),
      .rb_data      (rb_data),
      .retry_event  (retry_event),
      .perf_miss    (perf_miss),
      .perf_prefetch(perf_prefetch),
      .prefetch_en  (csr_i.mwhctl.prefetch_en),
      .inval        (inval_now),
      .fetch_priv   (csr_i.priv != PRIV_U),
      .mem_o        (mem_o)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign fetch_i.retry = retry_q;
  assign fetch_i.perf_miss = perf_miss_q;
  assign fetch_i.perf_prefetch = perf_prefetch_q;
  assign flush_i.icache_inval_done = inval_done_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      if1_valid_q <= 1'b0;
      if1_probe_q <= 1'b0;
      tlb_wait_q <= 1'b0;
      retry_q <= 1'b0;
      inval_done_q <= 1'b0;
      perf_miss_q <= 1'b0;
      perf_prefetch_q <= 1'b0;
    end else begin
      if1_valid_q <= fetch_go;
      if1_probe_q <= probe_issue;
      // A TLB miss waits for the MMU's next walk_done (one of the same cycle counts)
      if (tlb_o.walk_done) begin
        tlb_wait_q <= 1'b0;
      end else if (if1_valid_q && !killed && tlb_miss) begin
        tlb_wait_q <= 1'b1;
      end
      retry_q <= retry_event ||
          (tlb_o.walk_done && (tlb_wait_q || (if1_valid_q && !killed && tlb_miss)));
      inval_done_q <= inval_now;
      perf_miss_q <= perf_miss;
      perf_prefetch_q <= perf_prefetch;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_rd_en) begin
      if1_set_q <= tag_rd_set;
    end
  end

endmodule
