// tb_mmu_model: page-table memory and Sv39 translation of the MMU bench (included by
// tb_mmu_pkg, which holds its types). See tb_mmu_pkg for the rules it follows.
class tb_mmu_model;
  longint unsigned mem[longint unsigned];  // key: byte address >> 3
  bit err_page[longint unsigned];  // key: byte address >> 12
  bit fetch_io_fault;  // a fetch from the I/O region is an instruction access fault
  longint unsigned ovr_addr[$];
  longint unsigned ovr_val[$];

  function new();
    fetch_io_fault = 1'b1;
  endfunction

  function longint unsigned peek(longint unsigned addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return 64'd0;
  endfunction

  // Read of the translation: the overrides first, then memory.
  function longint unsigned read(longint unsigned addr);
    foreach (ovr_addr[i]) if (ovr_addr[i] == addr) return ovr_val[i];
    return peek(addr);
  endfunction

  function void write(longint unsigned addr, longint unsigned value);
    mem[addr>>3] = value;
  endfunction

  // A PTE access that the D-cache answers with a bus error: the I/O region (page tables
  // are not supported there) and the bench's error pages.
  function bit bus_error(longint unsigned addr);
    return (addr < MEM_BASE) || (addr >= PA_LIMIT) || err_page.exists(addr >> 12);
  endfunction

  function bit is_io(longint unsigned pa);
    return pa <= 64'(IO_REGION_LIMIT);
  endfunction

  // Physical address check of the final access (untranslated or translated).
  function void check_pa(ref xlate_t r, input tlb_access_e access);
    if (r.pa >= PA_LIMIT) begin
      r.kind = XL_ACCESS_FAULT;
      r.why  = WHY_PA_RANGE;
      return;
    end
    r.io = is_io(r.pa);
    if (r.io && access == TLB_FETCH && fetch_io_fault) begin
      r.kind = XL_ACCESS_FAULT;
      r.why  = WHY_FETCH_IO;
    end
  endfunction

  function bit permitted(longint unsigned pte, lookup_t lk, ref xlate_why_e why);
    why = WHY_PERM_RWX;
    case (lk.access)
      TLB_FETCH: if (!pte[PTE_X]) return 1'b0;
      TLB_LOAD: if (!(pte[PTE_R] || (lk.mxr && pte[PTE_X]))) return 1'b0;
      default: if (!pte[PTE_W]) return 1'b0;
    endcase
    why = WHY_PERM_USER;
    if (lk.priv == PRIV_U && !pte[PTE_U]) return 1'b0;
    if (lk.priv == PRIV_S && pte[PTE_U]) begin
      if (lk.access == TLB_FETCH) return 1'b0;
      if (!lk.sum) return 1'b0;
    end
    return 1'b1;
  endfunction

  function xlate_t translate(lookup_t lk);
    xlate_t r;
    longint unsigned a;
    longint unsigned pte;
    longint unsigned pte_addr;
    longint unsigned vpn[3];
    longint unsigned ppn;
    int level;
    r.kind = XL_OK;
    r.why = WHY_BARE;
    r.io = 1'b0;
    r.translated = 1'b0;
    r.level = 0;
    r.leaf_ok = 1'b0;
    r.leaf_addr = 64'd0;
    r.leaf_pte = 64'd0;
    r.npath = 0;
    r.pa = lk.va;
    if (lk.satp.mode != SATP_MODE_SV39 || lk.priv == PRIV_M) begin
      check_pa(r, lk.access);
      return r;
    end
    r.translated = 1'b1;
    if (lk.va[63:39] != {25{lk.va[38]}}) begin
      r.kind = XL_PAGE_FAULT;
      r.why  = WHY_NONCANONICAL;
      return r;
    end
    vpn[0] = 64'(lk.va[20:12]);
    vpn[1] = 64'(lk.va[29:21]);
    vpn[2] = 64'(lk.va[38:30]);
    a = 64'(lk.satp.ppn) << 12;
    level = 2;
    forever begin
      pte_addr = a + (vpn[level] << 3);
      if (pte_addr >= PA_LIMIT) begin
        r.kind = XL_ACCESS_FAULT;
        r.why  = WHY_PTE_RANGE;
        return r;
      end
      if (bus_error(pte_addr)) begin
        r.kind = XL_ACCESS_FAULT;
        r.why  = (pte_addr < MEM_BASE) ? WHY_PTE_IO : WHY_PTE_BUS_ERROR;
        return r;
      end
      pte = read(pte_addr);
      r.path[r.npath] = pte_addr;
      r.npath++;
      if (!pte[PTE_V]) begin
        r.kind = XL_PAGE_FAULT;
        r.why  = WHY_INVALID;
        return r;
      end
      if (pte[PTE_W] && !pte[PTE_R]) begin
        r.kind = XL_PAGE_FAULT;
        r.why  = WHY_RESERVED_WR;
        return r;
      end
      if (pte[63:54] != 10'd0) begin
        r.kind = XL_PAGE_FAULT;
        r.why  = WHY_RESERVED_BITS;
        return r;
      end
      if (pte[PTE_R] || pte[PTE_X]) break;
      if (level == 0) begin
        r.kind = XL_PAGE_FAULT;
        r.why  = WHY_POINTER_AT_L0;
        return r;
      end
      level--;
      a = 64'(pte[53:10]) << 12;
    end
    r.level = level;
    r.leaf_addr = pte_addr;
    r.leaf_pte = pte;
    if (!permitted(pte, lk, r.why)) begin
      r.kind = XL_PAGE_FAULT;
      return r;
    end
    ppn = 64'(pte[53:10]);
    if ((level == 2 && ppn[17:0] != 18'd0) || (level == 1 && ppn[8:0] != 9'd0)) begin
      r.kind = XL_PAGE_FAULT;
      r.why  = WHY_MISALIGNED;
      return r;
    end
    r.why = WHY_LEAF;
    r.leaf_ok = 1'b1;
    case (level)
      2: r.pa = (ppn >> 18 << 30) | 64'(lk.va[29:0]);
      1: r.pa = (ppn >> 9 << 21) | 64'(lk.va[20:0]);
      default: r.pa = (ppn << 12) | 64'(lk.va[11:0]);
    endcase
    check_pa(r, lk.access);
    return r;
  endfunction
endclass
