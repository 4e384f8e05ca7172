// tb_rename_rules: the formation rules of the rename chapter ("Formation"), written from
// the chapter as a reference for the bench: which instructions are head and tail
// candidates, whether a pair (H, T) with the instructions between satisfies the rules,
// and the choice of pairs in a group. Each rule is evaluated over the list of the
// instructions between H and T, one instruction after the other, so the check of a pair
// that spans two groups is the same function as the check of one inside a group.
class tb_rename_rules;

  static function bit eff(bit v, areg_t r);
    return v && (r != 0);
  endfunction

  static function bit rob_only(dec_uop_t u);
    return (u.fu == FU_SYS) || u.exc.valid;
  endfunction

  static function bit alloc(dec_uop_t u);
    return !rob_only(u) && eff(u.rd_valid, u.rd);
  endfunction

  static function bit head_cand(dec_uop_t h);
    return (h.fu == FU_ALU) && eff(h.rd_valid, h.rd) && !h.exc.valid;
  endfunction

  static function bit is_cond_branch(dec_uop_t u);
    return (u.fu == FU_BRU) && (u.op.br != BR_JAL) && (u.op.br != BR_JALR);
  endfunction

  // Tail candidate for destination r; link bits and own source (0 none, 1 rs1, 2 rs2)
  static function bit tail_cand(dec_uop_t t, areg_t r, output bit l1, output bit l2,
                                output int own);
    bit ok;
    l1 = eff(t.rs1_valid, t.rs1) && (t.rs1 == r);
    l2 = eff(t.rs2_valid, t.rs2) && (t.rs2 == r);
    own = 0;
    if (eff(t.rs1_valid, t.rs1) && !l1) own = 1;
    else if (eff(t.rs2_valid, t.rs2) && !l2) own = 2;
    ok = 0;
    if (!t.exc.valid) begin
      if (t.fu == FU_ALU) ok = l1 || l2;
      else if (t.fu == FU_STORE) ok = l1;
      else if (is_cond_branch(t)) ok = l1 || l2;
    end
    return ok;
  endfunction

  static function bit serializing(dec_uop_t u);
    return (u.fu == FU_CSR) || (u.fu == FU_SYS) || (u.fu == FU_AMO) || u.serialize;
  endfunction

  static function bit is_jalr(dec_uop_t u);
    return (u.fu == FU_BRU) && (u.op.br == BR_JALR);
  endfunction

  static function bit bad_transfer(dec_uop_t u);
    return u.pred_taken && !((u.fu == FU_BRU) && (u.op.br != BR_JALR));
  endfunction

  static function bit reads(dec_uop_t u, areg_t r);
    return (eff(u.rs1_valid, u.rs1) && (u.rs1 == r)) || (eff(u.rs2_valid, u.rs2) && (u.rs2 == r));
  endfunction

  static function bit writes(dec_uop_t u, areg_t r);
    return eff(u.rd_valid, u.rd) && (u.rd == r);
  endfunction

  // Rules 2 to 6 over the instructions between; `need_taken` is the pointer's ctrl bit.
  // With `partial`, only the part of the rules that a head's own group can decide (the
  // pending-candidate check): at most ctrl taken transfers and no cycle-heuristic check.
  static function bit between_ok(dec_uop_t h, dec_uop_t btw[$], bit have_tail, dec_uop_t t,
                                 bit partial);
    bit l1;
    bit l2;
    int own;
    int n_taken;
    bit store_seen;
    bit consumer;
    bit own_written;
    areg_t own_r;
    n_taken = 0;
    store_seen = 0;
    consumer = 0;
    own_written = 0;
    own = 0;
    own_r = 0;
    if (have_tail) begin
      void'(tail_cand(t, h.rd, l1, l2, own));
      own_r = (own == 2) ? t.rs2 : t.rs1;
    end
    foreach (btw[m]) begin
      if (writes(btw[m], h.rd)) return 0;
      if (serializing(btw[m]) || is_jalr(btw[m])) return 0;
      if (bad_transfer(btw[m])) return 0;
      if (btw[m].pred_taken) n_taken++;
      if ((btw[m].fu == FU_LOAD) && store_seen) return 0;
      if (btw[m].fu == FU_STORE) store_seen = 1;
      if (reads(btw[m], h.rd)) consumer = 1;
      if ((own != 0) && writes(btw[m], own_r)) own_written = 1;
    end
    if (partial) return n_taken <= int'(h.mop_ptr.ctrl);
    if (n_taken != int'(h.mop_ptr.ctrl)) return 0;
    if (consumer && own_written) return 0;
    return 1;
  endfunction

  static function bit pair_ok(dec_uop_t h, dec_uop_t btw[$], dec_uop_t t);
    bit l1;
    bit l2;
    int own;
    if (!head_cand(h)) return 0;
    if (!tail_cand(t, h.rd, l1, l2, own)) return 0;
    return between_ok(h, btw, 1, t, 0);
  endfunction

  static function bit ptr_usable(dec_uop_t u, bit en);
    return en && u.mop_ptr.valid && !u.mop_ptr.harmful && (u.mop_ptr.offset != 0);
  endfunction

endclass
