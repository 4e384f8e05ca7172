// Unit test of wh_sync_2ff against a shift-register model, for several
// WIDTH/STAGES/RESET_VALUE sets. The input d changes at random instants that
// never coincide with a rising clock edge (an offset of 13 ps on a 50 ps grid,
// the clock edges lie on the grid). Checks:
// - q equals the value d had STAGES rising edges earlier, every cycle;
// - q changes only at rising clock edges;
// - synchronous reset, also in the middle of traffic, loads RESET_VALUE;
// - a single change of a stable d reaches q after exactly STAGES rising edges
//   (directed part, counted from the change).
module tb_sync_2ff;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_sync_2ff wh_sync_2ff_chk #(
      .WIDTH      (WIDTH),
      .STAGES     (STAGES),
      .RESET_VALUE(RESET_VALUE)
  ) u_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  localparam int NUM_SETS = 4;
  localparam int SET_WIDTH[NUM_SETS] = '{1, 8, 4, 16};
  localparam int SET_STAGES[NUM_SETS] = '{2, 3, 2, 4};
  localparam logic [15:0] SET_RESET_VALUE[NUM_SETS] = '{16'h0000, 16'h00A5, 16'h000F, 16'h8001};
  localparam int PERIOD_PS = 2500;
  localparam int RANDOM_CYCLES = 20000;
  localparam int DIRECTED_CHANGES = 20;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam longint unsigned SEED = 64'h5EED_5F20_0000_0001;

  logic clk;
  logic [NUM_SETS-1:0] set_done;
  int unsigned cycle_count;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  function automatic longint now_ps();
    return longint'($realtime / 1ps);
  endfunction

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
    localparam int W = SET_WIDTH[g];
    localparam int S = SET_STAGES[g];
    localparam logic [W-1:0] RV = W'(SET_RESET_VALUE[g]);

    logic         rst_n;
    logic [W-1:0] d;
    logic [W-1:0] q;

    wh_sync_2ff #(
        .WIDTH      (W),
        .STAGES     (S),
        .RESET_VALUE(RV)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .d    (d),
        .q    (q)
    );

    // Model stages, stage S-1 is the output.
    logic [W-1:0] model[S];
    bit model_known;
    bit random_d;  // d driven by the random process
    bit stop;

    function automatic string tag();
      return $sformatf("set %0d (WIDTH %0d STAGES %0d) cycle %0d", g, W, S, cycle_count);
    endfunction

    // Model update at every rising edge; d and rst_n never change at an edge.
    initial begin : p_model
      model_known = 1'b0;
      forever begin
        @(posedge clk);
        if (rst_n === 1'b0) begin
          for (int i = 0; i < S; i++) model[i] = RV;
          model_known = 1'b1;
        end else begin
          for (int i = S - 1; i > 0; i--) model[i] = model[i-1];
          model[0] = d;
        end
        @(negedge clk);
        if (model_known && q !== model[S-1]) begin
          tb_fail($sformatf("%s: q %h, expected %h", tag(), q, model[S-1]));
        end
      end
    end

    // q is the output of a flop: it changes only at a rising clock edge.
    always @(q) begin
      if (now_ps() != 0 && (now_ps() % longint'(PERIOD_PS)) != longint'(PERIOD_PS) / 2) begin
        tb_fail($sformatf("%s: q changed at %0d ps, not at a rising clock edge", tag(), now_ps()));
      end
    end

    // d changes at random instants off the clock edges.
    initial begin : p_d
      automatic longint unsigned rng = SEED + 64'(2 * g + 1);
      automatic int unsigned steps;
      $display("set %0d: input seed %h", g, rng);
      d = '0;
      #13ps;
      forever begin
        steps = rng_range(rng, 1, 120);
        repeat (steps) #50ps;
        if (stop) break;
        if (random_d) d = W'(rng_next(rng));
      end
    end

    task automatic run_set();
      longint unsigned rng = SEED + 64'(2 * g);
      int unsigned reset_left = 0;
      int unsigned n_resets = 0;
      int unsigned edges;
      logic [W-1:0] old_q;
      $display("set %0d: control seed %h", g, rng);
      random_d = 1'b1;
      stop = 1'b0;
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      for (int cyc = 0; cyc < RANDOM_CYCLES; cyc++) begin
        @(posedge clk);
        #200ps;
        if (reset_left == 0 && rng_range(rng, 0, 999) < 3) reset_left = rng_range(rng, 1, 4);
        if (reset_left != 0) begin
          rst_n = 1'b0;
          reset_left--;
          if (reset_left == 0) n_resets++;
        end else begin
          rst_n = 1'b1;
        end
      end
      if (n_resets == 0) tb_fail({tag(), ": no reset in the middle of traffic"});

      // Directed: one change of a stable input, latency counted in rising edges.
      random_d = 1'b0;
      @(posedge clk);
      #200ps;
      rst_n = 1'b1;
      for (int k = 0; k < DIRECTED_CHANGES; k++) begin
        repeat (S + 2) @(posedge clk);
        #537ps;
        old_q = q;
        d = ~q;
        edges = 0;
        while (q === old_q && edges < 2 * S + 4) begin
          @(posedge clk);
          edges++;
          #1ps;
        end
        if (edges != S) begin
          tb_fail(
              $sformatf(
              "%s: a change of d reached q after %0d rising edges, expected %0d", tag(), edges, S));
        end
      end
      stop = 1'b1;
      $display("set %0d (WIDTH %0d STAGES %0d): %0d resets in traffic, latency %0d edges", g, W, S,
               n_resets, S);
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
