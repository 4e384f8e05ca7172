// wh_tb_rand_stream: constrained-random RV64IMC instruction stream, the base of the
// generator classes (wh_tb_rand_flow adds loops, calls and indirect jumps,
// wh_tb_rand_memory dependence and memory patterns, wh_tb_rand_priv privilege and
// translation). randomize() picks the instruction mix (weights, dependence bias, branch
// reach); post_randomize() fills the stream with $urandom, slot by slot, in nested
// regions (wh_tb_rand_region) of a code buffer with labels (wh_tb_rand_code).
// write_image() lays the program and its data out in the memory agent's memory:
//   0x8000_0000  j prologue
//   0x8000_0040  machine trap handler (mtvec): an exception resumes after the faulting
//                instruction (mepc + 2 or 4 from its first parcel), an instruction
//                access or page fault at the return address in x1 (the faulting
//                target was reached by a jalr x1); an interrupt is acknowledged at the
//                interrupt-acknowledge device and in mip (and mwhbuserr is read into
//                x31 and cleared for the bus-error interrupt); mret. Uses x30 and x31
//                only.
//   0x8000_0100  supervisor trap handler (stvec), the same with the S-mode registers and
//                sret; uses x21 and x22 only (an M-mode interrupt may arrive inside it).
//   0x8000_0200  prologue, the functions of the derived generators (jumped over), then
//                the stream, an epilogue that loads every doubleword of the data region
//                (store data checked through the trace), fence.i (the D-cache is
//                cleaned, so the memory can be compared with the model's at the end)
//                and the test finisher's pass store; then the constant pool of the
//                derived generators.
// Data: 8 KiB at 0x8010_0000 (x8 = +0x800, x2 = +0x1800 as bases), the call stack
// (4 KiB at 0x8010_3000, x3), an error area of 4 KiB at 0x8020_0000 (x27 = +0x800;
// loads only, since a committed store's refill error is imprecise), a conflict area of
// 16 pages at 0x8030_0000 (x23), page tables at 0x8040_0000, the scratch I/O
// registers at 0x2000_0000 (x26 = +0x800).
// F and D (+rand_fp=1, read by the constructor): the prologue sets mstatus.FS to Initial,
// loads f0..f31 from the data region (FLD for even, FLW for odd registers, so that both
// NaN-boxed and unboxed binary32 operands occur) and clears fcsr; the stream then holds
// FP arithmetic in both formats with static rounding modes and DYN (frm stays 0..4),
// fused multiply-adds, sign injection, min/max, compares, FCLASS, moves, conversions,
// FP loads and stores (RVC forms too), fflags/frm/fcsr accesses, and dependent FP chains
// (FP pair candidates) by the same dependence bias as the integer stream; with traps,
// also reserved rounding modes (illegal instructions).
// Cost: the generator keeps an estimate of the main region's dynamic cost (dyn_est, in
// instructions, with a trap and its handler counted as COST_TRAP, an uncached access as
// COST_IO and a fence.i as COST_FENCE_I) and generates a loop or a call only where it
// fits the bound dyn_max with the rest of the region (+rand_cost_per_slot per slot,
// default DYN_PER_SLOT, unless set), so that the streams of all seeds cost about the
// same. The classes that cost many cycles for one check (uncached accesses, fences,
// traps, CSR accesses, divides) are drawn at a fixed fraction of the others' weight.
// No instruction traps unless traps (ecall, ebreak, illegal encodings, misaligned
// loads) or error loads are enabled. Reserved registers: x2, x3, x4, x8, x23 to x29
// (bases, loop and recursion counters, acknowledge address), x21, x22, x30, x31
// (trap handlers).
class wh_tb_rand_stream;
  localparam bit [63:0] CODE_BASE = 64'h8000_0000;
  localparam bit [63:0] HANDLER = CODE_BASE + 64'h40;
  localparam bit [63:0] S_HANDLER = CODE_BASE + 64'h100;
  localparam bit [63:0] PROLOGUE = CODE_BASE + 64'h200;
  localparam bit [63:0] CODE_LIMIT = 64'h8010_0000;
  localparam bit [63:0] DATA_BASE = 64'h8010_0000;
  localparam bit [63:0] DATA_SIZE = 64'h2000;
  localparam bit [63:0] STACK_BASE = 64'h8010_3000;
  localparam bit [63:0] STACK_SIZE = 64'h1000;
  localparam bit [63:0] ERR_BASE = 64'h8020_0000;
  localparam bit [63:0] ERR_SIZE = 64'h1000;
  localparam bit [63:0] CONFLICT_BASE = 64'h8030_0000;
  localparam int unsigned CONFLICT_PAGES = 16;
  localparam bit [63:0] PT_BASE = 64'h8040_0000;
  localparam bit [63:0] IO_BASE = wh_tb_io::SCRATCH;
  localparam bit [63:0] IO_SIZE = wh_tb_io::SCRATCH_SIZE;
  localparam bit [63:0] IO_ERR_OFFSET = 64'hE00;  // last 512 bytes: errors in stress mode
  localparam bit [4:0] X_RA = 5'd1;
  localparam bit [4:0] X_SP = 5'd2;
  localparam bit [4:0] X_STACK = 5'd3;
  localparam bit [4:0] X_LOOP0 = 5'd4;
  localparam bit [4:0] X_BASE = 5'd8;
  localparam bit [4:0] X_ST0 = 5'd21;  // supervisor handler
  localparam bit [4:0] X_ST1 = 5'd22;
  localparam bit [4:0] X_CONFLICT = 5'd23;
  localparam bit [4:0] X_LOOP1 = 5'd24;
  localparam bit [4:0] X_DEPTH = 5'd25;
  localparam bit [4:0] X_IO = 5'd26;
  localparam bit [4:0] X_ERR = 5'd27;
  localparam bit [4:0] X_ALIAS = 5'd28;
  localparam bit [4:0] X_ACK = 5'd29;
  localparam bit [4:0] X_T0 = 5'd30;
  localparam bit [4:0] X_T1 = 5'd31;
  // Basic instruction classes of gen_basic()
  localparam int NUM_BASIC = 18;
  // Cost estimate: units per instruction kind, bound per slot of the main region, slots
  // reserved per remaining slot of an open region, and the weight factor of the classes
  // that cost few cycles (the others are drawn at 1/CHEAP_SCALE of their weight, uncached
  // accesses and fences at a further half)
  localparam longint COST_TRAP = 20;
  localparam longint COST_IO = 50;
  localparam longint COST_FENCE_I = 300;
  localparam int DYN_PER_SLOT = 8;  // default of +rand_cost_per_slot
  localparam longint SLOT_COST = 2;
  localparam int CHEAP_SCALE = 2;

  // Switches, set before randomize()
  int unsigned      n_insns;     // slots of the main region
  bit               io_access;
  bit               err_loads;
  bit               traps;
  bit               irq;
  bit [1:0]         priv;        // privilege of the stream (3 M, 1 S, 0 U)
  bit               buserr_irq;  // enable the bus-error interrupt (mie bit 16)
  bit               fp;          // F and D instructions (+rand_fp=1)
  bit               lean;        // costly classes at a fraction of their weight
  longint           dyn_max;     // bound of dyn_est (0: cost_per_slot * n_insns)
  int unsigned      cost_per_slot;  // +rand_cost_per_slot, default DYN_PER_SLOT
  longint           dyn_est;     // estimated dynamic cost of the main region

  rand int unsigned w_alu;
  rand int unsigned w_alu_imm;
  rand int unsigned w_upper;
  rand int unsigned w_mul;
  rand int unsigned w_div;
  rand int unsigned w_load;
  rand int unsigned w_store;
  rand int unsigned w_branch;
  rand int unsigned w_jal;
  rand int unsigned w_jalr;
  rand int unsigned w_rvc;
  rand int unsigned w_csr;
  rand int unsigned w_fence;
  rand int unsigned w_io;
  rand int unsigned w_err;
  rand int unsigned w_trap;
  rand int unsigned w_agen;     // address generation: addi t, base, imm; load or store via t
  rand int unsigned w_fp;       // F and D instructions (gen_fp)
  rand int unsigned chain_pct;  // chance that the first source is the last destination
  rand int unsigned skip_max;   // forward branch reach in slots

  constraint c_weights {
    w_alu inside {[10 : 30]};
    w_alu_imm inside {[10 : 30]};
    w_upper inside {[1 : 5]};
    w_mul inside {[1 : 6]};
    w_div inside {[1 : 4]};
    w_load inside {[5 : 15]};
    w_store inside {[5 : 15]};
    w_branch inside {[4 : 12]};
    w_jal inside {[1 : 4]};
    w_jalr inside {[1 : 3]};
    w_rvc inside {[10 : 30]};
    w_csr inside {[1 : 3]};
    w_fence inside {[0 : 2]};
    if (io_access) {w_io inside {[1 : 4]};} else {w_io == 0;}
    if (err_loads) {w_err inside {[1 : 4]};} else {w_err == 0;}
    if (traps) {w_trap inside {[1 : 3]};} else {w_trap == 0;}
    w_agen inside {[2 : 8]};
    if (fp) {w_fp inside {[20 : 60]};} else {w_fp == 0;}
    chain_pct inside {[20 : 70]};
    skip_max inside {[1 : 12]};
  }

  wh_tb_rand_code   code;
  bit [63:0]        code_end;
  bit [63:0]        err_lines[$];    // error lines of the error area (set by the test)
  string            gen_error;       // a generator error (the test fails on it)
  protected wh_tb_rand_region regions[$];
  protected int     stream_label;    // start of the stream (after the prologue)
  protected bit [4:0] last_rd;
  protected bit       last_frd_valid;  // last item wrote FP register last_frd
  protected bit [4:0] last_frd;
  bit [4:0]         free_regs[$];
  protected int unsigned w_basic[NUM_BASIC];
  protected int unsigned w_basic_total;
  protected longint dyn_mult;        // runs of the code being generated (loop trip counts)
  protected int     dyn_items;       // items of code counted in dyn_est so far
  protected bit     dyn_off;         // no bound (function bodies, counted at their calls)

  function new();
    int v;
    n_insns = 4000;
    fp = $value$plusargs("rand_fp=%d", v) && v != 0;
    cost_per_slot = DYN_PER_SLOT;
    if ($value$plusargs("rand_cost_per_slot=%d", v) && v > 0) cost_per_slot = v;
    io_access = 1'b0;
    err_loads = 1'b0;
    traps = 1'b0;
    irq = 1'b0;
    priv = 2'd3;
    buserr_irq = 1'b0;
    lean = 1'b1;
    dyn_max = 0;
    code = new();
    gen_error = "";
    free_regs = '{5'd1, 5'd5, 5'd6, 5'd7, 5'd9, 5'd10, 5'd11, 5'd12, 5'd13, 5'd14, 5'd15,
                  5'd16, 5'd17, 5'd18, 5'd19, 5'd20};
  endfunction

  // ---------------------------------------------------------------------------
  // Random helpers
  // ---------------------------------------------------------------------------
  protected function int unsigned urange(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  protected function bit chance(int unsigned pct);
    return urange(0, 99) < pct;
  endfunction

  protected function bit [4:0] any_free();
    return free_regs[urange(0, free_regs.size()-1)];
  endfunction

  protected function bit [4:0] rd_any();
    if (chance(4)) return 5'd0;
    return any_free();
  endfunction

  protected function bit [4:0] rs_any();
    if (last_rd != 5'd0 && chance(chain_pct)) return last_rd;
    if (chance(3)) return 5'd0;
    return any_free();
  endfunction

  // A free register other than the given ones.
  protected function bit [4:0] free_except(bit [4:0] a, bit [4:0] b = 5'd0, bit [4:0] c = 5'd0);
    bit [4:0] r;
    do r = any_free(); while (r == a || r == b || r == c);
    return r;
  endfunction

  // x9..x15 (x8 is a reserved base): RVC register fields.
  protected function bit [4:0] rc_any();
    if (last_rd inside {[5'd9 : 5'd15]} && chance(chain_pct)) return last_rd;
    return 5'(urange(9, 15));
  endfunction

  protected function void emit(bit [31:0] bits, int len = 4);
    void'(code.emit(bits, len));
  endfunction

  // Offset aligned to size within [-2048, 2047] (12-bit immediate of a base register).
  protected function bit [11:0] mem_off(int unsigned size, int unsigned lo, int unsigned hi);
    int unsigned o;
    o = urange(lo, hi);
    return 12'(o & ~(size - 1)) - 12'd2048;
  endfunction

  // ---------------------------------------------------------------------------
  // Cost estimate
  // ---------------------------------------------------------------------------
  // Adds the items emitted since the last call, each run dyn_mult times.
  protected function void account();
    dyn_est += dyn_mult * (longint'(code.size()) - longint'(dyn_items));
    dyn_items = code.size();
  endfunction

  // Adds the cost of n more instructions run in the current code (a callee, a handler).
  protected function void add_cost(longint n);
    dyn_est += dyn_mult * n;
  endfunction

  // What the bound leaves for a nested segment in the current slot: the bound is spent
  // in step with the main region's slots (an eighth of it at once at most), after
  // SLOT_COST for each remaining slot of the open nested regions (loop bodies).
  protected function longint room();
    longint left;
    longint slack;
    wh_tb_rand_region m;
    account();
    m = regions[0];
    slack = dyn_max / 8;
    left = (dyn_max - slack) * (longint'(m.slot) + 1) / longint'(m.n) + slack - dyn_est;
    for (int i = 1; i < regions.size(); i++) begin
      left -= regions[i].mult * SLOT_COST *
          (longint'(regions[i].n) - longint'(regions[i].slot) - 1);
    end
    return left;
  endfunction

  // True when a nested segment that costs c runs of the current code fits the bound.
  protected function bit fits(longint c);
    return dyn_off || dyn_mult * c <= room();
  endfunction

  // ---------------------------------------------------------------------------
  // Regions and forward targets
  // ---------------------------------------------------------------------------
  protected function wh_tb_rand_region cur_region();
    return regions[regions.size()-1];
  endfunction

  // A label at the start of a slot 1..skip_max+1 ahead in the current region (at most its
  // end). A conditional branch's label is short: no nested segment is generated before it.
  protected function int fwd_label(bit short_reach);
    wh_tb_rand_region r;
    int               t;
    int               l;
    r = cur_region();
    t = r.slot + 1 + int'(urange(0, skip_max));
    if (t > r.n) t = r.n;
    l = code.new_label();
    r.add(t, l);
    if (short_reach && t > r.short_until) r.short_until = t;
    return l;
  endfunction

  // True when a nested segment may be generated in the current slot.
  protected function bit segment_allowed();
    wh_tb_rand_region r;
    r = cur_region();
    return r.slot >= r.short_until;
  endfunction

  protected function void bind_pending(wh_tb_rand_region r, int at);
    if (!r.pending.exists(at)) return;
    foreach (r.pending[at][i]) code.place(r.pending[at][i]);
    r.pending.delete(at);
  endfunction

  // Generates a region of n slots; nested segments take one slot each.
  protected function void gen_region(int n);
    wh_tb_rand_region r;
    r = new(n, dyn_mult);
    regions.push_back(r);
    while (r.slot < n) begin
      bind_pending(r, r.slot);
      gen_slot();
      r.slot++;
    end
    bind_pending(r, n);
    void'(regions.pop_back());
  endfunction

  // One slot; derived generators add their segments.
  protected virtual function void gen_slot();
    gen_basic();
  endfunction

  // ---------------------------------------------------------------------------
  // Stream generation
  // ---------------------------------------------------------------------------
  // Chooses the weights of the derived generators (after randomize()).
  protected virtual function void pick_weights();
  endfunction

  function void post_randomize();
    code.clear();
    regions.delete();
    last_rd = 5'd0;
    last_frd_valid = 1'b0;
    gen_error = "";
    w_basic = '{w_alu, w_alu_imm, w_upper, w_mul, w_div, w_load, w_store, w_branch, w_jal,
                w_jalr, w_rvc, w_csr, w_fence, w_io, w_err, w_trap, w_agen, w_fp};
    // 4 div, 11 csr, 12 fence, 13 io, 14 err, 15 trap: the classes that cost many cycles
    foreach (w_basic[i]) begin
      if (!lean) break;
      if (!(i inside {4, 11, 12, 13, 14, 15})) w_basic[i] *= 2 * CHEAP_SCALE;
      else if (!(i inside {12, 13})) w_basic[i] *= 2;
    end
    w_basic_total = 0;
    foreach (w_basic[i]) w_basic_total += w_basic[i];
    if (dyn_max == 0) dyn_max = longint'(cost_per_slot) * longint'(n_insns);
    dyn_mult = 1;
    dyn_off = 1'b0;
    pick_weights();
    stream_label = code.new_label();
    gen_prologue();
    gen_functions();
    dyn_items = code.size();
    dyn_est = 0;
    code.place(stream_label);
    gen_region(int'(n_insns));
    account();
    gen_epilogue();
    gen_appendix();
  endfunction

  // Code between the prologue and the stream (functions), reached only by calls; the
  // prologue's last instruction leaves it or jumps over it.
  protected virtual function void gen_functions();
  endfunction

  // Code after the epilogue (functions, constant pool).
  protected virtual function void gen_appendix();
  endfunction

  protected function void gen_basic();
    int unsigned pick;
    int          cls;
    pick = urange(0, w_basic_total - 1);
    cls  = 0;
    while (pick >= w_basic[cls]) begin
      pick -= w_basic[cls];
      cls++;
    end
    gen_one(cls);
  endfunction

  protected function void gen_one(int cls);
    bit [4:0] rd;
    bit [4:0] rs1;
    bit [4:0] rs2;
    bit [2:0] f3;
    int       a;
    rd  = rd_any();
    rs1 = rs_any();
    rs2 = any_free();
    case (cls)
      0: gen_alu(rd, rs1, rs2);
      1: gen_alu_imm(rd, rs1);
      2: emit(chance(50) ? wh_tb_rv_asm::lui(rd, 20'($urandom())) :
                  wh_tb_rv_asm::auipc(rd, 20'($urandom())));
      3: begin
        if (urange(0, 3) == 0) emit(wh_tb_rv_asm::r_type(7'h3B, 3'd0, 7'd1, rd, rs1, rs2));
        else emit(wh_tb_rv_asm::r_type(7'h33, 3'(urange(0, 3)), 7'd1, rd, rs1, rs2));
      end
      4: begin
        if (urange(0, 9) == 0) rs2 = 5'd0;  // division by zero
        if (urange(0, 2) == 0) begin
          emit(wh_tb_rv_asm::r_type(7'h3B, 3'(urange(4, 7)), 7'd1, rd, rs1, rs2));
        end else begin
          emit(wh_tb_rv_asm::r_type(7'h33, 3'(urange(4, 7)), 7'd1, rd, rs1, rs2));
        end
      end
      5: gen_load(rd);
      6: gen_store(rs2);
      7: begin
        f3 = 3'(urange(0, 5));
        if (f3 >= 3'd2) f3 += 3'd2;  // 0, 1, 4, 5, 6, 7
        void'(code.emit(wh_tb_rv_asm::b_type(f3, rs1, rs2, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH,
                        fwd_label(1'b1)));
      end
      8: begin
        void'(code.emit(wh_tb_rv_asm::jal(chance(50) ? X_RA : rd, 21'd0), 4,
                        wh_tb_rand_code::FIX_JAL, fwd_label(1'b0)));
      end
      9: begin
        rs2 = any_free();
        a = code.emit(wh_tb_rv_asm::auipc(rs2, 20'd0), 4, wh_tb_rand_code::FIX_PCREL_HI,
                      fwd_label(1'b0));
        void'(code.emit(wh_tb_rv_asm::jalr(chance(50) ? 5'd0 : rd, rs2, 12'd0), 4,
                        wh_tb_rand_code::FIX_PCREL_LO_I, code.target[a], a));
      end
      10: gen_rvc();
      11: gen_csr(rd, rs1);
      12: begin
        if (urange(0, 3) == 0 && fits(COST_FENCE_I)) begin
          emit(wh_tb_rv_asm::fence_i());
          add_cost(COST_FENCE_I);
        end else begin
          emit(wh_tb_rv_asm::fence());
        end
      end
      13: begin
        gen_io(rd, rs2);
        add_cost(COST_IO);
      end
      14: begin
        f3 = chance(50) ? 3'd3 : 3'd2;
        emit(wh_tb_rv_asm::load(f3, rd, X_ERR, mem_off(8, 0, 4095)));
      end
      15: begin
        gen_trap(rd);
        add_cost(COST_TRAP);
      end
      16: gen_agen();
      default: gen_fp(rd, rs1);
    endcase
    set_last_rd();
    if (cls != 17) last_frd_valid = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // F and D instructions
  // ---------------------------------------------------------------------------
  localparam bit [6:0] OP_FP = 7'h53;
  localparam bit [6:0] OP_LOAD_FP = 7'h07;
  localparam bit [6:0] OP_STORE_FP = 7'h27;
  localparam bit [6:0] OP_FMADD = 7'h43;  // FMSUB 0x47, FNMSUB 0x4B, FNMADD 0x4F
  localparam bit [2:0] RM_DYN = 3'd7;

  // An FP source: the last FP destination by the dependence bias, else any register.
  protected function bit [4:0] frs();
    if (last_frd_valid && chance(chain_pct)) return last_frd;
    return 5'(urange(0, 31));
  endfunction

  // A rounding mode: RNE, RTZ, RDN, RUP, RMM or DYN (frm always holds 0..4).
  protected function bit [2:0] rm_any();
    int unsigned k;
    k = urange(0, 5);
    return k == 5 ? RM_DYN : 3'(k);
  endfunction

  protected function void fp_result(bit [4:0] fd);
    last_frd = fd;
    last_frd_valid = 1'b1;
  endfunction

  // One F or D instruction; rd and rs1 are the integer destination and source picked
  // for this slot (compares, moves and conversions).
  protected function void gen_fp(bit [4:0] rd, bit [4:0] rs1);
    bit [4:0]  fd;
    bit [4:0]  fa;
    bit [4:0]  fb;
    bit [4:0]  fc;
    bit [1:0]  fmt;
    bit [2:0]  rm;
    bit [2:0]  w;
    bit [11:0] off;
    bit [7:0]  u8;
    bit [8:0]  u9;
    bit [4:0]  base;
    fd = 5'(urange(0, 31));
    fa = frs();
    fb = chance(25) ? frs() : 5'(urange(0, 31));
    fc = 5'(urange(0, 31));
    fmt = chance(50) ? 2'd1 : 2'd0;  // D or S
    rm = rm_any();
    w = fmt == 2'd1 ? 3'd3 : 3'd2;  // FLD/FSD or FLW/FSW width
    base = chance(50) ? X_BASE : X_SP;
    if (traps && chance(3)) begin
      // Reserved static rounding mode: illegal instruction
      emit(wh_tb_rv_asm::r_type(OP_FP, chance(50) ? 3'd5 : 3'd6, {5'h00, fmt}, fd, fa, fb));
      return;
    end
    case (urange(
        0, 21
    ))
      0, 1, 2: begin  // fadd, fsub
        emit(wh_tb_rv_asm::r_type(OP_FP, rm, {chance(50) ? 5'h01 : 5'h00, fmt}, fd, fa, fb));
        fp_result(fd);
      end
      3, 4: begin  // fmul
        emit(wh_tb_rv_asm::r_type(OP_FP, rm, {5'h02, fmt}, fd, fa, fb));
        fp_result(fd);
      end
      5: begin  // fdiv, fsqrt
        if (chance(50)) emit(wh_tb_rv_asm::r_type(OP_FP, rm, {5'h03, fmt}, fd, fa, fb));
        else emit(wh_tb_rv_asm::r_type(OP_FP, rm, {5'h0B, fmt}, fd, fa, 5'd0));
        fp_result(fd);
      end
      6, 7, 8: begin  // fmadd, fmsub, fnmsub, fnmadd
        emit({fc, fmt, fb, fa, rm, fd, OP_FMADD | 7'(urange(0, 3) << 2)});
        fp_result(fd);
      end
      9: begin  // fsgnj, fsgnjn, fsgnjx
        emit(wh_tb_rv_asm::r_type(OP_FP, 3'(urange(0, 2)), {5'h04, fmt}, fd, fa, fb));
        fp_result(fd);
      end
      10: begin  // fmin, fmax
        emit(wh_tb_rv_asm::r_type(OP_FP, 3'(urange(0, 1)), {5'h05, fmt}, fd, fa, fb));
        fp_result(fd);
      end
      11: begin  // fle, flt, feq
        emit(wh_tb_rv_asm::r_type(OP_FP, 3'(urange(0, 2)), {5'h14, fmt}, rd, fa, fb));
      end
      12: begin  // fmv.x.w / fmv.x.d, fclass
        emit(wh_tb_rv_asm::r_type(OP_FP, 3'(urange(0, 1)), {5'h1C, fmt}, rd, fa, 5'd0));
      end
      13: begin  // fmv.w.x / fmv.d.x
        emit(wh_tb_rv_asm::r_type(OP_FP, 3'd0, {5'h1E, fmt}, fd, rs1, 5'd0));
        fp_result(fd);
      end
      14: begin  // fcvt.{w,wu,l,lu}.{s,d}
        emit(wh_tb_rv_asm::r_type(OP_FP, rm, {5'h18, fmt}, rd, fa, 5'(urange(0, 3))));
      end
      15: begin  // fcvt.{s,d}.{w,wu,l,lu}
        emit(wh_tb_rv_asm::r_type(OP_FP, rm, {5'h1A, fmt}, fd, rs1, 5'(urange(0, 3))));
        fp_result(fd);
      end
      16: begin  // fcvt.s.d, fcvt.d.s
        if (fmt == 2'd0) emit(wh_tb_rv_asm::r_type(OP_FP, rm, 7'h20, fd, fa, 5'd1));
        else emit(wh_tb_rv_asm::r_type(OP_FP, rm, 7'h21, fd, fa, 5'd0));
        fp_result(fd);
      end
      17, 18: begin  // flw, fld
        off = mem_off(1 << w, 0, 4095);
        emit(wh_tb_rv_asm::i_type(OP_LOAD_FP, w, fd, base, off));
        fp_result(fd);
      end
      19: begin  // fsw, fsd
        off = mem_off(1 << w, 0, 4095);
        emit(wh_tb_rv_asm::s_type(OP_STORE_FP, w, base, fa, off));
      end
      20: begin  // c.fld, c.fsd (x8 base, f8..f15), c.fldsp, c.fsdsp (x2 base)
        u8 = 8'(urange(0, 31) * 8);
        u9 = 9'(urange(0, 63) * 8);
        fd[4:3] = 2'b01;
        case (urange(
            0, 3
        ))
          0: begin
            emit({16'd0, 3'b001, u8[5:3], 3'd0, u8[7:6], fd[2:0], 2'b00}, 2);
            fp_result(fd);
          end
          1: emit({16'd0, 3'b101, u8[5:3], 3'd0, u8[7:6], 3'(urange(0, 7)), 2'b00}, 2);
          2: begin
            emit({16'd0, 3'b001, u9[5], fc, u9[4:3], u9[8:6], 2'b10}, 2);
            fp_result(fc);
          end
          default: emit({16'd0, 3'b101, u9[5:3], u9[8:6], fa, 2'b10}, 2);
        endcase
      end
      default: begin  // fflags, frm, fcsr (frm stays 0..4)
        case (urange(
            0, 4
        ))
          0: emit(wh_tb_rv_asm::csr(3'd2, rd, 12'h001, 5'd0));  // frflags
          1: emit(wh_tb_rv_asm::csr(3'd5, rd, 12'h002, 5'(urange(0, 4))));  // fsrmi
          2: emit(wh_tb_rv_asm::csr(3'd5, rd, 12'h001, 5'(urange(0, 31))));  // fsflagsi
          3: emit(wh_tb_rv_asm::csr(3'd7, rd, 12'h001, 5'(urange(0, 31))));  // csrrci fflags
          default: emit(wh_tb_rv_asm::csr(3'd2, rd, 12'h003, 5'd0));  // frcsr
        endcase
      end
    endcase
  endfunction

  protected function void gen_alu(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    int unsigned k;
    k = urange(0, 14);
    case (k)
      0: emit(wh_tb_rv_asm::r_type(7'h33, 3'd0, 7'h20, rd, rs1, rs2));  // sub
      1: emit(wh_tb_rv_asm::r_type(7'h33, 3'd5, 7'h20, rd, rs1, rs2));  // sra
      2: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd0, 7'h00, rd, rs1, rs2));  // addw
      3: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd0, 7'h20, rd, rs1, rs2));  // subw
      4: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd1, 7'h00, rd, rs1, rs2));  // sllw
      5: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd5, 7'h00, rd, rs1, rs2));  // srlw
      6: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd5, 7'h20, rd, rs1, rs2));  // sraw
      default: emit(wh_tb_rv_asm::r_type(7'h33, 3'(k - 7), 7'h00, rd, rs1, rs2));
    endcase
  endfunction

  // addi, slti, sltiu, xori, ori, andi
  localparam bit [2:0] IMM_F3[6] = '{3'd0, 3'd2, 3'd3, 3'd4, 3'd6, 3'd7};

  protected function void gen_alu_imm(bit [4:0] rd, bit [4:0] rs1);
    int unsigned k;
    bit [11:0]   imm;
    imm = 12'($urandom());
    k = urange(0, 11);
    case (k)
      0, 1, 2, 3, 4, 5: emit(wh_tb_rv_asm::i_type(7'h13, IMM_F3[k], rd, rs1, imm));
      6: emit(wh_tb_rv_asm::i_type(7'h13, 3'd1, rd, rs1, {6'd0, imm[5:0]}));  // slli
      7: emit(wh_tb_rv_asm::i_type(7'h13, 3'd5, rd, rs1, {6'd0, imm[5:0]}));  // srli
      8: emit(wh_tb_rv_asm::i_type(7'h13, 3'd5, rd, rs1, {6'b010000, imm[5:0]}));  // srai
      9: emit(wh_tb_rv_asm::i_type(7'h1B, 3'd0, rd, rs1, imm));  // addiw
      10: emit(wh_tb_rv_asm::i_type(7'h1B, 3'd1, rd, rs1, {7'd0, imm[4:0]}));  // slliw
      default: begin
        emit(wh_tb_rv_asm::i_type(7'h1B, 3'd5, rd, rs1, {imm[6] ? 7'b0100000 : 7'd0, imm[4:0]}
             ));  // srliw, sraiw
      end
    endcase
  endfunction

  // A base computed by an ALU instruction and used by a store (a store-tail candidate)
  // or a load, with 0..2 unrelated ALU instructions between; the address stays in the
  // data region (base +-256, offset +-256).
  protected function void gen_agen();
    bit [4:0]    t;
    bit [4:0]    d;
    bit [2:0]    f3;
    int unsigned size;
    bit [11:0]   off;
    t = any_free();
    emit(wh_tb_rv_asm::addi(t, chance(50) ? X_BASE : X_SP, 12'(urange(0, 63) * 8) - 12'd256));
    for (int k = int'(urange(0, 2)); k > 0; k--) begin
      d = free_except(t);
      gen_alu(d, rs_any(), any_free());
    end
    if (urange(0, 2) != 0) begin
      f3 = 3'(urange(0, 3));
      size = 1 << f3;
      off = 12'(urange(0, 511) & ~(size - 1)) - 12'd256;
      emit(wh_tb_rv_asm::store(f3, t, any_free(), off));
    end else begin
      f3 = 3'(urange(0, 6));
      size = 1 << f3[1:0];
      off = 12'(urange(0, 511) & ~(size - 1)) - 12'd256;
      d = free_except(t);
      emit(wh_tb_rv_asm::load(f3, d, t, off));
    end
  endfunction

  // Loads from the data region through x8 (region 0x8010_0000..0x8010_0FFF) or x2.
  protected function void gen_load(bit [4:0] rd);
    bit [2:0]    f3;
    int unsigned size;
    f3 = 3'(urange(0, 6));
    size = 1 << f3[1:0];
    emit(wh_tb_rv_asm::load(f3, rd, chance(50) ? X_BASE : X_SP, mem_off(size, 0, 4095)));
  endfunction

  protected function void gen_store(bit [4:0] rs2);
    bit [2:0]    f3;
    int unsigned size;
    f3 = 3'(urange(0, 3));
    size = 1 << f3;
    emit(wh_tb_rv_asm::store(f3, chance(50) ? X_BASE : X_SP, rs2, mem_off(size, 0, 4095)));
  endfunction

  // CSR accesses legal in the stream's privilege mode (M: mscratch and machine counters;
  // S: sscratch and the user counters that mcounteren enables).
  protected function void gen_csr(bit [4:0] rd, bit [4:0] rs1);
    bit [11:0] scratch;
    scratch = priv == 2'd3 ? 12'h340 : 12'h140;
    if (priv == 2'd0) begin
      // U mode: the user counters (scounteren is set by the prologue) or, with traps, an
      // illegal access to a supervisor register.
      if (traps && chance(30)) emit(wh_tb_rv_asm::csr(3'd2, rd, 12'h140, 5'd0));
      else emit(wh_tb_rv_asm::csr(3'd2, rd, chance(50) ? 12'hC02 : 12'hC00, 5'd0));
      return;
    end
    case (urange(
        0, 5
    ))
      0: emit(wh_tb_rv_asm::csr(3'd1, rd, scratch, rs1));  // csrrw xscratch
      1: emit(wh_tb_rv_asm::csr(3'd2, rd, scratch, rs1));  // csrrs xscratch
      2: emit(wh_tb_rv_asm::csr(3'd7, rd, scratch, 5'(urange(0, 31))));  // csrrci xscratch
      3: emit(wh_tb_rv_asm::csr(3'd2, rd, priv == 2'd3 ? 12'hB00 : 12'hC00, 5'd0));  // cycle
      4: emit(wh_tb_rv_asm::csr(3'd2, rd, priv == 2'd3 ? 12'hB02 : 12'hC02, 5'd0));  // instret
      default: begin
        if (priv == 2'd3) emit(wh_tb_rv_asm::csr(3'd2, rd, 12'hF14, 5'd0));  // mhartid
        else emit(wh_tb_rv_asm::csr(3'd2, rd, 12'h100, 5'd0));  // sstatus
      end
    endcase
  endfunction

  // Uncached loads and stores to the scratch I/O registers; the last 512 bytes answer
  // errors when error loads are enabled (precise access faults).
  protected function void gen_io(bit [4:0] rd, bit [4:0] rs2);
    bit [2:0]    f3;
    int unsigned size;
    int unsigned hi;
    hi = err_loads ? 4095 : 4095 - 512;
    if (chance(50)) begin
      f3 = 3'(urange(0, 6));
      size = 1 << f3[1:0];
      emit(wh_tb_rv_asm::load(f3, rd, X_IO, mem_off(size, 0, hi)));
    end else begin
      f3 = 3'(urange(0, 3));
      size = 1 << f3;
      emit(wh_tb_rv_asm::store(f3, X_IO, rs2, mem_off(size, 0, hi)));
    end
  endfunction

  protected function void gen_trap(bit [4:0] rd);
    case (urange(
        0, 5
    ))
      0: emit(wh_tb_rv_asm::ecall());
      1: emit(wh_tb_rv_asm::ebreak());
      2: emit({16'd0, wh_tb_rv_asm::c_ebreak()}, 2);
      3: emit(32'd0, 2);  // the all-zero parcel is illegal
      4: emit({20'($urandom()), 5'(urange(0, 31)), 7'h6B});  // reserved opcode
      default: emit(wh_tb_rv_asm::load(3'd3, rd, X_BASE, mem_off(8, 0, 4088) + 12'(urange(1, 7))))
          ;  // misaligned ld
    endcase
  endfunction

  protected function void gen_rvc();
    bit [4:0] r;
    bit [4:0] r2;
    bit [5:0] imm;
    r   = any_free();
    r2  = any_free();
    imm = 6'($urandom());
    if (last_rd != 5'd0 && chance(chain_pct)) r = last_rd;
    case (urange(
        0, 19
    ))
      0: emit({16'd0, wh_tb_rv_asm::c_ci1(3'd0, r, imm)}, 2);  // c.addi
      1: emit({16'd0, wh_tb_rv_asm::c_ci1(3'd1, r, imm)}, 2);  // c.addiw
      2: emit({16'd0, wh_tb_rv_asm::c_ci1(3'd2, r, imm)}, 2);  // c.li
      3: emit({16'd0, wh_tb_rv_asm::c_lui(r, imm == 0 ? 6'd1 : imm)}, 2);
      4: emit({16'd0, wh_tb_rv_asm::c_mv(r, r2)}, 2);
      5: emit({16'd0, wh_tb_rv_asm::c_add(r, r2)}, 2);
      6: emit({16'd0, wh_tb_rv_asm::c_ca(3'(urange(0, 5)), rc_any(), rc_any())}, 2);
      7: emit({16'd0, wh_tb_rv_asm::c_slli(r, imm)}, 2);
      8: emit({16'd0, wh_tb_rv_asm::c_cb_alu(2'(urange(0, 2)), rc_any(), imm)}, 2);
      9: emit({16'd0, wh_tb_rv_asm::c_lw(rc_any(), X_BASE, 7'(urange(0, 31) * 4))}, 2);
      10: emit({16'd0, wh_tb_rv_asm::c_ld(rc_any(), X_BASE, 8'(urange(0, 31) * 8))}, 2);
      11: emit({16'd0, wh_tb_rv_asm::c_sw(X_BASE, rc_any(), 7'(urange(0, 31) * 4))}, 2);
      12: emit({16'd0, wh_tb_rv_asm::c_sd(X_BASE, rc_any(), 8'(urange(0, 31) * 8))}, 2);
      13: emit({16'd0, wh_tb_rv_asm::c_lwsp(r, 8'(urange(0, 63) * 4))}, 2);
      14: emit({16'd0, wh_tb_rv_asm::c_ldsp(r, 9'(urange(0, 63) * 8))}, 2);
      15: emit({16'd0, wh_tb_rv_asm::c_swsp(r2, 8'(urange(0, 63) * 4))}, 2);
      16: emit({16'd0, wh_tb_rv_asm::c_sdsp(r2, 9'(urange(0, 63) * 8))}, 2);
      17: emit({16'd0, wh_tb_rv_asm::c_addi4spn(rc_any(), 10'(urange(1, 255) * 4))}, 2);
      18: begin
        void'(code.emit16(
            wh_tb_rv_asm::c_bz(
                1'(urange(0, 1)), rc_any(), 9'd0
            ),
            wh_tb_rand_code::FIX_C_BZ,
            fwd_label(
                1'b1)
        ));
      end
      default: begin
        void'(code.emit16(wh_tb_rv_asm::c_j(12'd0), wh_tb_rand_code::FIX_C_J, fwd_label(1'b1)));
      end
    endcase
  endfunction

  // The destination of the last item, for the dependence bias of the next one.
  protected function void set_last_rd();
    wh_tb_insn_info i;
    int             n;
    n = code.size();
    if (n == 0 || code.len[n-1] == 8) begin
      last_rd = 5'd0;
      return;
    end
    i = new(code.bits[n-1][31:0]);
    last_rd = i.writes_rd() && (i.rd inside {free_regs}) ? i.rd : 5'd0;
  endfunction

  // ---------------------------------------------------------------------------
  // Prologue, handlers, epilogue
  // ---------------------------------------------------------------------------
  // 32-bit unsigned constant into rd (lui, addi, then zero-extension).
  static function void li32(wh_tb_rand_code c, bit [4:0] rd, bit [31:0] v);
    bit [19:0] hi;
    bit [11:0] lo;
    hi = 20'((v + 32'h800) >> 12);
    lo = v[11:0];
    void'(c.emit(wh_tb_rv_asm::lui(rd, hi)));
    void'(c.emit(wh_tb_rv_asm::addi(rd, rd, lo)));
    void'(c.emit(wh_tb_rv_asm::slli(rd, rd, 6'd32)));
    void'(c.emit(wh_tb_rv_asm::i_type(7'h13, 3'd5, rd, rd, 12'd32)));  // srli
  endfunction

  // rd = address of label l (auipc + addi).
  static function void la(wh_tb_rand_code c, bit [4:0] rd, int l);
    int a;
    a = c.emit(wh_tb_rv_asm::auipc(rd, 20'd0), 4, wh_tb_rand_code::FIX_PCREL_HI, l);
    void'(c.emit(wh_tb_rv_asm::addi(rd, rd, 12'd0), 4, wh_tb_rand_code::FIX_PCREL_LO_I, l, a));
  endfunction

  // rd = the doubleword at label l (auipc + ld).
  static function void ld_label(wh_tb_rand_code c, bit [4:0] rd, int l);
    int a;
    a = c.emit(wh_tb_rv_asm::auipc(rd, 20'd0), 4, wh_tb_rand_code::FIX_PCREL_HI, l);
    void'(c.emit(
        wh_tb_rv_asm::load(3'd3, rd, rd, 12'd0), 4, wh_tb_rand_code::FIX_PCREL_LO_I, l, a
    ));
  endfunction

  // A trap handler at its fixed address, for mode m (3: mtvec, 1: stvec), with the
  // temporaries t0 and t1.
  function void handler(wh_tb_rand_code h, bit [1:0] m);
    bit [11:0] cause_csr;
    bit [11:0] epc_csr;
    bit [11:0] ip_csr;
    bit [4:0]  t0;
    bit [4:0]  t1;
    int        l_irq;
    int        l_fetch;
    int        l_skip;
    int        l_done;
    bit [31:0] xret;
    cause_csr = m == 2'd3 ? 12'h342 : 12'h142;
    epc_csr = m == 2'd3 ? 12'h341 : 12'h141;
    ip_csr = m == 2'd3 ? 12'h344 : 12'h144;
    t0 = m == 2'd3 ? X_T0 : X_ST0;
    t1 = m == 2'd3 ? X_T1 : X_ST1;
    xret = m == 2'd3 ? wh_tb_rv_asm::mret() : wh_tb_rv_asm::sret();
    h.clear();
    l_irq = h.new_label();
    l_fetch = h.new_label();
    l_skip = h.new_label();
    l_done = h.new_label();
    void'(h.emit(wh_tb_rv_asm::csr(3'd2, t1, cause_csr, 5'd0)));
    void'(h.emit(
        wh_tb_rv_asm::b_type(3'd4, t1, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH, l_irq
    ));
    void'(h.emit(wh_tb_rv_asm::addi(t0, t1, -12'sd1)));
    void'(h.emit(
        wh_tb_rv_asm::b_type(3'd0, t0, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH, l_fetch
    ));
    void'(h.emit(wh_tb_rv_asm::addi(t0, t1, -12'sd12)));
    void'(h.emit(
        wh_tb_rv_asm::b_type(3'd0, t0, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH, l_fetch
    ));
    void'(h.emit(wh_tb_rv_asm::csr(3'd2, t1, epc_csr, 5'd0)));
    void'(h.emit(wh_tb_rv_asm::load(3'd5, t0, t1, 12'd0)));  // lhu: the first parcel
    void'(h.emit(wh_tb_rv_asm::andi(t0, t0, 12'd3)));
    void'(h.emit(wh_tb_rv_asm::addi(t1, t1, 12'd2)));
    void'(h.emit(wh_tb_rv_asm::addi(t0, t0, -12'sd3)));
    void'(h.emit(
        wh_tb_rv_asm::b_type(3'd1, t0, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH, l_skip
    ));
    void'(h.emit(wh_tb_rv_asm::addi(t1, t1, 12'd2)));
    h.place(l_skip);
    void'(h.emit(wh_tb_rv_asm::csr(3'd1, 5'd0, epc_csr, t1)));
    void'(h.emit(xret));
    h.place(l_fetch);
    void'(h.emit(wh_tb_rv_asm::csr(3'd1, 5'd0, epc_csr, X_RA)));
    void'(h.emit(xret));
    h.place(l_irq);
    void'(h.emit(wh_tb_rv_asm::andi(t1, t1, 12'd63)));  // interrupt code
    void'(h.emit(wh_tb_rv_asm::addi(t0, 5'd0, 12'd1)));
    void'(h.emit(wh_tb_rv_asm::sll(t0, t0, t1)));  // mip bit
    void'(h.emit(wh_tb_rv_asm::store(3'd2, X_ACK, t0, 12'd0)));  // acknowledge
    void'(h.emit(wh_tb_rv_asm::csr(3'd3, 5'd0, ip_csr, t0)));  // software-set bits
    void'(h.emit(wh_tb_rv_asm::addi(t0, t1, -12'sd16)));
    void'(h.emit(
        wh_tb_rv_asm::b_type(3'd1, t0, 5'd0, 13'd0), 4, wh_tb_rand_code::FIX_BRANCH, l_done
    ));
    void'(h.emit(wh_tb_rv_asm::csr(3'd1, t1, 12'h7C1, 5'd0)));  // csrrw t1, mwhbuserr, x0
    h.place(l_done);
    void'(h.emit(xret));
  endfunction

  // Base registers, registers loaded from the data region, trap vectors, interrupt
  // enables; derived generators switch privilege and translation on.
  protected virtual function void gen_prologue();
    li32(code, X_BASE, 32'(DATA_BASE + 64'h800));
    li32(code, X_SP, 32'(DATA_BASE + 64'h1800));
    li32(code, X_STACK, 32'(STACK_BASE + STACK_SIZE));
    li32(code, X_IO, 32'(IO_BASE + 64'h800));
    li32(code, X_ERR, 32'(ERR_BASE + 64'h800));
    li32(code, X_CONFLICT, 32'(CONFLICT_BASE + 64'h800));
    li32(code, X_ALIAS, 32'(DATA_BASE + 64'h800));
    li32(code, X_ACK, 32'(wh_tb_io::IRQ_ACK));
    foreach (free_regs[i])
    emit(wh_tb_rv_asm::load(3'd3, free_regs[i], X_BASE, 12'(8 * i) - 12'd2048));
    if (fp) begin
      // FS Initial, f0..f31 from the data region (FLD even, FLW odd), fcsr = 0
      li32(code, X_T1, 32'h0000_2000);
      emit(wh_tb_rv_asm::csr(3'd2, 5'd0, 12'h300, X_T1));  // csrs mstatus
      for (int n = 0; n < 32; n++) begin
        emit(wh_tb_rv_asm::i_type(
             OP_LOAD_FP, n % 2 == 0 ? 3'd3 : 3'd2, 5'(n), X_BASE, 12'(8 * n) - 12'd2048));
      end
      emit(wh_tb_rv_asm::csr(3'd5, 5'd0, 12'h003, 5'd0));  // csrwi fcsr, 0
    end
    li32(code, X_T1, 32'(HANDLER));
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h305, X_T1));  // csrw mtvec
    li32(code, X_T1, 32'(S_HANDLER));
    emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h105, X_T1));  // csrw stvec
    if ((irq || buserr_irq) && priv == 2'd3) begin
      // MEIE, SEIE, MTIE, MSIE; MBEI (bit 16)
      li32(code, X_T1, (irq ? 32'h0000_0A88 : 32'h0) | (buserr_irq ? 32'h0001_0000 : 32'h0));
      emit(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h304, X_T1));  // csrw mie
      emit(wh_tb_rv_asm::csr(3'd6, 5'd0, 12'h300, 5'd8));  // csrsi mstatus, MIE
    end
  endfunction

  protected virtual function void gen_epilogue();
    for (int k = 0; k < 512; k++)
    emit(wh_tb_rv_asm::load(3'd3, 5'd5, X_BASE, 12'(8 * k) - 12'd2048));
    for (int k = 0; k < 512; k++) emit(wh_tb_rv_asm::load(3'd3, 5'd5, X_SP, 12'(8 * k) - 12'd2048));
    emit(wh_tb_rv_asm::fence_i());
    // Not x30/x31: an interrupt between these and the store would change them.
    li32(code, 5'd6, 32'(wh_tb_io::FINISHER));
    emit(wh_tb_rv_asm::lui(5'd7, 20'h5));
    emit(wh_tb_rv_asm::addi(5'd7, 5'd7, 12'h555));
    emit(wh_tb_rv_asm::store(3'd2, 5'd6, 5'd7, 12'd0));
    emit(wh_tb_rv_asm::jal(5'd0, 21'd0));
  endfunction

  // ---------------------------------------------------------------------------
  // Image
  // ---------------------------------------------------------------------------
  // Writes the tables of the derived generators (page tables) into mem.
  protected virtual function void write_tables(wh_tb_mem mem);
  endfunction

  // Writes the whole program and its data into mem. Returns 0 with gen_error set when
  // the generated code cannot be laid out.
  function bit write_image(wh_tb_mem mem);
    wh_tb_rand_code h;
    string          err;
    bit [63:0]      e;
    // Data: random bytes
    for (bit [63:0] p = DATA_BASE; p < DATA_BASE + DATA_SIZE; p += 8)
    mem.write(p, {$urandom(), $urandom()}, 8);
    for (bit [63:0] p = STACK_BASE; p < STACK_BASE + STACK_SIZE; p += 8)
    mem.write(p, {$urandom(), $urandom()}, 8);
    for (bit [63:0] p = ERR_BASE; p < ERR_BASE + ERR_SIZE; p += 8)
    mem.write(p, {$urandom(), $urandom()}, 8);
    for (bit [63:0] p = IO_BASE; p < IO_BASE + IO_SIZE; p += 8)
    mem.write(p, {$urandom(), $urandom()}, 8);
    for (bit [63:0] p = CONFLICT_BASE; p < CONFLICT_BASE + 64'(CONFLICT_PAGES) * 4096; p += 64)
    mem.write(p, {$urandom(), $urandom()}, 8);
    // Entry jump and handlers
    mem.write(CODE_BASE, 64'(wh_tb_rv_asm::jal(5'd0, 21'(PROLOGUE - CODE_BASE))), 4);
    h = new();
    handler(h, 2'd3);
    e = h.layout(HANDLER, err);
    if (err == "" && e > S_HANDLER) err = "machine trap handler too long";
    h.write(mem);
    if (err == "") begin
      handler(h, 2'd1);
      e = h.layout(S_HANDLER, err);
      if (err == "" && e > PROLOGUE) err = "supervisor trap handler too long";
      h.write(mem);
    end
    if (err == "") begin
      code_end = code.layout(PROLOGUE, err);
      if (err == "" && code_end > CODE_LIMIT) err = $sformatf("code ends at 0x%0h", code_end);
    end
    if (err != "") begin
      gen_error = {"random stream: ", err};
      return 1'b0;
    end
    code.write(mem);
    write_tables(mem);
    $display("tb: random stream: %0d slots (%0d items) at 0x%010h..0x%010h", n_insns, code.size(),
             PROLOGUE, code_end);
    $display("tb: random stream: estimated cost %0d (bound %0d)", dyn_est, dyn_max);
    return 1'b1;
  endfunction

  function void print();
    $display("%s",
             $sformatf(
                 {"tb: random mix: alu %0d imm %0d upper %0d mul %0d div %0d load %0d store %0d",
                  " branch %0d jal %0d jalr %0d rvc %0d csr %0d fence %0d io %0d err %0d trap %0d",
                  " agen %0d fp %0d; chain %0d%%, reach %0d"}, w_alu, w_alu_imm, w_upper, w_mul,
                   w_div, w_load, w_store, w_branch, w_jal, w_jalr, w_rvc, w_csr, w_fence, w_io,
                   w_err, w_trap, w_agen, w_fp, chain_pct, skip_max));
  endfunction
endclass
