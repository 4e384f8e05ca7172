// wh_tb_trace_monitor: turns the commit trace port into one wh_tb_trace_cycle per core
// clock cycle (also the cycles with nothing retired, since the reference model takes
// the interrupt levels every cycle) and puts it into the scoreboard's mailbox. It
// counts the core clock and checks the port's own rules (integration chapter, Commit
// trace port): trace_retire_count at most the slot count, trace_valid set exactly for
// slots 0..count-1, and no record from the second edge after the core reset is
// asserted until it is released. Each slot's record carries rd_fp (trace_rd_fp): the
// destination is an FP register and the write data its 64 bits. +ignore_trace_rd_fp
// takes every destination as an integer register, for a core whose trace does not drive
// trace_rd_fp; it can then check integer programs only (an FP write is reported).
class wh_tb_trace_monitor;
  virtual wh_tb_trace_if           vif;
  virtual wh_tb_irq_if             irq_vif;
  wh_tb_cfg                        cfg;
  wh_tb_io                         io;
  wh_tb_status                     status;
  wh_tb_clock_count                clk;
  mailbox #(wh_tb_trace_cycle)     mbx;
  protected int unsigned           reset_edges;
  protected bit                    ignore_rd_fp;

  function new(virtual wh_tb_trace_if vif_arg, virtual wh_tb_irq_if irq_vif_arg, wh_tb_cfg cfg_arg,
               wh_tb_io io_arg, wh_tb_status status_arg, wh_tb_clock_count clk_arg,
               mailbox#(wh_tb_trace_cycle) mbx_arg);
    vif = vif_arg;
    irq_vif = irq_vif_arg;
    cfg = cfg_arg;
    io = io_arg;
    status = status_arg;
    clk = clk_arg;
    mbx = mbx_arg;
    reset_edges = 0;
    ignore_rd_fp = $test$plusargs("ignore_trace_rd_fp");
    if (ignore_rd_fp) begin
      $display("tb: +ignore_trace_rd_fp: trace_rd_fp is not read; FP destinations are not checked");
    end
  endfunction

  // One core clock edge.
  function void tick();
    clk.core++;
    void'(mbx.try_put(sample ()));
  endfunction

  protected function wh_tb_trace_cycle sample ();
    wh_tb_trace_cycle c;
    wh_commit_rec     r;
    wh_trap_rec       t;
    int unsigned      n;
    c = new(clk.core);
    // The levels the core's synchronizers sampled at this edge (the agent drives them
    // 1 ps after an edge).
    c.irq_m_ext = irq_vif.irq_m_ext;
    c.irq_s_ext = irq_vif.irq_s_ext;
    c.irq_m_timer = irq_vif.irq_m_timer;
    c.irq_m_soft = irq_vif.irq_m_soft;
    c.mtime = io.mtime;
    if (!vif.cb.rst_n) begin
      reset_edges++;
      c.in_reset = 1'b1;
      // The core's reset synchronizer takes one edge to pass a reset that was low from
      // time zero (no falling edge), and the trace registers reset at the next edge; the
      // port is sampled before the edge, so it must be idle from the third edge on.
      if (reset_edges >= 3 && (vif.cb.valid != '0 || vif.cb.retire_count != '0 ||
                               vif.cb.trap_valid)) begin
        status.fail($sformatf("trace port not idle in reset (cycle %0d)", clk.core));
      end
      return c;
    end
    reset_edges = 0;
    n = 32'(vif.cb.retire_count);
    if (n > cfg.commit_w) begin
      status.fail($sformatf(
                  "trace_retire_count %0d exceeds %0d slots (cycle %0d)", n, cfg.commit_w, clk.core
                  ));
      return c;
    end
    if (vif.cb.valid != 4'((5'd1 << n) - 5'd1)) begin
      status.fail($sformatf(
                  "trace_valid %b does not match trace_retire_count %0d (cycle %0d)",
                  vif.cb.valid,
                  n,
                  clk.core
                  ));
      return c;
    end
    for (int unsigned s = 0; s < n; s++) begin
      r = new();
      r.pc = vif.cb.pc[s];
      r.insn = vif.cb.insn[s];
      r.rd_valid = vif.cb.rd_valid[s];
      r.rd_fp = ignore_rd_fp ? 1'b0 : vif.cb.rd_fp[s];
      r.rd = vif.cb.rd[s];
      r.rd_data = vif.cb.rd_data[s];
      r.priv = vif.cb.priv;
      c.recs.push_back(r);
    end
    if (vif.cb.trap_valid) begin
      t = new();
      t.interrupt = vif.cb.trap_interrupt;
      t.debug = vif.cb.trap_debug;
      t.cause = vif.cb.trap_cause;
      t.tval = vif.cb.trap_tval;
      t.epc = vif.cb.trap_epc;
      t.priv = vif.cb.trap_priv;
      c.trap = t;
    end
    return c;
  endfunction
endclass
