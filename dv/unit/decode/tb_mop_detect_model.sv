// tb_mop_detect_model: cycle model of the MOP detector (decode chapter, "Pairing rule",
// "Pipeline and timing", "Window", "Breaks"). Included in tb_mop_model_pkg.
class tb_mop_detect_model;
  int w;
  m_insn_t d0[$];  // group transferred in the previous cycle
  m_insn_t win[$];  // undecided instructions, oldest first
  m_dec_t dec_reg[$];  // decisions registered in the previous cycle
  // Statistics
  int unsigned pairs;
  int unsigned fp_pairs;
  int unsigned refusals[8];
  int unsigned offset_seen[8];
  int unsigned ctrl_pairs;
  int unsigned max_window;

  function new(int width);
    w = width;
  endfunction

  // t reads register (fp, r); rs3 is always an FP register
  static function bit reads(m_insn_t t, bit fp, int r);
    return (t.rs1_v && t.rs1_fp == fp && t.rs1 == r) || (t.rs2_v && t.rs2_fp == fp && t.rs2 == r)
        || (t.rs3_v && fp && t.rs3 == r);
  endfunction

  // Some instruction strictly between window entries a and b writes register (fp, r)
  function bit written_between(int a, int b, bit fp, int r);
    for (int k = a + 1; k < b; k++) begin
      if (win[k].wr && win[k].rd_fp == fp && win[k].rd == r) return 1;
    end
    return 0;
  endfunction

  function bit consumer(int h, int t);
    return reads(win[t], win[h].rd_fp, win[h].rd) &&
        !written_between(h, t, win[h].rd_fp, win[h].rd);
  endfunction

  function bit tail_candidate(int h, int t);
    if (!consumer(h, t)) return 0;
    if (win[t].tail_alu || win[t].tail_branch || win[t].tail_fma) return 1;
    return win[t].tail_store && win[t].rs1_v && !win[t].rs1_fp && (win[t].rs1 == win[h].rd);
  endfunction

  // FP pair (h, t) needs more than the entry's three source fields: the tail's operands
  // other than the head's result name registers other than rd(h); with an R4 head (rs3 in
  // field 2) there may be none, otherwise at most one distinct register
  function bit fp_sources_bad(int h, int t);
    int others[$];
    if (!win[t].tail_fma) return 0;
    if (win[t].rs1_v && win[t].rs1 != win[h].rd) others.push_back(win[t].rs1);
    if (win[t].rs2_v && win[t].rs2 != win[h].rd) others.push_back(win[t].rs2);
    if (win[t].rs3_v && win[t].rs3 != win[h].rd) others.push_back(win[t].rs3);
    others = others.unique();
    return win[h].rs3_v ? (others.size() >= 1) : (others.size() >= 2);
  endfunction

  // First refusal rule that holds for the pair (h, t), or R_NONE
  function int rule(int h, int t);
    bit cons_between;
    bit src_between;
    bit store_seen;
    bit store_load;
    int taken;
    cons_between = 0;
    for (int k = h + 1; k < t; k++) cons_between |= consumer(h, k);
    src_between = (win[t].rs1_v && written_between(h, t, win[t].rs1_fp, win[t].rs1)) ||
        (win[t].rs2_v && written_between(h, t, win[t].rs2_fp, win[t].rs2)) ||
        (win[t].rs3_v && written_between(h, t, 1, win[t].rs3));
    if (cons_between && src_between) return R_CYCLE;
    store_seen = 0;
    store_load = 0;
    for (int k = h + 1; k < t; k++) begin
      if (win[k].is_load && store_seen) store_load = 1;
      if (win[k].is_store) store_seen = 1;
    end
    if (store_load) return R_STORE_LOAD;
    for (int k = h + 1; k < t; k++) if (win[k].is_serial) return R_SERIAL;
    for (int k = h + 1; k < t; k++) if (win[k].is_indirect) return R_INDIRECT;
    taken = 0;
    for (int k = h + 1; k < t; k++) taken += int'(win[k].taken);
    if (taken >= 2) return R_TWO_TAKEN;
    if (win[h].harmful) return R_HARMFUL;
    if (fp_sources_bad(h, t)) return R_FP_SOURCES;
    return R_NONE;
  endfunction

  function m_dec_t decide(int h);
    m_dec_t d;
    int tail;
    int first_reason;
    bit first_found;
    int taken;
    d.blk = win[h].blk;
    d.ftq = win[h].ftq;
    d.pos = win[h].pos;
    d.old_ptr = win[h].old_ptr;
    d.new_ptr = '0;
    d.refuse = R_NONE;
    if (!win[h].head_cand || win[h].claimed) return d;
    tail = -1;
    first_found = 0;
    first_reason = R_NONE;
    for (int t = h + 1; t <= h + SCOPE_DIST; t++) begin
      int r;
      if (win[t].claimed || !tail_candidate(h, t)) continue;
      r = rule(h, t);
      if (!first_found) begin
        first_found = 1;
        first_reason = r;
      end
      if (r == R_NONE) begin
        tail = t;
        break;
      end
    end
    if (tail >= 0) begin
      taken = 0;
      for (int k = h + 1; k < tail; k++) taken += int'(win[k].taken);
      d.new_ptr.valid = 1;
      d.new_ptr.offset = 3'(tail - h);
      d.new_ptr.ctrl = (taken == 1);
      win[tail].claimed = 1;
      pairs++;
      fp_pairs += int'(win[h].tail_fma);
      offset_seen[tail-h]++;
      ctrl_pairs += int'(taken == 1);
    end else if (first_found) begin
      d.refuse = first_reason;
      refusals[first_reason]++;
    end
    return d;
  endfunction

  // One cycle: xfer is the group transferred in this cycle (empty without a transfer
  // or with grouping disabled), brk the break of this cycle. Returns the decisions
  // registered in the previous cycle (the detector's output in this cycle).
  function void step(m_insn_t xfer[$], bit brk, output m_dec_t out[$]);
    m_dec_t now[$];
    int k;
    out = dec_reg;
    k = 0;
    if (win.size() > SCOPE_DIST) k = (win.size() - SCOPE_DIST < w) ? win.size() - SCOPE_DIST : w;
    for (int h = 0; h < k; h++) now.push_back(decide(h));
    if (brk) begin
      win.delete();
      d0.delete();
      dec_reg.delete();
      return;
    end
    repeat (k) void'(win.pop_front());
    foreach (d0[i]) win.push_back(d0[i]);
    if (win.size() > max_window) max_window = win.size();
    d0 = xfer;
    dec_reg = now;
  endfunction
endclass
