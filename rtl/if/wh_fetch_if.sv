// wh_fetch_if: instruction buffer (IF2) to decode (ID), WIDTH instructions a cycle.
//
// Slots are in program order: slot i is valid only if slot i-1 is. Decode takes the
// valid slots when ready is high (all or nothing: ready does not depend on valid). On a
// flush or redirect (seen by both sides from wh_flush_if / wh_branch_if) the buffer
// drops its content in the same cycle and decode discards what it holds.
interface wh_fetch_if #(
  parameter int unsigned WIDTH = 4
);
  import wh_core_pkg::*;

  logic [WIDTH-1:0] valid;
  fetch_slot_t [WIDTH-1:0] slot;
  logic ready;

  modport frontend(output valid, slot, input ready);
  modport decode(input valid, slot, output ready);
endinterface
