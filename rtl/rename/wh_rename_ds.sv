// wh_rename_ds: dispatch (DS) of the rename unit.
//
// Function: decides whether the DS group is written this cycle: it must fit the ROB, IQ,
//   LQ and SQ free counts; a group that holds a pending head is written only together
//   with its tail's group leaving RN2 and when the counts cover both groups (the pending
//   rule); a group that completes a pending pair is always written (its resources were
//   covered in the previous cycle), and its own pending head is released when its pending
//   rule fails. Binds ALU entries to P0/P1 and FMA entries to P6/P7 by alternation (each
//   pair of ports with its own alternation), drives the ROB, IQ and LSQ
//   writes with this cycle's resolved mask bits removed, and registers the performance
//   events.
// Latency: combinational from the DS registers and the published counts; events are
//   registered (one cycle after the event).
// Handshakes: valid bits only in a cycle with go; nothing is written with a kill or flush.
module wh_rename_ds #(
  parameter int unsigned W = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // DS registers
  input logic ds_valid,
  input wh_rename_pkg::ds_cnt_t ds_cnt,
  input logic [W-1:0] ds_rob_v,
  input wh_core_pkg::rob_entry_t [W-1:0] ds_rob,
  input logic [W-1:0] ds_iq_v,
  input wh_core_pkg::iq_entry_t [W-1:0] ds_iq,
  input wh_rename_pkg::pcls_e [W-1:0] ds_iq_cls,
  input logic [W-1:0] ds_lsq_v,
  input wh_core_pkg::lsq_alloc_t [W-1:0] ds_lsq,
  input logic ds_pend,
  input wh_rename_pkg::slot_t ds_pend_iq,
  input wh_rename_pkg::slot_t ds_pend_rob,
  input logic ds_forced,
  input wh_core_pkg::iq_tail_t ds_ptail,
  input wh_rename_pkg::cnt_t ds_n_pairs,
  input wh_rename_pkg::cnt_t ds_n_fp_pairs,
  // RN2 group (the pending head's tail group)
  input logic rn2_valid,
  input logic rn2_ok,
  input wh_rename_pkg::ds_cnt_t rn2_cnt,
  // Published free counts
  input logic [wh_core_pkg::ROB_IDX_BITS:0] rob_free,
  input logic [wh_core_pkg::IQ_IDX_BITS:0] iq_free,
  input logic [wh_core_pkg::LQ_IDX_BITS:0] lq_free,
  input logic [wh_core_pkg::SQ_IDX_BITS:0] sq_free,
  // Kill, flush, this cycle's resolved mask bits
  input logic kill,
  input logic flush,
  input wh_core_pkg::br_mask_t cleared,
  // Decision
  output logic go,
  output logic pend_confirm,
  output logic release_pend,
  // Writes
  output logic [W-1:0] rob_valid,
  output wh_core_pkg::rob_entry_t [W-1:0] rob_entry,
  output logic [W-1:0] iq_valid,
  output wh_core_pkg::iq_entry_t [W-1:0] iq_entry,
  output logic iq_pend_tail_valid,
  output wh_core_pkg::iq_tail_t iq_pend_tail,
  output logic iq_pend_release,
  output logic [W-1:0] lsq_valid,
  output wh_core_pkg::lsq_alloc_t [W-1:0] lsq_entry,
  // Performance events
  input wh_rename_pkg::cnt_t rn2_ptr_rejected,
  input logic stall_preg,
  input logic stall_fp_preg,
  input logic stall_ckpt,
  output wh_core_pkg::perf_rename_t perf
);

  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (W < 1 || W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename_ds: W must be between 1 and 4");
  end

  // ---------------------------------------------------------------------------
  // Resource check and the pending-pair rule
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SHORT_NONE,
    SHORT_ROB,
    SHORT_IQ,
    SHORT_LQ,
    SHORT_SQ
  } short_e;

  function automatic short_e first_short(logic [3:0] n_rob, logic [3:0] n_iq, logic [3:0] n_lq,
                                         logic [3:0] n_sq, logic [ROB_IDX_BITS:0] f_rob,
                                         logic [IQ_IDX_BITS:0] f_iq, logic [LQ_IDX_BITS:0] f_lq,
                                         logic [SQ_IDX_BITS:0] f_sq);
    if (f_rob < (ROB_IDX_BITS + 1)'(n_rob)) return SHORT_ROB;
    if (f_iq < (IQ_IDX_BITS + 1)'(n_iq)) return SHORT_IQ;
    if (f_lq < (LQ_IDX_BITS + 1)'(n_lq)) return SHORT_LQ;
    if (f_sq < (SQ_IDX_BITS + 1)'(n_sq)) return SHORT_SQ;
    return SHORT_NONE;
  endfunction

  short_e short_a;
  short_e short_ab;
  logic fits_a;
  logic pend_ok;

  always_comb begin : p_check
    short_a = first_short(4'(ds_cnt.n_rob), 4'(ds_cnt.n_iq), 4'(ds_cnt.n_lq),
                          4'(ds_cnt.n_sq), rob_free, iq_free, lq_free, sq_free);
    short_ab = first_short(4'(ds_cnt.n_rob) + 4'(rn2_cnt.n_rob),
                           4'(ds_cnt.n_iq) + 4'(rn2_cnt.n_iq),
                           4'(ds_cnt.n_lq) + 4'(rn2_cnt.n_lq),
                           4'(ds_cnt.n_sq) + 4'(rn2_cnt.n_sq),
                           rob_free, iq_free, lq_free, sq_free);
    fits_a = (short_a == SHORT_NONE);
    pend_ok = rn2_valid && rn2_ok && (short_ab == SHORT_NONE);
    go = ds_valid && !kill && !flush && (ds_forced || (fits_a && (!ds_pend || pend_ok)));
    release_pend = go && ds_pend && !pend_ok;
    pend_confirm = go && ds_pend && pend_ok;
  end

  // ---------------------------------------------------------------------------
  // Port binding: ALU entries alternate between P0 and P1, FMA entries between P6 and P7;
  // an entry bound to one port of a pair by its class moves that pair's alternation to
  // the other port. A released pending head is bound as a single of its class.
  // ---------------------------------------------------------------------------
  logic alu_next_q;
  logic alu_next_d;
  logic fp_next_q;
  logic fp_next_d;
  port_e [W-1:0] port;

  always_comb begin : p_ports
    logic t;
    logic f;
    t = alu_next_q;
    f = fp_next_q;
    for (int unsigned k = 0; k < W; k++) begin
      pcls_e c;
      c = ds_iq_cls[k];
      if (release_pend && (ds_pend_iq == slot_t'(k))) begin
        c = (ds_iq[k].head.fu == FU_FMA) ? PCLS_FALT : PCLS_ALT;
      end
      port[k] = pcls_port(c, t, f);
      if (ds_iq_v[k]) begin
        if (c == PCLS_ALT) t = ~t;
        else if (c == PCLS_P0) t = 1'b1;
        else if (c == PCLS_P1) t = 1'b0;
        if (c == PCLS_FALT) f = ~f;
        else if (c == PCLS_P6) f = 1'b1;
        else if (c == PCLS_P7) f = 1'b0;
      end
    end
    alu_next_d = go ? t : alu_next_q;
    fp_next_d = go ? f : fp_next_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_next_q <= 1'b0;
      fp_next_q <= 1'b0;
    end else begin
      alu_next_q <= alu_next_d;
      fp_next_q <= fp_next_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  always_comb begin : p_writes
    for (int unsigned i = 0; i < W; i++) begin
      rob_valid[i] = go && ds_rob_v[i];
      rob_entry[i] = ds_rob[i];
      if (release_pend && (ds_pend_rob == slot_t'(i))) rob_entry[i].pair_head = 1'b0;
      iq_valid[i] = go && ds_iq_v[i];
      iq_entry[i] = ds_iq[i];
      iq_entry[i].port = port[i];
      iq_entry[i].head.br_mask = ds_iq[i].head.br_mask & ~cleared;
      iq_entry[i].tail.br_mask = ds_iq[i].tail.br_mask & ~cleared;
      if (release_pend && (ds_pend_iq == slot_t'(i))) iq_entry[i].pending = 1'b0;
      lsq_valid[i] = go && ds_lsq_v[i];
      lsq_entry[i] = ds_lsq[i];
      lsq_entry[i].br_mask = ds_lsq[i].br_mask & ~cleared;
    end
    iq_pend_tail_valid = go && ds_forced;
    iq_pend_tail = ds_ptail;
    iq_pend_tail.tail.br_mask = ds_ptail.tail.br_mask & ~cleared;
    // A kill removes the forced group; the release covers a pending head the kill spares.
    iq_pend_release = ds_valid && ds_forced && kill && !flush;
  end

  // ---------------------------------------------------------------------------
  // Performance events (registered)
  // ---------------------------------------------------------------------------
  perf_rename_t perf_d;

  always_comb begin : p_perf
    short_e s;
    s = SHORT_NONE;
    if (ds_valid && !go && !kill && !flush) begin
      if (!fits_a) s = short_a;
      else if (ds_pend && rn2_valid && rn2_ok) s = short_ab;
    end
    perf_d = '0;
    perf_d.pairs_formed = go ? (3'(ds_n_pairs) + 3'(ds_forced)) : 3'd0;
    perf_d.fp_pairs_formed = go ?
        (3'(ds_n_fp_pairs) + 3'(ds_forced && (ds_ptail.tail.fu == FU_FMA))) : 3'd0;
    perf_d.dispatch_stall_rob = (s == SHORT_ROB);
    perf_d.dispatch_stall_iq = (s == SHORT_IQ);
    perf_d.dispatch_stall_lq = (s == SHORT_LQ);
    perf_d.dispatch_stall_sq = (s == SHORT_SQ);
    perf_d.dispatch_stall_preg = stall_preg;
    perf_d.dispatch_stall_fp_preg = stall_fp_preg;
    perf_d.dispatch_stall_checkpoint = stall_ckpt;
    perf_d.pointers_rejected = 3'(rn2_ptr_rejected) + 3'(release_pend);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) perf <= '0;
    else perf <= perf_d;
  end

endmodule
