// wh_tb_watchdog: fails the test when no instruction retires (and no trap is taken)
// for stall_cycles core cycles (a hang); when instructions retire but, for stall_cycles
// core cycles, only in the scoreboard's handler ranges (the debug ROM, a test's trap
// handlers: a livelock such as an interrupt or exception storm, which the first check
// does not see); or when a run exceeds max_cycles core cycles. Every PROGRESS_CYCLES
// core cycles it prints the run's progress (retired, traps, last pc) and flushes the
// output, so that a run stopped from outside (the test runner's wall-clock limit) shows
// whether it was still retiring. Counts from restart() (each reset release of a run);
// tick() is called every core cycle.
class wh_tb_watchdog;
  localparam longint unsigned PROGRESS_CYCLES = 500_000;

  wh_tb_cfg              cfg;
  wh_tb_status           status;
  wh_tb_scoreboard       sb;
  wh_tb_clock_count      clk;
  protected longint unsigned start;
  protected longint unsigned next_report;
  protected bit          armed;

  function new(wh_tb_cfg cfg_arg, wh_tb_status status_arg, wh_tb_scoreboard sb_arg,
               wh_tb_clock_count clk_arg);
    cfg = cfg_arg;
    status = status_arg;
    sb = sb_arg;
    clk = clk_arg;
    start = 0;
    next_report = PROGRESS_CYCLES;
    armed = 1'b0;
  endfunction

  function void restart();
    start = clk.core;
    next_report = PROGRESS_CYCLES;
    armed = 1'b1;
  endfunction

  function void disarm();
    armed = 1'b0;
  endfunction

  protected function string counts();
    return $sformatf(
        "%0d retired, %0d traps, last pc 0x%h, %0d cycles since reset",
        sb.n_retired,
        sb.n_traps,
        sb.last_pc,
        clk.core - start
    );
  endfunction

  function void tick();
    longint unsigned last;
    longint unsigned progress;
    if (!armed || status.done()) return;
    last = sb.last_retire_cycle > start ? sb.last_retire_cycle : start;
    progress = sb.last_progress_cycle > start ? sb.last_progress_cycle : start;
    if (clk.core - last > cfg.stall_cycles) begin
      status.fail(
          $sformatf(
          "watchdog: no instruction retired for %0d core cycles (%s)", cfg.stall_cycles, counts()));
    end else if (clk.core - progress > cfg.stall_cycles) begin
      status.fail($sformatf(
                  {
                    "watchdog: for %0d core cycles instructions retired only in the trap",
                    " handlers or the debug ROM (%s)"
                  },
                  cfg.stall_cycles,
                  counts()
                  ));
    end else if (clk.core - start > cfg.max_cycles) begin
      status.fail($sformatf("watchdog: run exceeds %0d core cycles (%s)", cfg.max_cycles, counts()
                  ));
    end else if (clk.core - start >= next_report) begin
      $display("tb: watchdog: %s", counts());
      $fflush();
      next_report += PROGRESS_CYCLES;
    end
  endfunction
endclass
