// wh_tb_perf: the measurements of a program run from the core's own counters. The
// program stores raw mcycle and minstret values at the start and end of its measured
// region into wh_perf (crt0.S); the stores carry the core's counter reads, which the
// scoreboard has passed to the reference model, so the figures are read from the
// model's memory at the wh_perf symbol of the program's ELF. Targets are the
// requirements' figures at vision-host with a 100-cycle memory. A target that the core
// meets is a check: report() returns an error (the test fails) when the figure misses
// it, so a regression fails its test. A target not yet met is printed as such and does
// not fail the test (a known issue). Other configurations print their figures only.
// load_use: the program also marks a shorter run of the same walk (wh_perf_short) and
// gives both load counts (wh_perf_loads); the figure is the slope between the runs, so it
// carries no setup overhead, and must be 3.0 cycles within LOAD_USE_SLACK cycles over
// all the extra loads (the regions' boundaries differ by a few cycles).
// crt0.S selects the events of mhpmcounter3..10 (top-down slot classes 81..85,
// hit-restart events 88..90) and the marks store them too, so report_counters() prints
// the region's CPI stack and its misprediction restarts from the core's counters.
// F and D programs (wh_perf_fp in the ELF): crt0.S selects FP pairs formed (95), FP
// instructions issued (94) and F and D instructions retired (98) on counters 8..10
// instead, and report() prints them and the FP pair rate (instructions in FP pairs per
// F and D instruction retired). These figures have no target; wh_perf_fp says what the
// program guarantees (bit 0: FP instructions issued and retired in the region, bit 1:
// FP pairs formed, bit 2: grouping off, so no FP pair may form), and a counter that
// breaks a guarantee fails the test. wh_perf_chain gives the region's FP chain length
// (the scoreboard counts integer chains only); wh_perf_int (mcycle, minstret at the
// start and end) and wh_perf_int_chain a second region with an integer add chain in the
// same program, printed beside the FP chain for comparison.
class wh_tb_perf;
  localparam real ADD_CHAIN_GROUPED_TARGET = 0.9;
  // With grouping off the two-stage wakeup/select loop gives one dependent instruction
  // every two cycles: the figure measured may not exceed it (architecture, pipeline).
  localparam real ADD_CHAIN_UNGROUPED_FIGURE = 0.5;
  localparam real KERNEL_GEOMEAN_TARGET = 1.5;
  // The kernel geometric mean is a failing check once the core meets it.
  localparam bit KERNEL_GEOMEAN_MET = 1'b1;
  // An L1-hit load reaches its consumer in 3 cycles; a chain of dependent loads then
  // takes 3 cycles per load (the consumer's address generation is the EX cycle).
  localparam int unsigned LOAD_USE_TARGET = 3;
  // Cycles the two load-to-use regions' boundaries may differ by (see report())
  localparam int unsigned LOAD_USE_SLACK = 8;
  // Streaming loads that miss the L1 sustain at least 4 bytes a cycle from AXI.
  localparam real STREAM_TARGET = 4.0;
  // A recurring store-to-load alias after warm-up: fewer than one ordering violation per
  // 1,000 iterations once the store-set predictor has learnt it (a regression check).
  localparam real STSET_VIOLATION_LIMIT = 1.0;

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
  // Shorter run of the load-to-use walk and the load counts of both runs
  bit              short_valid;
  longint unsigned short_cycles;
  longint unsigned loads_long;
  longint unsigned loads_short;
  // F and D program: its guarantees, and the integer chain region beside its FP chain
  localparam int unsigned HPM_FP_PAIRS = 5;
  localparam int unsigned HPM_FP_ISSUED = 6;
  localparam int unsigned HPM_FP_RETIRED = 7;
  localparam bit [63:0] FP_GUARANTEE_INSNS = 64'h1;
  localparam bit [63:0] FP_GUARANTEE_PAIRS = 64'h2;
  localparam bit [63:0] FP_GUARANTEE_NO_PAIRS = 64'h4;
  bit              fp_valid;
  bit [63:0]       fp_guarantee;
  bit              int_valid;
  longint unsigned int_cycles;
  longint unsigned int_insns;
  longint unsigned int_chain;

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
    short_valid = 1'b0;
    fp_valid = 1'b0;
    int_valid = 1'b0;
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
    a = elf.symbol("wh_perf_fp", found);
    if (found) begin
      fp_valid = 1'b1;
      fp_guarantee = model.read_mem(a, 8);
      a = elf.symbol("wh_perf_chain", found);
      if (found) chain_insns = model.read_mem(a, 8);
      a = elf.symbol("wh_perf_int", found);
      if (found) begin
        longint unsigned l;
        c0 = model.read_mem(a, 8);
        i0 = model.read_mem(a + 8, 8);
        c1 = model.read_mem(a + 16, 8);
        i1 = model.read_mem(a + 24, 8);
        l = elf.symbol("wh_perf_int_chain", found);
        if (!found) return "wh_perf_int without wh_perf_int_chain";
        if (c1 <= c0 || i1 <= i0) begin
          return $sformatf("wh_perf_int marks do not increase: %0d %0d %0d %0d", c0, i0, c1, i1);
        end
        int_valid = 1'b1;
        int_cycles = c1 - c0;
        int_insns = i1 - i0;
        int_chain = model.read_mem(l, 8);
      end
    end
    chain_ipc = real'(chain_insns) / real'(cycles);
    a = elf.symbol("wh_perf_short", found);
    if (found) begin
      longint unsigned l;
      c0 = model.read_mem(a, 8);
      c1 = model.read_mem(a + 16, 8);
      l = elf.symbol("wh_perf_loads", found);
      if (!found) return "wh_perf_short without wh_perf_loads";
      loads_long = model.read_mem(l, 8);
      loads_short = model.read_mem(l + 8, 8);
      if (c1 <= c0 || loads_long <= loads_short) begin
        return $sformatf(
            "wh_perf_short marks or load counts do not increase: %0d %0d %0d %0d",
            c0,
            c1,
            loads_long,
            loads_short
        );
      end
      short_cycles = c1 - c0;
      if (short_cycles >= cycles) begin
        return $sformatf("short run %0d cycles, long run %0d", short_cycles, cycles);
      end
      short_valid = 1'b1;
    end
    return "";
  endfunction

  // Store-set program: reads wh_stset (raw hpmcounter values of the ordering-violation and
  // held-load events around the measured region, and its iteration count), prints the
  // figures and returns an error when the violations reach the limit (empty if the
  // program has no wh_stset).
  function string stset(wh_model model, string elf_path, string name);
    wh_tb_elf        elf;
    string           err;
    bit              found;
    longint unsigned a;
    longint unsigned ov;
    longint unsigned held;
    longint unsigned iters;
    real             per_k;
    if (elf_path == "") return "";
    elf = new();
    err = elf.load(elf_path);
    if (err != "") return err;
    a = elf.symbol("wh_stset", found);
    if (!found) return "";
    ov = model.read_mem(a + 16, 8) - model.read_mem(a, 8);
    held = model.read_mem(a + 24, 8) - model.read_mem(a + 8, 8);
    iters = model.read_mem(a + 32, 8);
    if (iters == 0) return "wh_stset: no iteration count stored";
    per_k = 1000.0 * real'(ov) / real'(iters);
    $display("%s", $sformatf({"tb: PERF %s: %0d iterations after warm-up, %0d ordering",
                              " violations (%0.3f per 1,000 iterations), %0d loads held by the",
                              " store-set predictor; limit below %0.1f: %s"}, name, iters, ov,
                               per_k, held, STSET_VIOLATION_LIMIT,
                               (per_k < STSET_VIOLATION_LIMIT) ? "met" : "NOT MET"));
    if (per_k >= STSET_VIOLATION_LIMIT) begin
      return $sformatf("%s: %0.3f ordering violations per 1,000 iterations", name, per_k);
    end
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
    if (slots == 0) begin
      // A program with its own region marks (load_use) stores no counter snapshots
      $display("tb: PERF %s: CPI stack: not recorded (the region's marks hold no counters)", name);
      return;
    end
    $display("%s", $sformatf({"tb: PERF %s: CPI stack (counters 81..85): CPI %0.3f = retiring",
                              " %0.3f + bad speculation %0.3f + front end %0.3f + memory bound",
                              " %0.3f + core bound %0.3f (%0.3f; %0d slots, W x cycles %0d)"},
                               name, real'(cycles) / real'(insns), real'(hpm[HPM_RETIRING]) / per,
                               real'(hpm[HPM_BAD_SPEC]) / per, real'(hpm[HPM_FRONTEND]) / per,
                               real'(hpm[HPM_MEMORY]) / per, real'(hpm[HPM_CORE]) / per,
                               real'(slots) / per, slots, longint'(w) * cycles));
    // In an F and D program counters 8..10 count FP events (report())
    if (!fp_valid && hpm[HPM_RESTARTS] > 0) begin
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

  // Verdict of a target that the core meets: a miss fails the test
  static function string check_verdict(bit applies, bit met);
    if (!applies) return "target not compared (it applies at vision-host with a 100-cycle memory)";
    return met ? "met (checked)" : "NOT MET: the test fails";
  endfunction

  // Prints the region's figures; for the add chain also the per-chain figure against
  // the target (grouping on) or the two-stage-loop figure (grouping off), for load_use
  // the slope against the load-to-use target, for stream the bytes a cycle. Returns an
  // error when a checked target is missed at the target configuration.
  function string report(string name, bit at_target, bit grouping_off, bit load_use, bit stream);
    real per_load;
    real slope;
    real bytes;
    bit met;
    if (!valid) return "";
    $display("tb: PERF %s: measured region %0d instructions in %0d cycles, IPC %0.3f", name, insns,
             cycles, ipc);
    if (fp_valid) return report_fp(name);
    if (load_use) begin
      if (!short_valid) return "load_use: no wh_perf_short run";
      per_load = real'(cycles) / real'(chain_insns);
      slope = real'(cycles - short_cycles) / real'(loads_long - loads_short);
      // The slope over the extra loads carries the start and end of the two regions,
      // which differ by a few cycles (a fetch or drain bubble at a boundary). It must be
      // LOAD_USE_TARGET within LOAD_USE_SLACK cycles over all the extra loads (512 in the
      // program: 0.016 a load), so one cycle more on more than LOAD_USE_SLACK of them fails.
      met = (cycles - short_cycles) <=
          LOAD_USE_TARGET * (loads_long - loads_short) + LOAD_USE_SLACK &&
          (cycles - short_cycles) + LOAD_USE_SLACK >=
          LOAD_USE_TARGET * (loads_long - loads_short);
      $display("%s", $sformatf({"tb: PERF %s: %0d dependent L1-hit loads in %0d cycles (%0.3f",
                                " cycles per load with the region's setup), %0d in %0d cycles;",
                                " slope %0.3f cycles per load; load-to-use target %0d: %s"}, name,
                                 loads_long, cycles, per_load, loads_short, short_cycles, slope,
                                 LOAD_USE_TARGET, check_verdict(at_target, met)));
      if (at_target && !met) begin
        return $sformatf("load to use %0.3f cycles per load, target %0d", slope, LOAD_USE_TARGET);
      end
      return "";
    end
    if (chain_insns == 0) return "";
    if (stream) begin
      bytes = 64.0 * real'(chain_insns) / real'(cycles);
      met = bytes >= STREAM_TARGET;
      $display("%s", $sformatf({"tb: PERF %s: %0d loads to missing lines, %0.3f bytes a cycle",
                                " from AXI; target at least %0.1f: %s"}, name, chain_insns, bytes,
                                 STREAM_TARGET, check_verdict(at_target, met)));
      if (at_target && !met) begin
        return $sformatf("streaming %0.3f bytes a cycle, target %0.1f", bytes, STREAM_TARGET);
      end
    end else if (!grouping_off) begin
      met = chain_ipc >= ADD_CHAIN_GROUPED_TARGET;
      $display("%s", $sformatf({"tb: PERF %s: dependent chain %0d instructions, %0.3f per cycle;",
                                " target at least %0.1f with grouping on: %s"}, name, chain_insns,
                                 chain_ipc, ADD_CHAIN_GROUPED_TARGET, check_verdict(at_target, met
                                 )));
      if (at_target && !met) begin
        return $sformatf("grouped chain %0.3f per cycle, target %0.1f", chain_ipc,
                         ADD_CHAIN_GROUPED_TARGET);
      end
    end else begin
      met = chain_ipc <= ADD_CHAIN_UNGROUPED_FIGURE;
      $display("%s", $sformatf({"tb: PERF %s: dependent chain %0d instructions, %0.3f per cycle;",
                                " with grouping off the two-stage wakeup/select loop gives at",
                                " most %0.1f: %s"}, name, chain_insns, chain_ipc,
                                 ADD_CHAIN_UNGROUPED_FIGURE, check_verdict(at_target, met)));
      if (at_target && !met) begin
        return $sformatf("ungrouped chain %0.3f per cycle, above %0.1f", chain_ipc,
                         ADD_CHAIN_UNGROUPED_FIGURE);
      end
    end
    return "";
  endfunction

  // F and D program: the FP counters of the region, the FP chain and the integer chain
  // beside it; an error when a counter breaks the program's guarantee. No target.
  protected function string report_fp(string name);
    real rate;
    rate = hpm[HPM_FP_RETIRED] == 0 ? 0.0 :
        2.0 * real'(hpm[HPM_FP_PAIRS]) / real'(hpm[HPM_FP_RETIRED]);
    $display("%s", $sformatf({"tb: PERF %s: FP counters (95, 94, 98): %0d FP pairs formed, %0d",
                              " FP instructions issued (a pair counts 1), %0d F and D",
                              " instructions retired; FP pair rate %0.3f (2 x pairs / FP",
                              " retired); %0.3f FP retired per cycle; no target"}, name,
                               hpm[HPM_FP_PAIRS], hpm[HPM_FP_ISSUED], hpm[HPM_FP_RETIRED], rate,
                               real'(hpm[HPM_FP_RETIRED]) / real'(cycles)));
    if (chain_insns > 0) begin
      $display("%s", $sformatf({"tb: PERF %s: dependent FP chain %0d instructions, %0.3f per",
                                " cycle; no target"}, name, chain_insns, chain_ipc));
    end
    if (int_valid) begin
      $display("%s", $sformatf({"tb: PERF %s: integer add chain of the same program %0d",
                                " instructions, %0.3f per cycle (region IPC %0.3f); FP chain /",
                                " integer chain %0.3f"}, name, int_chain,
                                 real'(int_chain) / real'(int_cycles),
                                 real'(int_insns) / real'(int_cycles),
                                 chain_ipc * real'(int_cycles) / real'(int_chain)));
    end
    if ((fp_guarantee & FP_GUARANTEE_INSNS) != 0) begin
      if (hpm[HPM_FP_ISSUED] == 0) return "FP instructions issued (event 94) read 0";
      if (hpm[HPM_FP_RETIRED] == 0) return "F and D instructions retired (event 98) read 0";
    end
    if ((fp_guarantee & FP_GUARANTEE_PAIRS) != 0 && hpm[HPM_FP_PAIRS] == 0) begin
      return "FP pairs formed (event 95) read 0 with grouping on";
    end
    if ((fp_guarantee & FP_GUARANTEE_NO_PAIRS) != 0 && hpm[HPM_FP_PAIRS] != 0) begin
      return $sformatf("FP pairs formed (event 95) read %0d with grouping off", hpm[HPM_FP_PAIRS]);
    end
    return "";
  endfunction
endclass
