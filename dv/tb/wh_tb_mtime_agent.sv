// wh_tb_mtime_agent: the SoC timer. mtime counts system clock cycles from time 0 (it
// is not reset with the core), is driven on the mtime input after each system clock
// edge and is also the CLINT's mtime register.
class wh_tb_mtime_agent;
  virtual wh_tb_mtime_if vif;
  wh_tb_io               io;
  bit [63:0]             mtime;

  function new(virtual wh_tb_mtime_if vif_arg, wh_tb_io io_arg);
    vif = vif_arg;
    io = io_arg;
    mtime = '0;
    vif.mtime = '0;
  endfunction

  // One system clock edge.
  function void tick();
    mtime++;
    io.mtime = mtime;
    vif.cb.mtime <= mtime;
  endfunction
endclass
