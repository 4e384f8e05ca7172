// Unit test of wh_sync_handshake against a queue of the values the source
// handed over, for several WIDTH/SYNC_STAGES sets and clock pairs (2.5 ns / 4 ns
// both ways, 4 ns / 3.9 ns, 10 ns / 2.5 ns and 2.5 ns / 10.1 ns). The clocks
// start 450 ps apart and their periods are multiples of 100 ps, so their edges
// never coincide. Checks:
// - every dst_valid pulse delivers the oldest value taken by the source and not
//   yet delivered: in order, none corrupted, none duplicated, none from nowhere;
//   every value taken is delivered (final drain);
// - dst_valid lasts one destination cycle; dst_data holds the last value
//   delivered between pulses;
// - src_ready is low in the source cycle after a transfer was taken (a transfer
//   is in flight), high after reset, and returns high within the bench's
//   liveness bound of 20*(SYNC_STAGES+2) slower-clock cycles;
// - both resets asserted together in the middle of traffic at an instant away
//   from any clock edge and released synchronously: no value from before the
//   reset is delivered afterwards.
// The source holds valid and data until taken, in phases of 100%, 30% and 5%
// offer probability.
module tb_sync_handshake;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_sync_handshake wh_sync_handshake_chk #(
      .WIDTH         (WIDTH),
      .SYNC_STAGES   (SYNC_STAGES),
      .SRC_HOLDS_DATA(1)
  ) u_chk (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  localparam int NUM_SETS = 5;
  localparam int SET_WIDTH[NUM_SETS] = '{64, 64, 8, 1, 32};
  localparam int SET_SYNC[NUM_SETS] = '{2, 2, 3, 2, 4};
  localparam int SET_SRC_PERIOD_PS[NUM_SETS] = '{2500, 4000, 4000, 10000, 2500};
  localparam int SET_DST_PERIOD_PS[NUM_SETS] = '{4000, 2500, 3900, 2500, 10100};
  localparam int SRC_START_PS = 300;
  localparam int DST_START_PS = 750;
  localparam int DRIVE_PS = 100;
  localparam int RESET_OFFSET_PS = 613;
  localparam int PHASE_SLOW_CYCLES = 1500;
  localparam int NUM_PHASES = 6;
  localparam int PHASE_PCT[NUM_PHASES] = '{100, 30, 5, 100, 30, 100};
  localparam int WATCHDOG_CYCLES = 800000;
  localparam longint unsigned SEED = 64'h5EED_05AE_0000_0001;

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
    localparam int W = SET_WIDTH[g];
    localparam int SS = SET_SYNC[g];
    localparam int SRC_PERIOD = SET_SRC_PERIOD_PS[g];
    localparam int DST_PERIOD = SET_DST_PERIOD_PS[g];
    localparam int SLOW_PERIOD = (SRC_PERIOD > DST_PERIOD) ? SRC_PERIOD : DST_PERIOD;
    localparam bit SRC_IS_SLOW = SRC_PERIOD >= DST_PERIOD;
    localparam int BUSY_LIMIT_CYCLES = 20 * (SS + 2);
    localparam longint BUSY_LIMIT_PS = longint'(BUSY_LIMIT_CYCLES) * longint'(SLOW_PERIOD);

    logic         src_clk;
    logic         src_rst_n;
    logic         src_valid;
    logic         src_ready;
    logic [W-1:0] src_data;
    logic         dst_clk;
    logic         dst_rst_n;
    logic         dst_valid;
    logic [W-1:0] dst_data;

    wh_sync_handshake #(
        .WIDTH      (W),
        .SYNC_STAGES(SS)
    ) u_dut (
        .src_clk  (src_clk),
        .src_rst_n(src_rst_n),
        .src_valid(src_valid),
        .src_ready(src_ready),
        .src_data (src_data),
        .dst_clk  (dst_clk),
        .dst_rst_n(dst_rst_n),
        .dst_valid(dst_valid),
        .dst_data (dst_data)
    );

    initial begin : p_src_clk
      src_clk = 1'b0;
      #(SRC_START_PS * 1ps);
      forever begin
        src_clk = 1'b1;
        #((SRC_PERIOD / 2) * 1ps);
        src_clk = 1'b0;
        #((SRC_PERIOD - SRC_PERIOD / 2) * 1ps);
      end
    end

    initial begin : p_dst_clk
      dst_clk = 1'b0;
      #(DST_START_PS * 1ps);
      forever begin
        dst_clk = 1'b1;
        #((DST_PERIOD / 2) * 1ps);
        dst_clk = 1'b0;
        #((DST_PERIOD - DST_PERIOD / 2) * 1ps);
      end
    end

    // Values taken by the source and not yet delivered.
    logic [W-1:0] model[$];
    bit in_reset;
    bit draining;
    int unsigned offer_pct;
    int unsigned n_taken;
    int unsigned n_delivered;

    function automatic string tag();
      return $sformatf(
          "set %0d (WIDTH %0d SYNC_STAGES %0d, src %0d ps dst %0d ps) at %0d ps",
          g,
          W,
          SS,
          SRC_PERIOD,
          DST_PERIOD,
          now_ps()
      );
    endfunction

    task automatic slow_cycles(int n);
      if (SRC_IS_SLOW) repeat (n) @(posedge src_clk);
      else repeat (n) @(posedge dst_clk);
    endtask

    task automatic source();
      longint unsigned rng = SEED + 64'(2 * g);
      bit offer = 1'b0;
      bit taken_last = 1'b0;
      longint t_busy = -1;
      $display("set %0d: source seed %h", g, rng);
      src_valid = 1'b0;
      src_data = '0;
      forever begin
        @(posedge src_clk);
        #(DRIVE_PS * 1ps);
        if (in_reset) begin
          offer = 1'b0;
        end else if (!offer && !draining && rng_chance(rng, offer_pct)) begin
          offer = 1'b1;
          src_data = W'(rng_next(rng));
        end
        src_valid = offer;
        @(negedge src_clk);
        if (in_reset) begin
          taken_last = 1'b0;
          t_busy = -1;
          continue;
        end
        if (src_ready !== 1'b0 && src_ready !== 1'b1) tb_fail({tag(), ": src_ready unknown"});
        if (taken_last && src_ready) begin
          tb_fail({tag(), ": src_ready high in the cycle after a transfer was taken"});
        end
        if (src_ready) begin
          t_busy = -1;
        end else begin
          if (t_busy < 0) t_busy = now_ps();
          if (now_ps() - t_busy > BUSY_LIMIT_PS) begin
            tb_fail($sformatf("%s: src_ready low for more than %0d ps", tag(), BUSY_LIMIT_PS));
          end
        end
        taken_last = src_valid && src_ready;
        if (taken_last) begin
          model.push_back(src_data);
          n_taken++;
          offer = 1'b0;
        end
      end
    endtask

    task automatic destination();
      bit have_last = 1'b0;
      bit prev_valid = 1'b0;
      bit reset_edge = 1'b0;
      logic [W-1:0] last;
      forever begin
        @(posedge dst_clk);
        reset_edge = (dst_rst_n === 1'b0);
        @(negedge dst_clk);
        if (in_reset) begin
          if (reset_edge && dst_valid !== 1'b0) tb_fail({tag(), ": dst_valid high after reset"});
          have_last = 1'b0;
          prev_valid = 1'b0;
          continue;
        end
        if (dst_valid === 1'b1) begin
          if (prev_valid) tb_fail({tag(), ": dst_valid high for two consecutive cycles"});
          if (model.size() == 0) begin
            tb_fail($sformatf("%s: delivery of %h with no value taken", tag(), dst_data));
          end
          if (dst_data !== model[0]) begin
            tb_fail(
                $sformatf(
                "%s: delivered %h, expected %h (value %0d)", tag(), dst_data, model[0], n_delivered
                ));
          end
          void'(model.pop_front());
          n_delivered++;
          last = dst_data;
          have_last = 1'b1;
        end else if (dst_valid === 1'b0) begin
          if (have_last && dst_data !== last) begin
            tb_fail($sformatf(
                    "%s: dst_data changed from %h to %h without dst_valid", tag(), last, dst_data));
          end
        end else begin
          tb_fail({tag(), ": dst_valid unknown"});
        end
        prev_valid = (dst_valid === 1'b1);
      end
    endtask

    // Both resets asserted at one instant, released synchronously to each clock.
    // With in_flight set, the instant lies 13 ps to 1.5 ns after the source
    // clock edge that captured a value, so that the request is crossing.
    task automatic do_reset(ref longint unsigned rng, ref int unsigned n_with_data,
                            input bit in_flight);
      int unsigned steps;
      @(posedge src_clk);
      if (in_flight) begin
        for (int c = 0; c < 1000 && model.size() == 0; c++) @(posedge src_clk);
        steps = rng_range(rng, 0, 30);
        #13ps;
        repeat (steps) #50ps;
      end else begin
        #(RESET_OFFSET_PS * 1ps);
      end
      in_reset = 1'b1;
      src_rst_n = 1'b0;
      dst_rst_n = 1'b0;
      if (model.size() != 0) n_with_data++;
      model.delete();
      repeat (4) @(posedge src_clk);
      repeat (4) @(posedge dst_clk);
      fork
        begin
          @(posedge src_clk);
          #(DRIVE_PS * 1ps);
          src_rst_n = 1'b1;
        end
        begin
          @(posedge dst_clk);
          #(DRIVE_PS * 1ps);
          dst_rst_n = 1'b1;
        end
      join
      repeat (4) @(posedge src_clk);
      repeat (4) @(posedge dst_clk);
      @(negedge src_clk);
      if (src_ready !== 1'b1) tb_fail({tag(), ": src_ready not high after reset"});
      in_reset = 1'b0;
    endtask

    task automatic controller();
      longint unsigned rng = SEED + 64'(1000 + g);
      int unsigned n_reset_data = 0;
      int unsigned wait_cycles;
      $display("set %0d: controller seed %h", g, rng);
      in_reset = 1'b1;
      draining = 1'b0;
      offer_pct = 100;
      n_taken = 0;
      n_delivered = 0;
      src_rst_n = 1'b0;
      dst_rst_n = 1'b0;
      do_reset(rng, n_reset_data, 1'b0);
      n_reset_data = 0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        offer_pct = PHASE_PCT[p];
        slow_cycles(PHASE_SLOW_CYCLES);
        if (p == 1 || p == 4) begin
          // Reset in the middle of traffic, with a value in flight.
          do_reset(rng, n_reset_data, 1'b1);
        end
      end
      draining = 1'b1;
      wait_cycles = 0;
      while (model.size() != 0 && wait_cycles < BUSY_LIMIT_CYCLES) begin
        slow_cycles(1);
        wait_cycles++;
      end
      if (model.size() != 0) begin
        tb_fail($sformatf("%s: %0d values taken and never delivered", tag(), model.size()));
      end
      slow_cycles(20);
      $display("set %0d: %0d values taken, %0d delivered, %0d resets with a value in flight", g,
               n_taken, n_delivered, n_reset_data);
      if (n_reset_data < 2) tb_fail({tag(), ": fewer than two resets with a value in flight"});
      if (n_delivered < 100) tb_fail({tag(), ": fewer than 100 values delivered"});
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      fork
        source();
        destination();
      join_none
      controller();
      set_done[g] = 1'b1;
    end
  end

endmodule
