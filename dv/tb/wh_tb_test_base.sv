// wh_tb_test_base: what every top-level test shares: the environment, the settings,
// and the end-of-test rule that the test passes only if no check failed and the run
// reached its end. run() is the test.
virtual class wh_tb_test_base;
  wh_tb_env env;
  wh_tb_cfg cfg;

  function new(wh_tb_env env_arg);
    env = env_arg;
    this.cfg = env.cfg;
  endfunction

  pure virtual task run();

  function void fail(string m);
    env.status.fail(m);
  endfunction

  // Program name from an image path: build/programs/<name>/<name>.hex gives <name>.
  static function string basename(string path);
    int s;
    int e;
    s = 0;
    e = path.len();
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == "/") s = i + 1;
    if (e - s > 4 && path.substr(e - 4, e - 1) == ".hex") e = e - 4;
    return path.substr(s, e - 1);
  endfunction

  // The requirements' targets are stated at vision-host with a 100-cycle memory.
  function bit at_target();
    return cfg.config_id == 0 && cfg.mem_latency == 100 && cfg.mem_jitter == 0;
  endfunction
endclass
