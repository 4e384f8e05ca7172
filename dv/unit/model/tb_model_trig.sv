// tb_model_trig: unit test of the reference model's triggers (Sdtrig, mcontrol6) and
// Sscofpmf registers against the expected values of the registers chapter (sections
// Triggers, Counter overflow, the mhpmevent fields and the interrupt table), typed in
// here from that text:
// - reset values: tdata1 type 15, tdata2 0, tinfo 0x0100_8040; tselect keeps a write
//   of 4 or more; tdata3 reads 0;
// - tdata1 write rules: dmode and action 1 outside debug mode give 0, action 1 kept
//   with dmode in debug mode, chain reads 0 on triggers 1 and 3, a match above 3 gives
//   0, a type other than 6 gives 15; a dmode trigger ignores writes from M-mode;
// - matching: equal, NAPOT, greater or equal, less than; mode bits; no match in M-mode
//   with action 0 while MIE = 0; chains (0, 1);
// - through the hart: an execute trigger raises a breakpoint with tval = PC before the
//   instruction; a load trigger raises one with tval = the address before the
//   misaligned check; an action-1 trigger asks for debug entry (cause 2);
// - mhpmevent write mask 0xF000_0000_0000_00FF; scountovf shows the OF bits, in S-mode
//   only those mcounteren enables; mie and mideleg bit 13, sip.LCOFIP when delegated.
// Ends with TEST PASSED or TEST FAILED and the first difference.
module tb_model_trig;
  import wh_model_pkg::*;

  `include "wh_tb_rv_asm.sv"

  localparam bit [63:0] CODE = 64'h8000_0000;
  string fail_msg = "";
  int    n_checks = 0;

  function automatic void check(string what, bit [63:0] got, bit [63:0] want);
    n_checks++;
    if (got != want && fail_msg == "")
      fail_msg = $sformatf("%s: 0x%016h, expected 0x%016h", what, got, want);
  endfunction

  // tdata1 value of an mcontrol6 trigger
  function automatic bit [63:0] mc6(bit dmode, bit [3:0] action, bit chain, bit [3:0] match, bit m,
                                    bit s, bit u, bit x, bit st, bit ld);
    bit [63:0] v;
    v = '0;
    v[63:60] = 4'd6;
    v[59] = dmode;
    v[15:12] = action;
    v[11] = chain;
    v[10:7] = match;
    v[6] = m;
    v[4] = s;
    v[3] = u;
    v[2] = x;
    v[1] = st;
    v[0] = ld;
    return v;
  endfunction

  task automatic csr_tests();
    wh_model_csr c;
    wh_model_trig t;
    c = new();
    t = c.trig;
    check("tdata1 reset", c.read(CSR_TDATA1, 1'b0), 64'hF000_0000_0000_0000);
    check("tinfo", c.read(CSR_TINFO, 1'b0), 64'h0100_8040);
    c.write(CSR_TSELECT, 64'd5);
    check("tselect after 5", c.read(CSR_TSELECT, 1'b0), 64'd0);
    c.write(CSR_TSELECT, 64'd1);
    check("tselect after 1", c.read(CSR_TSELECT, 1'b0), 64'd1);
    // Trigger 1: action 1 without dmode (M-mode), chain on an odd trigger, match 5
    c.write(CSR_TDATA1, mc6(1'b1, 4'd1, 1'b1, 4'd5, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0));
    check("tdata1 M-mode write", c.read(CSR_TDATA1, 1'b0), mc6(
          1'b0, 4'd0, 1'b0, 4'd0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0));
    c.write(CSR_TDATA1, 64'h2000_0000_0000_0044);
    check("tdata1 type 2", c.read(CSR_TDATA1, 1'b0), 64'hF000_0000_0000_0000);
    c.write(CSR_TDATA3, '1);
    check("tdata3", c.read(CSR_TDATA3, 1'b0), 64'd0);
    // Trigger 2 in debug mode: dmode and action 1 kept, chain kept
    c.write(CSR_TSELECT, 64'd2);
    c.debug_mode = 1'b1;
    c.write(CSR_TDATA1, mc6(1'b1, 4'd1, 1'b1, 4'd2, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1));
    check("tdata1 debug-mode write", c.read(CSR_TDATA1, 1'b0), mc6(
          1'b1, 4'd1, 1'b1, 4'd2, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1));
    c.write(CSR_TDATA2, 64'h1234);
    c.debug_mode = 1'b0;
    c.write(CSR_TDATA2, 64'h5678);
    c.write(CSR_TDATA1, 64'd0);
    check("dmode trigger keeps tdata2", c.read(CSR_TDATA2, 1'b0), 64'h1234);
    check("dmode trigger keeps tdata1", c.read(CSR_TDATA1, 1'b0), mc6(
          1'b1, 4'd1, 1'b1, 4'd2, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b1));
    // Matching: trigger 0 equal on execute, M-mode, action 0
    t.reset();
    t.tdata1[0] = mc6(1'b0, 4'd0, 1'b0, 4'd0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    t.tdata2[0] = 64'h8000_0100;
    check("equal, M, MIE=1", 64'(t.fire(wh_model_trig::K_EXECUTE, 64'h8000_0100, PRV_M, 1'b1)),
          64'(wh_model_trig::FIRE_BREAKPOINT));
    check("equal, M, MIE=0", 64'(t.fire(wh_model_trig::K_EXECUTE, 64'h8000_0100, PRV_M, 1'b0)),
          64'(wh_model_trig::FIRE_NONE));
    check("equal, S not enabled", 64'(t.fire(wh_model_trig::K_EXECUTE, 64'h8000_0100, PRV_S, 1'b1)),
          64'(wh_model_trig::FIRE_NONE));
    check("equal, U", 64'(t.fire(wh_model_trig::K_EXECUTE, 64'h8000_0100, PRV_U, 1'b0)),
          64'(wh_model_trig::FIRE_BREAKPOINT));
    check("equal, other address", 64'(t.fire(wh_model_trig::K_EXECUTE, 64'h8000_0102, PRV_U, 1'b0)),
          64'(wh_model_trig::FIRE_NONE));
    check("execute trigger on a load", 64'(t.fire(wh_model_trig::K_LOAD, 64'h8000_0100, PRV_U, 1'b0
          )), 64'(wh_model_trig::FIRE_NONE));
    // NAPOT: 64 bytes at 0x8010_0040 (T = base + 32 - 1)
    t.tdata1[0] = mc6(1'b0, 4'd0, 1'b0, 4'd1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0);
    t.tdata2[0] = 64'h8010_005F;
    check("NAPOT first byte", 64'(t.fire(wh_model_trig::K_STORE, 64'h8010_0040, PRV_S, 1'b0)),
          64'(wh_model_trig::FIRE_BREAKPOINT));
    check("NAPOT last byte", 64'(t.fire(wh_model_trig::K_AMO, 64'h8010_007F, PRV_S, 1'b0)),
          64'(wh_model_trig::FIRE_BREAKPOINT));
    check("NAPOT below", 64'(t.fire(wh_model_trig::K_STORE, 64'h8010_003F, PRV_S, 1'b0)),
          64'(wh_model_trig::FIRE_NONE));
    check("NAPOT above", 64'(t.fire(wh_model_trig::K_STORE, 64'h8010_0080, PRV_S, 1'b0)),
          64'(wh_model_trig::FIRE_NONE));
    // Chain (0, 1): [0x1000, 0x2000) on loads, action of trigger 1 (debug); MIE = 1,
    // since trigger 0's own action field is 0 (which the M-mode rule applies to)
    t.tdata1[0] = mc6(1'b0, 4'd0, 1'b1, 4'd2, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    t.tdata2[0] = 64'h1000;
    t.tdata1[1] = mc6(1'b1, 4'd1, 1'b0, 4'd3, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    t.tdata2[1] = 64'h2000;
    check("chain inside", 64'(t.fire(wh_model_trig::K_LOAD, 64'h1800, PRV_M, 1'b1)),
          64'(wh_model_trig::FIRE_DEBUG));
    check("chain below", 64'(t.fire(wh_model_trig::K_LOAD, 64'h0800, PRV_M, 1'b1)),
          64'(wh_model_trig::FIRE_NONE));
    check("chain at end", 64'(t.fire(wh_model_trig::K_LOAD, 64'h2000, PRV_M, 1'b1)),
          64'(wh_model_trig::FIRE_NONE));
    // Chain (2, 3) of an execute trigger (PC 0x4000, chained) and a store trigger (0x5000),
    // U-mode, breakpoint: it fires at the store whose instruction's PC and address both
    // match, not on the PC alone nor on the address at another PC
    t.tdata1[2] = mc6(1'b0, 4'd0, 1'b1, 4'd0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    t.tdata2[2] = 64'h4000;
    t.tdata1[3] = mc6(1'b0, 4'd0, 1'b0, 4'd0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    t.tdata2[3] = 64'h5000;
    check("execute + store: execute check", 64'(t.fire(
          wh_model_trig::K_EXECUTE, 64'h4000, PRV_U, 1'b0)), 64'(wh_model_trig::FIRE_NONE));
    check("execute + store: both", 64'(t.fire(
          wh_model_trig::K_STORE, 64'h5000, PRV_U, 1'b0, 64'h4000, 1'b1)),
          64'(wh_model_trig::FIRE_BREAKPOINT));
    check("execute + store: other PC", 64'(t.fire(
          wh_model_trig::K_STORE, 64'h5000, PRV_U, 1'b0, 64'h4004, 1'b1)),
          64'(wh_model_trig::FIRE_NONE));
    check("execute + store: other address", 64'(t.fire(
          wh_model_trig::K_STORE, 64'h5008, PRV_U, 1'b0, 64'h4000, 1'b1)),
          64'(wh_model_trig::FIRE_NONE));
    check("execute + store: a load", 64'(t.fire(
          wh_model_trig::K_LOAD, 64'h5000, PRV_U, 1'b0, 64'h4000, 1'b1)),
          64'(wh_model_trig::FIRE_NONE));
    // The reverse order: trigger 2 matches stores (chained), trigger 3 the PC
    t.tdata1[2] = mc6(1'b0, 4'd0, 1'b1, 4'd0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    t.tdata2[2] = 64'h5000;
    t.tdata1[3] = mc6(1'b0, 4'd0, 1'b0, 4'd0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    t.tdata2[3] = 64'h4000;
    check("store + execute: execute check", 64'(t.fire(
          wh_model_trig::K_EXECUTE, 64'h4000, PRV_U, 1'b0)), 64'(wh_model_trig::FIRE_NONE));
    check("store + execute: both", 64'(t.fire(
          wh_model_trig::K_AMO, 64'h5000, PRV_U, 1'b0, 64'h4000, 1'b1)),
          64'(wh_model_trig::FIRE_BREAKPOINT));
    // Two execute triggers fire at the execute check, not again at the access
    t.tdata1[2] = mc6(1'b0, 4'd0, 1'b1, 4'd0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    t.tdata2[2] = 64'h4000;
    check("execute + execute: execute check", 64'(t.fire(
          wh_model_trig::K_EXECUTE, 64'h4000, PRV_U, 1'b0)), 64'(wh_model_trig::FIRE_BREAKPOINT));
    check("execute + execute: no access match", 64'(t.fire(
          wh_model_trig::K_STORE, 64'h5000, PRV_U, 1'b0, 64'h4000, 1'b1)),
          64'(wh_model_trig::FIRE_NONE));
    t.tdata1[2] = 64'hF000_0000_0000_0000;
    t.tdata1[3] = 64'hF000_0000_0000_0000;
    // Sscofpmf registers
    c = new();
    c.write(12'h323, '1);
    check("mhpmevent3 mask", c.read(12'h323, 1'b0), 64'hF000_0000_0000_00FF);
    c.write(12'h325, 64'h8000_0000_0000_0001);
    c.write(CSR_MCOUNTEREN, 64'h8);
    check("scountovf in M", c.read(CSR_SCOUNTOVF, 1'b0), 64'h28);
    c.priv = PRV_S;
    check("scountovf in S", c.read(CSR_SCOUNTOVF, 1'b0), 64'h08);
    c.priv = PRV_M;
    c.write(CSR_MIE, '1);
    check("mie", c.read(CSR_MIE, 1'b0), 64'h1_2AAA);
    c.write(CSR_MIDELEG, '1);
    check("mideleg", c.read(CSR_MIDELEG, 1'b0), 64'h2222);
    c.write(CSR_SIP, 64'h2000);
    check("sip LCOFIP delegated", c.read(CSR_SIP, 1'b0) & 64'h2000, 64'h2000);
    c.write(CSR_MIDELEG, 64'd0);
    check("sip without delegation", c.read(CSR_SIP, 1'b0), 64'd0);
    check("mip LCOFIP", c.read(CSR_MIP, 1'b0) & 64'h2000, 64'h2000);
  endtask

  // Through the hart: triggers before the instruction, before the misaligned check.
  task automatic hart_tests();
    wh_model       m;
    wh_commit_rec  r;
    wh_trap_rec    tr;
    bit [31:0]     p[$];
    m = new();
    m.reset(CODE, 64'd0);
    p = '{
        wh_tb_rv_asm::addi(5'd5, 5'd0, 12'd1),  // 0
        wh_tb_rv_asm::slli(5'd5, 5'd5, 6'd31),  // 4: t0 = 0x8000_0000
        wh_tb_rv_asm::load(3'd3, 5'd6, 5'd5, 12'h103),  // 8: ld at +0x103 (misaligned)
        wh_tb_rv_asm::addi(5'd7, 5'd0, 12'd7)  // c
    };
    foreach (p[i]) m.write_mem(CODE + 64'(4 * i), 64'(p[i]), 4);
    m.write_mem(CODE + 64'h40, 64'(wh_tb_rv_asm::addi(5'd0, 5'd0, 12'd0)), 4);
    m.hart.csr.mtvec = CODE + 64'h40;
    m.hart.csr.mstatus[3] = 1'b1;  // MIE, so that action-0 triggers match in M-mode
    m.hart.csr.trig.tdata1[0] = mc6(1'b0, 4'd0, 1'b0, 4'd0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    m.hart.csr.trig.tdata2[0] = 64'h8000_0103;
    m.hart.csr.trig.tdata1[1] = mc6(1'b0, 4'd0, 1'b0, 4'd0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    m.hart.csr.trig.tdata2[1] = CODE + 64'h4;
    m.step(r, tr);
    check("first instruction retires", 64'(r != null), 64'd1);
    m.step(r, tr);
    check("execute trigger: a trap", 64'(tr != null), 64'd1);
    if (tr != null) begin
      check("execute trigger: cause", tr.cause, EXC_BREAKPOINT);
      check("execute trigger: tval", tr.tval, CODE + 64'h4);
      check("execute trigger: epc", tr.epc, CODE + 64'h4);
    end
    m.hart.csr.trig.tdata1[1] = 64'hF000_0000_0000_0000;
    m.hart.pc = CODE + 64'h4;
    m.hart.csr.priv = PRV_M;
    m.hart.csr.mstatus[3] = 1'b1;
    m.step(r, tr);
    check("slli retires", 64'(r != null), 64'd1);
    m.step(r, tr);
    check("load trigger: a trap", 64'(tr != null), 64'd1);
    if (tr != null) begin
      check("load trigger before misaligned: cause", tr.cause, EXC_BREAKPOINT);
      check("load trigger: tval", tr.tval, 64'h8000_0103);
    end
    // Action 1 (debug entry, cause 2)
    m.hart.csr.trig.tdata1[0] = mc6(1'b1, 4'd1, 1'b0, 4'd0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    m.hart.pc = CODE + 64'h8;
    m.hart.csr.priv = PRV_M;
    m.step(r, tr);
    check("debug trigger: a trap", 64'(tr != null), 64'd1);
    if (tr != null) begin
      check("debug trigger: debug flag", 64'(tr.debug), 64'd1);
      check("debug trigger: dcsr cause", tr.cause, 64'd2);
      check("debug trigger: dpc", m.hart.csr.dpc, CODE + 64'h8);
    end
  endtask

  initial begin
    csr_tests();
    hart_tests();
    $display("tb: %0d checks", n_checks);
    if (fail_msg != "") begin
      $display("TEST FAILED: %s", fail_msg);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end
endmodule
