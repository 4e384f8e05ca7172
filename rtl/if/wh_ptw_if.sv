// wh_ptw_if: page-walker port into the D-cache load pipeline.
//
// A request (req_valid && req_ready) reads the 8-byte PTE at req_paddr, or, with req_cas
// set, compares and sets it atomically (the hardware A/D update): the doubleword is
// written with req_new_data only if it still equals req_cmp_data (the PTE the walk read),
// and the old value is returned in either case, so the walker sees whether the write took
// place (resp_data == req_cmp_data and resp_retry clear). The compare-and-set is made at
// memory with an AXI exclusive pair; resp_retry: another bus master wrote the location
// between the exclusive read (which matched) and the exclusive write, so nothing was
// written and the walk starts again. The D-cache arbitrates the walker against loads and
// answers in order, resp_valid with resp_data, or resp_err on a bus error (access fault of
// the walk). req_walker selects which walker the response belongs to; responses are in
// request order per walker. The D-cache never drops an accepted request, also not on a
// flush; the MMU discards results it no longer needs.
interface wh_ptw_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  logic req_valid;
  logic req_ready;
  paddr_t req_paddr;
  logic req_cas;
  xlen_t req_cmp_data;
  xlen_t req_new_data;
  logic req_walker;
  logic resp_valid;
  logic resp_walker;
  xlen_t resp_data;
  logic resp_err;
  logic resp_retry;

  modport walker(
      output req_valid, req_paddr, req_cas, req_cmp_data, req_new_data, req_walker,
      input req_ready,
      input resp_valid, resp_walker, resp_data, resp_err, resp_retry
  );

  modport dcache(
      input req_valid, req_paddr, req_cas, req_cmp_data, req_new_data, req_walker,
      output req_ready,
      output resp_valid, resp_walker, resp_data, resp_err, resp_retry
  );
endinterface
