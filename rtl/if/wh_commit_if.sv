// wh_commit_if: retirement (CM) from the ROB to rename, the LSU, the FTQ and the scheduler.
//
// slot[i].valid for slots 0..n-1 of the instructions retiring this cycle, in program
// order. Rename returns each stale_pdst to the free list and writes rd -> pdst into the
// committed map; the LSU frees committed loads and marks committed stores for draining;
// the FTQ frees the entries older than ftq_release_idx when ftq_release is set. head is
// the oldest ROB entry (head_valid when the ROB is not empty): the scheduler uses it for
// head-only operations and the deadlock breaker, the LSU for I/O and AMO accesses.
// The LSU reports sq_empty (no store, committed or not, left to drain) for FENCE.
interface wh_commit_if #(
  parameter int unsigned WIDTH = 4
);
  import wh_core_pkg::*;

  commit_slot_t [WIDTH-1:0] slot;
  logic ftq_release;
  ftq_idx_t ftq_release_idx;
  rob_ptr_t head;
  logic head_valid;
  logic sq_empty;

  modport rob(output slot, ftq_release, ftq_release_idx, head, head_valid, input sq_empty);
  modport lsu(input slot, head, head_valid, output sq_empty);
  modport sink(input slot, ftq_release, ftq_release_idx, head, head_valid);
endinterface
