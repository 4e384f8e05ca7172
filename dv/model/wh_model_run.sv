// wh_model_run: standalone harness of the reference model (no core). Loads
// +hex=<file> (objcopy -O verilog), runs the model from 0x8000_0000 (or
// +boot_addr=<hex>) with hart ID +hart_id=<n> (default 0) and no interrupt inputs,
// and writes the commit log in the project's text format to +log=<file>. I/O loads
// read 0, a byte store to the UART transmit register prints the character, and the
// time CSR reads the number of steps so far. The run ends at the test-finisher write
// (pass: exit 0; fail: $fatal with the code) or fails after +max_insns=<n> steps
// (retired instructions and traps; default 10,000,000). Untimed: no clock.
module wh_model_run;
  import wh_model_pkg::*;

  initial begin : run
    wh_model         model;
    wh_commit_rec    rec;
    wh_trap_rec      trap;
    string           hex_path;
    string           log_path;
    string           err;
    longint unsigned max_insns;
    longint unsigned steps;
    bit [63:0]       boot_addr;
    bit [63:0]       hart_id;
    int              log_fd;
    int              nbytes;
    if (!$value$plusargs("hex=%s", hex_path)) $fatal(1, "wh_model_run: +hex=<file> is required");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "wh_model_run: +log=<file> is required");
    if (!$value$plusargs("max_insns=%d", max_insns)) max_insns = 64'd10_000_000;
    if (!$value$plusargs("boot_addr=%h", boot_addr)) boot_addr = 64'h8000_0000;
    if (!$value$plusargs("hart_id=%d", hart_id)) hart_id = 64'd0;
    model = new();
    model.reset(boot_addr, hart_id);
    nbytes = model.load_hex(hex_path, err);
    if (nbytes < 0) $fatal(1, "wh_model_run: %s", err);
    if (nbytes == 0) $fatal(1, "wh_model_run: hex file '%s' holds no data", hex_path);
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "wh_model_run: cannot open log file '%s'", log_path);
    steps = 0;
    while (!model.finished() && steps < max_insns) begin
      model.set_time(steps);
      model.step(rec, trap);
      steps++;
      if (rec != null) begin
        $fdisplay(log_fd, "%s", rec.to_log_line());
        if (rec.mem_valid && rec.mem_write && rec.mem_paddr == UART_TX_ADDR) begin
          $write("%c", rec.mem_wdata[7:0]);
        end
      end else begin
        $fdisplay(log_fd, "%s", trap.to_log_line());
      end
    end
    $fclose(log_fd);
    $fflush();
    if (!model.finished()) begin
      $fatal(1, "wh_model_run: no test-finisher write within %0d steps (pc 0x%016h)", max_insns,
             model.get_pc());
    end
    if (!model.finish_pass()) begin
      $fatal(1, "wh_model_run: test finisher reports failure, code %0d, after %0d steps",
             model.finish_code(), steps);
    end
    $display("wh_model_run: test finisher reports pass after %0d instructions and %0d traps",
             model.n_retired, model.n_traps);
    $finish;
  end
endmodule
