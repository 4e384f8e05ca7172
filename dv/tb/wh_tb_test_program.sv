// wh_tb_test_program: runs one directed program (+hex, with +elf for its wh_perf
// region and +qemu_log for the QEMU reference) from reset to the finisher, checked by
// the reference model on every record and, if given, against the QEMU log line by
// line; then prints the measured region's IPC (add chain: per chain, against the
// requirements' target). A met target that the figure misses fails the test. With
// +debug_script the debug agent holds a halt request through reset and sets up
// debug-mode triggers (debug-mode entry action) on the program's symbols dbg_exec_tgt
// (execute), dbg_data (load by dbg_load) and dbg_data + 8 (store by dbg_store), expecting
// dcsr.cause 5, then 2 with dpc at each of the three; every scripted entry must have
// happened by the end. The AXI agent's transient fetch error (wh_tb_axi_fetch_error) and
// transient read error (wh_tb_axi_read_error) may each
// name its line by a symbol of the program's ELF.
class wh_tb_test_program extends wh_tb_test_base;
  function new(wh_tb_env env);
    super.new(env);
  endfunction

  localparam bit [63:0] T_ARM = 64'h6800_0000_0000_1040;  // type 6, dmode, action 1, m
  localparam bit [63:0] T_EXEC = 64'h4;
  localparam bit [63:0] T_STORE = 64'h2;
  localparam bit [63:0] T_LOAD = 64'h1;

  // The debug agent's script for debug_triggers (see the header).
  protected function string debug_script();
    wh_tb_elf  elf;
    string     err;
    bit        f0;
    bit        f1;
    bit        f2;
    bit        f3;
    bit [63:0] tgt;
    bit [63:0] data;
    bit [63:0] ld;
    bit [63:0] st;
    elf = new();
    err = elf.load(cfg.elf);
    if (err != "") return err;
    tgt = elf.symbol("dbg_exec_tgt", f0);
    data = elf.symbol("dbg_data", f1);
    ld = elf.symbol("dbg_load", f2);
    st = elf.symbol("dbg_store", f3);
    if (!(f0 && f1 && f2 && f3)) return "+debug_script: the program lacks a dbg_* symbol";
    env.debug.script_hold_reset();
    env.debug.script_add(3'd5, wh_tb_env::BOOT_ADDR, 64'd0, tgt, T_ARM | T_EXEC);
    env.debug.script_add(3'd2, tgt, 64'd0, data, T_ARM | T_LOAD);
    env.debug.script_add(3'd2, ld, 64'd0, data + 8, T_ARM | T_STORE);
    env.debug.script_add(3'd2, st, 64'd0, 64'd0, 64'd0);
    return "";
  endfunction

  task run();
    wh_tb_perf perf;
    string     err;
    if (cfg.hex == "") begin
      fail("+hex=<file> is required");
      return;
    end
    $display("tb: program %s", cfg.hex);
    if (!env.load_hex(cfg.hex)) return;
    // A transient fetch error named by a symbol of the program (+axi_fetch_err_sym)
    if (env.slave.fetch_err != null) begin
      err = env.slave.fetch_err.locate(cfg.elf);
      if (err != "") begin
        fail(err);
        return;
      end
    end
    // A transient read error named by a symbol of the program (+axi_read_err_sym)
    if (env.slave.read_err != null) begin
      err = env.slave.read_err.locate(cfg.elf);
      if (err != "") begin
        fail(err);
        return;
      end
    end
    if (cfg.debug_script) begin
      err = debug_script();
      if (err != "") begin
        fail(err);
        return;
      end
    end
    env.run_one(cfg.qemu_log, cfg.commit_log);
    if (env.status.failed) return;
    if (cfg.debug_script && env.debug.script_left() != 0) begin
      fail($sformatf("%0d scripted debug entries did not happen", env.debug.script_left()));
      return;
    end
    perf = new();
    err = perf.measure(env.model, cfg.elf, env.sb.chain_insns);
    if (err != "") begin
      fail(err);
      return;
    end
    err = perf.report(basename(cfg.hex), at_target(), cfg.perf_grouping_off, cfg.perf_load_use,
                      cfg.perf_stream);
    if (err != "") fail(err);
    perf.report_counters(basename(cfg.hex), cfg.commit_w, at_target());
    err = perf.stset(env.model, cfg.elf, basename(cfg.hex));
    if (err != "") fail(err);
  endtask
endclass
