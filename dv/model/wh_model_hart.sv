// wh_model_hart: architectural state and instruction execution of the reference
// model: x and f registers, pc, the CSR file, the MMU, memory, the LR/SC reservation and
// the test-finisher state. execute() runs the instruction at pc: on retirement it
// updates the state and returns the commit record; on an exception it changes no
// architectural register, pc or CSR (A/D bits already written by a successful
// translation stay written) and returns the cause for the caller to take.
// Lockstep inputs: when hint holds the core's record of the instruction, I/O load
// data, unpredicted counter values, time, the input-driven mip bits, mwhbuserr and
// instructions fetched from the I/O region are taken from it.
// Triggers (Sdtrig, wh_model_trig) are checked before the fetch (execute address) and
// before the address checks of a load, store or AMO; an action-1 trigger returns
// debug_trigger for the caller to enter debug mode with cause 2.
// Registers x1..x31 and f0..f31 have no reset value: a result computed from one not yet
// written takes the core's value (and so do the flags it accrues, at the next read of
// fflags or fcsr); memory written by an FP store of such a register is unknown until a
// load reads it, which takes the core's value (LR, AMOs and page walks read the model's).
// F and D instructions (wh_model_fpu): illegal while mstatus.FS is Off.
// LR/SC: the reservation is the 64-byte line of the LR's physical address; it is
// cleared by every SC and by trap entry (exception, interrupt, debug entry); xRET,
// stores and AMOs of this hart do not clear it. The core's line eviction, which also
// clears it, is not modeled: an SC that the core reports failed is taken as failed.
// A failing SC still raises misaligned, page and access faults as a store, but writes
// neither memory nor the A/D bits.
class wh_model_hart;
  localparam bit [6:0] OPC_LOAD = 7'h03;
  localparam bit [6:0] OPC_MISC_MEM = 7'h0F;
  localparam bit [6:0] OPC_OP_IMM = 7'h13;
  localparam bit [6:0] OPC_AUIPC = 7'h17;
  localparam bit [6:0] OPC_OP_IMM_32 = 7'h1B;
  localparam bit [6:0] OPC_STORE = 7'h23;
  localparam bit [6:0] OPC_AMO = 7'h2F;
  localparam bit [6:0] OPC_OP = 7'h33;
  localparam bit [6:0] OPC_LUI = 7'h37;
  localparam bit [6:0] OPC_OP_32 = 7'h3B;
  localparam bit [6:0] OPC_BRANCH = 7'h63;
  localparam bit [6:0] OPC_JALR = 7'h67;
  localparam bit [6:0] OPC_JAL = 7'h6F;
  localparam bit [6:0] OPC_SYSTEM = 7'h73;
  localparam bit [31:0] INSN_ECALL = 32'h0000_0073;
  localparam bit [31:0] INSN_EBREAK = 32'h0010_0073;
  localparam bit [31:0] INSN_SRET = 32'h1020_0073;
  localparam bit [31:0] INSN_MRET = 32'h3020_0073;
  localparam bit [31:0] INSN_WFI = 32'h1050_0073;
  localparam bit [31:0] INSN_DRET = 32'h7B20_0073;
  localparam int RESV_BLOCK_SHIFT = 6;

  wh_model_mem  mem;
  wh_model_csr  csr;
  wh_model_mmu  mmu;
  bit [63:0]    x[32];
  bit           x_known[32];  // written since reset (x1..x31 have no reset value)
  bit [63:0]    f[32];        // FP registers (binary32 values NaN-boxed)
  bit           f_known[32];  // written since reset
  bit [63:0]    pc;
  bit           lockstep;
  wh_commit_rec hint;
  string        notes[$];  // lockstep value checks that failed during execute()
  bit           resv_valid;
  bit [63:0]    resv_block;
  bit           finished;
  bit           finish_pass;
  bit [15:0]    finish_code;
  bit [63:0]    dm_halt_addr;
  bit [63:0]    dm_exception_addr;
  bit [63:0]    last_time_read;
  bit           accept_speculative_a_bit;  // see speculative_a_bit()
  int unsigned  n_speculative_a_bits;

  // Instruction being executed.
  protected bit           src_unknown;  // it reads a register not written since reset
  protected bit           dest_fp;      // its destination is an FP register
  // Bytes written from an FP register not written since reset: per doubleword of
  // physical address (pa >> 3), a mask of the unknown bytes.
  protected bit [7:0]     unknown_mem[bit [63:0]];
  protected wh_commit_rec cur;
  protected wh_exc_t      exc;

  function new();
    mem = new();
    csr = new();
    mmu = new(mem, csr);
    lockstep = 1'b0;
    accept_speculative_a_bit = 1'b1;
    dm_halt_addr = DM_HALT_ADDR_DEFAULT;
    dm_exception_addr = DM_EXCEPTION_ADDR_DEFAULT;
    reset(64'h8000_0000, 64'd0);
  endfunction

  function void reset(bit [63:0] boot_addr, bit [63:0] hart_id);
    foreach (x[i]) begin
      x[i] = '0;
      x_known[i] = i == 0;
    end
    foreach (f[i]) begin
      f[i] = '0;
      f_known[i] = 1'b0;
    end
    unknown_mem.delete();
    pc = boot_addr;
    csr.reset(hart_id);
    hint = null;
    notes.delete();
    resv_valid = 1'b0;
    resv_block = '0;
    finished = 1'b0;
    finish_pass = 1'b0;
    finish_code = '0;
    last_time_read = '0;
    n_speculative_a_bits = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  protected function void raise(bit [63:0] cause, bit [63:0] tval);
    exc.exc = 1'b1;
    exc.cause = cause;
    exc.tval = tval;
  endfunction

  protected function void illegal();
    raise(EXC_ILLEGAL, {32'd0, cur.insn});
  endfunction

  protected function void wr(bit [4:0] rd, bit [63:0] v);
    bit [63:0] cv;
    if (rd == 5'd0) return;
    // A result computed from a register that has not been written since reset has
    // no value the model knows: the core's is taken (in lockstep).
    if (src_unknown && core_value(rd, cv)) v = cv;
    x[rd] = v;
    x_known[rd] = 1'b1;
    cur.rd_valid = 1'b1;
    cur.rd = rd;
    cur.rd_data = v;
  endfunction

  // FP register write (f0 included).
  protected function void wr_f(bit [4:0] rd, bit [63:0] v);
    bit [63:0] cv;
    if (src_unknown && core_value(rd, cv)) v = cv;
    f[rd] = v;
    f_known[rd] = 1'b1;
    cur.rd_valid = 1'b1;
    cur.rd_fp = 1'b1;
    cur.rd = rd;
    cur.rd_data = v;
  endfunction

  // The core's write data for rd (an FP register when dest_fp), when the trace record
  // carries it.
  protected function bit core_value(bit [4:0] rd, output bit [63:0] v);
    v = '0;
    if (hint == null || (rd == 5'd0 && !dest_fp)) return 1'b0;
    if (!hint.rd_valid || hint.rd != rd || hint.rd_fp != dest_fp) return 1'b0;
    v = hint.rd_data;
    return 1'b1;
  endfunction

  // Test-finisher state: a write of the pass or fail value ends the run.
  function bit is_finished();
    return finished;
  endfunction

  function bit finished_with_pass();
    return finish_pass;
  endfunction

  function bit [15:0] get_finish_code();
    return finish_code;
  endfunction

  function void clear_reservation();
    resv_valid = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Execution of one instruction
  // ---------------------------------------------------------------------------
  function void execute(output wh_commit_rec rec, output wh_exc_t e);
    bit [31:0]   raw;
    bit [31:0]   insn;
    int unsigned ilen;
    bit          in_debug;
    in_debug = csr.debug_mode;
    cur = new();
    src_unknown = 1'b0;
    dest_fp = 1'b0;
    cur.pc = pc;
    cur.priv = csr.priv;
    exc = '{default: '0};
    csr.minstret_written = 1'b0;
    rec = cur;
    if (trigger(wh_model_trig::K_EXECUTE, pc)) begin
      cur.insn = fetch_bits_quiet();
    end else if (fetch(raw, ilen)) begin
      cur.insn = raw;
      if (ilen == 2) begin
        if (!wh_model_rvc::expand(raw[15:0], insn)) illegal();
      end else begin
        insn = raw;
      end
      if (!exc.exc) exec32(insn, ilen);
    end
    if (exc.exc || exc.debug_ebreak || exc.debug_trigger) begin
      cur.rd_valid = 1'b0;
      cur.rd_fp = 1'b0;
      csr.minstret_written = 1'b0;
    end else begin
      csr.retire_count(in_debug);
    end
    e = exc;
  endfunction

  // Sdtrig: checks the triggers for an execute address (the PC) or a load or store
  // virtual address; a firing trigger raises a breakpoint (tval = addr) or asks for a
  // debug-mode entry (exc.debug_trigger). Returns 1 when one fires. No trigger matches
  // in debug mode.
  protected function bit trigger(int kind, bit [63:0] addr);
    int fire;
    if (csr.debug_mode) return 1'b0;
    fire = csr.trig.fire(
        kind,
        addr,
        csr.priv,
        csr.mstatus[wh_model_csr::MS_MIE],
        cur.pc,
        kind != wh_model_trig::K_EXECUTE
    );
    case (fire)
      wh_model_trig::FIRE_DEBUG: exc.debug_trigger = 1'b1;
      wh_model_trig::FIRE_BREAKPOINT: raise(EXC_BREAKPOINT, addr);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // The instruction bits at pc for a record whose instruction did not execute (an
  // execute trigger), without faults or A/D updates; 0 when they cannot be read.
  protected function bit [31:0] fetch_bits_quiet();
    bit [63:0] pa;
    bit [63:0] cause;
    bit [15:0] lo;
    if (mmu.translate(pc, ACC_FETCH, 1'b0, pa, cause)) return 32'd0;
    if (wh_model_mmu::is_io(pa) && !mem.is_written(pa)) return 32'd0;
    lo = mem.read16(pa);
    if (lo[1:0] != 2'b11 || pc[11:0] == 12'hFFE) return {16'd0, lo};
    return {mem.read16(pa + 64'd2), lo};
  endfunction

  // Fetches the instruction at pc. Returns 0 with exc set on a fault.
  protected function bit fetch(output bit [31:0] raw, output int unsigned ilen);
    bit [63:0] pa0;
    bit [63:0] pa1;
    bit [63:0] cause;
    bit [15:0] lo;
    bit [15:0] hi;
    raw = '0;
    ilen = 2;
    if (mmu.translate(pc, ACC_FETCH, 1'b1, pa0, cause)) begin
      raise(cause, pc);
      return 1'b0;
    end
    if (!fetch_parcel(pa0, pc, 1'b0, lo)) return 1'b0;
    if (lo[1:0] != 2'b11) begin
      raw = {16'd0, lo};
      return 1'b1;
    end
    // A 32-bit instruction whose second half lies on the next page is translated
    // twice; a fault on the second half reports its address as tval.
    if (pc[11:0] == 12'hFFE) begin
      if (mmu.translate(pc + 64'd2, ACC_FETCH, 1'b1, pa1, cause)) begin
        raise(cause, pc + 64'd2);
        return 1'b0;
      end
    end else begin
      pa1 = pa0 + 64'd2;
      if (mmu.pa_fault(pa1)) begin
        raise(EXC_INSN_ACCESS, pc + 64'd2);
        return 1'b0;
      end
    end
    if (!fetch_parcel(pa1, pc + 64'd2, 1'b1, hi)) return 1'b0;
    raw = {hi, lo};
    ilen = 4;
    return 1'b1;
  endfunction

  // Reads one 16-bit parcel. Code in the I/O region (the debug ROM) is fetched from
  // the model's memory when the bench has loaded it there; otherwise its bits come
  // from the trace record in lockstep, and it is an access fault when running alone.
  protected function bit fetch_parcel(bit [63:0] pa, bit [63:0] va, bit upper, output bit [15:0] p);
    p = '0;
    if (wh_model_mmu::is_io(pa) && !mem.is_written(pa)) begin
      if (hint != null) begin
        p = upper ? hint.insn[31:16] : hint.insn[15:0];
        return 1'b1;
      end
      if (lockstep) begin
        exc.exc = 1'b1;
        exc.unknown = 1'b1;
        return 1'b0;
      end
      raise(EXC_INSN_ACCESS, va);
      return 1'b0;
    end
    p = mem.read16(pa);
    return 1'b1;
  endfunction

  protected function void exec32(bit [31:0] insn, int unsigned ilen);
    bit [6:0]  opc;
    bit [4:0]  rd;
    bit [4:0]  rs1;
    bit [4:0]  rs2;
    bit [2:0]  f3;
    bit [6:0]  f7;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] imm_i;
    bit [63:0] imm_s;
    bit [63:0] imm_b;
    bit [63:0] imm_u;
    bit [63:0] imm_j;
    bit [63:0] npc;
    bit [63:0] t;
    bit [63:0] v;
    bit        taken;
    opc = insn[6:0];
    rd = insn[11:7];
    f3 = insn[14:12];
    rs1 = insn[19:15];
    rs2 = insn[24:20];
    src_unknown = (!(opc inside {OPC_LUI, OPC_AUIPC, OPC_JAL}) && !x_known[rs1] &&
                   !(opc == OPC_SYSTEM && f3[2])) ||
        (opc inside {OPC_OP, OPC_OP_32, OPC_STORE, OPC_BRANCH, OPC_AMO} && !x_known[rs2]);
    f7 = insn[31:25];
    a = x[rs1];
    b = x[rs2];
    imm_i = {{52{insn[31]}}, insn[31:20]};
    imm_s = {{52{insn[31]}}, insn[31:25], insn[11:7]};
    imm_b = {{51{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
    imm_u = {{32{insn[31]}}, insn[31:12], 12'd0};
    imm_j = {{43{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
    npc = pc + 64'(ilen);
    case (opc)
      OPC_LUI: wr(rd, imm_u);
      OPC_AUIPC: wr(rd, pc + imm_u);
      OPC_JAL: begin
        wr(rd, npc);
        npc = pc + imm_j;
      end
      OPC_JALR: begin
        if (f3 != 3'b000) begin
          illegal();
        end else begin
          t = (a + imm_i) & ~64'd1;
          wr(rd, npc);
          npc = t;
        end
      end
      OPC_BRANCH: begin
        case (f3)
          3'b000: taken = (a == b);
          3'b001: taken = (a != b);
          3'b100: taken = ($signed(a) < $signed(b));
          3'b101: taken = ($signed(a) >= $signed(b));
          3'b110: taken = (a < b);
          3'b111: taken = (a >= b);
          default: begin
            taken = 1'b0;
            illegal();
          end
        endcase
        if (taken) npc = pc + imm_b;
      end
      OPC_LOAD: begin
        if (f3 == 3'b111) illegal();
        else if (do_load(a + imm_i, 1 << f3[1:0], !f3[2], rd, v)) wr(rd, v);
      end
      OPC_STORE: begin
        if (f3[2]) illegal();
        else void'(do_store(a + imm_s, b, 1 << f3[1:0]));
      end
      OPC_OP_IMM: exec_op_imm(insn[31:20], rd, f3, a);
      OPC_OP_IMM_32: exec_op_imm_32(insn[31:20], rd, f3, a[31:0]);
      OPC_OP: exec_op(rd, f3, f7, a, b);
      OPC_OP_32: exec_op_32(rd, f3, f7, a[31:0], b[31:0]);
      OPC_MISC_MEM: begin
        // FENCE (any fm/pred/succ, reserved fields ignored) and FENCE.I have no
        // effect on the model: it has no caches and fetches from memory every time.
        if (f3 != 3'b000 && f3 != 3'b001) illegal();
      end
      OPC_AMO: exec_amo(insn[31:27], rd, rs2, f3, a, b);
      OPC_SYSTEM: exec_system(insn, rd, rs1, f3, a, npc);
      default: begin
        if (wh_model_fpu::is_fp_opcode(opc)) exec_fp(insn);
        else illegal();
      end
    endcase
    if (!exc.exc && !exc.debug_ebreak && !exc.debug_trigger) pc = npc;
  endfunction

  // i12 is instruction bits 31:20 (immediate, or funct6 and shift amount).
  protected function void exec_op_imm(bit [11:0] i12, bit [4:0] rd, bit [2:0] f3, bit [63:0] a);
    bit [5:0]  sh;
    bit [63:0] imm;
    sh = i12[5:0];
    imm = {{52{i12[11]}}, i12};
    case (f3)
      3'b000: wr(rd, a + imm);
      3'b010: wr(rd, {63'd0, $signed(a) < $signed(imm)});
      3'b011: wr(rd, {63'd0, a < imm});
      3'b100: wr(rd, a ^ imm);
      3'b110: wr(rd, a | imm);
      3'b111: wr(rd, a & imm);
      3'b001: begin
        if (i12[11:6] != 6'b000000) illegal();
        else wr(rd, a << sh);
      end
      default: begin
        if (i12[11:6] == 6'b000000) wr(rd, a >> sh);
        else if (i12[11:6] == 6'b010000) wr(rd, $unsigned($signed(a) >>> sh));
        else illegal();
      end
    endcase
  endfunction

  // RV64 word shifts: instruction bit 25 (shamt[5]) set is reserved.
  protected function void exec_op_imm_32(bit [11:0] i12, bit [4:0] rd, bit [2:0] f3, bit [31:0] w);
    bit [4:0]  sh;
    bit [31:0] imm;
    sh = i12[4:0];
    imm = {{20{i12[11]}}, i12};
    case (f3)
      3'b000: wr(rd, wh_model_alu::sext32(w + imm));
      3'b001: begin
        if (i12[11:5] != 7'b0000000) illegal();
        else wr(rd, wh_model_alu::sext32(w << sh));
      end
      3'b101: begin
        if (i12[11:5] == 7'b0000000) begin
          wr(rd, wh_model_alu::sext32(w >> sh));
        end else if (i12[11:5] == 7'b0100000) begin
          wr(rd, wh_model_alu::sext32($unsigned($signed(w) >>> sh)));
        end else begin
          illegal();
        end
      end
      default: illegal();
    endcase
  endfunction

  protected function void exec_op(bit [4:0] rd, bit [2:0] f3, bit [6:0] f7, bit [63:0] a,
                                  bit [63:0] b);
    bit [127:0] p;
    case (f7)
      7'b0000000: begin
        case (f3)
          3'b000: wr(rd, a + b);
          3'b001: wr(rd, a << b[5:0]);
          3'b010: wr(rd, {63'd0, $signed(a) < $signed(b)});
          3'b011: wr(rd, {63'd0, a < b});
          3'b100: wr(rd, a ^ b);
          3'b101: wr(rd, a >> b[5:0]);
          3'b110: wr(rd, a | b);
          default: wr(rd, a & b);
        endcase
      end
      7'b0100000: begin
        if (f3 == 3'b000) wr(rd, a - b);
        else if (f3 == 3'b101) wr(rd, $unsigned($signed(a) >>> b[5:0]));
        else illegal();
      end
      7'b0000001: begin
        case (f3)
          3'b000: wr(rd, a * b);
          3'b001: begin
            // The low 128 bits of the product of the sign-extended operands.
            p = {{64{a[63]}}, a} * {{64{b[63]}}, b};
            wr(rd, 64'(p >> 64));
          end
          3'b010: begin
            p = {{64{a[63]}}, a} * {64'd0, b};
            wr(rd, 64'(p >> 64));
          end
          3'b011: begin
            p = {64'd0, a} * {64'd0, b};
            wr(rd, 64'(p >> 64));
          end
          3'b100: wr(rd, wh_model_alu::div_s64(a, b));
          3'b101: wr(rd, (b == 64'd0) ? '1 : a / b);
          3'b110: wr(rd, wh_model_alu::rem_s64(a, b));
          default: wr(rd, (b == 64'd0) ? a : a % b);
        endcase
      end
      default: illegal();
    endcase
  endfunction

  protected function void exec_op_32(bit [4:0] rd, bit [2:0] f3, bit [6:0] f7, bit [31:0] wa,
                                     bit [31:0] wb);
    case ({
      f7, f3
    })
      {7'b0000000, 3'b000} : wr(rd, wh_model_alu::sext32(wa + wb));
      {7'b0100000, 3'b000} : wr(rd, wh_model_alu::sext32(wa - wb));
      {7'b0000000, 3'b001} : wr(rd, wh_model_alu::sext32(wa << wb[4:0]));
      {7'b0000000, 3'b101} : wr(rd, wh_model_alu::sext32(wa >> wb[4:0]));
      {7'b0100000, 3'b101} : wr(rd, wh_model_alu::sext32($unsigned($signed(wa) >>> wb[4:0])));
      {7'b0000001, 3'b000} : wr(rd, wh_model_alu::sext32(wa * wb));
      {7'b0000001, 3'b100} : wr(rd, wh_model_alu::sext32(wh_model_alu::div_s32(wa, wb)));
      {7'b0000001, 3'b101} : wr(rd, wh_model_alu::sext32((wb == 32'd0) ? '1 : wa / wb));
      {7'b0000001, 3'b110} : wr(rd, wh_model_alu::sext32(wh_model_alu::rem_s32(wa, wb)));
      {7'b0000001, 3'b111} : wr(rd, wh_model_alu::sext32((wb == 32'd0) ? wa : wa % wb));
      default: illegal();
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // F and D
  // ---------------------------------------------------------------------------
  // An F or D instruction: illegal while FS is Off or for a reserved encoding or
  // rounding mode; on retirement its flags accrue into fflags and, unless it writes no
  // FP register and raises no flag (FSW, FSD, FMV.X.W, FMV.X.D, FCLASS), FS becomes Dirty.
  protected function void exec_fp(bit [31:0] insn);
    wh_fp_insn_t d;
    bit [63:0]   v;
    bit [4:0]    fl;
    if (csr.fs_off() || !wh_model_fpu::decode(insn, csr.frm, d)) begin
      illegal();
      return;
    end
    src_unknown = (d.rs1_int && !x_known[d.rs1]) || (d.rs1_fp && !f_known[d.rs1]) ||
        (d.rs2_fp && !f_known[d.rs2]) || (d.rs3_fp && !f_known[d.rs3]);
    dest_fp = d.rd_fp;
    if (d.op == FPO_LOAD) begin
      if (!do_load(x[d.rs1] + d.imm, d.size, 1'b0, d.rd, v)) return;
      wr_f(d.rd, wh_model_fpu::box(d.dbl, v));
    end else if (d.op == FPO_STORE) begin
      if (!do_store(x[d.rs1] + d.imm, f[d.rs2], d.size)) return;
      if (!f_known[d.rs2] && !cur.mem_io) mark_unknown(cur.mem_paddr, d.size);
    end else begin
      v = wh_model_fpu::compute(d, f[d.rs1], f[d.rs2], f[d.rs3], x[d.rs1], fl);
      if (d.rd_fp) wr_f(d.rd, v);
      else wr(d.rd, v);
      csr.accrue_fflags(fl);
      if (src_unknown) csr.fflags_unknown = 1'b1;
    end
    if (d.dirty) csr.set_fs_dirty();
  endfunction

  // Byte mask of an aligned access of size bytes at pa within its doubleword.
  /* verilator lint_off UNUSEDSIGNAL */
  protected static function bit [7:0] byte_mask(bit [63:0] pa, int unsigned size);
    return 8'((16'd1 << size) - 16'd1) << pa[2:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  protected function void mark_unknown(bit [63:0] pa, int unsigned size);
    if (!unknown_mem.exists(pa >> 3)) unknown_mem[pa>>3] = '0;
    unknown_mem[pa>>3] |= byte_mask(pa, size);
  endfunction

  protected function void forget_unknown(bit [63:0] pa, int unsigned size);
    if (!unknown_mem.exists(pa >> 3)) return;
    unknown_mem[pa>>3] &= ~byte_mask(pa, size);
    if (unknown_mem[pa>>3] == '0) unknown_mem.delete(pa >> 3);
  endfunction

  protected function bit is_unknown(bit [63:0] pa, int unsigned size);
    if (!unknown_mem.exists(pa >> 3)) return 1'b0;
    return (unknown_mem[pa>>3] & byte_mask(pa, size)) != '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Loads, stores, AMOs
  // ---------------------------------------------------------------------------
  protected function void note_access(bit [63:0] va, bit [63:0] pa, int unsigned size, bit write,
                                      bit [63:0] wdata);
    cur.mem_valid = 1'b1;
    cur.mem_write = write;
    cur.mem_io = wh_model_mmu::is_io(pa);
    cur.mem_vaddr = va;
    cur.mem_paddr = pa;
    cur.mem_size = size;
    cur.mem_wdata = wdata;
  endfunction

  protected function bit do_load(bit [63:0] va, int unsigned size, bit sign, bit [4:0] rd,
                                 output bit [63:0] v);
    bit [63:0] pa;
    bit [63:0] cause;
    bit [63:0] raw;
    v = '0;
    if (trigger(wh_model_trig::K_LOAD, va)) return 1'b0;
    if ((va & 64'(size - 1)) != 64'd0) begin
      raise(EXC_LOAD_MISALIGNED, va);
      return 1'b0;
    end
    if (mmu.translate(va, ACC_LOAD, 1'b1, pa, cause)) begin
      raise(cause, va);
      return 1'b0;
    end
    note_access(va, pa, size, 1'b0, 64'd0);
    if (wh_model_mmu::is_io(pa)) begin
      // I/O is not modeled: the value is the core's (0 when running alone); the
      // model applies its own extension so that a wrong extension is still seen.
      if (!core_value(rd, raw)) raw = 64'd0;
    end else begin
      raw = mem.read(pa, size);
      // Bytes stored from an FP register the model does not know: the core's value.
      if (is_unknown(pa, size) && core_value(rd, raw)) begin
        raw = wh_model_alu::extend(raw, size, 1'b0);
        mem.write(pa, raw, size);
        forget_unknown(pa, size);
      end
      if (accept_speculative_a_bit) raw = speculative_a_bit(pa, size, sign, rd, raw);
    end
    v = wh_model_alu::extend(raw, size, sign);
    return 1'b1;
  endfunction

  // The core's page walker may set a PTE's A bit for a speculative access that the
  // model never makes (the privileged architecture allows it for A, not for D). A
  // load that reads such a PTE then sees A = 1 where the model has A = 0: when the
  // core's value differs from the model's only in the A bit of a valid PTE with A
  // clear, the model takes the core's value and sets A in its memory.
  protected function bit [63:0] speculative_a_bit(bit [63:0] pa, int unsigned size, bit sign,
                                                  bit [4:0] rd, bit [63:0] raw);
    bit [63:0] word;
    bit [63:0] cv;
    if (!core_value(rd, cv) || pa[2:0] != 3'd0) return raw;
    word = mem.read(pa, 8);
    if (!word[0] || word[6]) return raw;
    if (cv != wh_model_alu::extend(raw | 64'h40, size, sign)) return raw;
    mem.write(pa, word | 64'h40, 8);
    n_speculative_a_bits++;
    return raw | 64'h40;
  endfunction

  protected function bit do_store(bit [63:0] va, bit [63:0] data, int unsigned size);
    bit [63:0] pa;
    bit [63:0] cause;
    bit [63:0] d;
    if (trigger(wh_model_trig::K_STORE, va)) return 1'b0;
    if ((va & 64'(size - 1)) != 64'd0) begin
      raise(EXC_STORE_MISALIGNED, va);
      return 1'b0;
    end
    if (mmu.translate(va, ACC_STORE, 1'b1, pa, cause)) begin
      raise(cause, va);
      return 1'b0;
    end
    d = wh_model_alu::extend(data, size, 1'b0);
    note_access(va, pa, size, 1'b1, d);
    if (wh_model_mmu::is_io(pa)) begin
      io_store(pa, d[31:0], size);
    end else begin
      mem.write(pa, d, size);
      forget_unknown(pa, size);
    end
    return 1'b1;
  endfunction

  // I/O stores are accepted and not stored; the test finisher ends the run.
  protected function void io_store(bit [63:0] pa, bit [31:0] d, int unsigned size);
    if (pa == TEST_FINISHER_ADDR && size >= 4) begin
      if (d[15:0] == FINISHER_PASS) begin
        finished = 1'b1;
        finish_pass = 1'b1;
        finish_code = 16'd0;
      end else if (d[15:0] == FINISHER_FAIL) begin
        finished = 1'b1;
        finish_pass = 1'b0;
        finish_code = d[31:16];
      end
    end
  endfunction

  protected function void exec_amo(bit [4:0] f5, bit [4:0] rd, bit [4:0] rs2, bit [2:0] f3,
                                   bit [63:0] va, bit [63:0] b);
    int unsigned size;
    bit [63:0]   pa;
    bit [63:0]   cause;
    bit [63:0]   old;
    bit [63:0]   res;
    bit [63:0]   core_rd;
    bit          ok;
    if (f3 != 3'b010 && f3 != 3'b011) begin
      illegal();
      return;
    end
    size = (f3 == 3'b010) ? 4 : 8;
    if (f5 == 5'b00010 && rs2 == 5'd0 && trigger(wh_model_trig::K_LOAD, va)) return;
    if (f5 == 5'b00011 && trigger(wh_model_trig::K_STORE, va)) return;
    if (!(f5 inside {5'b00010, 5'b00011}) && trigger(wh_model_trig::K_AMO, va)) return;
    case (f5)
      5'b00010: begin  // LR
        if (rs2 != 5'd0) begin
          illegal();
          return;
        end
        if ((va & 64'(size - 1)) != 64'd0) begin
          raise(EXC_LOAD_MISALIGNED, va);
          return;
        end
        if (mmu.translate(va, ACC_LOAD, 1'b1, pa, cause)) begin
          raise(cause, va);
          return;
        end
        if (wh_model_mmu::is_io(pa)) begin
          raise(EXC_LOAD_ACCESS, va);
          return;
        end
        note_access(va, pa, size, 1'b0, 64'd0);
        old = mem.read(pa, size);
        resv_valid = 1'b1;
        resv_block = pa >> RESV_BLOCK_SHIFT;
        wr(rd, wh_model_alu::extend(old, size, 1'b1));
      end
      5'b00011: begin  // SC
        if ((va & 64'(size - 1)) != 64'd0) begin
          raise(EXC_STORE_MISALIGNED, va);
          return;
        end
        if (mmu.translate(va, ACC_STORE, 1'b0, pa, cause)) begin
          raise(cause, va);
          return;
        end
        if (wh_model_mmu::is_io(pa)) begin
          raise(EXC_STORE_ACCESS, va);
          return;
        end
        ok = resv_valid && (resv_block == (pa >> RESV_BLOCK_SHIFT));
        resv_valid = 1'b0;
        // The core loses a reservation when its line leaves the D-cache, an event the
        // model does not see; the architecture lets such an SC fail, so a failure the
        // core reports is followed (a success the model does not expect still differs)
        if (ok && core_value(rd, core_rd) && core_rd != 64'd0) ok = 1'b0;
        if (ok) begin
          // Same mapping as just checked; this pass writes the A/D bits.
          void'(mmu.translate(va, ACC_STORE, 1'b1, pa, cause));
          res = wh_model_alu::extend(b, size, 1'b0);
          note_access(va, pa, size, 1'b1, res);
          mem.write(pa, res, size);
        end
        wr(rd, ok ? 64'd0 : 64'd1);
      end
      5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000, 5'b10000, 5'b10100, 5'b11000,
          5'b11100: begin
        if ((va & 64'(size - 1)) != 64'd0) begin
          raise(EXC_STORE_MISALIGNED, va);
          return;
        end
        if (mmu.translate(va, ACC_STORE, 1'b1, pa, cause)) begin
          raise(cause, va);
          return;
        end
        if (wh_model_mmu::is_io(pa)) begin
          raise(EXC_STORE_ACCESS, va);
          return;
        end
        old = mem.read(pa, size);
        res = wh_model_alu::amo_op(f5, old, b, size);
        note_access(va, pa, size, 1'b1, res);
        mem.write(pa, res, size);
        wr(rd, wh_model_alu::extend(old, size, 1'b1));
      end
      default: illegal();
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // SYSTEM
  // ---------------------------------------------------------------------------
  protected function void exec_system(bit [31:0] insn, bit [4:0] rd, bit [4:0] rs1, bit [2:0] f3,
                                      bit [63:0] a, inout bit [63:0] npc);
    if (f3 == 3'b100) begin
      illegal();
      return;
    end
    if (f3 != 3'b000) begin
      exec_csr(insn[31:20], rd, rs1, f3, a);
      return;
    end
    case (insn)
      INSN_ECALL: begin
        case (csr.priv)
          PRV_U: raise(EXC_ECALL_U, 64'd0);
          PRV_S: raise(EXC_ECALL_S, 64'd0);
          default: raise(EXC_ECALL_M, 64'd0);
        endcase
      end
      INSN_EBREAK: begin
        // tval of a breakpoint is the pc of the ebreak.
        if (csr.debug_mode || csr.ebreak_enters_debug()) exc.debug_ebreak = 1'b1;
        else raise(EXC_BREAKPOINT, pc);
      end
      INSN_SRET: begin
        if (csr.priv == PRV_U || (csr.priv == PRV_S && csr.mstatus[wh_model_csr::MS_TSR])) begin
          illegal();
        end else begin
          npc = csr.do_sret();
        end
      end
      INSN_MRET: begin
        if (csr.priv != PRV_M) begin
          illegal();
        end else begin
          npc = csr.do_mret();
        end
      end
      INSN_WFI: begin
        // WFI retires as a no-op; in U mode, and in S mode with TW set, it is illegal.
        if (csr.priv == PRV_U || (csr.priv == PRV_S && csr.mstatus[wh_model_csr::MS_TW])) illegal();
      end
      INSN_DRET: begin
        if (!csr.debug_mode) begin
          illegal();
        end else begin
          npc = csr.do_dret();
        end
      end
      default: begin
        // SFENCE.VMA: the model has no TLB, only the privilege checks apply.
        if (insn[31:25] != 7'b0001001 || rd != 5'd0) illegal();
        else if (csr.priv == PRV_U) illegal();
        else if (csr.priv == PRV_S && csr.mstatus[wh_model_csr::MS_TVM]) illegal();
      end
    endcase
  endfunction

  protected function void exec_csr(bit [11:0] addr, bit [4:0] rd, bit [4:0] rs1, bit [2:0] f3,
                                   bit [63:0] a);
    bit [63:0] src;
    bit [63:0] old;
    bit [63:0] base;
    bit [63:0] nv;
    bit        do_write;
    bit        do_read;
    bit        keep_unknown;
    src = f3[2] ? {59'd0, rs1} : a;
    do_write = (f3[1:0] == 2'b01) || (rs1 != 5'd0);
    do_read = (f3[1:0] != 2'b01) || (rd != 5'd0);
    if (!csr.access_ok(addr, do_write)) begin
      illegal();
      return;
    end
    old = do_read ? csr_read_value(addr, rd) : 64'd0;
    // CSRRS/CSRRC modify the software-written SEIP, not the value OR-ed with the input.
    base = old;
    if (addr == CSR_MIP || addr == CSR_SIP) begin
      base[IRQ_SEI] = csr.mip_sw[IRQ_SEI] & ((addr == CSR_MIP) | csr.mideleg[IRQ_SEI]);
    end
    case (f3[1:0])
      2'b01: nv = src;
      2'b10: nv = base | src;
      default: nv = base & ~src;
    endcase
    // A CSRRS/CSRRC of a register that the core does not reset and that nothing has
    // written, without its old value in the trace (rd = x0), leaves a value the model
    // cannot know: the register stays unwritten, so its next read takes the core's.
    if (do_write && f3[1:0] != 2'b01 && csr.is_unwritten(addr) && rd == 5'd0) do_write = 1'b0;
    // The same for a write from a register not written since reset (the debug ROM
    // saving s0 at a halt before the program has set s0).
    if (do_write && !f3[2] && !x_known[rs1] && csr.is_data_register(addr)) begin
      csr.unwritten[addr] = 1'b1;
      do_write = 1'b0;
    end
    // A set or clear of flags the model does not know, without a read, leaves them unknown.
    keep_unknown = !csr.fflags_known() && f3[1:0] != 2'b01 &&
        (addr == CSR_FFLAGS || addr == CSR_FCSR);
    if (do_write) csr.write(addr, nv);
    if (keep_unknown) csr.fflags_unknown = 1'b1;
    wr(rd, old);
  endfunction

  // Value a CSR instruction reads into rd. In lockstep the values the model does not
  // predict are taken from the trace, with the checks that remain possible.
  protected function bit [63:0] csr_read_value(bit [11:0] addr, bit [4:0] rd);
    bit [63:0] v;
    bit [63:0] cv;
    bit [63:0] m_any;
    bit [63:0] m_all;
    bit [63:0] loose;
    v = csr.read(addr, 1'b0);
    if (!core_value(rd, cv)) return v;
    if (csr.is_unpredicted_counter(addr)) return cv;
    if ((addr == CSR_FFLAGS || addr == CSR_FCSR) && !csr.fflags_known()) begin
      // Flags accrued from FP registers not written since reset: the core's.
      csr.fflags = cv[4:0];
      csr.fflags_unknown = 1'b0;
      return csr.read(addr, 1'b0);
    end
    if (csr.is_unwritten(addr)) begin
      // Not reset in the core: its first value is the core's.
      csr.write(addr, cv);
      return cv;
    end
    case (addr)
      CSR_TIME: begin
        if (cv < last_time_read) begin
          notes.push_back($sformatf(
                          "time read 0x%016h is below the previous read 0x%016h", cv, last_time_read
                          ));
        end
        if (csr.time_above_mtime(cv)) begin
          notes.push_back($sformatf(
                          "time read 0x%016h is above the bench's mtime 0x%016h", cv, csr.mtime));
        end
        last_time_read = cv;
        return cv;
      end
      CSR_MWHBUSERR: begin
        // Write-back bus errors are asynchronous to the program: the status is the core's.
        csr.mwhbuserr = cv;
        return cv;
      end
      CSR_MIP, CSR_SIP: begin
        // Bits driven by the interrupt inputs may be either level seen within the
        // synchronizer history; MBEI follows the core's mwhbuserr. LCOFIP may have been
        // set by a counter overflow (the model does not predict counters): a 1 the
        // model does not have is taken as the hardware's.
        if (cv[IRQ_LCOFI] && (addr == CSR_MIP || csr.mideleg[IRQ_LCOFI]))
          csr.mip_sw[IRQ_LCOFI] = 1'b1;
        m_any = csr.mip_value(csr.irq_levels_any());
        m_all = csr.mip_value(csr.irq_levels_all());
        loose = (m_any ^ m_all) | (64'd1 << IRQ_MBEI);
        if (addr == CSR_SIP) begin
          m_all &= csr.mideleg;
          loose &= csr.mideleg;
        end
        if (((cv ^ m_all) & ~loose) == 64'd0) return (m_all & ~loose) | (cv & loose);
        return v;
      end
      CSR_SCOUNTOVF: begin
        // The OF bits are set by counter overflows: a 1 the model does not have is
        // the hardware's (bits it may not show stay checked).
        for (int i = HPM_FIRST; i <= HPM_LAST; i++) begin
          if (cv[i] && !v[i] && (csr.priv != PRV_S || csr.debug_mode || csr.mcounteren[i])) begin
            csr.mhpmevent[i][63] = 1'b1;
          end
        end
        return csr.scountovf();
      end
      default: begin
        if (addr >= CSR_MHPMEVENT3 && addr <= CSR_MHPMEVENT3 + 12'(HPM_LAST - HPM_FIRST) &&
            cv[63] && !v[63]) begin
          // OF set by an overflow
          csr.mhpmevent[addr[4:0]][63] = 1'b1;
          return csr.read(addr, 1'b0);
        end
        return v;
      end
    endcase
  endfunction

  // True when the instruction at pc is EBREAK or C.EBREAK. Translation is checked
  // without writing A/D bits; a fault or code in the I/O region answers 0.
  function bit next_is_ebreak();
    bit [63:0] pa;
    bit [63:0] cause;
    bit [15:0] w;
    if (mmu.translate(pc, ACC_FETCH, 1'b0, pa, cause)) return 1'b0;
    if (wh_model_mmu::is_io(pa)) return 1'b0;
    w = mem.read16(pa);
    if (w == 16'h9002) return 1'b1;
    if (w != INSN_EBREAK[15:0]) return 1'b0;
    if (pc[11:0] == 12'hFFE) begin
      if (mmu.translate(pc + 64'd2, ACC_FETCH, 1'b0, pa, cause)) return 1'b0;
    end else begin
      pa = pa + 64'd2;
    end
    w = mem.read16(pa);
    return (w == INSN_EBREAK[31:16]) && (cause == 64'd0);
  endfunction

  // ---------------------------------------------------------------------------
  // Traps
  // ---------------------------------------------------------------------------
  // Takes an exception or interrupt at the current pc.
  function void take_trap(bit is_irq, bit [63:0] code, bit [63:0] tval);
    clear_reservation();
    if (csr.debug_mode) begin
      // An exception in debug mode jumps to the debug ROM's exception address and
      // updates no CSR.
      pc = dm_exception_addr;
      return;
    end
    pc = csr.trap_enter(is_irq, code, tval, pc);
  endfunction

  // Enters debug mode with dcsr.cause dcause; dpc is the current pc.
  function void enter_debug(bit [2:0] dcause);
    clear_reservation();
    if (csr.debug_mode) begin
      pc = dm_halt_addr;  // ebreak in debug mode: back to the halt loop, no CSR update
      return;
    end
    csr.debug_enter(dcause, pc);
    pc = dm_halt_addr;
  endfunction
endclass
