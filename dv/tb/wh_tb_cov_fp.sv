// wh_tb_cov_fp: covergroups over the F and D instructions of the retired stream, sampled
// from the commit trace (wh_tb_coverage calls sample() for every retired record).
// - cg_fp_pair: candidate FP pairs as the specification defines them (decode chapter,
//   "Pairing rule"; F and D chapter, "FP pairs"): a tail of the FMA class (FADD, FSUB,
//   FMUL, the four fused multiply-add forms) that is a consumer of a head of the FMA class
//   within the 8-instruction scope (the head is the nearest older writer of one of the
//   tail's operands; the tail's other operands may have nearer writers), the head not yet
//   paired and not itself a tail; of several such heads the oldest (heads are decided in
//   stream order and each takes its nearest candidate). The refusal rules (1 to 7) are not
//   applied: a candidate may be refused by the core. By head class, tail class (add/sub,
//   mul, fused multiply-add), distance (1..7) and the formats of head and tail.
// - cg_fp_flag: each of the five flags seen set by a retired read of fflags or fcsr (the
//   flags accrued by the instructions before it; the trace carries no flags).
// Whether the core formed, split or killed a pair is not visible here (wh_tb_events
// counts the pairs formed from the core's event record, wh_tb_probe_rob the formed pairs
// by class, wh_tb_cov_fp_probe the splits and tail kills in the issue queue). The class
// keeps its own counts and exports them as named cover points (wh_tb_cover_pkg):
// cg_fp_pair_head_<class>, cg_fp_pair_tail_<class>, cg_fp_pair_<head>_<tail>,
// cg_fp_pair_mixed_fmt and cg_fp_flag_<nv|dz|of|uf|nx>.
class wh_tb_cov_fp;
  localparam int SCOPE = 8;
  localparam int NUM_CLASSES = 3;  // 0 add/sub, 1 mul, 2 fused multiply-add
  localparam int NONE = -1;
  localparam string CLASS_NAME[NUM_CLASSES] = '{"add", "mul", "fma"};
  localparam string FLAG_NAME[5] = '{"nx", "uf", "of", "dz", "nv"};

  // Sampled values
  bit [1:0] head_class;
  bit [1:0] tail_class;
  bit [2:0] distance;
  bit       mixed_fmt;
  bit [2:0] flag;

  // Own counts
  longint unsigned pair_hits[NUM_CLASSES][NUM_CLASSES];
  longint unsigned dist_hits[SCOPE];
  longint unsigned mixed_hits;
  longint unsigned flag_hits[5];
  longint unsigned fma_insns;

  // Window of the last SCOPE-1 retired instructions: FP destination (or -1), FMA class
  // (or -1), format, and whether it is no longer a head (already paired as a head or a
  // tail)
  protected int win_frd[$];
  protected int win_class[$];
  protected bit win_fmt[$];
  protected bit win_claimed[$];

  covergroup cg_fp_pair;
    cp_head: coverpoint head_class {bins add = {0}; bins mul = {1}; bins fma = {2};}
    cp_tail: coverpoint tail_class {bins add = {0}; bins mul = {1}; bins fma = {2};}
    cp_distance: coverpoint distance {bins d[] = {[1 : 7]};}
    cp_mixed: coverpoint mixed_fmt;
    x_head_tail: cross cp_head, cp_tail;
  endgroup

  covergroup cg_fp_flag;
    cp_flag: coverpoint flag {
      bins nx = {0}; bins uf = {1}; bins of = {2}; bins dz = {3}; bins nv = {4};
    }
  endgroup

  function new();
    cg_fp_pair = new();
    cg_fp_flag = new();
    foreach (pair_hits[h, t]) pair_hits[h][t] = 0;
    foreach (dist_hits[d]) dist_hits[d] = 0;
    foreach (flag_hits[f]) flag_hits[f] = 0;
    mixed_hits = 0;
    fma_insns = 0;
    clear();
  endfunction

  // The stream restarts (reset, trap): no pair spans it.
  function void clear();
    win_frd.delete();
    win_class.delete();
    win_fmt.delete();
    win_claimed.delete();
  endfunction

  // FMA class of a 32-bit instruction (0 add/sub, 1 mul, 2 fused multiply-add), or NONE.
  static function int fma_class(bit [31:0] i);
    if (i[1:0] != 2'b11) return NONE;
    if (i[6:0] inside {7'h43, 7'h47, 7'h4B, 7'h4F} && i[26] == 1'b0) return 2;
    if (i[6:0] != 7'h53 || i[26] != 1'b0) return NONE;
    case (i[31:27])
      5'h00, 5'h01: return 0;
      5'h02: return 1;
      default: return NONE;
    endcase
  endfunction

  // FP register written by an instruction (a 32-bit word or an RVC parcel), or NONE.
  static function int fp_dest(bit [31:0] i);
    if (i[1:0] != 2'b11) begin
      // c.fld (quadrant 0, funct3 1) and c.fldsp (quadrant 2, funct3 1)
      if (i[1:0] == 2'b00 && i[15:13] == 3'b001) return 8 + int'(i[4:2]);
      if (i[1:0] == 2'b10 && i[15:13] == 3'b001) return int'(i[11:7]);
      return NONE;
    end
    case (i[6:0])
      7'h07, 7'h43, 7'h47, 7'h4B, 7'h4F: return int'(i[11:7]);
      7'h53: begin
        // Integer destinations: compares, FCLASS and FMV.X, FCVT to an integer
        if (i[31:27] inside {5'h14, 5'h1C, 5'h18}) return NONE;
        return int'(i[11:7]);
      end
      default: return NONE;
    endcase
  endfunction

  // Whether FMA-class instruction i reads FP register r.
  static function bit reads_fp(bit [31:0] i, int r);
    if (int'(i[19:15]) == r || int'(i[24:20]) == r) return 1'b1;
    return i[6:0] != 7'h53 && int'(i[31:27]) == r;
  endfunction

  // Operand n (0 rs1, 1 rs2, 2 rs3) of FMA-class instruction i, or NONE (rs3 of a
  // two-operand form).
  static function int fma_operand(bit [31:0] i, int n);
    case (n)
      0: return int'(i[19:15]);
      1: return int'(i[24:20]);
      default: return (i[6:0] != 7'h53) ? int'(i[31:27]) : NONE;
    endcase
  endfunction

  // r: a retired instruction of the core's trace.
  function void sample (wh_commit_rec r);
    int cls;
    int frd;
    int h;
    bit [11:0] csr;
    // A read of fflags (0x001) or fcsr (0x003): the flags seen set
    csr = r.insn[31:20];
    if (r.insn[6:0] == 7'h73 && r.insn[13:12] != 2'd0 && r.rd_valid &&
        (csr == 12'h001 || csr == 12'h003)) begin
      for (int f = 0; f < 5; f++) begin
        if (r.rd_data[f]) begin
          flag = 3'(f);
          flag_hits[f]++;
          cg_fp_flag.sample();
        end
      end
    end
    cls = fma_class(r.insn);
    frd = fp_dest(r.insn);
    h = NONE;
    if (cls != NONE) begin
      fma_insns++;
      // Each operand's nearest older writer in the scope; the oldest of them that is an
      // unpaired FMA-class head is the head
      for (int n = 0; n < 3; n++) begin
        int reg_n;
        reg_n = fma_operand(r.insn, n);
        if (reg_n == NONE) continue;
        for (int j = win_frd.size() - 1; j >= 0; j--) begin
          if (win_frd[j] != reg_n) continue;
          if (win_class[j] != NONE && !win_claimed[j] && (h == NONE || j < h)) h = j;
          break;
        end
      end
      if (h != NONE) begin
        win_claimed[h] = 1'b1;
        head_class = 2'(win_class[h]);
        tail_class = 2'(cls);
        distance = 3'(win_frd.size() - h);
        mixed_fmt = win_fmt[h] != r.insn[25];
        pair_hits[head_class][tail_class]++;
        dist_hits[distance]++;
        if (mixed_fmt) mixed_hits++;
        cg_fp_pair.sample();
      end
    end
    win_frd.push_back(frd);
    win_class.push_back(cls);
    win_fmt.push_back(r.insn[25]);
    // A tail is never a head
    win_claimed.push_back(h != NONE);
    if (win_frd.size() > SCOPE - 1) begin
      void'(win_frd.pop_front());
      void'(win_class.pop_front());
      void'(win_fmt.pop_front());
      void'(win_claimed.pop_front());
    end
  endfunction

  function void report();
    string s;
    s = "";
    for (int h = 0; h < NUM_CLASSES; h++) begin
      for (int t = 0; t < NUM_CLASSES; t++) begin
        s = {s, $sformatf(" %s/%s:%0d", CLASS_NAME[h], CLASS_NAME[t], pair_hits[h][t])};
      end
    end
    $display("tb: coverage: candidate FP pairs (head/tail) of %0d FMA-class instructions:%s",
             fma_insns, s);
    s = "";
    for (int d = 1; d < SCOPE; d++) s = {s, $sformatf(" %0d:%0d", d, dist_hits[d])};
    $display("tb: coverage:   by distance:%s; head and tail of different formats: %0d", s,
             mixed_hits);
    s = "";
    for (int f = 4; f >= 0; f--) s = {s, $sformatf(" %s:%0d", FLAG_NAME[f], flag_hits[f])};
    $display("tb: coverage: FP flags seen set by fflags and fcsr reads:%s", s);
    export_points();
  endfunction

  function void export_points();
    longint unsigned n;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      n = 0;
      for (int t = 0; t < NUM_CLASSES; t++) n += pair_hits[c][t];
      wh_tb_cover_pkg::hit($sformatf("cg_fp_pair_head_%s", CLASS_NAME[c]), n);
      n = 0;
      for (int h = 0; h < NUM_CLASSES; h++) n += pair_hits[h][c];
      wh_tb_cover_pkg::hit($sformatf("cg_fp_pair_tail_%s", CLASS_NAME[c]), n);
      for (int t = 0; t < NUM_CLASSES; t++) begin
        wh_tb_cover_pkg::hit($sformatf("cg_fp_pair_%s_%s", CLASS_NAME[c], CLASS_NAME[t]),
                             pair_hits[c][t]);
      end
    end
    wh_tb_cover_pkg::hit("cg_fp_pair_mixed_fmt", mixed_hits);
    for (int f = 0; f < 5; f++) begin
      wh_tb_cover_pkg::hit($sformatf("cg_fp_flag_%s", FLAG_NAME[f]), flag_hits[f]);
    end
  endfunction
endclass
