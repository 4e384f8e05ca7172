// tb_mmu_tables: page tables of the MMU bench (tb_mmu): the four address spaces, the global
// mappings, the fully populated table, and the virtual addresses that follow them.
// Included in the body of tb_mmu.
// ---------------------------------------------------------------------------
// Page tables
// ---------------------------------------------------------------------------
function automatic longint unsigned new_table(int level, int owner);
  longint unsigned page;
  page = next_tbl;
  next_tbl++;
  tbl_level[page] = level;
  tbl_owner[page] = owner;
  tbl_by_kind[level*16+owner+1].push_back(page);
  return page;
endfunction

function automatic longint unsigned new_err_page();
  longint unsigned page;
  page = next_err;
  next_err++;
  model.err_page[page] = 1'b1;
  return page;
endfunction

function automatic longint unsigned make_pointer(longint unsigned ppn, bit is_global);
  longint unsigned pte;
  pte = 64'd0;
  pte[53:10] = ppn[43:0];
  pte[PTE_V] = 1'b1;
  pte[PTE_G] = is_global;
  return pte;
endfunction

// A leaf PPN: mostly in the memory region, some in the I/O region, some beyond 40 bits;
// a superpage PPN is aligned to its size nine times in ten.
function automatic longint unsigned rand_ppn(int level);
  longint unsigned ppn;
  int unsigned k;
  k = urand(0, 99);
  if (k < 82) ppn = 64'h8_0000 + (rand64() % (64'h1000_0000 - 64'h8_0000));
  else if (k < 92) ppn = rand64() % 64'h8_0000;
  else ppn = (rand64() & 64'hFFF_FFFF) | (64'(urand(1, 16'hFFFF)) << 28);
  if (level > 0 && chance(90)) ppn = ppn & ~((64'd1 << (9 * level)) - 64'd1);
  return ppn;
endfunction

function automatic longint unsigned rand_mem_ppn();
  return 64'h8_0000 + (rand64() % (64'h1000_0000 - 64'h8_0000));
endfunction

// R, W, X in bits 3:1 (valid encodings only)
function automatic longint unsigned rand_perm_bits();
  case (urand(
      0, 5
  ))
    0: return 64'b0010;
    1: return 64'b0110;
    2: return 64'b1000;
    3: return 64'b1010;
    default: return 64'b1110;
  endcase
endfunction

function automatic longint unsigned gen_leaf(int level, bit is_global);
  longint unsigned pte;
  pte = rand_perm_bits();
  pte[PTE_V] = 1'b1;
  pte[PTE_U] = chance(45);
  pte[PTE_G] = is_global;
  pte[PTE_A] = chance(50);
  pte[PTE_D] = chance(50);
  pte[9:8] = 2'(urand(0, 3));
  pte[53:10] = 44'(rand_ppn(level));
  return pte;
endfunction

function automatic int unsigned pick_index(int level, longint unsigned page);
  int unsigned idx;
  bit taken;
  int unsigned cand2[9] = '{0, 1, 2, 3, 255, 256, 257, 510, 511};
  int unsigned cand1[4] = '{0, 1, 2, 511};
  forever begin
    if (chance(50)) idx = (level == 2) ? cand2[urand(0, 8)] : cand1[urand(0, 3)];
    else idx = urand(0, 511);
    taken = 1'b0;
    if (tbl_used.exists(page))
      for (int i = 0; i < tbl_used[page].size(); i++) if (tbl_used[page][i] == idx) taken = 1'b1;
    if (level == 2 && (idx == GLOBAL_PTR_IDX || idx == GLOBAL_GIGA_IDX ||
                       idx == GLOBAL_PTR_IDX2 || idx == FULL_ROOT_IDX))
      taken = 1'b1;
    if (!taken) return idx;
  end
endfunction

function automatic longint unsigned gen_entry(int level, int owner, bit is_global);
  int unsigned k;
  longint unsigned pte;
  k = urand(0, 99);
  pte = gen_leaf(level, is_global);
  if (level == 0) begin
    if (k < 72) return pte;
    if (k < 82) begin
      pte[PTE_V] = 1'b0;
      return pte;
    end
    if (k < 87) begin
      pte[PTE_W] = 1'b1;
      pte[PTE_R] = 1'b0;
      return pte;
    end
    if (k < 93) begin
      pte[63:54] = 10'(1 << urand(0, 9));
      return pte;
    end
    return make_pointer(rand_mem_ppn(), is_global);  // a pointer at level 0
  end
  if (k < 42)
    return make_pointer(build_table(level - 1, owner, is_global, (level == 2) ? 6 : 8), is_global);
  if (k < 66) return pte;
  if (k < 73) begin
    pte[PTE_V] = 1'b0;
    return pte;
  end
  if (k < 77) begin
    pte[PTE_W] = 1'b1;
    pte[PTE_R] = 1'b0;
    return pte;
  end
  if (k < 81) begin
    pte[63:54] = 10'(1 << urand(0, 9));
    return pte;
  end
  if (k < 87) return make_pointer(new_err_page(), is_global);
  if (k < 91)
    return make_pointer((rand64() & 64'hFFF_FFFF) | (64'(urand(1, 16'hFFFF)) << 28), is_global);
  if (k < 96) return make_pointer(rand64() % 64'h8_0000, is_global);
  pte = make_pointer(rand_mem_ppn(), is_global);
  pte[61] = 1'b1;  // PBMT: not implemented, reserved
  return pte;
endfunction

function automatic longint unsigned build_table(int level, int owner, bit is_global,
                                                int unsigned nuse);
  longint unsigned page;
  int unsigned idx;
  page = new_table(level, owner);
  for (int unsigned j = 0; j < nuse; j++) begin
    idx = pick_index(level, page);
    tbl_used[page].push_back(idx);
    model.write((page << 12) + 64'(idx) * 8, gen_entry(level, owner, is_global));
  end
  return page;
endfunction

function automatic void build_tables();
  longint unsigned gl1;
  longint unsigned gl1b;
  longint unsigned giga;
  longint unsigned full_l1;
  longint unsigned full_l0;
  longint unsigned pte;
  asid_t a;
  bit dup;
  next_tbl = TABLE_BASE_PAGE;
  next_err = ERROR_BASE_PAGE;
  gl1 = build_table(1, -1, 1'b1, 6);
  gl1b = build_table(1, -1, 1'b1, 4);
  giga = 64'd0;
  giga[3:1] = 3'b111;
  giga[PTE_V] = 1'b1;
  giga[PTE_G] = 1'b1;
  // A copy of this leaf is in every root: with A and D already set, no copy is updated.
  giga[PTE_A] = 1'b1;
  giga[PTE_D] = 1'b1;
  giga[53:10] = 44'(rand_mem_ppn() & ~64'h3_FFFF);
  full_l0 = new_table(0, 0);
  for (int unsigned i = 0; i < 512; i++) begin
    pte = 64'd0;
    pte[3:1] = 3'b111;
    pte[PTE_V] = 1'b1;
    pte[PTE_A] = chance(50);
    pte[PTE_D] = chance(50);
    pte[53:10] = 44'(rand_mem_ppn());
    model.write((full_l0 << 12) + 64'(i) * 8, pte);
    tbl_used[full_l0].push_back(i);
  end
  full_l1 = new_table(1, 0);
  model.write(full_l1 << 12, make_pointer(full_l0, 1'b0));
  tbl_used[full_l1].push_back(0);
  for (int c = 0; c < NCTX; c++) begin
    do begin
      a = 16'(urand(0, 16'hFFFF));
      dup = 1'b0;
      for (int d = 0; d < c; d++) if (ctx[d].asid == a) dup = 1'b1;
    end while (dup);
    ctx[c].asid = a;
    ctx[c].root = new_table(2, c);
    model.write((ctx[c].root << 12) + GLOBAL_PTR_IDX * 8, make_pointer(gl1, 1'b1));
    model.write((ctx[c].root << 12) + GLOBAL_PTR_IDX2 * 8, make_pointer(gl1b, 1'b1));
    model.write((ctx[c].root << 12) + GLOBAL_GIGA_IDX * 8, giga);
    tbl_used[ctx[c].root].push_back(GLOBAL_PTR_IDX);
    tbl_used[ctx[c].root].push_back(GLOBAL_PTR_IDX2);
    tbl_used[ctx[c].root].push_back(GLOBAL_GIGA_IDX);
    if (c == 0) begin
      model.write((ctx[c].root << 12) + FULL_ROOT_IDX * 8, make_pointer(full_l1, 1'b0));
      tbl_used[ctx[c].root].push_back(FULL_ROOT_IDX);
    end
    for (int unsigned j = 0; j < 8; j++) begin
      int unsigned idx;
      idx = pick_index(2, ctx[c].root);
      tbl_used[ctx[c].root].push_back(idx);
      pte = gen_entry(2, c, 1'b0);
      // Context 1 has one pointer of each faulting kind: into a bus-error page, into the
      // I/O region, beyond 40 bits.
      if (c == 1 && j == 0) pte = make_pointer(new_err_page(), 1'b0);
      if (c == 1 && j == 1) pte = make_pointer(rand64() % 64'h8_0000, 1'b0);
      if (c == 1 && j == 2)
        pte = make_pointer((rand64() & 64'hFFF_FFFF) | (64'(urand(1, 16'hFFFF)) << 28), 1'b0);
      model.write((ctx[c].root << 12) + 64'(idx) * 8, pte);
    end
  end
endfunction

// A virtual address that follows the used entries of context c's tables.
function automatic vaddr_t gen_va_ctx(int c);
  longint unsigned tbl;
  longint unsigned pte;
  longint unsigned vpn[3];
  vaddr_t va;
  tbl = ctx[c].root;
  for (int l = 0; l < 3; l++) vpn[l] = 64'(urand(0, 511));
  for (int l = 2; l >= 0; l--) begin
    if (tbl_used.exists(tbl) && tbl_used[tbl].size() > 0 && chance(93))
      vpn[l] = 64'(tbl_used[tbl][urand(0, tbl_used[tbl].size()-1)]);
    pte = model.peek((tbl << 12) + vpn[l] * 8);
    if (!pte_is_pointer(pte) || !tbl_used.exists(64'(pte[53:10]))) break;
    tbl = 64'(pte[53:10]);
  end
  va = (vpn[2] << 30) | (vpn[1] << 21) | (vpn[0] << 12) | 64'(urand(0, 4095));
  if (va[38]) va[63:39] = '1;
  if (chance(3)) va[urand(39, 63)] ^= 1'b1;
  return va;
endfunction

function automatic vaddr_t gen_bare_va();
  int unsigned k;
  vaddr_t va;
  k = urand(0, 99);
  if (k < 55) va = 64'h8000_0000 + (rand64() % (PA_LIMIT - 64'h8000_0000));
  else if (k < 85) va = rand64() % 64'h8000_0000;
  else va = rand64() | (64'd1 << urand(40, 63));
  return va;
endfunction
