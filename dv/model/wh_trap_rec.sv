// wh_trap_rec: one trap taken after the retired instructions of a trace cycle, as
// reported by the commit trace port or produced by the reference model.
// For an exception epc is the pc of the trapping instruction (which does not
// retire); for an interrupt it is the pc of the next instruction. For a debug-mode
// entry (debug = 1) cause carries the dcsr.cause value (1 ebreak, 3 halt request,
// 4 step, 5 reset-halt request); a cause of 0 lets the model infer it.
class wh_trap_rec;
  bit        interrupt;
  bit        debug;
  bit [63:0] cause;  // mcause/scause value, bit 63 set for an interrupt
  bit [63:0] tval;
  bit [63:0] epc;
  bit [1:0]  priv;   // privilege mode the trap enters

  function new();
    interrupt = 1'b0;
    debug = 1'b0;
    cause = '0;
    tval = '0;
    epc = '0;
    priv = 2'd3;
  endfunction

  // Trap line of the project's commit log text format.
  function string to_log_line();
    return $sformatf("core   0: trap cause 0x%016h epc 0x%016h tval 0x%016h", cause, epc, tval);
  endfunction

  function string to_string();
    string s;
    s = to_log_line();
    if (interrupt) s = {s, " (interrupt)"};
    if (debug) s = {s, " (debug entry)"};
    s = {s, $sformatf(" enters priv %0d", priv)};
    return s;
  endfunction
endclass
