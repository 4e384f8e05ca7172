// wh_wakeup_if: wakeups the scheduler does not time itself, and load resolution.
//
// The scheduler broadcasts fixed-latency producers (ALU, multiplier, pairs, speculative
// load hits) on its own. Variable-latency producers broadcast here: the divider on
// completion (div_wakeup, one cycle before its result is on the bypass), the FP divide and
// square-root unit likewise (fdiv_wakeup, an FP tag) and the LSU for
// loads that missed, replayed or were not woken speculatively (lsu_wakeup, one cycle
// before the data is written). ld_resolve reports, at stage S+4 of every speculatively
// woken load, whether it hit: on replay the scheduler returns every entry issued in the
// load's shadow to waiting (clearing the affected ready bits) and execute squashes the
// instructions of that set in flight; on a hit the slot bit is cleared everywhere.
// stset_hold (one per dispatch slot, slots from decode_width on are 0) names the loads the
// store-set predictor makes wait for a store, two cycles after their dispatch; st_addr
// reports the store addresses written into the SQ, which end those waits.
interface wh_wakeup_if;
  import wh_core_pkg::*;

  wakeup_t div_wakeup;
  wakeup_t fdiv_wakeup;
  wakeup_t lsu_wakeup;
  ld_resolve_t ld_resolve;
  stset_hold_t [wh_cfg_pkg::MAX_DECODE_WIDTH-1:0] stset_hold;
  st_addr_t st_addr;

  modport exe(output div_wakeup, fdiv_wakeup, input ld_resolve);
  modport lsu(output lsu_wakeup, ld_resolve, stset_hold, st_addr);
  modport iq(input div_wakeup, fdiv_wakeup, lsu_wakeup, ld_resolve, stset_hold, st_addr);
endinterface
