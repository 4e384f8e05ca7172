// wh_tb_axi_attr: checks the attributes of every AXI transaction of the core (AxCACHE,
// AxPROT) against the access that caused it, as the integration chapter's "Attributes"
// table gives them, from the bench's knowledge of the program and of the memory map:
// - AxCACHE from the address: cacheable memory is read and written as 64-byte lines
//   with 1111, the I/O region as single beats with 0000; AxPROT bit 1 is always 0;
// - exclusive accesses (AxLOCK, the A/D compare-and-set of a page walk), and the ordinary
//   write that follows an exclusive read answered OKAY: single 8-byte beats in cacheable
//   memory with AxCACHE 0000, data and privileged, to a page that held page tables under
//   the current satp or an earlier one of the run (a walk under way when satp changed);
// - writes: a line (a write-back) is data and privileged; a single beat (an uncached
//   store) is data with the store's effective privilege;
// - reads: a single beat with AxPROT bit 2 set is an uncached fetch, allowed only in the
//   debug module page and only as a 16-byte beat; a line with bit 2 set is a refill or
//   prefetch of instructions and carries the fetch privilege; a data line or beat
//   carries the effective data privilege (with MPRV), except that a line of a page-table
//   page (found by walking the Sv39 tables from satp in the reference model's memory) may
//   be a privileged walk read.
// The privilege of the program is the reference model's after the last retired record:
// instructions in flight share it, since every privilege or MPRV change flushes them.
// A transaction may be made before a change and arrive after it (a speculative access
// behind a CSR write or xRET, a request held by back-pressure), so the context that
// held up to TRANSITION_CYCLES core cycles before also matches; those are counted.
// Known weakness: a committed store that drains after a privilege change refills with
// the new privilege in the RTL; the check accepts the context at the transaction.
class wh_tb_axi_attr;
  localparam longint unsigned TRANSITION_CYCLES = 400;
  localparam bit [63:0] CACHEABLE_BASE = 64'h8000_0000;
  localparam bit [63:0] DEBUG_PAGE_LIMIT = 64'h1000;
  localparam longint unsigned PT_REFRESH_CYCLES = 2000;

  wh_tb_scoreboard  sb;
  wh_tb_mem         mem;
  wh_tb_status      status;
  wh_tb_clock_count clk;

  protected bit              ctx_valid;
  protected bit              cur_fetch_p;
  protected bit              cur_data_p;
  protected bit              prev_fetch_p;
  protected bit              prev_data_p;
  protected longint unsigned change_cycle;
  protected bit              pt_page[bit [63:0]];  // page-table pages (page numbers)
  // Page-table pages found under any satp of the run: a walk started before a satp write
  // may still make its A/D update after it
  protected bit              pt_page_run[bit [63:0]];
  protected bit [63:0]       pt_satp;
  protected longint unsigned pt_cycle;
  protected bit              pt_valid;

  longint unsigned n_checked;
  longint unsigned n_unpriv;     // transactions with AxPROT bit 0 clear
  longint unsigned n_walk;       // privileged data lines of page-table pages in U context
  longint unsigned n_excl;       // exclusive accesses (page-walk compare-and-set)
  longint unsigned n_transition; // matched only the context before the last change
  longint unsigned n_failed;

  function new(wh_tb_scoreboard sb_arg, wh_tb_mem mem_arg, wh_tb_status status_arg,
               wh_tb_clock_count clk_arg);
    sb = sb_arg;
    mem = mem_arg;
    status = status_arg;
    clk = clk_arg;
    ctx_valid = 1'b0;
    pt_valid = 1'b0;
    n_checked = 0;
    n_unpriv = 0;
    n_walk = 0;
    n_excl = 0;
    n_transition = 0;
    n_failed = 0;
  endfunction

  // Follows the model's privilege context (called on every system clock edge)
  function void sample ();
    bit fp;
    bit dp;
    if (sb.model == null) return;
    fp = sb.model.hart.csr.debug_mode || sb.model.hart.csr.priv != PRV_U;
    dp = sb.model.hart.csr.data_priv() != PRV_U;
    if (!ctx_valid) begin
      prev_fetch_p = fp;
      prev_data_p = dp;
      cur_fetch_p = fp;
      cur_data_p = dp;
      ctx_valid = 1'b1;
      change_cycle = clk.core;
    end else if (fp != cur_fetch_p || dp != cur_data_p) begin
      prev_fetch_p = cur_fetch_p;
      prev_data_p = cur_data_p;
      cur_fetch_p = fp;
      cur_data_p = dp;
      change_cycle = clk.core;
    end
  endfunction

  // A reset of the core restarts the program in M-mode
  function void restart();
    ctx_valid = 1'b0;
    pt_valid = 1'b0;
    pt_page_run.delete();
  endfunction

  // Page-table pages reachable from satp (Sv39), recomputed when satp changes or the
  // tables may have changed
  protected function void refresh_pt();
    bit [63:0] satp;
    bit [63:0] level[$];
    bit [63:0] next[$];
    bit [63:0] pte;
    satp = sb.model.hart.csr.satp;
    if (pt_valid && satp == pt_satp && clk.core - pt_cycle < PT_REFRESH_CYCLES) return;
    pt_page.delete();
    pt_satp = satp;
    pt_cycle = clk.core;
    pt_valid = 1'b1;
    if (satp[63:60] != 4'd8) return;
    level.push_back({20'd0, satp[43:0]});
    for (int l = 2; l >= 0; l--) begin
      next.delete();
      foreach (level[i]) begin
        if (pt_page.exists(level[i])) continue;
        pt_page[level[i]] = 1'b1;
        pt_page_run[level[i]] = 1'b1;
        if (l == 0) continue;
        for (int e = 0; e < 512; e++) begin
          pte = sb.model.read_mem((level[i] << 12) + 64'(8 * e), 8);
          // Valid and not a leaf (R, W, X clear): a pointer to the next level
          if (pte[0] && pte[3:1] == 3'b000) next.push_back({20'd0, pte[53:10]});
        end
      end
      level = next;
    end
  endfunction

  protected function bit ctx_match(bit instr, bit prot0, output bit by_prev);
    bit cur;
    bit prev;
    cur = instr ? cur_fetch_p : cur_data_p;
    prev = instr ? prev_fetch_p : prev_data_p;
    by_prev = 1'b0;
    if (prot0 == cur) return 1'b1;
    if (prot0 == prev && clk.core - change_cycle <= TRANSITION_CYCLES) begin
      by_prev = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  protected function void error(wh_tb_axi_txn t, string why);
    n_failed++;
    status.fail($sformatf(
                "AXI attributes: %s: %s (context: fetch %s, data %s)",
                why,
                t.to_string(),
                cur_fetch_p ? "privileged" : "user",
                cur_data_p ? "privileged" : "user"
                ));
  endfunction

  function void check(wh_tb_axi_txn t);
    bit cacheable;
    bit line;
    bit instr;
    bit by_prev;
    bit ok;
    if (sb.model == null) return;
    sample ();
    n_checked++;
    cacheable = 64'(t.addr) >= CACHEABLE_BASE;
    line = t.len == 8'd3;
    instr = t.prot[2];
    if (!t.prot[0]) n_unpriv++;
    if (t.prot[1]) error(t, "AxPROT bit 1 (non-secure) set");
    if (t.lock || t.excl_plain) begin
      n_excl++;
      if (!cacheable || line || t.size != 3'd3 || t.cache != 4'b0000)
        error(t, "an exclusive access that is not an uncached 8-byte beat in cacheable memory");
      if (t.prot[2] || !t.prot[0]) error(t, "an exclusive access not a privileged data access");
      refresh_pt();
      if (!pt_page.exists(64'(t.addr) >> 12)) begin
        // The tables may have changed since the last walk of them
        pt_valid = 1'b0;
        refresh_pt();
        if (!pt_page_run.exists(64'(t.addr) >> 12))
          error(t, "an exclusive access outside the page tables");
      end
      return;
    end
    if (cacheable != line) error(t, "a line outside cacheable memory or a single beat in it");
    if (t.cache != (cacheable ? 4'b1111 : 4'b0000)) error(t, "AxCACHE not that of the region");
    if (t.is_write) begin
      if (instr) error(t, "a write marked as an instruction access");
      if (line && !t.prot[0]) error(t, "a write-back not privileged");
      if (!line && !ctx_match(1'b0, t.prot[0], by_prev)) begin
        error(t, "an uncached store without the store's privilege");
      end else if (!line && by_prev) begin
        n_transition++;
      end
      return;
    end
    if (instr && !line) begin
      if (64'(t.addr) >= DEBUG_PAGE_LIMIT || t.size != 3'd4) begin
        error(t, "an uncached fetch outside the debug module page or not of 16 bytes");
      end
    end
    ok = ctx_match(instr, t.prot[0], by_prev);
    if (!ok && !instr && line && t.prot[0]) begin
      // A privileged data line in a user context: a page-table walk
      refresh_pt();
      ok = pt_page.exists(64'(t.addr) >> 12);
      if (ok) n_walk++;
    end
    if (!ok) begin
      error(t,
            instr ? "a fetch without the fetch privilege" :
                "a data read without the access's effective privilege");
    end else if (by_prev) begin
      n_transition++;
    end
  endfunction

  function void report();
    $display("tb: AXI attributes: %0d transactions checked (%0d unprivileged, %0d %s, %0d %s, %s",
             n_checked, n_unpriv, n_walk, "page-table reads in a user context", n_transition,
             "matched the previous context", $sformatf("%0d exclusive), %s", n_excl,
                                                       n_failed == 0 ? "no errors" : "ERRORS"));
  endfunction
endclass
