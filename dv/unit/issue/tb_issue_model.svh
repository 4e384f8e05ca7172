// tb_issue_model: cycle-exact reference model of the scheduler, written from the rules of
// the scheduler chapter of the specification ("Scheduling rules"). step() takes the
// inputs of a cycle, applies the rules to the state at the start of the cycle and leaves
// in `rf` the outputs expected in the next cycle (issue registers, free_count, feedback,
// performance events). The model keeps entries as a list in allocation order; it has no
// entry indices, no age matrix and no per-port delay lines, only the rules. A tag is a
// register class and a number; the model keys its tag ready table by both (key()).
// The FP rules (section "FP ports and FP pairs"): FP ports P6 and P7, class-separated
// wakeup, FMA wake delays, FP pairs, R4 heads, the FP split, the result slots of P6 and
// P7 (kept as the absolute cycles already taken) and the FP divider's hold.
class tb_issue_model;
  int unsigned n_entries;
  int unsigned width;
  int unsigned phys_regs;
  int unsigned fp_phys_regs;
  int unsigned mul_latency;
  int unsigned fma_latency;
  int cyc;  // cycles since reset (the result slots are kept as absolute cycles)

  tb_issue_mentry q[$];  // valid entries, oldest first
  longint unsigned next_age;
  bit tbl_ready[];
  logic [TB_SLOTS-1:0] tbl_spec[];

  // Broadcast records: stage counts the cycles since the grant
  typedef struct {
    bit fp;
    int unsigned tag;
    logic [TB_SLOTS-1:0] spec;
    logic [TB_SLOTS-1:0] own;  // a load's own slot, added to the broadcast's set
    wh_core_pkg::br_mask_t mask;
    int unsigned delay;
    int unsigned stage;
  } rec_t;
  rec_t recs[$];

  bit block[TB_PORTS];
  bit div_hist[2];  // a divide issued one and two cycles ago
  bit fdiv_hist[2];  // an FDIV or FSQRT issued one and two cycles ago
  // P6, P7: cycles whose result register an issued grant has taken, with the number of
  // flushes before that grant
  int unsigned res_taken[2][int];
  int unsigned n_flush_seen;
  int unsigned slot_ctr;  // cycle number mod 4
  logic [TB_SLOTS-1:0] replay_prev;  // slot replayed in the previous cycle
  tb_out_t rf;  // outputs expected in the next cycle (the current cycle after step)
  bit rf_split[4];  // split heads in rf on P0, P1, P6, P7 (performance event)

  // Event counts for the bench's coverage summary
  int unsigned n_split;
  int unsigned n_feedback;
  int unsigned n_pend_cpl;
  int unsigned n_pend_rel;
  int unsigned n_issued_hold;  // grants that left the entry waiting for its set
  int unsigned n_replay_back;  // issued entries returned to waiting
  int unsigned n_cancel;  // grants that did not issue
  int unsigned n_tail_kill;  // pairs turned into singles by a kill
  int unsigned n_fp_split;  // FP pairs split
  int unsigned n_fp_pairs;  // FP pairs issued with fp_is_pair
  int unsigned n_res_block;  // P6/P7 requests masked by a taken result slot
  int unsigned n_res_block_flushed;  // ... by a slot taken before a flush of a later cycle
  int unsigned n_fp_tail_kill_grant;  // FP pairs whose head issued alone: kill(t) hit the tail
  int unsigned n_fdiv_hold;  // FDIV requests masked by the FP divider's state
  int unsigned n_cross_class;  // broadcasts whose number a waiting source of the other class has
  int unsigned n_r4;  // R4 heads (single or pair) issued

  function new(int unsigned n, int unsigned w, int unsigned pregs, int unsigned fpregs,
               int unsigned mul_lat, int unsigned fma_lat);
    n_entries = n;
    width = w;
    phys_regs = pregs;
    fp_phys_regs = fpregs;
    mul_latency = mul_lat;
    fma_latency = fma_lat;
    tbl_ready = new[pregs + fpregs];
    tbl_spec = new[pregs + fpregs];
    reset();
  endfunction

  // Index of a tag (class, number) in the tag ready table
  function int unsigned key(bit fp, int unsigned tag);
    return fp ? phys_regs + tag : tag;
  endfunction

  function void reset();
    q.delete();
    recs.delete();
    next_age = 0;
    foreach (tbl_ready[t]) begin
      tbl_ready[t] = 1'b1;
      tbl_spec[t] = '0;
    end
    foreach (block[p]) block[p] = 1'b0;
    div_hist[0] = 1'b0;
    div_hist[1] = 1'b0;
    fdiv_hist[0] = 1'b0;
    fdiv_hist[1] = 1'b0;
    res_taken[0].delete();
    res_taken[1].delete();
    n_flush_seen = 0;
    cyc = 0;
    slot_ctr = 0;
    replay_prev = '0;
    rf = '{default: '0};
    rf.free_count = (wh_core_pkg::IQ_IDX_BITS + 1)'(n_entries);
    foreach (rf_split[i]) rf_split[i] = 1'b0;
  endfunction

  // Wake kind from the head's functional unit and dst_valid
  static function tb_wake_e wake_of(wh_core_pkg::fu_e fu, bit dst_valid);
    if (!dst_valid) return TBW_NONE;
    case (fu)
      wh_core_pkg::FU_ALU, wh_core_pkg::FU_BRU: return TBW_FIXED1;
      wh_core_pkg::FU_MUL: return TBW_MUL;
      wh_core_pkg::FU_LOAD: return TBW_LOAD;
      wh_core_pkg::FU_CSR: return TBW_CSR;
      wh_core_pkg::FU_FMISC, wh_core_pkg::FU_FCVT: return TBW_FIXED1;
      wh_core_pkg::FU_FMA: return TBW_FMA;
      default: return TBW_NONE;  // divides, FDIV/FSQRT, stores, AMOs
    endcase
  endfunction

  // Result kind on P6 and P7 from the head's functional unit
  static function tb_res_e res_of(wh_core_pkg::fu_e fu);
    case (fu)
      wh_core_pkg::FU_FMISC, wh_core_pkg::FU_FCVT: return TBR_SHORT;
      wh_core_pkg::FU_FMA: return TBR_FMA;
      wh_core_pkg::FU_FDIV: return TBR_FDIV;
      default: return TBR_NONE;
    endcase
  endfunction

  static function tb_tail_e tail_of(wh_core_pkg::fu_e fu);
    if (fu == wh_core_pkg::FU_BRU) return TBT_BRANCH;
    if (fu == wh_core_pkg::FU_STORE) return TBT_STORE;
    if (fu == wh_core_pkg::FU_FMA) return TBT_FMA;
    return TBT_ALU;
  endfunction

  // Broadcast delay of a record; an FMA that issues as a pair is timed for its tail
  function int unsigned delay_of(tb_wake_e w, bit fp_pair);
    if (w == TBW_MUL) return (mul_latency > 1) ? mul_latency - 1 : 1;
    if (w == TBW_LOAD || w == TBW_CSR) return 2;
    if (w == TBW_FMA) return fp_pair ? 2 * fma_latency - 1 : fma_latency - 1;
    return 1;
  endfunction

  // Cycle (absolute) of the result register an entry granted now on P6 or P7 would take
  function int res_cycle(tb_issue_mentry e);
    return (e.res == TBR_SHORT) ? cyc + 4 : cyc + 2 + int'(fma_latency);
  endfunction

  // Requests: normal (every source ready, or a single instruction at the ROB head) or split
  // (deadlock breaker)
  function bit req_normal(tb_issue_mentry e);
    return ((e.src_ok(0) && e.src_ok(1) && e.src_ok(2)) || (e.at_head && !e.is_pair)) &&
        (!e.at_head_only || e.at_head);
  endfunction

  function bit req_split(tb_issue_mentry e);
    return e.is_pair && e.at_head && e.head_ready() && (e.head_spec() == '0) && !e.src2_head &&
        e.src_valid[2] && !e.src_ready[2];
  endfunction

  // Dispatch source state (specification, "Dispatch", steps 1 to 4, then the resolution)
  function void dispatch_src(input wh_core_pkg::iq_src_t src, input bit group_match,
                             ref tb_bcast_t bus[$], input logic [TB_SLOTS-1:0] hit,
                             input logic [TB_SLOTS-1:0] rep_clr, output bit valid, output bit ready,
                             output logic [TB_SLOTS-1:0] spec, output int unsigned tag);
    bit bus_match;
    logic [TB_SLOTS-1:0] bus_spec;
    valid = src.valid;
    tag = src.tag;
    bus_match = 0;
    bus_spec = '0;
    foreach (bus[b]) begin
      if ((bus[b].tag == src.tag) && (bus[b].fp == src.fp)) begin
        bus_match = 1;
        bus_spec |= bus[b].spec;
      end
    end
    if (!src.valid || src.ready) begin
      ready = 1;
      spec = '0;
    end else if (group_match) begin
      ready = 0;
      spec = '0;
    end else if (bus_match) begin
      ready = 1;
      spec = bus_spec;
    end else begin
      // A set of the table is cleared by the replay of this or the previous cycle; a set
      // of this cycle's broadcast keeps a slot replayed now (the entry clears it next).
      ready = tbl_ready[key(src.fp, src.tag)];
      spec = ready ? tbl_spec[key(src.fp, src.tag)] : '0;
      if ((spec & rep_clr) != '0) begin
        ready = 0;
        spec = '0;
      end
    end
    spec &= ~hit;
  endfunction

  function void step(tb_in_t in);
    logic [TB_SLOTS-1:0] resolved;
    logic [TB_SLOTS-1:0] replayed;
    logic [TB_SLOTS-1:0] hit;
    logic [TB_SLOTS-1:0] rep_clr;
    wh_core_pkg::br_mask_t cleared;
    bit killv;
    int unsigned killt;
    bit flush;
    bit div_ok;
    bit fdiv_ok;
    bit fdiv_now;
    int res_new[2][$];
    tb_bcast_t bus[$];
    rec_t keep[$];
    rec_t new_recs[$];
    tb_issue_mentry grant[TB_PORTS];
    bit fb[4];
    bit nsplit[4];
    bit nblock[TB_PORTS];
    bit div_now;
    tb_out_t nx;
    tb_issue_mentry survivors[$];
    tb_issue_mentry pend_e;
    bit tail_killed_in;
    int unsigned n_start;
    int unsigned n_disp;
    int unsigned n_sure_free;

    resolved = in.ld_resolve.valid ? TB_SLOTS'(1) << in.ld_resolve.slot : '0;
    replayed = (in.ld_resolve.valid && in.ld_resolve.replay) ? resolved : '0;
    hit = resolved & ~replayed;
    // Sets are cleared by the replay of this and of the previous cycle (a broadcast of the
    // replay cycle is not cancelled; what it wakes keeps the slot until the next cycle).
    rep_clr = replayed | replay_prev;
    cleared = '0;
    for (int i = 0; i < 2; i++) begin
      if (in.resolve[i].valid && !in.resolve[i].mispredict) cleared[in.resolve[i].br_tag] = 1'b1;
    end
    killv = in.kill.valid;
    killt = in.kill.br_tag;
    flush = in.flush;

    // ---- Broadcast records and the effective broadcasts of the cycle: a record in its
    // broadcast stage broadcasts whatever the flush, kill and replay of the cycle do; a
    // flush, a kill of its mask or a replay of a slot of its set drops it from the delay
    // line
    foreach (recs[r]) begin
      rec_t rec;
      rec = recs[r];
      rec.stage++;
      if (rec.stage == rec.delay) begin
        bus.push_back('{fp: rec.fp, tag: rec.tag, spec: (rec.spec | rec.own) & ~hit});
      end else if (!flush && !(killv && rec.mask[killt]) && ((rec.spec & replayed) == '0)) begin
        rec.spec &= ~resolved;
        rec.mask &= ~cleared;
        keep.push_back(rec);
      end
    end
    // div_wakeup is integer and fdiv_wakeup FP whatever their class bit says;
    // lsu_wakeup carries the load's class
    if (in.div_wakeup.valid) begin
      bus.push_back('{fp: 1'b0, tag: in.div_wakeup.tag, spec: in.div_wakeup.ld_spec & ~hit});
    end
    if (in.lsu_wakeup.valid) begin
      bus.push_back('{fp: in.lsu_wakeup.fp, tag: in.lsu_wakeup.tag,
                    spec: in.lsu_wakeup.ld_spec & ~hit});
    end
    if (in.fdiv_wakeup.valid) begin
      bus.push_back('{fp: 1'b1, tag: in.fdiv_wakeup.tag, spec: in.fdiv_wakeup.ld_spec & ~hit});
    end

    // ---- Requests and select: per port the oldest requester
    div_ok = in.div_ready && !div_hist[0] && !div_hist[1];
    fdiv_ok = in.fdiv_ready && !fdiv_hist[0] && !fdiv_hist[1];
    foreach (grant[p]) grant[p] = null;
    foreach (q[i]) begin
      tb_issue_mentry e;
      e = q[i];
      if (e.pending || e.issued || e.st_wait || block[e.port]) continue;
      // Woken in the previous cycle with the slot replayed then: cleared now, no request
      if ((e.spec() & replay_prev) != '0) continue;
      if (e.is_div && !div_ok) continue;
      if (!req_normal(e) && !req_split(e)) continue;
      if ((e.res == TBR_FDIV) && !fdiv_ok) begin
        n_fdiv_hold++;
        continue;
      end
      // P6 and P7: the result register of the entry's result cycle must be free
      if ((e.port >= TB_P6) && ((e.res == TBR_SHORT) || (e.res == TBR_FMA)) &&
          res_taken[e.port-TB_P6].exists(
              res_cycle(e)
          )) begin
        n_res_block++;
        if (res_taken[e.port-TB_P6][res_cycle(e)] != n_flush_seen) n_res_block_flushed++;
        continue;
      end
      if (grant[e.port] == null) grant[e.port] = e;
    end

    // ---- Free count terms (specification, "Free count"): entries valid at the start, every
    // dispatch slot, and the entries freed whatever the kill and flush do: grants without a
    // split request whose set is empty after this cycle's hits, and issued entries whose
    // set is the slot that hits now
    n_start = q.size();
    n_disp = 0;
    for (int i = 0; i < int'(width); i++) n_disp += in.disp_valid[i];
    n_sure_free = 0;
    foreach (grant[p]) begin
      if (grant[p] == null) continue;
      if (!req_split(
              grant[p]
          ) && ((grant[p].spec() & ~resolved) == '0) && ((grant[p].spec() & rep_clr) == '0)) begin
        n_sure_free++;
      end
    end
    if ((resolved != '0) && (replayed == '0)) begin
      foreach (q[i]) begin
        if (q[i].issued && (q[i].spec() == resolved)) n_sure_free++;
      end
    end

    // ---- Issue
    nx = '{default: '0};
    nx.uop = rf.uop;
    nx.tail = rf.tail;
    nx.fp_tail = rf.fp_tail;
    foreach (nblock[p]) nblock[p] = 1'b0;
    foreach (fb[i]) fb[i] = 0;
    foreach (nsplit[i]) nsplit[i] = 0;
    div_now = 0;
    fdiv_now = 0;
    foreach (q[i]) q[i].outcome = -1;
    for (int unsigned p = 0; p < TB_PORTS; p++) begin
      tb_issue_mentry e;
      bit kill_head;
      bit kill_tail;
      bit issue;
      bit e_split;
      logic [TB_SLOTS-1:0] sp;
      logic [TB_SLOTS-1:0] isp;
      e = grant[p];
      if (e == null) continue;
      kill_head = killv && e.head_mask[killt];
      kill_tail = killv && e.is_pair && e.tail_mask[killt];
      sp = e.spec();
      // A head issued without its tail (removed by the kill) carries the head's set only
      isp = kill_tail ? e.head_spec() : sp;
      issue = !flush && !kill_head && ((sp & rep_clr) == '0);
      e_split = req_split(e);
      if (!issue) begin
        n_cancel++;
        continue;
      end
      nx.valid[p] = 1'b1;
      nx.uop[p] = e.head;
      nx.uop[p].br_mask = e.head_mask & ~cleared;
      nx.ld_spec[p] = isp & ~resolved;
      if (p < 2) begin
        nx.is_pair[p] = e.is_pair && !kill_tail && !e_split;
        nx.tail[p] = e.tail;
        nx.tail[p].br_mask = e.tail_mask & ~cleared;
        nx.tail_link[p] = e.link;
        fb[p] = e.is_pair && !kill_tail && (e_split || e.tail_last);
        nsplit[p] = e_split && !kill_tail;
      end
      if (p >= TB_P6) begin
        nx.fp_is_pair[p-TB_P6] = e.is_pair && !kill_tail && !e_split;
        nx.fp_tail[p-TB_P6] = e.tail;
        nx.fp_tail[p-TB_P6].br_mask = e.tail_mask & ~cleared;
        nx.fp_tail_link[p-TB_P6] = e.link;
        fb[p-TB_P6+2] = e.is_pair && !kill_tail && (e_split || e.tail_last);
        nsplit[p-TB_P6+2] = e_split && !kill_tail;
        if (nx.fp_is_pair[p-TB_P6]) n_fp_pairs++;
        if (e.is_pair && kill_tail) n_fp_tail_kill_grant++;
        if (e_split && !kill_tail) n_fp_split++;
        if (e.src2_head) n_r4++;
        // Result slots: the head's (or the single operation's) and a pair's tail's
        if ((e.res == TBR_SHORT) || (e.res == TBR_FMA)) res_new[p-TB_P6].push_back(res_cycle(e));
        if (nx.fp_is_pair[p-TB_P6]) begin
          res_new[p-TB_P6].push_back(cyc + 2 + 2 * int'(fma_latency));
        end
      end
      if (e.res == TBR_FDIV) fdiv_now = 1;
      if (p == TB_P4) nx.ld_slot = 2'(slot_ctr);
      if (e.dst_valid && (e.wake != TBW_NONE) && !(e_split && !kill_tail) &&
          ((e.wake != TBW_LOAD) || in.load_spec_en)) begin
        rec_t rec;
        rec.fp = e.dst_fp;
        rec.tag = e.dst_tag;
        rec.spec = isp & ~resolved;
        rec.own = (e.wake == TBW_LOAD) ? TB_SLOTS'(1) << slot_ctr : '0;
        rec.mask = e.head_mask & ~cleared;
        rec.delay = delay_of(e.wake, e.is_pair && !kill_tail && !e_split);
        rec.stage = 0;
        new_recs.push_back(rec);
      end
      if ((p < 2) && nx.is_pair[p]) begin
        nblock[p] = 1'b1;
        if (e.tail_kind == TBT_BRANCH) nblock[TB_P2] = 1'b1;
        if (e.tail_kind == TBT_STORE) nblock[TB_P5] = 1'b1;
      end
      if ((p == TB_P0) && e.is_csr) nblock[TB_P0] = 1'b1;
      if ((p == TB_P3) && e.is_div) div_now = 1;
      if (e_split && !kill_tail) begin
        e.outcome = 2;
        n_split++;
      end else if ((sp & ~resolved) == '0) begin
        e.outcome = 0;
      end else begin
        e.outcome = 1;
        n_issued_hold++;
      end
    end
    // Several reports in one cycle: the first of P0, P1, P6, P7 wins
    nx.fb_valid = fb[0] || fb[1] || fb[2] || fb[3];
    if (nx.fb_valid) begin
      int unsigned fp_port;
      fp_port = fb[0] ? 0 : fb[1] ? 1 : fb[2] ? TB_P6 : TB_P7;
      nx.fb_ftq_idx = nx.uop[fp_port].ftq_idx;
      nx.fb_ftq_offset = nx.uop[fp_port].ftq_offset;
      n_feedback++;
    end

    // ---- Entry updates
    pend_e = null;
    foreach (q[i]) begin
      if (q[i].pending) pend_e = q[i];
    end
    foreach (q[i]) begin
      tb_issue_mentry e;
      bit kill_head;
      bit kill_tail;
      bit start_ready[3];
      bit woken[3];
      bit head_ready_start;
      logic [TB_SLOTS-1:0] sp;
      bit remove;
      bit hold_hit;
      int unsigned hold_idx;
      e = q[i];
      kill_head = killv && e.head_mask[killt];
      if (flush || kill_head) continue;
      // Store-set hold by the ROB index at the start of the cycle (specification,
      // "Store-set hold")
      hold_hit = 0;
      hold_idx = e.st_wait_idx;
      for (int k = 0; k < int'(width); k++) begin
        if (in.stset_hold[k].valid && (int'(in.stset_hold[k].rob_idx) == int'(e.rob_idx))) begin
          hold_hit = 1;
          hold_idx = in.stset_hold[k].sq_idx;
        end
      end
      kill_tail = killv && e.is_pair && e.tail_mask[killt];
      sp = e.spec();
      head_ready_start = e.head_ready();
      remove = 0;
      // Wakeup
      for (int s = 0; s < 3; s++) begin
        bit rdy;
        logic [TB_SLOTS-1:0] ssp;
        start_ready[s] = e.src_ok(s);
        woken[s] = 0;
        if (!e.src_valid[s]) continue;
        if (e.src_ready[s]) begin
          rdy = 1;
          ssp = e.src_spec[s];
        end else if ((s == 0) && (e.link_wait != 0)) begin
          // A split tail's link operand: ready when link_wait is 1, no broadcast before
          rdy = (e.link_wait == 1);
          ssp = '0;
        end else begin
          rdy = 0;
          ssp = '0;
          foreach (bus[b]) begin
            if ((bus[b].tag == e.src_tag[s]) && (bus[b].fp == e.src_fp[s])) begin
              rdy = 1;
              ssp |= bus[b].spec;
            end else if (bus[b].tag == e.src_tag[s]) begin
              n_cross_class++;
            end
          end
        end
        // A source ready at the start is cleared by the replays; one woken now keeps a slot
        // replayed now and is cleared in the next cycle.
        if (start_ready[s] && ((ssp & rep_clr) != '0)) begin
          rdy = 0;
          ssp = '0;
        end
        ssp &= ~hit;
        woken[s] = !start_ready[s] && rdy;
        e.src_ready[s] = rdy;
        e.src_spec[s] = ssp;
      end
      // Source 2 of an R4 head is a head source
      if (woken[0] || woken[1] || (e.src2_head && woken[2])) e.tail_last = 0;
      else if (woken[2] && head_ready_start && !e.src2_head) e.tail_last = 1;
      // Issued entries
      if (e.issued) begin
        if ((sp & rep_clr) != '0) begin
          e.issued = 0;
          n_replay_back++;
        end else if ((sp & ~resolved) == '0) begin
          remove = 1;
        end
      end
      // Grant outcome
      if (e.link_wait != 0) e.link_wait--;
      if (e.outcome >= 0) begin
        if (e.outcome == 0) begin
          remove = 1;
        end else if (e.outcome == 1) begin
          e.issued = 1;
        end else begin
          // Split: the entry keeps the tail as a single instruction
          e.head = e.tail;
          e.head_mask = e.tail_mask;
          e.rob_idx = e.tail_rob_idx;
          e.is_pair = 0;
          e.src_valid[0] = 1;
          e.src_ready[0] = 0;
          e.src_spec[0] = '0;
          e.src_valid[1] = 0;
          e.src_ready[1] = 1;
          e.src_spec[1] = '0;
          e.src_fp[0] = e.dst_fp;
          e.link_wait = (e.tail_kind == TBT_FMA) ? fma_latency - 1 : 1;
          if (e.tail_kind == TBT_BRANCH) e.port = TB_P2;
          if (e.tail_kind == TBT_STORE) e.port = TB_P5;
          e.wake = (e.tail_kind == TBT_FMA) ? TBW_FMA : TBW_FIXED1;
          e.res = (e.tail_kind == TBT_FMA) ? TBR_FMA : TBR_NONE;
          e.src2_head = 0;
          e.is_div = 0;
          e.is_csr = 0;
          e.at_head_only = 0;
          e.tail_last = 0;
        end
      end
      if (remove) continue;
      if (kill_tail) begin
        e.is_pair = 0;
        if (!e.src2_head) begin
          e.src_valid[2] = 0;
          e.src_ready[2] = 1;
          e.src_spec[2] = '0;
        end
        e.tail_last = 0;
        n_tail_kill++;
      end
      e.head_mask &= ~cleared;
      e.tail_mask &= ~cleared;
      // Pending completion or release
      if (e == pend_e) begin
        tail_killed_in = killv && in.pend_tail.tail.br_mask[killt];
        if (in.pend_tail_valid && !tail_killed_in) begin
          bit gm;
          bit v;
          bit r;
          logic [TB_SLOTS-1:0] ssp;
          int unsigned tg;
          gm = 0;
          for (int j = 0; j < int'(width); j++) begin
            if (in.disp_valid[j] && in.disp_entry[j].dst_valid &&
                (in.disp_entry[j].dst_fp == in.pend_tail.tail_src.fp) &&
                (in.disp_entry[j].dst_tag == in.pend_tail.tail_src.tag))
              gm = 1;
          end
          dispatch_src(in.pend_tail.tail_src, gm, bus, hit, rep_clr, v, r, ssp, tg);
          // Source 2 of an R4 head was written at the head's DS and stays
          if (!e.src2_head) begin
            e.src_valid[2] = v;
            e.src_ready[2] = r;
            e.src_spec[2] = ssp;
            e.src_tag[2] = tg;
            e.src_fp[2] = in.pend_tail.tail_src.fp;
          end
          e.tail_mask = in.pend_tail.tail.br_mask & ~cleared;
          e.tail_rob_idx = in.pend_tail.tail.rob_idx;
          e.tail_kind = tail_of(in.pend_tail.tail.fu);
          e.tail = in.pend_tail.tail;
          e.link = in.pend_tail.tail_link;
          e.is_pair = 1;
          e.pending = 0;
          e.tail_last = 0;
          n_pend_cpl++;
        end else if (in.pend_release || (in.pend_tail_valid && tail_killed_in)) begin
          e.pending = 0;
          n_pend_rel++;
        end
      end
      e.at_head = in.head_valid && (e.rob_idx == in.head[wh_core_pkg::ROB_IDX_BITS-1:0]);
      e.st_wait_idx = hold_idx;
      e.st_wait = (e.st_wait || hold_hit) &&
          !(in.st_addr.valid && (int'(in.st_addr.sq_idx) == int'(hold_idx)));
      survivors.push_back(e);
    end

    // ---- Dispatch writes
    for (int i = 0; i < int'(width); i++) begin
      tb_issue_mentry e;
      wh_core_pkg::iq_entry_t d;
      bit pair_in;
      bit tail_killed;
      if (!in.disp_valid[i]) continue;
      d = in.disp_entry[i];
      if (flush || (killv && d.head.br_mask[killt])) continue;
      e = new();
      e.age = next_age++;
      e.outcome = -1;
      pair_in = d.is_pair && !d.pending;
      tail_killed = pair_in && killv && d.tail.br_mask[killt];
      e.pending = d.pending;
      e.is_pair = pair_in && !tail_killed;
      e.issued = 0;
      e.link_wait = 0;
      e.tail_last = 0;
      e.port = int'(d.port);
      e.at_head_only = d.at_head_only;
      e.wake = wake_of(d.head.fu, d.dst_valid);
      e.res = res_of(d.head.fu);
      e.src2_head = (d.head.fu == wh_core_pkg::FU_FMA) && d.head.prs3_valid;
      e.is_div = d.head.fu == wh_core_pkg::FU_DIV;
      e.is_csr = d.head.fu == wh_core_pkg::FU_CSR;
      e.tail_kind = tail_of(d.tail.fu);
      for (int s = 0; s < 3; s++) begin
        wh_core_pkg::iq_src_t src;
        bit gm;
        src = d.src[s];
        if ((s == 2) && (d.pending || tail_killed) && !e.src2_head) src.valid = 0;
        gm = 0;
        for (int j = 0; j < int'(width); j++) begin
          // Older slots for the head's sources; any other slot for the tail's source
          if (((j < i) || ((s == 2) && !e.src2_head && (j != i))) && in.disp_valid[j] &&
              in.disp_entry[j].dst_valid && (in.disp_entry[j].dst_fp == src.fp) &&
              (in.disp_entry[j].dst_tag == src.tag))
            gm = 1;
        end
        dispatch_src(src, gm, bus, hit, rep_clr, e.src_valid[s], e.src_ready[s], e.src_spec[s],
                     e.src_tag[s]);
        e.src_fp[s] = src.fp;
      end
      e.dst_tag = d.dst_tag;
      e.dst_valid = d.dst_valid;
      e.dst_fp = d.dst_fp;
      e.head_mask = d.head.br_mask & ~cleared;
      e.tail_mask = (pair_in ? d.tail.br_mask : d.head.br_mask) & ~cleared;
      e.rob_idx = d.head.rob_idx;
      e.tail_rob_idx = d.tail.rob_idx;
      e.head = d.head;
      e.tail = d.tail;
      e.link = d.tail_link;
      e.st_wait = 0;
      e.at_head = in.head_valid && (e.rob_idx == in.head[wh_core_pkg::ROB_IDX_BITS-1:0]);
      survivors.push_back(e);
    end
    q = survivors;

    // ---- Tag ready table
    begin
      // Held sets: cleared by the replays of this and the previous cycle, the hits leave
      // them; then this cycle's broadcasts set their tags (a set with a slot replayed now
      // is kept and cleared in the next cycle)
      foreach (tbl_ready[t]) begin
        if ((tbl_spec[t] & rep_clr) != '0) begin
          tbl_ready[t] = 0;
          tbl_spec[t] = '0;
        end
        tbl_spec[t] &= ~hit;
      end
      foreach (bus[b]) begin
        tbl_ready[key(bus[b].fp, bus[b].tag)] = 1;
        tbl_spec[key(bus[b].fp, bus[b].tag)] = bus[b].spec;
      end
      for (int i = 0; i < int'(width); i++) begin
        wh_core_pkg::iq_entry_t d;
        d = in.disp_entry[i];
        // A slot dropped by the kill or flush clears its destination too.
        if (!in.disp_valid[i] || !d.dst_valid) continue;
        tbl_ready[key(d.dst_fp, d.dst_tag)] = 0;
        tbl_spec[key(d.dst_fp, d.dst_tag)] = '0;
      end
      if (flush) begin
        foreach (tbl_spec[t]) tbl_spec[t] = '0;
      end
    end

    // ---- Records, blocks, divider hold, slot counter
    recs = keep;
    foreach (new_recs[r]) recs.push_back(new_recs[r]);
    foreach (block[p]) block[p] = nblock[p];
    div_hist[1] = div_hist[0];
    div_hist[0] = div_now;
    if (flush) n_flush_seen++;
    fdiv_hist[1] = fdiv_hist[0];
    fdiv_hist[0] = fdiv_now;
    // Result slots taken by the grants that issued; the flush leaves them (an issue squashed
    // or removed later keeps its slots); slots in the past are forgotten
    for (int p = 0; p < 2; p++) begin
      foreach (res_new[p][k]) res_taken[p][res_new[p][k]] = n_flush_seen;
      if (res_taken[p].exists(cyc)) res_taken[p].delete(cyc);
    end
    cyc++;
    slot_ctr = (slot_ctr + 1) % TB_SLOTS;
    replay_prev = replayed;

    // ---- Outputs of the next cycle: free count and performance events
    nx.free_count = (wh_core_pkg::IQ_IDX_BITS + 1)'(n_entries - n_start - n_disp + n_sure_free);
    begin
      int unsigned cnt;
      cnt = 0;
      for (int p = 0; p < TB_PORTS; p++) cnt += rf.valid[p];
      for (int p = 0; p < 2; p++) cnt += rf.is_pair[p] + rf.fp_is_pair[p];
      nx.perf.issued = 4'(cnt);
      nx.perf.fp_issued = 2'(rf.valid[TB_P6] + rf.valid[TB_P7]);
      nx.perf.pair_split = rf_split[0] || rf_split[1] || rf_split[2] || rf_split[3];
      nx.perf.pair_harmful_feedback = rf.fb_valid;
      if (in.ld_resolve.valid && in.ld_resolve.replay) begin
        nx.perf.replay_dcache_miss = in.ld_resolve.cause == wh_core_pkg::REPLAY_DCACHE_MISS;
        nx.perf.replay_bank_conflict = in.ld_resolve.cause == wh_core_pkg::REPLAY_BANK_CONFLICT;
        nx.perf.replay_dtlb_miss = in.ld_resolve.cause == wh_core_pkg::REPLAY_DTLB_MISS;
        nx.perf.replay_forward_fail = in.ld_resolve.cause == wh_core_pkg::REPLAY_FORWARD_FAIL;
      end
    end
    rf_split = nsplit;
    rf = nx;
  endfunction

  function void dump(string pfx);
    foreach (q[i]) begin
      $write("%s entry age %0d rob %0d port %0d pend %0b iss %0b pair %0b ", pfx, q[i].age,
             q[i].rob_idx, q[i].port, q[i].pending, q[i].issued, q[i].is_pair);
      for (int s = 0; s < 3; s++) begin
        $write("src %0s%0d/%0b/%0b ", q[i].src_fp[s] ? "f" : "x", q[i].src_tag[s],
               q[i].src_valid[s], q[i].src_ready[s]);
      end
      $display("link_wait %0d", q[i].link_wait);
    end
  endfunction

  // Compares the DUT's outputs of this cycle with the expectation; returns "" when equal.
  function string compare(tb_out_t d);
    for (int p = 0; p < TB_PORTS; p++) begin
      if (d.valid[p] !== rf.valid[p]) begin
        return $sformatf(
            "port %0d valid %0b (rob %0d), expected %0b (rob %0d)",
            p,
            d.valid[p],
            d.uop[p].rob_idx,
            rf.valid[p],
            rf.uop[p].rob_idx
        );
      end
      if (!rf.valid[p]) continue;
      if (d.uop[p] !== rf.uop[p]) begin
        return $sformatf(
            "port %0d uop rob %0d mask %h, expected rob %0d mask %h",
            p,
            d.uop[p].rob_idx,
            d.uop[p].br_mask,
            rf.uop[p].rob_idx,
            rf.uop[p].br_mask
        );
      end
      if (d.ld_spec[p] !== rf.ld_spec[p]) begin
        return $sformatf("port %0d ld_spec %b, expected %b", p, d.ld_spec[p], rf.ld_spec[p]);
      end
      if (p < 2) begin
        if (d.is_pair[p] !== rf.is_pair[p]) begin
          return $sformatf("lane %0d is_pair %0b, expected %0b", p, d.is_pair[p], rf.is_pair[p]);
        end
        if (rf.is_pair[p] && ((d.tail[p] !== rf.tail[p]) || (d.tail_link[p] !== rf.tail_link[p])))
        begin
          return $sformatf("lane %0d tail rob %0d, expected %0d", p, d.tail[p].rob_idx,
                           rf.tail[p].rob_idx);
        end
      end
      if (p >= TB_P6) begin
        if (d.fp_is_pair[p-TB_P6] !== rf.fp_is_pair[p-TB_P6]) begin
          return $sformatf(
              "port %0d fp_is_pair %0b, expected %0b",
              p,
              d.fp_is_pair[p-TB_P6],
              rf.fp_is_pair[p-TB_P6]
          );
        end
        if (rf.fp_is_pair[p-TB_P6] && ((d.fp_tail[p-TB_P6] !== rf.fp_tail[p-TB_P6]) ||
                                       (d.fp_tail_link[p-TB_P6] !== rf.fp_tail_link[p-TB_P6])))
        begin
          return $sformatf(
              "port %0d FP tail rob %0d link %b, expected rob %0d link %b",
              p,
              d.fp_tail[p-TB_P6].rob_idx,
              d.fp_tail_link[p-TB_P6],
              rf.fp_tail[p-TB_P6].rob_idx,
              rf.fp_tail_link[p-TB_P6]
          );
        end
      end
      if ((p == TB_P4) && (d.ld_slot !== rf.ld_slot)) begin
        return $sformatf("ld_slot %0d, expected %0d", d.ld_slot, rf.ld_slot);
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (!rf.valid[TB_P6+p] && (d.fp_is_pair[p] !== 1'b0)) begin
        return $sformatf("port %0d fp_is_pair without a valid issue", TB_P6 + p);
      end
    end
    if (d.free_count !== rf.free_count) begin
      return $sformatf("free_count %0d, expected %0d", d.free_count, rf.free_count);
    end
    if (d.fb_valid !== rf.fb_valid) begin
      return $sformatf("feedback valid %0b, expected %0b", d.fb_valid, rf.fb_valid);
    end
    if (rf.fb_valid && ((d.fb_ftq_idx !== rf.fb_ftq_idx) ||
                        (d.fb_ftq_offset !== rf.fb_ftq_offset))) begin
      return "feedback position differs";
    end
    if (d.perf !== rf.perf) begin
      return $sformatf("perf %h, expected %h", d.perf, rf.perf);
    end
    return "";
  endfunction
endclass
