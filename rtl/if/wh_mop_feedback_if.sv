// wh_mop_feedback_if: last-arriving-operand feedback from the scheduler to the MOP
// detector. When a pair issues and its tail's own source was the last to become ready,
// the scheduler raises valid for one cycle with the head's fetch block and position; the
// detector clears that pointer in the MPT and marks it harmful. Best effort: the detector
// may drop a report it cannot take in that cycle.
interface wh_mop_feedback_if;
  import wh_core_pkg::*;

  logic valid;
  ftq_idx_t ftq_idx;
  ftq_offset_t ftq_offset;

  modport issue(output valid, ftq_idx, ftq_offset);
  modport decode(input valid, ftq_idx, ftq_offset);
endinterface
