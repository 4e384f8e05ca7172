// Unit test of wh_fpu_cvt (conversions between the formats and to and from 32- and 64-bit
// integers, signed and unsigned) against the DPI-C reference (tb_fpu_ref.c: host conversions
// under each rounding mode with the host's flags, RMM derived exactly, saturation values
// and flags of the RISC-V F and D chapters):
// (1) reference self-test on hand-computed vectors;
// (2) latency of one conversion in an idle unit, checked against CVT_LATENCY;
// (3) directed vectors: FP corner values and the integer range edges (2^31, 2^32, 2^63,
//     2^64, -2^31 - 1, -2^63 - 1, +-0.5, +-1.5, 2^31 - 0.5, ...) to every integer format,
//     integer edges to both formats, both format conversions, in every rounding mode, one
//     a cycle;
// (4) random operands, one request a cycle or with gaps, with kills, flushes, mask clears
//     and resets under traffic.
// Every result is checked in its cycle: data, the five flags, to_int and the tag with its
// mask; each result exactly once, none for a removed operation.
module tb_fpu_cvt;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import wh_fpu_pkg::*;
  import tb_fpu_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 150000;
  // +random_n=N replaces RANDOM_CYCLES (longer runs by hand; make test uses the default)
  int unsigned random_n;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned NUM_FP_CORNERS = 16;
  localparam int unsigned NUM_X_EDGES = 47;

  cvt_req_t req;
  fp_res_t res;

  `include "tb_fpu_common.svh"

wh_fpu_cvt u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill),
      .cleared_i(cleared),
      .req_i    (req),
      .res_o    (res)
  );

  // Assertions of the unit and of its pipeline stages (dv/assert)
  bind wh_fpu_cvt wh_fpu_cvt_chk u_chk (
      .clk     (clk),
      .rst_n   (rst_n),
      .c1_valid(c1_valid),
      .c1_op   (c1_op_q),
      .c1_fmt  (c1_fmt_q),
      .c1_ifmt (c1_ifmt_q),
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

  fpu_cov cov_flags = new("cvt op x format x integer format x rounding mode x flags");
  fpu_cov cov_class = new("cvt op x format x operand class");
  fpu_cov cov_corner = new("cvt halfway cases (RNE and RMM differ): op x format");

  function automatic string op_name(cvt_op_e op, fp_fmt_e fmt, int_fmt_e ifmt);
    string i;
    i = ifmt.name();
    i = i.substr(4, i.len() - 1);
    case (op)
      CVT_F_F: return (fmt == FMT_S) ? "S.D" : "D.S";
      CVT_X_F: return {i, ".", fmt_name(fmt)};
      default: return {fmt_name(fmt), ".", i};
    endcase
  endfunction

  // Declares the bins the F and D chapters can produce: conversions to integers raise NV
  // or NX; from 32-bit integers to binary64 are exact; binary32 to binary64 raises only NV.
  function automatic void declare_bins();
    for (int o = 0; o < 3; o++) begin
      for (int f = 0; f < 2; f++) begin
        for (int i = 0; i < 4; i++) begin
          cvt_op_e op;
          string p;
          op = cvt_op_e'(o);
          if (op == CVT_F_F && i != 0) continue;
          for (int r = 0; r < 5; r++) begin
            p = $sformatf("%s.%s", op_name(op, fp_fmt_e'(f), int_fmt_e'(i)), RM_NAMES[r]);
            cov_flags.declare({p, ".none"});
            case (op)
              CVT_X_F: begin
                cov_flags.declare({p, ".NV"});
                cov_flags.declare({p, ".NX"});
              end
              CVT_F_X: if (!(f == 1 && i < 2)) cov_flags.declare({p, ".NX"});
              default: begin
                cov_flags.declare({p, ".NV"});
                if (f == 0) begin
                  cov_flags.declare({p, ".OF"});
                  cov_flags.declare({p, ".UF"});
                  cov_flags.declare({p, ".NX"});
                end
              end
            endcase
          end
          if (op != CVT_F_X || f == 0 || i >= 2) begin
            if (!(op == CVT_F_F && f == 1)) begin
              cov_corner.declare({op_name(op, fp_fmt_e'(f), int_fmt_e'(i)), ".halfway"});
            end
          end
          if (op != CVT_F_X) begin
            for (int k = 0; k < NUM_CLASSES; k++) begin
              // the source format of CVT_F_F is the other one
              if (k == CL_NOBOX && ((op == CVT_F_F) ? (f == 0) : (f == 1))) continue;
              cov_class.declare(
                  $sformatf("%s.a.%s", op_name(op, fp_fmt_e'(f), int_fmt_e'(i)), CLASS_NAMES[k]));
            end
          end
        end
      end
    end
  endfunction

  // Queues the expected result of the request presented in this cycle.
  function automatic void expect_req(cvt_req_t r);
    pend_t p;
    int fl;
    string pre;
    fp_fmt_e src;
    p.due = cycle + CVT_LATENCY;
    p.exp = '0;
    p.exp.valid = 1'b1;
    p.exp.to_int = (r.op == CVT_X_F);
    p.exp.data = fpref_cvt(int'(r.op), int'(r.fmt), int'(r.ifmt), int'(r.rm), r.a, fl);
    p.exp.flags = fp_flags_t'(fl[4:0]);
    p.exp.tag = r.tag;
    pre = op_name(r.op, r.fmt, r.ifmt);
    p.desc = $sformatf("FCVT.%s %s a=%h (issued %0d)", pre, rm_name(r.rm), r.a, cycle);
    p.cov = {pre, ".", rm_name(r.rm)};
    p.corner = "";
    if (r.rm == RM_RNE || r.rm == RM_RMM) begin
      int fo;
      if (fpref_cvt(
              int'(r.op),
              int'(r.fmt),
              int'(r.ifmt),
              (r.rm == RM_RNE) ? int'(RM_RMM) : int'(RM_RNE),
              r.a,
              fo
          ) != p.exp.data) begin
        p.corner = {pre, ".halfway"};
      end
    end
    src = (r.op == CVT_F_F) ? ((r.fmt == FMT_S) ? FMT_D : FMT_S) : r.fmt;
    if (r.op != CVT_F_X) cov_class.hit($sformatf("%s.a.%s", pre, CLASS_NAMES[fp_class(src, r.a)]));
    pend.push_back(p);
  endfunction

  function automatic fp_reg_t fp_corner(fp_fmt_e fmt, int unsigned k);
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
      default: return (fmt == FMT_S) ? 64'h0000_0000_3F80_0000 : rand_fp(fmt);
    endcase
  endfunction

  // Values at the edges of the integer ranges and halfway cases, as binary64 bit patterns
  // (converted exactly to binary32 where representable, else the nearest below and above).
  localparam logic [63:0] X_EDGES[NUM_X_EDGES] = '{
      64'h41E0_0000_0000_0000,  // 2^31
      64'hC1E0_0000_0000_0000,  // -2^31
      64'hC1E0_0000_0020_0000,  // -2^31 - 1
      64'hC1E0_0000_0010_0000,  // -2^31 - 0.5
      64'h41DF_FFFF_FFC0_0000,  // 2^31 - 1
      64'h41DF_FFFF_FFE0_0000,  // 2^31 - 0.5
      64'h41EF_FFFF_FFE0_0000,  // 2^32 - 1
      64'h41EF_FFFF_FFF0_0000,  // 2^32 - 0.5
      64'h41F0_0000_0000_0000,  // 2^32
      64'h43E0_0000_0000_0000,  // 2^63
      64'hC3E0_0000_0000_0000,  // -2^63
      64'hC3E0_0000_0000_0001,  // -2^63 - 2048 (the nearest below -2^63 - 1)
      64'h43DF_FFFF_FFFF_FFFF,  // 2^63 - 1024
      64'h43EF_FFFF_FFFF_FFFF,  // 2^64 - 2048
      64'h43F0_0000_0000_0000,  // 2^64
      64'h3FE0_0000_0000_0000,  // 0.5
      64'hBFE0_0000_0000_0000,  // -0.5
      64'h3FF8_0000_0000_0000,  // 1.5
      64'hBFF8_0000_0000_0000,  // -1.5
      64'h4004_0000_0000_0000,  // 2.5
      64'hC004_0000_0000_0000,  // -2.5
      64'h3FE0_0000_0000_0001,  // just above 0.5
      64'h3FDF_FFFF_FFFF_FFFF,  // just below 0.5
      64'hBFF0_0000_0000_0000,  // -1
      64'hBFEF_FFFF_FFFF_FFFF,  // just above -1
      64'h3FF0_0000_0000_0000,  // 1
      64'h0000_0000_0000_0001,  // min subnormal
      64'h8000_0000_0000_0001,  // -min subnormal
      64'h8000_0000_0000_0000,  // -0
      64'h0000_0000_0000_0000,  // +0
      64'h7FF0_0000_0000_0000,  // inf
      64'hFFF0_0000_0000_0000,  // -inf
      64'h7FF8_0000_0000_0000,  // qNaN
      64'hFFF0_0000_0000_0001,  // sNaN
      // an integer part of all ones but its last bit, and fractions next to the limits:
      // rounding up reaches the largest value without crossing it
      64'h41DF_FFFF_FFA0_0000,  // 2^31 - 1.5
      64'h41DF_FFFF_FFB0_0000,  // 2^31 - 1.25
      64'h41DF_FFFF_FFD0_0000,  // 2^31 - 0.75
      64'h41DF_FFFF_FFF0_0000,  // 2^31 - 0.25
      64'h41EF_FFFF_FFD0_0000,  // 2^32 - 1.5
      64'h41EF_FFFF_FFF8_0000,  // 2^32 - 0.25
      64'hC1DF_FFFF_FFE0_0000,  // -2^31 + 0.5
      64'hC1DF_FFFF_FFA0_0000,  // -2^31 + 1.5
      64'hC1E0_0000_0008_0000,  // -2^31 - 0.25
      64'hBFD0_0000_0000_0000,  // -0.25
      64'hBFE8_0000_0000_0000,  // -0.75
      64'h43DF_FFFF_FFFF_FFFE,  // 2^63 - 2048
      64'h43EF_FFFF_FFFF_FFFE  // 2^64 - 4096
  };

  // Binary32 neighbour of a binary64 value: exact where representable, else its truncation
  // (below) or that plus one unit in the last place (above).
  function automatic fp_reg_t to_s(logic [63:0] d, logic up);
    logic [10:0] e;
    logic [31:0] s;
    e = d[62:52];
    if (e == 11'h7FF) return {NAN_BOX, d[63], 8'hFF, d[51:29] | {22'd0, |d[28:0]}};
    if (e == 0) return {NAN_BOX, d[63], 31'(up ? 1 : 0)};
    if (e < 11'd897) return {NAN_BOX, d[63], 31'(up ? 1 : 0)};
    s = {d[63], 8'(e - 11'd896), d[51:29]};
    if (up && d[28:0] != 0) s = s + 32'd1;
    return {NAN_BOX, s};
  endfunction

  localparam logic [63:0] F2F_EDGES[18] = '{
      64'h47EF_FFFF_E000_0000,  // binary32 max finite
      64'h47EF_FFFF_F000_0000,  // max finite + half an ulp
      64'h47EF_FFFF_EFFF_FFFF,  // just below it
      64'hC7EF_FFFF_F000_0000,
      64'h47F0_0000_0000_0000,  // 2^128
      64'h3810_0000_0000_0000,  // min normal
      64'h380F_FFFF_F000_0000,  // 2^-126 (1 - 2^-25): rounds to min normal, not tiny
      64'h380F_FFFF_E000_0000,  // 2^-126 (1 - 2^-24): rounds to min normal, tiny
      64'h880F_FFFF_F000_0000,
      64'h3690_0000_0000_0000,  // 2^-150: half the min subnormal
      64'h3690_0000_0000_0001,
      64'h36A0_0000_0000_0000,  // 2^-149
      64'h36A8_0000_0000_0000,  // 1.5 * 2^-149
      64'h3680_0000_0000_0000,  // 2^-151
      64'h3FF0_0000_1000_0000,  // 1 + 2^-24 (halfway)
      64'h3FF0_0000_3000_0000,  // 1 + 3 * 2^-24 (halfway)
      64'h3FF0_0000_1000_0001,  // above halfway
      64'hBFF0_0000_1000_0000
  };

  localparam logic [63:0] I_EDGES[16] = '{
      64'h0000_0000_0000_0000,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0400,  // 2^63 + 1024: halfway for binary64
      64'h8000_0000_0000_0401,
      64'h0000_0000_0100_0001,  // 2^24 + 1: halfway for binary32
      64'hFFFF_FFFF_FEFF_FFFF,  // -(2^24 + 1)
      64'h0000_0000_8000_0000,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_FFFF_FFFF,
      64'hFFFF_FFFF_8000_0000,
      64'h0020_0000_0000_0001,  // 2^53 + 1
      64'hFFDF_FFFF_FFFF_FFFF,  // -(2^53 + 1)
      64'h0000_0000_0000_0001,
      64'h1234_5678_FFFF_FFFF  // upper half ignored by the 32-bit forms
  };

  task automatic drive_idle();
    req = '0;
    no_kill();
  endtask

  // One cycle: the inputs are already driven; checks this cycle's result.
  task automatic step();
    void'(check_due(cov_flags, cov_corner));
    if (!rst_n) drop_all();
  endtask

  task automatic issue(cvt_op_e op, fp_fmt_e fmt, int_fmt_e ifmt, fp_rm_e rm, fp_reg_t a,
                       fp_tag_t tag);
    req.valid = 1'b1;
    req.op = op;
    req.fmt = fmt;
    req.ifmt = ifmt;
    req.rm = rm;
    req.a = a;
    req.tag = tag;
    expect_req(req);
  endtask

  // One directed conversion a cycle.
  task automatic issue_one(cvt_op_e op, fp_fmt_e fmt, int_fmt_e ifmt, fp_rm_e rm, fp_reg_t a);
    @(negedge clk);
    no_kill();
    issue(op, fmt, ifmt, rm, a, rand_tag());
    #1;
    step();
  endtask

  task automatic run_latency();
    int unsigned t0;
    int unsigned lat;
    @(negedge clk);
    drive_idle();
    issue(CVT_X_F, FMT_D, INT_L, RM_RNE, 64'h3FF8_0000_0000_0000, rand_tag());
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
    $display("CVT latency: request to result %0d cycles (CVT_LATENCY %0d)", lat, CVT_LATENCY);
    if (lat != CVT_LATENCY)
      fail($sformatf("conversion latency %0d, CVT_LATENCY %0d", lat, CVT_LATENCY));
  endtask

  task automatic run_directed();
    int unsigned n;
    int unsigned t0;
    int unsigned c0;
    n = 0;
    t0 = cycle;
    c0 = checked;
    for (int r = 0; r < 5; r++) begin
      for (int i = 0; i < 4; i++) begin
        for (int k = 0; k < NUM_X_EDGES; k++) begin
          issue_one(CVT_X_F, FMT_D, int_fmt_e'(i), RMS[r], X_EDGES[k]);
          issue_one(CVT_X_F, FMT_S, int_fmt_e'(i), RMS[r], to_s(X_EDGES[k], 1'b0));
          issue_one(CVT_X_F, FMT_S, int_fmt_e'(i), RMS[r], to_s(X_EDGES[k], 1'b1));
          n += 3;
        end
        for (int k = 0; k < NUM_FP_CORNERS; k++) begin
          for (int f = 0; f < 2; f++) begin
            issue_one(CVT_X_F, fp_fmt_e'(f), int_fmt_e'(i), RMS[r], fp_corner(fp_fmt_e'(f), k));
            n++;
          end
        end
        for (int k = 0; k < 16; k++) begin
          for (int f = 0; f < 2; f++) begin
            issue_one(CVT_F_X, fp_fmt_e'(f), int_fmt_e'(i), RMS[r], I_EDGES[k]);
            n++;
          end
        end
      end
      for (int k = 0; k < NUM_FP_CORNERS; k++) begin
        issue_one(CVT_F_F, FMT_S, INT_W, RMS[r], fp_corner(FMT_D, k));
        issue_one(CVT_F_F, FMT_D, INT_W, RMS[r], fp_corner(FMT_S, k));
        n += 2;
      end
      for (int k = 0; k < NUM_X_EDGES; k++) begin
        issue_one(CVT_F_F, FMT_S, INT_W, RMS[r], X_EDGES[k]);
        n++;
      end
      // binary64 values at the binary32 range edges: max finite, overflow threshold, min
      // normal, subnormal halfway cases
      foreach (F2F_EDGES[k]) begin
        issue_one(CVT_F_F, FMT_S, INT_W, RMS[r], F2F_EDGES[k]);
        n++;
      end
    end
    repeat (CVT_LATENCY + 2) begin
      @(negedge clk);
      drive_idle();
      #1;
      step();
    end
    $display("CVT directed: %0d conversions, %0d results in %0d cycles (one a cycle)", n,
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
          cvt_op_e op;
          fp_fmt_e fmt;
          int_fmt_e ifmt;
          fp_reg_t a;
          op = cvt_op_e'($urandom_range(0, 2));
          fmt = fp_fmt_e'($urandom_range(0, 1));
          ifmt = int_fmt_e'($urandom_range(0, 3));
          case (op)
            CVT_F_X: a = rand_int();
            CVT_F_F: a = rand_fp((fmt == FMT_S) ? FMT_D : FMT_S);
            default: begin
              a = rand_fp(fmt);
              // near an integer range limit: the limit plus a small integer and eighths
              if ($urandom_range(0, 3) == 0) begin
                real lim;
                real v;
                case ($urandom_range(
                    0, 6
                ))
                  0: lim = 2147483648.0;
                  1: lim = -2147483648.0;
                  2: lim = 4294967296.0;
                  3: lim = 9223372036854775808.0;
                  4: lim = -9223372036854775808.0;
                  5: lim = 18446744073709551616.0;
                  default: lim = 0.0;
                endcase
                v = lim + real'($urandom_range(0, 8)) - 4.0 + real'($urandom_range(0, 7)) / 8.0;
                a = $realtobits(v);
                if (fmt == FMT_S) a = to_s(a, 1'($urandom_range(0, 1)));
              end else if ($urandom_range(0, 2) == 0) begin
                a = (fmt == FMT_S) ?
                    pack_fp(fmt, 1'($urandom()), $urandom_range(120, 192), rand_frac(23)) :
                    pack_fp(fmt, 1'($urandom()), $urandom_range(1016, 1088), rand_frac(52));
              end
            end
          endcase
          issue(op, fmt, ifmt, RMS[$urandom_range(0, 4)], a, rand_tag());
        end
      end
      #1;
      step();
    end
    repeat (CVT_LATENCY + 4) begin
      @(negedge clk);
      rst_n = 1'b1;
      drive_idle();
      #1;
      step();
    end
    $display("CVT random: %0d results checked, %0d operations removed by kills, %0d resets",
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
    cov_corner.report();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
