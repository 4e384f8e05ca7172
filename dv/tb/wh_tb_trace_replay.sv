// wh_tb_trace_replay: drives the trace interface without a core, for the bench-only
// check of the monitor, scoreboard, model and QEMU comparison path (tb_trace_replay).
// Records come from a producer reference model stepping alone (the standalone
// harness's loop: I/O loads read 0, time from the bench's mtime) or from a commit log
// in the text format (rd_valid = a destination is given; a trap line is an interrupt
// when bit 63 of its cause is set; the format has no entered privilege, so M is
// driven, which holds for the machine-mode programs). They are packed into cycles of 0
// to W slots at random; a trap ends its cycle after the slots, and so do an xRET and
// a change of privilege. Records start after the core reset of the run has been
// asserted and released. One record can be corrupted on purpose (corrupt_kind at
// record corrupt_at) to show that the checkers report it.
class wh_tb_trace_replay;
  // Corruptions
  localparam int C_NONE = 0;
  localparam int C_DATA = 1;  // write data of the first record with a destination
  localparam int C_PC = 2;
  localparam int C_INSN = 3;
  localparam int C_DROP = 4;  // a record is left out
  localparam int C_CAUSE = 5;  // cause of the first trap record
  localparam int C_RD_VALID = 6;  // destination flag of the first record with one
  localparam int C_EPC = 7;  // epc of the first trap record
  localparam int C_EXTRA = 8;  // a record is sent twice
  localparam int C_RD_FP = 9;  // register class (rd_fp) of the first record with a destination
  localparam int C_LAST = 9;

  virtual wh_tb_trace_if vif;
  int unsigned           width;
  wh_tb_io               io;
  wh_tb_rng              rng;
  wh_model               producer;
  wh_tb_qemu_log         text;
  bit                    irq_from_io;  // producer takes the interrupt agent's levels
  int                    corrupt_kind;
  longint unsigned       corrupt_at;
  bit                    corrupted;
  longint unsigned       n_sent;
  bit                    source_done;
  string                 error;
  protected wh_commit_rec la_rec;  // look-ahead record
  protected wh_trap_rec  la_trap;
  protected bit          la_valid;
  protected wh_commit_rec dup_rec;  // a record to send again (C_EXTRA)
  protected bit          active;
  protected bit          reset_seen;  // records start after the next reset of the run

  function new(virtual wh_tb_trace_if vif_arg, int unsigned width_arg, wh_tb_io io_arg,
               int unsigned seed);
    vif = vif_arg;
    width = width_arg;
    io = io_arg;
    rng = new(64'(seed), 64'h7E9);
    active = 1'b0;
    irq_from_io = 1'b0;
  endfunction

  // Starts a replay from a producer model running the image at hex, or from a log.
  function string start(string hex, string log, int kind, longint unsigned at);
    string err;
    producer = null;
    text = null;
    corrupt_kind = kind;
    corrupt_at = at;
    corrupted = 1'b0;
    n_sent = 0;
    source_done = 1'b0;
    la_valid = 1'b0;
    dup_rec = null;
    reset_seen = 1'b0;
    error = "";
    if (hex == "" && log == "") return "";
    if (hex != "") begin
      producer = new();
      producer.reset(64'h8000_0000, 64'd0);
      if (producer.load_hex(hex, err) <= 0) return {"producer model: ", err};
    end else begin
      text = new();
      err = text.open(log);
      if (err != "") return err;
    end
    active = 1'b1;
    return "";
  endfunction

  // Starts a replay from a producer model running the image in mem (a generated
  // stream), with the bench's memory map and error regions.
  function void start_mem(wh_tb_mem mem, wh_tb_err_region regions[$]);
    bit [63:0]  addrs[$];
    bit [127:0] beat;
    bit [63:0]  base[$];
    bit [63:0]  size[$];
    void'(start("", "", C_NONE, 0));
    text = null;
    producer = new();
    producer.reset(64'h8000_0000, 64'd0);
    wh_tb_io::unmapped_ranges(base, size);
    foreach (base[i]) producer.add_access_fault_region(base[i], size[i]);
    foreach (regions[i]) begin
      if (regions[i].faults_access()) begin
        producer.add_access_fault_region(regions[i].base, regions[i].size);
      end
    end
    mem.beat_addresses(addrs);
    foreach (addrs[i]) begin
      beat = mem.read_beat(addrs[i]);
      producer.write_mem(addrs[i], beat[63:0], 8);
      producer.write_mem(addrs[i] + 64'd8, beat[127:64], 8);
    end
    active = 1'b1;
  endfunction

  function void stop();
    active = 1'b0;
    if (text != null) text.close();
  endfunction

  // Next record of the source, uncorrupted.
  protected function bit source_next(output wh_commit_rec r, output wh_trap_rec t);
    string err;
    r = null;
    t = null;
    if (source_done) return 1'b0;
    if (producer != null) begin
      if (producer.finished()) begin
        source_done = 1'b1;
        return 1'b0;
      end
      producer.set_time(io.mtime);
      if (irq_from_io) begin
        producer.set_irq(io.irq_levels[11], io.irq_levels[9], io.irq_levels[7] || io.timer_level(),
                         io.irq_levels[3] || io.msip);
      end
      producer.step(r, t);
      // The I/O stores reach the bench's devices as the bus would bring them.
      if (r != null && r.mem_valid && r.mem_write && r.mem_io) io_store(r);
      return 1'b1;
    end
    if (!text.next(err)) begin
      if (err != "") error = err;
      source_done = 1'b1;
      return 1'b0;
    end
    if (text.is_trap) begin
      t = new();
      t.cause = text.cause;
      t.epc = text.epc;
      t.tval = text.tval;
      t.interrupt = text.cause[63];
      t.priv = 2'd3;
    end else begin
      r = new();
      r.pc = text.pc;
      r.insn = text.insn;
      r.priv = text.priv;
      r.rd = text.rd;
      r.rd_valid = text.has_rd;
      r.rd_fp = text.rd_fp;
      r.rd_data = text.data;
    end
    return 1'b1;
  endfunction

  // Next record with the planted corruption applied.
  protected function bit next_record(output wh_commit_rec r, output wh_trap_rec t);
    if (!source_next(r, t)) return 1'b0;
    if (corrupted || corrupt_kind == C_NONE || n_sent < corrupt_at) return 1'b1;
    case (corrupt_kind)
      C_DATA:
      if (r != null && r.rd_valid) begin
        r.rd_data ^= 64'h1;
        corrupted = 1'b1;
      end
      C_PC:
      if (r != null) begin
        r.pc += 64'd4;
        corrupted = 1'b1;
      end
      C_INSN:
      if (r != null) begin
        r.insn ^= 32'h0010_0000;
        corrupted = 1'b1;
      end
      C_DROP: begin
        corrupted = 1'b1;
        return source_next(r, t);
      end
      C_CAUSE:
      if (t != null) begin
        t.cause ^= 64'h1;
        corrupted = 1'b1;
      end
      C_RD_VALID:
      if (r != null && r.rd_valid) begin
        r.rd_valid = 1'b0;
        corrupted = 1'b1;
      end
      C_EPC:
      if (t != null) begin
        t.epc += 64'd4;
        corrupted = 1'b1;
      end
      C_EXTRA:
      if (r != null) begin
        dup_rec = copy(r);
        corrupted = 1'b1;
      end
      C_RD_FP:
      if (r != null && r.rd_valid) begin
        r.rd_fp = !r.rd_fp;
        corrupted = 1'b1;
      end
      default: ;
    endcase
    return 1'b1;
  endfunction

  protected function void io_store(wh_commit_rec r);
    bit [63:0] a;
    bit [7:0]  strb;
    a = r.mem_paddr & ~64'd7;
    strb = 8'((16'd1 << r.mem_size) - 16'd1) << r.mem_paddr[2:0];
    io.write_dw(a, r.mem_wdata << (8 * r.mem_paddr[2:0]), strb);
  endfunction

  protected static function wh_commit_rec copy(wh_commit_rec a);
    wh_commit_rec b;
    b = new();
    b.pc = a.pc;
    b.insn = a.insn;
    b.priv = a.priv;
    b.rd = a.rd;
    b.rd_valid = a.rd_valid;
    b.rd_fp = a.rd_fp;
    b.rd_data = a.rd_data;
    return b;
  endfunction

  protected function bit peek(output wh_commit_rec r, output wh_trap_rec t);
    if (!la_valid && dup_rec != null) begin
      la_rec = dup_rec;
      la_trap = null;
      dup_rec = null;
      la_valid = 1'b1;
    end
    if (!la_valid) la_valid = next_record(la_rec, la_trap);
    r = la_rec;
    t = la_trap;
    return la_valid;
  endfunction

  protected function void consume();
    la_valid = 1'b0;
    n_sent++;
  endfunction

  protected static function bit is_xret(bit [31:0] i);
    return i == 32'h3020_0073 || i == 32'h1020_0073 || i == 32'h7B20_0073;
  endfunction

  protected task drive_idle();
    vif.valid = '0;
    vif.retire_count = '0;
    vif.trap_valid = 1'b0;
    vif.trap_interrupt = 1'b0;
    vif.trap_debug = 1'b0;
  endtask

  task run();
    wh_commit_rec r;
    wh_trap_rec   t;
    int unsigned  n;
    int unsigned  want;
    bit [1:0]     priv;
    bit           ended;
    drive_idle();
    vif.priv = 2'd3;
    forever begin
      @(posedge vif.clk);
      #1ps;
      drive_idle();
      if (vif.rst_n !== 1'b1) reset_seen = 1'b1;
      if (!active || !reset_seen || vif.rst_n !== 1'b1) continue;
      want = rng.chance(20) ? 0 : int'(rng.range(1, 64'(width)));
      n = 0;
      ended = 1'b0;
      while (n < want && !ended && peek(
          r, t
      ) && r != null) begin
        if (n > 0 && r.priv != priv) break;
        priv = r.priv;
        vif.pc[n] = r.pc;
        vif.insn[n] = r.insn;
        vif.rd_valid[n] = r.rd_valid;
        vif.rd_fp[n] = r.rd_valid && r.rd_fp;
        vif.rd[n] = r.rd_valid ? r.rd : 5'd0;
        vif.rd_data[n] = r.rd_data;
        vif.valid[n] = 1'b1;
        n++;
        consume();
        ended = is_xret(r.insn);
      end
      vif.retire_count = 3'(n);
      if (n > 0) vif.priv = priv;
      if (!ended && peek(r, t) && t != null) begin
        vif.trap_valid = 1'b1;
        vif.trap_interrupt = t.interrupt;
        vif.trap_debug = t.debug;
        vif.trap_cause = t.cause;
        vif.trap_tval = t.tval;
        vif.trap_epc = t.epc;
        vif.trap_priv = t.priv;
        consume();
      end
    end
  endtask
endclass
