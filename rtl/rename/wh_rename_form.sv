// wh_rename_form: MOP pointer check and pair choice of one rename group (RN1).
//
// Function: checks the MOP pointer of every slot against the decoded instructions and
//   chooses the pairs of the group: first the tail of the RN2 group's pending candidate
//   (when its position holds an instruction that satisfies the pair rules), then the
//   heads in slot order, each with the tail its pointer names in the group, or as the
//   group's pending candidate when the tail lies in the next group. A pair is formed only
//   when every rule of the rename chapter ("Formation") holds, so a stale or aliased
//   pointer can lose a pair but never form one the rules refuse. Integer pairs have an
//   integer ALU head; FP pairs an FMA head and an FMA tail whose own operands fit IQ
//   source field 2. Registers are compared with their class ({fp, number}).
// Latency: combinational (RN1), from decode's output registers and the RN2 registers.
// Handshakes: none.
module wh_rename_form #(
  parameter int unsigned W = 4
) (
  // Decoded group (RN1)
  input logic [W-1:0] valid,
  input wh_core_pkg::dec_uop_t [W-1:0] uop,
  input logic group_en,
  // Pending candidate of the group in RN2
  input wh_rename_pkg::cand_t prev_cand,
  // Roles
  output wh_rename_pkg::role_e [W-1:0] role,
  output wh_rename_pkg::slot_t [W-1:0] partner,
  output wh_core_pkg::tail_link_t [W-1:0] link,
  output wh_rename_pkg::own_sel_e [W-1:0] own,
  output wh_rename_pkg::pcls_e [W-1:0] tail_cls,
  // The previous candidate's tail is claimed in this group, and its port class
  output logic ptail_ok,
  output wh_rename_pkg::pcls_e ptail_cls,
  // This group's pending candidate
  output wh_rename_pkg::cand_t cand
);

  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (W < 1 || W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename_form: W must be between 1 and 4");
  end

  localparam int unsigned NSRC = 3;  // rs1, rs2, rs3

  // ---------------------------------------------------------------------------
  // Per-slot properties and the register comparators shared by every rule
  // ---------------------------------------------------------------------------
  reg_key_t [W-1:0] rd_k;
  reg_key_t [W-1:0][NSRC-1:0] src_k;
  logic [W-1:0][NSRC-1:0] src_v;
  logic [W-1:0] rd_v;
  logic [W-1:0] head_ok;
  logic [W-1:0] head_fp;      // FMA head (FP pair)
  logic [W-1:0] is_store;
  logic [W-1:0] is_load;
  logic [W-1:0] tail_alu;     // tail kinds (exception-free)
  logic [W-1:0] tail_store;
  logic [W-1:0] tail_branch;
  logic [W-1:0] tail_fma;
  logic [W-1:0] barrier;      // serializing instruction or JALR: refuses every pair across it
  logic [W-1:0] bad_taken;
  logic [W-1:0] taken;
  logic [W-1:0] ctrl;
  logic [W-1:0][NUM_KEYS-1:0] wr_onehot;
  int unsigned n_valid;

  always_comb begin : p_slot_props
    n_valid = 0;
    for (int unsigned i = 0; i < W; i++) begin
      fu_e fu;
      br_op_e br;
      logic no_exc;
      fu = uop[i].fu;
      br = uop[i].op.br;
      no_exc = !uop[i].exc.valid;
      rd_k[i] = reg_key(uop[i].rd_fp, uop[i].rd);
      src_k[i][0] = reg_key(uop[i].rs1_fp, uop[i].rs1);
      src_k[i][1] = reg_key(uop[i].rs2_fp, uop[i].rs2);
      src_k[i][2] = reg_key(1'b1, uop[i].rs3);
      // x0 is never renamed; f0 is an ordinary register
      src_v[i][0] = uop[i].rs1_valid && (uop[i].rs1_fp || (uop[i].rs1 != '0));
      src_v[i][1] = uop[i].rs2_valid && (uop[i].rs2_fp || (uop[i].rs2 != '0));
      src_v[i][2] = uop[i].rs3_valid;
      rd_v[i] = uop[i].rd_valid && (uop[i].rd_fp || (uop[i].rd != '0));
      is_store[i] = (fu == FU_STORE);
      is_load[i] = (fu == FU_LOAD);
      head_fp[i] = (fu == FU_FMA) && rd_v[i] && uop[i].rd_fp && no_exc;
      head_ok[i] = ((fu == FU_ALU) && rd_v[i] && !uop[i].rd_fp && no_exc) || head_fp[i];
      tail_alu[i] = (fu == FU_ALU) && no_exc;
      // An FP store is never a tail (its data is read from the FP register file)
      tail_store[i] = (fu == FU_STORE) && !uop[i].rs2_fp && no_exc;
      tail_branch[i] = (fu == FU_BRU) && (br != BR_JAL) && (br != BR_JALR) && no_exc;
      tail_fma[i] = (fu == FU_FMA) && no_exc;
      barrier[i] = (fu == FU_CSR) || (fu == FU_SYS) || (fu == FU_AMO) || uop[i].serialize ||
          ((fu == FU_BRU) && (br == BR_JALR));
      taken[i] = uop[i].pred_taken;
      bad_taken[i] = uop[i].pred_taken && !((fu == FU_BRU) && (br != BR_JALR));
      ctrl[i] = uop[i].mop_ptr.ctrl;
      wr_onehot[i] = rd_v[i] ? (NUM_KEYS'(1) << rd_k[i]) : '0;
      if (valid[i]) n_valid++;
    end
  end

  // wr_rd[i][m]: slot m writes slot i's destination; lk[i][j][s]: source s of slot j is
  // slot i's destination; wr_src[j][s][m]: slot m writes source s of slot j.
  logic [W-1:0][W-1:0] wr_rd;
  logic [W-1:0][W-1:0][NSRC-1:0] lk;
  logic [W-1:0][W-1:0] rd_rd;
  logic [W-1:0][NSRC-1:0][W-1:0] wr_src;

  always_comb begin : p_compare
    for (int unsigned i = 0; i < W; i++) begin
      for (int unsigned m = 0; m < W; m++) begin
        wr_rd[i][m] = rd_v[m] && (rd_k[m] == rd_k[i]);
        for (int unsigned s = 0; s < NSRC; s++) begin
          lk[i][m][s] = src_v[m][s] && (src_k[m][s] == rd_k[i]);
          wr_src[i][s][m] = rd_v[m] && (rd_k[m] == src_k[i][s]);
        end
        rd_rd[i][m] = (lk[i][m] != '0);
      end
    end
  end

  // Tail candidate for a head of class h_fp from the link bits l (rs1, rs2, rs3); its own
  // source and the port class of the pair. An FP tail's operands that do not take the
  // head's result must name one register at most (IQ source field 2), and none when the
  // head's rs3 takes that field.
  function automatic logic tail_check(
      logic h_fp, logic h_r4, logic t_alu, logic t_st, logic t_br, logic t_fma, logic [NSRC-1:0] l,
      logic [NSRC-1:0] sv, reg_key_t [NSRC-1:0] k, output own_sel_e os, output pcls_e cls);
    logic [NSRC-1:0] o;
    logic fits;
    o = sv & ~l;
    if (o[0]) os = OWN_RS1;
    else if (o[1]) os = OWN_RS2;
    else if (o[2]) os = OWN_RS3;
    else os = OWN_NONE;
    if (h_fp) begin
      fits = !(o[0] && o[1] && (k[0] != k[1])) && !(o[0] && o[2] && (k[0] != k[2])) &&
          !(o[1] && o[2] && (k[1] != k[2])) && !(h_r4 && (o != '0));
      cls = PCLS_FALT;
      return t_fma && (l != '0) && fits;
    end
    cls = t_st ? PCLS_P1 : t_br ? PCLS_P0 : PCLS_ALT;
    return (t_alu && (l[0] || l[1])) || (t_st && l[0]) || (t_br && (l[0] || l[1]));
  endfunction

  function automatic tail_link_t mk_link(logic [NSRC-1:0] l);
    tail_link_t t;
    t.src1 = l[0];
    t.src2 = l[1];
    t.src3 = l[2];
    return t;
  endfunction

  function automatic int unsigned own_idx(own_sel_e os);
    return (os == OWN_RS2) ? 1 : (os == OWN_RS3) ? 2 : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // In-group pair rules for every (i, j), i < j
  // ---------------------------------------------------------------------------
  logic [W-1:0][W-1:0] pair_ok;
  tail_link_t [W-1:0][W-1:0] pair_link;
  own_sel_e [W-1:0][W-1:0] pair_own;
  pcls_e [W-1:0][W-1:0] pair_cls;

  always_comb begin : p_pair_rules
    for (int unsigned i = 0; i < W; i++) begin
      for (int unsigned j = 0; j < W; j++) begin
        logic tc;
        logic no_write;
        logic no_barrier;
        logic no_bad;
        logic store_seen;
        logic store_load;
        logic consumer;
        logic own_written;
        logic [1:0] n_taken;
        own_sel_e os;
        pcls_e cls;
        int unsigned oi;
        tc = tail_check(head_fp[i], src_v[i][2], tail_alu[j], tail_store[j], tail_branch[j],
                        tail_fma[j], lk[i][j], src_v[j], src_k[j], os, cls);
        oi = own_idx(os);
        no_write = 1'b1;
        no_barrier = 1'b1;
        no_bad = 1'b1;
        store_seen = 1'b0;
        store_load = 1'b0;
        consumer = 1'b0;
        own_written = 1'b0;
        n_taken = '0;
        for (int unsigned m = 0; m < W; m++) begin
          if ((m > i) && (m < j)) begin
            if (wr_rd[i][m]) no_write = 1'b0;
            if (barrier[m]) no_barrier = 1'b0;
            if (bad_taken[m]) no_bad = 1'b0;
            if (taken[m] && (n_taken != 2'd2)) n_taken++;
            if (is_load[m] && store_seen) store_load = 1'b1;
            if (is_store[m]) store_seen = 1'b1;
            if (rd_rd[i][m]) consumer = 1'b1;
            if ((os != OWN_NONE) && wr_src[j][oi][m]) own_written = 1'b1;
          end
        end
        pair_ok[i][j] = (j > i) && valid[j] && head_ok[i] && tc && no_write && no_barrier &&
            no_bad && !store_load && !(consumer && own_written) && (n_taken == {1'b0, ctrl[i]});
        pair_link[i][j] = mk_link(lk[i][j]);
        pair_own[i][j] = os;
        pair_cls[i][j] = cls;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending-candidate rules of each slot (the part of the pair in this group)
  // ---------------------------------------------------------------------------
  cand_t [W-1:0] cand_of;
  logic [W-1:0] cand_rules_ok;

  always_comb begin : p_cand_rules
    for (int unsigned i = 0; i < W; i++) begin
      logic no_write;
      logic no_barrier;
      logic no_bad;
      logic store_seen;
      logic store_load;
      logic [1:0] n_taken;
      no_write = 1'b1;
      no_barrier = 1'b1;
      no_bad = 1'b1;
      store_seen = 1'b0;
      store_load = 1'b0;
      n_taken = '0;
      cand_of[i] = '0;
      for (int unsigned m = 0; m < W; m++) begin
        if ((m > i) && valid[m]) begin
          if (wr_rd[i][m]) no_write = 1'b0;
          if (barrier[m]) no_barrier = 1'b0;
          if (bad_taken[m]) no_bad = 1'b0;
          if (taken[m] && (n_taken != 2'd2)) n_taken++;
          if (is_load[m] && store_seen) store_load = 1'b1;
          if (is_store[m]) store_seen = 1'b1;
          if (rd_rd[i][m]) cand_of[i].consumer = 1'b1;
          cand_of[i].wmask |= wr_onehot[m];
        end
      end
      cand_of[i].store = store_seen;
      cand_of[i].taken = (n_taken != '0);
      cand_of[i].rd = rd_k[i];
      cand_of[i].r4 = head_fp[i] && src_v[i][2];
      cand_of[i].ctrl = ctrl[i];
      cand_of[i].head = slot_t'(i);
      cand_rules_ok[i] = head_ok[i] && no_write && no_barrier && no_bad && !store_load &&
          (n_taken <= {1'b0, ctrl[i]});
    end
  end

  // ---------------------------------------------------------------------------
  // Tail of the previous group's pending candidate
  // ---------------------------------------------------------------------------
  tail_link_t ptail_link;
  own_sel_e ptail_own;
  logic [W-1:0] ptail_at;

  always_comb begin : p_pending_tail
    logic tc;
    logic no_write;
    logic no_barrier;
    logic no_bad;
    logic store_seen;
    logic store_load;
    logic consumer;
    logic own_written;
    logic [1:0] n_taken;
    logic [W-1:0] at;
    logic [W-1:0] p_wr;   // slot m writes the candidate's destination
    logic [W-1:0] p_rd;   // slot m reads it
    logic [W-1:0] o_wr;   // slot m writes the tail's own source
    logic [W-1:0][NSRC-1:0] p_lk;
    logic [NSRC-1:0] l;
    logic [NSRC-1:0] t_sv;
    reg_key_t [NSRC-1:0] t_k;
    logic t_alu;
    logic t_st;
    logic t_br;
    logic t_fma;
    reg_key_t o;
    for (int unsigned k = 0; k < W; k++) begin
      at[k] = (prev_cand.pos == slot_t'(k));
      p_wr[k] = rd_v[k] && (rd_k[k] == prev_cand.rd);
      for (int unsigned s = 0; s < NSRC; s++) begin
        p_lk[k][s] = src_v[k][s] && (src_k[k][s] == prev_cand.rd);
      end
      p_rd[k] = (p_lk[k] != '0);
    end
    l = '0;
    t_sv = '0;
    t_k = '0;
    t_alu = 1'b0;
    t_st = 1'b0;
    t_br = 1'b0;
    t_fma = 1'b0;
    for (int unsigned k = 0; k < W; k++) begin
      if (at[k]) begin
        l = p_lk[k];
        t_sv = src_v[k];
        t_k = src_k[k];
        t_alu = tail_alu[k];
        t_st = tail_store[k];
        t_br = tail_branch[k];
        t_fma = tail_fma[k];
      end
    end
    tc = tail_check(prev_cand.rd[5], prev_cand.r4, t_alu, t_st, t_br, t_fma, l, t_sv, t_k,
                    ptail_own, ptail_cls);
    o = t_k[own_idx(ptail_own)];
    for (int unsigned m = 0; m < W; m++) begin
      o_wr[m] = rd_v[m] && (rd_k[m] == o) && (ptail_own != OWN_NONE);
    end
    ptail_link = mk_link(l);
    no_write = 1'b1;
    no_barrier = 1'b1;
    no_bad = 1'b1;
    store_seen = prev_cand.store;
    store_load = 1'b0;
    consumer = prev_cand.consumer;
    own_written = (ptail_own != OWN_NONE) && prev_cand.wmask[o];
    n_taken = {1'b0, prev_cand.taken};
    for (int unsigned m = 0; m < W; m++) begin
      if (m < 32'(prev_cand.pos)) begin
        if (p_wr[m]) no_write = 1'b0;
        if (barrier[m]) no_barrier = 1'b0;
        if (bad_taken[m]) no_bad = 1'b0;
        if (taken[m] && (n_taken != 2'd2)) n_taken++;
        if (is_load[m] && store_seen) store_load = 1'b1;
        if (is_store[m]) store_seen = 1'b1;
        if (p_rd[m]) consumer = 1'b1;
        if (o_wr[m]) own_written = 1'b1;
      end
    end
    ptail_ok = group_en && prev_cand.valid && ((valid & at) != '0) && tc && no_write &&
        no_barrier && no_bad && !store_load && !(consumer && own_written) &&
        (n_taken == {1'b0, prev_cand.ctrl});
    ptail_at = ptail_ok ? at : '0;
  end

  // ---------------------------------------------------------------------------
  // Choice: pending tail first, then heads in slot order
  // ---------------------------------------------------------------------------
  always_comb begin : p_choice
    logic [W-1:0] claimed;
    logic cand_found;
    claimed = ptail_at;
    cand_found = 1'b0;
    cand = '0;
    for (int unsigned i = 0; i < W; i++) begin
      role[i] = ptail_at[i] ? ROLE_PTAIL : ROLE_NONE;
      partner[i] = ptail_at[i] ? prev_cand.head : '0;
      link[i] = ptail_at[i] ? ptail_link : '0;
      own[i] = ptail_at[i] ? ptail_own : OWN_NONE;
      tail_cls[i] = PCLS_ALT;
    end
    for (int unsigned i = 0; i < W; i++) begin
      int unsigned off;
      int unsigned t;
      off = 32'(uop[i].mop_ptr.offset);
      t = i + off;
      if (group_en && valid[i] && !claimed[i] && uop[i].mop_ptr.valid && !uop[i].mop_ptr.harmful &&
          (off != 0)) begin
        if (t < n_valid) begin
          for (int unsigned j = 0; j < W; j++) begin
            if ((j == t) && !claimed[j] && pair_ok[i][j]) begin
              claimed[j] = 1'b1;
              role[i] = ROLE_HEAD;
              partner[i] = slot_t'(j);
              tail_cls[i] = pair_cls[i][j];
              role[j] = ROLE_TAIL;
              partner[j] = slot_t'(i);
              link[j] = pair_link[i][j];
              own[j] = pair_own[i][j];
            end
          end
        end else if ((t - n_valid < W) && !cand_found && cand_rules_ok[i]) begin
          cand_found = 1'b1;
          role[i] = ROLE_CAND;
          cand = cand_of[i];
          cand.valid = 1'b1;
          cand.pos = slot_t'(t - n_valid);
        end
      end
    end
  end

endmodule
