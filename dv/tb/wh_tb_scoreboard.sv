// wh_tb_scoreboard: checks the core from the commit trace alone. For every core cycle
// (wh_tb_trace_cycle from the monitor) it gives the reference model the interrupt
// levels (set_irq, once per cycle, as the model's synchronizer history needs) and
// mtime, then steps the model with each retired slot in program order (step_check:
// pc, instruction, privilege, destination class (x or f) and number, write data, all 64
// bits for an FP destination; a mismatch names the register's class and number) and
// with the trap record
// (take_trap: cause, tval, epc, entered privilege), and fails on the first mismatch.
// Optionally it compares the same stream record by record with a commit log
// (+qemu_log, the QEMU reference), and writes the core's own commit log
// (+commit_log). The run ends when the model has executed the test finisher's store:
// a pass value passes, a fail code fails, and the finisher device must have received
// the same value; the QEMU log must then be at its end too.
// It also counts, between the first and the second retired read of mcycle (the
// program's wh_perf marks), the retired instructions that write the chain register
// (+perf_chain_rd), for the per-chain IPC of the add-chain measurement.
// For the watchdog it keeps the cycle of the last retirement or trap, and the cycle of
// the last retirement outside the handler ranges (add_handler_range: the debug ROM, a
// test's trap handlers), whose code runs on behalf of the program but is no progress of
// it: a core that only enters and leaves them (an interrupt or exception storm, a debug
// entry loop) still retires.
class wh_tb_scoreboard;
  wh_model                     model;
  wh_tb_cfg                    cfg;
  wh_tb_io                     io;
  wh_tb_status                 status;
  wh_tb_coverage               cov;
  mailbox #(wh_tb_trace_cycle) mbx;
  wh_tb_qemu_log               qemu;
  wh_tb_axi_violation          viol;  // sees the mwhbuserr reads (set by the environment)
  // The finisher device must have received the finisher store's value (off only in
  // the replay check of a commit log, which has no bus).
  bit                          check_finisher_device = 1'b1;
  protected int                log_fd;
  protected bit                active;
  protected bit [1:0]          last_priv;
  longint unsigned             n_retired;
  longint unsigned             n_traps;
  longint unsigned             n_cycles;
  longint unsigned             last_retire_cycle;
  longint unsigned             last_progress_cycle;  // last retirement outside the ranges
  bit [63:0]                   last_pc;
  protected bit [63:0]         handler_base[$];
  protected bit [63:0]         handler_size[$];
  longint unsigned             first_cycle;
  // wh_perf region
  int unsigned                 mcycle_reads;
  longint unsigned             chain_insns;

  function new(wh_model model_arg, wh_tb_cfg cfg_arg, wh_tb_io io_arg, wh_tb_status status_arg,
               wh_tb_coverage cov_arg, mailbox#(wh_tb_trace_cycle) mbx_arg);
    model = model_arg;
    cfg = cfg_arg;
    io = io_arg;
    status = status_arg;
    cov = cov_arg;
    mbx = mbx_arg;
    active = 1'b0;
    log_fd = 0;
    qemu = null;
  endfunction

  // Starts checking a run from reset; qemu_log and commit_log may be empty.
  function void begin_run(string qemu_log, string commit_log, longint unsigned now);
    string err;
    n_retired = 0;
    n_traps = 0;
    n_cycles = 0;
    mcycle_reads = 0;
    chain_insns = 0;
    first_cycle = now;
    last_retire_cycle = now;
    last_progress_cycle = now;
    last_pc = '0;
    last_priv = 2'd3;
    cov.clear_window();
    end_run();
    if (qemu_log != "") begin
      qemu = new();
      err = qemu.open(qemu_log);
      if (err != "") begin
        status.fail(err);
        qemu = null;
      end
    end
    if (commit_log != "") begin
      log_fd = $fopen(commit_log, "w");
      if (log_fd == 0)
        status.fail($sformatf("cannot open commit log '%s' for writing", commit_log));
    end
    active = 1'b1;
  endfunction

  // Declares [base, base + size) a handler range (see the header); kept for every run.
  function void add_handler_range(bit [63:0] base, bit [63:0] size);
    foreach (handler_base[i]) begin
      if (handler_base[i] == base && handler_size[i] == size) return;
    end
    handler_base.push_back(base);
    handler_size.push_back(size);
  endfunction

  protected function bit in_handler_range(bit [63:0] pc);
    foreach (handler_base[i]) begin
      if (pc >= handler_base[i] && pc - handler_base[i] < handler_size[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stops checking (end of the run, or a reset under traffic that abandons it).
  function void end_run();
    active = 1'b0;
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
    if (qemu != null) qemu.close();
  endfunction

  task run();
    wh_tb_trace_cycle c;
    forever begin
      mbx.get(c);
      if (active && !status.done()) check_cycle(c);
    end
  endtask

  protected function void mismatch(longint unsigned cycle, string what, string err);
    status.fail(
        $sformatf(
        "cycle %0d, record %0d: %s: %s", cycle - first_cycle, n_retired + n_traps + 1, what, err));
  endfunction

  protected function void check_cycle(wh_tb_trace_cycle c);
    wh_commit_rec m;
    wh_trap_rec   mt;
    string        err;
    if (c.in_reset || c.cycle < first_cycle) return;
    n_cycles++;
    model.set_irq(c.irq_m_ext, c.irq_s_ext, c.irq_m_timer, c.irq_m_soft);
    model.set_time(c.mtime);
    cov.sample_cycle(c.recs.size());
    foreach (c.recs[i]) begin
      if (log_fd != 0) $fdisplay(log_fd, "%s", c.recs[i].to_log_line());
      m = model.step_check(c.recs[i], err);
      if (err != "") begin
        mismatch(c.cycle, "reference model", err);
        return;
      end
      if (qemu != null) begin
        err = qemu.compare_insn(c.recs[i]);
        if (err != "") begin
          mismatch(c.cycle, "QEMU log", $sformatf(
                   "%s [core: %s] [QEMU: %s]", err, c.recs[i].to_log_line(), qemu.line));
          return;
        end
      end
      n_retired++;
      last_retire_cycle = c.cycle;
      last_pc = c.recs[i].pc;
      if (!in_handler_range(c.recs[i].pc)) last_progress_cycle = c.cycle;
      last_priv = c.recs[i].priv;
      cov.sample_retire(c.recs[i], c.cycle, m);
      perf_count(c.recs[i]);
      if (viol != null) viol.observe(c.recs[i].insn, c.recs[i].rd_valid, c.recs[i].rd_data);
      if (model.finished()) begin
        finish(c.cycle);
        return;
      end
    end
    if (c.trap != null) begin
      if (log_fd != 0) $fdisplay(log_fd, "%s", c.trap.to_log_line());
      mt = model.take_trap(c.trap, err);
      if (err != "") begin
        mismatch(c.cycle, "reference model", err);
        return;
      end
      if (qemu != null) begin
        err = qemu.compare_trap(c.trap);
        if (err != "") begin
          mismatch(c.cycle, "QEMU log", $sformatf(
                   "%s [core: %s] [QEMU: %s]", err, c.trap.to_log_line(), qemu.line));
          return;
        end
      end
      n_traps++;
      last_retire_cycle = c.cycle;
      cov.sample_trap(c.trap, c.recs.size() > 0 ? c.recs[c.recs.size()-1].priv : last_priv,
                      c.recs.size());
    end
  endfunction

  protected function void perf_count(wh_commit_rec r);
    if (r.insn[6:0] == 7'h73 && r.insn[13:12] != 2'd0 && r.insn[31:20] == 12'hB00) begin
      mcycle_reads++;
    end else if (mcycle_reads == 1 && cfg.perf_chain_rd > 0 && r.rd_valid && !r.rd_fp &&
                 int'(r.rd) == cfg.perf_chain_rd) begin
      chain_insns++;
    end
  endfunction

  protected function void finish(longint unsigned cycle);
    string err;
    if (!model.finish_pass()) begin
      status.fail(
          $sformatf(
          "the program reports failure through the test finisher, code 0x%04h", model.finish_code()
          ));
      return;
    end
    if (check_finisher_device && (!io.finisher_written || io.finisher_value != 32'h5555)) begin
      status.fail($sformatf(
                  {
                    "the finisher store retired, but the finisher device holds", " %0d/0x%08h"
                  },
                  io.finisher_written,
                  io.finisher_value
                  ));
      return;
    end
    if (qemu != null) begin
      err = qemu.check_end();
      if (err != "") begin
        status.fail(err);
        return;
      end
    end
    $display("tb: finisher pass after %0d instructions and %0d traps in %0d core cycles",
             n_retired, n_traps, cycle - first_cycle);
    if (qemu != null) begin
      $display(
          "tb: QEMU log %s: %0d records match (%0d fields not compared: unknown or counter reads)",
          qemu.path, qemu.n_compared, qemu.n_skipped);
    end
    end_run();
    status.finish();
  endfunction
endclass
