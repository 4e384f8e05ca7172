// Unit test of wh_fpu_fma (one FMA pipe: FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB, FMUL in
// binary32 and binary64, and the waiting station of FP pairs) against the DPI-C reference
// (tb_fpu_ref.c: the host's fma, add, subtract and multiply under each rounding mode with
// the host's flags, RMM derived exactly, the RISC-V F and D rules):
// (1) reference self-test on hand-computed vectors;
// (2) latency of one operation in an idle pipe against FMA_LATENCY, and of a pair (head in
//     t + FMA_LATENCY, tail in t + 2 * FMA_LATENCY);
// (3) directed vectors in every rounding mode and format: every triple of a set of special
//     operands; overflow; the tininess boundary (results that round to the minimum normal
//     with and without UF); exact and inexact halfway cases; exact cancellation (the sign
//     of zero in RDN) and cancellation against the rounded product;
// (4) +test=single: random operations one a cycle or with gaps, with kills, flushes, mask
//     clears and resets under traffic;
//     +test=pairs: random FP pairs (the tail takes the head's result in a, b or c) mixed
//     with single operations, pairs in consecutive cycles (up to FMA_LATENCY - 1 tails
//     waiting at once), the port-busy cycles left free, kills of heads and of tails in the
//     waiting station (tails with a younger mask bit killed alone), flushes, mask clears,
//     resets under traffic, ws_busy_o.
// Every result is checked in its cycle: data, the five flags, to_int and the tag with its
// mask; each result exactly once, none for a removed operation.
module tb_fpu_fma;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import wh_fpu_pkg::*;
  import tb_fpu_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 200000;
  // +random_n=N replaces RANDOM_CYCLES (longer runs by hand; make test uses the default)
  int unsigned random_n;
  localparam int unsigned WATCHDOG_CYCLES = 800000;
  localparam int unsigned NUM_OPS = 7;
  localparam int unsigned NUM_SPECIALS = 11;

  fma_req_t req;
  fma_tail_t tail;
  fp_res_t res;
  logic ws_busy;

  `include "tb_fpu_common.svh"

wh_fpu_fma u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill),
      .cleared_i(cleared),
      .req_i    (req),
      .tail_i   (tail),
      .res_o    (res),
      .ws_busy_o(ws_busy)
  );

  // Assertions of the pipe and of its stage cells (dv/assert)
  bind wh_fpu_fma wh_fpu_fma_chk u_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_i    (kill_i),
      .req_i     (req_i),
      .tail_i    (tail_i),
      .res_o     (res_o),
      .ws_busy_o (ws_busy_o),
      .tail_due  (tail_due),
      .tail_enter(tail_req.valid),
      .s1_valid  (s1.valid),
      .s1_mask   (s1.tag.br_mask),
      .s1_fmt    (s1.fmt),
      .s2_valid  (s2_valid_q),
      .s3_valid  (s3_valid_q),
      .s4_valid  (s4_valid_q)
  );

  bind wh_fpu_misc_stage wh_fpu_misc_stage_chk u_stage_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (valid_i),
      .tag_i    (tag_i),
      .valid_o  (valid_o),
      .tag_o    (tag_o)
  );

  fpu_cov cov_flags = new("fma op x format x rounding mode x flags");
  fpu_cov cov_class = new("fma op x format x operand x class");
  fpu_cov cov_pair = new("fma pairs: tail source x tail op, kills");
  fpu_cov cov_corner = new("fma corner results: op x format x case");

  // Issue cycles of the pairs whose tails may still wait (for ws_busy_o and issue rules).
  int unsigned pair_issue[$];
  logic pair_live[$];
  int unsigned last_pair;
  logic any_pair;

  function automatic logic uses_c(fma_op_e op);
    return op inside {FMA_MADD, FMA_MSUB, FMA_NMSUB, FMA_NMADD};
  endfunction

  function automatic void declare_bins();
    for (int o = 0; o < NUM_OPS; o++) begin
      for (int f = 0; f < 2; f++) begin
        fma_op_e op;
        string p;
        op = fma_op_e'(o);
        p = $sformatf("%s.%s", op.name(), fmt_name(fp_fmt_e'(f)));
        for (int r = 0; r < 5; r++) begin
          string q;
          q = {p, ".", RM_NAMES[r]};
          cov_flags.declare({q, ".none"});
          cov_flags.declare({q, ".NV"});
          cov_flags.declare({q, ".OF"});
          cov_flags.declare({q, ".NX"});
          // an exact sum of two values is representable when tiny: no UF for add and sub
          if (!(op inside {FMA_ADD, FMA_SUB})) cov_flags.declare({q, ".UF"});
        end
        cov_corner.declare({p, ".halfway"});
        cov_corner.declare({p, ".min_normal_no_UF"});
        if (!(op inside {FMA_ADD, FMA_SUB})) cov_corner.declare({p, ".min_normal_UF"});
        if (op != FMA_MUL) begin
          cov_corner.declare({p, ".cancel_zero"});
          cov_corner.declare({p, ".cancel_zero_RDN"});
        end
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (k == CL_NOBOX && f == 1) continue;
          cov_class.declare($sformatf("%s.a.%s", p, CLASS_NAMES[k]));
          cov_class.declare($sformatf("%s.b.%s", p, CLASS_NAMES[k]));
          if (uses_c(op)) cov_class.declare($sformatf("%s.c.%s", p, CLASS_NAMES[k]));
        end
      end
    end
  endfunction

  function automatic fp_res_t ref_fma(fma_op_e op, fp_fmt_e fmt, fp_rm_e rm, fp_reg_t a, fp_reg_t b,
                                      fp_reg_t c, fp_tag_t tag);
    fp_res_t e;
    int fl;
    e = '0;
    e.valid = 1'b1;
    e.data = fpref_fma(int'(op), int'(fmt), int'(rm), a, b, c, fl);
    e.flags = fp_flags_t'(fl[4:0]);
    e.tag = tag;
    return e;
  endfunction

  // Corner case of a result: a halfway case (RNE and RMM differ), the minimum normal
  // value with or without UF, an exact zero from cancellation (in RDN or not).
  function automatic string corner_of(string pre, fma_op_e op, fp_fmt_e fmt, fp_rm_e rm, fp_reg_t a,
                                      fp_reg_t b, fp_reg_t c, fp_res_t e);
    fp_res_t o;
    logic [62:0] mag;
    logic [62:0] min_norm;
    mag = (fmt == FMT_S) ? 63'(e.data[30:0]) : e.data[62:0];
    min_norm = (fmt == FMT_S) ? 63'h0080_0000 : 63'h0010_0000_0000_0000;
    if (mag == min_norm) return {pre, e.flags.uf ? ".min_normal_UF" : ".min_normal_no_UF"};
    if (mag == '0 && e.flags == '0 && fp_class(
            fmt, a
        ) != CL_ZERO && fp_class(
            fmt, b
        ) != CL_ZERO && (fp_class(
            fmt, c
        ) != CL_ZERO || !uses_c(
            op
        ))) begin
      return {pre, (rm == RM_RDN) ? ".cancel_zero_RDN" : ".cancel_zero"};
    end
    if (rm == RM_RNE || rm == RM_RMM) begin
      o = ref_fma(op, fmt, (rm == RM_RNE) ? RM_RMM : RM_RNE, a, b, c, e.tag);
      if (o.data != e.data) return {pre, ".halfway"};
    end
    return "";
  endfunction

  function automatic void cover_operands(string p, fma_op_e op, fp_fmt_e fmt, fp_reg_t a,
                                         fp_reg_t b, fp_reg_t c);
    cov_class.hit($sformatf("%s.a.%s", p, CLASS_NAMES[fp_class(fmt, a)]));
    cov_class.hit($sformatf("%s.b.%s", p, CLASS_NAMES[fp_class(fmt, b)]));
    if (uses_c(op)) cov_class.hit($sformatf("%s.c.%s", p, CLASS_NAMES[fp_class(fmt, c)]));
  endfunction

  // Queues the expected result of the request of this cycle (and of its tail).
  function automatic void expect_req(fma_req_t r, fma_tail_t t);
    pend_t p;
    pend_t q;
    string pre;
    fp_reg_t ta;
    fp_reg_t tb;
    fp_reg_t tc;
    pre = $sformatf("%s.%s", r.op.name(), fmt_name(r.fmt));
    p.due = cycle + FMA_LATENCY;
    p.exp = ref_fma(r.op, r.fmt, r.rm, r.a, r.b, r.c, r.tag);
    p.desc = $sformatf("%s %s a=%h b=%h c=%h (issued %0d)", pre, rm_name(r.rm), r.a, r.b, r.c,
                       cycle);
    p.cov = {pre, ".", rm_name(r.rm)};
    p.corner = corner_of(pre, r.op, r.fmt, r.rm, r.a, r.b, r.c, p.exp);
    cover_operands(pre, r.op, r.fmt, r.a, r.b, r.c);
    pend.push_back(p);
    if (t.valid) begin
      ta = (t.src == TAIL_A) ? p.exp.data : t.a;
      tb = (t.src == TAIL_B) ? p.exp.data : t.b;
      tc = (t.src == TAIL_C) ? p.exp.data : t.c;
      pre = $sformatf("%s.%s", t.op.name(), fmt_name(t.fmt));
      q.due = cycle + 2 * FMA_LATENCY;
      q.exp = ref_fma(t.op, t.fmt, t.rm, ta, tb, tc, t.tag);
      q.desc = $sformatf("tail %s %s src %s a=%h b=%h c=%h (head issued %0d)", pre, rm_name(
                         t.rm), t.src.name(), ta, tb, tc, cycle);
      q.cov = {pre, ".", rm_name(t.rm)};
      q.corner = corner_of(pre, t.op, t.fmt, t.rm, ta, tb, tc, q.exp);
      cover_operands(pre, t.op, t.fmt, ta, tb, tc);
      cov_pair.hit($sformatf("src_%s.%s", t.src.name(), t.op.name()));
      pend.push_back(q);
      pair_issue.push_back(cycle);
      pair_live.push_back(1'b1);
      last_pair = cycle;
      any_pair = 1'b1;
    end
  endfunction

  task automatic drive_idle();
    req = '0;
    tail = '0;
    no_kill();
  endtask

  // The waiting station is busy in the cycles after a pair's issue while its tail waits
  // (t + 1 to t + FMA_LATENCY - 1) unless a kill removed it; idle when no pair was issued
  // in t - FMA_LATENCY to t - 1. The cycle the tail leaves (t + FMA_LATENCY) is not checked.
  function automatic void check_ws_busy();
    logic must_busy;
    logic may_busy;
    int unsigned waiting;
    must_busy = 1'b0;
    may_busy = 1'b0;
    waiting = 0;
    foreach (pair_issue[i]) begin
      if (cycle > pair_issue[i] && cycle < pair_issue[i] + FMA_LATENCY && pair_live[i]) begin
        must_busy = 1'b1;
        waiting++;
      end
      if (cycle > pair_issue[i] && cycle <= pair_issue[i] + FMA_LATENCY) may_busy = 1'b1;
    end
    if (waiting != 0) cov_pair.hit($sformatf("tails_waiting_%0d", waiting));
    if ($isunknown(ws_busy)) fail("ws_busy_o unknown");
    if (in_reset_q) begin
      if (ws_busy !== 1'b0) fail("ws_busy_o after a reset edge");
    end else if (must_busy && ws_busy !== 1'b1) begin
      fail("ws_busy_o low while a tail waits");
    end else if (!may_busy && ws_busy !== 1'b0) begin
      fail("ws_busy_o high with no tail waiting");
    end
  endfunction

  // A pair's waiting tail is gone when the kill of this cycle removes it (the tail's
  // pending entry is the one with that pair's due cycle).
  function automatic void update_pairs();
    for (int i = pair_issue.size() - 1; i >= 0; i--) begin
      logic found;
      found = 1'b0;
      foreach (pend[j]) if (pend[j].due == pair_issue[i] + 2 * FMA_LATENCY) found = 1'b1;
      if (!found && pair_live[i]) begin
        logic head_left;
        pair_live[i] = 1'b0;
        head_left = 1'b0;
        foreach (pend[j]) if (pend[j].due == pair_issue[i] + FMA_LATENCY) head_left = 1'b1;
        if (cycle < pair_issue[i] + FMA_LATENCY) begin
          cov_pair.hit(head_left ? "tail_removed_alone_in_ws" : "tail_removed_in_ws");
        end else begin
          cov_pair.hit("tail_removed_in_pipe");
        end
      end
      if (cycle + 1 >= pair_issue[i] + 2 * FMA_LATENCY) begin
        pair_issue.delete(i);
        pair_live.delete(i);
      end
    end
  endfunction

  task automatic step();
    if (rst_n) check_ws_busy();
    void'(check_due(cov_flags, cov_corner));
    if (!rst_n) begin
      drop_all();
      pair_issue.delete();
      pair_live.delete();
    end
    update_pairs();
  endtask

  task automatic issue(fma_op_e op, fp_fmt_e fmt, fp_rm_e rm, fp_reg_t a, fp_reg_t b, fp_reg_t c,
                       fp_tag_t tag);
    req.valid = 1'b1;
    req.op = op;
    req.fmt = fmt;
    req.rm = rm;
    req.a = a;
    req.b = b;
    req.c = c;
    req.tag = tag;
  endtask

  // The port is busy in the cycle a pair's tail enters stage 1 (a removed tail too: the
  // issuer does not know of the kill).
  function automatic logic port_busy();
    foreach (pair_issue[i]) if (cycle == pair_issue[i] + FMA_LATENCY) return 1'b1;
    return 1'b0;
  endfunction

  task automatic issue_one(fma_op_e op, fp_fmt_e fmt, fp_rm_e rm, fp_reg_t a, fp_reg_t b,
                           fp_reg_t c);
    @(negedge clk);
    drive_idle();
    issue(op, fmt, rm, a, b, c, rand_tag());
    expect_req(req, tail);
    #1;
    step();
  endtask

  task automatic drain();
    repeat (2 * FMA_LATENCY + 3) begin
      @(negedge clk);
      rst_n = 1'b1;
      drive_idle();
      #1;
      step();
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Latency
  // ---------------------------------------------------------------------------------------
  task automatic run_latency();
    int unsigned t0;
    int unsigned seen[$];
    @(negedge clk);
    drive_idle();
    issue(FMA_MADD, FMT_D, RM_RNE, 64'h3FF8_0000_0000_0000, 64'h4000_0000_0000_0000,
          64'h3FF0_0000_0000_0000, rand_tag());
    expect_req(req, tail);
    t0 = cycle;
    #1;
    step();
    repeat (3 * FMA_LATENCY + 4) begin
      @(negedge clk);
      drive_idle();
      if (cycle == t0 + FMA_LATENCY + 1) begin
        // a pair: the tail adds 1.0 to the head's result
        issue(FMA_MUL, FMT_S, RM_RNE, {NAN_BOX, 32'h4040_0000}, {NAN_BOX, 32'h4000_0000}, '0,
              rand_tag());
        tail.valid = 1'b1;
        tail.op = FMA_ADD;
        tail.fmt = FMT_S;
        tail.rm = RM_RNE;
        tail.src = TAIL_A;
        tail.a = '0;
        tail.b = {NAN_BOX, 32'h3F80_0000};
        tail.c = '0;
        tail.tag = rand_tag();
        tail.tag.br_mask = req.tag.br_mask;
        expect_req(req, tail);
      end
      #1;
      if (res.valid) seen.push_back(cycle - t0);
      step();
    end
    $display("FMA latency: request to result %0d cycles (FMA_LATENCY %0d); pair issued at +%0d: %s",
             (seen.size() > 0) ? seen[0] : 0, FMA_LATENCY, FMA_LATENCY + 1,
             $sformatf("head at +%0d, tail at +%0d", (seen.size() > 1) ? seen[1] : 0,
                       (seen.size() > 2) ? seen[2] : 0));
    if (seen.size() != 3 || seen[0] != FMA_LATENCY || seen[1] != 2 * FMA_LATENCY + 1 ||
        seen[2] != 3 * FMA_LATENCY + 1) begin
      fail("FMA latency differs from FMA_LATENCY");
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed vectors
  // ---------------------------------------------------------------------------------------
  function automatic fp_reg_t special(fp_fmt_e fmt, int unsigned k);
    logic s;
    s = k[0];
    case (k)
      0, 1: return pack_fp(fmt, s, 0, '0);
      2: return pack_fp(fmt, 1'b0, 0, 52'd1);
      3: return pack_fp(fmt, 1'b1, 0, '1);
      4: return pack_fp(fmt, 1'b0, 1, '0);
      5: return pack_fp(fmt, 1'b1, (fmt == FMT_S) ? 254 : 2046, '1);
      6, 7: return pack_fp(fmt, s, (fmt == FMT_S) ? 255 : 2047, '0);
      8: return special_fp(fmt, 2);
      9: return special_fp(fmt, 3);
      default: return (fmt == FMT_S) ? 64'h0000_0000_3F80_0000 : 64'h3FF0_0000_0000_0000;
    endcase
  endfunction

  function automatic fp_reg_t s32(logic [31:0] v);
    return {NAN_BOX, v};
  endfunction

  // Structured vectors of one format: {op, a, b, c}.
  typedef struct {
    fma_op_e op;
    fp_reg_t a;
    fp_reg_t b;
    fp_reg_t c;
  } vec_t;

  function automatic void add_vec(ref vec_t q[$], input fma_op_e op, input fp_reg_t a,
                                  input fp_reg_t b, input fp_reg_t c);
    vec_t v;
    v.op = op;
    v.a = a;
    v.b = b;
    v.c = c;
    q.push_back(v);
  endfunction

  function automatic void structured(ref vec_t q[$]);
    fp_reg_t one_s;
    fp_reg_t one_d;
    one_s = s32(32'h3F80_0000);
    one_d = 64'h3FF0_0000_0000_0000;
    // overflow: max * 2, max + max, max * max - max, -max * 2
    add_vec(q, FMA_MUL, s32(32'h7F7F_FFFF), s32(32'h4000_0000), '0);
    add_vec(q, FMA_MUL, s32(32'hFF7F_FFFF), s32(32'h4000_0000), '0);
    add_vec(q, FMA_ADD, s32(32'h7F7F_FFFF), s32(32'h7F7F_FFFF), '0);
    add_vec(q, FMA_MSUB, s32(32'h7F7F_FFFF), s32(32'h7F7F_FFFF), s32(32'h7F7F_FFFF));
    add_vec(q, FMA_ADD, s32(32'h7F7F_FFFF), s32(32'h7300_0000), '0);  // + half an ulp
    add_vec(q, FMA_ADD, s32(32'h7F7F_FFFF), s32(32'h72FF_FFFF), '0);  // just below half
    add_vec(q, FMA_MUL, 64'h7FEF_FFFF_FFFF_FFFF, 64'h4000_0000_0000_0000, '0);
    add_vec(q, FMA_NMADD, 64'h7FEF_FFFF_FFFF_FFFF, 64'h3FF0_0000_0000_0001,
            64'h0000_0000_0000_0001);
    add_vec(q, FMA_ADD, 64'h7FEF_FFFF_FFFF_FFFF, 64'h7C90_0000_0000_0000, '0);  // + half ulp
    // tininess boundary: rounds to min normal without UF (2^-126 (1 - 2^-25)) and with UF
    // (2^-126 (1 - 2^-24)), also as FMA with a zero addend of each sign and a tiny one
    add_vec(q, FMA_MUL, s32(32'h1491_8E00), s32(32'h2B61_2000), '0);
    add_vec(q, FMA_MADD, s32(32'h1491_8E00), s32(32'h2B61_2000), s32(32'h8000_0000));
    add_vec(q, FMA_MADD, s32(32'h1491_8E00), s32(32'h2B61_2000), s32(32'h0000_0000));
    add_vec(q, FMA_NMSUB, s32(32'h9491_8E00), s32(32'h2B61_2000), s32(32'h0000_0000));
    add_vec(q, FMA_MUL, s32(32'h3F7F_FFFF), s32(32'h0080_0000), '0);
    add_vec(q, FMA_MADD, s32(32'h3F7F_FFFF), s32(32'h0080_0000), s32(32'h8000_0000));
    add_vec(q, FMA_MADD, s32(32'h3F7F_FFFF), s32(32'h0080_0000), s32(32'h0000_0001));
    add_vec(q, FMA_MADD, s32(32'h3F7F_FFFF), s32(32'h0080_0000), s32(32'h8000_0001));
    add_vec(q, FMA_MUL, 64'h21E7_FFFA_0000_0000, 64'h1E15_5555_AAAC_0000, '0);
    add_vec(q, FMA_MADD, 64'h21E7_FFFA_0000_0000, 64'h1E15_5555_AAAC_0000, 64'h8000_0000_0000_0000);
    add_vec(q, FMA_MUL, 64'h3FEF_FFFF_FFFF_FFFF, 64'h0010_0000_0000_0000, '0);
    // subnormal results and halfway cases at the bottom of the range
    add_vec(q, FMA_MUL, s32(32'h0000_0001), s32(32'h3F00_0000), '0);  // 2^-150
    add_vec(q, FMA_MUL, s32(32'h0000_0003), s32(32'h3F00_0000), '0);  // 1.5 * 2^-149
    add_vec(q, FMA_MUL, s32(32'h0000_0001), s32(32'h3F40_0000), '0);  // 0.75 * 2^-149
    add_vec(q, FMA_MUL, 64'h0000_0000_0000_0001, 64'h3FE0_0000_0000_0000, '0);
    add_vec(q, FMA_MUL, 64'h0000_0000_0000_0003, 64'h3FE0_0000_0000_0000, '0);
    add_vec(q, FMA_MUL, s32(32'h0080_0000), s32(32'h0080_0000), '0);  // far underflow
    add_vec(q, FMA_ADD, s32(32'h0080_0000), s32(32'h8000_0001), '0);  // exact subnormal
    add_vec(q, FMA_MADD, s32(32'h0040_0000), s32(32'h4000_0000), s32(32'h8000_0001));
    add_vec(q, FMA_MUL, s32(32'h0000_0001), s32(32'h4B00_0001), '0);  // subnormal input
    // halfway cases: 1 + 2^-24, (1 + 2^-23) + 2^-24, their negations, just above
    add_vec(q, FMA_ADD, one_s, s32(32'h3380_0000), '0);
    add_vec(q, FMA_ADD, s32(32'h3F80_0001), s32(32'h3380_0000), '0);
    add_vec(q, FMA_SUB, s32(32'hBF80_0000), s32(32'h3380_0000), '0);
    add_vec(q, FMA_ADD, one_s, s32(32'h3380_0001), '0);
    add_vec(q, FMA_MADD, s32(32'h3380_0000), s32(32'h3F80_0001), one_s);  // above half
    add_vec(q, FMA_MADD, s32(32'h3F80_0001), s32(32'h3F80_0001), s32(32'hBF80_0000));
    add_vec(q, FMA_MUL, s32(32'h3FC0_0001), s32(32'h4000_0001), '0);
    add_vec(q, FMA_MUL, s32(32'h3F80_0001), s32(32'h3F80_0001), '0);  // 1 + 2^-22 + 2^-46
    add_vec(q, FMA_ADD, one_d, 64'h3CA0_0000_0000_0000, '0);
    add_vec(q, FMA_ADD, 64'h3FF0_0000_0000_0001, 64'h3CA0_0000_0000_0000, '0);
    add_vec(q, FMA_SUB, 64'hBFF0_0000_0000_0000, 64'h3CA0_0000_0000_0000, '0);
    add_vec(q, FMA_MADD, 64'h3FF0_0000_0000_0001, 64'h3FF0_0000_0000_0001, 64'hBFF0_0000_0000_0000);
    add_vec(q, FMA_MUL, 64'h3FF8_0000_0000_0001, 64'h4000_0000_0000_0001, '0);
    // exact cancellation (+0, or -0 in RDN) and cancellation against the rounded product
    add_vec(q, FMA_MADD, one_s, one_s, s32(32'hBF80_0000));
    add_vec(q, FMA_NMSUB, one_s, one_s, one_s);
    add_vec(q, FMA_MSUB, s32(32'h4040_0000), s32(32'h3EAA_AAAB), one_s);  // 3 * (1/3) - 1
    add_vec(q, FMA_SUB, s32(32'h4120_0000), s32(32'h4120_0000), '0);
    add_vec(q, FMA_ADD, s32(32'h0000_0000), s32(32'h8000_0000), '0);
    add_vec(q, FMA_ADD, s32(32'h8000_0000), s32(32'h8000_0000), '0);
    add_vec(q, FMA_MUL, s32(32'h3F80_0000), s32(32'h0000_0000), '0);  // +0 product in RDN
    add_vec(q, FMA_MUL, s32(32'hBF80_0000), s32(32'h0000_0000), '0);
    add_vec(q, FMA_MADD, s32(32'h0000_0000), one_s, s32(32'h8000_0000));
    add_vec(q, FMA_MADD, s32(32'h8000_0000), one_s, s32(32'h8000_0000));
    add_vec(q, FMA_NMADD, s32(32'h0000_0000), one_s, s32(32'h0000_0000));
    add_vec(q, FMA_MADD, one_d, one_d, 64'hBFF0_0000_0000_0000);
    add_vec(q, FMA_MSUB, 64'h4008_0000_0000_0000, 64'h3FD5_5555_5555_5555, one_d);
    add_vec(q, FMA_MUL, 64'h3FF0_0000_0000_0000, 64'h0000_0000_0000_0000, '0);
    add_vec(q, FMA_MADD, 64'h3FF0_0000_0000_0001, 64'h3FEF_FFFF_FFFF_FFFE, 64'hBFF0_0000_0000_0000);
    // a product far below the addend (sticky only): the directed modes move off 1.0 by an
    // ulp or not at all; also with a product of opposite sign and a subnormal addend
    add_vec(q, FMA_MADD, s32(32'h0000_0001), s32(32'h0000_0001), one_s);
    add_vec(q, FMA_MADD, s32(32'h8000_0001), s32(32'h0000_0001), one_s);
    add_vec(q, FMA_MADD, s32(32'h0000_0001), s32(32'h0000_0001), s32(32'hBF80_0000));
    add_vec(q, FMA_MADD, s32(32'h3380_0000), s32(32'h3380_0000), s32(32'h7F7F_FFFF));
    add_vec(q, FMA_MADD, s32(32'h0000_0001), s32(32'h3F80_0000), s32(32'h0000_0001));
    add_vec(q, FMA_MADD, s32(32'h0080_0001), s32(32'h3F00_0000), s32(32'h8000_0001));
    add_vec(q, FMA_MADD, 64'h0000_0000_0000_0001, 64'h0000_0000_0000_0001, one_d);
    add_vec(q, FMA_MADD, 64'h8000_0000_0000_0001, 64'h3FF0_0000_0000_0000, one_d);
    add_vec(q, FMA_MADD, 64'h3CA0_0000_0000_0000, 64'h3CA0_0000_0000_0001, one_d);
    add_vec(q, FMA_NMSUB, 64'h3CA0_0000_0000_0000, 64'h3FF0_0000_0000_0001, one_d);
    // a large product minus a nearly equal addend (massive cancellation to a subnormal)
    add_vec(q, FMA_MSUB, s32(32'h0100_0001), s32(32'h3F00_0000), s32(32'h0080_0000));
    add_vec(q, FMA_MSUB, 64'h0020_0000_0000_0001, 64'h3FE0_0000_0000_0000, 64'h0010_0000_0000_0000);
    // invalid: inf * 0 + qNaN, inf - inf, sNaN inputs; NaN payloads; not NaN-boxed
    add_vec(q, FMA_MADD, s32(32'h7F80_0000), s32(32'h0000_0000), s32(32'h7FC0_1234));
    add_vec(q, FMA_MADD, 64'h8000_0000_0000_0000, 64'hFFF0_0000_0000_0000, 64'h7FF8_0000_0000_1234);
    add_vec(q, FMA_MADD, s32(32'h7F80_0000), s32(32'h3F80_0000), s32(32'hFF80_0000));
    add_vec(q, FMA_MUL, s32(32'h7F80_0001), s32(32'h3F80_0000), '0);
    add_vec(q, FMA_MADD, one_s, one_s, s32(32'h7F80_0001));
    add_vec(q, FMA_ADD, s32(32'h7FC0_0001), s32(32'hFFC0_0002), '0);
    add_vec(q, FMA_ADD, 64'h0000_0000_3F80_0000, one_s, '0);
    add_vec(q, FMA_MADD, one_s, 64'hFFFF_FFFE_3F80_0000, one_s);
    add_vec(q, FMA_MADD, one_s, one_s, 64'h7FFF_FFFF_FF80_0001);
  endfunction

  task automatic run_directed();
    int unsigned n;
    int unsigned t0;
    int unsigned c0;
    vec_t q[$];
    n = 0;
    t0 = cycle;
    c0 = checked;
    structured(q);
    for (int r = 0; r < 5; r++) begin
      foreach (q[i]) begin
        // the vector in its format, and its negations through the other operations
        fp_fmt_e fmt;
        fmt = (q[i].a[63:32] == NAN_BOX || q[i].b[63:32] == NAN_BOX) ? FMT_S : FMT_D;
        issue_one(q[i].op, fmt, RMS[r], q[i].a, q[i].b, q[i].c);
        issue_one(fma_op_e'($urandom_range(0, 3)), fmt, RMS[r], q[i].a, q[i].b, q[i].c);
        n += 2;
      end
      for (int o = 0; o < NUM_OPS; o++) begin
        for (int f = 0; f < 2; f++) begin
          for (int i = 0; i < NUM_SPECIALS; i++) begin
            for (int j = 0; j < NUM_SPECIALS; j++) begin
              for (int k = 0; k < (uses_c(fma_op_e'(o)) ? NUM_SPECIALS : 1); k++) begin
                issue_one(fma_op_e'(o), fp_fmt_e'(f), RMS[r], special(fp_fmt_e'(f), i), special(
                          fp_fmt_e'(f), j), special(fp_fmt_e'(f), k));
                n++;
              end
            end
          end
        end
      end
    end
    // the not-boxed binary32 operand in each position
    for (int o = 0; o < NUM_OPS; o++) begin
      issue_one(fma_op_e'(o), FMT_S, RM_RNE, 64'h0000_0000_3F80_0000, s32(32'h3F80_0000), s32(
                32'h3F80_0000));
      issue_one(fma_op_e'(o), FMT_S, RM_RNE, s32(32'h3F80_0000), 64'h0000_0000_3F80_0000, s32(
                32'h3F80_0000));
      issue_one(fma_op_e'(o), FMT_S, RM_RNE, s32(32'h3F80_0000), s32(32'h3F80_0000),
                64'h0000_0000_3F80_0000);
      n += 3;
    end
    drain();
    $display(
        "FMA directed: %0d operations, %0d results in %0d cycles (throughput %0d.%02d a cycle)", n,
        checked - c0, cycle - t0, (checked - c0) / (cycle - t0),
        ((checked - c0) * 100 / (cycle - t0)) % 100);
    if (checked - c0 != n) fail("directed: results missing");
  endtask

  // ---------------------------------------------------------------------------------------
  // Random operations and pairs
  // ---------------------------------------------------------------------------------------
  function automatic void rand_operands(fma_op_e op, fp_fmt_e fmt, output fp_reg_t a,
                                        output fp_reg_t b, output fp_reg_t c);
    int fl;
    int unsigned bias;
    int unsigned emax;
    int e;
    fp_reg_t p;
    a = rand_fp(fmt);
    b = rand_fp(fmt);
    c = rand_fp(fmt);
    bias = (fmt == FMT_S) ? 127 : 1023;
    emax = (fmt == FMT_S) ? 254 : 2046;
    case ($urandom_range(
        0, 6
    ))
      0: begin
        // cancellation: c equal or near to the product with the sign that cancels
        p = fpref_fma(int'(FMA_MUL), int'(fmt), int'(RMS[$urandom_range(0, 4)]), a, b, '0, fl);
        if (op inside {FMA_MADD, FMA_NMADD}) p[(fmt==FMT_S)?31 : 63] ^= 1'b1;
        c = ($urandom_range(0, 1) == 0) ? p : near_fp(fmt, p);
        if (op inside {FMA_ADD, FMA_SUB}) b = ($urandom_range(0, 1) == 0) ? a : near_fp(fmt, a);
      end
      1: c = near_fp(fmt, a);
      2: b = near_fp(fmt, a);
      3: begin
        // the addend's exponent at a distance from the product's exponent across the
        // alignment window's edges (-120 to +60 binades)
        e = ((fmt == FMT_S) ? int'(a[30:23]) + int'(b[30:23]) : int'(a[62:52]) + int'(b[62:52]))
            - int'(bias) + $urandom_range(0, 180) - 120;
        if (e < 0) e = 0;
        if (e > int'(emax)) e = int'(emax);
        c = pack_fp(fmt, 1'($urandom_range(0, 1)), e, rand_frac((fmt == FMT_S) ? 23 : 52));
        if (op inside {FMA_ADD, FMA_SUB}) b = c;
      end
      default: ;
    endcase
  endfunction

  task automatic run_random(logic pairs);
    int unsigned reset_left;
    int unsigned resets;
    int unsigned busy_pct;
    int unsigned pair_count;
    int unsigned pair_pct;
    reset_left = 0;
    pair_pct = 50;
    resets = 0;
    busy_pct = 100;
    pair_count = 0;
    for (int unsigned n = 0; n < random_n; n++) begin
      @(negedge clk);
      if (n % 4000 == 0) busy_pct = ($urandom_range(0, 1) == 0) ? 100 : $urandom_range(20, 90);
      if (n % 1000 == 0) pair_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(10, 70);
      // resets at random and one in the middle of the phase
      if (reset_left == 0 && ($urandom_range(0, 19999) == 0 || n == random_n / 2)) begin
        reset_left = $urandom_range(1, 3);
        resets++;
      end
      rst_n = (reset_left == 0);
      if (reset_left != 0) reset_left--;
      drive_idle();
      if (rst_n) begin
        drive_kill(5, 3, 20);
        if (!port_busy() && $urandom_range(0, 99) < busy_pct) begin
          fma_op_e op;
          fp_fmt_e fmt;
          fp_reg_t a;
          fp_reg_t b;
          fp_reg_t c;
          op = fma_op_e'($urandom_range(0, NUM_OPS - 1));
          fmt = fp_fmt_e'($urandom_range(0, 1));
          rand_operands(op, fmt, a, b, c);
          issue(op, fmt, RMS[$urandom_range(0, 4)], a, b, c, rand_tag());
          // a pair in any cycle the port is free (several tails wait at once)
          if (pairs && $urandom_range(0, 99) < pair_pct) begin
            tail.valid = 1'b1;
            tail.op = fma_op_e'($urandom_range(0, NUM_OPS - 1));
            tail.fmt = ($urandom_range(0, 15) == 0) ? fp_fmt_e'(~fmt) : fmt;
            tail.rm = RMS[$urandom_range(0, 4)];
            rand_operands(tail.op, tail.fmt, tail.a, tail.b, tail.c);
            tail.src = uses_c(tail.op) ? fp_tail_src_e'($urandom_range(1, 3)) :
                fp_tail_src_e'($urandom_range(1, 2));
            tail.tag = rand_tag();
            // the tail's mask holds its head's bits, and in some pairs a younger one, so
            // that a kill can remove the tail alone
            tail.tag.br_mask = req.tag.br_mask;
            if ($urandom_range(0, 3) == 0) begin
              tail.tag.br_mask[$urandom_range(0, $bits(br_mask_t)-1)] = 1'b1;
            end
            pair_count++;
          end
          expect_req(req, tail);
        end
      end
      #1;
      step();
    end
    drain();
    $display(
        "FMA random: %0d results checked, %0d operations removed by kills, %0d pairs, %0d resets",
        checked, removed, pair_count, resets);
    if (removed == 0 || resets == 0 || (pairs && pair_count == 0)) fail("random: cases missing");
  endtask

  initial begin
    string test;
    errors = 0;
    cycle = 0;
    checked = 0;
    removed = 0;
    any_pair = 1'b0;
    last_pair = 0;
    req = '0;
    tail = '0;
    no_kill();
    rst_n = 1'b0;
    if (!$value$plusargs("random_n=%d", random_n)) random_n = RANDOM_CYCLES;
    if (random_n > RANDOM_CYCLES) watchdog_extra = 40 * (random_n - RANDOM_CYCLES);
    if (!$value$plusargs("test=%s", test)) test = "single";
    declare_bins();
    cov_pair.declare("tail_removed_in_ws");
    cov_pair.declare("tail_removed_in_pipe");
    cov_pair.declare("tail_removed_alone_in_ws");
    for (int w = 1; w < FMA_LATENCY; w++) cov_pair.declare($sformatf("tails_waiting_%0d", w));
    for (int s = 1; s <= 3; s++) begin
      for (int o = 0; o < NUM_OPS; o++) begin
        if (s == 3 && !uses_c(fma_op_e'(o))) continue;
        cov_pair.declare($sformatf("src_%s.%s", fp_tail_src_e'(s), fma_op_e'(o)));
      end
    end
    if (fpref_selftest() != 0) fail("reference self-test");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_latency();
    if (test == "pairs") begin
      run_random(1'b1);
      cov_pair.report();
    end else begin
      run_directed();
      run_random(1'b0);
    end
    if (pend.size() != 0) fail($sformatf("%0d results never appeared", pend.size()));
    cov_flags.report();
    cov_class.report();
    cov_corner.report();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
