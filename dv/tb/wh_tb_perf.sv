// wh_tb_perf: the measurements of a program run from the core's own counters. The
// program stores raw mcycle and minstret values at the start and end of its measured
// region into wh_perf (crt0.S); the stores carry the core's counter reads, which the
// scoreboard has passed to the reference model, so the figures are read from the
// model's memory at the wh_perf symbol of the program's ELF. Targets are the
// requirements' figures at vision-host with a 100-cycle memory; a target not met is
// printed as such and does not fail the test. crt0.S selects the events of
// mhpmcounter3..10 (top-down slot classes 81..85, hit-restart events 88..90) and the
// marks store them too, so report_counters() prints the region's CPI stack and its
// misprediction restarts from the core's counters.
class wh_tb_perf;
  localparam real ADD_CHAIN_GROUPED_TARGET = 0.9;
  localparam real ADD_CHAIN_UNGROUPED_FIGURE = 0.5;
  localparam real KERNEL_GEOMEAN_TARGET = 1.5;
  // An L1-hit load reaches its consumer in 3 cycles; a chain of dependent loads then
  // takes 3 cycles per load (the consumer's address generation is the EX cycle).
  localparam real LOAD_USE_TARGET = 3.0;
  // Streaming loads that miss the L1 sustain at least 4 bytes a cycle from AXI.
  localparam real STREAM_TARGET = 4.0;

  bit              valid;
  longint unsigned cycles;
  longint unsigned insns;
  real             ipc;
  longint unsigned chain_insns;
  real             chain_ipc;
  // mhpmcounter3..10 over the region (end minus start)
  longint unsigned hpm[8];
  localparam int unsigned HPM_RETIRING = 0;
  localparam int unsigned HPM_BAD_SPEC = 1;
  localparam int unsigned HPM_FRONTEND = 2;
  localparam int unsigned HPM_MEMORY = 3;
  localparam int unsigned HPM_CORE = 4;
  localparam int unsigned HPM_RESTARTS = 5;
  localparam int unsigned HPM_RESTART_CYCLES = 6;
  localparam int unsigned HPM_RESTART_OVER = 7;
  localparam int unsigned RESTART_TARGET = 14;

  // Reads the region; returns an error message (empty if read or absent).
  function string measure(wh_model model, string elf_path, longint unsigned chain);
    wh_tb_elf        elf;
    string           err;
    bit              found;
    longint unsigned a;
    longint unsigned c0;
    longint unsigned i0;
    longint unsigned c1;
    longint unsigned i1;
    valid = 1'b0;
    if (elf_path == "") return "";
    elf = new();
    err = elf.load(elf_path);
    if (err != "") return err;
    a = elf.symbol("wh_perf", found);
    if (!found) return "";
    c0 = model.read_mem(a, 8);
    i0 = model.read_mem(a + 8, 8);
    c1 = model.read_mem(a + 16, 8);
    i1 = model.read_mem(a + 24, 8);
    if (c1 == 0 && i1 == 0) return "";  // no measured region
    if (c1 <= c0 || i1 <= i0)
      return $sformatf("wh_perf marks do not increase: %0d %0d %0d %0d", c0, i0, c1, i1);
    for (int k = 0; k < 8; k++) begin
      hpm[k] = model.read_mem(a + 64'(8 * (12 + k)), 8) - model.read_mem(a + 64'(8 * (4 + k)), 8);
    end
    valid = 1'b1;
    cycles = c1 - c0;
    insns = i1 - i0;
    ipc = real'(insns) / real'(cycles);
    chain_insns = chain;
    chain_ipc = real'(chain) / real'(cycles);
    return "";
  endfunction

  // The region's CPI stack from the top-down counters (slots of each class per retired
  // instruction, divided by the width W, so that the classes add up to the CPI), and the
  // hit restarts of the misprediction restart counters against the 14-cycle bound.
  function void report_counters(string name, int unsigned w, bit at_target);
    longint unsigned slots;
    real per;
    if (!valid) return;
    slots = hpm[HPM_RETIRING] + hpm[HPM_BAD_SPEC] + hpm[HPM_FRONTEND] + hpm[HPM_MEMORY] +
        hpm[HPM_CORE];
    per = real'(w) * real'(insns);
    $display("%s", $sformatf({"tb: PERF %s: CPI stack (counters 81..85): CPI %0.3f = retiring",
                              " %0.3f + bad speculation %0.3f + front end %0.3f + memory bound",
                              " %0.3f + core bound %0.3f (%0.3f; %0d slots, W x cycles %0d)"},
                               name, real'(cycles) / real'(insns), real'(hpm[HPM_RETIRING]) / per,
                               real'(hpm[HPM_BAD_SPEC]) / per, real'(hpm[HPM_FRONTEND]) / per,
                               real'(hpm[HPM_MEMORY]) / per, real'(hpm[HPM_CORE]) / per,
                               real'(slots) / per, slots, longint'(w) * cycles));
    if (hpm[HPM_RESTARTS] > 0) begin
      $display("%s", $sformatf({"tb: PERF %s: mispredict restart counters (88..90), fetch hit:",
                                " %0d restarts, mean %0.2f cycles from resolution to",
                                " correct-path issue, %0d over %0d: %s"}, name, hpm[HPM_RESTARTS],
                                 real'(hpm[HPM_RESTART_CYCLES]) / real'(hpm[HPM_RESTARTS]),
                                 hpm[HPM_RESTART_OVER], RESTART_TARGET, verdict(
                                 at_target, hpm[HPM_RESTART_OVER] == 0)));
    end
  endfunction

  static function string verdict(bit applies, bit met);
    if (!applies) return "target not compared (it applies at vision-host with a 100-cycle memory)";
    return met ? "met" : "NOT MET (known issue, not a test failure)";
  endfunction

  // Prints the region's figures; for the add chain also the per-chain figure against
  // the target (grouping on) or the two-cycle-loop figure (grouping off).
  function void report(string name, bit at_target, bit grouping_off, bit load_use, bit stream);
    real per_load;
    real bytes;
    if (!valid) return;
    $display("tb: PERF %s: measured region %0d instructions in %0d cycles, IPC %0.3f", name, insns,
             cycles, ipc);
    if (chain_insns == 0) return;
    if (stream) begin
      bytes = 64.0 * real'(chain_insns) / real'(cycles);
      $display("%s", $sformatf({"tb: PERF %s: %0d loads to missing lines, %0.3f bytes a cycle",
                                " from AXI; target at least %0.1f: %s"}, name, chain_insns, bytes,
                                 STREAM_TARGET, verdict(at_target, bytes >= STREAM_TARGET)));
    end else if (load_use) begin
      per_load = real'(cycles) / real'(chain_insns);
      $display("%s", $sformatf({"tb: PERF %s: %0d dependent L1-hit loads, %0.3f cycles per",
                                " load; load-to-use target %0.1f cycles: %s"}, name, chain_insns,
                                 per_load, LOAD_USE_TARGET, verdict(
                                 at_target, per_load <= LOAD_USE_TARGET + 0.05)));
    end else if (!grouping_off) begin
      $display("%s", $sformatf({"tb: PERF %s: dependent chain %0d instructions, %0.3f per cycle;",
                                " target at least %0.1f with grouping on: %s"}, name, chain_insns,
                                 chain_ipc, ADD_CHAIN_GROUPED_TARGET, verdict(
                                 at_target, chain_ipc >= ADD_CHAIN_GROUPED_TARGET)));
    end else begin
      $display("%s", $sformatf({"tb: PERF %s: dependent chain %0d instructions, %0.3f per cycle;",
                                " with grouping off the two-stage wakeup/select loop gives at",
                                " most %0.1f: %s"}, name, chain_insns, chain_ipc,
                                 ADD_CHAIN_UNGROUPED_FIGURE, verdict(
                                 at_target, chain_ipc <= ADD_CHAIN_UNGROUPED_FIGURE)));
    end
  endfunction
endclass
