// tb_mmu_ptw: the PTE responder of the MMU bench (tb_mmu) behind wh_ptw_if.dcache: random
// back-pressure and latency, bus errors by address, the A/D compare-and-set (written only
// when the PTE still equals the compare value; in CAS_LOST_PCT of the cases where it does,
// not written and answered retry, as when another bus master defeats the D-cache's
// exclusive write), in order per walker.
// Included in the body of tb_mmu.
// ---------------------------------------------------------------------------
// PTE responder (wh_ptw_if.dcache)
// ---------------------------------------------------------------------------
function automatic int unsigned ptw_latency();
  int unsigned k;
  k = urand(0, 99);
  if (k < lat_long_pct) return urand(31, 120);
  if (k < 30) return urand(7, 30);
  return urand(1, 6);
endfunction

localparam int unsigned CAS_LOST_PCT = 10;

task automatic ptw_step(bit v, paddr_t pa, bit amo, xlen_t cmp, xlen_t mask, bit w);
  bit accepted;
  bit err;
  bit retry;
  longint unsigned old;
  int unsigned ready;
  int unsigned cands[$];
  int unsigned ww;
  // A request not taken holds its payload.
  if (prev_wait) begin
    if (!v) tb_fail($sformatf("cycle %0d: PTE request withdrawn before it was taken", cyc - 1));
    if (pa != prev_pa || amo != prev_amo || (amo && (mask != prev_mask || cmp != prev_cmp)) ||
        w != prev_walker)
      tb_fail($sformatf("cycle %0d: PTE request changed while waiting for req_ready", cyc - 1));
  end
  accepted = v && ptw_ready_q;
  prev_wait = v && !ptw_ready_q;
  prev_pa = pa;
  prev_amo = amo;
  prev_mask = mask;
  prev_cmp = cmp;
  prev_walker = w;
  if (v) begin
    ptw_idle_cycles = 0;
    if (32'(w) >= CFG.page_walkers)
      tb_fail($sformatf(
              "PTE request from walker %0d; the configuration has %0d", w, CFG.page_walkers));
    if (pa[2:0] != 3'd0) tb_fail($sformatf("PTE request to unaligned address %h", pa));
    if (64'(pa) < MEM_BASE)
      tb_fail($sformatf("PTE request to %h in the I/O region (walks read only memory)", pa));
    if (!ptw_ready_q) hit("ptw_backpressure");
  end else ptw_idle_cycles++;
  if (accepted) begin
    n_ptw++;
    if (trace)
      $display(
          "%0d: PTE %s w%0d %h mask %h -> %h%s",
          cyc - 1,
          amo ? "CAS " : "read",
          w,
          pa,
          mask,
          model.peek(
              64'(pa)
          ),
          model.bus_error(
              64'(pa)
          ) ? " bus error" : ""
      );
    if (pq[1-w].size() > 0) hit("walkers_concurrent");
    err = model.bus_error(64'(pa));
    old = 64'd0;
    retry = 1'b0;
    if (!err) begin
      old = model.peek(64'(pa));
      if (amo) begin
        // The compare value is the PTE this walker read at that address (its leaf)
        if (!last_rd_valid[w] || last_rd_addr[w] != 64'(pa) || last_rd_val[w] != cmp)
          tb_fail(
              $sformatf(
              "A/D compare-and-set at %h compares with %h, not the PTE walker %0d read", pa, cmp, w
              ));
        if ((cmp & ~mask) != 64'd0)
          tb_fail($sformatf("A/D compare-and-set at %h clears bits (%h -> %h)", pa, cmp, mask));
        if (old == cmp && chance(CAS_LOST_PCT)) begin
          retry = 1'b1;
          n_cas_lost++;
          hit("cas_lost");
        end else if (old == cmp) begin
          check_amo(pa, mask & ~cmp, old, w);
          model.write(64'(pa), mask);
          if (mask[PTE_D] && !cmp[PTE_D]) hw_d_cyc[64'(pa)] = cyc;
        end else begin
          n_cas_fail++;
          hit("cas_fail");
        end
      end else begin
        last_rd_valid[w] = 1'b1;
        last_rd_addr[w] = 64'(pa);
        last_rd_val[w] = old;
        if (mode == M_RANDOM && !mut_sched && !sf_out && pending_changes() < MAX_PENDING && chance(
                inwalk_pct
            )) begin
          mut_sched = 1'b1;
          mut_sched_addr = 64'(pa);
          mut_sched_cyc = cyc + urand(0, 8);
        end
      end
    end else hit(amo ? "ptw_error_amo" : "ptw_error");
    ready = cyc - 1 + ptw_latency();
    if (pq[w].size() > 0 && ready <= pq_last[w]) ready = pq_last[w] + 1;
    pq[w].push_back('{ready: ready, data: old, err: err, retry: retry});
    pq_last[w] = ready;
  end
  // Response of this cycle: one of the walkers whose oldest answer is due.
  for (int unsigned i = 0; i < 2; i++)
    if (pq[i].size() > 0 && pq[i][0].ready <= cyc) cands.push_back(i);
  if (cands.size() > 0) begin
    ww = cands[urand(0, cands.size()-1)];
    ptw_if.resp_valid <= 1'b1;
    ptw_if.resp_walker <= ww[0];
    ptw_if.resp_data <= pq[ww][0].data;
    ptw_if.resp_err <= pq[ww][0].err;
    ptw_if.resp_retry <= pq[ww][0].retry;
    void'(pq[ww].pop_front());
  end else begin
    ptw_if.resp_valid <= 1'b0;
    ptw_if.resp_walker <= 1'(urand(0, 1));
    ptw_if.resp_data <= rand64();
    ptw_if.resp_err <= 1'(urand(0, 1));
    ptw_if.resp_retry <= 1'(urand(0, 1));
  end
  // Ready of this cycle
  if (bp_left > 0) begin
    bp_left--;
    ptw_ready_q = 1'b0;
  end else if (chance_pm(bp_burst_pm)) begin
    bp_left = urand(5, 60);
    ptw_ready_q = 1'b0;
  end else ptw_ready_q = !chance(bp_pct);
  if (pq[0].size() + pq[1].size() >= PTW_QUEUE_MAX) ptw_ready_q = 1'b0;
  ptw_if.req_ready <= ptw_ready_q;
endtask
