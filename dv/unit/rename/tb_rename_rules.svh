// tb_rename_rules: the formation rules of the rename chapter ("Formation"), written from
// the chapter as a reference for the bench: which instructions are head and tail
// candidates, whether a pair (H, T) with the instructions between satisfies the rules,
// and the choice of pairs in a group. Each rule is evaluated over the list of the
// instructions between H and T, one instruction after the other, so the check of a pair
// that spans two groups is the same function as the check of one inside a group.
// A register is a key 0..63: the FP registers f0..f31 are 32..63, the integer registers
// x0..x31 are 0..31 (integration chapter, "Register classes and tags": x5 and f5 differ;
// f0 is an ordinary register, x0 is never renamed).
class tb_rename_rules;

  static function int key(bit fp, areg_t r);
    return (fp ? 32 : 0) + int'(r);
  endfunction

  // A renamed operand: valid, and FP or not x0
  static function bit eff_k(bit v, bit fp, areg_t r);
    return v && (fp || (r != 0));
  endfunction

  static function bit eff(bit v, areg_t r);
    return v && (r != 0);
  endfunction

  static function bit rob_only(dec_uop_t u);
    return (u.fu == FU_SYS) || u.exc.valid;
  endfunction

  static function bit alloc(dec_uop_t u);
    return !rob_only(u) && eff_k(u.rd_valid, u.rd_fp, u.rd);
  endfunction

  static function int rd_key(dec_uop_t u);
    return key(u.rd_fp, u.rd);
  endfunction

  // Source s (0 rs1, 1 rs2, 2 rs3) of u: read or not, and its key
  static function bit src_v(dec_uop_t u, int s);
    if (s == 0) return eff_k(u.rs1_valid, u.rs1_fp, u.rs1);
    if (s == 1) return eff_k(u.rs2_valid, u.rs2_fp, u.rs2);
    return u.rs3_valid;
  endfunction

  static function int src_key(dec_uop_t u, int s);
    if (s == 0) return key(u.rs1_fp, u.rs1);
    if (s == 1) return key(u.rs2_fp, u.rs2);
    return key(1, u.rs3);
  endfunction

  static function bit is_fp_head(dec_uop_t h);
    return (h.fu == FU_FMA) && h.rd_fp && h.rd_valid && !h.exc.valid;
  endfunction

  static function bit head_cand(dec_uop_t h);
    return ((h.fu == FU_ALU) && !h.rd_fp && eff(h.rd_valid, h.rd) && !h.exc.valid) || is_fp_head(h);
  endfunction

  static function bit is_cond_branch(dec_uop_t u);
    return (u.fu == FU_BRU) && (u.op.br != BR_JAL) && (u.op.br != BR_JALR);
  endfunction

  // Tail candidate for the head h (destination key r); link bits and own source (0 none,
  // 1 rs1, 2 rs2, 3 rs3). An FP head (an FMA) takes an FMA tail whose operands that are not
  // the head's result name at most one register, and none when the head has three
  // sources (its rs3 holds the IQ entry's source field 2).
  static function bit tail_cand3(dec_uop_t h, dec_uop_t t, output bit l1, output bit l2,
                                 output bit l3, output int own);
    bit ok;
    int r;
    bit o[3];
    int ko[$];
    r = rd_key(h);
    l1 = src_v(t, 0) && (src_key(t, 0) == r);
    l2 = src_v(t, 1) && (src_key(t, 1) == r);
    l3 = src_v(t, 2) && (src_key(t, 2) == r);
    o[0] = src_v(t, 0) && !l1;
    o[1] = src_v(t, 1) && !l2;
    o[2] = src_v(t, 2) && !l3;
    own = 0;
    for (int s = 2; s >= 0; s--) if (o[s]) own = s + 1;
    ok = 0;
    if (t.exc.valid) return 0;
    if (r >= 32) begin
      for (int s = 0; s < 3; s++) begin
        if (o[s]) begin
          bit seen;
          seen = 0;
          foreach (ko[m]) if (ko[m] == src_key(t, s)) seen = 1;
          if (!seen) ko.push_back(src_key(t, s));
        end
      end
      ok = (t.fu == FU_FMA) && (l1 || l2 || l3) && (ko.size() <= (h.rs3_valid ? 0 : 1));
    end else begin
      if (t.fu == FU_ALU) ok = l1 || l2;
      else if ((t.fu == FU_STORE) && !t.rs2_fp) ok = l1;
      else if (is_cond_branch(t)) ok = l1 || l2;
    end
    return ok;
  endfunction

  static function bit tail_cand(dec_uop_t h, dec_uop_t t, output bit l1, output bit l2,
                                output int own);
    bit l3;
    return tail_cand3(h, t, l1, l2, l3, own);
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

  static function bit reads(dec_uop_t u, int r);
    for (int s = 0; s < 3; s++) if (src_v(u, s) && (src_key(u, s) == r)) return 1;
    return 0;
  endfunction

  static function bit writes(dec_uop_t u, int r);
    return eff_k(u.rd_valid, u.rd_fp, u.rd) && (rd_key(u) == r);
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
    int own_r;
    int hr;
    n_taken = 0;
    store_seen = 0;
    consumer = 0;
    own_written = 0;
    own = 0;
    own_r = 0;
    hr = rd_key(h);
    if (have_tail) begin
      void'(tail_cand(h, t, l1, l2, own));
      if (own != 0) own_r = src_key(t, own - 1);
    end
    foreach (btw[m]) begin
      if (writes(btw[m], hr)) return 0;
      if (serializing(btw[m]) || is_jalr(btw[m])) return 0;
      if (bad_transfer(btw[m])) return 0;
      if (btw[m].pred_taken) n_taken++;
      if ((btw[m].fu == FU_LOAD) && store_seen) return 0;
      if (btw[m].fu == FU_STORE) store_seen = 1;
      if (reads(btw[m], hr)) consumer = 1;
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
    if (!tail_cand(h, t, l1, l2, own)) return 0;
    return between_ok(h, btw, 1, t, 0);
  endfunction

  static function bit ptr_usable(dec_uop_t u, bit en);
    return en && u.mop_ptr.valid && !u.mop_ptr.harmful && (u.mop_ptr.offset != 0);
  endfunction

endclass
