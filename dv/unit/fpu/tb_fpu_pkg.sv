// Shared part of the FPU unit benches: the DPI-C reference (tb_fpu_ref.c, the host's IEEE
// arithmetic with the RISC-V F and D rules), operand generators (uniform bit patterns and
// classes biased to the exponent edges, ties and cancellation), operand classes and the
// counted coverage bins (operation x format x rounding mode x flag, and operation x format
// x operand position x operand class), printed with their holes.
package tb_fpu_pkg;
  import wh_fpu_pkg::*;

  import "DPI-C" function longint unsigned fpref_fma(
    input int op,
    input int fmt,
    input int rm,
    input longint unsigned a,
    input longint unsigned b,
    input longint unsigned c,
    output int flags
  );
  import "DPI-C" function longint unsigned fpref_divsqrt(
    input int op,
    input int fmt,
    input int rm,
    input longint unsigned a,
    input longint unsigned b,
    output int flags
  );
  import "DPI-C" function longint unsigned fpref_misc(
    input int op,
    input int fmt,
    input longint unsigned a,
    input longint unsigned b,
    output int flags
  );
  import "DPI-C" function longint unsigned fpref_cvt(
    input int op,
    input int fmt,
    input int ifmt,
    input int rm,
    input longint unsigned a,
    output int flags
  );
  import "DPI-C" function int fpref_selftest();

  localparam fp_rm_e RMS[5] = '{RM_RNE, RM_RTZ, RM_RDN, RM_RUP, RM_RMM};
  localparam string RM_NAMES[5] = '{"RNE", "RTZ", "RDN", "RUP", "RMM"};
  localparam string FLAG_NAMES[6] = '{"NX", "UF", "OF", "DZ", "NV", "none"};

  // ---------------------------------------------------------------------------------------
  // Operand classes
  // ---------------------------------------------------------------------------------------
  typedef enum int {
    CL_ZERO,
    CL_SUB,
    CL_NORM,
    CL_INF,
    CL_QNAN,
    CL_SNAN,
    CL_NOBOX
  } op_class_e;
  localparam int unsigned NUM_CLASSES = 7;
  localparam string CLASS_NAMES[NUM_CLASSES] = '{
      "zero",
      "subnormal",
      "normal",
      "inf",
      "qNaN",
      "sNaN",
      "not-boxed"
  };

  function automatic op_class_e fp_class(fp_fmt_e fmt, fp_reg_t r);
    logic [10:0] e;
    logic [51:0] m;
    logic q;
    if (fmt == FMT_S) begin
      if (r[63:32] != NAN_BOX) return CL_NOBOX;
      e = {3'b000, r[30:23]};
      m = {r[22:0], 29'd0};
      if (e == 11'hFF) e = '1;
    end else begin
      e = r[62:52];
      m = r[51:0];
    end
    q = m[51];
    if (e == '1) return (m == '0) ? CL_INF : (q ? CL_QNAN : CL_SNAN);
    if (e == '0) return (m == '0) ? CL_ZERO : CL_SUB;
    return CL_NORM;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Operand generators
  // ---------------------------------------------------------------------------------------
  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // A significand fraction: random, or with only its top bits random (short significands
  // make exact and halfway sums and products frequent), or all ones / all zeros.
  function automatic logic [51:0] rand_frac(int unsigned bits);
    logic [51:0] f;
    int unsigned keep;
    f = 52'(rand64());
    case ($urandom_range(
        0, 5
    ))
      0, 1: ;
      2: begin
        keep = $urandom_range(1, 10);
        f = f & ~((52'd1 << (52 - keep)) - 52'd1);
      end
      3: f = '1;
      4: f = '0;
      default: f = f | 52'd1;
    endcase
    return f >> (52 - bits);
  endfunction

  // Value of format fmt from sign, biased exponent and fraction; NaN-boxed for binary32.
  function automatic fp_reg_t pack_fp(fp_fmt_e fmt, logic s, int unsigned e, logic [51:0] f);
    if (fmt == FMT_S) return {NAN_BOX, s, 8'(e), 23'(f)};
    return {s, 11'(e), f};
  endfunction

  // Special values of each format.
  function automatic fp_reg_t special_fp(fp_fmt_e fmt, int unsigned k);
    logic s;
    int unsigned emax;
    int unsigned fb;
    s = 1'($urandom_range(0, 1));
    emax = (fmt == FMT_S) ? 255 : 2047;
    fb = (fmt == FMT_S) ? 23 : 52;
    case (k)
      0: return pack_fp(fmt, s, 0, '0);  // zero
      1: return pack_fp(fmt, s, emax, '0);  // infinity
      2: return pack_fp(fmt, s, emax, (52'd1 << (fb - 1)) | rand_frac(fb - 1));  // qNaN
      3: return pack_fp(fmt, s, emax, 52'(rand_frac(fb - 1)) | 52'd1);  // sNaN
      4: return pack_fp(fmt, s, 1, '0);  // min normal
      5: return pack_fp(fmt, s, emax - 1, '1 >> (52 - fb));  // max finite
      6: return pack_fp(fmt, s, 0, 52'd1);  // min subnormal
      7: return pack_fp(fmt, s, 0, '1 >> (52 - fb));  // max subnormal
      8: return pack_fp(fmt, s, emax / 2, '0);  // 1.0
      default: return pack_fp(fmt, s, 0, rand_frac(fb));  // subnormal
    endcase
  endfunction

  // One random operand of format fmt: uniform bit patterns, specials, exponents near the
  // edges of the range and near 1.0, and binary32 values that are not NaN-boxed.
  function automatic fp_reg_t rand_fp(fp_fmt_e fmt);
    int unsigned emax;
    int unsigned fb;
    int unsigned bias;
    logic s;
    emax = (fmt == FMT_S) ? 255 : 2047;
    fb = (fmt == FMT_S) ? 23 : 52;
    bias = emax / 2;
    s = 1'($urandom_range(0, 1));
    case ($urandom_range(
        0, 19
    ))
      0, 1, 2: begin
        if (fmt == FMT_S) return {NAN_BOX, $urandom()};
        return rand64();
      end
      3, 4, 5: return special_fp(fmt, $urandom_range(0, 9));
      6, 7: return pack_fp(fmt, s, $urandom_range(0, fb + 2), rand_frac(fb));  // tiny
      8, 9: return pack_fp(fmt, s, $urandom_range(emax - fb - 3, emax - 1), rand_frac(fb));
      10: begin
        if (fmt == FMT_S) begin
          logic [31:0] hi;
          hi = ($urandom_range(0, 2) == 0) ? 32'h0 :
              (($urandom_range(0, 1) == 0) ? 32'hFFFF_FFFE : $urandom());
          if (hi == NAN_BOX) hi = 32'h0;
          return {hi, 32'(pack_fp(fmt, s, $urandom_range(bias - 8, bias + 8), rand_frac(fb)))};
        end
        return pack_fp(fmt, s, $urandom_range(bias - 8, bias + 8), rand_frac(fb));
      end
      default: return pack_fp(fmt, s, $urandom_range(bias - fb - 4, bias + fb + 4), rand_frac(fb));
    endcase
  endfunction

  // An operand near x (same format): its exponent moved by a little and its low fraction
  // bits changed, for cancellation in sums and halfway cases.
  function automatic fp_reg_t near_fp(fp_fmt_e fmt, fp_reg_t x);
    fp_reg_t r;
    int unsigned low;
    r = x;
    low = $urandom_range(0, (fmt == FMT_S) ? 12 : 30);
    if (fmt == FMT_S) begin
      if (x[30:23] == 8'hFF) return rand_fp(fmt);
      r[22:0] = x[22:0] ^ (23'($urandom()) & ((23'd1 << low) - 23'd1));
      if ($urandom_range(0, 3) == 0) r[30:23] = x[30:23] + 8'($urandom_range(0, 2)) - 8'd1;
      if ($urandom_range(0, 1) == 0) r[31] = ~x[31];
    end else begin
      if (x[62:52] == 11'h7FF) return rand_fp(fmt);
      r[51:0] = x[51:0] ^ (52'(rand64()) & ((52'd1 << low) - 52'd1));
      if ($urandom_range(0, 3) == 0) r[62:52] = x[62:52] + 11'($urandom_range(0, 2)) - 11'd1;
      if ($urandom_range(0, 1) == 0) r[63] = ~x[63];
    end
    return r;
  endfunction

  // Integer operand of a conversion or move from the integer register file.
  function automatic logic [63:0] rand_int();
    case ($urandom_range(
        0, 11
    ))
      0: return 64'd0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7FFF_FFFF_FFFF_FFFF;
      4: return 64'h0000_0000_8000_0000;
      5: return 64'h0000_0000_7FFF_FFFF;
      6: return 64'h0000_0000_FFFF_FFFF;
      7: return 64'($urandom_range(0, 1 << 26)) << $urandom_range(0, 40);
      8: return -(64'($urandom_range(0, 1 << 26)) << $urandom_range(0, 40));
      9: return rand64() >> $urandom_range(0, 63);
      default: return rand64();
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Counted coverage bins
  // ---------------------------------------------------------------------------------------
  // Bins are declared before the run (only combinations the specification can produce),
  // counted during it, and printed with the list of the declared bins never hit.
  class fpu_cov;
    string name;
    int unsigned hits[string];
    string order[$];

    function new(string n);
      name = n;
    endfunction

    function void declare(string bin);
      if (!hits.exists(bin)) begin
        hits[bin] = 0;
        order.push_back(bin);
      end
    endfunction

    function void hit(string bin);
      if (!hits.exists(bin)) begin
        $display("COVERAGE %s: undeclared bin %s hit", name, bin);
        hits[bin] = 0;
        order.push_back(bin);
      end
      hits[bin]++;
    endfunction

    // Flags of one result: a bin per raised flag, or "none".
    function void hit_flags(string prefix, fp_flags_t f);
      logic [4:0] v;
      v = f;
      if (v == '0) hit({prefix, ".none"});
      for (int i = 0; i < 5; i++) if (v[i]) hit({prefix, ".", FLAG_NAMES[i]});
    endfunction

    function void report();
      int unsigned holes;
      int unsigned total;
      string line;
      holes = 0;
      total = order.size();
      foreach (order[i]) if (hits[order[i]] == 0) holes++;
      $display("COVERAGE %s: %0d bins, %0d hit, %0d holes", name, total, total - holes, holes);
      line = "";
      foreach (order[i]) begin
        line = {line, $sformatf(" %s=%0d", order[i], hits[order[i]])};
        if (line.len() > 90) begin
          $display("  %s", line);
          line = "";
        end
      end
      if (line.len() != 0) $display("  %s", line);
      if (holes != 0) begin
        line = "";
        foreach (order[i]) begin
          if (hits[order[i]] == 0) line = {line, " ", order[i]};
          if (line.len() > 90) begin
            $display("  hole:%s", line);
            line = "";
          end
        end
        if (line.len() != 0) $display("  hole:%s", line);
      end
    endfunction
  endclass

  function automatic string fmt_name(fp_fmt_e fmt);
    return (fmt == FMT_S) ? "S" : "D";
  endfunction

  function automatic string rm_name(fp_rm_e rm);
    case (rm)
      RM_RNE: return "RNE";
      RM_RTZ: return "RTZ";
      RM_RDN: return "RDN";
      RM_RUP: return "RUP";
      RM_RMM: return "RMM";
      default: return "DYN";
    endcase
  endfunction

  function automatic string flags_str(fp_flags_t f);
    return $sformatf(
        "%s%s%s%s%s",
        f.nv ? "NV " : "",
        f.dz ? "DZ " : "",
        f.of ? "OF " : "",
        f.uf ? "UF " : "",
        f.nx ? "NX" : ""
    );
  endfunction

endpackage
