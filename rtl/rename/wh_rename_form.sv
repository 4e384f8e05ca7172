// wh_rename_form: MOP pointer check and pair choice of one rename group (RN1).
//
// Function: checks the MOP pointer of every slot against the decoded instructions and
//   chooses the pairs of the group: first the tail of the RN2 group's pending candidate
//   (when its position holds an instruction that satisfies the pair rules), then the
//   heads in slot order, each with the tail its pointer names in the group, or as the
//   group's pending candidate when the tail lies in the next group. A pair is formed only
//   when every rule of the rename chapter ("Formation") holds, so a stale or aliased
//   pointer can lose a pair but never form one the rules refuse.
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

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rename_pkg::*;

  if (W < 1 || W > MAX_W) begin : g_check_w
    $fatal(1, "wh_rename_form: W must be between 1 and 4");
  end

  // ---------------------------------------------------------------------------
  // Per-slot properties and the register comparators shared by every rule
  // ---------------------------------------------------------------------------
  areg_t [W-1:0] rd;
  areg_t [W-1:0] rs1;
  areg_t [W-1:0] rs2;
  logic [W-1:0] rs1_v;
  logic [W-1:0] rs2_v;
  logic [W-1:0] rd_v;
  logic [W-1:0] head_ok;
  logic [W-1:0] is_store;
  logic [W-1:0] is_load;
  logic [W-1:0] tail_alu;     // tail kinds (exception-free)
  logic [W-1:0] tail_store;
  logic [W-1:0] tail_branch;
  logic [W-1:0] barrier;      // serializing instruction or JALR: refuses every pair across it
  logic [W-1:0] bad_taken;
  logic [W-1:0] taken;
  logic [W-1:0] ctrl;
  logic [W-1:0][31:0] wr_onehot;
  int unsigned n_valid;

  always_comb begin : p_slot_props
    n_valid = 0;
    for (int unsigned i = 0; i < W; i++) begin
      fu_e fu;
      br_op_e br;
      fu = uop[i].fu;
      br = uop[i].op.br;
      rd[i] = uop[i].rd;
      rs1[i] = uop[i].rs1;
      rs2[i] = uop[i].rs2;
      rs1_v[i] = uop[i].rs1_valid && (uop[i].rs1 != '0);
      rs2_v[i] = uop[i].rs2_valid && (uop[i].rs2 != '0);
      rd_v[i] = uop[i].rd_valid && (uop[i].rd != '0);
      is_store[i] = (fu == FU_STORE);
      is_load[i] = (fu == FU_LOAD);
      head_ok[i] = (fu == FU_ALU) && rd_v[i] && !uop[i].exc.valid;
      tail_alu[i] = (fu == FU_ALU) && !uop[i].exc.valid;
      tail_store[i] = (fu == FU_STORE) && !uop[i].exc.valid;
      tail_branch[i] = (fu == FU_BRU) && (br != BR_JAL) && (br != BR_JALR) && !uop[i].exc.valid;
      barrier[i] = (fu == FU_CSR) || (fu == FU_SYS) || (fu == FU_AMO) || uop[i].serialize ||
          ((fu == FU_BRU) && (br == BR_JALR));
      taken[i] = uop[i].pred_taken;
      bad_taken[i] = uop[i].pred_taken && !((fu == FU_BRU) && (br != BR_JALR));
      ctrl[i] = uop[i].mop_ptr.ctrl;
      wr_onehot[i] = rd_v[i] ? (32'd1 << uop[i].rd) : '0;
      if (valid[i]) n_valid++;
    end
  end

  // wr_rd[i][m]: slot m writes slot i's destination; rd_rd[i][m]: slot m reads it;
  // wr_s1[j][m] / wr_s2[j][m]: slot m writes slot j's rs1 / rs2; lk1[i][j] / lk2[i][j]:
  // slot j's rs1 / rs2 is slot i's destination.
  logic [W-1:0][W-1:0] wr_rd;
  logic [W-1:0][W-1:0] rd_rd;
  logic [W-1:0][W-1:0] wr_s1;
  logic [W-1:0][W-1:0] wr_s2;
  logic [W-1:0][W-1:0] lk1;
  logic [W-1:0][W-1:0] lk2;

  always_comb begin : p_compare
    for (int unsigned i = 0; i < W; i++) begin
      for (int unsigned m = 0; m < W; m++) begin
        wr_rd[i][m] = rd_v[m] && (rd[m] == rd[i]);
        rd_rd[i][m] = (rs1_v[m] && (rs1[m] == rd[i])) || (rs2_v[m] && (rs2[m] == rd[i]));
        wr_s1[i][m] = rd_v[m] && (rd[m] == rs1[i]);
        wr_s2[i][m] = rd_v[m] && (rd[m] == rs2[i]);
        lk1[i][m] = rs1_v[m] && (rs1[m] == rd[i]);
        lk2[i][m] = rs2_v[m] && (rs2[m] == rd[i]);
      end
    end
  end

  // Tail candidate from the link bits; own source and the port class of the pair
  function automatic logic tail_cand(logic is_alu, logic is_st, logic is_br, logic l1, logic l2,
                                     logic r1v, logic r2v, output own_sel_e os, output pcls_e cls);
    if (r1v && !l1) os = OWN_RS1;
    else if (r2v && !l2) os = OWN_RS2;
    else os = OWN_NONE;
    cls = is_st ? PCLS_P1 : is_br ? PCLS_P0 : PCLS_ALT;
    return (is_alu && (l1 || l2)) || (is_st && l1) || (is_br && (l1 || l2));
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
        tc = tail_cand(tail_alu[j], tail_store[j], tail_branch[j], lk1[i][j], lk2[i][j],
                       rs1_v[j], rs2_v[j], os, cls);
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
            if (((os == OWN_RS1) && wr_s1[j][m]) || ((os == OWN_RS2) && wr_s2[j][m])) begin
              own_written = 1'b1;
            end
          end
        end
        pair_ok[i][j] = (j > i) && valid[j] && head_ok[i] && tc && no_write && no_barrier &&
            no_bad && !store_load && !(consumer && own_written) && (n_taken == {1'b0, ctrl[i]});
        pair_link[i][j].src1 = lk1[i][j];
        pair_link[i][j].src2 = lk2[i][j];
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
      cand_of[i].rd = rd[i];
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
    logic l1;
    logic l2;
    logic t_alu;
    logic t_st;
    logic t_br;
    logic t_r1v;
    logic t_r2v;
    areg_t o;
    for (int unsigned k = 0; k < W; k++) begin
      at[k] = (prev_cand.pos == slot_t'(k));
      p_wr[k] = rd_v[k] && (rd[k] == prev_cand.rd);
      p_rd[k] = (rs1_v[k] && (rs1[k] == prev_cand.rd)) || (rs2_v[k] && (rs2[k] == prev_cand.rd));
    end
    l1 = 1'b0;
    l2 = 1'b0;
    t_alu = 1'b0;
    t_st = 1'b0;
    t_br = 1'b0;
    t_r1v = 1'b0;
    t_r2v = 1'b0;
    o = '0;
    for (int unsigned k = 0; k < W; k++) begin
      if (at[k]) begin
        l1 = rs1_v[k] && (rs1[k] == prev_cand.rd);
        l2 = rs2_v[k] && (rs2[k] == prev_cand.rd);
        t_alu = tail_alu[k];
        t_st = tail_store[k];
        t_br = tail_branch[k];
        t_r1v = rs1_v[k];
        t_r2v = rs2_v[k];
      end
    end
    tc = tail_cand(t_alu, t_st, t_br, l1, l2, t_r1v, t_r2v, ptail_own, ptail_cls);
    for (int unsigned k = 0; k < W; k++) begin
      if (at[k]) o = (ptail_own == OWN_RS2) ? rs2[k] : rs1[k];
    end
    for (int unsigned m = 0; m < W; m++) begin
      o_wr[m] = rd_v[m] && (rd[m] == o) && (ptail_own != OWN_NONE);
    end
    ptail_link.src1 = l1;
    ptail_link.src2 = l2;
    ptail_link.src3 = 1'b0;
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
