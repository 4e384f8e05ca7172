// wh_tlb_if: address translation lookup (I-cache to ITLB, LSU to DTLB).
//
// A lookup is requested in cycle c (req_valid, registered inputs of the requester's
// pipeline stage) and answered in cycle c+1 (resp_*), without a handshake: the MMU
// answers every request. resp_miss means the translation is not in the L1 TLB; the MMU
// has started (or merged into) a page walk and raises walk_done for one cycle when any
// walk finishes, after which the requester retries. In M-mode (without MPRV for data) or
// with satp in Bare mode the address passes through: paddr = vaddr[PADDR_BITS-1:0],
// with an access fault if upper bits are set. Every physical address is checked against
// the memory map: resp_io marks the I/O region, resp_exc reports access or page faults.
// req_kill in cycle c+1 drops the request's walk if it is still waiting to start.
// req_nonspec marks a store that can no longer be squashed (the ROB head): only such a
// store may have D set by its walk. A permitted store to a page whose D bit is clear that
// comes without req_nonspec gets resp_dirty_wait (no walk for D, no fault): the requester
// retries it once it is non-speculative. A response is exactly one of hit, fault, miss and
// dirty wait.
interface wh_tlb_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;


  // Request (cycle c)
  logic req_valid;
  vaddr_t req_vaddr;
  tlb_access_e req_access;
  logic req_nonspec;
  logic req_kill;
  // Response (cycle c+1)
  logic resp_valid;
  logic resp_miss;
  paddr_t resp_paddr;
  logic resp_io;
  logic resp_exc_valid;
  exc_code_e resp_exc_code;
  logic resp_dirty_wait;
  logic walk_done;

  modport requester(
      output req_valid, req_vaddr, req_access, req_nonspec, req_kill,
      input resp_valid, resp_miss, resp_paddr, resp_io, resp_exc_valid, resp_exc_code,
      input resp_dirty_wait, walk_done
  );

  modport mmu(
      input req_valid, req_vaddr, req_access, req_nonspec, req_kill,
      output resp_valid, resp_miss, resp_paddr, resp_io, resp_exc_valid, resp_exc_code,
      output resp_dirty_wait, walk_done
  );
endinterface
