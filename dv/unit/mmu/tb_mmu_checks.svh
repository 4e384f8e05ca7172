// tb_mmu_checks: checks of the MMU bench (tb_mmu): the PTE values a lookup may still see
// before a fence, the final answers against the model, A and D in memory, and the
// justification of every A/D update.
// Included in the body of tb_mmu.
// ---------------------------------------------------------------------------
// Alternatives: PTE values a lookup may still see (changes not yet fenced for it)
// ---------------------------------------------------------------------------
longint unsigned alt_addr[$];
int unsigned alt_n[$];
int unsigned alt_first[$];
longint unsigned alt_val[$];

// all = 1: the changes of the last `since` cycles; else the changes not fenced before
// cycle c. The newest change comes first, so that it varies fastest in the combinations.
function automatic void build_alts(int unsigned c, bit all, int unsigned since);
  bit found;
  int ids[$];
  int id;
  alt_addr.delete();
  alt_n.delete();
  alt_first.delete();
  alt_val.delete();
  foreach (chg[i]) begin
    if (all ? (chg[i].t_mut + since >= cyc) : (!chg[i].covered || c <= chg[i].t_cover))
      ids.push_front(i);
  end
  foreach (ids[j]) begin
    found = 1'b0;
    foreach (alt_addr[i]) if (alt_addr[i] == chg[ids[j]].addr) found = 1'b1;
    if (!found) alt_addr.push_back(chg[ids[j]].addr);
  end
  foreach (alt_addr[i]) begin
    alt_first.push_back(alt_val.size());
    alt_n.push_back(0);
    foreach (ids[j]) begin
      id = ids[j];
      if (chg[id].addr != alt_addr[i]) continue;
      found = 1'b0;
      for (int unsigned m = alt_first[i]; m < alt_val.size(); m++)
      if (alt_val[m] == chg[id].old_val) found = 1'b1;
      if (!found) begin
        alt_val.push_back(chg[id].old_val);
        alt_n[i]++;
      end
    end
  end
endfunction

function automatic int unsigned alt_combos();
  int unsigned n;
  n = 1;
  foreach (alt_n[i]) begin
    n = n * (alt_n[i] + 1);
    if (n > MAX_COMBOS) return MAX_COMBOS;
  end
  return n;
endfunction

// Sets the model's overrides for combination k (0: every PTE at its current value).
function automatic void alt_apply(int unsigned k);
  int unsigned digit;
  foreach (alt_n[i]) begin
    digit = k % (alt_n[i] + 1);
    k = k / (alt_n[i] + 1);
    if (digit != 0) begin
      model.ovr_addr.push_back(alt_addr[i]);
      model.ovr_val.push_back(alt_val[alt_first[i]+digit-1]);
    end
  end
endfunction

function automatic bit alt_has(longint unsigned addr);
  foreach (alt_addr[i]) if (alt_addr[i] == addr) return 1'b1;
  return 1'b0;
endfunction

function automatic bit xl_match(xlate_t x, tlb_access_e access, tlb_obs_t o);
  case (x.kind)
    XL_OK: return !o.exc && (o.paddr == paddr_t'(x.pa)) && (o.io == x.io);
    XL_PAGE_FAULT: return o.exc && (o.code == page_fault_code(access));
    default: return o.exc && (o.code == access_fault_code(access));
  endcase
endfunction

function automatic bit xl_same(xlate_t a, xlate_t b);
  if (a.kind != b.kind) return 1'b0;
  if (a.kind != XL_OK) return 1'b1;
  return (a.pa == b.pa) && (a.io == b.io);
endfunction

// ---------------------------------------------------------------------------
// Final answers: model check, A/D in memory, coverage
// ---------------------------------------------------------------------------
function automatic void cover_result(lookup_t lk, xlate_t x);
  case (x.kind)
    XL_OK: begin
      if (!x.translated) hit(x.io ? "bare_io" : "bare_ok");
      else begin
        hit(x.level == 2 ? "ok_1g" : (x.level == 1 ? "ok_2m" : "ok_4k"));
        if (x.io) hit("ok_io");
        if (lk.access == TLB_FETCH) hit("ok_fetch");
        if (lk.access == TLB_LOAD) hit("ok_load");
        if (lk.access == TLB_STORE) hit("ok_store");
        if (lk.priv == PRIV_S && x.leaf_pte[PTE_U]) hit("ok_sum");
        if (lk.access == TLB_LOAD && !x.leaf_pte[PTE_R]) hit("ok_mxr");
        if (lk.priv == PRIV_U) hit("ok_user");
        if (x.leaf_pte[PTE_G]) hit("ok_global");
      end
    end
    XL_PAGE_FAULT: hit({"pf_", x.why.name()});
    default: hit({x.translated ? "af_" : "bare_af_", x.why.name()});
  endcase
endfunction

function automatic void check_final(int p, req_t r, tlb_obs_t o);
  xlate_t x0;
  xlate_t x;
  xlate_t xo;
  int unsigned n;
  bit any;
  bit cur;
  bit leaf_one;
  longint unsigned leaf_addr;
  bit leaf_set;
  longint unsigned pte;
  build_alts(r.cyc, 1'b0, 0);
  n = alt_combos();
  any = 1'b0;
  cur = 1'b0;
  leaf_one = 1'b1;
  leaf_set = 1'b0;
  leaf_addr = 64'd0;
  x0 = model.translate(r.lk);
  for (int unsigned k = 0; k < n; k++) begin
    model.ovr_addr.delete();
    model.ovr_val.delete();
    alt_apply(k);
    x = model.translate(r.lk);
    if (xl_match(x, r.lk.access, o)) begin
      any = 1'b1;
      if (k == 0) cur = 1'b1;
      if (x.kind == XL_OK && x.translated) begin
        if (leaf_set && leaf_addr != x.leaf_addr) leaf_one = 1'b0;
        leaf_set = 1'b1;
        leaf_addr = x.leaf_addr;
      end
    end
  end
  model.ovr_addr.delete();
  model.ovr_val.delete();
  if (!any) begin
    tb_fail($sformatf(
            "%s lookup at cycle %0d: %s; got exc=%0d code=%s paddr=%h io=%0d, expected %s%s",
            p == PORT_I ? "ITLB" : "DTLB",
            r.cyc,
            lk_str(
                r.lk
            ),
            o.exc,
            o.code.name(),
            o.paddr,
            o.io,
            xl_str(
                x0, r.lk.access
            ),
            (n > 1) ? $sformatf(
                " (or one of %0d stale PTE combinations)", n - 1
            ) : ""
            ));
  end
  if (!cur) hit("stale_accepted");
  else cover_result(r.lk, x0);
  if (n > 1 && cur) hit("fresh_while_pending");
  // A translation that lets the access proceed must find A (and D for a store) in memory.
  if (leaf_set && leaf_one && !alt_has(leaf_addr)) begin
    pte = model.peek(leaf_addr);
    if (!pte[PTE_A] || (r.lk.access == TLB_STORE && !pte[PTE_D]))
      tb_fail($sformatf(
              "%s lookup at cycle %0d: %s translated to %h, leaf PTE at %h is %h (A=%0d D=%0d)",
              p == PORT_I ? "ITLB" : "DTLB",
              r.cyc,
              lk_str(
                  r.lk
              ),
              o.paddr,
              leaf_addr,
              pte,
              pte[PTE_A],
              pte[PTE_D]
              ));
    hit("ad_checked");
  end
  // A probe after the fence of a change must see the new PTE; count the probes for which
  // the old PTE would have given another answer.
  if (r.probe_id >= 0 && chg.exists(
          r.probe_id
      ) && chg[r.probe_id].covered && r.cyc > chg[r.probe_id].t_cover) begin
    model.ovr_addr.push_back(chg[r.probe_id].addr);
    model.ovr_val.push_back(chg[r.probe_id].old_val);
    xo = model.translate(r.lk);
    model.ovr_addr.delete();
    model.ovr_val.delete();
    if (!xl_same(xo, x0)) hit("probe_after_fence");
  end
endfunction

// ---------------------------------------------------------------------------
// A/D updates: each must be justified by a recent lookup that the model permits on that
// leaf (D: a store).
// ---------------------------------------------------------------------------
function automatic longint unsigned recent_key(lookup_t lk);
  longint unsigned k;
  k = mix({lk.va[63:12], 2'(lk.access), 2'(lk.priv), lk.sum, lk.mxr, lk.nonspec, 5'd0});
  k = mix(k ^ 64'(lk.satp));
  return k;
endfunction

function automatic longint unsigned record_recent(lookup_t lk, bit live);
  longint unsigned key;
  key = recent_key(lk);
  if (!recent.exists(key)) begin
    recent[key].lk = lk;
    recent[key].live = 1'b0;
  end
  if (live) recent[key].live = 1'b1;
  recent[key].last_cyc = cyc;
  return key;
endfunction

function automatic bit justify_one(lookup_t lk, longint unsigned addr);
  xlate_t x;
  x = model.translate(lk);
  return x.leaf_ok && x.leaf_addr == addr;
endfunction

function automatic bit justify(longint unsigned addr, longint unsigned old, bit need_d,
                               ref bit live);
  bit found;
  int unsigned n;
  found = 1'b0;
  live = 1'b0;
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) build_alts(cyc, 1'b1, RACE_WINDOW);
    n = (pass == 0) ? 1 : alt_combos();
    if (trace) $display("  justify pass %0d: %0d combinations, %0d changes", pass, n, chg.size());
    foreach (recent[key]) begin
      if (need_d && (recent[key].lk.access != TLB_STORE || !recent[key].lk.nonspec)) continue;
      if (!is_translated(recent[key].lk)) continue;
      if (pass == 1 && recent[key].last_cyc + RACE_WINDOW < cyc) continue;
      if (found && !recent[key].live) continue;
      for (int unsigned k = (pass == 0) ? 0 : 1; k < n; k++) begin
        model.ovr_addr.delete();
        model.ovr_val.delete();
        model.ovr_addr.push_back(addr);
        model.ovr_val.push_back(old);
        if (pass == 1) alt_apply(k);
        if (justify_one(recent[key].lk, addr)) begin
          found = 1'b1;
          if (recent[key].live) live = 1'b1;
          break;
        end
      end
      if (found && (live || !need_d)) break;
    end
    model.ovr_addr.delete();
    model.ovr_val.delete();
    if (found && (live || !need_d)) return 1'b1;
  end
  return found;
endfunction

// Lists the recent lookups whose walk ends at addr (for the failure message).
function automatic void dump_justify(longint unsigned addr, longint unsigned old);
  xlate_t x;
  model.ovr_addr.push_back(addr);
  model.ovr_val.push_back(old);
  $display("  %0d recent lookups", recent.size());
  foreach (recent[key]) begin
    x = model.translate(recent[key].lk);
    if (trace && recent[key].lk.va[63:12] == 52'h401b7)
      $display(
          "  recent %s: %s npath %0d last %h",
          lk_str(
              recent[key].lk
          ),
          xl_str(
              x, recent[key].lk.access
          ),
          x.npath,
          x.path[x.npath-1]
      );
    if (x.npath > 0 && x.path[x.npath-1] == addr)
      $display(
          "  recent lookup %s (cycle %0d, live %0d): %s",
          lk_str(
              recent[key].lk
          ),
          recent[key].last_cyc,
          recent[key].live,
          xl_str(
              x, recent[key].lk.access
          )
      );
  end
  model.ovr_addr.delete();
  model.ovr_val.delete();
endfunction

// A dirty wait answers only a DTLB store lookup without req_nonspec whose leaf permits the
// store (the physical address may still fail, after D is set) while its leaf has D clear (with some value of the PTEs not yet fenced for it; a
// D set by a walk in the last cycles may not yet be in the L1 entry)
function automatic void check_dirty_wait(int p, req_t r, tlb_obs_t o);
  xlate_t x;
  bit any;
  int unsigned n;
  n_dwait++;
  hit("dirty_wait");
  if (p != PORT_D) tb_fail($sformatf("ITLB dirty wait for %s", lk_str(r.lk)));
  if (o.miss || o.exc)
    tb_fail($sformatf("DTLB dirty wait with miss=%0d exc=%0d (%s)", o.miss, o.exc, lk_str(r.lk)));
  if (r.lk.access != TLB_STORE || r.lk.nonspec || !is_translated(r.lk))
    tb_fail($sformatf(
            "DTLB dirty wait for %s (nonspec %0d): only a translated speculative store",
            lk_str(
                r.lk
            ),
            r.lk.nonspec
            ));
  build_alts(r.cyc, 1'b0, 0);
  n = alt_combos();
  any = 1'b0;
  for (int unsigned k = 0; k < n && !any; k++) begin
    model.ovr_addr.delete();
    model.ovr_val.delete();
    alt_apply(k);
    x = model.translate(r.lk);
    if (x.leaf_ok && x.translated && (!x.leaf_pte[PTE_D] || (hw_d_cyc.exists(
            x.leaf_addr
        ) && hw_d_cyc[x.leaf_addr] + 64 >= cyc)))
      any = 1'b1;
  end
  model.ovr_addr.delete();
  model.ovr_val.delete();
  if (!any)
    tb_fail($sformatf(
            "DTLB dirty wait at cycle %0d for %s: the model gives %s",
            r.cyc,
            lk_str(
                r.lk
            ),
            xl_str(
                model.translate(r.lk), r.lk.access
            )
            ));
endfunction

function automatic void check_amo(paddr_t pa, xlen_t mask, longint unsigned old, bit w);
  bit live;
  n_amo++;
  if (mask == 64'd0 || (mask & ~AD_MASK) != 64'd0)
    tb_fail($sformatf("A/D update at %h with mask %h (only A and D may be set)", pa, mask));
  if (mask[PTE_D] && !mask[PTE_A] && !old[PTE_A])
    tb_fail($sformatf("A/D update at %h sets D without A (old %h)", pa, old));
  if (mask[PTE_A] && !old[PTE_A]) hit("amo_a");
  if (mask[PTE_D] && !old[PTE_D]) hit("amo_d");
  if (!justify(64'(pa), old, mask[PTE_D], live)) begin
    if (last_rd_valid[w] && last_rd_addr[w] == 64'(pa) && last_rd_val[w] != old) begin
      n_ad_race++;
      hit("ad_race");
      $display("NOTE cycle %0d: A/D OR at %h on a PTE changed since walker %0d read it (%h -> %h)",
               cyc, pa, w, last_rd_val[w], old);
      if (ad_exact)
        tb_fail($sformatf(
                "A/D OR at %h set bits %h in a PTE (%h) that no access may update", pa, mask, old));
    end else begin
      dump_justify(64'(pa), old);
      tb_fail($sformatf(
              "A/D update at %h (mask %h, old PTE %h) not justified by any permitted %saccess",
              pa,
              mask,
              old,
              mask[PTE_D] ? "store " : ""
              ));
    end
  end else if (mask[PTE_D] && !live) begin
    n_spec_d++;
    hit("spec_d");
    if (ad_exact) tb_fail($sformatf("D set at %h without a live non-speculative store lookup", pa));
  end
endfunction
