// wh_tb_test_reset: reset under traffic. A random stream runs until it has retired
// the randomized number of instructions while AXI transactions are outstanding; both
// resets are then asserted asynchronously (the memory agent drops its transactions),
// the memory image is restored, and the program runs again from reset to the end,
// checked by the model on every record, with the end-of-run memory check.
class wh_tb_test_reset extends wh_tb_test_random;
  function new(wh_tb_env env);
    super.new(env);
  endfunction

  task run();
    if (!build_stimulus(1'b1)) return;
    env.load_model_from_mem();
    env.start_run("", "");
    start_agents();
    while (!env.status.done() &&
           !(env.sb.n_retired >= 64'(rc.reset_after) && env.slave.outstanding() > 0)) begin
      @(posedge env.reset_vif.core_clk);
    end
    if (env.status.failed) return;
    if (env.status.done()) begin
      fail($sformatf("the program ended before the reset point (%0d retired)", env.sb.n_retired));
      return;
    end
    env.abandon_run();
    env.assert_reset();
    $display(
        "tb: reset under traffic after %0d retired instructions, %0d AXI transactions outstanding",
        env.sb.n_retired, env.slave.outstanding());
    env.mem.copy_from(image);
    env.load_model_from_mem();
    env.prepare_run("", cfg.commit_log);
    start_agents();
    env.wait_end();
    if (!env.status.failed) check_memory();
  endtask
endclass
