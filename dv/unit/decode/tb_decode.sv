// Unit test of the decoders of wh_decode (ID stage) against the decode table of
// tb_decode_pkg, through the unit's interfaces.
//
// Stimulus, in groups of 1..W slots on wh_fetch_if: every 16-bit parcel (65,536, marked
// compressed), then random 32-bit words (half uniform, half a random row of the decode
// table with random free bits and a bit flipped now and then), with random fetch
// exceptions, pointers, FTQ fields and predictions in every phase. Rename back-pressure,
// branch kills, flushes, the grouping enable, mstatus.FS (Off now and then) and frm (all
// eight values) are random. A group dropped by a kill or flush is offered again, so every
// instruction is checked once.
// Checks every cycle: fetch ready (empty or taken ID register), the decode valid bits,
// and every slot of every transferred group against expect_uop (all dec_uop_t fields).
// The bench's RVC table is also compared with the reference model's expander for every
// parcel (the four FP forms only where the model expands them; the count of those it
// does not is printed). The test fails if an instruction of the table was never decoded
// legal, an FP illegal case (FS Off, reserved rm, DYN with a reserved frm) or a DYN
// resolution never happened, or a kill, flush or stall never happened.
module tb_decode #(
  parameter int unsigned CONFIG = 0
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_decode_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NUM_RANDOM = 200000;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam longint unsigned SEED = 64'hDEC0_DE00_0000_0001;

  // Checkers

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
    csr_if.priv = PRIV_M;
    csr_if.ld_st_priv = PRIV_M;
    csr_if.sum = 1'b0;
    csr_if.mxr = 1'b0;
    csr_if.satp = '0;
    // No debug trigger: the streams have no breakpoints
    csr_if.trig = '0;
  end

  // ---------------------------------------------------------------------------
  // Stimulus list
  // ---------------------------------------------------------------------------
  fetch_slot_t todo[$];
  longint unsigned rng;
  int unsigned class_seen[string];
  int unsigned rvc_checked;
  int unsigned rvc_fp_not_in_model;
  int unsigned fs_off_illegal;
  int unsigned rm_reserved_illegal;
  int unsigned frm_reserved_illegal;
  int unsigned dyn_resolved;

  function automatic fetch_slot_t make_slot(bit [31:0] insn, bit is_rvc);
    fetch_slot_t s;
    s = '0;
    s.insn = insn;
    s.is_rvc = is_rvc;
    s.pc = {rng_next(rng)[63:1], 1'b0};
    s.ftq_idx = ftq_idx_t'(rng_next(rng));
    s.ftq_offset = ftq_offset_t'(rng_next(rng));
    s.pred_taken = rng_chance(rng, 10);
    s.mop_ptr = mop_ptr_t'(rng_next(rng));
    if (rng_chance(rng, 2)) begin
      s.exc.valid = 1'b1;
      s.exc.code = rng_chance(rng, 50) ? EXC_INSN_PAGE_FAULT : EXC_INSN_ACCESS;
      s.exc.second_parcel = rng_chance(rng, 50);
      s.insn = '0;
      s.is_rvc = 1'b0;
    end
    return s;
  endfunction

  function automatic void build_stimulus();
    bit [31:0] ref_x;
    bit [31:0] tb_x;
    bit ref_ok;
    bit tb_ok;
    build_table();
    for (int unsigned p = 0; p < 65536; p++) begin
      // The bench's RVC table against the reference model's expander
      if (p[1:0] != 2'b11) begin
        tb_ok = tb_rvc_expand(16'(p), tb_x);
        ref_ok = tb_decode_rvc_ref_pkg::wh_model_rvc::expand(16'(p), ref_x);
        if (tb_ok && !ref_ok && (tb_x[6:0] == O_LOAD_FP || tb_x[6:0] == O_STORE_FP)) begin
          // C.FLD, C.FSD, C.FLDSP, C.FSDSP: not compared where the model lacks them
          rvc_fp_not_in_model++;
        end else if ((tb_ok != ref_ok) || (tb_ok && (tb_x != ref_x))) begin
          tb_fail($sformatf(
                  "RVC table: parcel %04x: bench %0d %08x, model %0d %08x",
                  p,
                  tb_ok,
                  tb_x,
                  ref_ok,
                  ref_x
                  ));
        end
        rvc_checked++;
      end
      todo.push_back(make_slot(32'(p), 1'b1));
    end
    for (int unsigned n = 0; n < NUM_RANDOM; n++) begin
      bit [31:0] x;
      if (rng_chance(rng, 50)) begin
        x = 32'(rng_next(rng));
      end else begin
        int r;
        r = int'(rng_range(rng, 0, rows.size() - 1));
        x = (32'(rng_next(rng)) & ~rows[r].mask) | rows[r].match;
        if (rng_chance(rng, 10)) x[rng_range(rng, 0, 31)] ^= 1'b1;
      end
      todo.push_back(make_slot(x, 1'b0));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver (negedge) and checker (posedge)
  // ---------------------------------------------------------------------------
  fetch_slot_t offer[$];  // group offered on wh_fetch_if
  fetch_slot_t pend[$];  // group held in the ID register (model)
  dec_uop_t pend_exp[$];
  int pend_case[$];
  int unsigned checked;
  int unsigned kills;
  int unsigned flushes;
  int unsigned stalls;

  // The unit's inputs are driven with nonblocking assignments (built in variables first):
  // its combinational logic then reads only variables written in the NBA region, and the
  // simulator evaluates it there alone, not also in the active region.
  task automatic drive();
    int unsigned n;
    logic [W-1:0] valid;
    fetch_slot_t [W-1:0] slot;
    br_kill_t kill;
    logic flush;
    if (offer.size() == 0 && todo.size() != 0) begin
      n = rng_range(rng, 1, W);
      for (int unsigned i = 0; i < n && todo.size() != 0; i++) offer.push_back(todo.pop_front());
    end
    for (int unsigned i = 0; i < W; i++) begin
      valid[i] = (i < offer.size());
      slot[i]  = (i < offer.size()) ? offer[i] : fetch_slot_t'(rng_next(rng));
    end
    // An offered group is sometimes withheld for a cycle (an empty buffer)
    if (rng_chance(rng, 10)) valid = '0;
    fetch_if.valid <= valid;
    fetch_if.slot <= slot;
    decode_if.ready <= rng_chance(rng, 70);
    kill = '0;
    kill.valid = rng_chance(rng, 1);
    branch_if.kill <= kill;
    flush = rng_chance(rng, 1);
    flush_if.valid <= flush;
    flush_if.fence_i <= flush && rng_chance(rng, 30);
    if (rng_chance(rng, 2)) csr_if.mwhctl.mop_group_en <= ~csr_if.mwhctl.mop_group_en;
    // FS Off about a tenth of the time; frm takes every value, the reserved ones too
    if (rng_chance(rng, 3)) csr_if.fs <= rng_chance(rng, 10) ? FS_OFF : fs_e'(rng_range(rng, 1, 3));
    if (rng_chance(rng, 5)) csr_if.frm <= 3'(rng_range(rng, 0, 7));
  endtask

  function automatic string show(dec_uop_t u);
    string a;
    string b;
    a = $sformatf("insn %08x rvc %0d fu %0d op %0d op32 %0d ms %0d mu %0d s1 %0d s2 %0d", u.insn,
                  u.is_rvc, u.fu, u.op, u.op32, u.mem_size, u.mem_unsigned, u.src1_sel,
                  u.src2_sel);
    b = $sformatf(" imm %08x ci %0d rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d ser %0d", u.imm, u.csr_imm,
                  u.rd, u.rd_valid, u.rs1, u.rs1_valid, u.rs2, u.rs2_valid, u.serialize);
    b = {b, $sformatf(" rs3 %0d/%0d fp %b%b%b fmt %0d rm %0d dirty %0d", u.rs3, u.rs3_valid,
                      u.rd_fp, u.rs1_fp, u.rs2_fp, u.fp_fmt, u.fp_rm, u.fp_dirty)};
    return {
      a,
      b,
      $sformatf(
          " exc %0d/%0d/%0d ptr %02x ftq %0d/%0d pt %0d",
          u.exc.valid,
          u.exc.code,
          u.exc.second_parcel,
          u.mop_ptr,
          u.ftq_idx,
          u.ftq_offset,
          u.pred_taken
      )
    };
  endfunction

  // FP case of an instruction taken with FS = fs: 0 none, 1 illegal with FS Off, 2 illegal
  // reserved rm, 3 illegal DYN with a reserved frm, 4 DYN resolved to frm
  function automatic int fp_case(fetch_slot_t sl, dec_uop_t e, fs_e fs);
    int r;
    bit [31:0] x;
    bit ok;
    if (sl.exc.valid) return 0;
    if (sl.is_rvc) ok = tb_rvc_expand(sl.insn[15:0], x);
    else begin
      ok = 1;
      x = sl.insn;
    end
    if (!ok) return 0;
    r = lookup(x);
    if (r < 0 || !rows[r].is_fp) return 0;
    if (fs == FS_OFF) return 1;
    if (rows[r].has_rm && (x[14:12] == 3'd5 || x[14:12] == 3'd6)) return 2;
    if (rows[r].has_rm && x[14:12] == 3'd7) return e.exc.valid ? 3 : 4;
    return 0;
  endfunction

  function automatic void count_fp_case(int c);
    case (c)
      1: fs_off_illegal++;
      2: rm_reserved_illegal++;
      3: frm_reserved_illegal++;
      4: dyn_resolved++;
      default: ;
    endcase
  endfunction

  task automatic check();
    bit drop;
    bit [31:0] x;
    bit ok;
    drop = branch_if.kill.valid || flush_if.valid;
    if (fetch_if.ready !== (decode_if.ready || (pend.size() == 0))) begin
      tb_fail($sformatf(
              "cycle %0d: fetch ready %0b with ID register holding %0d",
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
    if (drop) begin
      kills += int'(branch_if.kill.valid);
      flushes += int'(flush_if.valid);
      // Dropped instructions are offered again after the current offer
      while (pend.size() != 0) todo.push_front(pend.pop_back());
      pend_exp.delete();
      pend_case.delete();
      return;
    end
    if (pend.size() != 0) begin
      if (!decode_if.ready) begin
        stalls++;
      end else begin
        for (int unsigned i = 0; i < pend.size(); i++) begin
          if (decode_if.uop[i] !== pend_exp[i]) begin
            $display("expected %s", show(pend_exp[i]));
            $display("got      %s", show(decode_if.uop[i]));
            tb_fail($sformatf("cycle %0d: slot %0d differs", cycle, i));
          end
          checked++;
          if (!pend[i].exc.valid) begin
            if (pend[i].is_rvc) ok = tb_rvc_expand(pend[i].insn[15:0], x);
            else begin
              ok = 1;
              x = pend[i].insn;
            end
            class_seen[(ok&&!pend_exp[i].exc.valid)?row_name(lookup(x)) : "illegal"]++;
            count_fp_case(pend_case[i]);
          end
        end
        pend.delete();
        pend_exp.delete();
        pend_case.delete();
      end
    end
    if (fetch_if.ready && fetch_if.valid[0]) begin
      for (int unsigned i = 0; i < W; i++) begin
        if (fetch_if.valid[i]) begin
          pend.push_back(offer[i]);
          pend_exp.push_back(expect_uop(offer[i], csr_if.mwhctl.mop_group_en, csr_if.fs, csr_if.frm
                             ));
          pend_case.push_back(fp_case(offer[i], pend_exp[pend_exp.size()-1], csr_if.fs));
        end
      end
      for (int unsigned i = 0; i < pend.size(); i++) void'(offer.pop_front());
    end
  endtask

  initial begin : p_main
    rng = SEED;
    cycle = 0;
    checked = 0;
    rvc_checked = 0;
    kills = 0;
    flushes = 0;
    stalls = 0;
    csr_if.mwhctl <= '1;
    csr_if.fs <= FS_INITIAL;
    csr_if.frm <= 3'd0;
    fetch_if.valid <= '0;
    fetch_if.slot <= '0;
    decode_if.ready <= 1'b0;
    branch_if.kill <= '0;
    flush_if.valid <= 1'b0;
    build_stimulus();
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    forever begin
      drive();
      @(posedge clk);
      cycle++;
      check();
      @(negedge clk);
      if (todo.size() == 0 && offer.size() == 0 && pend.size() == 0) break;
    end
    // Coverage of the stimulus
    foreach (rows[i]) begin
      if (!class_seen.exists(rows[i].name)) tb_fail({"instruction never decoded: ", rows[i].name});
    end
    if (!class_seen.exists("illegal")) tb_fail("no illegal instruction decoded");
    if (fs_off_illegal == 0 || rm_reserved_illegal == 0 || frm_reserved_illegal == 0 ||
        dyn_resolved == 0) begin
      tb_fail("an FP illegal case or a DYN resolution never happened");
    end
    if (kills == 0 || flushes == 0 || stalls == 0) tb_fail("no kill, flush or stall");
    if (checked != 65536 + NUM_RANDOM) begin
      tb_fail($sformatf("%0d instructions checked, %0d expected", checked, 65536 + NUM_RANDOM));
    end
    $display("tb_decode: W=%0d, %0d instructions checked (%0d illegal)", W, checked,
             class_seen["illegal"]);
    $display("  %0d RVC parcels vs model, %0d kills, %0d flushes, %0d stall cycles, %0d cycles",
             rvc_checked - rvc_fp_not_in_model, kills, flushes, stalls, cycle);
    $display("  %0d RVC FP parcels not compared (the model does not expand them)",
             rvc_fp_not_in_model);
    $display("  FP: %0d illegal with FS Off, %0d reserved rm, %0d DYN with reserved frm,",
             fs_off_illegal, rm_reserved_illegal, frm_reserved_illegal);
    $display("    %0d DYN resolved", dyn_resolved);
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
