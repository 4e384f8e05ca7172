// tb_trace_replay: bench-only check of the trace monitor, scoreboard, reference model,
// QEMU-log comparison and commit-log writer, without the core. A replay driver puts a
// known-good record stream on the trace interface: a producer reference model running
// +hex alone (the standalone harness's loop), or, with +replay_log=<file>, a commit
// log (for example the program's QEMU log). The environment checks it exactly as it
// checks the core, against a second model loaded with +hex and, if given, +qemu_log.
// The run must pass with every record accepted.
// With +replay_random=1 the stream is a generated random stream (the random test's
// generator and +seed, +rand_* settings); with +rand_irq=1 the producer takes the
// interrupt agent's levels, so the interrupt path, the acknowledge device and the
// stream's handler are exercised.
// With +replay_corrupt=1 the stream is replayed once per planted corruption (write
// data, pc, instruction, a dropped record, trap cause, destination flag, trap epc, a
// record sent twice, the destination's register class): each must be reported by the scoreboard at or after the record
// where it was planted, with the field named. Then the QEMU-log comparator alone is
// given differing records (pc, instruction, destination, data, trap cause, kind, the
// destination's register class), each
// of which it must report, and a counter read with other data, which it must not (a
// two-line log written into +scratch_dir, default build/tb).
module tb_trace_replay #(
  parameter int unsigned W = 4
);
  import wh_model_pkg::*;
  import wh_tb_pkg::*;

  logic core_clk;
  logic sys_clk;

  wh_tb_reset_if u_reset_if (
      .core_clk(core_clk),
      .sys_clk (sys_clk)
  );
  wh_tb_axi_if u_axi_if (.clk(sys_clk));
  wh_tb_trace_if u_trace_if (.clk(core_clk));
  wh_tb_irq_if u_irq_if (.clk(core_clk));
  wh_tb_debug_if u_debug_if (.clk(core_clk));
  wh_tb_mtime_if u_mtime_if (.clk(sys_clk));

  initial begin
    core_clk = 1'b0;
    forever #1250ps core_clk = ~core_clk;
  end

  initial begin
    sys_clk = 1'b0;
    #777ps;
    forever #2000ps sys_clk = ~sys_clk;
  end

  // No core: the AXI master side is idle.
  assign u_axi_if.rst_n = u_reset_if.sys_rst_n;
  assign u_trace_if.rst_n = u_reset_if.core_rst_n;
  assign u_axi_if.arvalid = 1'b0;
  assign u_axi_if.awvalid = 1'b0;
  assign u_axi_if.wvalid = 1'b0;
  assign u_axi_if.rready = 1'b1;
  assign u_axi_if.bready = 1'b1;
  assign u_debug_if.debug_mode = 1'b0;
  assign u_debug_if.debug_halted = 1'b0;

  localparam string KIND_NAME[10] = '{
      "none",
      "write data",
      "pc",
      "instruction",
      "dropped record",
      "trap cause",
      "destination flag",
      "trap epc",
      "record sent twice",
      "register class"
  };
  localparam string KIND_FIELD[10] = '{
      "",
      "rd data",
      "pc ",
      "insn ",
      "",
      "cause ",
      "rd_valid ",
      "epc ",
      "",
      "rd FP register "
  };

  function automatic bit contains(string s, string sub);
    if (sub.len() == 0) return 1'b1;
    for (int i = 0; i + sub.len() <= s.len(); i++)
    if (s.substr(i, i + sub.len() - 1) == sub) return 1'b1;
    return 1'b0;
  endfunction

  // The QEMU-log comparator alone: records that differ from the log's first records
  // must be reported; a counter read with other data must not.
  function automatic string check_comparator(string log);
    wh_tb_qemu_log q;
    wh_commit_rec  r;
    string         err;
    q = new();
    for (int k = 0; k < 7; k++) begin
      err = q.open(log);
      if (err != "") return err;
      if (!q.next(err)) return {"comparator check: cannot read ", log};
      q.close();
      if (q.is_trap) return "comparator check: the log starts with a trap";
      r = new();
      r.pc = q.pc;
      r.insn = q.insn;
      r.priv = q.priv;
      r.rd = q.rd;
      r.rd_valid = q.has_rd;
      r.rd_fp = q.rd_fp;
      r.rd_data = q.data;
      case (k)
        0: r.pc ^= 64'h4;
        1: r.insn ^= 32'h80;
        2: begin
          r.rd_valid = 1'b1;
          r.rd = q.rd ^ 5'h1;
        end
        3: begin
          r.rd_valid = 1'b1;
          r.rd = q.rd == 0 ? 5'd1 : q.rd;
          r.rd_data = q.data ^ 64'h100;
        end
        4: r.priv = q.priv ^ 2'd1;
        6: begin
          r.rd_valid = 1'b1;
          r.rd_fp = !q.rd_fp;
        end
        default: ;
      endcase
      void'(q.open(log));
      if (k == 5) begin
        wh_trap_rec t;
        t = new();
        t.cause = 64'd2;
        err = q.compare_trap(t);
      end else begin
        err = q.compare_insn(r);
      end
      q.close();
      if (err == "")
        return $sformatf("comparator check %0d: a differing record was not reported", k);
      $display("tb: comparator check %0d reported: %s", k, err);
    end
    return "";
  endfunction

  // The comparator skips the data of a counter read (csrr a0, mcycle) and compares that
  // of any other CSR read (csrr a0, mscratch): a two-line log in the scratch directory.
  function automatic string check_counter_skip(string dir);
    wh_tb_qemu_log q;
    wh_commit_rec  r;
    string         path;
    string         err;
    int            fd;
    path = {dir, "/counter_skip.commits"};
    fd = $fopen(path, "w");
    if (fd == 0) return $sformatf("cannot write '%s'", path);
    $fdisplay(fd, "core   0: 3 0x0000000080000000 (0xb0002573) x10 0x0000000000000005");
    $fdisplay(fd, "core   0: 3 0x0000000080000004 (0x34002573) x10 0x0000000000000005");
    $fclose(fd);
    q = new();
    err = q.open(path);
    if (err != "") return err;
    r = new();
    r.pc = 64'h8000_0000;
    r.insn = 32'hB000_2573;
    r.rd_valid = 1'b1;
    r.rd = 5'd10;
    r.rd_data = 64'd7;
    err = q.compare_insn(r);
    if (err != "") return {"a counter read with other data was reported: ", err};
    r.pc = 64'h8000_0004;
    r.insn = 32'h3400_2573;
    err = q.compare_insn(r);
    q.close();
    if (err == "") return "a mscratch read with other data was not reported";
    $display("tb: comparator skips counter-read data, reports other CSR data: %s", err);
    return "";
  endfunction

  initial begin : test
    wh_tb_cfg          cfg;
    wh_tb_env          env;
    wh_tb_trace_replay replay;
    string             replay_log;
    string             err;
    string             verdict;
    int unsigned       corrupt;
    int unsigned       random;
    longint unsigned   at;
    wh_tb_test_random  gen;
    string             scratch_dir;
    cfg = new(0, W);
    cfg.parse();
    replay_log = "";
    corrupt = 0;
    void'($value$plusargs("replay_log=%s", replay_log));
    void'($value$plusargs("replay_corrupt=%d", corrupt));
    random = 0;
    void'($value$plusargs("replay_random=%d", random));
    scratch_dir = "build/tb";
    void'($value$plusargs("scratch_dir=%s", scratch_dir));
    env = new(u_axi_if, u_trace_if, u_irq_if, u_debug_if, u_reset_if, u_mtime_if, cfg);
    env.start();
    replay = new(u_trace_if, W, env.io, cfg.seed);
    fork
      replay.run();
    join_none
    verdict = "";
    if (cfg.errors.size() > 0) verdict = cfg.errors[0];
    else if (cfg.hex == "" && random == 0) verdict = "+hex=<file> is required";
    if (verdict == "" && random != 0) begin
      gen = new(env);
      if (gen.build_stimulus(1'b0)) begin
        env.load_model_from_mem();
        replay.irq_from_io = cfg.rand_irq;
        replay.start_mem(env.mem, env.regions);
        env.start_run("", cfg.commit_log);
        gen.start_agents();
        env.wait_end();
        replay.stop();
        if (!env.status.failed && env.sb.n_retired + env.sb.n_traps != replay.n_sent) begin
          env.status.fail(
              $sformatf(
              "%0d records sent, %0d checked", replay.n_sent, env.sb.n_retired + env.sb.n_traps));
        end
      end
      if (env.status.failed) verdict = env.status.msg;
      else $display("tb: %0d records of the random stream replayed and accepted", replay.n_sent);
    end else if (verdict == "" && corrupt == 0) begin
      $display("tb: replay of %s through the scoreboard (%0d slots)",
               replay_log != "" ? replay_log : {"a producer model running ", cfg.hex}, W);
      env.sb.check_finisher_device = replay_log == "";
      if (env.load_hex(cfg.hex)) begin
        err = replay.start(replay_log != "" ? "" : cfg.hex, replay_log, 0, 0);
        if (err != "") env.status.fail(err);
        else env.run_one(cfg.qemu_log, cfg.commit_log);
        replay.stop();
        if (!env.status.failed && replay.error != "") env.status.fail(replay.error);
        if (!env.status.failed && env.sb.n_retired + env.sb.n_traps != replay.n_sent) begin
          env.status.fail(
              $sformatf(
              "%0d records sent, %0d checked", replay.n_sent, env.sb.n_retired + env.sb.n_traps));
        end
      end
      if (env.status.failed) verdict = env.status.msg;
      else $display("tb: %0d records replayed and accepted", replay.n_sent);
    end else if (verdict == "") begin
      for (int kind = 1; kind <= wh_tb_trace_replay::C_LAST && verdict == ""; kind++) begin
        at = 64'(40 + 37 * kind);
        env.status.clear();
        env.status.quiet = 1'b1;
        if (!env.load_hex(cfg.hex)) begin
          verdict = env.status.msg;
          break;
        end
        err = replay.start(cfg.hex, "", kind, at);
        if (err != "") begin
          verdict = err;
          break;
        end
        env.run_one(cfg.qemu_log, "");
        replay.stop();
        if (!replay.corrupted) begin
          verdict = $sformatf("corruption '%s' was never planted", KIND_NAME[kind]);
        end else if (!env.status.failed) begin
          verdict =
              $sformatf("corruption '%s' at record %0d was not reported", KIND_NAME[kind], at);
        end else if (!contains(env.status.msg, KIND_FIELD[kind])) begin
          verdict = $sformatf(
              "corruption '%s' reported without naming '%s': %s",
              KIND_NAME[kind],
              KIND_FIELD[kind],
              env.status.msg
          );
        end else if (env.sb.n_retired + env.sb.n_traps < at) begin
          verdict = $sformatf(
              "corruption '%s' at record %0d reported early: %s",
              KIND_NAME[kind],
              at,
              env.status.msg
          );
        end else begin
          $display("tb: corruption '%s' at record %0d reported: %s", KIND_NAME[kind], at,
                   env.status.msg.substr(
                   0, env.status.msg.len() > 160 ? 159 : env.status.msg.len() - 1));
        end
      end
      env.status.clear();
      if (verdict == "" && cfg.qemu_log != "") verdict = check_comparator(cfg.qemu_log);
      if (verdict == "") verdict = check_counter_skip(scratch_dir);
    end
    env.report();
    if (verdict != "") begin
      $display("TEST FAILED: %s", verdict);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end
endmodule
