// wh_icache_if: fetch unit to L1 instruction cache.
//
// IF0: the fetch unit requests the 16-byte block at req_vaddr (req_valid && req_ready);
// the cache reads all ways and looks the address up in the ITLB in the same cycle.
// IF1 (the next cycle): resp_valid with the block in resp_data, or resp_miss when the
// line is not present (the cache starts a refill and raises retry for one cycle when the
// fetch unit should request again), or resp_exc_* for a translation or bus fault (the
// block's instructions raise it). req_kill in IF1 (redirect) discards the response of the
// request issued in IF0 of the previous cycle; a refill in progress still completes.
// req_ready is low while the cache is invalidating (fence.i) or the refill path blocks.
// perf_miss and perf_prefetch are one-cycle event pulses for the front end's performance
// record (a line miss is being served; a prefetch request is issued).
interface wh_icache_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // IF0 request
  logic req_valid;
  logic req_ready;
  vaddr_t req_vaddr;
  // IF1 response
  logic req_kill;
  logic resp_valid;
  fetch_block_t resp_data;
  logic resp_miss;
  logic resp_exc_valid;
  exc_code_e resp_exc_code;
  logic retry;
  // Performance events
  logic perf_miss;
  logic perf_prefetch;

  modport fetch(
      output req_valid, req_vaddr, req_kill,
      input req_ready,
      input resp_valid, resp_data, resp_miss, resp_exc_valid, resp_exc_code, retry,
      input perf_miss, perf_prefetch
  );

  modport icache(
      input req_valid, req_vaddr, req_kill,
      output req_ready,
      output resp_valid, resp_data, resp_miss, resp_exc_valid, resp_exc_code, retry,
      output perf_miss, perf_prefetch
  );
endinterface
