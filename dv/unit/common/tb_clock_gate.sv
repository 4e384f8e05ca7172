// Unit test of wh_clock_gate (behavioural model, WH_ASAP7 not defined). The
// clock generator computes, just before each rising edge of clk, whether a
// gated pulse is due (en || test_en at that instant: the value the latch holds
// when it closes) and checks gclk 1 ps after the rise, 1 ps before the fall and
// 1 ps after the fall. Every rising edge of gclk must coincide with a rising
// edge of clk for which a pulse is due, every falling edge with a falling edge
// of clk, and the number of gclk rising edges must equal the number of pulses
// due (no glitch, no lost pulse). en and test_en change 13 ps off the 50 ps
// grid of the clock edges, so never at an edge. Phases: en from a flop (100 ps
// after the rising edge); en changing at random instants in both clock phases,
// several times a cycle (pulses inside the low phase, changes in the high
// phase); test_en high with en random; test_en changing at random instants.
module tb_clock_gate;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance; rst_n is the bench's reset.
  bind wh_clock_gate wh_clock_gate_chk u_chk (
      .clk    (clk),
      .rst_n  (tb_clock_gate.rst_n),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  localparam int HALF_PS = 1250;
  localparam int PHASE_CYCLES = 4000;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam longint unsigned SEED = 64'h5EED_C6A7_0000_0001;

  // Stimulus modes.
  localparam int MODE_FLOP = 0;
  localparam int MODE_ASYNC_EN = 1;
  localparam int MODE_TEST_EN = 2;
  localparam int MODE_ASYNC_TEST_EN = 3;
  localparam int NUM_MODES = 4;

  logic clk;
  logic rst_n;
  logic en;
  logic test_en;
  logic gclk;

  wh_clock_gate u_dut (
      .clk    (clk),
      .en     (en),
      .test_en(test_en),
      .gclk   (gclk)
  );

  longint t_rise;
  longint t_fall;
  bit pulse_due;
  int unsigned n_cycles;
  int unsigned n_due;
  int unsigned n_gclk_rise;
  int mode;
  bit stop;

  function automatic longint now_ps();
    return longint'($realtime / 1ps);
  endfunction

  function automatic string tag();
    return $sformatf("cycle %0d at %0d ps (mode %0d)", n_cycles, now_ps(), mode);
  endfunction

  // Clock, with the checks at fixed offsets from its edges.
  initial begin : p_clk
    clk = 1'b0;
    t_rise = -1;
    t_fall = -1;
    pulse_due = 1'b0;
    n_cycles = 0;
    n_due = 0;
    #1ps;
    forever begin
      #((HALF_PS - 2) * 1ps);
      if (n_cycles > 0 && gclk !== 1'b0) tb_fail({tag(), ": gclk high during the low phase"});
      #1ps;
      pulse_due = (en === 1'b1) || (test_en === 1'b1);
      t_rise = now_ps();
      clk = 1'b1;
      n_cycles++;
      if (pulse_due) n_due++;
      #1ps;
      if (gclk !== pulse_due) begin
        tb_fail($sformatf("%s: gclk %b after the rising edge, expected %b", tag(), gclk, pulse_due
                ));
      end
      #((HALF_PS - 2) * 1ps);
      if (gclk !== pulse_due) begin
        tb_fail($sformatf(
                "%s: gclk %b at the end of the high phase, expected %b", tag(), gclk, pulse_due));
      end
      #1ps;
      t_fall = now_ps();
      clk = 1'b0;
      #1ps;
      if (gclk !== 1'b0) tb_fail({tag(), ": gclk high after the falling edge"});
    end
  end

  initial n_gclk_rise = 0;
  // Edges at time 0 are the settling of initial values (clk starts low), not pulses.
  always @(posedge gclk) begin
    if (now_ps() != 0) begin
      n_gclk_rise <= n_gclk_rise + 1;
      if (now_ps() != t_rise || !pulse_due) begin
        tb_fail({tag(), ": gclk rose without a rising edge of clk with the enable set"});
      end
    end
  end

  always @(negedge gclk) begin
    if (now_ps() != 0 && now_ps() != t_fall) begin
      tb_fail({tag(), ": gclk fell away from a falling edge of clk"});
    end
  end

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  // Random-instant stimulus: changes on a 50 ps grid, offset by 13 ps.
  initial begin : p_async
    automatic longint unsigned rng = SEED + 64'd1;
    automatic int unsigned steps;
    $display("asynchronous stimulus seed %h", rng);
    #13ps;
    forever begin
      steps = rng_range(rng, 1, 40);
      repeat (steps) #50ps;
      if (stop) break;
      if (mode == MODE_ASYNC_EN || mode == MODE_ASYNC_TEST_EN) en = rng_chance(rng, 50);
      if (mode == MODE_ASYNC_TEST_EN && rng_chance(rng, 30)) test_en = rng_chance(rng, 50);
    end
  end

  initial begin : p_test
    automatic longint unsigned rng = SEED;
    $display("flop stimulus seed %h", rng);
    stop = 1'b0;
    mode = MODE_FLOP;
    rst_n = 1'b0;
    en = 1'b0;
    test_en = 1'b0;
    repeat (4) @(posedge clk);
    #100ps;
    rst_n = 1'b1;
    for (int m = 0; m < NUM_MODES; m++) begin
      mode = m;
      test_en = (m == MODE_TEST_EN);
      for (int c = 0; c < PHASE_CYCLES; c++) begin
        @(posedge clk);
        #100ps;
        if (mode == MODE_FLOP || mode == MODE_TEST_EN) begin
          // Runs of either value as well as single-cycle changes.
          if (rng_chance(rng, 40)) en = !en;
        end
      end
    end
    stop = 1'b1;
    @(posedge clk);
    #100ps;
    if (n_gclk_rise != n_due) begin
      tb_fail($sformatf("%0d gclk rising edges, %0d pulses due", n_gclk_rise, n_due));
    end
    $display("%0d clock cycles, %0d gated pulses due and seen", n_cycles, n_due);
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
