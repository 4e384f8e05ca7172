// wh_dcache_ld_if: LSU load pipeline to the L1 data cache.
//
// S+3: req_valid with the virtual address (the index bits are untranslated, since a way
// is one page) and size; the cache reads the tags of all ways and the data bank of every
// way that holds the addressed doubleword (word-skewed layout).
// S+4: the LSU gives the translated s4_paddr (s4_kill drops the access: TLB miss, fault,
// I/O region or kill); the cache answers in the same cycle: resp_hit with the aligned
// doubleword resp_data, or resp_replay (bank conflict with a write, or no MSHR free:
// resp_cause says which), or resp_miss with the MSHR (resp_mshr) that will bring the
// line. refill_valid / refill_mshr pulse when an MSHR's line has been written into the
// array; loads waiting on it may be replayed from the next cycle.
interface wh_dcache_ld_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // S+3
  logic req_valid;
  vaddr_t req_vaddr;
  mem_size_e req_size;
  // S+4
  paddr_t s4_paddr;
  logic s4_kill;
  logic resp_valid;
  logic resp_hit;
  xlen_t resp_data;
  logic resp_miss;
  mshr_idx_t resp_mshr;
  logic resp_replay;
  replay_cause_e resp_cause;
  logic resp_err;             // the line's refill returned a bus error (access fault)
  // Refill notification
  logic refill_valid;
  mshr_idx_t refill_mshr;

  modport lsu(
      output req_valid, req_vaddr, req_size, s4_paddr, s4_kill,
      input resp_valid, resp_hit, resp_data, resp_miss, resp_mshr, resp_replay,
      input resp_cause, resp_err, refill_valid, refill_mshr
  );
  modport dcache(
      input req_valid, req_vaddr, req_size, s4_paddr, s4_kill,
      output resp_valid, resp_hit, resp_data, resp_miss, resp_mshr, resp_replay,
      output resp_cause, resp_err, refill_valid, refill_mshr
  );
endinterface
