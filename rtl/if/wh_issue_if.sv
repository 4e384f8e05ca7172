// wh_issue_if: the scheduler's six issue ports to execute, at the RF stage.
//
// valid[p] in cycle t+1 means the entry granted to port p in SL (cycle t) enters RF now
// with its payload: uop (a single instruction or a pair's head) and, on ALU ports, the
// pair's tail (is_pair, tail, tail_link), which the lane holds in its waiting station and
// executes one cycle after the head. ld_spec is the set of unresolved loads the entry was
// woken by; execute squashes the instruction if one of them replays (wh_wakeup_if).
// For the load port, ld_slot is the speculation slot the scheduler assigned to this load.
// div_ready low means the divider is busy: the scheduler does not select a divide then.
// FP ports P6 and P7: fp_is_pair, fp_tail and fp_tail_link carry an FP pair's tail (index 0
// for P6, 1 for P7), which enters its FMA pipe's waiting station; fdiv_ready low means the
// FP divide and square-root unit is busy: no FDIV or FSQRT is selected then.
interface wh_issue_if;
  import wh_core_pkg::*;

  logic [NUM_PORTS-1:0] valid;
  exe_uop_t [NUM_PORTS-1:0] uop;
  ld_spec_t [NUM_PORTS-1:0] ld_spec;
  logic [1:0] is_pair;              // ALU lanes 0 and 1
  exe_uop_t [1:0] tail;
  tail_link_t [1:0] tail_link;
  logic [1:0] fp_is_pair;           // FP ports P6 and P7
  exe_uop_t [1:0] fp_tail;
  tail_link_t [1:0] fp_tail_link;
  logic [$clog2(LD_SPEC_SLOTS)-1:0] ld_slot;
  logic div_ready;
  logic fdiv_ready;

  modport iq(
      output valid, uop, ld_spec, is_pair, tail, tail_link, fp_is_pair, fp_tail, fp_tail_link,
      output ld_slot,
      input div_ready, fdiv_ready
  );
  modport exe(
      input valid, uop, ld_spec, is_pair, tail, tail_link, fp_is_pair, fp_tail, fp_tail_link,
      input ld_slot,
      output div_ready, fdiv_ready
  );
  // Performance monitor (misprediction restart measurement)
  modport mon(input valid, uop);
endinterface
