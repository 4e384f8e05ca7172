// Unit test of wh_fpu_misc (compares, min/max, classify, sign injection, moves) against the
// DPI-C reference (tb_fpu_ref.c, from the RISC-V F and D chapters):
// (1) reference self-test on hand-computed vectors;
// (2) latency of one operation in an idle unit, checked against MISC_LATENCY;
// (3) directed corner operands: every pair of a set of special values (zeros of both signs,
//     subnormals, min normal, max finite, infinities, quiet and signalling NaNs, binary32
//     values that are not NaN-boxed) for every operation and format, one a cycle;
// (4) random operands, one request a cycle or with gaps, with kills, flushes, mask clears
//     and resets under traffic.
// Every result is checked in its cycle: data, the five flags, to_int and the tag with its
// mask; each result exactly once, none for a removed operation.
module tb_fpu_misc;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import wh_fpu_pkg::*;
  import tb_fpu_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 150000;
  // +random_n=N replaces RANDOM_CYCLES (longer runs by hand; make test uses the default)
  int unsigned random_n;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned NUM_OPS = 11;
  localparam int unsigned NUM_CORNERS = 16;

  misc_req_t req;
  fp_res_t res;

  `include "tb_fpu_common.svh"

wh_fpu_misc u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill),
      .cleared_i(cleared),
      .req_i    (req),
      .res_o    (res)
  );

  // Assertions of the unit and of its pipeline stages (dv/assert)
  bind wh_fpu_misc wh_fpu_misc_chk u_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .m1_valid(m1_valid),
      .m1_op   (m1_op_q),
      .m1_fmt  (m1_fmt_q),
      .res_o   (res_o)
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

  fpu_cov cov_flags = new("misc op x format x flags");
  fpu_cov cov_class = new("misc op x format x operand x class");

  function automatic logic op_to_int(misc_op_e op);
    return op inside {MISC_EQ, MISC_LT, MISC_LE, MISC_CLASS, MISC_MV_X_F};
  endfunction

  function automatic logic op_has_fp_operands(misc_op_e op);
    return op != MISC_MV_F_X;
  endfunction

  function automatic logic op_has_b(misc_op_e op);
    return !(op inside {MISC_CLASS, MISC_MV_X_F, MISC_MV_F_X});
  endfunction

  // Declares the bins the F and D chapters can produce: NV for min/max and compares only.
  function automatic void declare_bins();
    for (int o = 0; o < NUM_OPS; o++) begin
      misc_op_e op;
      op = misc_op_e'(o);
      for (int f = 0; f < 2; f++) begin
        string p;
        p = $sformatf("%s.%s", op.name(), fmt_name(fp_fmt_e'(f)));
        cov_flags.declare({p, ".none"});
        if (op inside {MISC_MIN, MISC_MAX, MISC_EQ, MISC_LT, MISC_LE})
          cov_flags.declare({p, ".NV"});
        if (op_has_fp_operands(op)) begin
          for (int k = 0; k < NUM_CLASSES; k++) begin
            if (k == CL_NOBOX && f == 1) continue;
            cov_class.declare($sformatf("%s.a.%s", p, CLASS_NAMES[k]));
            if (op_has_b(op)) cov_class.declare($sformatf("%s.b.%s", p, CLASS_NAMES[k]));
          end
        end
      end
    end
  endfunction

  // Queues the expected result of the request presented in this cycle.
  function automatic void expect_req(misc_req_t r);
    pend_t p;
    int fl;
    string pre;
    p.due = cycle + MISC_LATENCY;
    p.exp = '0;
    p.exp.valid = 1'b1;
    p.exp.to_int = op_to_int(r.op);
    p.exp.data = fpref_misc(int'(r.op), int'(r.fmt), r.a, r.b, fl);
    p.exp.flags = fp_flags_t'(fl[4:0]);
    p.exp.tag = r.tag;
    pre = $sformatf("%s.%s", r.op.name(), fmt_name(r.fmt));
    p.desc = $sformatf("%s a=%h b=%h (issued %0d)", pre, r.a, r.b, cycle);
    p.cov = pre;
    if (op_has_fp_operands(r.op)) begin
      cov_class.hit($sformatf("%s.a.%s", pre, CLASS_NAMES[fp_class(r.fmt, r.a)]));
      if (op_has_b(r.op))
        cov_class.hit($sformatf("%s.b.%s", pre, CLASS_NAMES[fp_class(r.fmt, r.b)]));
    end
    pend.push_back(p);
  endfunction

  function automatic fp_reg_t corner(fp_fmt_e fmt, int unsigned k);
    logic s;
    s = k[0];
    case (k)
      0, 1: return pack_fp(fmt, s, 0, '0);
      2, 3: return pack_fp(fmt, s, 0, 52'd1);
      4, 5: return pack_fp(fmt, s, 1, '0);
      6, 7: return pack_fp(fmt, s, (fmt == FMT_S) ? 254 : 2046, '1);
      8, 9: return pack_fp(fmt, s, (fmt == FMT_S) ? 255 : 2047, '0);
      10: return special_fp(fmt, 2);
      11: return special_fp(fmt, 3);
      12, 13: return pack_fp(fmt, s, (fmt == FMT_S) ? 127 : 1023, '0);
      14: return special_fp(fmt, 9);
      default: return (fmt == FMT_S) ? 64'h0000_0000_3F80_0000 : rand64();
    endcase
  endfunction

  task automatic drive_idle();
    req = '0;
    no_kill();
  endtask

  // One cycle: the inputs are already driven; checks this cycle's result.
  task automatic step();
    void'(check_due(cov_flags));
    if (!rst_n) drop_all();
  endtask

  task automatic issue(misc_op_e op, fp_fmt_e fmt, fp_reg_t a, fp_reg_t b, fp_tag_t tag);
    req.valid = 1'b1;
    req.op = op;
    req.fmt = fmt;
    req.a = a;
    req.b = b;
    req.tag = tag;
    expect_req(req);
  endtask

  task automatic run_latency();
    int unsigned t0;
    int unsigned lat;
    @(negedge clk);
    drive_idle();
    issue(MISC_MIN, FMT_D, 64'h3FF0_0000_0000_0000, 64'h4000_0000_0000_0000, rand_tag());
    t0 = cycle;
    lat = 0;
    #1;
    step();
    do begin
      @(negedge clk);
      drive_idle();
      #1;
      lat = cycle - t0;
      step();
    end while (!res.valid && lat < 50);
    $display("MISC latency: request to result %0d cycles (MISC_LATENCY %0d)", lat, MISC_LATENCY);
    if (lat != MISC_LATENCY)
      fail($sformatf("misc latency %0d, MISC_LATENCY %0d", lat, MISC_LATENCY));
  endtask

  task automatic run_directed();
    int unsigned n;
    int unsigned t0;
    int unsigned c0;
    n = 0;
    t0 = cycle;
    c0 = checked;
    for (int o = 0; o < NUM_OPS; o++) begin
      for (int f = 0; f < 2; f++) begin
        for (int i = 0; i < NUM_CORNERS; i++) begin
          for (int j = 0; j < NUM_CORNERS; j++) begin
            fp_reg_t a;
            @(negedge clk);
            no_kill();
            a = corner(fp_fmt_e'(f), i);
            if (misc_op_e'(o) == MISC_MV_F_X) a = rand_int();
            issue(misc_op_e'(o), fp_fmt_e'(f), a, corner(fp_fmt_e'(f), j), rand_tag());
            #1;
            step();
            n++;
          end
        end
      end
    end
    repeat (MISC_LATENCY + 2) begin
      @(negedge clk);
      drive_idle();
      #1;
      step();
    end
    $display("MISC directed: %0d operations, %0d results in %0d cycles (one a cycle)", n,
             checked - c0, cycle - t0);
    if (checked - c0 != n) fail("directed: results missing");
  endtask

  task automatic run_random();
    int unsigned reset_left;
    int unsigned resets;
    int unsigned busy_pct;
    reset_left = 0;
    resets = 0;
    busy_pct = 100;
    for (int unsigned n = 0; n < random_n; n++) begin
      @(negedge clk);
      if (n % 5000 == 0) busy_pct = ($urandom_range(0, 1) == 0) ? 100 : $urandom_range(20, 90);
      // resets at random and one in the middle of the phase
      if (reset_left == 0 && ($urandom_range(0, 19999) == 0 || n == random_n / 2)) begin
        reset_left = $urandom_range(1, 3);
        resets++;
      end
      rst_n = (reset_left == 0);
      if (reset_left != 0) reset_left--;
      if (!rst_n) drive_idle();
      else begin
        drive_kill(5, 3, 20);
        req = '0;
        if ($urandom_range(0, 99) < busy_pct) begin
          misc_op_e op;
          fp_fmt_e fmt;
          fp_reg_t a;
          fp_reg_t b;
          op = misc_op_e'($urandom_range(0, NUM_OPS - 1));
          fmt = fp_fmt_e'($urandom_range(0, 1));
          a = (op == MISC_MV_F_X) ? rand_int() : rand_fp(fmt);
          b = ($urandom_range(0, 3) == 0) ? near_fp(fmt, a) : rand_fp(fmt);
          if ($urandom_range(0, 15) == 0) b = a;
          issue(op, fmt, a, b, rand_tag());
        end
      end
      #1;
      step();
    end
    repeat (MISC_LATENCY + 4) begin
      @(negedge clk);
      rst_n = 1'b1;
      drive_idle();
      #1;
      step();
    end
    $display("MISC random: %0d results checked, %0d operations removed by kills, %0d resets",
             checked, removed, resets);
    if (removed == 0 || resets == 0) fail("random: no kill or no reset");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    checked = 0;
    removed = 0;
    req = '0;
    no_kill();
    rst_n = 1'b0;
    if (!$value$plusargs("random_n=%d", random_n)) random_n = RANDOM_CYCLES;
    if (random_n > RANDOM_CYCLES) watchdog_extra = 40 * (random_n - RANDOM_CYCLES);
    declare_bins();
    if (fpref_selftest() != 0) fail("reference self-test");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_latency();
    run_directed();
    run_random();
    if (pend.size() != 0) fail($sformatf("%0d results never appeared", pend.size()));
    cov_flags.report();
    cov_class.report();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
