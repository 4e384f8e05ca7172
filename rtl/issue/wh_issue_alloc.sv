// wh_issue_alloc: DS-stage allocation of the issue queue.
//
// Function: chooses the W lowest free entries for the dispatch slots (slot i gets the
//   (i+1)-th free entry), prepares each slot's entry control (wake, result and tail kinds,
//   masks without this cycle's cleared bits, the tail removed when only it is killed) and
//   the ready bit and speculative load set of every source from rename's ready bit, the
//   other slots of the group, this cycle's effective broadcasts and the tag ready table of
//   the source's class, with this cycle's ld_resolve applied. A tag is a class (integer or
//   FP) and a physical register: every compare takes both. Drops slots hit by a kill or
//   flush (the entry's data is selected without them, only its valid bit waits for them).
//   Completes or releases the pending entry. Counts free entries.
// Latency: entries written in t take part in select from t+1. free_count is registered:
//   in cycle c it is the number of entries free at the start of c, except that an entry
//   freed in c-1 only by a kill or flush, and an entry of a slot dropped in c-1, is
//   counted from c+1 (the count never exceeds the free entries).
// Handshakes: dispatch writes at most free_count slots (checked by wh_issue_chk); a
//   pending completion refers to the entry written pending in the previous cycle.
module wh_issue_alloc #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned N = CFG.iq_entries,
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned NUM_RD = wh_core_pkg::IQ_SRCS * W + 1,
  localparam int unsigned INDEX_BITS = $clog2(N)
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Dispatch (wh_iq_alloc_if)
  input logic [W-1:0] disp_valid,
  input wh_core_pkg::iq_entry_t [W-1:0] disp_entry,
  input logic pend_tail_valid,
  input wh_core_pkg::iq_src_t pend_tail_src,
  input wh_core_pkg::fu_e pend_tail_fu,
  input wh_core_pkg::br_mask_t pend_tail_mask,
  input wh_core_pkg::rob_idx_t pend_tail_rob_idx,
  input logic pend_release,
  output logic [wh_core_pkg::IQ_IDX_BITS:0] free_count,
  // Entry status
  input logic [N-1:0] entry_valid,
  input logic [N-1:0] entry_issued,
  input wh_core_pkg::ld_spec_t [N-1:0] entry_spec,
  input logic [N-1:0] entry_pending,
  input logic [3:0] grant_free_count,
  // Broadcast candidates and qualifiers, load resolution, branch, flush
  input wh_core_pkg::wakeup_t [wh_issue_pkg::NUM_WAKE-1:0] wake,
  input logic [wh_issue_pkg::NUM_WAKE-1:0] wake_ok,
  // (ld_resolve, a register of the LSU, and the slot replayed in the previous cycle)
  input wh_core_pkg::ld_resolve_t ld_resolve,
  input wh_core_pkg::ld_spec_t replay_prev,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::br_mask_t kill_mask,
  input logic flush,
  // Tag ready table read ports (slot i source s at i * 3 + s, pending tail last), the
  // class's table read by the caller
  output wh_core_pkg::preg_t [NUM_RD-1:0] rd_tag,
  output logic [NUM_RD-1:0] rd_fp,
  input logic [NUM_RD-1:0] rd_ready,
  input wh_core_pkg::ld_spec_t [NUM_RD-1:0] rd_spec,
  // Entry writes: wr_sel and pend_sel select the entry without this cycle's kill and flush,
  // wr_en and pend_cpl are qualified by them
  output logic [N-1:0] wr_sel,
  output logic [N-1:0] wr_en,
  output wh_issue_pkg::entry_wr_t [N-1:0] wr_data,
  output logic [W-1:0][N-1:0] wr_slot_onehot,
  output logic [N-1:0] pend_sel,
  output logic [N-1:0] pend_cpl,
  output logic [N-1:0] pend_rel,
  output wh_issue_pkg::pend_wr_t pend_data,
  // Age-matrix allocation
  output logic alloc_valid[W],
  output logic [INDEX_BITS-1:0] alloc_index[W],
  // Tag ready table clears (destinations written)
  output logic [W-1:0] clr_valid,
  output logic [W-1:0] clr_fp,
  output wh_core_pkg::preg_t [W-1:0] clr_tag
);

  import wh_core_pkg::*;
  import wh_issue_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_issue_alloc: unsupported configuration record");
  end

  // ---------------------------------------------------------------------------
  // Load resolution of the cycle, decoded here: the scheduler's own decode drives the
  // compares of every entry and tag ready table (over 240 loads a slot bit), and the
  // dispatch sources and the free count, which end in this cycle's registers, stay off
  // that net.
  // ---------------------------------------------------------------------------
  ld_sets_t ld;
  ld_spec_t resolved;
  ld_spec_t hits;
  ld_spec_t replay_clr;

  always_comb begin : p_ld_sets
    ld = ld_sets(ld_resolve.valid, ld_resolve.slot, ld_resolve.replay, replay_prev);
    resolved = ld.resolved;
    hits = ld.hits;
    replay_clr = ld.replay_clr;
  end

  // The replayed slot alone and the replay cause are not used here
  (* unused *) logic unused_ld;
  assign unused_ld = ^{ld.replayed, ld_resolve.cause};

  // ---------------------------------------------------------------------------
  // Free entries: slot i takes the (i+1)-th lowest free entry
  // ---------------------------------------------------------------------------
  logic free_found[W];
  logic [INDEX_BITS-1:0] free_index[W];
  logic [N-1:0] free_onehot[W];

  wh_prio_enc_multi #(
      .N(N),
      .K(W)
  ) u_free_enc (
      .in    (~entry_valid),
      .valid (free_found),
      .index (free_index),
      .onehot(free_onehot)
  );

  // ---------------------------------------------------------------------------
  // Source readiness at dispatch
  // ---------------------------------------------------------------------------
  // Source state of a tag that rename did not give as ready: not ready when an older slot
  // of the group produces it, else this cycle's broadcast, else the tag ready table; then
  // this cycle's hit resolution, and for a set from the table the replays (replay_clr).
  // The broadcast tags are compared first and qualified after (bus_ok, the external
  // valids); a set taken from a broadcast keeps a slot replayed now, and the entry clears
  // that source in the next cycle (the slot is in replay_clr then).
  function automatic src_state_t dispatch_src(
      iq_src_t src, logic grp_match, wakeup_t [NUM_WAKE-1:0] bus, logic [NUM_WAKE-1:0] bus_ok,
      logic tbl_ready, ld_spec_t tbl_spec, ld_spec_t hit, ld_spec_t rep);
    src_state_t st;
    logic [NUM_WAKE-1:0] bus_hit;
    logic bus_match;
    ld_spec_t bus_spec;
    logic tbl_live;
    bus_spec = '0;
    tbl_live = 1'b0;
    for (int unsigned b = 0; b < NUM_WAKE; b++) begin
      bus_hit[b] = bus[b].valid && (bus[b].fp == src.fp) && (bus[b].tag == src.tag);
      if (bus_hit[b] && bus_ok[b]) begin
        bus_spec |= bus[b].ld_spec & ~hit;
      end
    end
    bus_match = (bus_hit & bus_ok) != '0;
    st.valid = src.valid;
    st.fp = src.fp;
    st.tag = src.tag;
    if (!src.valid || src.ready) begin
      st.ready = 1'b1;
      st.spec = '0;
    end else if (grp_match) begin
      st.ready = 1'b0;
      st.spec = '0;
    end else if (bus_match) begin
      st.ready = 1'b1;
      st.spec = bus_spec;
    end else begin
      tbl_live = tbl_ready && ((tbl_spec & rep) == '0);
      st.ready = tbl_live;
      st.spec = tbl_live ? (tbl_spec & ~hit) : '0;
    end
    return st;
  endfunction

  always_comb begin : p_rd_tag
    for (int unsigned i = 0; i < W; i++) begin
      for (int unsigned s = 0; s < IQ_SRCS; s++) begin
        rd_tag[i*IQ_SRCS+s] = disp_entry[i].src[s].tag;
        rd_fp[i*IQ_SRCS+s] = disp_entry[i].src[s].fp;
      end
    end
    rd_tag[NUM_RD-1] = pend_tail_src.tag;
    rd_fp[NUM_RD-1] = pend_tail_src.fp;
  end

  // Source tags produced by other slots of the group: older slots (j < i) for the head's
  // sources, every other slot for a tail's source (source 2), since the instructions
  // between a pair's head and its tail are dispatched in slots after the pair's. The
  // pending tail is compared with every slot of its group. A slot younger than a tail
  // cannot produce a register the tail reads, so these compares are exact.
  logic [W-1:0][IQ_SRCS-1:0] group_match;
  logic pend_group_match;

  always_comb begin : p_group_match
    for (int unsigned i = 0; i < W; i++) begin
      for (int unsigned s = 0; s < IQ_SRCS; s++) begin
        group_match[i][s] = 1'b0;
        for (int unsigned j = 0; j < W; j++) begin
          if (((j < i) || ((s == 2) && (j != i))) && disp_valid[j] &&
              disp_entry[j].dst_valid && (disp_entry[j].dst_fp == disp_entry[i].src[s].fp) &&
              (disp_entry[j].dst_tag == disp_entry[i].src[s].tag)) begin
            group_match[i][s] = 1'b1;
          end
        end
      end
    end
    pend_group_match = 1'b0;
    for (int unsigned j = 0; j < W; j++) begin
      if (disp_valid[j] && disp_entry[j].dst_valid &&
          (disp_entry[j].dst_fp == pend_tail_src.fp) &&
          (disp_entry[j].dst_tag == pend_tail_src.tag)) begin
        pend_group_match = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot preparation
  // ---------------------------------------------------------------------------
  logic [W-1:0] slot_sel;
  logic [W-1:0] slot_write;
  logic [W-1:0] slot_drop;
  logic [W-1:0] slot_pair_in;
  logic [W-1:0] slot_tail_killed;
  logic [W-1:0] slot_src2_head;
  iq_src_t [W-1:0][IQ_SRCS-1:0] slot_src_in;
  entry_wr_t [W-1:0] slot_data;

  function automatic wake_kind_e wake_kind_of(fu_e fu, logic dst_valid);
    wake_kind_e kind;
    kind = WAKE_NONE;
    if (dst_valid) begin
      case (fu)
        // FMISC and FCVT operations (FMV included) have their result two cycles after
        // their EX cycle, in the consumer's EX cycle when it is granted two cycles later:
        // they broadcast like an ALU operation.
        FU_ALU, FU_BRU, FU_FMISC, FU_FCVT: kind = WAKE_FIXED1;
        FU_MUL: kind = WAKE_MUL;
        FU_LOAD: kind = WAKE_LOAD;
        FU_CSR: kind = WAKE_CSR;
        FU_FMA: kind = WAKE_FMA;
        // Divides (integer and FP) and LR/SC/AMOs are woken by the dividers and the LSU.
        FU_DIV, FU_FDIV, FU_STORE, FU_AMO, FU_SYS: kind = WAKE_NONE;
        default: kind = WAKE_NONE;
      endcase
    end
    return kind;
  endfunction

  function automatic tail_kind_e tail_kind_of(fu_e fu);
    case (fu)
      FU_BRU: return TAIL_BRANCH;
      FU_STORE: return TAIL_STORE;
      FU_FMA: return TAIL_FMA;
      FU_ALU, FU_MUL, FU_DIV, FU_LOAD, FU_AMO, FU_CSR, FU_SYS: return TAIL_ALU;
      FU_FDIV, FU_FMISC, FU_FCVT: return TAIL_ALU;
      default: return TAIL_ALU;
    endcase
  endfunction

  // Result-register use on the FP ports (the request mask of select)
  function automatic res_kind_e res_kind_of(fu_e fu);
    case (fu)
      FU_FMA: return RES_FMA;
      FU_FMISC, FU_FCVT: return RES_SHORT;
      FU_FDIV: return RES_FDIV;
      FU_ALU, FU_BRU, FU_MUL, FU_DIV, FU_LOAD, FU_STORE, FU_AMO, FU_CSR, FU_SYS: return RES_NONE;
      default: return RES_NONE;
    endcase
  endfunction

  always_comb begin : p_slot
    for (int unsigned i = 0; i < W; i++) begin
      slot_drop[i] = flush || ((disp_entry[i].head.br_mask & kill_mask) != '0);
      slot_sel[i] = disp_valid[i] && free_found[i];
      slot_write[i] = slot_sel[i] && !slot_drop[i];
      slot_pair_in[i] = disp_entry[i].is_pair && !disp_entry[i].pending;
      slot_tail_killed[i] = slot_pair_in[i] && ((disp_entry[i].tail.br_mask & kill_mask) != '0);
      slot_data[i].pending = disp_entry[i].pending;
      slot_data[i].is_pair = slot_pair_in[i] && !slot_tail_killed[i];
      slot_data[i].port = disp_entry[i].port;
      slot_data[i].at_head_only = disp_entry[i].at_head_only;
      slot_data[i].wake_kind = wake_kind_of(disp_entry[i].head.fu, disp_entry[i].dst_valid);
      slot_data[i].is_div = disp_entry[i].head.fu == FU_DIV;
      slot_data[i].is_csr = disp_entry[i].head.fu == FU_CSR;
      slot_data[i].res_kind = res_kind_of(disp_entry[i].head.fu);
      slot_data[i].tail_kind = tail_kind_of(disp_entry[i].tail.fu);
      // Source 2 of an R4 FMA (single, pair head or pending head) is its third operand;
      // otherwise it is a pair's tail's own source.
      slot_src2_head[i] = (disp_entry[i].head.fu == FU_FMA) && disp_entry[i].head.prs3_valid;
      slot_data[i].src2_head = slot_src2_head[i];
      for (int unsigned s = 0; s < IQ_SRCS; s++) begin
        slot_src_in[i][s] = disp_entry[i].src[s];
        // The tail's source of a pending head arrives with the tail; a removed tail's
        // source is not waited on.
        if ((s == 2) && !slot_src2_head[i] && (disp_entry[i].pending || slot_tail_killed[i])) begin
          slot_src_in[i][s].valid = 1'b0;
        end
        slot_data[i].src[s] = dispatch_src(
          slot_src_in[i][s],
          group_match[i][s],
          wake,
          wake_ok,
          rd_ready[i*IQ_SRCS+s],
          rd_spec[i*IQ_SRCS+s],
          hits,
          replay_clr
        );
      end
      slot_data[i].dst_tag = disp_entry[i].dst_tag;
      slot_data[i].dst_valid = disp_entry[i].dst_valid;
      slot_data[i].dst_fp = disp_entry[i].dst_fp;
      slot_data[i].head_mask = disp_entry[i].head.br_mask & ~cleared;
      slot_data[i].tail_mask = (slot_pair_in[i] ? disp_entry[i].tail.br_mask :
                                disp_entry[i].head.br_mask) & ~cleared;
      slot_data[i].rob_idx = disp_entry[i].head.rob_idx;
      slot_data[i].tail_rob_idx = disp_entry[i].tail.rob_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry writes and age-matrix allocation
  // ---------------------------------------------------------------------------
  // The data, the payload, the age matrix and the tag ready table clear take the slots
  // without this cycle's kill and flush: a dropped slot leaves a free entry (its data is
  // never read, its age row is written again at the next allocation) and clears the tag
  // of a register that the kill or flush returns to the free list, which its next
  // allocation clears as well. Only the entry's valid bit waits for the kill and flush.
  always_comb begin : p_entry_write
    for (int unsigned e = 0; e < N; e++) begin
      wr_sel[e] = 1'b0;
      wr_en[e] = 1'b0;
      wr_data[e] = slot_data[0];
      for (int unsigned i = 0; i < W; i++) begin
        wr_slot_onehot[i][e] = slot_sel[i] && free_onehot[i][e];
        if (wr_slot_onehot[i][e]) begin
          wr_sel[e] = 1'b1;
          wr_en[e] = slot_write[i];
          wr_data[e] = slot_data[i];
        end
      end
    end
    for (int unsigned i = 0; i < W; i++) begin
      alloc_valid[i] = slot_sel[i];
      alloc_index[i] = free_index[i];
      clr_valid[i] = slot_sel[i] && disp_entry[i].dst_valid;
      clr_fp[i] = disp_entry[i].dst_fp;
      clr_tag[i] = disp_entry[i].dst_tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Pending pair: the entry with its pending bit set takes the tail or is released
  // ---------------------------------------------------------------------------
  logic pend_tail_killed;
  logic pend_cpl_any;
  logic pend_rel_any;
  iq_src_t pend_src_in;

  always_comb begin : p_pending
    pend_tail_killed = (pend_tail_mask & kill_mask) != '0;
    pend_cpl_any = pend_tail_valid && !pend_tail_killed && !flush;
    pend_rel_any = (pend_release || (pend_tail_valid && pend_tail_killed)) && !flush;
    pend_sel = pend_tail_valid ? entry_pending : '0;
    pend_cpl = pend_cpl_any ? entry_pending : '0;
    pend_rel = pend_rel_any ? entry_pending : '0;
    // A tail removed by the kill is written with an invalid source: the head goes alone.
    pend_src_in = pend_tail_src;
    pend_src_in.valid = pend_tail_src.valid && !pend_tail_killed;
    pend_data.src = dispatch_src(pend_src_in, pend_group_match, wake, wake_ok,
                                 rd_ready[NUM_RD-1], rd_spec[NUM_RD-1], hits, replay_clr);
    pend_data.tail_mask = pend_tail_mask & ~cleared;
    pend_data.tail_kind = tail_kind_of(pend_tail_fu);
    pend_data.tail_rob_idx = pend_tail_rob_idx;
  end

  // ---------------------------------------------------------------------------
  // Free count of the next cycle, from registers and three late terms, each the value of
  // an entry freed whatever this cycle's kill and flush do:
  //   N - (valid entries) - (dispatch slots, dropped or not)
  //     + (issued entries whose set is the slot resolved now as a hit)
  //     + (grant frees counted by select).
  // Entries freed only by the kill or flush (and dropped slots) are counted one cycle
  // later, from their valid bits. The per-slot counts of issued entries are formed from
  // registers, so ld_resolve only selects one of them; the multiplexer between the sums
  // keeps the grant-free count out of the population-count tree, at its final adder.
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_BITS = IQ_IDX_BITS + 1;
  logic [COUNT_BITS-1:0] occupied;
  logic [COUNT_BITS-1:0] free_base;
  logic [LD_SPEC_SLOTS-1:0][COUNT_BITS-1:0] issued_on_slot;
  logic [COUNT_BITS-1:0] resolve_frees;
  logic resolve_hit;
  logic [COUNT_BITS-1:0] free_after_resolve;
  logic [COUNT_BITS-1:0] free_count_d;

  always_comb begin : p_free_base
    occupied = '0;
    for (int unsigned e = 0; e < N; e++) begin
      occupied += COUNT_BITS'(entry_valid[e]);
    end
    // Every dispatch slot, without the free-entry search (a slot finds a free entry, as
    // dispatch writes at most free_count slots).
    for (int unsigned i = 0; i < W; i++) begin
      occupied += COUNT_BITS'(disp_valid[i]);
    end
    free_base = COUNT_BITS'(N) - occupied;
  end

  always_comb begin : p_issued_on_slot
    for (int unsigned k = 0; k < LD_SPEC_SLOTS; k++) begin
      issued_on_slot[k] = '0;
      for (int unsigned e = 0; e < N; e++) begin
        issued_on_slot[k] += COUNT_BITS'(entry_issued[e] && (entry_spec[e] == ld_spec_t'(1) << k));
      end
    end
  end

  always_comb begin : p_free_count
    resolve_hit = hits != '0;
    resolve_frees = '0;
    for (int unsigned k = 0; k < LD_SPEC_SLOTS; k++) begin
      resolve_frees |= resolved[k] ? issued_on_slot[k] : '0;
    end
    free_after_resolve = resolve_hit ? (free_base + resolve_frees) : free_base;
    free_count_d = free_after_resolve + COUNT_BITS'(grant_free_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= COUNT_BITS'(N);
    end else begin
      free_count <= free_count_d;
    end
  end

endmodule
