// Unit test of the aligner (wh_aligner) and the instruction buffer (wh_ibuf) against a
// model of the boundary rules of the front-end chapter of the microarchitecture document.
//
// The bench writes a code region of random 16- and 32-bit instructions (about one in six a
// control transfer, in every 16- and 32-bit form) and walks it like the fetch unit: each
// FTQ entry starts at an instruction, may be predicted taken at a control transfer of the
// block (then a random instruction is the next start), and a taken straddling transfer
// brings a continuation block. Some entries carry a wrong prediction (a position that is
// not the start of a transfer of that length): the aligner must deliver the block as a
// fall-through, clear the fetch block queue and request the fix; the bench then feeds the
// wrong-path blocks it had queued only if the aligner failed to drop them. A direct jump
// (JAL, C.J) or a return (JALR x0, 0(ra or t0) with rd not a link register, C.JR ra or t0)
// delivered before the predicted-taken transfer must end the entry, predicted taken, with
// an IF2 redirect carrying its position, length, type and offset (the chapter's rules,
// decoded here from the ISA manual's encodings). Blocks may
// carry a fetch fault; kills and flushes come at random. Decode takes the slots under
// random back-pressure; every slot (pc, bits, length, FTQ index and offset, prediction,
// fault, MOP pointer) is compared in order with the instructions the model expects. A
// phase without back-pressure and faults measures the delivery rate.
module tb_aligner;
  import tb_common_pkg::*;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  parameter int unsigned CONFIG = 0;
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned IB = CFG.ibuf_entries;

  localparam longint unsigned SEED = 64'hA119_0000_0000_0005;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned PARCELS = 8192;  // code region: 16 KiB
  localparam vaddr_t CODE_BASE = 64'h0000_0000_8000_0000;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned PHASE_CYCLES[4] = '{60000, 30000, 100, 5000};

  logic clk;
  logic rst_n;
  int unsigned cycle;
  longint unsigned rng;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic item_valid;
  fbq_item_t item;
  logic item_ready;
  logic redirect;
  logic redirect_clear;
  logic [4:0] ibuf_free;
  logic [3:0] wr_count;
  fetch_slot_t wr_slot[FETCH_PARCELS];
  logic fix_now;
  if2_redirect_t fix;

  wh_fetch_if #(.WIDTH(W)) fetch_if ();

  wh_aligner u_aligner (
      .clk             (clk),
      .rst_n           (rst_n),
      .item_valid_i    (item_valid),
      .item_i          (item),
      .item_ready_o    (item_ready),
      .redirect_i      (redirect),
      .redirect_clear_i(redirect_clear),
      .ibuf_free_i     (ibuf_free),
      .wr_count_o      (wr_count),
      .wr_slot_o       (wr_slot),
      .fix_now_o       (fix_now),
      .fix_o           (fix)
  );

  wh_ibuf #(
      .ENTRIES(IB),
      .WIDTH  (W)
  ) u_ibuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush_i   (redirect && redirect_clear),
      .wr_count_i(wr_count),
      .wr_slot_i (wr_slot),
      .free_o    (ibuf_free),
      .fetch_o   (fetch_if)
  );


  // ---------------------------------------------------------------------------
  // Code region
  // ---------------------------------------------------------------------------
  logic [15:0] code[PARCELS+2];
  bit is_start[PARCELS+2];
  bit is_cfi[PARCELS+2];
  bit is_len32[PARCELS+2];

  function automatic logic [15:0] rvc_plain();
    logic [15:0] p;
    p = 16'(rng_next(rng));
    unique case (rng_range(
        rng, 0, 2
    ))
      0: p[1:0] = 2'b00;
      1: begin
        p[1:0] = 2'b01;
        p[15:13] = 3'(rng_range(rng, 0, 4));  // not C.J, C.BEQZ, C.BNEZ
      end
      default: begin
        p[1:0] = 2'b10;
        if (p[15:13] == 3'b100) p[15:13] = 3'b000;  // not C.JR, C.JALR, C.MV, C.ADD
      end
    endcase
    return p;
  endfunction

  function automatic logic [15:0] rvc_cfi();
    logic [15:0] p;
    p = 16'(rng_next(rng));
    unique case (rng_range(
        rng, 0, 3
    ))
      0: {p[15:13], p[1:0]} = {3'b101, 2'b01};  // C.J
      1: {p[15:13], p[1:0]} = {3'b110, 2'b01};  // C.BEQZ
      2: {p[15:13], p[1:0]} = {3'b111, 2'b01};  // C.BNEZ
      default: begin  // C.JR or C.JALR
        p[15:13] = 3'b100;
        p[6:2] = 5'd0;
        if (p[11:7] == 5'd0) p[11:7] = 5'd1;
        p[1:0] = 2'b10;
      end
    endcase
    return p;
  endfunction

  function automatic logic [31:0] i32(bit cfi);
    logic [31:0] x;
    logic [6:0] plain[6];
    logic [6:0] jumps[3];
    plain = '{7'b0110011, 7'b0010011, 7'b0000011, 7'b0100011, 7'b0110111, 7'b0010111};
    jumps = '{7'b1101111, 7'b1100111, 7'b1100011};
    x = 32'(rng_next(rng));
    x[6:0] = cfi ? jumps[rng_range(rng, 0, 2)] : plain[rng_range(rng, 0, 5)];
    return x;
  endfunction

  task automatic make_code(int unsigned rvc_pct);
    int unsigned p;
    p = 0;
    for (int i = 0; i < PARCELS + 2; i++) begin
      is_start[i] = 1'b0;
      is_cfi[i] = 1'b0;
      is_len32[i] = 1'b0;
    end
    while (p < PARCELS) begin
      bit cfi;
      cfi = rng_chance(rng, 16);
      is_start[p] = 1'b1;
      is_cfi[p] = cfi;
      if (rng_chance(rng, rvc_pct)) begin
        code[p] = cfi ? rvc_cfi() : rvc_plain();
        p++;
      end else begin
        logic [31:0] x;
        x = i32(cfi);
        is_len32[p] = 1'b1;
        code[p] = x[15:0];
        code[p+1] = x[31:16];
        p += 2;
      end
    end
    code[PARCELS] = 16'h0001;
    code[PARCELS+1] = 16'h0001;
  endtask

  function automatic fetch_block_t chunk(int unsigned first_parcel);
    fetch_block_t d;
    for (int i = 0; i < 8; i++) d[16*i+:16] = code[first_parcel+i];
    return d;
  endfunction

  function automatic int unsigned random_start();
    int unsigned p;
    do p = rng_range(rng, 0, PARCELS - 64); while (!is_start[p]);
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch emulation: items to the aligner and the instructions the model expects
  // ---------------------------------------------------------------------------
  fbq_item_t items[$];
  fetch_slot_t expected[$];
  // Generation state
  int unsigned gen_parcel;  // start of the next entry (parcel index)
  int unsigned gen_ftq;
  bit gen_stopped;  // after a fault: nothing until a redirect
  bit gen_wrong_path;  // after a wrong prediction: items that the fix must drop
  int unsigned fix_expect_ftq;
  bit fix_expected;
  int unsigned fix_due;  // cycle in which the FTQ redirect of the fix is driven
  int unsigned fix_req_ftq;  // entry of that fix
  if2_redirect_t fix_expect_rec;  // the record the model expects (valid and entry apart)
  if2_redirect_t fix_req_rec;
  // Pending straddling instruction of the model
  bit m_pend;
  fetch_slot_t m_pend_slot;
  // Rates
  int unsigned fault_pct;
  int unsigned wrong_pct;
  int unsigned taken_pct;
  int unsigned kill_permille;
  int unsigned ready_pct;
  int unsigned supply_pct;
  // Counts
  int unsigned n_insn;
  int unsigned n_rvc;
  int unsigned n_straddle;
  int unsigned n_straddle_taken;
  int unsigned n_fix;
  int unsigned n_jump;
  int unsigned n_ret;
  int unsigned n_fault;
  int unsigned n_fault_second;
  int unsigned n_kill;

  function automatic fetch_slot_t slot_at(int unsigned p, int unsigned ftq, mop_ptr_t mop,
                                          bit pred);
    fetch_slot_t s;
    s = '0;
    s.is_rvc = !is_len32[p];
    s.insn = is_len32[p] ? {code[p+1], code[p]} : {16'd0, code[p]};
    s.pc = CODE_BASE + vaddr_t'(2 * p);
    s.ftq_idx = ftq_idx_t'(ftq);
    s.ftq_offset = ftq_offset_t'(p % 8);
    s.pred_taken = pred;
    s.mop_ptr = mop;
    return s;
  endfunction

  function automatic mop_ptr_t [FETCH_PARCELS-1:0] random_mop();
    mop_ptr_t [FETCH_PARCELS-1:0] m;
    for (int i = 0; i < 8; i++) m[i] = mop_ptr_t'(rng_next(rng));
    return m;
  endfunction

  // IF2 redirect of the instruction at parcel q (position p of its block): JAL (a call
  // when rd is ra or t0) and C.J with their offsets; JALR with rd not ra/t0, rs1 ra or t0
  // and offset 0, and C.JR ra or t0, are returns. A 32-bit one at position 7 is not.
  function automatic bit if2_jump(int unsigned q, int unsigned p, output if2_redirect_t r);
    logic [31:0] x;
    logic [15:0] h;
    bit link_rd;
    bit link_rs1;
    r = '0;
    r.pos = pos_t'(p);
    if (is_len32[q]) begin
      if (p == 7) return 1'b0;
      x = {code[q+1], code[q]};
      link_rd = x[11:7] == 5'd1 || x[11:7] == 5'd5;
      link_rs1 = x[19:15] == 5'd1 || x[19:15] == 5'd5;
      r.len32 = 1'b1;
      if (x[6:0] == 7'b1101111) begin
        r.kind = IF2_JUMP;
        r.cfi = link_rd ? CFI_CALL : CFI_JAL;
        r.imm = {x[31], x[19:12], x[20], x[30:21], 1'b0};
        return 1'b1;
      end
      if (x[6:0] == 7'b1100111 && x[14:12] == 3'b000 && !link_rd && link_rs1 &&
          x[31:20] == 12'd0) begin
        r.kind = IF2_RET;
        r.cfi = CFI_RET;
        return 1'b1;
      end
      return 1'b0;
    end
    h = code[q];
    if (h[1:0] == 2'b01 && h[15:13] == 3'b101) begin
      logic [11:0] off;
      off = {h[12], h[8], h[10:9], h[6], h[7], h[2], h[11], h[5:3], 1'b0};
      r.kind = IF2_JUMP;
      r.cfi = CFI_JAL;
      r.imm = JUMP_IMM_BITS'(signed'(off));
      return 1'b1;
    end
    if (h[1:0] == 2'b10 && h[15:12] == 4'b1000 && h[6:2] == 5'd0 &&
        (h[11:7] == 5'd1 || h[11:7] == 5'd5)) begin
      r.kind = IF2_RET;
      r.cfi = CFI_RET;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Generate the items of one FTQ entry
  task automatic gen_entry();
    fbq_item_t it;
    int unsigned base;
    int unsigned start;
    int unsigned tpos;
    bit taken;
    bit wrong;
    bit fault;
    int unsigned end_pos;
    bit jump;
    if2_redirect_t jrec;
    base = gen_parcel & ~32'd7;
    start = gen_parcel % 8;
    if (base + 16 > PARCELS) begin
      gen_stopped = 1'b1;  // end of the region: wait for a redirect
      return;
    end
    it = '0;
    it.data = chunk(base);
    it.ftq_idx = ftq_idx_t'(gen_ftq);
    it.base = block_base_t'((CODE_BASE + vaddr_t'(2 * base)) >> 4);
    it.start_pos = pos_t'(start);
    it.mop = random_mop();
    fault = !gen_wrong_path && rng_chance(rng, fault_pct);
    // Prediction: a control transfer of the block, or (wrong) another position or length
    taken = 1'b0;
    wrong = 1'b0;
    tpos = 0;
    if (!fault && rng_chance(rng, wrong_pct)) begin
      tpos = rng_range(rng, start, 7);
      wrong = 1'b1;
      it.taken = 1'b1;
      it.taken_pos = pos_t'(tpos);
      it.taken_len32 = rng_chance(rng, 50);
      // A right guess is not a wrong prediction
      if (is_start[base+tpos] && is_cfi[base+tpos] && it.taken_len32 == is_len32[base+tpos] &&
          !(m_pend && tpos == 0)) begin
        wrong = 1'b0;
        taken = 1'b1;
      end
    end else if (!fault && rng_chance(rng, taken_pct)) begin
      for (int p = start; p < 8; p++) begin
        if (is_start[base+p] && is_cfi[base+p] && !(m_pend && p == 0) && !taken && rng_chance(
                rng, 60
            )) begin
          taken = 1'b1;
          tpos = p;
        end
      end
      it.taken = taken;
      it.taken_pos = pos_t'(tpos);
      it.taken_len32 = is_len32[base+tpos];
    end
    if (fault) begin
      it.exc_valid = 1'b1;
      it.exc_code = rng_chance(rng, 50) ? EXC_INSN_ACCESS : EXC_INSN_PAGE_FAULT;
    end
    items.push_back(it);
    if (gen_wrong_path) begin
      // Wrong path behind a wrong prediction: expect nothing
      gen_parcel = taken ? random_start() : base + 8;
      gen_ftq++;
      return;
    end
    // Model: the pending straddling instruction completes with this block
    if (fault) begin
      if (m_pend) begin
        m_pend_slot.insn = '0;
        m_pend_slot.is_rvc = 1'b0;
        m_pend_slot.exc = '{valid: 1'b1, code: it.exc_code, second_parcel: 1'b1};
        expected.push_back(m_pend_slot);
        n_fault_second++;
      end else begin
        fetch_slot_t s;
        s = '0;
        s.pc = CODE_BASE + vaddr_t'(2 * (base + start));
        s.ftq_idx = it.ftq_idx;
        s.ftq_offset = ftq_offset_t'(start);
        s.exc = '{valid: 1'b1, code: it.exc_code, second_parcel: 1'b0};
        expected.push_back(s);
      end
      m_pend = 1'b0;
      n_fault++;
      gen_stopped = 1'b1;
      return;
    end
    end_pos = (taken && !wrong) ? tpos : 7;
    // A jump or return before the predicted-taken transfer ends the entry
    jump = 1'b0;
    for (int p = int'(start); p <= int'(end_pos); p++) begin
      if2_redirect_t r;
      if (jump || !is_start[base+p] || (m_pend && p == 0)) continue;
      if (taken && !wrong && p == int'(tpos)) continue;
      if (if2_jump(base + p, p, r)) begin
        jump = 1'b1;
        jrec = r;
      end
    end
    if (jump) end_pos = jrec.pos;
    if (m_pend) expected.push_back(m_pend_slot);
    m_pend = 1'b0;
    for (int p = 0; p < 8; p++) begin
      int unsigned q;
      q = base + p;
      if (p < int'(start) || p > int'(end_pos) || !is_start[q]) continue;
      if (p == 0 && start == 0 && !is_start[q]) continue;
      if (is_len32[q] && p == 7) begin
        // First half: the instruction completes with the next block
        m_pend = 1'b1;
        m_pend_slot = slot_at(q, gen_ftq, it.mop[p], taken && !wrong && tpos == 7);
        n_straddle++;
      end else begin
        expected.push_back(
            slot_at(q, gen_ftq, it.mop[p], (taken && !wrong && p == tpos) || (jump && p == end_pos)
            ));
      end
    end
    if (wrong || jump) begin
      if (jump) begin
        fix_expect_rec = jrec;
        if (jrec.kind == IF2_RET) n_ret++;
        else n_jump++;
      end else begin
        fix_expect_rec = '0;
        fix_expect_rec.kind = IF2_FALL;
        n_fix++;
      end
      fix_expect_rec.btb_inv = wrong;
      fix_expected = 1'b1;
      fix_expect_ftq = gen_ftq;
      gen_wrong_path = 1'b1;
      gen_parcel = random_start();
      gen_ftq++;
      return;
    end
    if (taken && tpos == 7 && is_len32[base+7]) begin
      // Continuation block for the second parcel of the taken straddling transfer
      fbq_item_t c;
      c = '0;
      c.data = chunk(base + 8);
      c.ftq_idx = ftq_idx_t'(gen_ftq);
      c.base = it.base + 1'b1;
      c.cont = 1'b1;
      if (rng_chance(rng, fault_pct)) begin
        c.exc_valid = 1'b1;
        c.exc_code = EXC_INSN_PAGE_FAULT;
        m_pend_slot.insn = '0;
        m_pend_slot.is_rvc = 1'b0;
        m_pend_slot.exc = '{valid: 1'b1, code: c.exc_code, second_parcel: 1'b1};
        n_fault_second++;
        n_fault++;
        gen_stopped = 1'b1;
      end
      items.push_back(c);
      expected.push_back(m_pend_slot);
      m_pend = 1'b0;
      n_straddle_taken++;
    end
    gen_parcel = taken ? random_start() : base + 8;
    gen_ftq++;
  endtask

  // Restart of fetch at a random instruction (kill or flush)
  task automatic restart();
    items.delete();
    expected.delete();
    m_pend = 1'b0;
    gen_stopped = 1'b0;
    gen_wrong_path = 1'b0;
    fix_expected = 1'b0;
    gen_parcel = random_start();
    gen_ftq++;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  task automatic check_slot(fetch_slot_t got);
    fetch_slot_t exp;
    if (expected.size() == 0) tb_fail($sformatf("cycle %0d: slot %h not expected", cycle, got.pc));
    exp = expected.pop_front();
    if (got !== exp) begin
      $display("got  pc %h insn %h rvc %0d ftq %0d off %0d pred %0d exc %b mop %b", got.pc,
               got.insn, got.is_rvc, got.ftq_idx, got.ftq_offset, got.pred_taken, got.exc,
               got.mop_ptr);
      $display("want pc %h insn %h rvc %0d ftq %0d off %0d pred %0d exc %b mop %b", exp.pc,
               exp.insn, exp.is_rvc, exp.ftq_idx, exp.ftq_offset, exp.pred_taken, exp.exc,
               exp.mop_ptr);
      tb_fail($sformatf("cycle %0d: slot differs from the model", cycle));
    end
    n_insn++;
    if (got.is_rvc) n_rvc++;
  endtask

  task automatic run_cycles(int unsigned n);
    for (int unsigned c = 0; c < n; c++) begin
      bit kill;
      // Inputs of this cycle
      kill = rng_range(rng, 0, 999) < kill_permille;
      redirect = kill || (fix_due == cycle);
      redirect_clear = kill;
      while (!gen_stopped && items.size() < QUEUE_DEPTH) gen_entry();
      item_valid = items.size() != 0 && rng_chance(rng, supply_pct);
      item = (items.size() != 0) ? items[0] : '0;
      fetch_if.ready = rng_chance(rng, ready_pct);
      #1ns;
      // Outputs of this cycle
      for (int i = 0; i < int'(W); i++) begin
        if (i > 0 && fetch_if.valid[i] && !fetch_if.valid[i-1]) tb_fail("slot gap");
        if (fetch_if.valid[i] && fetch_if.ready) check_slot(fetch_if.slot[i]);
      end
      if (kill && fetch_if.valid != '0) tb_fail("valid slot in a kill cycle");
      if (fix.valid != (fix_due == cycle)) tb_fail($sformatf("cycle %0d: fix request", cycle));
      if (fix.valid && int'(fix.ftq_idx) != (fix_req_ftq & 32'h1F)) begin
        tb_fail("fix request for the wrong entry");
      end
      if (fix.valid && (fix.kind !== fix_req_rec.kind || fix.btb_inv !== fix_req_rec.btb_inv ||
                        (fix.kind != IF2_FALL && (fix.pos !== fix_req_rec.pos ||
                         fix.len32 !== fix_req_rec.len32 || fix.cfi !== fix_req_rec.cfi ||
                         (fix.kind == IF2_JUMP && fix.imm !== fix_req_rec.imm))))) begin
        $display("got  kind %s inv %0d pos %0d len32 %0d cfi %s imm %h", fix.kind.name(),
                 fix.btb_inv, fix.pos, fix.len32, fix.cfi.name(), fix.imm);
        $display("want kind %s inv %0d pos %0d len32 %0d cfi %s imm %h", fix_req_rec.kind.name(),
                 fix_req_rec.btb_inv, fix_req_rec.pos, fix_req_rec.len32, fix_req_rec.cfi.name(),
                 fix_req_rec.imm);
        tb_fail($sformatf("cycle %0d: IF2 redirect record differs from the model", cycle));
      end
      if (item_ready) begin
        fbq_item_t taken_item;
        taken_item = items.pop_front();
        if (fix_now) begin
          if (!fix_expected || int'(taken_item.ftq_idx) != (fix_expect_ftq & 32'h1F)) begin
            tb_fail($sformatf("cycle %0d: unexpected fix", cycle));
          end
          // The FBQ is cleared; fetch continues after the fixed block
          items.delete();
          fix_expected = 1'b0;
          gen_wrong_path = 1'b0;
          gen_stopped = 1'b0;
          // After a fall-through fix the next block, after a jump its target (any
          // instruction: the target is the FTQ's business)
          gen_parcel = (fix_expect_rec.kind == IF2_FALL) ?
              int'((taken_item.base << 3) - (CODE_BASE >> 1)) + 8 : random_start();
          gen_ftq = fix_expect_ftq + 1;
          fix_due = cycle + 1;
          fix_req_ftq = fix_expect_ftq;
          fix_req_rec = fix_expect_rec;
        end else if (fix_expected && int'(taken_item.ftq_idx) == (fix_expect_ftq & 32'h1F)) begin
          tb_fail($sformatf("cycle %0d: wrong prediction not fixed", cycle));
        end
      end
      @(posedge clk);
      #0.1ns;
      if (kill) begin
        restart();
        n_kill++;
      end
      // A fault stops fetch until the trap flushes
      if (gen_stopped && items.size() == 0 && expected.size() == 0 && rng_chance(rng, 20)) begin
        redirect = 1'b1;
        redirect_clear = 1'b1;
        #1ns;
        @(posedge clk);
        #0.1ns;
        restart();
      end
    end
  endtask

  initial begin : p_main
    int unsigned start_cycle;
    int unsigned start_insn;
    real rate;
    rng = SEED;
    {n_insn, n_rvc, n_straddle, n_straddle_taken, n_fix, n_fault, n_fault_second, n_kill} = '0;
    {n_jump, n_ret} = '0;
    m_pend = 1'b0;
    fix_expected = 1'b0;
    fix_due = 32'hFFFF_FFFF;
    gen_ftq = 0;
    redirect = 1'b0;
    redirect_clear = 1'b0;
    item_valid = 1'b0;
    item = '0;
    fetch_if.ready = 1'b0;
    make_code(50);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1ns;
    rst_n = 1'b1;
    restart();

    // The phases, each a setting and a run of cycles; run_cycles is called from one place
    // (the simulator inlines a task at each of its calls)
    for (int ph = 0; ph < 4; ph++) begin
      unique case (ph)
        0: begin
          // Phase 1: everything at random
          fault_pct = 2;
          wrong_pct = 4;
          taken_pct = 40;
          kill_permille = 4;
          ready_pct = 70;
          supply_pct = 85;
        end
        1: begin
          // Phase 2: mostly 32-bit code, reset in the middle of traffic
          make_code(15);
          rst_n = 1'b0;
          @(posedge clk);
          #0.1ns;
          rst_n = 1'b1;
          restart();
        end
        2: begin
          // Phase 3: delivery rate with full supply, no back-pressure, no faults or kills
          make_code(60);
          fault_pct = 0;
          wrong_pct = 0;
          kill_permille = 0;
          ready_pct = 100;
          supply_pct = 100;
          redirect = 1'b1;
          redirect_clear = 1'b1;
          @(posedge clk);
          #0.1ns;
          restart();
          redirect = 1'b0;
        end
        default: begin
          start_cycle = cycle;
          start_insn = n_insn;
        end
      endcase
      run_cycles(PHASE_CYCLES[ph]);
    end
    rate = real'(n_insn - start_insn) / real'(cycle - start_cycle);
    $display("delivery: %0.2f instructions a cycle at decode width %0d", rate, W);
    if (rate < 0.85 * W) tb_fail($sformatf("delivery rate %0.2f below %0.2f", rate, 0.85 * W));

    $display("instructions %0d (rvc %0d) straddles %0d taken %0d fixes %0d faults %0d (%0d on",
             n_insn, n_rvc, n_straddle, n_straddle_taken, n_fix, n_fault, n_fault_second);
    $display("  a second half) kills %0d; IF2 redirects: %0d jumps, %0d returns", n_kill, n_jump,
             n_ret);
    if (n_straddle < 500 || n_straddle_taken < 50 || n_fix < 50 || n_fault < 50 ||
        n_fault_second < 5 || n_kill < 50 || n_jump < 50 || n_ret < 20) begin
      tb_fail("not every event class was reached");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
