// wh_rename_chk: assertions for wh_rename (bound; interface signals and a few internal nets).
//
// Checks: ROB, IQ and LSQ write slots packed and within the published free counts; nothing
//   written in a kill or flush cycle; at most one pending head a cycle, completed or
//   released in the next cycle, and no completion without one; a group that completes a
//   pending pair is written unless a kill or flush removes it; a pending head in DS has its
//   tail group in RN2; integer pairs on P0 or P1 only, a branch tail on P0, a store tail
//   on P1; FP pairs of two FMA operations on P6 or P7 with an FP MOP tag, and the head's
//   rs3 in source field 2 with no own tail source; the fixed ports of the FP operations;
//   source and destination classes as in the entry's uop; at_head_only only for CSR and
//   AMO entries; distinct destinations of one class (non-zero for integer) and distinct
//   checkpoints within a group; kills and correct resolutions name busy checkpoints; both
//   free-list counts within their capacities; decode ready whenever RN2 is empty.
// Bind (from a bench):
//   bind wh_rename wh_rename_chk #(.CFG(CFG)) u_chk (.clk(clk), .rst_n(rst_n), ...
//       see tb_rename.sv);
module wh_rename_chk #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned FL_BITS = $clog2(CFG.phys_regs - 32) + 1,
  localparam int unsigned FFL_BITS = $clog2(CFG.fp_phys_regs - 32) + 1
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Decode
  input logic [W-1:0] dec_valid,
  input logic dec_ready,
  // Dispatch
  input logic [W-1:0] rob_valid,
  input wh_core_pkg::rob_entry_t [W-1:0] rob_entry,
  input logic [wh_core_pkg::ROB_IDX_BITS:0] rob_free,
  input logic [W-1:0] iq_valid,
  input wh_core_pkg::iq_entry_t [W-1:0] iq_entry,
  input logic iq_pend_tail_valid,
  input logic iq_pend_release,
  input logic [wh_core_pkg::IQ_IDX_BITS:0] iq_free,
  input logic [W-1:0] lsq_valid,
  input wh_core_pkg::lsq_alloc_t [W-1:0] lsq_entry,
  input logic [wh_core_pkg::LQ_IDX_BITS:0] lq_free,
  input logic [wh_core_pkg::SQ_IDX_BITS:0] sq_free,
  // Branch, flush
  input wh_core_pkg::br_resolve_t [1:0] resolve,
  input wh_core_pkg::br_kill_t kill,
  input logic flush,
  // Internal state
  input logic rn2_valid,
  input logic rn2_ptail_valid,
  input logic ds_valid,
  input logic ds_pend,
  input logic ds_forced,
  input logic ds_go,
  input wh_core_pkg::br_mask_t ckpt_busy,
  input logic [FL_BITS-1:0] fl_count,
  input logic [FFL_BITS-1:0] fp_fl_count
);

  import wh_core_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!chk_en);

  function automatic int unsigned popcount(logic [W-1:0] v);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < W; i++) if (v[i]) n++;
    return n;
  endfunction

  function automatic logic packed_from_0(logic [W-1:0] v);
    for (int unsigned i = 1; i < W; i++) if (v[i] && !v[i-1]) return 1'b0;
    return 1'b1;
  endfunction

  logic [W-1:0] iq_pending;
  logic [W-1:0] lq_use;
  logic [W-1:0] sq_use;
  logic pend_write;

  always_comb begin
    for (int unsigned i = 0; i < W; i++) begin
      iq_pending[i] = iq_valid[i] && iq_entry[i].pending;
      lq_use[i] = lsq_valid[i] && lsq_entry[i].is_load;
      sq_use[i] = lsq_valid[i] && lsq_entry[i].is_store;
    end
    pend_write = (iq_pending != '0);
  end

  // ---------------------------------------------------------------------------
  // Slots and credits
  // ---------------------------------------------------------------------------
  a_rob_packed :
  assert property (packed_from_0(rob_valid));
  a_iq_packed :
  assert property (packed_from_0(iq_valid));
  a_lsq_packed :
  assert property (packed_from_0(lsq_valid));
  // A group that completes a pending pair is written also in the cycle after the ROB
  // takes an event at commit, when the ROB publishes no free entries and drops it (the
  // flush follows); every other group fits the published count.
  a_rob_credit :
  assert property ((ds_forced && rob_free == '0) || popcount(rob_valid) <= 32'(rob_free));
  a_iq_credit :
  assert property (popcount(iq_valid) <= 32'(iq_free));
  a_lq_credit :
  assert property (popcount(lq_use) <= 32'(lq_free));
  a_sq_credit :
  assert property (popcount(sq_use) <= 32'(sq_free));
  a_lsq_kind :
  assert property ((lsq_valid & ~(lq_use | sq_use)) == '0);
  a_iq_within_rob :
  assert property (popcount(iq_valid) <= popcount(rob_valid));

  a_no_write_on_recovery :
  assert property (
      (kill.valid || flush) |-> (rob_valid == '0) && (iq_valid == '0) && (lsq_valid == '0) &&
      !iq_pend_tail_valid);

  // ---------------------------------------------------------------------------
  // Pending pairs
  // ---------------------------------------------------------------------------
  a_one_pending :
  assert property (popcount(iq_pending) <= 1);
  a_pending_followed :
  assert property (pend_write |=> iq_pend_tail_valid || iq_pend_release || flush);
  a_completion_has_head :
  assert property (iq_pend_tail_valid |-> $past(pend_write));
  a_release_has_head :
  assert property (iq_pend_release |-> $past(pend_write));
  a_not_both :
  assert property (!(iq_pend_tail_valid && iq_pend_release));
  a_forced_goes :
  assert property (ds_valid && ds_forced && !kill.valid && !flush |-> ds_go);
  a_pend_tail_group :
  assert property (ds_valid && ds_pend |-> rn2_valid && rn2_ptail_valid);
  a_ptail_head :
  assert property (rn2_valid && rn2_ptail_valid |-> ds_valid && ds_pend);

  // ---------------------------------------------------------------------------
  // Entry contents
  // ---------------------------------------------------------------------------
  function automatic logic fp_fu(fu_e fu);
    return (fu == FU_FMA) || (fu == FU_FDIV) || (fu == FU_FMISC) || (fu == FU_FCVT);
  endfunction

  // Port of an FP operation or an FP load or store, by the integration specification
  function automatic logic fp_port_ok(exe_uop_t u, port_e p);
    case (u.fu)
      FU_FMA: return (p == PORT_FP0) || (p == PORT_FP1);
      FU_FDIV: return p == PORT_FP1;
      FU_FMISC: return p == ((u.op.fp == FP_MV_F_X) ? PORT_FP1 : PORT_FP0);
      FU_FCVT: return p == ((u.op.fp == FP_CVT_F_X) ? PORT_FP1 : PORT_FP0);
      default: return (p != PORT_FP0) && (p != PORT_FP1);
    endcase
  endfunction

  for (genvar k = 0; k < W; k++) begin : g_entry
    logic grouped;
    logic fp_head;
    logic int_tail;    // an integer pair's tail: no FP operation, no FP store data
    assign grouped = iq_valid[k] && (iq_entry[k].is_pair || iq_entry[k].pending);
    assign fp_head = iq_entry[k].head.fu == FU_FMA;
    assign int_tail = !fp_fu(iq_entry[k].tail.fu) && !iq_entry[k].tail.prs2_fp;
    a_pair_port :
    assert property (
        grouped && !fp_head |-> (iq_entry[k].port == PORT_ALU0) ||
        (iq_entry[k].port == PORT_ALU1));
    a_fp_pair_port :
    assert property (
        grouped && fp_head |-> (iq_entry[k].port == PORT_FP0) || (iq_entry[k].port == PORT_FP1));
    a_fp_pair_classes :
    assert property (
        grouped && fp_head |-> iq_entry[k].dst_fp &&
        (!iq_entry[k].is_pair || (iq_entry[k].tail.fu == FU_FMA)));
    a_int_pair_classes :
    assert property (
        grouped && !fp_head |-> !iq_entry[k].dst_fp && (!iq_entry[k].is_pair || int_tail));
    a_fp_pair_link :
    assert property (
        iq_valid[k] && iq_entry[k].is_pair && fp_head |->
        (iq_entry[k].tail_link != '0) &&
        (!iq_entry[k].tail_link.src3 || iq_entry[k].tail.prs3_valid));
    a_int_pair_link :
    assert property (
        iq_valid[k] && iq_entry[k].is_pair && !fp_head |->
        !iq_entry[k].tail_link.src3 && (iq_entry[k].tail_link != '0));
    // An R4 head keeps its rs3 in field 2, so the tail reads the head's result only
    a_fp_pair_r4_field :
    assert property (
        iq_valid[k] && iq_entry[k].is_pair && fp_head && iq_entry[k].head.prs3_valid |->
        iq_entry[k].src[2].valid && iq_entry[k].src[2].fp &&
        ((iq_entry[k].tail.prs1_valid && !iq_entry[k].tail_link.src1) ||
         (iq_entry[k].tail.prs2_valid && !iq_entry[k].tail_link.src2) ||
         (iq_entry[k].tail.prs3_valid && !iq_entry[k].tail_link.src3)) == 1'b0);
    a_port_fixed :
    assert property (iq_valid[k] |-> fp_port_ok(iq_entry[k].head, iq_entry[k].port));
    a_src_classes :
    assert property (
        iq_valid[k] |->
        (iq_entry[k].src[0].fp == (iq_entry[k].head.prs1_valid && iq_entry[k].head.prs1_fp)) &&
        (iq_entry[k].src[1].fp == (iq_entry[k].head.prs2_valid && iq_entry[k].head.prs2_fp)) &&
        (iq_entry[k].src[0].valid == iq_entry[k].head.prs1_valid) &&
        (iq_entry[k].src[1].valid == iq_entry[k].head.prs2_valid) &&
        (!iq_entry[k].head.prs3_valid || (iq_entry[k].src[2].valid && iq_entry[k].src[2].fp)));
    a_dst_class :
    assert property (
        iq_valid[k] |-> (iq_entry[k].dst_fp == (iq_entry[k].dst_valid &&
        iq_entry[k].head.pdst_fp)) && (iq_entry[k].dst_valid == iq_entry[k].head.pdst_valid));
    a_lsq_fp :
    assert property (lsq_valid[k] && lsq_entry[k].fp |-> !lsq_entry[k].is_amo);
    a_branch_tail_p0 :
    assert property (
        iq_valid[k] && iq_entry[k].is_pair && (iq_entry[k].tail.fu == FU_BRU) |->
        iq_entry[k].port == PORT_ALU0);
    a_store_tail_p1 :
    assert property (
        iq_valid[k] && iq_entry[k].is_pair && (iq_entry[k].tail.fu == FU_STORE) |->
        iq_entry[k].port == PORT_ALU1);
    a_head_only :
    assert property (
        iq_valid[k] |-> iq_entry[k].at_head_only ==
        ((iq_entry[k].head.fu == FU_CSR) || (iq_entry[k].head.fu == FU_AMO)));
    a_pair_head_alu :
    assert property (
        grouped |-> ((iq_entry[k].head.fu == FU_ALU) || fp_head) && iq_entry[k].dst_valid);
    a_no_sys_in_iq :
    assert property (iq_valid[k] |-> iq_entry[k].head.fu != FU_SYS);
    for (genvar j = 0; j < k; j++) begin : g_pairwise
      a_distinct_pdst :
      assert property (
          rob_valid[k] && rob_valid[j] && rob_entry[k].rd_valid && rob_entry[j].rd_valid &&
          (rob_entry[k].rd_fp == rob_entry[j].rd_fp) |-> rob_entry[k].pdst != rob_entry[j].pdst);
      a_distinct_br_tag :
      assert property (
          rob_valid[k] && rob_valid[j] && rob_entry[k].is_branch && rob_entry[j].is_branch |->
          rob_entry[k].br_tag != rob_entry[j].br_tag);
    end
    a_pdst_nonzero :
    assert property (
        rob_valid[k] && rob_entry[k].rd_valid && !rob_entry[k].rd_fp |-> rob_entry[k].pdst != '0);
    a_rd_fp_valid :
    assert property (rob_valid[k] && rob_entry[k].rd_fp |-> rob_entry[k].rd_valid);
    a_complete_only_rob :
    assert property (
        rob_valid[k] && rob_entry[k].complete |-> !rob_entry[k].rd_valid &&
        !rob_entry[k].is_branch && !rob_entry[k].is_load && !rob_entry[k].is_store);
  end

  // ---------------------------------------------------------------------------
  // Checkpoints, free list, decode handshake
  // ---------------------------------------------------------------------------
  a_kill_busy :
  assert property (kill.valid && !flush |-> ckpt_busy[kill.br_tag]);
  for (genvar j = 0; j < 2; j++) begin : g_resolve
    a_resolve_busy :
    assert property (
        resolve[j].valid && !resolve[j].mispredict && !flush |-> ckpt_busy[resolve[j].br_tag]);
  end
  a_busy_in_range :
  assert property ((ckpt_busy >> CFG.br_checkpoints) == '0);
  a_fl_capacity :
  assert property (32'(fl_count) <= CFG.phys_regs - 32);
  a_fp_fl_capacity :
  assert property (32'(fp_fl_count) <= CFG.fp_phys_regs - 32);
  a_ready_when_empty :
  assert property (!rn2_valid |-> dec_ready);
  a_dec_valid_packed :
  assert property (packed_from_0(dec_valid));

endmodule

// Bound into every instance of wh_rename (unit and top-level benches).
bind wh_rename wh_rename_chk #(
    .CFG(CFG)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dec_valid         (decode_i.valid),
    .dec_ready         (decode_i.ready),
    .rob_valid         (rob_o.valid),
    .rob_entry         (rob_o.entry),
    .rob_free          (rob_o.free_count),
    .iq_valid          (iq_o.valid),
    .iq_entry          (iq_o.entry),
    .iq_pend_tail_valid(iq_o.pend_tail_valid),
    .iq_pend_release   (iq_o.pend_release),
    .iq_free           (iq_o.free_count),
    .lsq_valid         (lsq_o.valid),
    .lsq_entry         (lsq_o.entry),
    .lq_free           (lsq_o.lq_free_count),
    .sq_free           (lsq_o.sq_free_count),
    .resolve           (branch_i.resolve),
    .kill              (branch_i.kill),
    .flush             (flush_i.valid),
    .rn2_valid         (rn2_valid),
    .rn2_ptail_valid   (rn2_ptail_valid),
    .ds_valid          (ds_valid),
    .ds_pend           (ds_pend),
    .ds_forced         (ds_forced),
    .ds_go             (ds_go),
    .ckpt_busy         (ckpt_busy),
    .fl_count          (fl_count),
    .fp_fl_count       (fp_fl_count)
);
