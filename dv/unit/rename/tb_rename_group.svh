// tb_rename_group: one rename group as the bench saw it taken from decode, with the
// pairs the rename chapter's formation rules choose for it (tb_rename_rules), its pending
// candidate and, once known, what happened to the candidate (claimed by the next group,
// written pending, released).
class tb_rename_group;

  localparam int ROLE_NONE = 0;
  localparam int ROLE_HEAD = 1;
  localparam int ROLE_TAIL = 2;
  localparam int ROLE_CAND = 3;
  localparam int ROLE_PTAIL = 4;

  int unsigned id;
  int unsigned width;
  dec_uop_t u[$];
  bit en;
  int unsigned xfer_cycle;
  int unsigned exit_cycle;
  int role[$];
  int partner[$];
  int cand_slot;
  int cand_pos;
  bit cand_claimed;
  int claim_pos;
  tb_rename_group prev;  // group whose candidate's tail this group claimed
  bit pend_written;      // this group's candidate was written pending
  bit released;          // this group's candidate was released in DS
  preg_t head_pdst;      // register of the candidate's head, once written pending
  iq_src_t head_s3;      // rs3 source of the candidate's head as written (an R4 FMA head)

  function new(int unsigned id_i, int unsigned width_i, bit en_i, int unsigned cycle);
    id = id_i;
    width = width_i;
    en = en_i;
    xfer_cycle = cycle;
    exit_cycle = 0;
    cand_slot = -1;
    cand_pos = -1;
    cand_claimed = 0;
    claim_pos = -1;
    prev = null;
    pend_written = 0;
    released = 0;
    head_pdst = '0;
    head_s3 = '0;
  endfunction

  function int unsigned n();
    return u.size();
  endfunction

  // Formation of this group, taken while `rn2_grp` (or null) was in RN2 and leaving it.
  function void form(tb_rename_group rn2_grp);
    bit claimed[$];
    role.delete();
    partner.delete();
    foreach (u[i]) begin
      role.push_back(ROLE_NONE);
      partner.push_back(0);
      claimed.push_back(0);
    end
    // The previous group's pending candidate first
    if ((rn2_grp != null) && (rn2_grp.cand_slot >= 0) && en) begin
      int p;
      p = rn2_grp.cand_pos;
      if (p < int'(n())) begin
        dec_uop_t btw[$];
        for (int m = rn2_grp.cand_slot + 1; m < int'(rn2_grp.n()); m++) btw.push_back(rn2_grp.u[m]);
        for (int m = 0; m < p; m++) btw.push_back(u[m]);
        if (tb_rename_rules::pair_ok(rn2_grp.u[rn2_grp.cand_slot], btw, u[p])) begin
          claim_pos = p;
          claimed[p] = 1;
          role[p] = ROLE_PTAIL;
          partner[p] = rn2_grp.cand_slot;
          prev = rn2_grp;
          rn2_grp.cand_claimed = 1;
        end
      end
    end
    // Heads in slot order
    for (int i = 0; i < int'(n()); i++) begin
      int t;
      if (claimed[i] || !tb_rename_rules::ptr_usable(u[i], en)) continue;
      t = i + int'(u[i].mop_ptr.offset);
      if (t < int'(n())) begin
        dec_uop_t btw[$];
        for (int m = i + 1; m < t; m++) btw.push_back(u[m]);
        if (!claimed[t] && tb_rename_rules::pair_ok(u[i], btw, u[t])) begin
          role[i] = ROLE_HEAD;
          partner[i] = t;
          role[t] = ROLE_TAIL;
          partner[t] = i;
          claimed[t] = 1;
        end
      end else if ((t - int'(n()) < int'(width)) && (cand_slot < 0) && tb_rename_rules::head_cand(
              u[i]
          )) begin
        dec_uop_t btw[$];
        dec_uop_t none;
        none = '0;
        for (int m = i + 1; m < int'(n()); m++) btw.push_back(u[m]);
        if (tb_rename_rules::between_ok(u[i], btw, 0, none, 1)) begin
          role[i] = ROLE_CAND;
          cand_slot = i;
          cand_pos = t - int'(n());
        end
      end
    end
  endfunction

  // IQ entries the group needs with its claimed tail joining its head
  function int unsigned n_iq();
    int unsigned k;
    k = 0;
    foreach (u[i]) begin
      if (!tb_rename_rules::rob_only(u[i]) && (role[i] != ROLE_TAIL) && (role[i] != ROLE_PTAIL))
        k++;
    end
    return k;
  endfunction

  function int unsigned n_lq();
    int unsigned k;
    k = 0;
    foreach (u[i]) if (!tb_rename_rules::rob_only(u[i]) && (u[i].fu == FU_LOAD)) k++;
    return k;
  endfunction

  function int unsigned n_sq();
    int unsigned k;
    k = 0;
    foreach (u[i]) begin
      if (!tb_rename_rules::rob_only(u[i]) && ((u[i].fu == FU_STORE) || (u[i].fu == FU_AMO))) k++;
    end
    return k;
  endfunction

  // Valid pointers that form no pair, counted when the group leaves RN2
  function int unsigned rejected();
    int unsigned k;
    k = 0;
    foreach (u[i]) begin
      if (en && u[i].mop_ptr.valid && !u[i].mop_ptr.harmful && (role[i] != ROLE_HEAD) &&
          !((role[i] == ROLE_CAND) && cand_claimed)) begin
        k++;
      end
    end
    return k;
  endfunction

endclass
