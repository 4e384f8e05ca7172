// Unit test of wh_sync_handshake with a free-running source, the way the mtime
// value crosses: src_valid stays high and src_data is a 64-bit counter that
// advances every source cycle (by 1, or by a random step of up to 2**40 in some
// phases so that long carries and the wrap at 2**64 occur). Sets: source 2.5 ns
// / destination 4 ns, 4 ns / 2.5 ns and 4 ns / 3.9 ns, SYNC_STAGES 2 and 3; the
// clocks start 450 ps apart and their periods are multiples of 100 ps, so their
// edges never coincide. Checks:
// - every dst_valid pulse delivers the value src_data had at the source edge of
//   the oldest undelivered capture (src_valid && src_ready), in order, none
//   corrupted, none lost, none duplicated; dst_valid lasts one cycle and
//   dst_data holds between pulses;
// - each delivered value is newer than the one before it (modulo 2**64);
// - deliveries keep coming: no gap longer than the bench's bound of
//   20*(SYNC_STAGES+2) slower-clock cycles;
// - both resets asserted together in the middle of traffic, released
//   synchronously: nothing from before the reset is delivered afterwards.
// The checker is bound with SRC_HOLDS_DATA = 0, the source kind of this test.
module tb_sync_handshake_counter;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance, for a free-running source.
  bind wh_sync_handshake wh_sync_handshake_chk #(
      .WIDTH         (WIDTH),
      .SYNC_STAGES   (SYNC_STAGES),
      .SRC_HOLDS_DATA(0)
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

  localparam int NUM_SETS = 3;
  localparam int SET_SYNC[NUM_SETS] = '{2, 2, 3};
  localparam int SET_SRC_PERIOD_PS[NUM_SETS] = '{2500, 4000, 4000};
  localparam int SET_DST_PERIOD_PS[NUM_SETS] = '{4000, 2500, 3900};
  localparam int W = 64;
  localparam int SRC_START_PS = 300;
  localparam int DST_START_PS = 750;
  localparam int DRIVE_PS = 100;
  localparam int PHASE_SLOW_CYCLES = 2000;
  localparam int NUM_PHASES = 4;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam longint unsigned SEED = 64'h5EED_05AE_0000_1001;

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
    localparam int SS = SET_SYNC[g];
    localparam int SRC_PERIOD = SET_SRC_PERIOD_PS[g];
    localparam int DST_PERIOD = SET_DST_PERIOD_PS[g];
    localparam int SLOW_PERIOD = (SRC_PERIOD > DST_PERIOD) ? SRC_PERIOD : DST_PERIOD;
    localparam bit SRC_IS_SLOW = SRC_PERIOD >= DST_PERIOD;
    localparam int GAP_LIMIT_CYCLES = 20 * (SS + 2);
    localparam longint GAP_LIMIT_PS = longint'(GAP_LIMIT_CYCLES) * longint'(SLOW_PERIOD);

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

    // Values captured by the source and not yet delivered.
    logic [W-1:0] model[$];
    bit in_reset;
    bit big_steps;
    bit src_stop;
    int unsigned n_captured;
    int unsigned n_delivered;

    function automatic string tag();
      return $sformatf(
          "set %0d (SYNC_STAGES %0d, src %0d ps dst %0d ps) at %0d ps",
          g,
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

    // Free-running source: valid always high, the counter advances every cycle.
    task automatic source();
      longint unsigned rng = SEED + 64'(2 * g);
      logic [W-1:0] counter = 64'hFFFF_FFFF_FFF0_0000;
      $display("set %0d: source seed %h", g, rng);
      src_valid = 1'b1;
      src_data = counter;
      forever begin
        @(negedge src_clk);
        // The value present now is the one the next rising edge captures.
        if (!in_reset && src_valid && src_ready === 1'b1) begin
          model.push_back(src_data);
          n_captured++;
        end
        @(posedge src_clk);
        #(DRIVE_PS * 1ps);
        if (big_steps) counter = counter + (rng_next(rng) >> 24);
        else counter = counter + 1;
        src_data = counter;
        src_valid = !src_stop;
      end
    endtask

    task automatic destination();
      bit have_last = 1'b0;
      bit prev_valid = 1'b0;
      bit reset_edge = 1'b0;
      logic [W-1:0] last;
      longint t_last = -1;
      forever begin
        @(posedge dst_clk);
        reset_edge = (dst_rst_n === 1'b0);
        @(negedge dst_clk);
        if (in_reset) begin
          if (reset_edge && dst_valid !== 1'b0) tb_fail({tag(), ": dst_valid high after reset"});
          have_last = 1'b0;
          prev_valid = 1'b0;
          t_last = -1;
          continue;
        end
        if (t_last < 0) t_last = now_ps();
        if (dst_valid === 1'b1) begin
          if (prev_valid) tb_fail({tag(), ": dst_valid high for two consecutive cycles"});
          if (model.size() == 0) begin
            tb_fail($sformatf("%s: delivery of %h with no value captured", tag(), dst_data));
          end
          if (dst_data !== model[0]) begin
            tb_fail($sformatf("%s: delivered %h, expected %h", tag(), dst_data, model[0]));
          end
          if (have_last && (dst_data - last == 0 || dst_data - last > 64'h0000_8000_0000_0000))
          begin
            tb_fail($sformatf("%s: delivered %h not newer than %h", tag(), dst_data, last));
          end
          void'(model.pop_front());
          n_delivered++;
          last = dst_data;
          have_last = 1'b1;
          t_last = now_ps();
        end else if (dst_valid === 1'b0) begin
          if (have_last && dst_data !== last) begin
            tb_fail($sformatf(
                    "%s: dst_data changed from %h to %h without dst_valid", tag(), last, dst_data));
          end
          if (!src_stop && now_ps() - t_last > GAP_LIMIT_PS) begin
            tb_fail($sformatf("%s: no delivery for more than %0d ps", tag(), GAP_LIMIT_PS));
          end
        end else begin
          tb_fail({tag(), ": dst_valid unknown"});
        end
        prev_valid = (dst_valid === 1'b1);
      end
    endtask

    // Both resets asserted at one instant 13 ps to 1.5 ns after the source edge
    // that captured a value (the value is in flight), released synchronously to
    // each clock.
    task automatic do_reset(ref longint unsigned rng, ref int unsigned n_with_data);
      int unsigned steps;
      @(posedge src_clk);
      for (int c = 0; c < 1000 && model.size() == 0; c++) @(posedge src_clk);
      steps = rng_range(rng, 0, 30);
      #13ps;
      repeat (steps) #50ps;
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
      @(posedge src_clk);
      #(DRIVE_PS * 1ps);
      in_reset = 1'b0;
    endtask

    task automatic controller();
      longint unsigned rng = SEED + 64'(1000 + g);
      int unsigned n_reset_data = 0;
      $display("set %0d: controller seed %h", g, rng);
      in_reset = 1'b1;
      big_steps = 1'b0;
      src_stop = 1'b0;
      n_captured = 0;
      n_delivered = 0;
      src_rst_n = 1'b0;
      dst_rst_n = 1'b0;
      do_reset(rng, n_reset_data);
      n_reset_data = 0;
      for (int p = 0; p < NUM_PHASES; p++) begin
        big_steps = (p % 2 == 1);
        slow_cycles(PHASE_SLOW_CYCLES);
        do_reset(rng, n_reset_data);
      end
      // Stop the source; every value captured must arrive.
      slow_cycles(PHASE_SLOW_CYCLES);
      src_stop = 1'b1;
      slow_cycles(GAP_LIMIT_CYCLES);
      $display("set %0d: %0d values captured, %0d delivered, %0d resets with a value in flight", g,
               n_captured, n_delivered, n_reset_data);
      if (model.size() != 0) begin
        tb_fail($sformatf("%s: %0d captured values not delivered", tag(), model.size()));
      end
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
