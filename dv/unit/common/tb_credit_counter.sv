// Unit test of wh_credit_counter against a counter model, for several
// MAX_CREDITS/MAX_TAKE/MAX_GIVE sets. Each cycle the bench takes up to
// min(MAX_TAKE, credits) and returns up to min(MAX_GIVE, outstanding), both in
// the same cycle at times, from phases that drain, refill, balance or idle.
// Checks every cycle: credits equals the model (MAX_CREDITS after reset, then
// credits - take + give of the previous cycle) and full is high exactly when all
// credits are home. Synchronous reset in the middle of traffic. The test fails
// if the stimulus never ran out of credits, never had all credits home after
// traffic, or never took and returned the maximum in one cycle.
module tb_credit_counter;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_credit_counter wh_credit_counter_chk #(
      .MAX_CREDITS(MAX_CREDITS),
      .MAX_TAKE   (MAX_TAKE),
      .MAX_GIVE   (MAX_GIVE)
  ) u_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .take   (take),
      .give   (give),
      .credits(credits),
      .full   (full)
  );

  localparam int NUM_SETS = 5;
  localparam int SET_MAX_CREDITS[NUM_SETS] = '{1, 5, 16, 24, 7};
  localparam int SET_MAX_TAKE[NUM_SETS] = '{1, 2, 4, 4, 1};
  localparam int SET_MAX_GIVE[NUM_SETS] = '{1, 3, 4, 1, 7};
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int PHASE_CYCLES = 200;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam longint unsigned SEED = 64'h5EED_C4ED_0000_0001;

  // Take and give probabilities (percent) of the traffic phases.
  localparam int NUM_PHASES = 5;
  localparam int PHASE_TAKE_PCT[NUM_PHASES] = '{90, 20, 60, 100, 5};
  localparam int PHASE_GIVE_PCT[NUM_PHASES] = '{20, 90, 60, 100, 5};

  logic clk;
  logic [NUM_SETS-1:0] set_done;
  int unsigned cycle_count;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  initial begin : p_verdict
    wait (set_done === '1);
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

  for (genvar g = 0; g < NUM_SETS; g++) begin : g_set
    localparam int MC = SET_MAX_CREDITS[g];
    localparam int MT = SET_MAX_TAKE[g];
    localparam int MG = SET_MAX_GIVE[g];
    localparam int CW = $clog2(MC + 1);
    localparam int TW = $clog2(MT + 1);
    localparam int GW = $clog2(MG + 1);

    logic          rst_n;
    logic [TW-1:0] take;
    logic [GW-1:0] give;
    logic [CW-1:0] credits;
    logic          full;

    wh_credit_counter #(
        .MAX_CREDITS(MC),
        .MAX_TAKE   (MT),
        .MAX_GIVE   (MG)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .take   (take),
        .give   (give),
        .credits(credits),
        .full   (full)
    );

    function automatic string tag();
      return $sformatf(
          "set %0d (MAX_CREDITS %0d MAX_TAKE %0d MAX_GIVE %0d) cycle %0d",
          g,
          MC,
          MT,
          MG,
          cycle_count
      );
    endfunction

    function automatic int unsigned min2(int unsigned a, int unsigned b);
      return (a < b) ? a : b;
    endfunction

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      int unsigned model = MC;
      bit model_known = 1'b0;
      bit after_reset = 1'b0;
      int unsigned reset_left = 2;
      int unsigned take_pct = 50;
      int unsigned give_pct = 50;
      int unsigned t;
      int unsigned gv;
      int unsigned n_empty = 0;
      int unsigned n_full_after_traffic = 0;
      int unsigned n_max_both = 0;
      int unsigned n_both = 0;
      int unsigned n_resets = 0;
      bit traffic = 1'b0;
      $display("set %0d: seed %h", g, rng);
      rst_n = 1'b0;
      take = '0;
      give = '0;
      for (int cyc = 0; cyc < TRAFFIC_CYCLES; cyc++) begin
        @(posedge clk);
        #200ps;
        if (cyc % PHASE_CYCLES == 0) begin
          logic [$clog2(NUM_PHASES)-1:0] ph;
          ph = $clog2(NUM_PHASES)'(rng_range(rng, 0, NUM_PHASES - 1));
          take_pct = PHASE_TAKE_PCT[ph];
          give_pct = PHASE_GIVE_PCT[ph];
        end
        if (reset_left == 0 && cyc > 10 && rng_range(rng, 0, 999) < 2) begin
          reset_left = rng_range(rng, 1, 3);
          n_resets++;
        end
        if (reset_left != 0) begin
          rst_n = 1'b0;
          take = TW'(rng_range(rng, 0, MT));
          give = GW'(rng_range(rng, 0, MG));
          @(negedge clk);
          if (after_reset && (credits !== CW'(MC) || full !== 1'b1)) begin
            tb_fail($sformatf("%s: credits %0d full %b after reset", tag(), credits, full));
          end
          model = MC;
          model_known = 1'b1;
          after_reset = 1'b1;
          traffic = 1'b0;
          reset_left--;
          continue;
        end
        after_reset = 1'b0;
        rst_n = 1'b1;
        t = rng_chance(rng, take_pct) ? rng_range(rng, 1, MT) : 0;
        gv = rng_chance(rng, give_pct) ? rng_range(rng, 1, MG) : 0;
        t = min2(t, model);
        gv = min2(gv, MC - model);
        take = TW'(t);
        give = GW'(gv);

        @(negedge clk);
        if (!model_known) continue;
        if (credits !== CW'(model)) begin
          tb_fail($sformatf("%s: credits %0d, expected %0d", tag(), credits, model));
        end
        if (full !== (model == MC)) begin
          tb_fail($sformatf("%s: full %b with %0d of %0d credits", tag(), full, model, MC));
        end
        if (model == 0) n_empty++;
        if (model == MC && traffic) n_full_after_traffic++;
        if (t == MT && gv == MG) n_max_both++;
        if (t != 0 && gv != 0) n_both++;
        if (t != 0) traffic = 1'b1;
        model = model - t + gv;
      end
      $display("set %0d: %0d cycles out of credits, %0d with all home after traffic, %0d %s, %s",
               g, n_empty, n_full_after_traffic, n_both, "taking and returning in one cycle",
               $sformatf("%0d of them the maximum, %0d resets", n_max_both, n_resets));
      if (n_empty == 0 || n_full_after_traffic == 0 || n_resets == 0) begin
        tb_fail({tag(), ": a stimulus class did not occur"});
      end
      // Taking and returning in one cycle needs two credits; both at the maximum
      // needs MAX_TAKE + MAX_GIVE credits.
      if ((MC >= 2 && n_both == 0) || (MT + MG <= MC && n_max_both == 0)) begin
        tb_fail({tag(), ": no cycle taking and returning credits together"});
      end
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
