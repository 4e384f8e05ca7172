// wh_tb_env: builds and connects the bench components around one wh_core:
//   memory (wh_tb_mem) + I/O devices (wh_tb_io) behind the AXI slave agent,
//   mtime, interrupt and debug agents, the trace monitor feeding the scoreboard (with
//   the reference model, the optional QEMU log and coverage) through a mailbox, and the
//   watchdog. A run is: load an image, reset the core (both resets asserted
//   asynchronously, held for 10 system cycles, released in a random order), check
//   every record until the finisher store retires or a check fails.
// The reference model is created afresh for each program (fresh_model()), with the
// bench's memory map: unmapped I/O ranges and the error regions (but those of writes
// only) are access-fault regions, and the debug ROM is in its memory; the AXI agent's
// transient read error (wh_tb_axi_read_error) gives the current model a one-time access
// fault when it strikes.
class wh_tb_env;
  localparam bit [63:0] BOOT_ADDR = 64'h8000_0000;

  virtual wh_tb_axi_if         axi_vif;
  virtual wh_tb_trace_if       trace_vif;
  virtual wh_tb_irq_if         irq_vif;
  virtual wh_tb_debug_if       debug_vif;
  virtual wh_tb_reset_if       reset_vif;
  virtual wh_tb_mtime_if       mtime_vif;
  wh_tb_cfg                    cfg;
  wh_tb_status                 status;
  wh_tb_clock_count            clk;
  wh_tb_rng                    rng;
  wh_tb_mem                    mem;
  wh_tb_io                     io;
  wh_tb_axi_slave              slave;
  wh_tb_mtime_agent            mtime;
  wh_tb_irq_agent              irq;
  wh_tb_debug_agent            debug;
  mailbox #(wh_tb_trace_cycle) mbx;
  wh_tb_trace_monitor          monitor;
  wh_model                     model;
  wh_tb_coverage               cov;
  wh_tb_scoreboard             sb;
  wh_tb_watchdog               watchdog;
  wh_tb_err_region             regions[$];
  int unsigned                 n_runs;

  function new(virtual wh_tb_axi_if axi_vif_arg, virtual wh_tb_trace_if trace_vif_arg,
               virtual wh_tb_irq_if irq_vif_arg, virtual wh_tb_debug_if debug_vif_arg,
               virtual wh_tb_reset_if reset_vif_arg, virtual wh_tb_mtime_if mtime_vif_arg,
               wh_tb_cfg cfg_arg);
    axi_vif = axi_vif_arg;
    trace_vif = trace_vif_arg;
    irq_vif = irq_vif_arg;
    debug_vif = debug_vif_arg;
    reset_vif = reset_vif_arg;
    mtime_vif = mtime_vif_arg;
    cfg = cfg_arg;
    status = new();
    clk = new();
    rng = new(64'(cfg.seed), 64'hE4F);
    mem = new();
    io = new(mem);
    slave = new(axi_vif, cfg, mem, io, status, clk);
    slave.rewrite = wh_tb_axi_rewrite::from_plusargs(this, mem, status);
    slave.fetch_err = wh_tb_axi_fetch_error::from_plusargs(this);
    slave.read_err = wh_tb_axi_read_error::from_plusargs(this);
    mtime = new(mtime_vif, io);
    irq = new(irq_vif, io, cfg.seed);
    debug = new(debug_vif, io, status, cfg.seed);
    mbx = new();
    monitor = new(trace_vif, irq_vif, cfg, io, status, clk, mbx);
    model = new();
    cov = new(model);
    sb = new(model, cfg, io, status, cov, mbx);
    watchdog = new(cfg, status, sb, clk);
    // The debug ROM's halt loop retires while the core waits in debug mode: no progress
    sb.add_handler_range(wh_tb_debug_agent::ROM_BASE, wh_tb_debug_agent::ROM_SIZE);
    slave.attr = new(sb, mem, status, clk);
    slave.viol = new(cfg.axi_violations);
    sb.viol = slave.viol;
    foreach (cfg.err_regions[i]) add_error_region(cfg.err_regions[i]);
    n_runs = 0;
    reset_vif.core_rst_n = 1'b0;
    reset_vif.sys_rst_n = 1'b0;
  endfunction

  function void add_error_region(wh_tb_err_region r);
    regions.push_back(r);
    slave.add_region(r);
  endfunction

  // Starts the component threads: one per clock domain, which calls each agent once
  // per edge (fewer threads keep the simulator's scheduling cost low), and the
  // scoreboard's mailbox consumer.
  function void start();
    fork
      run_core_clock();
      run_sys_clock();
      sb.run();
    join_none
  endfunction

  protected task run_core_clock();
    forever begin
      @(trace_vif.cb);
      monitor.tick();
      irq.tick();
      debug.tick();
      watchdog.tick();
    end
  endtask

  protected task run_sys_clock();
    forever begin
      @(axi_vif.cb);
      clk.sys++;
      slave.attr.sample();
      mtime.tick();
      slave.tick();
    end
  endtask

  // A new reference model with the bench's memory map and debug ROM.
  function void fresh_model();
    bit [63:0] base[$];
    bit [63:0] size[$];
    bit [63:0] rom_addr[$];
    bit [31:0] rom_word[$];
    model = new();
    model.reset(BOOT_ADDR, 64'd0);
    wh_tb_io::unmapped_ranges(base, size);
    foreach (base[i]) model.add_access_fault_region(base[i], size[i]);
    foreach (regions[i]) begin
      if (regions[i].faults_access())
        model.add_access_fault_region(regions[i].base, regions[i].size);
    end
    wh_tb_debug_agent::rom(rom_addr, rom_word);
    foreach (rom_addr[i]) model.write_mem(rom_addr[i], 64'(rom_word[i]), 4);
    cov.model = model;
    sb.model = model;
    slave.attr.restart();
  endfunction

  // A write by another bus master (for example a PTE rewritten between a page walk's
  // read and its A/D update): it goes into the memory agent's memory (clearing the
  // exclusive monitors it overlaps) and, in the same cycle, into the reference model's,
  // which otherwise holds its own copy of the image and sees only the core's stores. The
  // model is then at the point of the retired stream that the scoreboard has reached, a
  // few cycles behind the core: an instruction that retired before the write lands but
  // is checked after it sees the new value in the model (none of the tests that use this
  // has such an access).
  function void external_write(bit [63:0] paddr, bit [63:0] data, int unsigned size);
    slave.external_write(paddr, data, size);
    model.write_mem(paddr, data, size);
  endfunction

  // The debug ROM in the memory agent.
  function void install_rom();
    bit [63:0] rom_addr[$];
    bit [31:0] rom_word[$];
    wh_tb_debug_agent::rom(rom_addr, rom_word);
    foreach (rom_addr[i]) mem.write(rom_addr[i], 64'(rom_word[i]), 4);
  endfunction

  // Loads a program image into the memory agent and a fresh reference model (each
  // with its own hex loader).
  function bit load_hex(string path);
    string err;
    int    n;
    mem.clear();
    install_rom();
    n = mem.load_hex(path, err);
    if (n <= 0) begin
      status.fail(n < 0 ? err : $sformatf("hex file '%s' holds no data", path));
      return 1'b0;
    end
    fresh_model();
    n = model.load_hex(path, err);
    if (n <= 0) begin
      status.fail($sformatf("reference model: %s", err));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Copies the memory agent's contents (a generated image) into a fresh model.
  function void load_model_from_mem();
    bit [63:0] addrs[$];
    bit [127:0] beat;
    fresh_model();
    mem.beat_addresses(addrs);
    foreach (addrs[i]) begin
      beat = mem.read_beat(addrs[i]);
      model.write_mem(addrs[i], beat[63:0], 8);
      model.write_mem(addrs[i] + 64'd8, beat[127:64], 8);
    end
  endfunction

  protected task wait_ps(longint unsigned ps);
    #(real'(ps) * 1ps);
  endtask

  // Asserts both resets at an instant between clock edges (asynchronous assertion).
  task assert_reset();
    @(posedge reset_vif.sys_clk);
    wait_ps(rng.range(200, 1800));
    reset_vif.core_rst_n = 1'b0;
    reset_vif.sys_rst_n = 1'b0;
  endtask

  // Holds the resets for 10 system cycles, then releases them in a random order, the
  // second 0..5 system cycles after the first.
  task release_reset();
    bit sys_first;
    repeat (10) @(posedge reset_vif.sys_clk);
    sys_first = rng.chance(50);
    wait_ps(rng.range(200, 1800));
    if (sys_first) reset_vif.sys_rst_n = 1'b1;
    else reset_vif.core_rst_n = 1'b1;
    repeat (int'(rng.range(0, 5))) @(posedge reset_vif.sys_clk);
    wait_ps(rng.range(200, 1800));
    reset_vif.sys_rst_n = 1'b1;
    reset_vif.core_rst_n = 1'b1;
    // The checkers of cells whose reset the RTL ties high (the scheduler payload's flop
    // arrays) start now (wh_chk_pkg)
    wh_chk_pkg::bench_reset_released();
  endtask

  // Resets the core and starts checking a run of the loaded program.
  task start_run(string qemu_log, string commit_log);
    watchdog.disarm();
    assert_reset();
    prepare_run(qemu_log, commit_log);
  endtask

  // With the resets asserted: clears the agents' state, starts checking, releases the
  // resets.
  task prepare_run(string qemu_log, string commit_log);
    n_runs++;
    sb.end_run();
    irq.restart();
    debug.restart();
    io.reset();
    // Let the reset reach every flop and the monitor's mailbox drain.
    repeat (2) @(posedge reset_vif.core_clk);
    sb.begin_run(qemu_log, commit_log, clk.core);
    release_reset();
    watchdog.restart();
  endtask

  task wait_end();
    if (!status.done()) @(status.ended);
    watchdog.disarm();
  endtask

  // Stops checking the current run (a reset under traffic abandons it).
  function void abandon_run();
    sb.end_run();
    watchdog.disarm();
  endfunction

  task run_one(string qemu_log, string commit_log);
    start_run(qemu_log, commit_log);
    wait_end();
  endtask

  function void report();
    io.uart_flush();
    slave.report();
    slave.attr.report();
    slave.viol.report();
    if (slave.fetch_err != null) slave.fetch_err.report();
    if (slave.read_err != null) slave.read_err.report();
    irq.report();
    if (debug.n_halts > 0) $display("tb: halt requests honoured: %0d", debug.n_halts);
    cov.report();
  endfunction
endclass
