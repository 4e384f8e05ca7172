// wh_tb_probe_walk_ad: bench probe of the page walkers' A/D update (bound into wh_core in
// the top-level bench; nothing of it is in the RTL). It counts c04_flush_in_ad_update (test
// plan, C-04): an ordering-violation flush (flush.valid in the cycle of the ROB's
// order_violation_flush record) while a walker's A/D update is in flight, from the cycle
// the D-cache takes the walker's read of the PTE that leads to the update (its last PTE
// read before its compare-and-set request, req_cas) to the response of the update's
// exclusive write (or the walker's compare-and-set response when no write was made), each
// flush counted once. Phase points count the same flushes by where the update was:
// - c04_flush_in_ad_leaf_read: from the leaf PTE read to the compare-and-set request taken;
// - c04_flush_in_ad_line: compare-and-set taken, exclusive read not yet issued (the D-cache
//   gives the line up: flush, write-back, wait for its write response);
// - c04_flush_in_ad_excl_read: exclusive read issued, the update's write not yet;
// - c04_flush_in_ad_excl_write: the write issued, up to its write response.
// A flush in a walker's PTE read is known to be in an update only when that walker's
// next request is a compare-and-set, so those flushes are counted then. The D-cache
// serves one compare-and-set at a time, in the order taken; a response out of that order
// is reported as an error. +walk_ad_log=1 prints each observed event with its core cycle.
module wh_tb_probe_walk_ad #(
  parameter int unsigned WALKERS = 2,
  parameter int unsigned ID_BITS = 4
) (
  input logic               clk,
  input logic               rst_n,
  // Page-walker port into the D-cache (wh_ptw_if)
  input logic               ptw_req_valid,
  input logic               ptw_req_ready,
  input logic               ptw_req_cas,
  input logic               ptw_req_walker,
  input logic               ptw_resp_valid,
  input logic               ptw_resp_walker,
  // Flush at commit and the ROB's record of an ordering-violation flush (same cycle)
  input logic               flush_valid,
  input logic               order_violation_flush,
  // The D-cache's bus requests (wh_mem_if): the exclusive read and the update's write
  input logic               rd_req_valid,
  input logic               rd_req_ready,
  input logic               rd_req_excl,
  input logic               wr_req_valid,
  input logic               wr_req_ready,
  input logic               wr_req_line,
  input logic [ID_BITS-1:0] wr_req_id,
  input logic               wr_resp_valid,
  input logic [ID_BITS-1:0] wr_resp_id
);
  // Phases of the update at the head of the D-cache's compare-and-set queue
  typedef enum int {
    PH_LEAF_READ,
    PH_LINE,
    PH_EXCL_READ,
    PH_EXCL_WRITE,
    PH_DONE
  } phase_e;
  localparam int NUM_PHASES = 4;
  localparam string POINT = "c04_flush_in_ad_update";
  localparam string PHASE_POINT[NUM_PHASES] = '{
      "c04_flush_in_ad_leaf_read",
      "c04_flush_in_ad_line",
      "c04_flush_in_ad_excl_read",
      "c04_flush_in_ad_excl_write"
  };

  // Per walker: a PTE read taken and not followed by another request; the ordering-violation
  // flushes (by number) seen since that read; a compare-and-set outstanding
  bit              read_open[WALKERS];
  int unsigned     read_flushes[WALKERS][$];
  bit              cas_out[WALKERS];
  // Compare-and-sets taken, oldest first (the D-cache serves one at a time, in order); the
  // phase of the oldest and the id of its write
  int unsigned     cas_queue[$];
  phase_e          head_phase;
  logic [ID_BITS-1:0] write_id;
  // Ordering-violation flushes seen (numbered from 1); those counted, and by phase
  int unsigned     flush_count;
  bit              counted[int unsigned];
  bit [NUM_PHASES-1:0] phase_counted[int unsigned];
  // +walk_ad_log=1: one line per observed event, with the core cycle
  bit              log_on;
  longint unsigned cycle;

  initial begin
    wh_tb_cover_pkg::declare(POINT);
    for (int p = 0; p < NUM_PHASES; p++) wh_tb_cover_pkg::declare(PHASE_POINT[p]);
    log_on = $test$plusargs("walk_ad_log");
  end

  function automatic void note(string what);
    if (log_on) $display("tb: walk_ad: %0d %s", cycle, what);
  endfunction

  function automatic void count(int unsigned id, phase_e phase);
    if (!counted.exists(id)) begin
      counted[id] = 1'b1;
      phase_counted[id] = '0;
      wh_tb_cover_pkg::hit(POINT);
    end
    if (!phase_counted[id][phase]) begin
      phase_counted[id][phase] = 1'b1;
      wh_tb_cover_pkg::hit(PHASE_POINT[phase]);
    end
  endfunction

  function automatic void clear();
    for (int unsigned k = 0; k < WALKERS; k++) begin
      read_open[k] = 1'b0;
      read_flushes[k].delete();
      cas_out[k] = 1'b0;
    end
    cas_queue.delete();
    head_phase = PH_DONE;
  endfunction

  // The flush of this cycle, against the state before this cycle's handshakes
  function automatic void flush_seen();
    flush_count++;
    note($sformatf(
         "ordering-violation flush %0d, phase %s, queue %0d",
         flush_count,
         head_phase.name(),
         cas_queue.size()
         ));
    for (int unsigned k = 0; k < WALKERS; k++) begin
      if (read_open[k]) read_flushes[k].push_back(flush_count);
    end
    if (cas_queue.size() > 0 && head_phase != PH_DONE) count(flush_count, head_phase);
    for (int i = 1; i < cas_queue.size(); i++) count(flush_count, PH_LINE);
  endfunction

  // The head's exclusive read and write on the bus (the write is single-beat; the
  // D-cache's other writes in that time are line write-backs)
  function automatic void bus_seen();
    if (cas_queue.size() == 0) return;
    if (head_phase == PH_LINE && rd_req_valid && rd_req_ready && rd_req_excl) begin
      head_phase = PH_EXCL_READ;
      note("exclusive read");
    end else if (head_phase == PH_EXCL_READ && wr_req_valid && wr_req_ready && !wr_req_line) begin
      head_phase = PH_EXCL_WRITE;
      write_id   = wr_req_id;
      note("exclusive write");
    end else if (head_phase == PH_EXCL_WRITE && wr_resp_valid && wr_resp_id == write_id) begin
      head_phase = PH_DONE;
      note("exclusive write response");
    end
  endfunction

  // A walker's response: a compare-and-set response ends its update
  function automatic void response_seen(int unsigned w);
    note($sformatf("walker %0d response%s", w, cas_out[w] ? " (compare-and-set)" : ""));
    if (!cas_out[w]) return;
    cas_out[w] = 1'b0;
    if (cas_queue.size() > 0 && cas_queue[0] == w) begin
      void'(cas_queue.pop_front());
      head_phase = cas_queue.size() > 0 ? PH_LINE : PH_DONE;
    end else begin
      $error("wh_tb_probe_walk_ad: compare-and-set response of walker %0d out of order", w);
    end
  endfunction

  // A walker's request taken: a compare-and-set claims the flushes of the read before it
  function automatic void request_seen(int unsigned w, bit cas);
    note($sformatf(
         "walker %0d %s, %0d flushes since its read",
         w,
         cas ? "compare-and-set" : "read",
         read_flushes[w].size()
         ));
    if (cas) begin
      for (int i = 0; i < read_flushes[w].size(); i++) count(read_flushes[w][i], PH_LEAF_READ);
      read_open[w] = 1'b0;
      cas_out[w]   = 1'b1;
      if (cas_queue.size() == 0) head_phase = PH_LINE;
      cas_queue.push_back(w);
    end else begin
      read_open[w] = 1'b1;
    end
    read_flushes[w].delete();
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      clear();
    end else begin
      if (flush_valid && order_violation_flush) flush_seen();
      bus_seen();
      if (ptw_resp_valid) response_seen(32'(ptw_resp_walker));
      if (ptw_req_valid && ptw_req_ready) request_seen(32'(ptw_req_walker), ptw_req_cas);
    end
  end
endmodule

bind wh_core wh_tb_probe_walk_ad #(
    .WALKERS(CFG.page_walkers),
    .ID_BITS(4)
) u_tb_probe_walk_ad (
    .clk                  (core_clk),
    .rst_n                (core_rst_sync_n),
    .ptw_req_valid        (ptw.req_valid),
    .ptw_req_ready        (ptw.req_ready),
    .ptw_req_cas          (ptw.req_cas),
    .ptw_req_walker       (ptw.req_walker),
    .ptw_resp_valid       (ptw.resp_valid),
    .ptw_resp_walker      (ptw.resp_walker),
    .flush_valid          (flush.valid),
    .order_violation_flush(perf.rob.order_violation_flush),
    .rd_req_valid         (dcache_mem.rd_req_valid),
    .rd_req_ready         (dcache_mem.rd_req_ready),
    .rd_req_excl          (dcache_mem.rd_req_excl),
    .wr_req_valid         (dcache_mem.wr_req_valid),
    .wr_req_ready         (dcache_mem.wr_req_ready),
    .wr_req_line          (dcache_mem.wr_req_line),
    .wr_req_id            (dcache_mem.wr_req_id),
    .wr_resp_valid        (dcache_mem.wr_resp_valid),
    .wr_resp_id           (dcache_mem.wr_resp_id)
);
