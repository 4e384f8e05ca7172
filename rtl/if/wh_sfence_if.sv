// wh_sfence_if: SFENCE.VMA from the CSR unit to the MMU.
//
// valid for one cycle when an SFENCE.VMA executes at the ROB head. The MMU invalidates
// the matching entries of the ITLB, DTLB and L2 TLB (by address when vaddr_valid, by
// ASID when asid_valid, global entries only by address) and marks walks under way so
// that they do not install their result. busy is high until the invalidation is done;
// the CSR unit holds its response while busy.
interface wh_sfence_if;
  import wh_core_pkg::*;

  logic valid;
  logic vaddr_valid;
  vaddr_t vaddr;
  logic asid_valid;
  asid_t asid;
  logic busy;

  modport csr(output valid, vaddr_valid, vaddr, asid_valid, asid, input busy);
  modport mmu(input valid, vaddr_valid, vaddr, asid_valid, asid, output busy);
endinterface
