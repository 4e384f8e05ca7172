// wh_tb_test_kernels: runs the integer kernels (+program_list, from +program_dir) one
// after the other, each from reset and each checked by the model and against its QEMU
// log, and prints each kernel's IPC over its measured region and their geometric mean
// against the requirements' target (at least 1.5 at vision-host with a 100-cycle
// memory). A target not met is printed as such; it does not fail the test.
class wh_tb_test_kernels extends wh_tb_test_base;
  function new(wh_tb_env env);
    super.new(env);
  endfunction

  protected static function void split(string s, ref string out[$]);
    int start;
    out.delete();
    start = 0;
    for (int i = 0; i <= s.len(); i++) begin
      if (i == s.len() || s.getc(i) == ",") begin
        if (i > start) out.push_back(s.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  task run();
    string     names[$];
    string     dir;
    wh_tb_perf perf;
    string     err;
    real       log_sum;
    string     summary;
    split(cfg.program_list, names);
    if (names.size() == 0) begin
      fail("+program_list=<name,name,...> is required");
      return;
    end
    log_sum = 0.0;
    summary = "";
    foreach (names[i]) begin
      dir = {cfg.program_dir, "/", names[i], "/"};
      $display("tb: kernel %s", names[i]);
      if (!env.load_hex({dir, names[i], ".hex"})) return;
      env.run_one({dir, "qemu.commits"}, "");
      if (env.status.failed) return;
      env.status.clear();
      perf = new();
      err = perf.measure(env.model, {dir, names[i], ".elf"}, 0);
      if (err == "" && !perf.valid) err = $sformatf("%s has no measured region", names[i]);
      if (err != "") begin
        fail(err);
        return;
      end
      perf.report(names[i], at_target(), 1'b0, 1'b0, 1'b0);
      perf.report_counters(names[i], cfg.commit_w, at_target());
      log_sum += $ln(perf.ipc);
      summary = {summary, $sformatf(" %s %0.3f", names[i], perf.ipc)};
    end
    $display("tb: PERF kernels:%s; geometric mean IPC %0.3f; target at least %0.1f: %s", summary,
             $exp(log_sum / names.size()), wh_tb_perf::KERNEL_GEOMEAN_TARGET, wh_tb_perf::verdict(
             at_target(), $exp(log_sum / names.size()) >= wh_tb_perf::KERNEL_GEOMEAN_TARGET));
    env.status.finish();
  endtask
endclass
