// tb_mmu_requesters: the ITLB and DTLB requesters of the MMU bench (tb_mmu): new lookups,
// retries after walk_done, waiters, answers and their bookkeeping.
// Included in the body of tb_mmu.
// ---------------------------------------------------------------------------
// Requesters
// ---------------------------------------------------------------------------
function automatic tlb_obs_t sample (int p);
  tlb_obs_t o;
  if (p == PORT_I) begin
    o.valid = itlb_if.resp_valid;
    o.miss = itlb_if.resp_miss;
    o.paddr = itlb_if.resp_paddr;
    o.io = itlb_if.resp_io;
    o.exc = itlb_if.resp_exc_valid;
    o.code = itlb_if.resp_exc_code;
    o.done = itlb_if.walk_done;
    o.dwait = itlb_if.resp_dirty_wait;
  end else begin
    o.valid = dtlb_if.resp_valid;
    o.miss = dtlb_if.resp_miss;
    o.paddr = dtlb_if.resp_paddr;
    o.io = dtlb_if.resp_io;
    o.exc = dtlb_if.resp_exc_valid;
    o.code = dtlb_if.resp_exc_code;
    o.done = dtlb_if.walk_done;
    o.dwait = dtlb_if.resp_dirty_wait;
  end
  return o;
endfunction

task automatic drive_req(int p, req_t r);
  vaddr_t va;
  tlb_access_e acc;
  va = r.valid ? r.lk.va : rand64();
  acc = r.valid ? r.lk.access : tlb_access_e'(urand(0, 2));
  if (p == PORT_I) begin
    itlb_if.req_valid <= r.valid;
    itlb_if.req_vaddr <= va;
    itlb_if.req_access <= acc;
    itlb_if.req_nonspec <= 1'b0;
  end else begin
    dtlb_if.req_valid <= r.valid;
    dtlb_if.req_vaddr <= va;
    dtlb_if.req_access <= acc;
    dtlb_if.req_nonspec <= r.valid ? r.lk.nonspec : 1'(urand(0, 1));
  end
endtask

task automatic drive_kill(int p, bit k);
  if (p == PORT_I) itlb_if.req_kill <= k;
  else dtlb_if.req_kill <= k;
endtask

function automatic void free_slot(int p, int s);
  if (s >= 0) slots[p][s].used = 1'b0;
endfunction

function automatic void check_response(int p, tlb_obs_t o);
  req_t r;
  r = rq_c2[p];
  if (trace && r.valid)
    $display(
        "%0d: %s %s%s -> miss=%0d exc=%0d %s pa=%h io=%0d",
        r.cyc,
        p == PORT_I ? "ITLB" : "DTLB",
        lk_str(
            r.lk
        ),
        r.killed ? " killed" : "",
        o.miss,
        o.exc,
        o.code.name(),
        o.paddr,
        o.io
    );
  if (!r.valid) begin
    if (o.valid === 1'b1)
      tb_fail($sformatf(
              "%s: response in cycle %0d without a request", p == PORT_I ? "ITLB" : "DTLB", cyc - 1
              ));
    return;
  end
  if (o.valid !== 1'b1)
    tb_fail($sformatf(
            "%s: request of cycle %0d not answered (%s)",
            p == PORT_I ? "ITLB" : "DTLB",
            r.cyc,
            lk_str(
                r.lk
            )
            ));
  if (o.dwait === 1'b1) begin
    check_dirty_wait(p, r, o);
    if (r.killed) begin
      free_slot(p, r.slot);
      return;
    end
    // Retried as a non-speculative store (the LSU does so at the ROB head): no walk_done
    slots[p][r.slot].in_flight = 1'b0;
    slots[p][r.slot].waiting = 1'b1;
    slots[p][r.slot].done_seen = 1'b1;
    slots[p][r.slot].lk.nonspec = 1'b1;
    slots[p][r.slot].dwaited = 1'b1;
    slots[p][r.slot].retry_at = cyc + urand(0, 6);
    slots[p][r.slot].retries++;
    return;
  end
  if (o.miss) begin
    if (o.exc)
      tb_fail(
          $sformatf(
          "%s: miss and fault in one response (cycle %0d)", p == PORT_I ? "ITLB" : "DTLB", cyc - 1
          ));
    if (!is_translated(r.lk))
      tb_fail($sformatf(
              "%s: untranslated lookup missed (%s)", p == PORT_I ? "ITLB" : "DTLB", lk_str(r.lk)));
    n_miss[p]++;
    if (slots[p][r.slot].dir) dir_miss_cnt++;
    if (r.killed) begin
      hit("kill_after_miss");
      free_slot(p, r.slot);
      return;
    end
    slots[p][r.slot].in_flight = 1'b0;
    slots[p][r.slot].waiting = 1'b1;
    slots[p][r.slot].done_seen = 1'b0;
    slots[p][r.slot].miss_cyc = cyc - 1;
    slots[p][r.slot].strict = slots[p][r.slot].dir ? 1'b1 : chance(50);
    slots[p][r.slot].retries++;
    if (slots[p][r.slot].retries > MAX_RETRIES)
      tb_fail($sformatf(
              "%s: lookup %s still missing after %0d retries",
              p == PORT_I ? "ITLB" : "DTLB",
              lk_str(
                  r.lk
              ),
              MAX_RETRIES
              ));
    return;
  end
  n_final[p]++;
  if (r.slot >= 0 && slots[p][r.slot].dir && cyc - 1 - slots[p][r.slot].first_cyc > dir_max_lat)
    dir_max_lat = cyc - 1 - slots[p][r.slot].first_cyc;
  check_final(p, r, o);
  if (r.slot >= 0 && slots[p][r.slot].dwaited) hit("dirty_wait_retry_final");
  if (r.killed) hit("kill_final");
  if (is_translated(r.lk)) hit(r.retry ? "final_after_walk" : "final_first_lookup");
  free_slot(p, r.slot);
endfunction

function automatic void walk_done_seen(int p);
  for (int s = 0; s < MAX_SLOTS; s++) begin
    if (!slots[p][s].used || !slots[p][s].waiting || slots[p][s].done_seen) continue;
    if (slots[p][s].miss_cyc < cyc - 1 || (!slots[p][s].strict &&
                                           slots[p][s].miss_cyc == cyc - 1)) begin
      slots[p][s].done_seen = 1'b1;
      slots[p][s].retry_at = slots[p][s].dir ? cyc : cyc + urand(0, 3);
    end
  end
endfunction

function automatic void slot_timeouts();
  for (int p = 0; p < NPORT; p++) begin
    for (int s = 0; s < MAX_SLOTS; s++) begin
      if (!slots[p][s].used || !slots[p][s].waiting || slots[p][s].done_seen) continue;
      if (cyc - slots[p][s].miss_cyc > WAIT_TIMEOUT)
        tb_fail($sformatf(
                "%s: no walk_done within %0d cycles of the miss of cycle %0d (%s)",
                p == PORT_I ? "ITLB" : "DTLB",
                WAIT_TIMEOUT,
                slots[p][s].miss_cyc,
                lk_str(
                    slots[p][s].lk
                )
                ));
    end
  end
endfunction

function automatic bit port_idle(int p);
  if (rq_c1[p].valid || rq_c2[p].valid) return 1'b0;
  for (int s = 0; s < MAX_SLOTS; s++) if (slots[p][s].used) return 1'b0;
  return 1'b1;
endfunction

function automatic void drop_waiters();
  for (int p = 0; p < NPORT; p++)
  for (int s = 0; s < MAX_SLOTS; s++)
  if (slots[p][s].used && !slots[p][s].in_flight) slots[p][s].used = 1'b0;
endfunction

function automatic vaddr_t new_va(int p, bit xl, ref int probe_id);
  vaddr_t va;
  probe_id = -1;
  if (!xl) return gen_bare_va();
  if (probe_q.size() > 0 && chance(60)) begin
    probe_id = probe_q.pop_front();
    if (chg.exists(probe_id) && chg[probe_id].va_ctx == cur_ctx) return chg[probe_id].va;
    probe_id = -1;
  end
  if (hot[p].size() > 0 && chance(hot_pct)) begin
    va = hot[p][urand(0, hot[p].size() - 1)];
    va[11:0] = 12'(urand(0, 4095));
    return va;
  end
  va = gen_va_ctx(cur_ctx);
  if (hot[p].size() >= hot_max[p]) hot[p].delete(urand(0, hot[p].size() - 1));
  hot[p].push_back(va);
  return va;
endfunction

function automatic lookup_t empty_lookup();
  lookup_t lk;
  lk.access = TLB_LOAD;
  lk.va = 64'd0;
  lk.priv = PRIV_M;
  lk.sum = 1'b0;
  lk.mxr = 1'b0;
  lk.satp = '0;
  return lk;
endfunction

function automatic req_t empty_req();
  req_t r;
  r.valid = 1'b0;
  r.lk = empty_lookup();
  r.slot = -1;
  r.retry = 1'b0;
  r.killed = 1'b0;
  r.probe_id = -1;
  r.rkey = 64'd0;
  r.cyc = 0;
  return r;
endfunction

function automatic slot_t empty_slot();
  slot_t s;
  s.used = 1'b0;
  s.in_flight = 1'b0;
  s.waiting = 1'b0;
  s.done_seen = 1'b0;
  s.strict = 1'b0;
  s.dir = 1'b0;
  s.lk = empty_lookup();
  s.probe_id = -1;
  s.miss_cyc = 0;
  s.retry_at = 0;
  s.first_cyc = 0;
  s.retries = 0;
  s.dwaited = 1'b0;
  return s;
endfunction

function automatic req_t issue_slot(int p, int s, bit retry);
  req_t r;
  r.valid = 1'b1;
  r.lk = slots[p][s].lk;
  r.slot = s;
  r.retry = retry;
  r.killed = 1'b0;
  r.probe_id = slots[p][s].probe_id;
  r.cyc = cyc;
  r.rkey = record_recent(r.lk, 1'b0);
  last_iss.push_back(r.lk);
  last_iss_cyc.push_back(cyc);
  while (last_iss_cyc.size() > 0 && last_iss_cyc[0] + 4 < cyc) begin
    void'(last_iss.pop_front());
    void'(last_iss_cyc.pop_front());
  end
  if (is_translated(r.lk)) begin
    ring.push_back('{lk: r.lk, ctx: cur_ctx});
    if (ring.size() > PATH_RING) void'(ring.pop_front());
  end
  slots[p][s].in_flight = 1'b1;
  slots[p][s].waiting = 1'b0;
  n_req[p]++;
  if (retry) hit("retry");
  return r;
endfunction

function automatic req_t gen_request(int p);
  req_t r;
  int ready_slot;
  int free;
  int used;
  tlb_access_e acc;
  vaddr_t va;
  int probe_id;
  bit xl;
  r = empty_req();
  if (mode == M_IDLE || quiesce) return r;
  ready_slot = -1;
  free = -1;
  used = 0;
  for (int s = 0; s < int'(max_slots[p]); s++) begin
    if (slots[p][s].used) begin
      used++;
      if (slots[p][s].waiting && slots[p][s].done_seen && slots[p][s].retry_at <= cyc &&
          ready_slot < 0)
        ready_slot = s;
    end else if (free < 0) free = s;
  end
  if (ready_slot >= 0 && (mode != M_RANDOM || chance(85))) return issue_slot(p, ready_slot, 1);
  if (mode == M_DRAIN) return r;
  if (mode == M_DIRECTED) begin
    if (used == 0 && dir_q[p].size() > 0) begin
      slots[p][0] = empty_slot();
      slots[p][0].used = 1'b1;
      slots[p][0].dir = 1'b1;
      slots[p][0].lk = dir_q[p].pop_front();
      slots[p][0].probe_id = -1;
      slots[p][0].first_cyc = cyc;
      return issue_slot(p, 0, 0);
    end
    return r;
  end
  if (!chance(dens[p])) return r;
  if (free < 0) begin
    // The fetch unit redirects: the waiting lookup is abandoned.
    if (p == PORT_I && slots[p][0].used && !slots[p][0].in_flight && chance(3)) begin
      free = 0;
      hit("abandon_waiter");
    end else return r;
  end
  acc = (p == PORT_I) ? TLB_FETCH : (chance(55) ? TLB_LOAD : TLB_STORE);
  xl = cur_satp.mode == SATP_MODE_SV39 && ((p == PORT_I) ? cur_priv : cur_ldst) != PRIV_M;
  va = new_va(p, xl, probe_id);
  if (race_stage == 1 && xl && chg.exists(race_id) && chg[race_id].va_ctx == cur_ctx) begin
    va = chg[race_id].va;
    probe_id = race_id;
    race_stage = 2;
    race_cyc = cyc;
    race_delay = urand(0, 5);
  end
  slots[p][free] = empty_slot();
  slots[p][free].used = 1'b1;
  slots[p][free].lk = make_lookup(p, va, acc);
  slots[p][free].probe_id = probe_id;
  slots[p][free].first_cyc = cyc;
  if (p == PORT_D && cur_ldst != cur_priv) hit("mprv");
  return issue_slot(p, free, 0);
endfunction
