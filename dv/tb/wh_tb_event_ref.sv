// wh_tb_event_ref: the bench's own figure of every performance event of the registers
// chapter, for the counter rounds of a program (the pmu_events program), computed from
// what the bench sees outside the performance monitor: the commit trace and, where the
// trace cannot see an event, the unit interfaces inside wh_core (fetch, allocation,
// issue, branch, wakeup, TLB, page-walk, D-cache and bus-request interfaces). Neither
// the units' event records nor the monitor are read.
// Windows: a round opens when the trace retires `csrw mcountinhibit, zero` (csrrw, rs1
// and rd x0) and closes when it retires `csrs mcountinhibit, rs1` (csrrs, rs1 not x0,
// rd x0); the program's rounds do nothing else to mcountinhibit. An event of a unit
// interface in cycle e is aligned with the trace record of commit cycle e (two cycles
// later); events within EDGE cycles of a window's ends, or of a change of privilege,
// may be counted or not by the monitor (its inputs are registered once or twice and
// the write of mcountinhibit takes effect around the writer's commit), so each round
// keeps two figures per privilege: lo (certainly in the window, privilege certain) and
// hi (possibly in it; events of uncertain privilege count for every filter). Retirement
// events carry the privilege of their trace record.
// F and D events: 94 (FP issued) and 95 (FP pairs formed) from the issue and allocation
// interfaces, 98 (F and D retired) from the trace; 96 and 97 have no independent figure.
// check() reads the program's results (wh_pmu_ev: the number of rounds, then for each
// round and counter 3..10 the mhpmevent value written and the counter value read) from
// the reference model's memory and compares each counter with its figure under the
// event's rule (see rule_of()); it prints the table and returns the first mismatch.
module wh_tb_event_ref #(
  parameter int unsigned W = 4,
  parameter int unsigned NROB = 128,
  parameter int unsigned NMSHR = 8
) (
  input logic                                clk,
  input logic                                rst_n,
  // Commit trace
  input logic [3:0]                          tr_valid,
  input logic [3:0][31:0]                    tr_insn,
  input logic [3:0][63:0]                    tr_pc,
  input logic [1:0]                          tr_priv,
  input logic                                tr_trap_valid,
  input logic                                tr_trap_interrupt,
  input logic                                tr_trap_debug,
  input logic [1:0]                          tr_trap_priv,
  // Instruction buffer to decode
  input logic [W-1:0]                        fetch_valid,
  input logic                                fetch_ready,
  // Dispatch into the issue queue and the ROB, retirement
  input logic [W-1:0]                        iq_valid,
  input wh_core_pkg::iq_entry_t [W-1:0]      iq_entry,
  input logic                                iq_pend_tail_valid,
  input logic                                iq_pend_release,
  input logic [wh_core_pkg::IQ_IDX_BITS:0]   iq_free,
  input logic [wh_core_pkg::ROB_IDX_BITS:0]  rob_free,
  input logic [wh_core_pkg::LQ_IDX_BITS:0]   lq_free,
  input logic [wh_core_pkg::SQ_IDX_BITS:0]   sq_free,
  input logic [W-1:0]                        rob_valid,
  input wh_core_pkg::rob_entry_t [W-1:0]     rob_entry,
  input wh_core_pkg::rob_ptr_t               rob_tail,
  input wh_core_pkg::commit_slot_t [W-1:0]   commit_slot,
  // Issue (RF stage), pair feedback, load resolution and store-set holds
  input logic [wh_core_pkg::NUM_PORTS-1:0]   iss_valid,
  input wh_core_pkg::exe_uop_t [wh_core_pkg::NUM_PORTS-1:0] iss_uop,
  input logic [1:0]                          iss_is_pair,
  input logic [1:0]                          iss_fp_is_pair,
  input logic                                mop_feedback_valid,
  input wh_core_pkg::ld_resolve_t            ld_resolve,
  input wh_core_pkg::stset_hold_t [wh_cfg_pkg::MAX_DECODE_WIDTH-1:0] stset_hold,
  // Branch resolution and kill, flush at commit
  input wh_core_pkg::br_resolve_t [1:0]      br_resolve,
  input wh_core_pkg::br_kill_t               br_kill,
  input logic                                flush_valid,
  input wh_core_pkg::flush_kind_e            flush_kind,
  input logic [63:0]                         flush_pc,
  // I-cache fetch port (demand misses during a restart)
  input logic                                ic_resp_miss,
  input logic                                ic_req_kill,
  // TLB ports
  input logic                                itlb_req_valid,
  input logic [63:0]                         itlb_req_vaddr,
  input logic                                itlb_resp_valid,
  input logic                                itlb_resp_miss,
  input logic                                dtlb_req_valid,
  input logic [63:0]                         dtlb_req_vaddr,
  input logic                                dtlb_resp_valid,
  input logic                                dtlb_resp_miss,
  // Page-walk port into the D-cache
  input logic                                ptw_req_valid,
  input logic                                ptw_req_ready,
  input wh_core_pkg::paddr_t                 ptw_req_paddr,
  input logic                                ptw_req_cas,
  input logic                                ptw_req_walker,
  input logic                                ptw_resp_valid,
  input logic                                ptw_resp_walker,
  input logic [63:0]                         ptw_resp_data,
  input logic                                ptw_resp_err,
  // D-cache load pipeline and store drain
  input wh_core_pkg::paddr_t                 dl_s4_paddr,
  input logic                                dl_s4_kill,
  input logic                                dl_resp_valid,
  input logic                                dl_resp_miss,
  input wh_core_pkg::mshr_idx_t              dl_resp_mshr,
  input logic                                dl_resp_replay,
  input wh_core_pkg::replay_cause_e          dl_resp_cause,
  input logic                                dl_refill_valid,
  input wh_core_pkg::mshr_idx_t              dl_refill_mshr,
  input logic                                ds_req_valid,
  input logic                                ds_req_ready,
  input wh_core_pkg::paddr_t                 ds_req_paddr,
  // Bus requests of the I-cache and the D-cache (before the bus interface unit)
  input logic                                im_rd_valid,
  input logic                                im_rd_ready,
  input logic                                im_rd_line,
  input logic                                im_rd_id,
  input logic                                dm_rd_valid,
  input logic                                dm_rd_ready,
  input logic                                dm_rd_line,
  input logic [3:0]                          dm_rd_id,
  input wh_core_pkg::paddr_t                 dm_rd_addr,
  input logic                                dm_rresp_valid,
  input logic                                dm_rresp_last,
  input logic [3:0]                          dm_rresp_id,
  input logic                                dm_wr_valid,
  input logic                                dm_wr_ready,
  input logic                                dm_wr_line
);
  import wh_tb_pkg::*;
  import wh_model_pkg::*;

  // Cycles around a window's end or a privilege change whose events are uncertain
  localparam int unsigned EDGE = 5;
  // Trace records lag the commit cycle by two cycles
  localparam int unsigned TRACE_LAG = 2;
  localparam int unsigned NEV = 71;
  localparam int unsigned FIRST_FP_EVENT = 94;
  localparam int unsigned MAXR = 32;
  localparam int unsigned NMODE = 5;  // U, S, (2 unused), M, unknown
  localparam int unsigned MODE_UNKNOWN = 4;
  localparam int unsigned RESTART_TARGET = 14;
  localparam int unsigned STORE_LOOK = 32;

  // The registers chapter's event numbers, dense index k = position in this list
  localparam int unsigned EVENTS[NEV] = '{
      0,
      1,
      2,
      3,
      4,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      15,
      16,
      17,
      18,
      19,
      20,
      21,
      22,
      23,
      24,
      25,
      28,
      29,
      30,
      31,
      32,
      33,
      34,
      35,
      36,
      37,
      40,
      41,
      42,
      43,
      48,
      49,
      50,
      51,
      56,
      57,
      58,
      59,
      60,
      61,
      64,
      65,
      66,
      67,
      68,
      69,
      80,
      81,
      82,
      83,
      84,
      85,
      88,
      89,
      90,
      91,
      92,
      93,
      94,
      95,
      96,
      97,
      98,
      255
  };

  // Comparison rules
  typedef enum int unsigned {
    R_ZERO,      // the counter must read 0
    R_BOUNDED,   // lo <= counted <= hi
    R_LOWER,     // counted >= lo (the event also counts what no interface shows)
    R_UPPER,     // counted <= hi (the figure includes cases the event does not count)
    R_SUM,       // compared as a group: 82 + 83 + 84 + 85 against 80 - 81
    R_NONE       // no independent figure (see the test plan)
  } rule_e;

  function automatic int index_of(int unsigned ev);
    for (int k = 0; k < NEV; k++) if (EVENTS[k] == ev) return k;
    return -1;
  endfunction

  function automatic rule_e rule_of(int unsigned ev);
    case (ev)
      0: return R_ZERO;
      1, 2, 3, 4, 8, 9, 18, 20, 21, 22, 23, 28, 29, 30, 31, 32, 34, 36, 40, 41, 42, 43, 48,
      49, 64, 65, 66, 67, 68, 69, 80, 81, 88, 89, 90, 91, 92, 93, 94, 95, 98:
      return R_BOUNDED;
      16, 25, 37: return R_LOWER;
      51, 56, 57, 58, 59: return R_UPPER;
      82, 83, 84, 85: return R_SUM;
      default: return R_NONE;
    endcase
  endfunction

  function automatic string rule_name(rule_e r);
    case (r)
      R_ZERO: return "zero";
      R_BOUNDED: return "lo<=c<=hi";
      R_LOWER: return "c>=lo";
      R_UPPER: return "c<=hi";
      R_SUM: return "sum 82..85";
      default: return "no figure";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle counts seen at the unit interfaces (cycle e)
  // ---------------------------------------------------------------------------
  typedef longint unsigned cnt_t[NEV];

  bit              pair_tail_of[NROB];
  // Restart measurement (registers chapter, "Misprediction restarts")
  bit              after_kill[NROB];
  bit              rs_active;
  longint unsigned rs_begin;
  longint unsigned now;
  // MSHRs seen busy (a miss response or refill request names them, a refill frees them)
  bit              mshr_busy[NMSHR];
  bit              mshr_line_known[NMSHR];
  bit              mshr_last_beat[NMSHR];
  logic [wh_core_pkg::PADDR_BITS-7:0]     mshr_line[NMSHR];
  // Store drains of the last STORE_LOOK cycles whose line had no refill outstanding
  logic [wh_core_pkg::PADDR_BITS-7:0]     st_line_q[$];
  longint unsigned st_time_q[$];
  // Page walks: per walker, the level reached and the VPN parts read
  int unsigned     walk_level[2];
  logic [8:0]      walk_vpn[2][3];
  bit              walk_cas[2];
  // Recently requested VPNs of each TLB port (instruction 0, data 1)
  logic [26:0]     tlb_vpn_q[2][$];

  longint unsigned unit_now[NEV];
  // Counts that may or may not be the event's (they enter hi only)
  longint unsigned unit_amb[NEV];

  function automatic int unsigned rob_index(wh_core_pkg::rob_ptr_t p, int unsigned s);
    int unsigned i;
    i = int'(p[wh_core_pkg::ROB_IDX_BITS-1:0]) + s;
    if (i >= NROB) i -= NROB;
    return i;
  endfunction

  function automatic bit vpn_match(logic [26:0] vpn, int unsigned levels, logic [8:0] parts[3]);
    if (levels >= 1 && vpn[26:18] != parts[0]) return 1'b0;
    if (levels >= 2 && vpn[17:9] != parts[1]) return 1'b0;
    if (levels >= 3 && vpn[8:0] != parts[2]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void note_vpn(int port, logic [63:0] va);
    logic [26:0] v;
    v = va[38:12];
    foreach (tlb_vpn_q[port][i]) if (tlb_vpn_q[port][i] == v) return;
    tlb_vpn_q[port].push_back(v);
    if (tlb_vpn_q[port].size() > 64) void'(tlb_vpn_q[port].pop_front());
  endfunction

  task automatic unit_cycle();
    longint unsigned n;
    if (!rst_n) begin
      foreach (unit_now[k]) unit_now[k] = 0;
      foreach (unit_amb[k]) unit_amb[k] = 0;
      rs_active = 1'b0;
      rs_pend.delete();
      miss_times.delete();
      foreach (free_short[i]) free_short[i] = 0;
      foreach (mshr_busy[m]) begin
        mshr_busy[m] = 1'b0;
        mshr_line_known[m] = 1'b0;
        mshr_last_beat[m] = 1'b0;
      end
      st_line_q.delete();
      st_time_q.delete();
      walk_level = '{0, 0};
      walk_cas = '{1'b0, 1'b0};
      tlb_vpn_q[0].delete();
      tlb_vpn_q[1].delete();
      now = 0;
    end else begin
      now++;
      foreach (unit_now[k]) unit_now[k] = 0;
      foreach (unit_amb[k]) unit_amb[k] = 0;
      unit_now[index_of(1)] = 1;
      unit_now[index_of(80)] = 64'(W);
      // 3: grants on the eight ports, a pair two (an integer pair on P0 or P1, an FP pair
      // on P6 or P7), at most 12
      n = 0;
      for (int p = 0; p < wh_core_pkg::NUM_PORTS; p++) begin
        if (iss_valid[p]) n++;
        if (p < 2 && iss_valid[p] && iss_is_pair[p]) n++;
        if (p >= int'(wh_core_pkg::PORT_FP0) && iss_valid[p] &&
            iss_fp_is_pair[p-int'(wh_core_pkg::PORT_FP0)]) begin
          n++;
        end
      end
      unit_now[index_of(3)] = (n > 12) ? 12 : n;
      // 4: no instruction handed from the instruction buffer to decode
      unit_now[index_of(4)] = (|fetch_valid && fetch_ready) ? 0 : 1;
      // 8: pairs written as one IQ entry, a pending pair when its tail completes it
      n = 0;
      for (int s = 0; s < W; s++) begin
        if (iq_valid[s] && iq_entry[s].is_pair && !iq_entry[s].pending) n++;
      end
      if (iq_pend_tail_valid) n++;
      unit_now[index_of(8)] = n;
      // 94: FP instructions issued on P6 and P7 (a pair counts one)
      unit_now[index_of(94)] = 64'(iss_valid[wh_core_pkg::PORT_FP0]) +
          64'(iss_valid[wh_core_pkg::PORT_FP1]);
      // 95: FP pairs written as one IQ entry; a pending pair completed by its tail may
      // be an FP pair or not (the completion does not show the class)
      n = 0;
      for (int s = 0; s < W; s++) begin
        if (iq_valid[s] && iq_entry[s].is_pair && iq_entry[s].dst_fp && !iq_entry[s].pending) n++;
      end
      unit_now[index_of(95)] = n;
      if (iq_pend_tail_valid) unit_amb[index_of(95)] = 1;
      // Pair tails written into the ROB (for 9 at retirement)
      for (int s = 0; s < W; s++) begin
        if (rob_valid[s]) pair_tail_of[rob_index(rob_tail, s)] = rob_entry[s].pair_tail;
      end
      unit_now[index_of(18)] = mop_feedback_valid ? 1 : 0;
      // 20..23: load resolutions that replay, by cause
      if (ld_resolve.valid && ld_resolve.replay) begin
        case (ld_resolve.cause)
          wh_core_pkg::REPLAY_DCACHE_MISS: unit_now[index_of(20)] = 1;
          wh_core_pkg::REPLAY_BANK_CONFLICT: unit_now[index_of(21)] = 1;
          wh_core_pkg::REPLAY_DTLB_MISS: unit_now[index_of(22)] = 1;
          wh_core_pkg::REPLAY_FORWARD_FAIL: unit_now[index_of(23)] = 1;
          default: ;
        endcase
      end
      n = 0;
      foreach (stset_hold[s]) if (stset_hold[s].valid) n++;
      unit_now[index_of(25)] = n;
      // 28, 29: I-cache line requests to the bus, demand (id 0) and prefetch (id 1)
      if (im_rd_valid && im_rd_ready && im_rd_line) begin
        unit_now[index_of(im_rd_id?29 : 28)] = 1;
      end
      // 30, 32, 36: D-cache line refills and write-backs, uncached accesses
      if (dm_rd_valid && dm_rd_ready && dm_rd_line) unit_now[index_of(30)] = 1;
      if (dm_wr_valid && dm_wr_ready && dm_wr_line) unit_now[index_of(32)] = 1;
      n = 0;
      if (dm_rd_valid && dm_rd_ready && !dm_rd_line) n++;
      if (dm_wr_valid && dm_wr_ready && !dm_wr_line) n++;
      unit_now[index_of(36)] = n;
      secondary_misses();
      // 34: a load not killed answered with a bank-conflict replay (a killed one: hi)
      if (dl_resp_valid && dl_resp_replay &&
          dl_resp_cause == wh_core_pkg::REPLAY_BANK_CONFLICT) begin
        if (dl_s4_kill) unit_amb[index_of(34)] = 1;
        else unit_now[index_of(34)] = 1;
      end
      // 40, 41: miss responses of the TLB ports; 42, 43: walks
      if (itlb_req_valid) note_vpn(0, itlb_req_vaddr);
      if (dtlb_req_valid) note_vpn(1, dtlb_req_vaddr);
      unit_now[index_of(40)] = (itlb_resp_valid && itlb_resp_miss) ? 1 : 0;
      unit_now[index_of(41)] = (dtlb_resp_valid && dtlb_resp_miss) ? 1 : 0;
      page_walks();
      // 48, 49, 51: resolutions, kills, taken transfers that mispredicted
      n = 0;
      for (int i = 0; i < 2; i++) if (br_resolve[i].valid) n++;
      unit_now[index_of(48)] = n;
      unit_now[index_of(49)] = br_kill.valid ? 1 : 0;
      n = 0;
      for (int i = 0; i < 2; i++) begin
        if (br_resolve[i].valid && br_resolve[i].taken && br_resolve[i].mispredict) n++;
      end
      unit_now[index_of(51)] = n;
      unit_now[index_of(67)] = flush_valid ? 1 : 0;
      // 16 (lower bound): pending heads released without their tail
      unit_now[index_of(16)] = iq_pend_release ? 1 : 0;
      restarts();
      dispatch_shortage();
    end
  endtask

  // 31 (D-cache chapter, load responses): a load not killed in P4 answered resp_miss for
  // an MSHR that was already allocated (lo); the same answer to a killed load, and a
  // store drain accepted while an MSHR holds its line or an MSHR of unknown line is
  // busy, or whose line's refill request follows within STORE_LOOK cycles (a store may
  // allocate, and later stores merge, before the bus request shows the line), count in
  // hi only: the store pipeline's merge decision is not on an interface. An MSHR is
  // allocated by a load's primary miss (line = s4_paddr) or seen at its bus request (id
  // = MSHR); it is free after the refill pulse that follows its last beat (the final
  // pulse; an early-restart pulse comes before it).
  task automatic secondary_misses();
    logic [wh_core_pkg::PADDR_BITS-7:0] l;
    bit                                 amb;
    int unsigned                        m;
    if (dl_resp_valid && dl_resp_miss) begin
      m = int'(dl_resp_mshr);
      if (mshr_busy[m]) begin
        if (dl_s4_kill) unit_amb[index_of(31)] += 1;
        else unit_now[index_of(31)] += 1;
      end else if (!dl_s4_kill) begin
        mshr_busy[m] = 1'b1;
        mshr_line_known[m] = 1'b1;
        mshr_line[m] = dl_s4_paddr[wh_core_pkg::PADDR_BITS-1:6];
      end
    end
    if (ds_req_valid && ds_req_ready) begin
      l = ds_req_paddr[wh_core_pkg::PADDR_BITS-1:6];
      amb = 1'b0;
      for (int i = 0; i < NMSHR; i++) begin
        if (mshr_busy[i] && (!mshr_line_known[i] || mshr_line[i] == l)) amb = 1'b1;
      end
      if (amb) begin
        unit_amb[index_of(31)] += 1;
      end else begin
        st_line_q.push_back(l);
        st_time_q.push_back(now);
      end
    end
    while (st_time_q.size() > 0 && st_time_q[0] + 64'(STORE_LOOK) < now) begin
      void'(st_line_q.pop_front());
      void'(st_time_q.pop_front());
    end
    if (dm_rd_valid && dm_rd_ready && dm_rd_line && int'(dm_rd_id) < NMSHR) begin
      longint unsigned same;
      m = int'(dm_rd_id);
      mshr_busy[m] = 1'b1;
      mshr_line_known[m] = 1'b1;
      mshr_line[m] = dm_rd_addr[wh_core_pkg::PADDR_BITS-1:6];
      same = 0;
      for (int i = st_line_q.size() - 1; i >= 0; i--) begin
        if (st_line_q[i] == dm_rd_addr[wh_core_pkg::PADDR_BITS-1:6]) begin
          same++;
          st_line_q.delete(i);
          st_time_q.delete(i);
        end
      end
      if (same > 1) unit_amb[index_of(31)] += same - 1;
    end
    if (dm_rresp_valid && dm_rresp_last && int'(dm_rresp_id) < NMSHR) begin
      mshr_last_beat[int'(dm_rresp_id)] = 1'b1;
    end
    if (dl_refill_valid && mshr_last_beat[int'(dl_refill_mshr)]) begin
      mshr_busy[int'(dl_refill_mshr)] = 1'b0;
      mshr_line_known[int'(dl_refill_mshr)] = 1'b0;
      mshr_last_beat[int'(dl_refill_mshr)] = 1'b0;
    end
  endtask

  // 42, 43: a walk starts with the walker's first PTE read (no page-walk cache, every
  // walk reads from the root; compare-and-set writes belong to the walk). When its
  // last PTE (a leaf, an invalid PTE or a bus error) answers, the VPN parts it read
  // (the index bits of each PTE address, Sv39) are matched against the pages recently
  // requested on each TLB port: instruction, data, or both or neither (hi of each).
  task automatic page_walks();
    int w;
    if (ptw_req_valid && ptw_req_ready) begin
      w = int'(ptw_req_walker);
      if (ptw_req_cas) begin
        walk_cas[w] = 1'b1;
      end else begin
        if (walk_level[w] < 3) walk_vpn[w][walk_level[w]] = ptw_req_paddr[11:3];
        walk_level[w]++;
      end
    end
    if (ptw_resp_valid) begin
      w = int'(ptw_resp_walker);
      if (walk_cas[w]) begin
        walk_cas[w] = 1'b0;
      end else if (ptw_resp_err || !ptw_resp_data[0] || ptw_resp_data[1] || ptw_resp_data[3] ||
                   walk_level[w] >= 3) begin
        bit is_i;
        bit is_d;
        is_i = 1'b0;
        is_d = 1'b0;
        foreach (tlb_vpn_q[0][i]) begin
          if (vpn_match(tlb_vpn_q[0][i], walk_level[w], walk_vpn[w])) is_i = 1'b1;
        end
        foreach (tlb_vpn_q[1][i]) begin
          if (vpn_match(tlb_vpn_q[1][i], walk_level[w], walk_vpn[w])) is_d = 1'b1;
        end
        if (is_i && !is_d) unit_now[index_of(42)] += 1;
        else if (is_d && !is_i) unit_now[index_of(43)] += 1;
        else begin
          unit_amb[index_of(42)] += 1;
          unit_amb[index_of(43)] += 1;
        end
        walk_level[w] = 0;
      end
    end
  endtask

  // 88..93: a restart begins in the kill cycle and ends at the first issue record of an
  // instruction dispatched after it; a new kill replaces it, a flush at commit abandons
  // it (also in the cycle it would end). It is a miss restart when the I-cache fetch port
  // answers a live request with a miss, or the ITLB port misses, during it. The monitor
  // sees those as event records one or two cycles later, so a miss within
  // MISS_SLACK cycles of either end leaves the class open: such a restart counts in hi
  // of both classes, and is emitted MISS_SLACK cycles after its end.
  localparam int unsigned MISS_SLACK = 2;
  typedef struct {
    longint unsigned begin_t;
    longint unsigned end_t;
  } restart_rec_t;
  restart_rec_t    rs_pend[$];
  longint unsigned miss_times[$];

  task automatic restarts();
    bit done;
    if ((ic_resp_miss && !ic_req_kill) || (itlb_resp_valid && itlb_resp_miss)) begin
      miss_times.push_back(now);
    end
    while (miss_times.size() > 0 && miss_times[0] + 64'd4096 < now) void'(miss_times.pop_front());
    if (flush_valid) begin
      rs_active = 1'b0;
    end else if (br_kill.valid) begin
      foreach (after_kill[i]) after_kill[i] = 1'b0;
      rs_active = 1'b1;
      rs_begin = now;
    end else if (rs_active) begin
      done = 1'b0;
      for (int p = 0; p < wh_core_pkg::NUM_PORTS; p++) begin
        if (iss_valid[p] && after_kill[iss_uop[p].rob_idx]) done = 1'b1;
      end
      for (int s = 0; s < W; s++) begin
        if (iq_valid[s]) after_kill[iq_entry[s].head.rob_idx] = 1'b1;
      end
      if (done) begin
        restart_rec_t rec;
        rs_active = 1'b0;
        rec.begin_t = rs_begin;
        rec.end_t = now;
        rs_pend.push_back(rec);
      end
    end
    while (rs_pend.size() > 0 && rs_pend[0].end_t + 64'(MISS_SLACK) <= now) begin
      restart_rec_t    rec;
      longint unsigned len;
      bit              certain;
      bit              possible;
      rec = rs_pend.pop_front();
      len = rec.end_t - rec.begin_t;
      certain = 1'b0;
      possible = 1'b0;
      foreach (miss_times[i]) begin
        if (miss_times[i] + 64'(MISS_SLACK) >= rec.begin_t &&
            miss_times[i] <= rec.end_t + 64'(MISS_SLACK)) begin
          possible = 1'b1;
        end
        if (miss_times[i] >= rec.begin_t + 64'(MISS_SLACK) &&
            miss_times[i] + 64'(MISS_SLACK) <= rec.end_t) begin
          certain = 1'b1;
        end
      end
      if (certain || !possible) begin
        unit_now[index_of(certain?91 : 88)] += 1;
        unit_now[index_of(certain?92 : 89)] += len;
        unit_now[index_of(certain?93 : 90)] += (len > 64'(RESTART_TARGET)) ? 1 : 0;
      end else begin
        unit_amb[index_of(88)] += 1;
        unit_amb[index_of(89)] += len;
        unit_amb[index_of(90)] += (len > 64'(RESTART_TARGET)) ? 1 : 0;
        unit_amb[index_of(91)] += 1;
        unit_amb[index_of(92)] += len;
        unit_amb[index_of(93)] += (len > 64'(RESTART_TARGET)) ? 1 : 0;
      end
    end
  endtask

  // 56..59 (upper bounds): a dispatch stall on the ROB, IQ, LQ or SQ needs that
  // resource's free count below the group's need (at most W) in that cycle; the bound
  // takes the cycles in which the count was below W in the cycle or one of the two
  // before (the count reaches rename through registers)
  logic [3:0] free_short[3];
  task automatic dispatch_shortage();
    free_short[2] = free_short[1];
    free_short[1] = free_short[0];
    free_short[0][0] = 32'(rob_free) < W;
    free_short[0][1] = 32'(iq_free) < W;
    free_short[0][2] = 32'(lq_free) < W;
    free_short[0][3] = 32'(sq_free) < W;
    for (int i = 0; i < 4; i++) begin
      if (free_short[0][i] || free_short[1][i] || free_short[2][i]) begin
        unit_now[index_of(56+i)] = 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trace: retirement events, windows and privilege (trace cycle t, commit t-2)
  // ---------------------------------------------------------------------------
  localparam int unsigned HIST = 2 * EDGE + 1;
  localparam int unsigned ULAG = TRACE_LAG + EDGE;

  // Unit events delayed by TRACE_LAG + EDGE, trace events by EDGE
  longint unsigned unit_dly[ULAG][NEV];
  longint unsigned amb_dly[ULAG][NEV];
  longint unsigned tr_dly[EDGE][NEV];
  int unsigned     tr_mode_dly[EDGE];
  int unsigned     tr_trap_mode_dly[EDGE];
  bit              open_hist[HIST];       // [0] newest
  int unsigned     mode_hist[HIST];
  longint unsigned commit_dly[TRACE_LAG]; // pair tails retired (commit slots)
  longint unsigned commit_n_dly[TRACE_LAG];
  bit              win_open;
  int unsigned     cur_mode;
  bit              serial_valid;
  logic [63:0]     serial_next_pc;
  int              rounds;                // windows opened so far
  longint unsigned acc_lo[MAXR][NMODE][NEV];
  longint unsigned acc_hi[MAXR][NMODE][NEV];
  longint unsigned commit_mismatch;
  string           bench_error;

  // Loads and stores, FP loads and stores (FLW, FLD, FSW, FSD and the RVC FP forms)
  // among them
  function automatic bit is_load(logic [31:0] i);
    if (i[1:0] == 2'b11) return i[6:0] == 7'h03 || i[6:0] == 7'h07;
    return (i[1:0] == 2'b00 && i[15:13] inside {3'b001, 3'b010, 3'b011}) ||
        (i[1:0] == 2'b10 && i[15:13] == 3'b001) ||
        (i[1:0] == 2'b10 && i[15:13] inside {3'b010, 3'b011} && i[11:7] != 5'd0);
  endfunction

  function automatic bit is_store(logic [31:0] i);
    if (i[1:0] == 2'b11) return i[6:0] == 7'h23 || i[6:0] == 7'h2F || i[6:0] == 7'h27;
    return (i[1:0] == 2'b00 && i[15:13] inside {3'b101, 3'b110, 3'b111}) ||
        (i[1:0] == 2'b10 && i[15:13] inside {3'b101, 3'b110, 3'b111});
  endfunction

  // F and D instructions (event 98): LOAD-FP, STORE-FP, the fused multiply-add forms,
  // OP-FP and the RVC FP loads and stores; the fflags, frm and fcsr accesses are Zicsr
  // instructions and do not count
  function automatic bit is_fp_insn(logic [31:0] i);
    if (i[1:0] == 2'b11) return i[6:0] inside {7'h07, 7'h27, 7'h43, 7'h47, 7'h4B, 7'h4F, 7'h53};
    return i[1:0] inside {2'b00, 2'b10} && i[15:13] inside {3'b001, 3'b101};
  endfunction

  // Instructions after which the ROB flushes and refetches the next one: CSR accesses,
  // FENCE, FENCE.I, SFENCE.VMA, WFI (the ROB chapter's serializing instructions)
  function automatic bit is_serializing(logic [31:0] i);
    if (i[1:0] != 2'b11) return 1'b0;
    if (i[6:0] == 7'h0F) return 1'b1;
    if (i[6:0] != 7'h73) return 1'b0;
    if (i[14:12] != 3'b000) return 1'b1;
    return i[31:25] == 7'h09 || i == 32'h1050_0073;
  endfunction

  function automatic bit is_xret(logic [31:0] i);
    return i == 32'h3020_0073 || i == 32'h1020_0073 || i == 32'h7b20_0073;
  endfunction

  function automatic bit is_open(logic [31:0] i);
    return i == 32'h3200_1073;
  endfunction

  function automatic bit is_close(logic [31:0] i);
    return i[31:20] == 12'h320 && i[14:12] == 3'b010 && i[19:15] != 5'd0 && i[11:7] == 5'd0 &&
        i[6:0] == 7'h73;
  endfunction

  task automatic trace_cycle();
    longint unsigned tr_now[NEV];
    longint unsigned n_ret;
    int unsigned     tr_mode;
    if (!rst_n) begin
      foreach (unit_dly[d, k]) unit_dly[d][k] = 0;
      foreach (amb_dly[d, k]) amb_dly[d][k] = 0;
      foreach (tr_dly[d, k]) tr_dly[d][k] = 0;
      foreach (tr_mode_dly[d]) tr_mode_dly[d] = 3;
      foreach (tr_trap_mode_dly[d]) tr_trap_mode_dly[d] = 3;
      foreach (open_hist[h]) open_hist[h] = 1'b0;
      foreach (mode_hist[h]) mode_hist[h] = 3;
      foreach (commit_dly[d]) commit_dly[d] = 0;
      foreach (commit_n_dly[d]) commit_n_dly[d] = 0;
      win_open = 1'b0;
      cur_mode = 3;
      serial_valid = 1'b0;
      rounds = 0;
      commit_mismatch = 0;
      bench_error = "";
    end else begin
      // Retirement events of this trace record (commit cycle t-2)
      foreach (tr_now[k]) tr_now[k] = 0;
      n_ret = 0;
      tr_mode = int'(tr_priv);
      for (int s = 0; s < 4; s++) begin
        if (tr_valid[s]) begin
          n_ret++;
          if (is_load(tr_insn[s])) tr_now[index_of(68)] += 1;
          if (is_fp_insn(tr_insn[s])) tr_now[index_of(98)] += 1;
          if (is_store(tr_insn[s])) tr_now[index_of(69)] += 1;
          if (is_open(tr_insn[s])) begin
            win_open = 1'b1;
            rounds++;
            if (debug_event >= 0) $display("tb: event window %0d opens at %0d", rounds - 1, now);
          end
          if (is_close(tr_insn[s])) win_open = 1'b0;
          if (is_serializing(tr_insn[s])) begin
            serial_valid = 1'b1;
            serial_next_pc = tr_pc[s] + 4;
          end
        end
      end
      tr_now[index_of(2)] = n_ret;
      tr_now[index_of(81)] = n_ret;
      if (tr_trap_valid && tr_trap_interrupt) tr_now[index_of(66)] = 1;
      if (tr_trap_valid && !tr_trap_interrupt && !tr_trap_debug) tr_now[index_of(65)] = 1;
      // Pair tails among the slots retired in the same commit cycle
      tr_now[index_of(9)] = commit_dly[TRACE_LAG-1];
      if (commit_n_dly[TRACE_LAG-1] != n_ret) commit_mismatch++;
      for (int d = TRACE_LAG - 1; d > 0; d--) begin
        commit_dly[d] = commit_dly[d-1];
        commit_n_dly[d] = commit_n_dly[d-1];
      end
      commit_dly[0] = 0;
      commit_n_dly[0] = 0;
      for (int s = 0; s < W; s++) begin
        if (commit_slot[s].valid) begin
          commit_n_dly[0]++;
          if (pair_tail_of[commit_slot[s].rob_idx]) commit_dly[0]++;
        end
      end
      // Privilege in force after this record: the trap's target, the retired slots'
      // privilege, unknown after an xRET until the next record shows it
      if (tr_trap_valid) begin
        cur_mode = int'(tr_trap_priv);
      end else if (n_ret > 0) begin
        cur_mode = int'(tr_priv);
        for (int s = 0; s < 4; s++) if (tr_valid[s] && is_xret(tr_insn[s])) cur_mode = MODE_UNKNOWN;
      end
      // History: [0] is this record, [EDGE] the centre
      for (int h = HIST - 1; h > 0; h--) begin
        open_hist[h] = open_hist[h-1];
        mode_hist[h] = mode_hist[h-1];
      end
      open_hist[0] = win_open;
      mode_hist[0] = cur_mode;
      // Ordering-violation flushes: a refetch flush that is not the one after a retired
      // serializing instruction (the flush follows that commit by a cycle, the trace by
      // three, so the unit event is classified when it leaves its delay line)
      // A trap is counted in its target privilege: the privilege changes at the end of
      // the trap stage, and the monitor registers the privilege of the next cycle
      accumulate(tr_now, tr_mode, tr_trap_valid ? int'(tr_trap_priv) : tr_mode);
    end
  endtask

  // +ev_debug=<event>: prints every count of that event that enters a window
  int debug_event;
  initial if (!$value$plusargs("ev_debug=%d", debug_event)) debug_event = -1;

  // One cycle: the unit interfaces first, then the trace record and the delay lines
  always @(posedge clk) begin
    unit_cycle();
    trace_cycle();
  end

  // Moves the delay lines one cycle and adds the centre cycle's events to the round.
  task automatic accumulate(longint unsigned tr_now[NEV], int unsigned tr_mode,
                            int unsigned trap_mode);
    longint unsigned u[NEV];
    longint unsigned t[NEV];
    longint unsigned a[NEV];
    int unsigned     tm;
    int unsigned     ttm;
    bit              lo_in;
    bit              hi_in;
    bit              t_lo;
    bit              t_hi;
    int unsigned     m;
    int              r;
    // Unit events: oldest of the delay line
    u = unit_dly[ULAG-1];
    a = amb_dly[ULAG-1];
    for (int d = ULAG - 1; d > 0; d--) begin
      unit_dly[d] = unit_dly[d-1];
      amb_dly[d] = amb_dly[d-1];
    end
    unit_dly[0] = unit_now;
    amb_dly[0] = unit_amb;
    // Trace events of the centre record
    t = tr_dly[EDGE-1];
    tm = tr_mode_dly[EDGE-1];
    ttm = tr_trap_mode_dly[EDGE-1];
    for (int d = EDGE - 1; d > 0; d--) begin
      tr_dly[d] = tr_dly[d-1];
      tr_mode_dly[d] = tr_mode_dly[d-1];
      tr_trap_mode_dly[d] = tr_trap_mode_dly[d-1];
    end
    tr_dly[0] = tr_now;
    tr_mode_dly[0] = tr_mode;
    tr_trap_mode_dly[0] = trap_mode;
    // 64: refetch flushes leaving the delay line, classified against the trace
    if (u[index_of(
            67
        )] != 0 && flush_kind_q[ULAG-1] == wh_core_pkg::FLUSH_REFETCH &&
            !(serial_valid && flush_pc_q[ULAG-1] == serial_next_pc)) begin
      u[index_of(64)] = 1;
    end
    u[index_of(37)] = u[index_of(64)];
    lo_in = 1'b1;
    hi_in = 1'b0;
    m = mode_hist[0];
    foreach (open_hist[h]) begin
      lo_in &= open_hist[h];
      hi_in |= open_hist[h];
      if (mode_hist[h] != m) m = MODE_UNKNOWN;
    end
    t_lo = open_hist[EDGE] && open_hist[EDGE+1];
    t_hi = open_hist[EDGE] || open_hist[EDGE+1];
    r = rounds - 1;
    if (r < 0 || r >= MAXR) return;
    for (int k = 0; k < NEV; k++) begin
      if (is_trace_event(EVENTS[k])) begin
        int unsigned mk;
        mk = (EVENTS[k] inside {65, 66}) ? ttm : tm;
        if (t_lo) acc_lo[r][mk][k] += t[k];
        if (t_hi) acc_hi[r][mk][k] += t[k];
        if (debug_event == int'(EVENTS[k]) && t[k] != 0) begin
          $display("tb: event %0d: %0d at %0d, round %0d mode %0d, window %0d/%0d", EVENTS[k],
                   t[k], now, r, mk, t_lo, t_hi);
        end
      end else begin
        if (lo_in) acc_lo[r][m][k] += u[k];
        if (hi_in) acc_hi[r][m][k] += u[k] + a[k];
        if (debug_event == int'(EVENTS[k]) && u[k] != 0 && hi_in) begin
          $display("tb: event %0d: %0d at %0d (cycle %0d), round %0d mode %0d, window %0d/%0d",
                   EVENTS[k], u[k], now, now - 64'(ULAG), r, m, lo_in, hi_in);
        end
      end
    end
  endtask

  function automatic bit is_trace_event(int unsigned ev);
    return ev inside {2, 9, 65, 66, 68, 69, 81, 98};
  endfunction

  // Flush kind and PC travel with the unit events
  wh_core_pkg::flush_kind_e flush_kind_q[ULAG];
  logic [63:0]              flush_pc_q[ULAG];
  always @(posedge clk) begin
    for (int d = ULAG - 1; d > 0; d--) begin
      flush_kind_q[d] <= flush_kind_q[d-1];
      flush_pc_q[d] <= flush_pc_q[d-1];
    end
    flush_kind_q[0] <= flush_kind;
    flush_pc_q[0] <= flush_pc;
  end

  // ---------------------------------------------------------------------------
  // Comparison with the program's counter reads
  // ---------------------------------------------------------------------------
  // Mode-inhibit bits of mhpmevent: 62 MINH, 61 SINH, 60 UINH
  function automatic void figure(int r, int k, bit [63:0] sel, output longint unsigned lo,
                                 output longint unsigned hi);
    lo = 0;
    hi = 0;
    if (!sel[62]) begin
      lo += acc_lo[r][3][k];
      hi += acc_hi[r][3][k];
    end
    if (!sel[61]) begin
      lo += acc_lo[r][1][k];
      hi += acc_hi[r][1][k];
    end
    if (!sel[60]) begin
      lo += acc_lo[r][0][k];
      hi += acc_hi[r][0][k];
    end
    hi += acc_hi[r][MODE_UNKNOWN][k];
    // 28 also counts a demand that claims a prefetched line (I-cache chapter): at most
    // every prefetch of the window
    if (EVENTS[k] == 28)
      hi += acc_hi[r][0][index_of(
          29
      )] + acc_hi[r][1][index_of(
          29
      )] + acc_hi[r][3][index_of(
          29
      )] + acc_hi[r][MODE_UNKNOWN][index_of(
          29
      )];
  endfunction

  function automatic string filter_name(bit [63:0] sel);
    string s;
    s = "";
    if (sel[62]) s = {s, "M"};
    if (sel[61]) s = {s, "S"};
    if (sel[60]) s = {s, "U"};
    return (s == "") ? "-" : {"no ", s};
  endfunction

  // Reads wh_pmu_ev and compares; returns the first mismatch (empty if none, or if the
  // program has no wh_pmu_ev). failed_events lists every event that differed.
  string failed_events;
  function automatic string check(wh_model model, string elf_path);
    wh_tb_elf        elf;
    string           err;
    string           first;
    bit              found;
    longint unsigned a;
    longint unsigned nr;
    int unsigned     n_cmp;
    int unsigned     n_bad;
    int unsigned     n_none;
    bit              seen[NEV];
    bit              any_int;
    bit              any_fp;
    failed_events = "";
    if (elf_path == "") return "";
    elf = new();
    err = elf.load(elf_path);
    if (err != "") return err;
    a = elf.symbol("wh_pmu_ev", found);
    if (!found) return "";
    if (bench_error != "") return bench_error;
    if (commit_mismatch != 0) begin
      return $sformatf(
          "event figures: %0d cycles in which the commit slots and the trace %s",
          commit_mismatch,
          "two cycles later retire different counts"
      );
    end
    nr = model.read_mem(a, 8);
    if (nr == 0) return "wh_pmu_ev: no round recorded";
    if (nr != longint'(rounds)) begin
      return $sformatf("wh_pmu_ev: %0d rounds recorded, the trace opened %0d windows", nr, rounds);
    end
    if (nr > 64'(MAXR)) return $sformatf("wh_pmu_ev: %0d rounds, the bench keeps %0d", nr, MAXR);
    first = "";
    n_cmp = 0;
    n_bad = 0;
    n_none = 0;
    foreach (seen[k]) seen[k] = 1'b0;
    $display("tb: PMU EVENTS: round ctr event filter       counted           lo           hi %s",
             " rule        result");
    for (int r = 0; r < int'(nr); r++) begin
      longint unsigned c[8];
      bit [63:0]       sel[8];
      int              kk[8];
      for (int j = 0; j < 8; j++) begin
        sel[j] = model.read_mem(a + 64'(8 + 128 * r + 16 * j), 8);
        c[j] = model.read_mem(a + 64'(16 + 128 * r + 16 * j), 8);
        kk[j] = index_of(int'(sel[j][7:0]));
      end
      for (int j = 0; j < 8; j++) begin
        longint unsigned lo;
        longint unsigned hi;
        rule_e           rl;
        bit              ok;
        string           res;
        int unsigned     ev;
        ev = int'(sel[j][7:0]);
        if (kk[j] < 0) begin
          $display("tb: PMU EVENTS: %5d %3d %5d not an event of the registers chapter", r, j + 3,
                   ev);
          continue;
        end
        seen[kk[j]] = 1'b1;
        figure(r, kk[j], sel[j], lo, hi);
        rl = rule_of(ev);
        ok = 1'b1;
        case (rl)
          R_ZERO: ok = c[j] == 0;
          R_BOUNDED: ok = c[j] >= lo && c[j] <= hi;
          R_LOWER: ok = c[j] >= lo;
          R_UPPER: ok = c[j] <= hi;
          R_SUM: ok = 1'b1;
          default: ok = 1'b1;
        endcase
        if (rl == R_SUM && ev == 82) begin
          // 82..85 of this round against the slots (80) less the retiring slots (81): the
          // difference is the ROB's occupancy change over the window, at most N
          longint unsigned s;
          longint unsigned l80;
          longint unsigned h80;
          longint unsigned l81;
          longint unsigned h81;
          int              found_n;
          s = 0;
          found_n = 0;
          for (int q = 0; q < 8; q++) begin
            if (int'(sel[q][7:0]) inside {82, 83, 84, 85} && sel[q][63:56] == sel[j][63:56]) begin
              s += c[q];
              found_n++;
            end
          end
          figure(r, index_of(80), sel[j], l80, h80);
          figure(r, index_of(81), sel[j], l81, h81);
          lo = (l80 > h81 + 64'(NROB)) ? l80 - h81 - 64'(NROB) : 0;
          hi = h80 - l81 + 64'(NROB);
          if (found_n == 4) begin
            ok = s >= lo && s <= hi;
            $display("tb: PMU EVENTS: %5d     82..85 sum  %12d %12d %12d %-11s %s", r, s, lo, hi,
                     "80-81+-N", ok ? "ok" : "MISMATCH");
            if (!ok) begin
              n_bad++;
              failed_events = {failed_events, " 82-85"};
              if (first == "")
                first = $sformatf(
                    "round %0d: events 82..85 sum %0d, figure %0d..%0d", r, s, lo, hi
                );
            end
            n_cmp++;
          end
          ok = 1'b1;
        end
        if (rl == R_NONE || rl == R_SUM) begin
          n_none++;
          res = (rl == R_SUM) ? "in the sum" : "not compared";
        end else begin
          n_cmp++;
          res = ok ? "ok" : "MISMATCH";
        end
        $display("tb: PMU EVENTS: %5d %3d %5d %-8s %12d %12d %12d %-11s %s", r, j + 3, ev,
                 filter_name(sel[j]), c[j], lo, hi, rule_name(rl), res);
        if (!ok) begin
          n_bad++;
          failed_events = {failed_events, $sformatf(" %0d", ev)};
          if (first == "") begin
            first = $sformatf(
                "round %0d counter %0d event %0d (%s): counted %0d, figure %0d..%0d (%s)",
                r,
                j + 3,
                ev,
                filter_name(
                    sel[j]
                ),
                c[j],
                lo,
                hi,
                rule_name(
                    rl
                )
            );
          end
        end
      end
    end
    // pmu_events programs every event of the integer core, pmu_fp_events every F and D
    // event (94 to 98) beside a few integer events over the same work: a program that
    // programs an F and D event is required to program every F and D event, any other
    // program every integer event
    any_int = 1'b0;
    any_fp = 1'b0;
    for (int k = 0; k < NEV; k++) begin
      if (seen[k] && EVENTS[k] >= FIRST_FP_EVENT && EVENTS[k] != 255) any_fp = 1'b1;
      if (seen[k] && EVENTS[k] < FIRST_FP_EVENT) any_int = 1'b1;
    end
    for (int k = 0; k < NEV; k++) begin
      if (EVENTS[k] != 255 && !seen[k] &&
          (EVENTS[k] >= FIRST_FP_EVENT ? any_fp : (any_int && !any_fp))) begin
        $display("tb: PMU EVENTS: event %0d was not programmed in any round", EVENTS[k]);
        if (first == "") first = $sformatf("event %0d was not programmed in any round", EVENTS[k]);
      end
    end
    $display("tb: PMU EVENTS: %0d compared, %0d differ (events:%s), %0d without a figure", n_cmp,
             n_bad, failed_events, n_none);
    return first;
  endfunction
endmodule
