// Unit test of the F and D decode of wh_decode against tb_decode_fp_ref_pkg, an F and D
// decode reference written apart from the decode table of tb_decode_pkg.
// Stimulus, in groups of 1..W slots on wh_fetch_if, each instruction with its own
// mstatus.FS and frm (held on wh_csr_status_if while its group is offered):
// * OP-FP: every funct5, fmt, rs2 and rm value (32,768 words) with FS on and with FS Off,
//   the DYN words under each frm value 0 to 7, the legal words again with random registers;
// * MADD, MSUB, NMSUB, NMADD: every fmt, rm, frm and FS value, random registers;
// * LOAD-FP, STORE-FP: every funct3 and FS value, random registers and immediates;
// * every parcel of quadrants 0 and 2 with funct3 001, 011, 101, 111 (C.FLD, C.FSD,
//   C.FLDSP, C.FSDSP and the RV64 C.LD, C.SD, C.LDSP, C.SDSP in the RV32 C.FLW, C.FSW,
//   C.FLWSP, C.FSWSP slots), with FS Off and with FS on, random bits 31:16 in the slot;
// * random words in and next to the FP major opcodes, and with bits 1:0 not 11.
// Fetch exceptions, pointers, FTQ fields, back-pressure, kills, flushes, the grouping
// enable and the status fields decode does not use (privilege, SUM, MXR, satp) are
// random; a group dropped by a kill or flush is offered again.
// Checks: every dec_uop_t field of every transferred slot against the reference, and the
// issue port class implied by its fu and op against the reference's. The test fails if an
// F or D instruction of the reference was never decoded legal, an illegal reason or a DYN
// resolution to one of the five modes never happened, or no kill, flush or stall.
module tb_decode_fp #(
  parameter int unsigned CONFIG = 0
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_common_pkg::*;
  import tb_decode_fp_ref_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NUM_RANDOM = 60000;
  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam longint unsigned SEED = 64'hF0DE_C0DE_0000_0011;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // Interfaces and the unit
  // ---------------------------------------------------------------------------
  wh_fetch_if #(.WIDTH(W)) fetch_if ();
  wh_decode_if #(.WIDTH(W)) decode_if ();
  wh_mpt_if mpt_if ();
  wh_mop_feedback_if fb_if ();
  wh_ftq_read_if #(.N(1)) ftq_if ();
  wh_flush_if flush_if ();
  wh_branch_if branch_if ();
  wh_csr_status_if csr_if ();
  wh_perf_if perf_if ();

  wh_decode #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fetch_i     (fetch_if.decode),
      .decode_o    (decode_if.decode),
      .mpt_i       (mpt_if.mpt),
      .feedback_i  (fb_if.decode),
      .ftq_o       (ftq_if.reader),
      .flush_i     (flush_if.sink),
      .branch_i    (branch_if.sink),
      .csr_status_i(csr_if.sink),
      .perf_o      (perf_if.decode_src)
  );

  initial begin : p_static_inputs
    mpt_if.rd_valid = 1'b0;
    mpt_if.rd_vaddr = '0;
    fb_if.valid = 1'b0;
    fb_if.ftq_idx = '0;
    fb_if.ftq_offset = '0;
    ftq_if.rd_block_pc = '0;
    ftq_if.rd_next_pc = '0;
    flush_if.kind = FLUSH_REFETCH;
    flush_if.pc = '0;
    flush_if.fence_i = 1'b0;
    flush_if.icache_inval_done = 1'b1;
    branch_if.resolve = '0;
    branch_if.kill_resolve = '0;
    // No trigger is configured: trig and trig_exec are expected zero
    csr_if.trig = '0;
  end

  // ---------------------------------------------------------------------------
  // Stimulus: one item an instruction, with the FP state it is decoded under
  // ---------------------------------------------------------------------------
  typedef struct {
    fetch_slot_t slot;
    fs_e fs;
    bit [2:0] frm;
  } item_t;

  item_t todo[$];
  longint unsigned rng;

  function automatic bit chance(int unsigned pct);
    return rng_chance(rng, pct);
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return rng_range(rng, lo, hi);
  endfunction

  function automatic fs_e fs_on();
    return fs_e'(rnd(1, 3));
  endfunction

  function automatic void push(bit [31:0] insn, bit is_rvc, fs_e fs, bit [2:0] frm);
    item_t it;
    it.slot = '0;
    it.slot.insn = insn;
    it.slot.is_rvc = is_rvc;
    it.slot.pc = {rng_next(rng)[63:1], 1'b0};
    it.slot.ftq_idx = ftq_idx_t'(rng_next(rng));
    it.slot.ftq_offset = ftq_offset_t'(rng_next(rng));
    it.slot.pred_taken = chance(5);
    it.slot.mop_ptr = mop_ptr_t'(rng_next(rng));
    if (chance(1)) begin
      it.slot.exc.valid = 1'b1;
      it.slot.exc.code = chance(50) ? EXC_INSN_PAGE_FAULT : EXC_INSN_ACCESS;
      it.slot.exc.second_parcel = chance(50);
    end
    it.fs = fs;
    it.frm = frm;
    todo.push_back(it);
  endfunction

  // A random word in or next to the FP opcode space
  function automatic bit [31:0] random_near_fp();
    bit [31:0] x;
    bit [6:0] fp_opc[7];
    bit [6:0] unlisted[10];
    fp_opc = '{
        FOPC_LOAD_FP,
        FOPC_STORE_FP,
        FOPC_MADD,
        FOPC_MSUB,
        FOPC_NMSUB,
        FOPC_NMADD,
        FOPC_OP_FP
    };
    unlisted = '{
        7'b0001011,
        7'b0101011,
        7'b1011011,
        7'b1111011,
        7'b1010111,
        7'b1110111,
        7'b0011111,
        7'b1011111,
        7'b0111111,
        7'b1111111
    };
    x = 32'(rng_next(rng));
    case (rnd(
        0, 9
    ))
      0: x[6:0] = unlisted[rnd(0, 9)];
      1: x[1:0] = 2'(rnd(0, 2));  // a 16-bit parcel's low bits in a 32-bit slot
      default: begin
        x[6:0] = fp_opc[rnd(0, 6)];
        // Bias the fields of the FP opcodes towards the legal values
        if (chance(60)) x[26] = 1'b0;
        if (chance(60)) x[14:12] = 3'(rnd(0, 4));
        if (x[6:0] == FOPC_OP_FP && chance(50)) x[24:20] = 5'(rnd(0, 3));
        if ((x[6:0] == FOPC_LOAD_FP || x[6:0] == FOPC_STORE_FP) && chance(70)) begin
          x[14:12] = 3'(rnd(2, 3));
        end
      end
    endcase
    return x;
  endfunction

  // The FP state of the stimulus changes in runs of 1 to 2 x W instructions, so that
  // groups of several slots share it
  typedef enum {
    CTX_ON,   // FS Initial, Clean or Dirty; frm 0 to 4
    CTX_OFF,  // FS Off; any frm
    CTX_ANY   // FS Off a fifth of the time; any frm
  } ctx_e;

  int unsigned run_left;
  ctx_e run_kind;
  fs_e run_fs;
  bit [2:0] run_frm;

  // A new kind of state starts a new run, so that each sweep has its kind throughout
  function automatic void next_ctx(ctx_e c);
    if (run_left == 0 || c != run_kind) begin
      run_kind = c;
      run_left = rnd(1, 2 * W);
      case (c)
        CTX_ON: begin
          run_fs = fs_on();
          run_frm = 3'(rnd(0, 4));
        end
        CTX_OFF: begin
          run_fs = FS_OFF;
          run_frm = 3'(rnd(0, 7));
        end
        default: begin
          run_fs = chance(20) ? FS_OFF : fs_on();
          run_frm = 3'(rnd(0, 7));
        end
      endcase
    end
    run_left--;
  endfunction

  function automatic void push_ctx(bit [31:0] insn, bit is_rvc, ctx_e c);
    next_ctx(c);
    push(insn, is_rvc, run_fs, run_frm);
  endfunction

  function automatic bit [31:0] op_fp_word(int unsigned f5, int unsigned fmt, int unsigned r2,
                                           int unsigned rm);
    return {5'(f5), 2'(fmt), 5'(r2), 5'(rnd(0, 31)), 3'(rm), 5'(rnd(0, 31)), FOPC_OP_FP};
  endfunction

  // The sweeps are flat loops over a counter whose bits are the fields (a nest of short
  // constant loops would be unrolled by the compiler into a very large function)
  function automatic void build_stimulus();
    run_left = 0;
    // OP-FP: every funct5, fmt, rs2 and rm (n = {pass, funct5, fmt, rs2, rm}), with FS on
    // and then with FS Off
    for (int unsigned n = 0; n < 65536; n++) begin
      push_ctx(op_fp_word(n[14:10], n[9:8], n[7:3], n[2:0]), 1'b0, n[15] ? CTX_OFF : CTX_ON);
    end
    // OP-FP with rm = DYN under each frm value, FS on (n = {frm, funct5, fmt, rs2})
    for (int unsigned n = 0; n < 32768; n++) begin
      push(op_fp_word(n[11:7], n[6:5], n[4:0], 7), 1'b0, fs_on(), 3'(n[14:12]));
    end
    // Every legal OP-FP word of the sweep again, sixteen times with random rd and rs1
    // (n = {funct5, fmt[0], rs2, rm, copy})
    for (int unsigned n = 0; n < 262144; n++) begin
      if (ref_desc(op_fp_word(n[17:13], n[12], n[11:7], n[6:4])).legal) begin
        push_ctx(op_fp_word(n[17:13], n[12], n[11:7], n[6:4]), 1'b0, CTX_ANY);
      end
    end
    // The R4 forms: every FS and frm value (outer, so that groups share them), every
    // opcode, fmt and rm, four times with random registers (n = {fs, frm, op, fmt, rm, copy})
    for (int unsigned n = 0; n < 16384; n++) begin
      bit [31:0] x;
      x = 32'(rng_next(rng));
      x[6:0] = {3'b100, n[8:7], 2'b11};
      x[26:25] = n[6:5];
      x[14:12] = n[4:2];
      push(x, 1'b0, fs_e'(n[13:12]), 3'(n[11:9]));
    end
    // LOAD-FP and STORE-FP: every funct3 and FS value, 32 times (n = {fs, store, funct3,
    // copy}); frm changes with FS only, so that groups share it
    for (int unsigned n = 0; n < 2048; n++) begin
      bit [31:0] x;
      x = 32'(rng_next(rng));
      x[6:0] = n[8] ? FOPC_STORE_FP : FOPC_LOAD_FP;
      x[14:12] = n[7:5];
      push(x, 1'b0, fs_e'(n[10:9]), {n[10:9], 1'b1});
    end
    // Every parcel of the eight RVC slots (n = {pass, quadrant 2, funct3[2:1], bits 12:2}),
    // with FS on and then with FS Off; bits 31:16 of the slot are random half of the time
    // (the expander must ignore them)
    for (int unsigned n = 0; n < 32768; n++) begin
      bit [15:0] p;
      bit [31:0] x;
      p = {n[12:11], 1'b1, n[10:0], n[13] ? 2'b10 : 2'b00};
      x = {(chance(50) ? 16'(rng_next(rng)) : 16'd0), p};
      push_ctx(x, 1'b1, n[14] ? CTX_OFF : CTX_ON);
    end
    for (int unsigned n = 0; n < NUM_RANDOM; n++) push_ctx(random_near_fp(), 1'b0, CTX_ANY);
  endfunction

  // ---------------------------------------------------------------------------
  // Driver (negedge) and checker (posedge)
  // ---------------------------------------------------------------------------
  item_t offer[$];  // group offered on wh_fetch_if (one FS and frm)
  item_t pend[$];  // group held in the ID register (model)
  dec_uop_t pend_exp[$];
  string pend_name[$];
  ref_port_e pend_port[$];
  int unsigned checked;
  int unsigned kills;
  int unsigned flushes;
  int unsigned stalls;
  int unsigned seen[string];
  int unsigned dyn_seen[8];
  int unsigned port_seen[ref_port_e];
  bit group_en;

  task automatic drive();
    int unsigned n;
    if (offer.size() == 0 && todo.size() != 0) begin
      n = rnd(1, W);
      offer.push_back(todo.pop_front());
      // A group shares the FP state of its first instruction
      while (offer.size() < n && todo.size() != 0 && todo[0].fs == offer[0].fs &&
             todo[0].frm == offer[0].frm) begin
        offer.push_back(todo.pop_front());
      end
    end
    for (int unsigned i = 0; i < W; i++) begin
      fetch_if.valid[i] = (i < offer.size());
      fetch_if.slot[i] = (i < offer.size()) ? offer[i].slot : fetch_slot_t'(rng_next(rng));
    end
    if (offer.size() != 0) begin
      csr_if.fs = offer[0].fs;
      csr_if.frm = offer[0].frm;
    end else begin
      csr_if.fs = fs_e'(rnd(0, 3));
      csr_if.frm = 3'(rnd(0, 7));
    end
    if (chance(10)) fetch_if.valid = '0;
    decode_if.ready = chance(75);
    branch_if.kill = '0;
    branch_if.kill.valid = chance(1);
    flush_if.valid = chance(1);
    flush_if.fence_i = flush_if.valid && chance(30);
    if (chance(2)) group_en = !group_en;
    // Status fields that the decode chapter says decode does not use: random
    csr_if.priv = chance(50) ? PRIV_M : (chance(50) ? PRIV_S : PRIV_U);
    csr_if.ld_st_priv = chance(50) ? PRIV_M : (chance(50) ? PRIV_S : PRIV_U);
    csr_if.sum = chance(50);
    csr_if.mxr = chance(50);
    csr_if.satp = satp_t'(rng_next(rng));
    csr_if.mwhctl = '1;
    csr_if.mwhctl.mop_group_en = group_en;
  endtask

  function automatic string show(dec_uop_t u);
    string s;
    s = $sformatf("insn %08x rvc %0d fu %0d op %0d op32 %0d ms %0d mu %0d s1 %0d s2 %0d", u.insn,
                  u.is_rvc, u.fu, u.op, u.op32, u.mem_size, u.mem_unsigned, u.src1_sel,
                  u.src2_sel);
    s = {s, $sformatf(" imm %08x ci %0d rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d rs3 %0d/%0d", u.imm,
                      u.csr_imm, u.rd, u.rd_valid, u.rs1, u.rs1_valid, u.rs2, u.rs2_valid, u.rs3,
                      u.rs3_valid)};
    s = {s, $sformatf(" fp %b%b%b fmt %0d rm %0d dirty %0d ser %0d", u.rd_fp, u.rs1_fp, u.rs2_fp,
                      u.fp_fmt, u.fp_rm, u.fp_dirty, u.serialize)};
    s = {s, $sformatf(" exc %0d/%0d/%0d ptr %02x ftq %0d/%0d pt %0d trig %0d/%b", u.exc.valid,
                      u.exc.code, u.exc.second_parcel, u.mop_ptr, u.ftq_idx, u.ftq_offset,
                      u.pred_taken, u.trig, u.trig_exec)};
    return s;
  endfunction

  task automatic check();
    if (fetch_if.ready !== (decode_if.ready || (pend.size() == 0))) begin
      tb_fail($sformatf(
              "cycle %0d: fetch ready %0b with the ID register holding %0d",
              cycle,
              fetch_if.ready,
              pend.size()
              ));
    end
    for (int unsigned i = 0; i < W; i++) begin
      if (decode_if.valid[i] !== (i < pend.size())) begin
        tb_fail($sformatf(
                "cycle %0d: decode valid %b, model holds %0d", cycle, decode_if.valid, pend.size()
                ));
      end
    end
    if (branch_if.kill.valid || flush_if.valid) begin
      kills += int'(branch_if.kill.valid);
      flushes += int'(flush_if.valid);
      // Dropped instructions are offered again after the current offer
      while (pend.size() != 0) todo.push_front(pend.pop_back());
      pend_exp.delete();
      pend_name.delete();
      pend_port.delete();
      return;
    end
    if (pend.size() != 0) begin
      if (!decode_if.ready) begin
        stalls++;
      end else begin
        for (int unsigned i = 0; i < pend.size(); i++) begin
          dec_uop_t got;
          got = decode_if.uop[i];
          if (got !== pend_exp[i]) begin
            $display("%s, FS %0d, frm %0d", pend_name[i], pend[i].fs, pend[i].frm);
            $display("expected %s", show(pend_exp[i]));
            $display("got      %s", show(got));
            tb_fail($sformatf("cycle %0d: slot %0d differs from the F and D reference", cycle, i));
          end
          if (port_of_uop(got) != pend_port[i]) begin
            tb_fail($sformatf(
                    "cycle %0d: %s: port class %s, reference %s",
                    cycle,
                    pend_name[i],
                    port_of_uop(
                        got
                    ).name(),
                    pend_port[i].name()
                    ));
          end
          checked++;
          seen[pend_name[i]]++;
          port_seen[pend_port[i]]++;
        end
        pend.delete();
        pend_exp.delete();
        pend_name.delete();
        pend_port.delete();
      end
    end
    if (fetch_if.ready && fetch_if.valid[0]) begin
      for (int unsigned i = 0; i < W; i++) begin
        if (fetch_if.valid[i]) begin
          ref_desc_t d;
          dec_uop_t e;
          string nm;
          if (csr_if.fs !== offer[i].fs || csr_if.frm !== offer[i].frm) begin
            tb_fail("bench: a group offered under another FP state");
          end
          e = ref_uop(offer[i].slot, group_en, offer[i].fs, offer[i].frm, d);
          nm = d.name;
          if (d.legal && offer[i].slot.is_rvc) nm = c_name(offer[i].slot.insn[15:0]);
          if (!d.legal && offer[i].slot.is_rvc && d.name != "fetch exception") begin
            nm = {c_name(offer[i].slot.insn[15:0]), " illegal: ", d.name};
          end
          if (d.legal && d.has_rm && offer[i].slot.insn[14:12] == 3'd7 && !offer[i].slot.is_rvc)
          begin
            dyn_seen[offer[i].frm]++;
          end
          pend.push_back(offer[i]);
          pend_exp.push_back(e);
          pend_name.push_back(nm);
          pend_port.push_back(d.port);
        end
      end
      for (int unsigned i = 0; i < pend.size(); i++) void'(offer.pop_front());
    end
  endtask

  // Names the reference must have seen decoded (legal, or illegal for the reason)
  function automatic void require_coverage();
    string need[$];
    string fmts[2];
    fmts = '{".s", ".d"};
    need = '{"flw", "fld", "fsw", "fsd", "fmv.x.w", "fmv.x.d", "fmv.w.x", "fmv.d.x", "fcvt.s.d",
             "fcvt.d.s", "c.fld", "c.fsd", "c.fldsp", "c.fsdsp", "c.ld", "c.sd", "c.ldsp", "c.sdsp",
             "c.fld illegal: FS Off", "c.fsd illegal: FS Off", "c.fldsp illegal: FS Off",
             "c.fsdsp illegal: FS Off", "c.ldsp illegal: reserved RVC", "FS Off", "rm 5 or 6",
             "DYN with frm 5 to 7", "fmt H or Q", "op-fp funct5", "fsgnj funct3",
             "fmin/fmax funct3", "compare funct3", "fmv.x/fclass funct3", "fmv.x/fclass rs2 not 0",
             "fmv.f.x funct3", "fmv.f.x rs2 not 0", "fsqrt rs2 not 0", "fcvt.int.fp rs2",
             "fcvt.fp.int rs2", "fcvt.fp.fp rs2", "load-fp width", "store-fp width",
             "bits 1:0 not 11", "unlisted major opcode", "fetch exception"};
    foreach (fmts[k]) begin
      string s;
      s = fmts[k];
      need.push_back({"fmadd", s});
      need.push_back({"fmsub", s});
      need.push_back({"fnmsub", s});
      need.push_back({"fnmadd", s});
      need.push_back({"fadd", s});
      need.push_back({"fsub", s});
      need.push_back({"fmul", s});
      need.push_back({"fdiv", s});
      need.push_back({"fsqrt", s});
      need.push_back({"fsgnj", s});
      need.push_back({"fsgnjn", s});
      need.push_back({"fsgnjx", s});
      need.push_back({"fmin", s});
      need.push_back({"fmax", s});
      need.push_back({"feq", s});
      need.push_back({"flt", s});
      need.push_back({"fle", s});
      need.push_back({"fclass", s});
      for (int unsigned k2 = 0; k2 < 4; k2++) begin
        need.push_back({"fcvt.", int_name(2'(k2)), s});
        need.push_back({"fcvt", s, ".", int_name(2'(k2))});
      end
    end
    foreach (need[j]) begin
      if (!seen.exists(need[j])) tb_fail({"never decoded: ", need[j]});
    end
    for (int unsigned f = 0; f < 5; f++) begin
      if (dyn_seen[f] == 0) tb_fail($sformatf("DYN never resolved to frm %0d", f));
    end
    if (kills == 0 || flushes == 0 || stalls == 0) tb_fail("no kill, flush or stall");
  endfunction

  initial begin : p_main
    int unsigned total;
    rng = SEED;
    cycle = 0;
    checked = 0;
    kills = 0;
    flushes = 0;
    stalls = 0;
    group_en = 1'b1;
    csr_if.mwhctl = '1;
    csr_if.fs = FS_INITIAL;
    csr_if.frm = 3'd0;
    fetch_if.valid = '0;
    fetch_if.slot = '0;
    decode_if.ready = 1'b0;
    branch_if.kill = '0;
    flush_if.valid = 1'b0;
    build_stimulus();
    total = todo.size();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    forever begin
      drive();
      @(posedge clk);
      cycle++;
      check();
      @(negedge clk);
      if (todo.size() == 0 && offer.size() == 0 && pend.size() == 0) break;
    end
    require_coverage();
    if (checked != total)
      tb_fail($sformatf("%0d instructions checked, %0d offered", checked, total));
    $display("tb_decode_fp: W=%0d, %0d instructions checked in %0d cycles", W, checked, cycle);
    $display("  %0d kills, %0d flushes, %0d stall cycles", kills, flushes, stalls);
    foreach (port_seen[p]) $display("  port class %s: %0d", p.name(), port_seen[p]);
    foreach (seen[s]) $display("  %-32s %0d", s, seen[s]);
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
