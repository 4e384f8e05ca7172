// wh_tb_rand_stream: constrained-random RV64IMC instruction stream. randomize() picks
// the instruction mix (weights, dependence bias, branch reach); post_randomize() fills
// the stream with $urandom. write_image() lays the program and its data out in the
// memory agent's memory:
//   0x8000_0000  j 0x8000_0100
//   0x8000_0040  trap handler (mtvec): an exception resumes after the faulting
//                instruction (mepc + 2 or 4 from its first parcel); an interrupt is
//                acknowledged at the interrupt-acknowledge device (and mwhbuserr
//                read into x31 and cleared for the bus-error interrupt); mret. Uses
//                x30 and x31 only.
//   0x8000_0100  prologue: base registers, registers loaded from the data region,
//                mtvec, interrupt enables if asked
//   then         the stream, then an epilogue that loads every doubleword of the data
//                region (store data checked through the trace), fence.i (the D-cache
//                is cleaned, so the memory can be compared with the model's at the
//                end) and the test finisher's pass store.
// Data: 8 KiB at 0x8010_0000 (x8 = +0x800, x2 = +0x1800 as bases), an error area of
// 4 KiB at 0x8020_0000 (x27 = +0x800; loads only, since a committed store's refill
// error is imprecise), the scratch I/O registers at 0x2000_0000 (x26 = +0x800).
// Branches and jumps only go forward, so every stream ends. No instruction traps
// unless traps (ecall, ebreak, illegal encodings, misaligned loads) or error loads
// are enabled. Reserved registers: x2, x8, x26, x27, x29 (acknowledge address), x30, x31.
class wh_tb_rand_stream;
  localparam bit [63:0] CODE_BASE = 64'h8000_0000;
  localparam bit [63:0] HANDLER = CODE_BASE + 64'h40;
  localparam bit [63:0] PROLOGUE = CODE_BASE + 64'h100;
  localparam bit [63:0] DATA_BASE = 64'h8010_0000;
  localparam bit [63:0] DATA_SIZE = 64'h2000;
  localparam bit [63:0] ERR_BASE = 64'h8020_0000;
  localparam bit [63:0] ERR_SIZE = 64'h1000;
  localparam bit [63:0] IO_BASE = wh_tb_io::SCRATCH;
  localparam bit [63:0] IO_SIZE = wh_tb_io::SCRATCH_SIZE;
  localparam bit [63:0] IO_ERR_OFFSET = 64'hE00;  // last 512 bytes: errors in stress mode
  localparam bit [4:0] X_SP = 5'd2;
  localparam bit [4:0] X_BASE = 5'd8;
  localparam bit [4:0] X_IO = 5'd26;
  localparam bit [4:0] X_ERR = 5'd27;
  localparam bit [4:0] X_ACK = 5'd29;
  localparam bit [4:0] X_T0 = 5'd30;
  localparam bit [4:0] X_T1 = 5'd31;
  // Fix-ups of forward targets
  localparam int FIX_NONE = 0;
  localparam int FIX_BRANCH = 1;
  localparam int FIX_JAL = 2;
  localparam int FIX_C_BZ = 3;
  localparam int FIX_C_J = 4;
  localparam int FIX_JALR = 5;  // offset from the auipc item just before

  // Switches, set before randomize()
  int unsigned      n_insns;
  bit               io_access;
  bit               err_loads;
  bit               traps;
  bit               irq;
  bit               buserr_irq;  // enable the bus-error interrupt (mie bit 16)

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
  rand int unsigned chain_pct;  // chance that the first source is the last destination
  rand int unsigned skip_max;   // forward branch reach in instructions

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
    chain_pct inside {[20 : 70]};
    skip_max inside {[1 : 12]};
  }

  // The stream: one item per encoded instruction; slot_item[s] is the first item of
  // generated instruction s (a slot may hold two items: auipc + jalr).
  bit [31:0]        item_bits[$];
  int               item_len[$];
  int               item_fix[$];
  int               item_target[$];  // slot index (n_insns = the epilogue)
  int               slot_item[$];
  bit [63:0]        err_lines[$];    // error lines of the error area (set by the test)
  protected bit [4:0] last_rd;
  protected bit [4:0] free_regs[$];

  function new();
    n_insns = 4000;
    io_access = 1'b0;
    err_loads = 1'b0;
    traps = 1'b0;
    irq = 1'b0;
    buserr_irq = 1'b0;
    free_regs = '{5'd1, 5'd3, 5'd4, 5'd5, 5'd6, 5'd7, 5'd9, 5'd10, 5'd11, 5'd12, 5'd13, 5'd14,
                  5'd15, 5'd16, 5'd17, 5'd18, 5'd19, 5'd20, 5'd21, 5'd22, 5'd23, 5'd24, 5'd25,
                  5'd28};
  endfunction

  // ---------------------------------------------------------------------------
  // Random helpers
  // ---------------------------------------------------------------------------
  protected function int unsigned urange(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  protected function bit [4:0] rd_any();
    if (urange(0, 99) < 4) return 5'd0;
    return free_regs[urange(0, free_regs.size()-1)];
  endfunction

  protected function bit [4:0] rs_any();
    if (last_rd != 5'd0 && urange(0, 99) < chain_pct) return last_rd;
    if (urange(0, 99) < 3) return 5'd0;
    return free_regs[urange(0, free_regs.size()-1)];
  endfunction

  // x9..x15 (x8 is a reserved base): RVC register fields.
  protected function bit [4:0] rc_any();
    if (last_rd inside {[5'd9 : 5'd15]} && urange(0, 99) < chain_pct) return last_rd;
    return 5'(urange(9, 15));
  endfunction

  protected function void emit(bit [31:0] bits, int len, int fix = FIX_NONE, int target = -1);
    item_bits.push_back(bits);
    item_len.push_back(len);
    item_fix.push_back(fix);
    item_target.push_back(target);
  endfunction

  protected function int fwd_target(int slot);
    int t;
    t = slot + 1 + int'(urange(0, skip_max));
    return t > int'(n_insns) ? int'(n_insns) : t;
  endfunction

  // Offset aligned to size within [-2048, 2047] (12-bit immediate of a base register).
  protected function bit [11:0] mem_off(int unsigned size, int unsigned lo, int unsigned hi);
    int unsigned o;
    o = urange(lo, hi);
    return 12'(o & ~(size - 1)) - 12'd2048;
  endfunction

  // ---------------------------------------------------------------------------
  // Stream generation
  // ---------------------------------------------------------------------------
  function void post_randomize();
    int unsigned w[17];
    int unsigned total;
    int unsigned pick;
    int          cls;
    item_bits.delete();
    item_len.delete();
    item_fix.delete();
    item_target.delete();
    slot_item.delete();
    last_rd = 5'd0;
    w = '{w_alu, w_alu_imm, w_upper, w_mul, w_div, w_load, w_store, w_branch, w_jal, w_jalr, w_rvc,
          w_csr, w_fence, w_io, w_err, w_trap, w_agen};
    total = 0;
    foreach (w[i]) total += w[i];
    for (int s = 0; s < int'(n_insns); s++) begin
      slot_item.push_back(item_bits.size());
      pick = urange(0, total - 1);
      cls = 0;
      while (pick >= w[cls]) begin
        pick -= w[cls];
        cls++;
      end
      gen_one(cls, s);
    end
  endfunction

  protected function void gen_one(int cls, int slot);
    bit [4:0] rd;
    bit [4:0] rs1;
    bit [4:0] rs2;
    bit [2:0] f3;
    rd  = rd_any();
    rs1 = rs_any();
    rs2 = free_regs[urange(0, free_regs.size() - 1)];
    case (cls)
      0: gen_alu(rd, rs1, rs2);
      1: gen_alu_imm(rd, rs1);
      2: emit(urange(0, 1) != 0 ? wh_tb_rv_asm::lui(rd, 20'($urandom())) :
                  wh_tb_rv_asm::auipc(rd, 20'($urandom())), 4);
      3: begin
        if (urange(0, 3) == 0) emit(wh_tb_rv_asm::r_type(7'h3B, 3'd0, 7'd1, rd, rs1, rs2), 4);
        else emit(wh_tb_rv_asm::r_type(7'h33, 3'(urange(0, 3)), 7'd1, rd, rs1, rs2), 4);
      end
      4: begin
        if (urange(0, 9) == 0) rs2 = 5'd0;  // division by zero
        if (urange(0, 2) == 0) begin
          emit(wh_tb_rv_asm::r_type(7'h3B, 3'(urange(4, 7)), 7'd1, rd, rs1, rs2), 4);
        end else begin
          emit(wh_tb_rv_asm::r_type(7'h33, 3'(urange(4, 7)), 7'd1, rd, rs1, rs2), 4);
        end
      end
      5: gen_load(rd);
      6: gen_store(rs2);
      7: begin
        f3 = 3'(urange(0, 5));
        if (f3 >= 3'd2) f3 += 3'd2;  // 0, 1, 4, 5, 6, 7
        emit(wh_tb_rv_asm::b_type(f3, rs1, rs2, 13'd0), 4, FIX_BRANCH, fwd_target(slot));
      end
      8: begin
        emit(wh_tb_rv_asm::jal(urange(0, 1) != 0 ? 5'd1 : rd, 21'd0), 4, FIX_JAL,
             fwd_target(slot));
      end
      9: begin
        rs2 = free_regs[urange(0, free_regs.size() - 1)];
        emit(wh_tb_rv_asm::auipc(rs2, 20'd0), 4);
        emit(wh_tb_rv_asm::jalr(urange(0, 1) != 0 ? 5'd0 : rd, rs2, 12'd0), 4, FIX_JALR,
             fwd_target(slot));
      end
      10: gen_rvc(slot);
      11: gen_csr(rd, rs1);
      12: emit(urange(0, 3) == 0 ? wh_tb_rv_asm::fence_i() : wh_tb_rv_asm::fence(), 4);
      13: gen_io(rd, rs2);
      14: begin
        f3 = urange(0, 1) != 0 ? 3'd3 : 3'd2;
        emit(wh_tb_rv_asm::load(f3, rd, X_ERR, mem_off(8, 0, 4095)), 4);
      end
      15: gen_trap(rd);
      default: gen_agen();
    endcase
    set_last_rd();
  endfunction

  protected function void gen_alu(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    int unsigned k;
    k = urange(0, 14);
    case (k)
      0: emit(wh_tb_rv_asm::r_type(7'h33, 3'd0, 7'h20, rd, rs1, rs2), 4);  // sub
      1: emit(wh_tb_rv_asm::r_type(7'h33, 3'd5, 7'h20, rd, rs1, rs2), 4);  // sra
      2: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd0, 7'h00, rd, rs1, rs2), 4);  // addw
      3: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd0, 7'h20, rd, rs1, rs2), 4);  // subw
      4: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd1, 7'h00, rd, rs1, rs2), 4);  // sllw
      5: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd5, 7'h00, rd, rs1, rs2), 4);  // srlw
      6: emit(wh_tb_rv_asm::r_type(7'h3B, 3'd5, 7'h20, rd, rs1, rs2), 4);  // sraw
      default: emit(wh_tb_rv_asm::r_type(7'h33, 3'(k - 7), 7'h00, rd, rs1, rs2), 4);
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
      0, 1, 2, 3, 4, 5: emit(wh_tb_rv_asm::i_type(7'h13, IMM_F3[k], rd, rs1, imm), 4);
      6: emit(wh_tb_rv_asm::i_type(7'h13, 3'd1, rd, rs1, {6'd0, imm[5:0]}), 4);  // slli
      7: emit(wh_tb_rv_asm::i_type(7'h13, 3'd5, rd, rs1, {6'd0, imm[5:0]}), 4);  // srli
      8: emit(wh_tb_rv_asm::i_type(7'h13, 3'd5, rd, rs1, {6'b010000, imm[5:0]}), 4);  // srai
      9: emit(wh_tb_rv_asm::i_type(7'h1B, 3'd0, rd, rs1, imm), 4);  // addiw
      10: emit(wh_tb_rv_asm::i_type(7'h1B, 3'd1, rd, rs1, {7'd0, imm[4:0]}), 4);  // slliw
      default: begin
        emit(wh_tb_rv_asm::i_type(7'h1B, 3'd5, rd, rs1, {imm[6] ? 7'b0100000 : 7'd0, imm[4:0]}),
             4);  // srliw, sraiw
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
    t = free_regs[urange(0, free_regs.size()-1)];
    emit(wh_tb_rv_asm::addi(t, urange(0, 1) != 0 ? X_BASE : X_SP, 12'(urange(0, 63) * 8) - 12'd256),
         4);
    for (int k = int'(urange(0, 2)); k > 0; k--) begin
      do d = free_regs[urange(0, free_regs.size()-1)]; while (d == t);
      gen_alu(d, rs_any(), free_regs[urange(0, free_regs.size()-1)]);
    end
    if (urange(0, 2) != 0) begin
      f3 = 3'(urange(0, 3));
      size = 1 << f3;
      off = 12'(urange(0, 511) & ~(size - 1)) - 12'd256;
      emit(wh_tb_rv_asm::store(f3, t, free_regs[urange(0, free_regs.size()-1)], off), 4);
    end else begin
      f3 = 3'(urange(0, 6));
      size = 1 << f3[1:0];
      off = 12'(urange(0, 511) & ~(size - 1)) - 12'd256;
      do d = free_regs[urange(0, free_regs.size()-1)]; while (d == t);
      emit(wh_tb_rv_asm::load(f3, d, t, off), 4);
    end
  endfunction

  // Loads from the data region through x8 (region 0x8010_0000..0x8010_0FFF) or x2.
  protected function void gen_load(bit [4:0] rd);
    bit [2:0]    f3;
    int unsigned size;
    f3 = 3'(urange(0, 6));
    size = 1 << f3[1:0];
    emit(wh_tb_rv_asm::load(f3, rd, urange(0, 1) != 0 ? X_BASE : X_SP, mem_off(size, 0, 4095)), 4);
  endfunction

  protected function void gen_store(bit [4:0] rs2);
    bit [2:0]    f3;
    int unsigned size;
    f3 = 3'(urange(0, 3));
    size = 1 << f3;
    emit(wh_tb_rv_asm::store(f3, urange(0, 1) != 0 ? X_BASE : X_SP, rs2, mem_off(size, 0, 4095)),
         4);
  endfunction

  protected function void gen_csr(bit [4:0] rd, bit [4:0] rs1);
    case (urange(
        0, 5
    ))
      0: emit(wh_tb_rv_asm::csr(3'd1, rd, 12'h340, rs1), 4);  // csrrw mscratch
      1: emit(wh_tb_rv_asm::csr(3'd2, rd, 12'h340, rs1), 4);  // csrrs mscratch
      2: emit(wh_tb_rv_asm::csr(3'd7, rd, 12'h340, 5'(urange(0, 31))), 4);  // csrrci mscratch
      3: emit(wh_tb_rv_asm::csr(3'd2, rd, 12'hB00, 5'd0), 4);  // csrr mcycle
      4: emit(wh_tb_rv_asm::csr(3'd2, rd, 12'hB02, 5'd0), 4);  // csrr minstret
      default: emit(wh_tb_rv_asm::csr(3'd2, rd, 12'hF14, 5'd0), 4);  // csrr mhartid
    endcase
  endfunction

  // Uncached loads and stores to the scratch I/O registers; the last 512 bytes answer
  // errors when error loads are enabled (precise access faults).
  protected function void gen_io(bit [4:0] rd, bit [4:0] rs2);
    bit [2:0]    f3;
    int unsigned size;
    int unsigned hi;
    hi = err_loads ? 4095 : 4095 - 512;
    if (urange(0, 1) == 0) begin
      f3 = 3'(urange(0, 6));
      size = 1 << f3[1:0];
      emit(wh_tb_rv_asm::load(f3, rd, X_IO, mem_off(size, 0, hi)), 4);
    end else begin
      f3 = 3'(urange(0, 3));
      size = 1 << f3;
      emit(wh_tb_rv_asm::store(f3, X_IO, rs2, mem_off(size, 0, hi)), 4);
    end
  endfunction

  protected function void gen_trap(bit [4:0] rd);
    case (urange(
        0, 5
    ))
      0: emit(wh_tb_rv_asm::ecall(), 4);
      1: emit(wh_tb_rv_asm::ebreak(), 4);
      2: emit({16'd0, wh_tb_rv_asm::c_ebreak()}, 2);
      3: emit(32'd0, 2);  // the all-zero parcel is illegal
      4: emit({20'($urandom()), 5'(urange(0, 31)), 7'h6B}, 4);  // reserved opcode
      default: emit(wh_tb_rv_asm::load(3'd3, rd, X_BASE, mem_off(8, 0, 4088) + 12'(urange(1, 7))),
                    4);  // misaligned ld
    endcase
  endfunction

  protected function void gen_rvc(int slot);
    bit [4:0] r;
    bit [4:0] r2;
    bit [5:0] imm;
    r   = free_regs[urange(0, free_regs.size() - 1)];
    r2  = free_regs[urange(0, free_regs.size() - 1)];
    imm = 6'($urandom());
    if (last_rd != 5'd0 && urange(0, 99) < chain_pct) r = last_rd;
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
      18: emit({16'd0, wh_tb_rv_asm::c_bz(1'(urange(0, 1)), rc_any(), 9'd0)}, 2, FIX_C_BZ,
               fwd_target(slot));
      default: emit({16'd0, wh_tb_rv_asm::c_j(12'd0)}, 2, FIX_C_J, fwd_target(slot));
    endcase
  endfunction

  // The destination of the last item, for the dependence bias of the next one.
  protected function void set_last_rd();
    wh_tb_insn_info i;
    i = new(item_bits[item_bits.size()-1]);
    last_rd = i.writes_rd() && (i.rd inside {free_regs}) ? i.rd : 5'd0;
  endfunction

  // ---------------------------------------------------------------------------
  // Image
  // ---------------------------------------------------------------------------
  // 32-bit unsigned constant into rd (lui, addi, then zero-extension).
  protected static function void li32(ref bit [31:0] out[$], input bit [4:0] rd,
                                      input bit [31:0] v);
    bit [19:0] hi;
    bit [11:0] lo;
    hi = 20'((v + 32'h800) >> 12);
    lo = v[11:0];
    out.push_back(wh_tb_rv_asm::lui(rd, hi));
    out.push_back(wh_tb_rv_asm::addi(rd, rd, lo));
    out.push_back(wh_tb_rv_asm::slli(rd, rd, 6'd32));
    out.push_back(wh_tb_rv_asm::i_type(7'h13, 3'd5, rd, rd, 12'd32));  // srli
  endfunction

  protected static function void put_words(wh_tb_mem mem, bit [63:0] addr, bit [31:0] w[$]);
    foreach (w[i]) mem.write(addr + 64'(4 * i), 64'(w[i]), 4);
  endfunction

  protected function void handler(ref bit [31:0] h[$]);
    h.delete();
    h.push_back(wh_tb_rv_asm::csr(3'd2, X_T1, 12'h342, 5'd0));  // 00 csrr x31, mcause
    h.push_back(wh_tb_rv_asm::b_type(3'd4, X_T1, 5'd0, 13'd40));  // 04 blt x31, x0, 2c
    h.push_back(wh_tb_rv_asm::csr(3'd2, X_T1, 12'h341, 5'd0));  // 08 csrr x31, mepc
    h.push_back(wh_tb_rv_asm::load(3'd5, X_T0, X_T1, 12'd0));  // 0c lhu x30, 0(x31)
    h.push_back(wh_tb_rv_asm::andi(X_T0, X_T0, 12'd3));  // 10
    h.push_back(wh_tb_rv_asm::addi(X_T1, X_T1, 12'd2));  // 14
    h.push_back(wh_tb_rv_asm::addi(X_T0, X_T0, -12'sd3));  // 18
    h.push_back(wh_tb_rv_asm::b_type(3'd1, X_T0, 5'd0, 13'd8));  // 1c bne x30, x0, 24
    h.push_back(wh_tb_rv_asm::addi(X_T1, X_T1, 12'd2));  // 20
    h.push_back(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h341, X_T1));  // 24 csrw mepc, x31
    h.push_back(wh_tb_rv_asm::mret());  // 28
    h.push_back(wh_tb_rv_asm::andi(X_T1, X_T1, 12'd63));  // 2c interrupt code
    h.push_back(wh_tb_rv_asm::addi(X_T0, 5'd0, 12'd1));  // 30
    h.push_back(wh_tb_rv_asm::sll(X_T0, X_T0, X_T1));  // 34 mip bit
    h.push_back(wh_tb_rv_asm::store(3'd2, X_ACK, X_T0, 12'd0));  // 38 acknowledge
    h.push_back(wh_tb_rv_asm::addi(X_T0, X_T1, -12'sd16));  // 3c
    h.push_back(wh_tb_rv_asm::b_type(3'd1, X_T0, 5'd0, 13'd8));  // 40 bne: not MBEI
    h.push_back(wh_tb_rv_asm::csr(3'd1, X_T1, 12'h7C1, 5'd0));  // 44 csrrw x31, mwhbuserr, x0
    h.push_back(wh_tb_rv_asm::mret());  // 48
  endfunction

  // Writes the whole program and its data into mem.
  function void write_image(wh_tb_mem mem);
    bit [31:0] w[$];
    bit [63:0] addr[$];
    bit [63:0] a;
    bit [63:0] tgt;
    bit [20:0] off;
    int        n;
    // Data: random bytes
    for (bit [63:0] p = DATA_BASE; p < DATA_BASE + DATA_SIZE; p += 8)
    mem.write(p, {$urandom(), $urandom()}, 8);
    for (bit [63:0] p = ERR_BASE; p < ERR_BASE + ERR_SIZE; p += 8)
    mem.write(p, {$urandom(), $urandom()}, 8);
    for (bit [63:0] p = IO_BASE; p < IO_BASE + IO_SIZE; p += 8)
    mem.write(p, {$urandom(), $urandom()}, 8);
    // Entry jump and handler
    w = '{wh_tb_rv_asm::jal(5'd0, 21'(PROLOGUE - CODE_BASE))};
    put_words(mem, CODE_BASE, w);
    handler(w);
    put_words(mem, HANDLER, w);
    // Prologue
    w.delete();
    li32(w, X_BASE, 32'(DATA_BASE + 64'h800));
    li32(w, X_SP, 32'(DATA_BASE + 64'h1800));
    li32(w, X_IO, 32'(IO_BASE + 64'h800));
    li32(w, X_ERR, 32'(ERR_BASE + 64'h800));
    li32(w, X_ACK, 32'(wh_tb_io::IRQ_ACK));
    foreach (free_regs[i])
    w.push_back(wh_tb_rv_asm::load(3'd3, free_regs[i], X_BASE, 12'(8 * i) - 12'd2048));
    li32(w, X_T1, 32'(HANDLER));
    w.push_back(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h305, X_T1));  // csrw mtvec
    if (irq || buserr_irq) begin
      // MEIE, SEIE, MTIE, MSIE; MBEI (bit 16)
      li32(w, X_T1, (irq ? 32'h0000_0A88 : 32'h0) | (buserr_irq ? 32'h0001_0000 : 32'h0));
      w.push_back(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h304, X_T1));  // csrw mie
      w.push_back(wh_tb_rv_asm::csr(3'd6, 5'd0, 12'h300, 5'd8));  // csrsi mstatus, MIE
    end
    put_words(mem, PROLOGUE, w);
    a = PROLOGUE + 64'(4 * w.size());
    // Stream: addresses, then fix-ups
    addr.delete();
    foreach (item_bits[i]) begin
      addr.push_back(a);
      a += 64'(item_len[i]);
    end
    foreach (item_bits[i]) begin
      if (item_fix[i] == FIX_NONE) continue;
      tgt = item_target[i] >= int'(n_insns) ? a : addr[slot_item[item_target[i]]];
      off = 21'(tgt - addr[i]);
      case (item_fix[i])
        FIX_BRANCH: item_bits[i] = wh_tb_rv_asm::b_type(item_bits[i][14:12], item_bits[i][19:15],
                                                        item_bits[i][24:20], off[12:0]);
        FIX_JAL: item_bits[i] = wh_tb_rv_asm::jal(item_bits[i][11:7], off[20:0]);
        FIX_C_BZ: item_bits[i] = {16'd0, wh_tb_rv_asm::c_bz(item_bits[i][13], {2'b01,
                                                            item_bits[i][9:7]}, off[8:0])};
        FIX_C_J: item_bits[i] = {16'd0, wh_tb_rv_asm::c_j(off[11:0])};
        default: begin
          off = 21'(tgt - addr[i-1]);
          item_bits[i] = wh_tb_rv_asm::jalr(item_bits[i][11:7], item_bits[i][19:15], off[11:0]);
        end
      endcase
    end
    foreach (item_bits[i]) mem.write(addr[i], 64'(item_bits[i]), item_len[i]);
    // Epilogue
    w.delete();
    for (int k = 0; k < 512; k++)
    w.push_back(wh_tb_rv_asm::load(3'd3, 5'd5, X_BASE, 12'(8 * k) - 12'd2048));
    for (int k = 0; k < 512; k++)
    w.push_back(wh_tb_rv_asm::load(3'd3, 5'd5, X_SP, 12'(8 * k) - 12'd2048));
    w.push_back(wh_tb_rv_asm::fence_i());
    li32(w, X_T1, 32'(wh_tb_io::FINISHER));
    w.push_back(wh_tb_rv_asm::lui(X_T0, 20'h5));
    w.push_back(wh_tb_rv_asm::addi(X_T0, X_T0, 12'h555));
    w.push_back(wh_tb_rv_asm::store(3'd2, X_T1, X_T0, 12'd0));
    w.push_back(wh_tb_rv_asm::jal(5'd0, 21'd0));
    put_words(mem, a, w);
    n = item_bits.size();
    $display("tb: random stream: %0d instructions (%0d encoded) at 0x%010h..0x%010h", n_insns, n,
             PROLOGUE, a + 64'(4 * w.size()));
  endfunction

  function void print();
    $display("%s",
             $sformatf(
                 {"tb: random mix: alu %0d imm %0d upper %0d mul %0d div %0d load %0d store %0d",
                  " branch %0d jal %0d jalr %0d rvc %0d csr %0d fence %0d io %0d err %0d trap %0d",
                  " agen %0d; chain %0d%%, reach %0d"}, w_alu, w_alu_imm, w_upper, w_mul, w_div,
                   w_load, w_store, w_branch, w_jal, w_jalr, w_rvc, w_csr, w_fence, w_io, w_err,
                   w_trap, w_agen, chain_pct, skip_max));
  endfunction
endclass
