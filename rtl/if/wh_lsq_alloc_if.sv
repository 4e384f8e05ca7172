// wh_lsq_alloc_if: dispatch (DS) allocates load- and store-queue entries.
//
// The LSU publishes the next free load- and store-queue indices and the free counts;
// rename assigns lq_idx / sq_idx in order in RN2 and dispatch writes them in DS when the
// counts cover the group. Slots that are neither loads nor stores are not valid here.
interface wh_lsq_alloc_if #(
  parameter int unsigned WIDTH = 4
);
  import wh_core_pkg::*;

  logic [WIDTH-1:0] valid;
  lsq_alloc_t [WIDTH-1:0] entry;
  lq_idx_t lq_tail;
  sq_idx_t sq_tail;
  logic [LQ_IDX_BITS:0] lq_free_count;
  logic [SQ_IDX_BITS:0] sq_free_count;

  modport dispatch(output valid, entry, input lq_tail, sq_tail, lq_free_count, sq_free_count);
  modport lsu(input valid, entry, output lq_tail, sq_tail, lq_free_count, sq_free_count);
endinterface
