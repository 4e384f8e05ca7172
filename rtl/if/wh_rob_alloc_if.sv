// wh_rob_alloc_if: dispatch (DS) writes up to WIDTH entries into the ROB tail.
//
// The ROB publishes its tail pointer and free-entry count every cycle; rename assigns
// rob indices tail, tail+1, ... to the valid slots in RN2 and dispatch writes them in DS
// when free_count covers the group (dispatch never writes more than free_count, except
// for a group that completes a pending pair: while the ROB is not running, when an event
// is taken and the flush follows, free_count is 0 and the ROB drops what is written).
// Slots are in program order and packed from slot 0. After a branch kill or a flush the tail
// published in the next cycle already reflects the recovery.
interface wh_rob_alloc_if #(
  parameter int unsigned WIDTH = 4
);
  import wh_core_pkg::*;

  logic [WIDTH-1:0] valid;
  rob_entry_t [WIDTH-1:0] entry;
  rob_ptr_t tail;
  logic [ROB_IDX_BITS:0] free_count;

  modport dispatch(output valid, entry, input tail, free_count);
  modport rob(input valid, entry, output tail, free_count);
endinterface
