// wh_tb_trace_cycle: one core clock cycle as the trace monitor saw it: the records
// retired in program order, the trap taken after them (null if none), and the inputs
// the reference model needs every cycle (interrupt levels at the core's pins, the
// bench's mtime). Cycles in reset carry no record.
class wh_tb_trace_cycle;
  longint unsigned cycle;
  bit              in_reset;
  wh_commit_rec    recs[$];
  wh_trap_rec      trap;
  bit              irq_m_ext;
  bit              irq_s_ext;
  bit              irq_m_timer;
  bit              irq_m_soft;
  bit [63:0]       mtime;

  function new(longint unsigned cycle_arg);
    cycle = cycle_arg;
    in_reset = 1'b0;
    trap = null;
  endfunction
endclass
