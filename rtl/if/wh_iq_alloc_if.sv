// wh_iq_alloc_if: dispatch (DS) writes issue-queue entries; a pair is one entry.
//
// free_count is the number of free entries, published every cycle; dispatch writes at
// most that many valid slots (packed from slot 0, program order = age order). A slot
// whose entry has `pending` set is the head of a pair whose tail is in the next rename
// group; the IQ holds at most one pending entry. In the next cycle dispatch either
// completes it (pend_tail_valid with the tail) or releases it (pend_release: the head
// proceeds as a single instruction). A pending entry is not selected until one of the two
// happened. A branch kill or flush that kills the pending head also cancels it.
interface wh_iq_alloc_if #(
  parameter int unsigned WIDTH = 4
);
  import wh_core_pkg::*;

  logic [WIDTH-1:0] valid;
  iq_entry_t [WIDTH-1:0] entry;
  logic pend_tail_valid;
  iq_tail_t pend_tail;
  logic pend_release;
  logic [IQ_IDX_BITS:0] free_count;

  modport dispatch(output valid, entry, pend_tail_valid, pend_tail, pend_release, input free_count);
  modport iq(input valid, entry, pend_tail_valid, pend_tail, pend_release, output free_count);
endinterface
