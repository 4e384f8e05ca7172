// tb_mmu_pkg: the translation model of the MMU bench (tb_mmu).
//
// Written from the privileged architecture's section "Virtual Address Translation
// Process" (Sv39) and the MMU section of the architecture chapter, not from the RTL.
// tb_mmu_model holds the page-table memory as 8-byte words (unwritten words read 0, an
// invalid PTE) and the physical pages that answer a PTE access with a bus error. A lookup
// (virtual address, access type, effective privilege, SUM, MXR, satp) translates to its
// architectural outcome: physical address and I/O mark, or a page fault or access fault,
// and the leaf PTE whose A and D bits the access may set. With the hardware A/D update a
// clear A or D bit does not change the outcome. Untranslated lookups (M-mode or Bare)
// pass the address through with an access fault above the 40-bit physical space. The
// nonspec mark of a lookup does not change its outcome; it decides only whether its walk
// may set D (the bench checks that in the A/D updates).
// Overrides replace memory words for one translation: the bench evaluates a lookup against
// the PTE values that software changed but has not yet fenced with sfence.vma.
package tb_mmu_pkg;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  // PTE bit positions
  localparam int unsigned PTE_V = 0;
  localparam int unsigned PTE_R = 1;
  localparam int unsigned PTE_W = 2;
  localparam int unsigned PTE_X = 3;
  localparam int unsigned PTE_U = 4;
  localparam int unsigned PTE_G = 5;
  localparam int unsigned PTE_A = 6;
  localparam int unsigned PTE_D = 7;

  localparam longint unsigned PA_LIMIT = 64'h100_0000_0000;  // 2^40
  localparam longint unsigned MEM_BASE = 64'h0_8000_0000;

  typedef enum int {
    XL_OK,
    XL_PAGE_FAULT,
    XL_ACCESS_FAULT
  } xlate_kind_e;

  // Why a lookup ends as it does (coverage and messages)
  typedef enum int {
    WHY_BARE,
    WHY_LEAF,
    WHY_NONCANONICAL,
    WHY_INVALID,
    WHY_RESERVED_WR,
    WHY_RESERVED_BITS,
    WHY_POINTER_AT_L0,
    WHY_PERM_RWX,
    WHY_PERM_USER,
    WHY_MISALIGNED,
    WHY_PTE_BUS_ERROR,
    WHY_PTE_IO,
    WHY_PTE_RANGE,
    WHY_PA_RANGE,
    WHY_FETCH_IO
  } xlate_why_e;

  typedef struct {
    tlb_access_e access;
    vaddr_t va;
    priv_e priv;  // effective privilege (priv for fetch, ld_st_priv for data)
    bit sum;
    bit mxr;
    satp_t satp;
    bit nonspec;  // a DTLB request with req_nonspec (the store can no longer be squashed)
  } lookup_t;

  typedef struct {
    xlate_kind_e kind;
    xlate_why_e why;
    longint unsigned pa;
    bit io;
    bit translated;
    int level;  // leaf level (2: 1 GiB, 1: 2 MiB, 0: 4 KiB)
    bit leaf_ok;  // leaf reached and the access permitted: A/D may be set
    longint unsigned leaf_addr;
    longint unsigned leaf_pte;
    longint unsigned path[3];  // PTE addresses read, root first
    int npath;
  } xlate_t;

  function automatic exc_code_e page_fault_code(tlb_access_e access);
    case (access)
      TLB_FETCH: return EXC_INSN_PAGE_FAULT;
      TLB_LOAD: return EXC_LOAD_PAGE_FAULT;
      default: return EXC_STORE_PAGE_FAULT;
    endcase
  endfunction

  function automatic exc_code_e access_fault_code(tlb_access_e access);
    case (access)
      TLB_FETCH: return EXC_INSN_ACCESS;
      TLB_LOAD: return EXC_LOAD_ACCESS;
      default: return EXC_STORE_ACCESS;
    endcase
  endfunction

  // A valid PTE that points to the next level (no R, W, X; no reserved bits).
  function automatic bit pte_is_pointer(longint unsigned pte);
    return pte[PTE_V] && !pte[PTE_R] && !pte[PTE_W] && !pte[PTE_X] && (pte[63:54] == 10'd0);
  endfunction

  `include "tb_mmu_model.svh"

endpackage
