// wh_dcache_st_if: committed-store drain from the store queue to the L1 data cache.
//
// One store a cycle, in program order: req_valid && req_ready takes the doubleword-
// aligned address, data and byte mask. The cache merges the bytes by read-modify-write
// (its arrays have no write mask), or, on a miss, into an MSHR line buffer (allocating
// one, or merging into the MSHR already fetching the line). done pulses when the store
// is in the array or an MSHR: the store queue frees the entry then, and forwards from it
// until then. done is in request order.
interface wh_dcache_st_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  logic req_valid;
  logic req_ready;
  paddr_t req_paddr;
  xlen_t req_data;
  logic [7:0] req_mask;
  logic done;

  modport lsu(output req_valid, req_paddr, req_data, req_mask, input req_ready, done);
  modport dcache(input req_valid, req_paddr, req_data, req_mask, output req_ready, done);
endinterface
