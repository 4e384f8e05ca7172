// wh_tb_cfg: settings of one top-level test, from plusargs (defaults in brackets):
//   +test=<program|random|reset|kernels> [program]  test class to run
//   +hex=<file> +elf=<file> +qemu_log=<file>         directed program image, its ELF (for
//                                                    the wh_perf symbol), QEMU commit log
//   +program=<name> [+no_qemu=1]                     the same from <dir>/<name>/ (below);
//                                                    no_qemu: the program has no QEMU log
//   +program_list=<a,b,..> +program_dir=<dir>        several programs (kernels test);
//                                                    <dir>/<name>/<name>.{hex,elf} and
//                                                    <dir>/<name>/qemu.commits
//                                                    [build/programs]
//   +commit_log=<file>                               the core's commit log
//   +mem_latency=<n> [100]  core cycles from the AR handshake to the first R beat
//   +mem_write_latency=<n> [20]  core cycles from the last W beat to the B response
//   +mem_jitter=<n> [0]     extra random latency per transaction, 0..n core cycles
//   +mem_ooo=<0|1> [0]      complete ready transactions in random order, not AR order
//   +mem_interleave=<pct> [0]  chance to switch to another burst between read beats
//   +bp_ar= +bp_aw= +bp_w=<pct> [0]  chance that ARREADY/AWREADY/WREADY is low a cycle
//   +gap_r= +gap_b=<pct> [0]  chance that no R/B beat is offered in a cycle it could be
//   +err_region<k>=<base>:<size>:<slverr|decerr>[_write]  (k = 0..7, hex base and size;
//                           _write: a region of writes only, wh_tb_err_region)
//   +axi_fetch_err_*        a transient error of one line's instruction reads, read by
//                           the AXI agent's hook itself (wh_tb_axi_fetch_error)
//   +max_cycles=<n> [20000000]  core cycles of the whole test
//   +stall_cycles=<n> [20000]   core cycles without a retirement before the test fails
//   +seed=<n> [1]           seed of the random stimulus (generator, agents)
//   +rand_insns=<n> [4000]  slots of a random stream's main region (a slot is one
//                           instruction or, in a structured stream, a segment)
//   +rand_stress=<0|1>, +rand_irq=<0|1>, +rand_debug=<0|1>, +rand_traps=<0|1> [0]
//   +rand_priv=<m|s|u|any> [any]  privilege of a random stream (s and u: under Sv39;
//                           any: drawn from the seed)
//   +rand_flat=<0|1> [0]    the plain stream without loops, calls and segments
//   +axi_violations=<0|1> [0]  the AXI slave agent breaks the protocol on purpose
//                           (wh_tb_axi_violation); the random test checks the reports
//   +axi_w_first=<n> [0]    the AXI slave agent raises WREADY before AWREADY and holds
//                           AWREADY low until AWVALID has been high n system cycles
//                           (wh_tb_axi_slave); the test fails if no W burst was taken
//                           before its AW
//   +perf_chain_rd=<reg>    register of the measured dependent chain (add_chain)
//   +perf_load_use=<0|1> [0]  the chain of +perf_chain_rd is a chain of dependent L1-hit
//                           loads (load_use): cycles per load against the load-to-use target
//   +perf_stream=<0|1> [0]  the chain of +perf_chain_rd is one load per missing 64-byte
//                           line (stream): bytes a cycle against the streaming target
//   +perf_grouping_off=<0|1> [0]  the program clears the grouping enable around its
//                           measured region (add_chain_nogroup)
//   +debug_script=<0|1> [0]  the debug agent halts the core out of reset and sets up
//                           debug-mode triggers on the program's dbg_* symbols
//                           (debug_triggers; wh_tb_test_program)
//   +require_cover=<a,b,..>  cover points (wh_tb_cover_pkg) the test must hit, or fail
// Read by the AXI agent's hooks themselves: +axi_rewrite_* (wh_tb_axi_rewrite), another
// master's PTE write; +axi_read_err_* (wh_tb_axi_read_error), a transient read error.
class wh_tb_cfg;
  int unsigned     config_id;
  int unsigned     commit_w;
  string           test_name;
  string           hex;
  string           elf;
  string           qemu_log;
  string           commit_log;
  string           program_list;
  string           program_dir;
  int unsigned     mem_latency;
  int unsigned     mem_write_latency;
  int unsigned     mem_jitter;
  bit              mem_ooo;
  int unsigned     mem_interleave;
  int unsigned     bp_ar;
  int unsigned     bp_aw;
  int unsigned     bp_w;
  int unsigned     gap_r;
  int unsigned     gap_b;
  wh_tb_err_region err_regions[$];
  longint unsigned max_cycles;
  longint unsigned stall_cycles;
  int unsigned     seed;
  int unsigned     rand_insns;
  bit              rand_stress;
  bit              rand_irq;
  bit              rand_debug;
  bit              rand_traps;
  string           rand_priv;
  bit              rand_flat;
  bit              axi_violations;
  int unsigned     axi_w_first;
  int              perf_chain_rd;
  bit              perf_grouping_off;
  bit              perf_load_use;
  bit              perf_stream;
  bit              debug_script;
  string           require_cover;
  string           errors[$];

  function new(int unsigned config_id_arg, int unsigned commit_w_arg);
    config_id = config_id_arg;
    commit_w = commit_w_arg;
    test_name = "program";
    hex = "";
    elf = "";
    qemu_log = "";
    commit_log = "";
    program_list = "";
    program_dir = "build/programs";
    mem_latency = 100;
    mem_write_latency = 20;
    mem_jitter = 0;
    mem_ooo = 1'b0;
    mem_interleave = 0;
    bp_ar = 0;
    bp_aw = 0;
    bp_w = 0;
    gap_r = 0;
    gap_b = 0;
    max_cycles = 20_000_000;
    stall_cycles = 20_000;
    seed = 1;
    rand_insns = 4000;
    rand_stress = 1'b0;
    rand_irq = 1'b0;
    rand_debug = 1'b0;
    rand_traps = 1'b0;
    rand_priv = "any";
    rand_flat = 1'b0;
    axi_violations = 1'b0;
    axi_w_first = 0;
    perf_chain_rd = -1;
    perf_grouping_off = 1'b0;
    perf_load_use = 1'b0;
    perf_stream = 1'b0;
    debug_script = 1'b0;
    require_cover = "";
  endfunction

  function string config_name();
    return config_id == 0 ? "vision-host" : "bringup-min";
  endfunction

  protected function void pct(string name, inout int unsigned v);
    if ($value$plusargs({name, "=%d"}, v) && v > 100) begin
      errors.push_back($sformatf("+%s=%0d is not a percentage", name, v));
    end
  endfunction

  protected function void flag(string name, inout bit v);
    int unsigned x;
    if ($value$plusargs({name, "=%d"}, x)) v = x != 0;
  endfunction

  // Reads the plusargs; a malformed one is recorded in errors (the test fails on it).
  function void parse();
    int unsigned x;
    string       s;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("hex=%s", hex));
    void'($value$plusargs("elf=%s", elf));
    void'($value$plusargs("qemu_log=%s", qemu_log));
    void'($value$plusargs("commit_log=%s", commit_log));
    void'($value$plusargs("program_list=%s", program_list));
    void'($value$plusargs("program_dir=%s", program_dir));
    if ($value$plusargs("program=%s", s)) begin
      hex = {program_dir, "/", s, "/", s, ".hex"};
      elf = {program_dir, "/", s, "/", s, ".elf"};
      x = 0;
      void'($value$plusargs("no_qemu=%d", x));
      if (x == 0) qemu_log = {program_dir, "/", s, "/qemu.commits"};
    end
    void'($value$plusargs("mem_latency=%d", mem_latency));
    void'($value$plusargs("mem_write_latency=%d", mem_write_latency));
    void'($value$plusargs("mem_jitter=%d", mem_jitter));
    flag("mem_ooo", mem_ooo);
    pct("mem_interleave", mem_interleave);
    pct("bp_ar", bp_ar);
    pct("bp_aw", bp_aw);
    pct("bp_w", bp_w);
    pct("gap_r", gap_r);
    pct("gap_b", gap_b);
    for (int k = 0; k < 8; k++) begin
      if ($value$plusargs($sformatf("err_region%0d=%%s", k), s)) parse_region(k, s);
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rand_insns=%d", rand_insns));
    flag("rand_stress", rand_stress);
    flag("rand_irq", rand_irq);
    flag("rand_debug", rand_debug);
    flag("rand_traps", rand_traps);
    flag("rand_flat", rand_flat);
    void'($value$plusargs("rand_priv=%s", rand_priv));
    if (!(rand_priv inside {"m", "s", "u", "any"})) begin
      errors.push_back($sformatf("+rand_priv=%s: expected m, s, u or any", rand_priv));
    end
    flag("axi_violations", axi_violations);
    void'($value$plusargs("axi_w_first=%d", axi_w_first));
    flag("perf_grouping_off", perf_grouping_off);
    flag("perf_load_use", perf_load_use);
    flag("perf_stream", perf_stream);
    flag("debug_script", debug_script);
    void'($value$plusargs("require_cover=%s", require_cover));
    if ($value$plusargs("perf_chain_rd=%d", x)) begin
      if (x == 0 || x > 31) errors.push_back("+perf_chain_rd must name x1..x31");
      else perf_chain_rd = int'(x);
    end
  endfunction

  protected function void parse_region(int k, string s);
    bit [63:0] base;
    bit [63:0] size;
    string     kind;
    int        n;
    wh_tb_err_region r;
    n = $sscanf(s, "%h:%h:%s", base, size, kind);
    if (n != 3 || size == 0 ||
        !(kind inside {"slverr", "decerr", "slverr_write", "decerr_write"})) begin
      errors.push_back(
          $sformatf("+err_region%0d=%s: expected <hex base>:<hex size>:slverr|decerr[_write]", k, s
          ));
      return;
    end
    r = new(base, size,
            kind inside {"slverr", "slverr_write"} ? wh_tb_err_region::RESP_SLVERR :
            wh_tb_err_region::RESP_DECERR);
    r.writes_only = kind inside {"slverr_write", "decerr_write"};
    err_regions.push_back(r);
  endfunction

  function void print();
    $display("tb: configuration %s (CONFIG=%0d, %0d trace slots), test %s, seed %0d",
             config_name(), config_id, commit_w, test_name, seed);
    $display("tb: memory latency %0d (write %0d, jitter %0d) core cycles, out of order %0d,",
             mem_latency, mem_write_latency, mem_jitter, mem_ooo);
    $display("tb:   interleave %0d%%, back-pressure AR %0d%% AW %0d%% W %0d%% R %0d%% B %0d%%",
             mem_interleave, bp_ar, bp_aw, bp_w, gap_r, gap_b);
    if (axi_w_first != 0) begin
      $display("tb:   write data before the address: AWREADY after %0d cycles of AWVALID",
               axi_w_first);
    end
    foreach (err_regions[i]) $display("tb: error region %s", err_regions[i].to_string());
  endfunction
endclass
