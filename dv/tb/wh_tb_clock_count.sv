// wh_tb_clock_count: rising edges of the core and system clocks since time 0, counted
// by the environment, so that agents on the system clock can measure in core cycles
// (the memory latency is specified in core-clock cycles).
class wh_tb_clock_count;
  longint unsigned core;
  longint unsigned sys;

  function new();
    core = 0;
    sys = 0;
  endfunction
endclass
