// Unit test of wh_reset_sync for STAGES 2, 3 and 5 against an event model:
// the output is low while rst_async_n is low, and rises at the STAGES-th rising
// clock edge after rst_async_n rose (test_en low); with test_en high it follows
// rst_async_n directly. The model is checked 1 ps after every clock edge and
// every input change, and every output change must coincide with an event
// that allows it: a rise (test_en low) only at a rising clock edge, a fall only
// at a fall of rst_async_n or a change of test_en. Input changes lie 13 ps off
// the 50 ps grid of the clock edges, so they never coincide with an edge.
// Stimulus: power-on reset, random assertions from sub-cycle pulses to long
// resets, re-assertion during the release count, assertion and release with
// the clock stopped, and a scan phase (test_en high) with the clock running and
// stopped; test_en changes only while rst_async_n is low. At power-on
// rst_async_n falls 13 ps after time 0, before the first clock edge, and the
// checks start there: a flop with an asynchronous reset reacts to an edge of
// it, and under random initial values a level held low from time 0 has none.
module tb_reset_sync;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_reset_sync wh_reset_sync_chk #(
      .STAGES(STAGES)
  ) u_chk (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .test_en    (test_en),
      .rst_sync_n (rst_sync_n)
  );

  localparam int NUM_SETS = 3;
  localparam int SET_STAGES[NUM_SETS] = '{2, 3, 5};
  localparam int SET_HALF_PS[NUM_SETS] = '{1250, 2000, 1500};
  localparam int RANDOM_EVENTS = 400;
  localparam int SCAN_EVENTS = 100;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint unsigned SEED = 64'h5EED_0E50_0000_0001;

  logic clk;
  logic [NUM_SETS-1:0] set_done;

  // Reference clock of the watchdog only.
  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  function automatic longint now_ps();
    return longint'($realtime / 1ps);
  endfunction

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles of 2.5 ns", WATCHDOG_CYCLES));
  end

  initial begin : p_verdict
    wait (set_done === '1);
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

  for (genvar g = 0; g < NUM_SETS; g++) begin : g_set
    localparam int S = SET_STAGES[g];
    localparam int HALF = SET_HALF_PS[g];

    logic dut_clk;
    logic rst_async_n;
    logic test_en;
    logic rst_sync_n;

    wh_reset_sync #(
        .STAGES(S)
    ) u_dut (
        .clk        (dut_clk),
        .rst_async_n(rst_async_n),
        .test_en    (test_en),
        .rst_sync_n (rst_sync_n)
    );

    bit clk_en;
    bit checking = 1'b0;  // the checks start at the first fall of rst_async_n
    longint t_clk_rise;
    longint t_async_change;
    longint t_async_fall;
    longint t_test_change;
    int cnt;  // rising edges since the release, saturating at S
    int unsigned n_clk_edges;

    function automatic string tag();
      return $sformatf("set %0d (STAGES %0d) at %0d ps", g, S, now_ps());
    endfunction

    function automatic logic expected();
      if (test_en) return rst_async_n;
      return rst_async_n && (cnt >= S);
    endfunction

    // Clock on a fixed grid of HALF ps; when disabled it stays low.
    initial begin : p_clk
      dut_clk = 1'b0;
      t_clk_rise = -1;
      n_clk_edges = 0;
      forever begin
        #(HALF * 1ps);
        if (clk_en) begin
          t_clk_rise = now_ps();
          n_clk_edges++;
          dut_clk = 1'b1;
        end
        #(HALF * 1ps);
        dut_clk = 1'b0;
      end
    end

    // Release count of the model.
    initial begin : p_count
      forever begin
        @(posedge dut_clk or negedge rst_async_n);
        if (rst_async_n !== 1'b1) cnt = 0;
        else if (cnt < S) cnt++;
      end
    end

    // Value check after every event.
    always @(posedge dut_clk or rst_async_n or test_en) begin
      #1ps;
      if (checking && rst_sync_n !== expected()) begin
        tb_fail($sformatf(
                "%s: rst_sync_n %b, expected %b (rst_async_n %b test_en %b, %0d %s)",
                tag(),
                rst_sync_n,
                expected(),
                rst_async_n,
                test_en,
                cnt,
                "rising edges since release"
                ));
      end
    end

    // Every output change coincides with an event that allows it.
    always @(rst_sync_n) begin
      if (checking) begin
        if (rst_sync_n === 1'b1 && !test_en && now_ps() != t_clk_rise) begin
          tb_fail({tag(), ": rst_sync_n released away from a rising clock edge"});
        end
        if (rst_sync_n === 1'b1 && test_en && now_ps() != t_async_change) begin
          tb_fail({tag(), ": rst_sync_n released in scan mode away from a change of rst_async_n"});
        end
        if (rst_sync_n === 1'b0 && now_ps() != t_async_fall && now_ps() != t_test_change) begin
          tb_fail({tag(), ": rst_sync_n asserted without a fall of rst_async_n"});
        end
      end
    end

    task automatic set_async(logic v);
      t_async_change = now_ps();
      if (!v) t_async_fall = now_ps();
      rst_async_n = v;
    endtask

    task automatic set_test_en(logic v);
      t_test_change = now_ps();
      test_en = v;
    endtask

    // Wait a random time off the clock grid: a whole number of 50 ps steps.
    task automatic wait_random(ref longint unsigned rng, input int unsigned max_steps);
      int unsigned steps;
      steps = rng_range(rng, 1, max_steps);
      repeat (steps) #50ps;
    endtask

    // Release, then count rising edges until rst_sync_n rises.
    task automatic directed_release(output int unsigned edges);
      int unsigned start;
      start = n_clk_edges;
      set_async(1'b1);
      while (rst_sync_n !== 1'b1 && n_clk_edges - start < 4 * S) #50ps;
      edges = n_clk_edges - start;
    endtask

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      int unsigned edges;
      int unsigned n_short = 0;
      int unsigned n_restart = 0;
      int unsigned n_stopped = 0;
      $display("set %0d: seed %h", g, rng);
      cnt = 0;
      clk_en = 1'b1;
      t_async_change = 0;
      t_async_fall = 0;
      t_test_change = 0;
      test_en = 1'b0;
      // A defined fall of rst_async_n before the first clock edge: flops
      // without an initial value see their reset only at an edge of it.
      rst_async_n = 1'b1;
      #13ps;
      set_async(1'b0);
      checking = 1'b1;
      #87ps;
      if (rst_sync_n !== 1'b0) tb_fail({tag(), ": rst_sync_n not low at power-on reset"});
      repeat (5) #(2 * HALF * 1ps);
      #13ps;

      // Directed release with the clock running.
      directed_release(edges);
      if (edges != S) begin
        tb_fail($sformatf("%s: released after %0d rising edges, expected %0d", tag(), edges, S));
      end

      // Assertion with the clock stopped, release after the clock restarts.
      repeat (3) #(2 * HALF * 1ps);
      clk_en = 1'b0;
      repeat (4) #(2 * HALF * 1ps);
      set_async(1'b0);
      #(2 * HALF * 1ps);
      set_async(1'b1);
      repeat (4) #(2 * HALF * 1ps);
      if (rst_sync_n !== 1'b0) tb_fail({tag(), ": released without a clock"});
      clk_en = 1'b1;
      repeat (S + 2) #(2 * HALF * 1ps);
      if (rst_sync_n !== 1'b1) tb_fail({tag(), ": not released after the clock restarted"});

      // Random assertions and releases.
      for (int e = 0; e < RANDOM_EVENTS; e++) begin
        int unsigned kind = rng_range(rng, 0, 9);
        clk_en = (kind != 0);
        if (kind == 0) n_stopped++;
        set_async(1'b0);
        if (kind <= 2) begin
          wait_random(rng, 2 * HALF / 50);  // shorter than a clock cycle
          n_short++;
        end else begin
          wait_random(rng, 40 * HALF / 50);
        end
        set_async(1'b1);
        if (kind == 3) begin
          // Assert again during the release count.
          wait_random(rng, (S - 1) * 2 * HALF / 50);
          if (rst_sync_n === 1'b0) n_restart++;
          set_async(1'b0);
          wait_random(rng, 4 * HALF / 50);
          set_async(1'b1);
        end
        if (kind == 0) begin
          wait_random(rng, 20 * HALF / 50);
          clk_en = 1'b1;
        end
        wait_random(rng, (2 * S + 10) * 2 * HALF / 50);
      end

      // Scan mode: the output follows rst_async_n, with and without the clock.
      set_async(1'b0);
      wait_random(rng, 10);
      set_test_en(1'b1);
      for (int e = 0; e < SCAN_EVENTS; e++) begin
        clk_en = rng_chance(rng, 50);
        wait_random(rng, 10 * HALF / 50);
        set_async(!rst_async_n);
      end
      if (rst_async_n) set_async(1'b0);
      wait_random(rng, 10);
      clk_en = 1'b1;
      set_test_en(1'b0);
      wait_random(rng, 10 * HALF / 50);
      directed_release(edges);
      if (edges != S) begin
        tb_fail($sformatf(
                "%s: released after %0d rising edges after scan mode, expected %0d", tag(), edges, S
                ));
      end
      #(2 * HALF * 1ps);
      $display("set %0d (STAGES %0d): release after %0d edges; %0d short pulses, %0d %s, %0d %s",
               g, S, S, n_short, n_restart, "re-assertions during the release count", n_stopped,
               "assertions with the clock stopped");
      if (n_short == 0 || n_restart == 0 || n_stopped == 0) begin
        tb_fail({tag(), ": a stimulus class did not occur"});
      end
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
