// wh_tb_watchdog: fails the test when no instruction retires (and no trap is taken)
// for stall_cycles core cycles, or when a run exceeds max_cycles core cycles. Counts
// from restart() (each reset release of a run); tick() is called every core cycle.
class wh_tb_watchdog;
  wh_tb_cfg              cfg;
  wh_tb_status           status;
  wh_tb_scoreboard       sb;
  wh_tb_clock_count      clk;
  protected longint unsigned start;
  protected bit          armed;

  function new(wh_tb_cfg cfg_arg, wh_tb_status status_arg, wh_tb_scoreboard sb_arg,
               wh_tb_clock_count clk_arg);
    cfg = cfg_arg;
    status = status_arg;
    sb = sb_arg;
    clk = clk_arg;
    start = 0;
    armed = 1'b0;
  endfunction

  function void restart();
    start = clk.core;
    armed = 1'b1;
  endfunction

  function void disarm();
    armed = 1'b0;
  endfunction

  function void tick();
    longint unsigned last;
    if (!armed || status.done()) return;
    last = sb.last_retire_cycle > start ? sb.last_retire_cycle : start;
    if (clk.core - last > cfg.stall_cycles) begin
      status.fail($sformatf(
                  {
                    "watchdog: no instruction retired for %0d core cycles",
                    " (%0d retired, %0d traps, %0d cycles since reset)"
                  },
                  cfg.stall_cycles,
                  sb.n_retired,
                  sb.n_traps,
                  clk.core - start
                  ));
    end else if (clk.core - start > cfg.max_cycles) begin
      status.fail(
          $sformatf(
          "watchdog: run exceeds %0d core cycles (%0d retired)", cfg.max_cycles, sb.n_retired));
    end
  endfunction
endclass
