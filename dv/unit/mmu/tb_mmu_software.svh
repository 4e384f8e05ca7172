// tb_mmu_software: software of the MMU bench (tb_mmu): PTE changes (from recent lookups and
// while a walker reads the PTE) and sfence.vma with the changes each fence covers.
// Included in the body of tb_mmu.
// ---------------------------------------------------------------------------
// Software changes of PTEs
// ---------------------------------------------------------------------------
function automatic longint unsigned mutate_value(longint unsigned old, int level, int owner);
  longint unsigned nv;
  int unsigned k;
  int key;
  bit is_global;
  is_global = owner < 0;
  nv = old;
  if (pte_is_pointer(old)) begin
    key = (level - 1) * 16 + owner + 1;
    if (level > 0 && chance(50) && tbl_by_kind.exists(key) && tbl_by_kind[key].size() > 1) begin
      nv[53:10] = 44'(tbl_by_kind[key][urand(0, tbl_by_kind[key].size() - 1)]);
      tbl_aliased[64'(nv[53:10])] = 1'b1;
    end else nv[PTE_V] = 1'b0;
    return nv;
  end
  if (!old[PTE_V]) begin
    if (old == 64'd0) return gen_leaf(level, is_global);
    nv[PTE_V] = 1'b1;
    return nv;
  end
  if (old[63:54] != 10'd0 || (old[PTE_W] && !old[PTE_R])) return gen_leaf(level, is_global);
  k = urand(0, 99);
  if (k < 22) nv[PTE_V] = 1'b0;
  else if (k < 44) begin
    nv[3:1] = 3'(rand_perm_bits() >> 1);
    nv[PTE_U] = chance(50);
  end else if (k < 60) nv[53:10] = 44'(rand_ppn(level));
  else if (k < 80) begin
    nv[PTE_A] = 1'b0;
    nv[PTE_D] = 1'b0;
  end else if (k < 88) begin
    if (chance(50)) nv[63:54] = 10'(1 << urand(0, 9));
    else nv[3:1] = 3'b010;
  end else if (level > 0) nv[10] = !nv[10];
  else nv[PTE_U] = !nv[PTE_U];
  return nv;
endfunction

function automatic int pending_changes();
  int n;
  n = 0;
  foreach (chg[id]) if (!chg[id].covered) n++;
  return n;
endfunction

function automatic void do_mutation(longint unsigned addr, bit has_va, vaddr_t va, int va_ctx,
                                    bit inwalk);
  longint unsigned page;
  longint unsigned old;
  longint unsigned nv;
  int unsigned idx;
  int level;
  int owner;
  bit known;
  page = addr >> 12;
  if (!tbl_level.exists(page)) return;
  level = tbl_level[page];
  owner = tbl_owner[page];
  old = model.peek(addr);
  // Links into the global mappings are identical in every root; they stay.
  if (owner >= 0 && old[PTE_G]) return;
  nv = mutate_value(old, level, owner);
  if (nv == old) return;
  model.write(addr, nv);
  idx = int'((addr & 64'hFFF) >> 3);
  known = 1'b0;
  if (tbl_used.exists(page))
    for (int i = 0; i < tbl_used[page].size(); i++) if (tbl_used[page][i] == idx) known = 1'b1;
  if (!known) tbl_used[page].push_back(idx);
  chg[next_chg_id] = '{
      addr: addr,
      old_val: old,
      new_val: nv,
      owner: owner,
      leaf_type: !pte_is_pointer(old) && !pte_is_pointer(nv),
      t_mut: cyc,
      covered: 1'b0,
      t_cover: 0,
      has_va: has_va,
      va: va,
      va_ctx: va_ctx
  };
  next_chg_id++;
  n_mut++;
  hit(inwalk ? "mutation_inwalk" : "mutation");
  if (trace) $display("%0d: PTE change at %h: %h -> %h", cyc, addr, old, nv);
  if (!pte_is_pointer(old) && !pte_is_pointer(nv)) hit("mutation_leaf");
  else hit("mutation_pointer");
  if (!sf_sched || sf_sched_cyc > cyc + 150) begin
    sf_sched = 1'b1;
    sf_sched_cyc = cyc + urand(1, 150);
  end
endfunction

// A change from the path of a recent lookup (the leaf mostly).
function automatic void mutate_recent();
  ring_t e;
  xlate_t x;
  int unsigned i;
  if (ring.size() == 0) return;
  e = ring[urand(0, ring.size() - 1)];
  x = model.translate(e.lk);
  if (x.npath == 0) return;
  i = chance(70) ? x.npath - 1 : urand(0, x.npath - 1);
  do_mutation(x.path[i], 1'b1, e.lk.va, e.ctx, 1'b0);
endfunction

// A change of a PTE that a walker has just read.
function automatic void mutate_inwalk(longint unsigned addr);
  xlate_t x;
  for (int i = int'(ring.size()) - 1; i >= 0; i--) begin
    x = model.translate(ring[i].lk);
    for (int j = 0; j < x.npath; j++) begin
      if (x.path[j] == addr) begin
        do_mutation(addr, 1'b1, ring[i].lk.va, ring[i].ctx, 1'b1);
        return;
      end
    end
  end
  do_mutation(addr, 1'b0, 64'd0, 0, 1'b1);
endfunction

function automatic void prune_changes();
  int ids[$];
  foreach (chg[id]) if (chg[id].covered && chg[id].t_cover + CHANGE_KEEP < cyc) ids.push_back(id);
  foreach (ids[i]) chg.delete(ids[i]);
endfunction

// ---------------------------------------------------------------------------
// sfence.vma
// ---------------------------------------------------------------------------
function automatic bit fence_covers(change_t c, bit va_v, vaddr_t va, bit asid_v, asid_t asid);
  bit is_global;
  lookup_t lk;
  xlate_t x;
  is_global = c.owner < 0;
  if (!va_v && !asid_v) return 1'b1;
  if (!va_v) return !is_global && ctx[c.owner].asid == asid;
  if (!c.leaf_type) return 1'b0;
  if (asid_v && (is_global || ctx[c.owner].asid != asid)) return 1'b0;
  lk.access = TLB_LOAD;
  lk.va = va;
  lk.priv = PRIV_S;
  lk.sum = 1'b1;
  lk.mxr = 1'b1;
  lk.satp.mode = SATP_MODE_SV39;
  lk.satp.asid = ctx[is_global ? 0 : c.owner].asid;
  lk.satp.ppn = 44'(ctx[is_global ? 0 : c.owner].root);
  x = model.translate(lk);
  for (int j = 0; j < x.npath; j++) if (tbl_aliased.exists(x.path[j] >> 12)) return 1'b0;
  for (int j = 0; j < x.npath; j++) if (x.path[j] == c.addr) return 1'b1;
  return 1'b0;
endfunction

task automatic issue_sfence();
  int unsigned k;
  int ids[$];
  int pick;
  bit va_v;
  bit asid_v;
  vaddr_t va;
  asid_t asid;
  foreach (chg[id]) if (!chg[id].covered) ids.push_back(id);
  pick = (ids.size() > 0) ? ids[urand(0, ids.size()-1)] : -1;
  if (race_stage == 2 && chg.exists(race_id) && !chg[race_id].covered) pick = race_id;
  k = urand(0, 99);
  va_v = (k >= 25 && k < 60) || k >= 80;
  asid_v = k >= 60;
  va = gen_va_ctx(int'(urand(0, NCTX - 1)));
  if (pick >= 0 && chg[pick].has_va && chance(80)) va = chg[pick].va;
  if (va[38]) va[63:39] = '1;
  else va[63:39] = '0;
  asid = ctx[urand(0, NCTX-1)].asid;
  if (pick >= 0 && chance(80)) asid = ctx[(chg[pick].owner<0)?0 : chg[pick].owner].asid;
  sf_cover.delete();
  foreach (chg[id])
    if (!chg[id].covered && fence_covers(chg[id], va_v, va, asid_v, asid)) sf_cover.push_back(id);
  sfence_if.valid <= 1'b1;
  sfence_if.vaddr_valid <= va_v;
  sfence_if.vaddr <= va;
  sfence_if.asid_valid <= asid_v;
  sfence_if.asid <= asid;
  sf_out = 1'b1;
  sf_s = cyc;
  if (trace)
    $display(
        "%0d: sfence.vma vaddr_valid=%0d vaddr=%h asid_valid=%0d asid=%h covers %0d",
        cyc,
        va_v,
        va,
        asid_v,
        asid,
        sf_cover.size()
    );
  sf_sched = 1'b0;
  n_sfence++;
  if (!va_v && !asid_v) hit("sfence_all");
  else if (!asid_v) hit("sfence_va");
  else if (!va_v) hit("sfence_asid");
  else hit("sfence_va_asid");
  if (sf_cover.size() > 0) hit("sfence_covering");
endtask

// busy is the value of cycle cyc-1; the fence is done in the first cycle from s+1 on
// with busy low.
function automatic void sfence_track(bit busy);
  int unsigned e;
  if (!sf_out) return;
  if (cyc - 1 >= sf_s + 1 && !busy) begin
    e = cyc - 1;
    foreach (sf_cover[i]) begin
      if (!chg.exists(sf_cover[i])) continue;
      chg[sf_cover[i]].covered = 1'b1;
      chg[sf_cover[i]].t_cover = e;
      if (chg[sf_cover[i]].has_va && probe_q.size() < 8) probe_q.push_back(sf_cover[i]);
    end
    sf_out = 1'b0;
  end else if (cyc - sf_s > SFENCE_TIMEOUT) begin
    tb_fail($sformatf("sfence.vma of cycle %0d still busy after %0d cycles", sf_s, SFENCE_TIMEOUT));
  end
endfunction
