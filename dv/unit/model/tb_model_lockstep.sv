// tb_model_lockstep: unit test of the reference model's lockstep checking API
// (wh_model.step_check, take_trap) with the model itself as the "core": a producer
// model runs a small machine-mode program alone and a checker model is stepped with
// its records, as the top-level scoreboard steps it with the trace. The program (built
// in memory by the bench's instruction encoders) reads an I/O register with lb, enables
// the machine timer interrupt, runs a counting loop, takes an ecall, loads a PTE-like
// doubleword (V, R, W, X set; A and D clear) and reads mcycle.
// Clean runs that must be accepted: the plain run; a halt request followed by
// debug-ROM code (csrr s0, dcsr; dret) whose bits come only from the records; a halt
// request followed by an ebreak of debug-ROM code and dret; the PTE-like load seen with
// its A bit set (a speculative A-bit update, which the model accepts).
// Planted corruptions that must be reported: a changed write value, a changed pc, a
// changed trap cause, an interrupt taken while not pending, a zero-extended lb value
// (the model applies its own extension to I/O load data), an ecall reported as
// retired, a pending and enabled interrupt left untaken for too long, an exception of
// debug-ROM code without the debug flag, and the PTE-like load seen with its D bit set.
// Each run is bounded to 20,000 steps (the watchdog of this untimed test).
module tb_model_lockstep;
  import wh_model_pkg::*;

  `include "wh_tb_rv_asm.sv"

  localparam bit [63:0] CODE = 64'h8000_0000;
  localparam bit [63:0] PTEW = 64'h8000_1000;
  localparam int MAX_STEPS = 20000;

  bit [31:0] prog[$];

  // The program (see the header), as words at CODE; the handler follows the code.
  function automatic void build_program();
    int handler;
    int irq;
    int loop;
    prog.delete();
    // Word indices of the labels, fixed by the layout below.
    handler = 25;
    irq = 31;
    prog.push_back(wh_tb_rv_asm::auipc(5'd5, 20'd0));  // 0  la t0, handler
    prog.push_back(wh_tb_rv_asm::addi(5'd5, 5'd5, 12'(4 * handler)));  // 1
    prog.push_back(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h305, 5'd5));  // 2  csrw mtvec, t0
    prog.push_back(wh_tb_rv_asm::addi(5'd10, 5'd0, 12'd0));  // 3  li a0, 0
    prog.push_back(wh_tb_rv_asm::lui(5'd6, 20'h10000));  // 4  li t1, 0x10000000
    prog.push_back(wh_tb_rv_asm::load(3'd0, 5'd12, 5'd6, 12'd5));  // 5  lb a2, 5(t1)
    prog.push_back(wh_tb_rv_asm::addi(5'd5, 5'd0, 12'h80));  // 6  li t0, 0x80
    prog.push_back(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h304, 5'd5));  // 7  csrw mie, t0
    prog.push_back(wh_tb_rv_asm::csr(3'd6, 5'd0, 12'h300, 5'd8));  // 8  csrsi mstatus, 8
    loop = 9;
    prog.push_back(wh_tb_rv_asm::addi(5'd10, 5'd10, 12'd1));  // 9  loop: addi a0, a0, 1
    prog.push_back(wh_tb_rv_asm::addi(5'd7, 5'd0, 12'd2000));  // 10 li t2, 2000
    prog.push_back(wh_tb_rv_asm::b_type(3'd4, 5'd10, 5'd7, 13'(4 * (loop - 11))));  // 11 blt
    prog.push_back(wh_tb_rv_asm::ecall());  // 12
    prog.push_back(wh_tb_rv_asm::lui(5'd5, 20'h80001));  // 13 t0 = PTEW (sign-extended)
    prog.push_back(wh_tb_rv_asm::slli(5'd5, 5'd5, 6'd32));  // 14
    prog.push_back(wh_tb_rv_asm::i_type(7'h13, 3'd5, 5'd5, 5'd5, 12'd32));  // 15 srli
    prog.push_back(wh_tb_rv_asm::load(3'd3, 5'd14, 5'd5, 12'd0));  // 16 ld a4, 0(t0)
    prog.push_back(wh_tb_rv_asm::csr(3'd2, 5'd13, 12'hB00, 5'd0));  // 17 csrr a3, mcycle
    prog.push_back(wh_tb_rv_asm::lui(5'd5, 20'h00100));  // 18 li t0, finisher
    prog.push_back(wh_tb_rv_asm::lui(5'd6, 20'h5));  // 19 li t1, 0x5555
    prog.push_back(wh_tb_rv_asm::addi(5'd6, 5'd6, 12'h555));  // 20
    prog.push_back(wh_tb_rv_asm::store(3'd2, 5'd5, 5'd6, 12'd0));  // 21 sw t1, 0(t0)
    prog.push_back(wh_tb_rv_asm::jal(5'd0, 21'd0));  // 22 j .
    prog.push_back(32'h0000_0013);  // 23 nop
    prog.push_back(32'h0000_0013);  // 24 nop
    // handler (25)
    prog.push_back(wh_tb_rv_asm::csr(3'd2, 5'd28, 12'h342, 5'd0));  // 25 csrr t3, mcause
    prog.push_back(wh_tb_rv_asm::b_type(3'd4, 5'd28, 5'd0, 13'(4 * (irq - 26))));  // 26 bltz
    prog.push_back(wh_tb_rv_asm::csr(3'd2, 5'd28, 12'h341, 5'd0));  // 27 csrr t3, mepc
    prog.push_back(wh_tb_rv_asm::addi(5'd28, 5'd28, 12'd4));  // 28
    prog.push_back(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h341, 5'd28));  // 29 csrw mepc, t3
    prog.push_back(wh_tb_rv_asm::mret());  // 30
    // irq (31)
    prog.push_back(wh_tb_rv_asm::csr(3'd1, 5'd0, 12'h304, 5'd0));  // 31 csrw mie, zero
    prog.push_back(wh_tb_rv_asm::addi(5'd15, 5'd0, 12'd1));  // 32 li a5, 1
    prog.push_back(wh_tb_rv_asm::mret());  // 33
  endfunction

  function automatic void load_program(wh_model m);
    foreach (prog[i]) m.write_mem(CODE + 64'(4 * i), 64'(prog[i]), 4);
    m.write_mem(PTEW, 64'h0000_0000_2000_0C0F, 8);
  endfunction

  // Runs one scenario; returns the number of errors the checker reported.
  // kind: 0 clean; 1 write value changed at step 30; 2 pc changed at step 30; 3 trap
  // cause changed; 4 interrupt taken while not pending; 5 lb value zero-extended; 6 ecall
  // reported as retired; 7 interrupt never taken by the "core"; 8 halt request, ROM
  // csrr and dret; 9 halt request, ROM ebreak, dret; 10 halt request, ROM exception
  // without the debug flag; 11 PTE-like load with A set; 12 with D set.
  function automatic int run(int kind);
    wh_model      a;
    wh_model      b;
    wh_commit_rec rec;
    wh_trap_rec   trap;
    string        err;
    int           step;
    a = new();
    b = new();
    a.reset(CODE, 0);
    b.reset(CODE, 0);
    load_program(a);
    load_program(b);
    for (step = 0; step < MAX_STEPS && !a.finished(); step++) begin
      // The interrupt inputs are given once per step, as the scoreboard does per cycle.
      a.set_irq(0, 0, step >= 200 && kind != 4 && kind != 7, 0);
      b.set_irq(0, 0, step >= 200 && kind != 4, 0);
      if (step == 200 && kind == 4) begin
        trap = new();
        trap.interrupt = 1;
        trap.cause = 64'h8000_0000_0000_0007;
        trap.epc = b.get_pc();
        trap.priv = 3;
        void'(b.take_trap(trap, err));
        $display("kind %0d: %s", kind, err);
        return err != "" ? 1 : 0;
      end
      if ((kind == 9 || kind == 10) && step == 100) begin
        trap = new();
        trap.debug = 1;
        trap.cause = 64'd3;
        trap.epc = b.get_pc();
        trap.priv = 3;
        void'(b.take_trap(trap, err));
        if (err != "") begin
          $display("kind %0d entry: %s", kind, err);
          return 1;
        end
        trap = new();
        trap.debug = (kind == 9);
        trap.cause = (kind == 9) ? 64'd3 : 64'd2;
        trap.epc = 64'h800;
        trap.priv = 3;
        void'(b.take_trap(trap, err));
        if (err != "") begin
          $display("kind %0d: %s", kind, err);
          return 1;
        end
        if (b.get_pc() != 64'h800) begin
          $display("kind 9: pc 0x%0h after ebreak in debug mode", b.get_pc());
          return 1;
        end
        rec = new();
        rec.pc = 64'h800;
        rec.insn = wh_tb_rv_asm::dret();
        rec.priv = 3;
        void'(b.step_check(rec, err));
        if (err != "") begin
          $display("kind 9 dret: %s", err);
          return 1;
        end
      end
      if (kind == 8 && step == 100) begin
        trap = new();
        trap.debug = 1;
        trap.cause = 64'd3;
        trap.epc = b.get_pc();
        trap.priv = 3;
        void'(b.take_trap(trap, err));
        if (err != "") begin
          $display("kind 8 entry: %s", err);
          return 1;
        end
        rec = new();
        rec.pc = 64'h800;
        rec.insn = wh_tb_rv_asm::csr(3'd2, 5'd8, 12'h7B0, 5'd0);  // csrr s0, dcsr
        rec.rd_valid = 1;
        rec.rd = 8;
        rec.rd_data = 64'h4000_04D3;
        rec.priv = 3;
        void'(b.step_check(rec, err));
        if (err != "") begin
          $display("kind 8 csrr: %s", err);
          return 1;
        end
        rec = new();
        rec.pc = 64'h804;
        rec.insn = wh_tb_rv_asm::dret();
        rec.priv = 3;
        void'(b.step_check(rec, err));
        if (err != "") begin
          $display("kind 8 dret: %s", err);
          return 1;
        end
      end
      a.step(rec, trap);
      if (rec != null) begin
        // I/O load data is the core's: the sign-extended UART byte, or (kind 5) a
        // zero-extended one.
        if (rec.mem_valid && rec.mem_io && !rec.mem_write) begin
          rec.rd_data = (kind == 5) ? 64'h80 : 64'hFFFF_FFFF_FFFF_FF80;
        end
        if (kind == 1 && step == 30 && rec.rd_valid) rec.rd_data ^= 64'h10;
        if (kind == 11 && rec.mem_valid && rec.rd == 14) rec.rd_data |= 64'h40;
        if (kind == 12 && rec.mem_valid && rec.rd == 14) rec.rd_data |= 64'h80;
        if (kind == 2 && step == 30) rec.pc += 2;
        void'(b.step_check(rec, err));
      end else begin
        if (kind == 3 && !trap.interrupt) trap.cause = 64'd3;
        if (kind == 6 && !trap.interrupt) begin
          rec = new();
          rec.pc = trap.epc;
          rec.insn = wh_tb_rv_asm::ecall();
          rec.priv = 3;
          void'(b.step_check(rec, err));
        end else begin
          void'(b.take_trap(trap, err));
        end
      end
      if (err != "") begin
        $display("kind %0d step %0d: %s", kind, step, err);
        return 1;
      end
    end
    if (!a.finished() || !a.finish_pass()) begin
      $display("kind %0d: the program did not pass within %0d steps", kind, MAX_STEPS);
      return 1;
    end
    if (kind == 0) $display("clean run: %0d retired, %0d traps", b.n_retired, b.n_traps);
    return 0;
  endfunction

  initial begin
    int    clean[4];
    int    bad[9];
    string fails;
    clean = '{0, 8, 9, 11};
    bad = '{1, 2, 3, 4, 5, 6, 7, 10, 12};
    fails = "";
    build_program();
    foreach (clean[i]) begin
      if (run(clean[i]) != 0)
        fails = {fails, $sformatf(" clean run %0d reported an error;", clean[i])};
    end
    foreach (bad[i]) begin
      if (run(bad[i]) == 0) fails = {fails, $sformatf(" corruption %0d not reported;", bad[i])};
    end
    if (fails == "") begin
      wh_tb_verdict_pkg::test_passed();
      $finish;
    end else begin
      $display("TEST FAILED:%s", fails);
      $fatal(1);
    end
  end
endmodule
