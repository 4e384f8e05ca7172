// wh_issue_entry: control state of one issue-queue entry and its three source CAMs.
//
// Function: holds one single instruction or pair (valid, pending, issued, pair and split
//   state, port, wake and result kinds, masks, ROB index) and its three sources. WK: every
//   not-ready source compares its class and tag with the broadcast candidates of the cycle
//   (registers only); ready bits and load sets are registered, with the hits, replays,
//   kills, mask clears and flush at their register inputs. SL: the entry reports its
//   request (normal or split) and its status for the capture of a grant from registers
//   only; a grant frees the entry, marks it issued or splits the pair. A load named by a
//   store-set hold waits out of select until its store writes its address (st_addr).
//   Dispatch writes and pending completions select the entry before this cycle's kill and
//   flush (wr_sel, pend_sel); only the valid, pending and pair bits and the tail's source
//   wait for the late inputs.
// Latency: a broadcast in cycle t makes the source ready from t+1; a DS write in t is
//   visible from t+1; a split tail's link operand is ready from t+2 after a split in t
//   (integer pair), from t + FMA_LATENCY (FP pair).
// Handshakes: wr_sel only on a free entry; wr_en only with wr_sel, never with flush or a
//   kill of the written instruction; pend_sel, pend_cpl and pend_rel only on the pending
//   entry (pend_cpl with pend_sel, never with flush or a kill of the tail); grant only
//   while req_*.
module wh_issue_entry #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  parameter int unsigned FMA_LATENCY = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // DS write and pending completion (prepared by wh_issue_alloc)
  input logic wr_sel,
  input logic wr_en,
  input wh_issue_pkg::entry_wr_t wr,
  input logic pend_sel,
  input logic pend_cpl,
  input logic pend_rel,
  input wh_issue_pkg::pend_wr_t pend,
  // Broadcast candidates and qualifiers; load resolution of this cycle: the slot resolved
  // (hit or replay), the slot resolved as a hit, and the slots whose sets are cleared (the
  // one replayed now and the one replayed in the previous cycle)
  input wh_core_pkg::wakeup_t [wh_issue_pkg::NUM_WAKE-1:0] wake,
  input logic [wh_issue_pkg::NUM_WAKE-1:0] wake_ok,
  input wh_core_pkg::ld_spec_t resolved,
  input wh_core_pkg::ld_spec_t hits,
  input wh_core_pkg::ld_spec_t replay_clr,
  // The slot replayed in the previous cycle (a register): an entry whose set holds it is
  // cleared in this cycle and does not request
  input wh_core_pkg::ld_spec_t replay_prev,
  // Branch mask clear, kill (one-hot bit, or empty), flush
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::br_mask_t kill_mask,
  input logic flush,
  // Oldest ROB entry
  input logic head_valid,
  input wh_core_pkg::rob_idx_t head_idx,
  // Store-set holds (by ROB index) and store address writes of this cycle
  input wh_core_pkg::stset_hold_t [CFG.decode_width-1:0] stset_hold,
  input wh_core_pkg::st_addr_t st_addr,
  // Select
  input logic grant,
  // Status
  output logic valid,
  output logic pending,
  output logic issued,
  output logic split_copy,
  output wh_issue_pkg::entry_stat_t stat
);

  import wh_core_pkg::*;
  import wh_issue_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_issue_entry: unsupported configuration record");
  end
  if (FMA_LATENCY < 2 || FMA_LATENCY > MAX_WAKE_DELAY + 1) begin : g_check_fma
    $fatal(1, "wh_issue_entry: FMA_LATENCY must be between 2 and 8");
  end

  // A split head is granted in t. An integer tail reads the head's result from the bypass
  // when granted from t+2 on, an FP tail from t + FMA_LATENCY on (the head's result is in
  // the port's result register in t + 2 + FMA_LATENCY, the EX cycle of a grant in
  // t + FMA_LATENCY): the link operand becomes ready at the end of t + LINK_WAIT_*, as if
  // its producer had broadcast then.
  localparam int unsigned LINK_WAIT_INT = 1;
  localparam int unsigned LINK_WAIT_FP = FMA_LATENCY - 1;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic valid_q;
  logic pending_q;
  logic issued_q;
  // Load set of the entry's issue in its RF and EX cycles, where execute squashes it
  ld_spec_t iss_rf_spec_q;
  ld_spec_t iss_ex_spec_q;
  logic is_pair_q;
  wake_delay_t link_wait_q;  // cycles until the split tail's link operand is ready
  logic at_head_q;
  logic tail_last_q;
  logic st_wait_q;
  port_e port_q;
  wake_kind_e wake_kind_q;
  res_kind_e res_kind_q;
  logic src2_head_q;
  logic is_div_q;
  logic is_csr_q;
  logic at_head_only_q;
  tail_kind_e tail_kind_q;
  logic dst_valid_q;
  br_mask_t head_mask_q;
  br_mask_t tail_mask_q;
  logic [IQ_SRCS-1:0] src_valid_q;
  logic [IQ_SRCS-1:0] src_ready_q;
  ld_spec_t [IQ_SRCS-1:0] src_spec_q;
  // Datapath (written with enables, not reset)
  preg_t [IQ_SRCS-1:0] src_tag_q;
  logic [IQ_SRCS-1:0] src_fp_q;
  preg_t dst_tag_q;
  logic dst_fp_q;
  rob_idx_t rob_idx_q;
  rob_idx_t tail_rob_idx_q;
  sq_idx_t st_wait_idx_q;

  logic valid_n;
  logic pending_n;
  logic issued_n;
  ld_spec_t iss_rf_spec_n;
  ld_spec_t iss_ex_spec_n;
  logic is_pair_n;
  wake_delay_t link_wait_n;
  logic at_head_n;
  logic tail_last_n;
  port_e port_n;
  wake_kind_e wake_kind_n;
  res_kind_e res_kind_n;
  logic src2_head_n;
  logic is_div_n;
  logic is_csr_n;
  logic at_head_only_n;
  tail_kind_e tail_kind_n;
  logic dst_valid_n;
  br_mask_t head_mask_n;
  br_mask_t tail_mask_n;
  logic [IQ_SRCS-1:0] src_valid_n;
  logic [IQ_SRCS-1:0] src_ready_n;
  ld_spec_t [IQ_SRCS-1:0] src_spec_n;
  preg_t [IQ_SRCS-1:0] src_tag_n;
  logic [IQ_SRCS-1:0] src_fp_n;
  rob_idx_t rob_idx_n;

  // ---------------------------------------------------------------------------
  // Kill, replay and request
  // ---------------------------------------------------------------------------
  logic kill_head;
  logic kill_tail;
  ld_spec_t spec_all;
  logic replay_hit;
  logic issue_ok;
  ld_spec_t spec_left;
  logic head_ready;
  ld_spec_t head_spec;
  logic head_spec_empty;
  logic tail_src_wait;
  logic all_ready;
  logic req_base;
  logic req_normal;
  logic req_split;

  always_comb begin : p_kill
    kill_head = (head_mask_q & kill_mask) != '0;
    kill_tail = is_pair_q && ((tail_mask_q & kill_mask) != '0);
  end

  always_comb begin : p_spec
    spec_all = '0;
    for (int unsigned s = 0; s < IQ_SRCS; s++) begin
      spec_all |= src_spec_q[s];
    end
    replay_hit = (spec_all & replay_clr) != '0;
    spec_left = spec_all & ~resolved;
    issue_ok = valid_q && !flush && !kill_head && !replay_hit;
  end

  always_comb begin : p_request
    // Source 2 is the tail's own source, or the third operand of an R4 FMA head (then the
    // tail has no own source and the pair is never split).
    head_ready = (src_ready_q[0] || !src_valid_q[0]) && (src_ready_q[1] || !src_valid_q[1]) &&
        (src_ready_q[2] || !src_valid_q[2] || !src2_head_q);
    head_spec = src_spec_q[0] | src_spec_q[1] | (src2_head_q ? src_spec_q[2] : '0);
    head_spec_empty = head_spec == '0;
    tail_src_wait = !src2_head_q && src_valid_q[2] && !src_ready_q[2];
    all_ready = head_ready && (src_ready_q[2] || !src_valid_q[2]);
    // An entry woken in the previous cycle with the slot replayed then does not request: its
    // sources are cleared now (registered inputs only, in parallel with the ready bits).
    req_base = valid_q && !pending_q && !issued_q && !st_wait_q &&
        ((spec_all & replay_prev) == '0);
    // A single instruction (or a split tail) that is the oldest in the ROB requests with its
    // sources not ready: every older instruction has retired, so its sources are in the
    // register file. This ends a wait on a MOP tag that only a younger instruction can
    // broadcast: two crossing pairs whose tails read each other's heads (the head of the
    // second lies between the first's head and tail) both split, and each split tail waits on
    // the other's MOP tag, which only that split tail broadcasts.
    req_normal = req_base && (all_ready || (at_head_q && !is_pair_q)) &&
        (!at_head_only_q || at_head_q);
    // Deadlock breaker: the pair's head is the oldest instruction in the ROB, its sources
    // are ready and confirmed, and the tail's own source is not ready.
    req_split = req_base && is_pair_q && at_head_q && head_ready && head_spec_empty &&
        tail_src_wait;
  end

  // ---------------------------------------------------------------------------
  // Grant outcome
  // ---------------------------------------------------------------------------
  logic grant_issue;
  logic normal_now;
  logic free_ok;
  logic free_by_grant;
  logic issued_set;
  logic issued_replay;
  logic issued_free;
  ld_spec_t iss_watch;
  logic iss_squashed;
  logic split_now;

  always_comb begin : p_grant
    grant_issue = grant && issue_ok;
    // A split grant whose tail is removed by this cycle's kill issues a single head.
    split_now = grant_issue && req_split && !kill_tail;
    // The payload copies the tail into the head on every split grant: when the grant does
    // not split (flush, kill of the head or of the tail) the entry is freed in this cycle,
    // so the copy is never read.
    split_copy = grant && req_split;
    normal_now = grant_issue && !split_now;
    free_ok = issue_ok && !(req_split && !kill_tail) && (spec_left == '0);
    free_by_grant = grant && free_ok;
    issued_set = normal_now && (spec_left != '0);
    // An issued entry returns to waiting on a replay of its set and is freed once every
    // slot of its set has resolved as a hit. The set is that of its sources and, in the RF
    // and EX cycles of the issue, the set it was issued with: a pair's tail killed after
    // the grant takes its source's slots out of the sources, but execute still holds the
    // pair with them and squashes the head on their replay. A slot of a killed load is
    // never resolved; it is no longer watched after the EX cycle.
    iss_watch = iss_rf_spec_q | iss_ex_spec_q;
    iss_squashed = (iss_watch & resolved & ~hits) != '0;
    issued_replay = issued_q && (replay_hit || iss_squashed);
    issued_free = issued_q && !replay_hit && !iss_squashed && (spec_left == '0) &&
        ((iss_watch & ~resolved) == '0);
  end

  // ---------------------------------------------------------------------------
  // Sources: wakeup, link self-wake, replay and hit resolution, overrides
  // ---------------------------------------------------------------------------
  logic [IQ_SRCS-1:0][NUM_WAKE-1:0] src_hit;
  logic [IQ_SRCS-1:0] src_match;
  ld_spec_t [IQ_SRCS-1:0] src_match_spec;
  logic [IQ_SRCS-1:0] src_ready_w;
  ld_spec_t [IQ_SRCS-1:0] src_spec_w;
  logic [IQ_SRCS-1:0] src_replay;
  logic [IQ_SRCS-1:0] src_woken;   // not ready at the start of the cycle, ready at its end

  // The tag compares use registers only; the qualifiers (the valids of the external
  // wakeups) enter after them in an AND-OR. The set of a match still holds this cycle's
  // resolved slots; the hits are removed at the register input (p_src_next).
  always_comb begin : p_wake_compare
    for (int unsigned s = 0; s < IQ_SRCS; s++) begin
      src_match_spec[s] = '0;
      for (int unsigned b = 0; b < NUM_WAKE; b++) begin
        src_hit[s][b] = wake[b].valid && (wake[b].fp == src_fp_q[s]) &&
            (wake[b].tag == src_tag_q[s]);
        if (src_hit[s][b] && wake_ok[b]) begin
          src_match_spec[s] |= wake[b].ld_spec;
        end
      end
      src_match[s] = (src_hit[s] & wake_ok) != '0;
    end
  end

  always_comb begin : p_src_update
    for (int unsigned s = 0; s < IQ_SRCS; s++) begin
      if (!src_valid_q[s]) begin
        src_ready_w[s] = 1'b1;
        src_spec_w[s] = '0;
      end else if (src_ready_q[s]) begin
        src_ready_w[s] = 1'b1;
        src_spec_w[s] = src_spec_q[s];
      end else if ((s == 0) && (link_wait_q != '0)) begin
        // Split tail: the link operand takes no broadcast (its tag is the head's old
        // source); it becomes ready when the head's result reaches the bypass in time for
        // a tail granted in the next cycle.
        src_ready_w[s] = link_wait_q == wake_delay_t'(1);
        src_spec_w[s] = '0;
      end else begin
        src_ready_w[s] = src_match[s];
        src_spec_w[s] = src_match_spec[s];
      end
      // Only a source that was ready at the start of the cycle is cleared by a replay. A
      // source woken now by a broadcast whose set holds the slot replayed now keeps that
      // slot (the broadcast is not qualified by the replay of its cycle) and is cleared in
      // the next cycle, when the slot is in replay_clr again.
      src_replay[s] = src_valid_q[s] && src_ready_q[s] &&
          ((src_spec_q[s] & replay_clr) != '0);
      src_woken[s] = src_valid_q[s] && !src_ready_q[s] && src_ready_w[s] && !src_replay[s];
    end
  end

  always_comb begin : p_src_next
    for (int unsigned s = 0; s < IQ_SRCS; s++) begin
      src_valid_n[s] = src_valid_q[s];
      src_ready_n[s] = src_ready_w[s] && !src_replay[s];
      src_spec_n[s] = src_replay[s] ? '0 : (src_spec_w[s] & ~hits);
      src_tag_n[s] = src_tag_q[s];
      src_fp_n[s] = src_fp_q[s];
    end
    if (kill_tail && !src2_head_q) begin
      // The tail is gone: its source is no longer waited on (an R4 head keeps source 2).
      src_valid_n[2] = 1'b0;
      src_ready_n[2] = 1'b1;
      src_spec_n[2] = '0;
    end
    if (split_now) begin
      // Source 0 becomes the tail's link operand (ready after link_wait), source 1 is
      // unused, source 2 keeps waking.
      src_valid_n[0] = 1'b1;
      src_ready_n[0] = 1'b0;
      src_spec_n[0] = '0;
      src_valid_n[1] = 1'b0;
      src_ready_n[1] = 1'b1;
      src_spec_n[1] = '0;
    end
    if (pend_sel && !src2_head_q) begin
      // A tail removed by this cycle's kill comes with an invalid source (release). An R4
      // head wrote its third operand into source 2 at its DS; the tail has no own source.
      src_valid_n[2] = pend.src.valid;
      src_ready_n[2] = pend.src.ready;
      src_spec_n[2] = pend.src.spec;
      src_tag_n[2] = pend.src.tag;
      src_fp_n[2] = pend.src.fp;
    end
    if (wr_sel) begin
      for (int unsigned s = 0; s < IQ_SRCS; s++) begin
        src_valid_n[s] = wr.src[s].valid;
        src_ready_n[s] = wr.src[s].ready;
        src_spec_n[s] = wr.src[s].spec;
        src_tag_n[s] = wr.src[s].tag;
        src_fp_n[s] = wr.src[s].fp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state next
  // ---------------------------------------------------------------------------
  logic survive;

  always_comb begin : p_valid_next
    survive = valid_q && !kill_head && !issued_free && !flush;
    valid_n = (survive && !free_by_grant) || wr_en;
  end

  always_comb begin : p_state_next
    pending_n = pending_q && !pend_cpl && !pend_rel;
    issued_n = (issued_q && !issued_replay) || issued_set;
    iss_rf_spec_n = issued_set ? spec_left : '0;
    iss_ex_spec_n = iss_rf_spec_q & ~resolved;
    is_pair_n = (is_pair_q || pend_cpl) && !split_now && !kill_tail;
    link_wait_n = (link_wait_q != '0) ? link_wait_q - wake_delay_t'(1) : '0;
    if (split_now) begin
      link_wait_n = wake_delay_t'((tail_kind_q == TAIL_FMA) ? LINK_WAIT_FP : LINK_WAIT_INT);
    end
    if (wr_sel) begin
      pending_n = wr.pending;
      issued_n = 1'b0;
      iss_rf_spec_n = '0;
      iss_ex_spec_n = '0;
      is_pair_n = wr.is_pair && !wr.pending;
      link_wait_n = '0;
    end
  end

  always_comb begin : p_kind_next
    port_n = port_q;
    wake_kind_n = wake_kind_q;
    res_kind_n = res_kind_q;
    src2_head_n = src2_head_q;
    is_div_n = is_div_q;
    is_csr_n = is_csr_q;
    at_head_only_n = at_head_only_q;
    tail_kind_n = tail_kind_q;
    dst_valid_n = dst_valid_q;
    if (pend_sel) begin
      tail_kind_n = pend.tail_kind;
    end
    if (split_now) begin
      // The tail runs as a single instruction on its own unit and broadcasts the MOP tag:
      // an ALU or FMA tail on the pair's port, a branch tail on P2, a store tail on P5.
      case (tail_kind_q)
        TAIL_ALU:    port_n = port_q;
        TAIL_BRANCH: port_n = PORT_BRU;
        TAIL_STORE:  port_n = PORT_STORE;
        TAIL_FMA:    port_n = port_q;
        default:     port_n = port_q;
      endcase
      wake_kind_n = (tail_kind_q == TAIL_FMA) ? WAKE_FMA : WAKE_FIXED1;
      res_kind_n = (tail_kind_q == TAIL_FMA) ? RES_FMA : RES_NONE;
      is_div_n = 1'b0;
      is_csr_n = 1'b0;
      at_head_only_n = 1'b0;
    end
    if (wr_sel) begin
      port_n = wr.port;
      wake_kind_n = wr.wake_kind;
      res_kind_n = wr.res_kind;
      src2_head_n = wr.src2_head;
      is_div_n = wr.is_div;
      is_csr_n = wr.is_csr;
      at_head_only_n = wr.at_head_only;
      tail_kind_n = wr.tail_kind;
      dst_valid_n = wr.dst_valid;
    end
  end

  always_comb begin : p_mask_next
    head_mask_n = split_now ? tail_mask_q : head_mask_q;
    tail_mask_n = pend_sel ? pend.tail_mask : tail_mask_q;
    if (wr_sel) begin
      head_mask_n = wr.head_mask;
      tail_mask_n = wr.tail_mask;
    end
    head_mask_n &= ~cleared;
    tail_mask_n &= ~cleared;
  end

  always_comb begin : p_rob_next
    rob_idx_n = split_now ? tail_rob_idx_q : rob_idx_q;
    if (wr_sel) begin
      rob_idx_n = wr.rob_idx;
    end
    at_head_n = head_valid && (rob_idx_n == head_idx);
  end

  // The tail's own source is last when it becomes ready after both head sources.
  always_comb begin : p_tail_last_next
    tail_last_n = tail_last_q;
    if (src_woken[0] || src_woken[1]) begin
      tail_last_n = 1'b0;
    end else if (src_woken[2] && head_ready && !src2_head_q) begin
      tail_last_n = 1'b1;
    end
    if (wr_sel || pend_sel || split_now || kill_tail) begin
      tail_last_n = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Store-set wait: set by a hold that names the entry's ROB index (a load), ended by the
  // address write of the store it names, also in the cycle of the hold. The store is older
  // than the load (the predictor names only stores dispatched before it whose address is
  // not written), so its address write does not depend on the load: the wait ends.
  // ---------------------------------------------------------------------------
  logic hold_hit;
  sq_idx_t hold_idx;
  logic st_wait_n;
  sq_idx_t st_wait_idx_n;

  always_comb begin : p_st_wait
    hold_hit = 1'b0;
    hold_idx = st_wait_idx_q;
    for (int unsigned k = 0; k < CFG.decode_width; k++) begin
      if (stset_hold[k].valid && (stset_hold[k].rob_idx == rob_idx_q)) begin
        hold_hit = 1'b1;
        hold_idx = stset_hold[k].sq_idx;
      end
    end
    st_wait_idx_n = hold_hit ? hold_idx : st_wait_idx_q;
    st_wait_n = (st_wait_q || (valid_q && hold_hit)) &&
        !(st_addr.valid && (st_addr.sq_idx == st_wait_idx_n));
    if (wr_sel) begin
      st_wait_n = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      pending_q <= 1'b0;
      issued_q <= 1'b0;
      iss_rf_spec_q <= '0;
      iss_ex_spec_q <= '0;
      is_pair_q <= 1'b0;
      link_wait_q <= '0;
      at_head_q <= 1'b0;
      tail_last_q <= 1'b0;
      st_wait_q <= 1'b0;
      port_q <= PORT_ALU0;
      wake_kind_q <= WAKE_NONE;
      res_kind_q <= RES_NONE;
      src2_head_q <= 1'b0;
      is_div_q <= 1'b0;
      is_csr_q <= 1'b0;
      at_head_only_q <= 1'b0;
      tail_kind_q <= TAIL_ALU;
      dst_valid_q <= 1'b0;
      head_mask_q <= '0;
      tail_mask_q <= '0;
      src_valid_q <= '0;
      src_ready_q <= '1;
      src_spec_q <= '0;
    end else begin
      valid_q <= valid_n;
      pending_q <= pending_n && valid_n;
      issued_q <= issued_n && valid_n;
      iss_rf_spec_q <= (issued_n && valid_n) ? iss_rf_spec_n : '0;
      iss_ex_spec_q <= (issued_n && valid_n) ? iss_ex_spec_n : '0;
      is_pair_q <= is_pair_n;
      link_wait_q <= link_wait_n;
      at_head_q <= at_head_n;
      tail_last_q <= tail_last_n;
      st_wait_q <= st_wait_n && valid_n;
      port_q <= port_n;
      wake_kind_q <= wake_kind_n;
      res_kind_q <= res_kind_n;
      src2_head_q <= src2_head_n;
      is_div_q <= is_div_n;
      is_csr_q <= is_csr_n;
      at_head_only_q <= at_head_only_n;
      tail_kind_q <= tail_kind_n;
      dst_valid_q <= dst_valid_n;
      head_mask_q <= head_mask_n;
      tail_mask_q <= tail_mask_n;
      src_valid_q <= src_valid_n;
      src_ready_q <= src_ready_n;
      src_spec_q <= src_spec_n;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_sel || pend_sel) begin
      src_tag_q <= src_tag_n;
      src_fp_q <= src_fp_n;
    end
    if (wr_sel) begin
      dst_tag_q <= wr.dst_tag;
      dst_fp_q <= wr.dst_fp;
    end
    if (wr_sel || split_now) begin
      rob_idx_q <= rob_idx_n;
    end
    if (hold_hit) begin
      st_wait_idx_q <= st_wait_idx_n;
    end
    if (wr_sel) begin
      tail_rob_idx_q <= wr.tail_rob_idx;
    end else if (pend_sel) begin
      tail_rob_idx_q <= pend.tail_rob_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always_comb begin : p_status
    valid = valid_q;
    pending = pending_q;
    issued = issued_q;
    stat.req_normal = req_normal;
    stat.req_split = req_split;
    stat.port = port_q;
    stat.is_div = is_div_q;
    stat.res_kind = res_kind_q;
    stat.is_pair = is_pair_q;
    stat.tail_last = tail_last_q;
    stat.spec = spec_all;
    stat.head_spec = head_spec;
    stat.has_wake = dst_valid_q && (wake_kind_q != WAKE_NONE);
    stat.wake_kind = wake_kind_q;
    stat.dst_fp = dst_fp_q;
    stat.dst_tag = dst_tag_q;
    stat.tail_kind = tail_kind_q;
    stat.is_csr = is_csr_q;
    stat.head_mask = head_mask_q;
    stat.tail_mask = tail_mask_q;
  end

endmodule
