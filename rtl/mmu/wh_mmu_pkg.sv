// wh_mmu_pkg: records and functions of the MMU (TLB entry, page sizes, walk result).
//
// Function: the L1 TLB entry record shared by the ITLB, the DTLB, the superpage array
//   of the L2 TLB and the walkers; the page-match, overlap and sfence.vma-match rules;
//   the Sv39 leaf permission check. No logic.
package wh_mmu_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  localparam int unsigned VPN_BITS = SV39_LEVELS * SV39_VPN_BITS;  // 27
  localparam int unsigned PPN_BITS = PADDR_BITS - PAGE_OFFSET_BITS;  // 28

  typedef logic [VPN_BITS-1:0] vpn_t;
  typedef logic [PPN_BITS-1:0] ppn_t;

  // Page size of an entry; also the page-table level of its leaf
  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } page_size_e;

  // Leaf permissions
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
  } tlb_perm_t;

  // Match part of an entry
  typedef struct packed {
    logic valid;
    vpn_t vpn;          // vaddr[38:12]; the low 9 or 18 bits are ignored for superpages
    page_size_e size;
    asid_t asid;
    logic g;
  } tlb_tag_t;

  // One translation (or negative entry) as held in an L1 TLB
  typedef struct packed {
    tlb_tag_t tag;
    ppn_t ppn;          // paddr[39:12]; for superpages the low bits come from vaddr
    tlb_perm_t perm;
    logic a;
    logic d;
    logic pf;           // negative entry: page fault for every access
    logic af;           // negative entry: access fault for every access
    logic paddr_err;    // leaf PPN beyond the physical width: access fault once permitted
  } tlb_entry_t;

  // Which L1 TLB a miss, a walk or a fill belongs to
  typedef enum logic [0:0] {
    PORT_FETCH = 1'b0,
    PORT_DATA  = 1'b1
  } mmu_port_e;

  // Largest L2 TLB associativity supported (way index width)
  localparam int unsigned MAX_L2_WAYS = 8;
  localparam int unsigned L2_WAY_BITS = $clog2(MAX_L2_WAYS);
  typedef logic [L2_WAY_BITS-1:0] l2_way_t;

  // Mask of the VPN bits an entry of this size compares
  function automatic vpn_t size_mask(page_size_e size);
    case (size)
      PAGE_1G: return {9'h1FF, 18'h0};
      PAGE_2M: return {18'h3FFFF, 9'h0};
      PAGE_4K: return '1;
      default: return '1;
    endcase
  endfunction

  // The larger of two page sizes
  function automatic page_size_e size_max(page_size_e a, page_size_e b);
    return (a > b) ? a : b;
  endfunction

  // A page of this base and size holds virtual page vpn (ASID not considered)
  function automatic logic vpn_match(vpn_t base, page_size_e size, vpn_t vpn);
    return ((base ^ vpn) & size_mask(size)) == '0;
  endfunction

  // The entry translates vpn under address space asid
  function automatic logic entry_hit(tlb_tag_t t, vpn_t vpn, asid_t asid);
    return t.valid && vpn_match(t.vpn, t.size, vpn) && (t.g || t.asid == asid);
  endfunction

  // Some address and address space would match both entries (n: the new one)
  function automatic logic entry_overlap(tlb_tag_t t, tlb_tag_t n);
    return t.valid && n.valid && vpn_match(t.vpn, size_max(t.size, n.size), n.vpn) &&
        (t.g || n.g || t.asid == n.asid);
  endfunction

  // sfence.vma selects the entry: by address (at the entry's size) and/or by ASID
  // (global entries only by address)
  function automatic logic sfence_match(tlb_tag_t t, logic vaddr_valid, vpn_t vpn, logic asid_valid,
                                        asid_t asid);
    logic addr_ok;
    logic asid_ok;
    addr_ok = !vaddr_valid || vpn_match(t.vpn, t.size, vpn);
    asid_ok = !asid_valid || (!t.g && t.asid == asid);
    return t.valid && addr_ok && asid_ok;
  endfunction

  // Leaf permission for an access at effective privilege priv (S or U), with SUM and MXR
  function automatic logic perm_ok(tlb_perm_t perm, tlb_access_e access, priv_e priv, logic sum,
                                   logic mxr);
    logic rwx_ok;
    logic user_ok;
    case (access)
      TLB_FETCH: rwx_ok = perm.x;
      TLB_LOAD:  rwx_ok = perm.r || (mxr && perm.x);
      TLB_STORE: rwx_ok = perm.w;
      default:   rwx_ok = perm.w;
    endcase
    if (priv == PRIV_U) begin
      user_ok = perm.u;
    end else if (access == TLB_FETCH) begin
      user_ok = !perm.u;  // S-mode never fetches from a user page
    end else begin
      user_ok = !perm.u || sum;
    end
    return rwx_ok && user_ok;
  endfunction

  function automatic exc_code_e access_fault(tlb_access_e access);
    case (access)
      TLB_FETCH: return EXC_INSN_ACCESS;
      TLB_LOAD:  return EXC_LOAD_ACCESS;
      TLB_STORE: return EXC_STORE_ACCESS;
      default:   return EXC_STORE_ACCESS;
    endcase
  endfunction

  function automatic exc_code_e page_fault(tlb_access_e access);
    case (access)
      TLB_FETCH: return EXC_INSN_PAGE_FAULT;
      TLB_LOAD:  return EXC_LOAD_PAGE_FAULT;
      TLB_STORE: return EXC_STORE_PAGE_FAULT;
      default:   return EXC_STORE_PAGE_FAULT;
    endcase
  endfunction

  // Physical address is in the I/O region of the memory map
  function automatic logic in_io_region(paddr_t paddr);
    return paddr <= IO_REGION_LIMIT;
  endfunction

  // Physical address of a translation: superpages take the low PPN bits from vaddr
  // (page_vaddr is vaddr[29:0])
  function automatic paddr_t xlate_paddr(ppn_t base, page_size_e size, logic [29:0] page_vaddr);
    ppn_t ppn;
    ppn = base;
    if (size != PAGE_4K) ppn[8:0] = page_vaddr[20:12];
    if (size == PAGE_1G) ppn[17:9] = page_vaddr[29:21];
    return {ppn, page_vaddr[11:0]};
  endfunction

endpackage
