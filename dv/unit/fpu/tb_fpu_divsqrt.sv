// Unit test of wh_fpu_divsqrt (FDIV and FSQRT in binary32 and binary64, one operation in
// flight) against the DPI-C reference (tb_fpu_ref.c: the host's division and square root
// under each rounding mode with the host's flags, RMM derived exactly, canonical NaNs):
// (1) reference self-test on hand-computed vectors;
// (2) directed vectors in every rounding mode and format: every pair of a set of special
//     operands (early out), exact and inexact quotients and roots, overflow, underflow,
//     subnormal operands and results;
// (3) random operands on the fixed seed, each issued in the first cycle ready_o allows or
//     after a gap, with kills and flushes in flight, mask clears and resets under traffic.
// Protocol checks: a request only when ready_o; ready_o low while an operation is in flight
// and high again in the cycle after a kill or flush removes it at the latest (and after the
// result); wake_o with the operation's pdst and ROB index in the cycle before its result,
// never for a removed operation; each result exactly once, data, flags, to_int and tag with
// its mask checked; a result of a removed operation, or none within MAX_OP_CYCLES, fails.
// Latency (request to result) is checked against the unit's stated latency (special
// operands and power-of-two divisors end early) and printed per operation, format and
// operand kind with the throughput (request to the next accepted request).
module tb_fpu_divsqrt;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import wh_fpu_pkg::*;
  import tb_fpu_pkg::*;

  localparam int unsigned RANDOM_OPS = 12000;
  // +random_n=N replaces RANDOM_OPS (longer runs by hand; make test uses the default)
  int unsigned random_n;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned MAX_OP_CYCLES = 300;
  localparam int unsigned NUM_SPECIALS = 11;

  divsqrt_req_t req;
  fp_res_t res;
  logic ready;
  logic wake;
  fp_tag_t wake_tag;

  `include "tb_fpu_common.svh"

wh_fpu_divsqrt u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_i    (kill),
      .cleared_i (cleared),
      .req_i     (req),
      .ready_o   (ready),
      .wake_o    (wake),
      .wake_tag_o(wake_tag),
      .res_o     (res)
  );

  // Assertions of the unit and of its result stage (dv/assert)
  bind wh_fpu_divsqrt wh_fpu_divsqrt_chk #(
      .ITER_MAX  (ITER_D),
      .COUNT_BITS(COUNT_BITS)
  ) u_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_i    (kill_i),
      .req_i     (req_i),
      .ready_o   (ready_o),
      .wake_o    (wake_o),
      .wake_tag_o(wake_tag_o),
      .res_o     (res_o),
      .busy      (state_q != ST_IDLE),
      .iterating (state_q == ST_ITER),
      .count     (count_q),
      .mask      (mask_q),
      .op        (op_q),
      .fmt       (fmt_q)
  );

  bind wh_fpu_misc_stage wh_fpu_misc_stage_chk u_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (valid_i),
      .tag_i    (tag_i),
      .valid_o  (valid_o),
      .tag_o    (tag_o)
  );

  fpu_cov cov_flags = new("divsqrt op x format x rounding mode x flags");
  fpu_cov cov_class = new("divsqrt op x format x operand x class");
  fpu_cov cov_proto = new("divsqrt protocol events");

  // The operation in flight (at most one).
  logic busy;
  int unsigned issue_cycle;
  int unsigned freed_cycle;  // cycle after which ready_o must be high
  logic wake_seen;
  string cur_kind;
  string cur_class;
  fp_fmt_e cur_fmt;
  int unsigned last_issue;
  int unsigned ready_in_result_cycle;
  int unsigned res_checked_cycle;
  int unsigned wake_kill_cycle;

  // Latency statistics per operation.format.kind
  int unsigned lat_min[string];
  int unsigned lat_max[string];
  longint unsigned lat_sum[string];
  int unsigned lat_n[string];
  int unsigned thr_min;
  int unsigned thr_max;

  function automatic void declare_bins();
    for (int o = 0; o < 2; o++) begin
      for (int f = 0; f < 2; f++) begin
        string p;
        p = $sformatf("%s.%s", (o == 0) ? "DIV" : "SQRT", fmt_name(fp_fmt_e'(f)));
        for (int r = 0; r < 5; r++) begin
          string q;
          q = {p, ".", RM_NAMES[r]};
          cov_flags.declare({q, ".none"});
          cov_flags.declare({q, ".NV"});
          cov_flags.declare({q, ".NX"});
          if (o == 0) begin
            cov_flags.declare({q, ".DZ"});
            cov_flags.declare({q, ".OF"});
            cov_flags.declare({q, ".UF"});
          end
        end
        for (int k = 0; k < NUM_CLASSES; k++) begin
          if (k == CL_NOBOX && f == 1) continue;
          cov_class.declare($sformatf("%s.a.%s", p, CLASS_NAMES[k]));
          if (o == 0) cov_class.declare($sformatf("%s.b.%s", p, CLASS_NAMES[k]));
        end
      end
    end
    cov_proto.declare("killed_in_flight");
    cov_proto.declare("killed_in_wake_cycle");
    cov_proto.declare("issued_when_ready_rose");
    cov_proto.declare("reset_in_flight");
    cov_proto.declare("issued_in_result_cycle");
  endfunction

  // Operand kind for the latency table: special operands end early.
  function automatic string op_kind(divsqrt_op_e op, fp_fmt_e fmt, fp_reg_t a, fp_reg_t b);
    op_class_e ca;
    op_class_e cb;
    ca = fp_class(fmt, a);
    cb = (op == DS_DIV) ? fp_class(fmt, b) : CL_NORM;
    if (!(ca inside {CL_NORM, CL_SUB}) || !(cb inside {CL_NORM, CL_SUB})) return "special";
    if (op == DS_SQRT && a[(fmt==FMT_S)?31 : 63]) return "special";
    if (op == DS_DIV && $countones(
            (fmt == FMT_S) ? {b[22:0], 29'd0} : b[51:0]
        ) == ((cb == CL_SUB) ? 1 : 0)) begin
      return "pow2";
    end
    if (ca == CL_SUB || cb == CL_SUB) return "subnormal";
    return "normal";
  endfunction

  // Latency the FPU chapter's divide and square-root section states (request to result):
  // special operands LAT_SPECIAL, a divisor that is a power of two LAT_POW2, else LAT_S or
  // LAT_D. The package's DIVSQRT_LATENCY_* (the scheduler's wakeup) must match them.
  localparam int unsigned LAT_SPECIAL = 3;
  localparam int unsigned LAT_POW2 = 6;
  localparam int unsigned LAT_S = 13;
  localparam int unsigned LAT_D = 20;

  function automatic int unsigned stated_latency(fp_fmt_e fmt, string kind);
    if (kind == "special") return LAT_SPECIAL;
    if (kind == "pow2") return LAT_POW2;
    return (fmt == FMT_S) ? LAT_S : LAT_D;
  endfunction

  task automatic drive_idle();
    req = '0;
    no_kill();
  endtask

  // Presents a request in this cycle (ready_o is high) and queues its expected result.
  function automatic void issue(divsqrt_op_e op, fp_fmt_e fmt, fp_rm_e rm, fp_reg_t a, fp_reg_t b);
    pend_t p;
    int fl;
    string pre;
    req.valid = 1'b1;
    req.op = op;
    req.fmt = fmt;
    req.rm = rm;
    req.a = a;
    req.b = b;
    req.tag = rand_tag();
    pre = $sformatf("%s.%s", (op == DS_DIV) ? "DIV" : "SQRT", fmt_name(fmt));
    p.due = 0;
    p.exp = '0;
    p.exp.valid = 1'b1;
    p.exp.data = fpref_divsqrt(int'(op), int'(fmt), int'(rm), a, b, fl);
    p.exp.flags = fp_flags_t'(fl[4:0]);
    p.exp.tag = req.tag;
    p.desc = $sformatf("%s %s a=%h b=%h (issued %0d)", pre, rm_name(rm), a, b, cycle);
    p.cov = {pre, ".", rm_name(rm)};
    cov_class.hit($sformatf("%s.a.%s", pre, CLASS_NAMES[fp_class(fmt, a)]));
    if (op == DS_DIV) cov_class.hit($sformatf("%s.b.%s", pre, CLASS_NAMES[fp_class(fmt, b)]));
    pend.push_back(p);
    if (cycle == freed_cycle + 1) cov_proto.hit("issued_when_ready_rose");
    if (last_issue != 0) begin
      if (cycle - last_issue < thr_min) thr_min = cycle - last_issue;
      if (cycle - last_issue > thr_max) thr_max = cycle - last_issue;
    end
    last_issue = cycle;
    busy = 1'b1;
    issue_cycle = cycle;
    wake_seen = 1'b0;
    cur_class = op_kind(op, fmt, a, b);
    cur_fmt = fmt;
    cur_kind = {pre, ".", cur_class};
  endfunction

  function automatic void record_latency(string k, int unsigned lat);
    if (!lat_n.exists(k)) begin
      lat_n[k] = 0;
      lat_sum[k] = 0;
      lat_min[k] = lat;
      lat_max[k] = lat;
    end
    lat_n[k]++;
    lat_sum[k] += 64'(lat);
    if (lat < lat_min[k]) lat_min[k] = lat;
    if (lat > lat_max[k]) lat_max[k] = lat;
  endfunction

  // The result of this cycle (once a cycle: before a request in the result cycle, or in
  // step()).
  function automatic void check_result();
    if (res_checked_cycle == cycle) return;
    res_checked_cycle = cycle;
    if (!rst_n && !in_reset_q) begin
      // first reset cycle: the record registered before may still be valid
      if (busy) cov_proto.hit("reset_in_flight");
    end else if (in_reset_q) begin
      if (res.valid) fail($sformatf("result after a reset edge: %s", res_str(res)));
      if (wake) fail("wake_o after a reset edge");
    end else if (res.valid) begin
      if (!busy || pend.size() == 0 || cycle == issue_cycle) begin
        fail($sformatf("unexpected result: %s", res_str(res)));
      end else begin
        compare_res(res, pend[0].exp, pend[0].desc);
        if (!wake_seen)
          fail($sformatf("%s: result without wake_o in the cycle before", pend[0].desc));
        cov_flags.hit_flags(pend[0].cov, pend[0].exp.flags);
        record_latency(cur_kind, cycle - issue_cycle);
        if (cycle - issue_cycle != stated_latency(cur_fmt, cur_class)) begin
          fail($sformatf(
               "%s: result after %0d cycles, stated latency %0d",
               pend[0].desc,
               cycle - issue_cycle,
               stated_latency(
                   cur_fmt, cur_class
               )
               ));
        end
        checked++;
        pend.delete();
        busy = 1'b0;
        wake_seen = 1'b0;
        freed_cycle = cycle;
        if (ready) ready_in_result_cycle++;
      end
    end
  endfunction

  // Checks of this cycle (inputs driven, outputs settled), then this cycle's kill.
  task automatic step();
    logic was_busy;
    was_busy = busy;
    if (rst_n && !in_reset_q && $isunknown({res.valid, ready, wake})) begin
      fail("res_o.valid, ready_o or wake_o unknown");
    end
    check_result();
    if (rst_n && !in_reset_q) begin
      // the operation presented in this cycle is not yet in flight; the result cycle is not
      // checked (the unit may be ready in it)
      if (busy && cycle > issue_cycle && ready)
        fail("ready_o high while an operation is in flight");
      if (!busy && cycle > freed_cycle && !ready) fail("ready_o low with no operation in flight");
      if (wake) begin
        if (!busy || cycle == issue_cycle || wake_seen) begin
          fail("wake_o with no operation about to finish");
        end
        else if (wake_tag.pdst !== pend[0].exp.tag.pdst ||
                 wake_tag.rob_idx !== pend[0].exp.tag.rob_idx) begin
          fail($sformatf(
               "%s: wake_tag_o pdst %0d rob %0d", pend[0].desc, wake_tag.pdst, wake_tag.rob_idx));
        end
      end
    end
    if (busy && wake_seen && rst_n) fail($sformatf("%s: no result after wake_o", pend[0].desc));
    // wake_o of this cycle: the result follows in the next cycle unless this cycle's kill
    // removes the operation
    wake_seen = busy && wake;
    if (busy && cycle - issue_cycle > MAX_OP_CYCLES) begin
      fail($sformatf("%s: no result after %0d cycles", pend[0].desc, MAX_OP_CYCLES));
      pend.delete();
      busy = 1'b0;
      freed_cycle = cycle + 2;
    end
    apply_kill();
    if (busy && pend.size() == 0) begin
      // removed by this cycle's kill or flush: ready_o in the next cycle
      cov_proto.hit(
          (wake_seen || wake_kill_cycle == cycle) ? "killed_in_wake_cycle" : "killed_in_flight");
      busy = 1'b0;
      wake_seen = 1'b0;
      freed_cycle = cycle;
    end
    if (!rst_n) begin
      drop_all();
      busy = 1'b0;
      wake_seen = 1'b0;
      freed_cycle = cycle + 1;
    end
    if (!was_busy && busy && cycle != issue_cycle) fail("bench: busy state");
    if (was_busy && busy && cycle == issue_cycle) cov_proto.hit("issued_in_result_cycle");
  endtask

  // Waits for the unit to be ready (checking every cycle), then issues one operation; in
  // the result cycle of the previous one when ready_o is high in it. kill_pct: random kills
  // and flushes while an operation is in flight; kill_on_wake: a kill of the operation in
  // the cycle of its wake_o.
  task automatic issue_when_ready(divsqrt_op_e op, fp_fmt_e fmt, fp_rm_e rm, fp_reg_t a, fp_reg_t b,
                                  int unsigned kill_pct, logic kill_on_wake = 1'b0);
    logic done;
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      drive_idle();
      if (kill_pct != 0 && busy) drive_kill(kill_pct, 10, 20);
      else if ($urandom_range(0, 3) == 0) cleared = br_mask_t'(1) << $urandom_range(0, 15);
      if (kill_on_wake && busy && wake && rst_n && !in_reset_q) begin
        // wake_o read before this cycle's kill is driven
        wake_kill_cycle = cycle;
        if (pend.size() != 0 && pend[0].exp.tag.br_mask != '0) begin
          kill.kill_valid = 1'b1;
          for (int i = 0; i < $bits(br_mask_t); i++)
          if (pend[0].exp.tag.br_mask[i]) kill.kill_tag = br_tag_t'(i);
        end else begin
          kill.flush = 1'b1;
        end
      end
      if (busy && res.valid && ready && rst_n) check_result();
      if (!busy && ready && rst_n && !in_reset_q) begin
        issue(op, fmt, rm, a, b);
        done = 1'b1;
      end
      #1;
      step();
    end
  endtask

  task automatic drain();
    int unsigned n;
    n = 0;
    while ((busy || n < 3) && n < MAX_OP_CYCLES + 10) begin
      @(negedge clk);
      rst_n = 1'b1;
      drive_idle();
      #1;
      step();
      n++;
    end
  endtask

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

  task automatic run_directed();
    fp_reg_t sv[$];
    fp_reg_t dv[$];
    int unsigned n;
    int unsigned c0;
    n = 0;
    c0 = checked;
    // {a, b} pairs of binary32 and binary64 structured vectors
    sv = '{
        s32(32'h3F80_0000), s32(32'h4040_0000),  // 1/3
        s32(32'h4000_0000), s32(32'h4040_0000),  // 2/3
        s32(32'h40C0_0000), s32(32'h4040_0000),  // exact 2
        s32(32'h7F7F_FFFF), s32(32'h3F00_0000),  // overflow
        s32(32'h7F7F_FFFF), s32(32'h0000_0001),  // overflow
        s32(32'h0080_0000), s32(32'h4040_0000),  // tiny, inexact
        s32(32'h3F7F_FFFF), s32(32'h7E80_0000),  // (1 - 2^-24) 2^-126: rounds to min normal
        s32(32'h3F7F_FFFF), s32(32'h7E80_0001),
        s32(32'h0000_0001), s32(32'h4000_0000),  // 2^-150
        s32(32'h0000_0003), s32(32'h4000_0000),  // 1.5 * 2^-149
        s32(32'h0000_0001), s32(32'h3F00_0000),  // subnormal / 0.5
        s32(32'h007F_FFFF), s32(32'h007F_FFFF),  // subnormal / subnormal
        s32(32'h3F80_0000), s32(32'h007F_FFFF),
        s32(32'hBF80_0000), s32(32'h3F7F_FFFF),
        s32(32'h4B7F_FFFF), s32(32'h3F7F_FFFF),
        s32(32'h0000_0000), s32(32'h8000_0001),
        64'h0000_0000_3F80_0000, s32(32'h3F80_0000)  // not NaN-boxed
    };
    dv = '{
        64'h3FF0_0000_0000_0000, 64'h4008_0000_0000_0000,
        64'h4000_0000_0000_0000, 64'h4008_0000_0000_0000,
        64'h7FEF_FFFF_FFFF_FFFF, 64'h3FE0_0000_0000_0000,
        64'h0010_0000_0000_0000, 64'h4008_0000_0000_0000,
        64'h3FEF_FFFF_FFFF_FFFF, 64'h7FD0_0000_0000_0000,
        64'h0000_0000_0000_0001, 64'h4000_0000_0000_0000,
        64'h0000_0000_0000_0003, 64'h4000_0000_0000_0000,
        64'h000F_FFFF_FFFF_FFFF, 64'h000F_FFFF_FFFF_FFFF,
        64'h3FF0_0000_0000_0000, 64'h0000_0000_0000_0001,
        64'h4340_0000_0000_0001, 64'h3FEF_FFFF_FFFF_FFFF,
        64'hC000_0000_0000_0000, 64'h3FF8_0000_0000_0000
    };
    for (int r = 0; r < 5; r++) begin
      for (int i = 0; i + 1 < sv.size(); i += 2) begin
        issue_when_ready(DS_DIV, FMT_S, RMS[r], sv[i], sv[i+1], 0);
        issue_when_ready(DS_SQRT, FMT_S, RMS[r], sv[i], '0, 0);
        n += 2;
      end
      for (int i = 0; i + 1 < dv.size(); i += 2) begin
        issue_when_ready(DS_DIV, FMT_D, RMS[r], dv[i], dv[i+1], 0);
        issue_when_ready(DS_SQRT, FMT_D, RMS[r], dv[i], '0, 0);
        n += 2;
      end
      for (int f = 0; f < 2; f++) begin
        for (int i = 0; i < NUM_SPECIALS; i++) begin
          issue_when_ready(DS_SQRT, fp_fmt_e'(f), RMS[r], special(fp_fmt_e'(f), i), '0, 0);
          n++;
          for (int j = 0; j < NUM_SPECIALS; j++) begin
            issue_when_ready(DS_DIV, fp_fmt_e'(f), RMS[r], special(fp_fmt_e'(f), i), special(
                             fp_fmt_e'(f), j), 0);
            n++;
          end
        end
      end
    end
    drain();
    $display("DIVSQRT directed: %0d operations, %0d results", n, checked - c0);
    if (checked - c0 != n) fail("directed: results missing");
  endtask

  task automatic run_random();
    int unsigned resets;
    int unsigned c0;
    int unsigned r0;
    resets = 0;
    c0 = checked;
    r0 = removed;
    for (int unsigned n = 0; n < random_n; n++) begin
      divsqrt_op_e op;
      fp_fmt_e fmt;
      fp_reg_t a;
      fp_reg_t b;
      int unsigned kill_pct;
      logic kill_wake;
      op = divsqrt_op_e'($urandom_range(0, 1));
      fmt = fp_fmt_e'($urandom_range(0, 1));
      a = rand_fp(fmt);
      b = ($urandom_range(0, 3) == 0) ? near_fp(fmt, a) : rand_fp(fmt);
      if (op == DS_SQRT && $urandom_range(0, 1) == 0) begin
        // mostly positive radicands
        a[(fmt==FMT_S)?31 : 63] = 1'b0;
      end
      kill_pct = ($urandom_range(0, 7) == 0) ? 3 : 0;
      kill_wake = ($urandom_range(0, 31) == 0);
      // gaps before a request in some operations
      repeat (($urandom_range(
          0, 3
      ) == 0) ? $urandom_range(
          1, 4
      ) : 0) begin
        @(negedge clk);
        drive_idle();
        #1;
        step();
      end
      issue_when_ready(op, fmt, RMS[$urandom_range(0, 4)], a, b, kill_pct, kill_wake);
      if ($urandom_range(0, 1999) == 0 || n == random_n / 2) begin
        // reset under traffic, a few cycles into the operation
        repeat ($urandom_range(
            1, 20
        )) begin
          @(negedge clk);
          drive_idle();
          #1;
          step();
        end
        repeat ($urandom_range(
            1, 3
        )) begin
          @(negedge clk);
          rst_n = 1'b0;
          drive_idle();
          #1;
          step();
        end
        @(negedge clk);
        rst_n = 1'b1;
        drive_idle();
        #1;
        step();
        resets++;
      end
    end
    drain();
    $display("DIVSQRT random: %0d results checked, %0d operations removed by kills, %0d resets",
             checked - c0, removed - r0, resets);
    if (removed == r0 || resets == 0) fail("random: no kill or no reset");
  endtask

  function automatic void report_latency();
    string keys[$];
    foreach (lat_n[k]) keys.push_back(k);
    keys.sort();
    $display("DIVSQRT latency, request to result (cycles), %s",
             "operation.format.operands min/mean/max (count)");
    foreach (keys[i]) begin
      $display("  %-22s %0d / %0d.%01d / %0d (%0d)", keys[i], lat_min[keys[i]],
               lat_sum[keys[i]] / 64'(lat_n[keys[i]]),
               (lat_sum[keys[i]] * 10 / 64'(lat_n[keys[i]])) % 10, lat_max[keys[i]],
               lat_n[keys[i]]);
    end
    $display("DIVSQRT throughput: request to the next accepted request %0d to %0d cycles", thr_min,
             thr_max);
    $display("  (the bench requests in the result cycle when ready_o is high in it: %0d of %0d %s)",
             ready_in_result_cycle, checked, "result cycles");
  endfunction

  initial begin
    errors = 0;
    cycle = 0;
    checked = 0;
    removed = 0;
    busy = 1'b0;
    wake_seen = 1'b0;
    freed_cycle = 6;
    last_issue = 0;
    ready_in_result_cycle = 0;
    res_checked_cycle = 0;
    wake_kill_cycle = 0;
    thr_min = '1;
    thr_max = 0;
    req = '0;
    no_kill();
    rst_n = 1'b0;
    if (!$value$plusargs("random_n=%d", random_n)) random_n = RANDOM_OPS;
    if (random_n > RANDOM_OPS) watchdog_extra = 40 * (random_n - RANDOM_OPS);
    declare_bins();
    if (fpref_selftest() != 0) fail("reference self-test");
    if (DIVSQRT_LATENCY_SPECIAL != LAT_SPECIAL || DIVSQRT_LATENCY_POW2 != LAT_POW2 ||
        DIVSQRT_LATENCY_S != LAT_S || DIVSQRT_LATENCY_D != LAT_D) begin
      fail("the package's DIVSQRT_LATENCY_* differ from the FPU chapter's figures");
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_directed();
    run_random();
    if (pend.size() != 0) fail($sformatf("%0d results never appeared", pend.size()));
    report_latency();
    cov_flags.report();
    cov_class.report();
    cov_proto.report();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
