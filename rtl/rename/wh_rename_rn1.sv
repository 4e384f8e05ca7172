// wh_rename_rn1: RN1 of the rename pipeline and the RN2 registers.
//
// Function: for the group in decode's output registers, classifies every slot, finds
//   where each source and each destination's previous mapping comes from (an older slot
//   of the group, the group in RN2, or the map table of its class, read here; x5 and f5
//   are different registers), forms pairs
//   (wh_rename_form), counts what the group needs, and registers all of it into RN2.
//   While the group stays in RN2 after its pending candidate was released in DS, its
//   claimed pending tail is turned back into an ordinary instruction.
// Latency: the group taken in cycle c is in the RN2 registers in c+1.
// Handshakes: take = decode valid[0] and ready (decided by the stage control);
//   RN2 is emptied by a kill or flush, or when its group leaves without a new one.
module wh_rename_rn1 #(
  parameter int unsigned W = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Decoded group (wh_decode_if)
  input logic [W-1:0] dec_valid,
  input wh_core_pkg::dec_uop_t [W-1:0] dec_uop,
  input logic group_en,
  // Map tables (state at the start of the cycle): integer x1..x31, FP f0..f31
  input wh_core_pkg::preg_t [31:1] map,
  input wh_core_pkg::preg_t [31:0] fmap,
  // Stage control
  input logic take,
  input logic rn2_adv,
  input logic clear,
  input logic release_pend,
  // Claimed tail of the RN2 group's candidate (for the RN2 side of the same edge)
  output logic cand_claimed,
  output wh_rename_pkg::pcls_e cand_tail_cls,
  // RN2 registers
  output logic rn2_valid,
  output logic [W-1:0] rn2_slot_valid,
  output wh_rename_pkg::rn2_slot_t [W-1:0] rn2_slot,
  output wh_rename_pkg::grp_cnt_t rn2_cnt,
  output logic rn2_ptail_valid
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (W < 1 || W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename_rn1: W must be between 1 and 4");
  end

  // ---------------------------------------------------------------------------
  // Formation
  // ---------------------------------------------------------------------------
  role_e [W-1:0] f_role;
  slot_t [W-1:0] f_partner;
  tail_link_t [W-1:0] f_link;
  own_sel_e [W-1:0] f_own;
  pcls_e [W-1:0] f_tail_cls;
  logic f_ptail_ok;
  pcls_e f_ptail_cls;
  cand_t f_cand;
  cand_t prev_cand;
  cand_t rn2_cand;
  ptail_t rn2_ptail;

  assign rn2_ptail_valid = rn2_ptail.valid;

  assign prev_cand = rn2_valid ? rn2_cand : '0;

  wh_rename_form #(
      .W(W)
  ) u_form (
      .valid    (dec_valid),
      .uop      (dec_uop),
      .group_en (group_en),
      .prev_cand(prev_cand),
      .role     (f_role),
      .partner  (f_partner),
      .link     (f_link),
      .own      (f_own),
      .tail_cls (f_tail_cls),
      .ptail_ok (f_ptail_ok),
      .ptail_cls(f_ptail_cls),
      .cand     (f_cand)
  );

  assign cand_claimed = take && f_ptail_ok;
  assign cand_tail_cls = f_ptail_cls;

  // ---------------------------------------------------------------------------
  // Slot classification, offsets and counts
  // ---------------------------------------------------------------------------
  rn2_slot_t [W-1:0] nx_slot;
  grp_cnt_t nx_cnt;
  ptail_t nx_ptail;

  // A register operand that is renamed: x0 never is, f0 is an ordinary register
  function automatic logic renamed(logic v, logic fp, areg_t r);
    return v && (fp || (r != '0));
  endfunction

  always_comb begin : p_classify
    cnt_t n_alloc;
    cnt_t n_falloc;
    cnt_t n_br;
    cnt_t n_lq;
    cnt_t n_sq;
    cnt_t n_rob;
    cnt_t n_iq;
    n_alloc = '0;
    n_falloc = '0;
    n_br = '0;
    n_lq = '0;
    n_sq = '0;
    n_rob = '0;
    n_iq = '0;
    for (int unsigned i = 0; i < W; i++) begin
      logic rob_only;
      rob_only = (dec_uop[i].fu == FU_SYS) || dec_uop[i].exc.valid;
      nx_slot[i] = '0;
      nx_slot[i].uop.ftq_idx = dec_uop[i].ftq_idx;
      nx_slot[i].uop.ftq_offset = dec_uop[i].ftq_offset;
      nx_slot[i].uop.insn = dec_uop[i].insn;
      nx_slot[i].uop.is_rvc = dec_uop[i].is_rvc;
      nx_slot[i].uop.fu = dec_uop[i].fu;
      nx_slot[i].uop.op = dec_uop[i].op;
      nx_slot[i].uop.op32 = dec_uop[i].op32;
      nx_slot[i].uop.mem_size = dec_uop[i].mem_size;
      nx_slot[i].uop.mem_unsigned = dec_uop[i].mem_unsigned;
      nx_slot[i].uop.src1_sel = dec_uop[i].src1_sel;
      nx_slot[i].uop.src2_sel = dec_uop[i].src2_sel;
      nx_slot[i].uop.imm = dec_uop[i].imm;
      nx_slot[i].uop.csr_imm = dec_uop[i].csr_imm;
      nx_slot[i].uop.rd = dec_uop[i].rd;
      nx_slot[i].uop.rs1 = dec_uop[i].rs1;
      nx_slot[i].uop.rs2 = dec_uop[i].rs2;
      nx_slot[i].uop.rd_fp = dec_uop[i].rd_fp;
      nx_slot[i].uop.rs1_fp = dec_uop[i].rs1_fp;
      nx_slot[i].uop.rs2_fp = dec_uop[i].rs2_fp;
      nx_slot[i].uop.fp_fmt = dec_uop[i].fp_fmt;
      nx_slot[i].uop.fp_rm = dec_uop[i].fp_rm;
      nx_slot[i].uop.fp_dirty = dec_uop[i].fp_dirty;
      nx_slot[i].uop.pred_taken = dec_uop[i].pred_taken;
      nx_slot[i].uop.serialize = dec_uop[i].serialize;
      nx_slot[i].uop.exc = dec_uop[i].exc;
      nx_slot[i].uop.trig = dec_uop[i].trig;
      nx_slot[i].uop.trig_exec = dec_uop[i].trig_exec;
      nx_slot[i].rob_only = rob_only;
      nx_slot[i].alloc = dec_valid[i] && !rob_only &&
          renamed(dec_uop[i].rd_valid, dec_uop[i].rd_fp, dec_uop[i].rd);
      nx_slot[i].is_br = dec_valid[i] && !rob_only && (dec_uop[i].fu == FU_BRU);
      nx_slot[i].is_load = dec_valid[i] && !rob_only && (dec_uop[i].fu == FU_LOAD);
      nx_slot[i].is_squser = dec_valid[i] && !rob_only &&
          ((dec_uop[i].fu == FU_STORE) || (dec_uop[i].fu == FU_AMO));
      nx_slot[i].rs1_v = renamed(dec_uop[i].rs1_valid, dec_uop[i].rs1_fp, dec_uop[i].rs1);
      nx_slot[i].rs2_v = renamed(dec_uop[i].rs2_valid, dec_uop[i].rs2_fp, dec_uop[i].rs2);
      nx_slot[i].rs3_v = dec_uop[i].rs3_valid;
      nx_slot[i].dst_off = dec_uop[i].rd_fp ? slot_t'(n_falloc) : slot_t'(n_alloc);
      nx_slot[i].br_rank = slot_t'(n_br);
      nx_slot[i].ld_off = slot_t'(n_lq);
      nx_slot[i].sq_off = slot_t'(n_sq);
      nx_slot[i].role = f_role[i];
      nx_slot[i].partner = f_partner[i];
      nx_slot[i].link = f_link[i];
      nx_slot[i].own = f_own[i];
      nx_slot[i].tail_cls = f_tail_cls[i];
      nx_slot[i].ptr_used = dec_valid[i] && group_en && dec_uop[i].mop_ptr.valid &&
          !dec_uop[i].mop_ptr.harmful;
      if (nx_slot[i].alloc && !dec_uop[i].rd_fp) n_alloc++;
      if (nx_slot[i].alloc && dec_uop[i].rd_fp) n_falloc++;
      if (nx_slot[i].is_br) n_br++;
      if (nx_slot[i].is_load) n_lq++;
      if (nx_slot[i].is_squser) n_sq++;
      if (dec_valid[i]) n_rob++;
      if (dec_valid[i] && !rob_only && (f_role[i] != ROLE_TAIL) && (f_role[i] != ROLE_PTAIL)) begin
        n_iq++;
      end
    end
    nx_cnt.n_rob = n_rob;
    nx_cnt.n_alloc = n_alloc;
    nx_cnt.n_falloc = n_falloc;
    nx_cnt.n_br = n_br;
    nx_cnt.n_iq = n_iq;
    nx_cnt.n_lq = n_lq;
    nx_cnt.n_sq = n_sq;
    nx_ptail.valid = f_ptail_ok;
    nx_ptail.slot = prev_cand.pos;
  end

  // ---------------------------------------------------------------------------
  // Dependences: older slot of the group, the RN2 group, or the map table
  // ---------------------------------------------------------------------------
  // Destinations (class and number) of the older slots and of the RN2 group, for the
  // dependence check
  reg_key_t [W-1:0] grp_rd;
  logic [W-1:0] grp_alloc;
  reg_key_t [W-1:0] prev_rd;
  logic [W-1:0] prev_alloc;
  reg_key_t [W-1:0] key_rs1;
  reg_key_t [W-1:0] key_rs2;
  reg_key_t [W-1:0] key_rs3;

  always_comb begin : p_dst_lists
    for (int unsigned k = 0; k < W; k++) begin
      key_rs1[k] = reg_key(dec_uop[k].rs1_fp, dec_uop[k].rs1);
      key_rs2[k] = reg_key(dec_uop[k].rs2_fp, dec_uop[k].rs2);
      key_rs3[k] = reg_key(1'b1, dec_uop[k].rs3);
      grp_rd[k] = reg_key(dec_uop[k].rd_fp, dec_uop[k].rd);
      grp_alloc[k] = nx_slot[k].alloc;
      prev_rd[k] = reg_key(rn2_slot[k].uop.rd_fp, rn2_slot[k].uop.rd);
      prev_alloc[k] = rn2_valid && rn2_slot[k].alloc;
    end
  end

  function automatic src_ref_t find_src(reg_key_t r, int unsigned i, reg_key_t [W-1:0] g_rd,
                                        logic [W-1:0] g_alloc, reg_key_t [W-1:0] p_rd,
                                        logic [W-1:0] p_alloc, preg_t [31:1] mp, preg_t [31:0] fmp);
    src_ref_t s;
    s.from = SRC_MAP;
    s.slot = '0;
    s.map_preg = '0;
    for (int unsigned a = 0; a < 32; a++) begin
      if (r == reg_key(1'b1, areg_t'(a))) s.map_preg = fmp[a];
      if ((a != 0) && (r == reg_key(1'b0, areg_t'(a)))) s.map_preg = mp[a];
    end
    for (int unsigned k = 0; k < W; k++) begin
      if (p_alloc[k] && (p_rd[k] == r)) begin
        s.from = SRC_PREV;
        s.slot = slot_t'(k);
      end
    end
    for (int unsigned k = 0; k < W; k++) begin
      if ((k < i) && g_alloc[k] && (g_rd[k] == r)) begin
        s.from = SRC_GRP;
        s.slot = slot_t'(k);
      end
    end
    return s;
  endfunction

  rn2_slot_t [W-1:0] nx_slot_dep;

  always_comb begin : p_deps
    for (int unsigned i = 0; i < W; i++) begin
      nx_slot_dep[i] = nx_slot[i];
      nx_slot_dep[i].src1 = find_src(key_rs1[i], i, grp_rd, grp_alloc, prev_rd, prev_alloc,
                                     map, fmap);
      nx_slot_dep[i].src2 = find_src(key_rs2[i], i, grp_rd, grp_alloc, prev_rd, prev_alloc,
                                     map, fmap);
      nx_slot_dep[i].src3 = find_src(key_rs3[i], i, grp_rd, grp_alloc, prev_rd, prev_alloc,
                                     map, fmap);
      nx_slot_dep[i].dst = find_src(grp_rd[i], i, grp_rd, grp_alloc, prev_rd, prev_alloc, map,
                                    fmap);
    end
  end

  // ---------------------------------------------------------------------------
  // RN2 registers
  // ---------------------------------------------------------------------------
  // Control: valid; a release in DS drops the claimed pending tail of the group that
  // stays in RN2 (its tail becomes an ordinary instruction with its own IQ entry).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rn2_valid <= 1'b0;
      rn2_ptail <= '0;
    end else if (clear) begin
      rn2_valid <= 1'b0;
      rn2_ptail <= '0;
    end else if (take) begin
      rn2_valid <= 1'b1;
      rn2_ptail <= nx_ptail;
    end else if (rn2_adv) begin
      rn2_valid <= 1'b0;
      rn2_ptail <= '0;
    end else if (release_pend) begin
      rn2_ptail.valid <= 1'b0;
    end
  end

  // Datapath: written when a group is taken; the release edits the tail slot's role and
  // the IQ count.
  always_ff @(posedge clk) begin
    if (take) begin
      rn2_slot_valid <= dec_valid;
      rn2_slot <= nx_slot_dep;
      rn2_cnt <= nx_cnt;
      rn2_cand <= f_cand;
    end else if (release_pend && !rn2_adv && rn2_ptail.valid) begin
      for (int unsigned k = 0; k < W; k++) begin
        if (rn2_ptail.slot == slot_t'(k)) rn2_slot[k].role <= ROLE_NONE;
      end
      rn2_cnt.n_iq <= rn2_cnt.n_iq + cnt_t'(1);
    end
  end

endmodule
