// wh_pmu_topdown: top-down accounting of the dispatch slots (registers chapter, "Top-down
// slots").
//
// Function: from the ROB and rename event records of one cycle (registered by the monitor),
//   splits that cycle's W dispatch slots: the instructions dispatch wrote are accounted
//   when they leave the ROB (retired: retiring; removed by a kill or flush: bad
//   speculation); the empty slots go to exactly one class: bad speculation in a recovery
//   cycle, else back-end bound when a back-end resource (ROB, IQ, LQ, SQ, an integer or FP
//   physical register, a checkpoint) stopped dispatch (memory bound when the ROB head is a
//   load, store or AMO not yet completed, or the LQ or SQ was short; otherwise core
//   bound), else front-end bound. Over an interval that begins and ends with an empty ROB
//   the five classes add up to slots (W a cycle).
// Latency: combinational.
// Handshakes: none.
module wh_pmu_topdown
  import wh_core_pkg::*;
  import wh_pmu_pkg::*;
#(
  parameter int unsigned W = 4
) (
  input  perf_rob_t    rob,
  input  perf_rename_t rename,
  output topdown_t     td
);

  if (W < 1 || W > 4) begin : g_check_width
    $fatal(1, "wh_pmu_topdown: W must be 1 to 4 (3-bit dispatch count)");
  end

  // The other fields of the records feed other events
  (* unused *) logic unused_fields;
  assign unused_fields = ^{rob.pairs_committed, rob.exception, rob.interrupt, rob.flush,
                           rob.order_violation_flush, rob.loads_committed,
                           rob.stores_committed, rob.fp_committed, rename.pairs_formed,
                           rename.pointers_rejected, rename.fp_pairs_formed};

  event_count_t empty;
  logic backend;
  logic memory;

  assign empty = event_count_t'(W) - event_count_t'(rob.dispatched);
  assign backend = rename.dispatch_stall_rob || rename.dispatch_stall_iq ||
      rename.dispatch_stall_lq || rename.dispatch_stall_sq || rename.dispatch_stall_preg ||
      rename.dispatch_stall_fp_preg || rename.dispatch_stall_checkpoint;
  assign memory = rob.head_mem_wait || rename.dispatch_stall_lq || rename.dispatch_stall_sq;

  always_comb begin
    td = '0;
    td.slots = event_count_t'(W);
    td.retiring = event_count_t'(rob.insn_committed);
    td.bad_spec = event_count_t'(rob.removed) + (rob.recovery ? empty : '0);
    if (!rob.recovery) begin
      if (!backend) begin
        td.frontend = empty;
      end else if (memory) begin
        td.backend_mem = empty;
      end else begin
        td.backend_core = empty;
      end
    end
  end

endmodule
