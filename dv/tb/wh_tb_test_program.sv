// wh_tb_test_program: runs one directed program (+hex, with +elf for its wh_perf
// region and +qemu_log for the QEMU reference) from reset to the finisher, checked by
// the reference model on every record and, if given, against the QEMU log line by
// line; then prints the measured region's IPC (add chain: per chain, against the
// requirements' target).
class wh_tb_test_program extends wh_tb_test_base;
  function new(wh_tb_env env);
    super.new(env);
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
    env.run_one(cfg.qemu_log, cfg.commit_log);
    if (env.status.failed) return;
    perf = new();
    err = perf.measure(env.model, cfg.elf, env.sb.chain_insns);
    if (err != "") begin
      fail(err);
      return;
    end
    perf.report(basename(cfg.hex), at_target(), cfg.perf_grouping_off, cfg.perf_load_use,
                cfg.perf_stream);
    err = perf.stset(env.model, cfg.elf, basename(cfg.hex));
    if (err != "") fail(err);
  endtask
endclass
