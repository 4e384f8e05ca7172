// Unit test of wh_fifo_async against a queue model, for several parameter sets
// and clock pairs: 2.5 ns / 4 ns both ways, 4 ns / 3.9 ns both ways (a ratio
// near 1), a two-entry FIFO, three-stage synchronizers and a 2.5 ns / 7.7 ns
// pair. The clocks start 450 ps apart and their periods are multiples of 100 ps,
// so their rising edges never coincide. Checks:
// - every beat read was written, in order, none lost (a final drain), none
//   duplicated; no write is accepted when the model holds 2**ADDR_BITS beats;
//   rd_valid is not withdrawn before the beat is taken;
// - a beat is visible at the read side no earlier than SYNC_STAGES read edges
//   after its write edge, and for a write into an empty FIFO with the reader
//   ready no later than SYNC_STAGES+1 read edges;
// - the FIFO fills to exactly 2**ADDR_BITS beats while the reader stalls;
// - with depth 8 and two-stage synchronizers, one beat per cycle of the slower
//   clock over a window of 1024 slower-clock cycles (at least 1023 beats);
// - both resets asserted together at an instant away from any clock edge, in
//   the middle of traffic and released synchronously to each clock: each side
//   comes out empty and no beat from before the reset appears.
module tb_fifo_async;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_fifo_async wh_fifo_async_chk #(
      .WIDTH      (WIDTH),
      .ADDR_BITS  (ADDR_BITS),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_chk (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .wr_gray (wr_gray_q),
      .rd_gray (rd_gray_q)
  );

  localparam int NUM_SETS = 7;
  localparam int SET_WIDTH[NUM_SETS] = '{16, 16, 16, 16, 8, 64, 1};
  localparam int SET_ADDR_BITS[NUM_SETS] = '{3, 3, 3, 3, 1, 4, 2};
  localparam int SET_SYNC[NUM_SETS] = '{2, 2, 2, 2, 2, 3, 3};
  localparam int SET_WR_PERIOD_PS[NUM_SETS] = '{2500, 4000, 4000, 3900, 2500, 4000, 2500};
  localparam int SET_RD_PERIOD_PS[NUM_SETS] = '{4000, 2500, 3900, 4000, 4000, 2500, 7700};
  // Sets for which the specification states the one-beat-per-cycle throughput.
  localparam bit SET_CHECK_THROUGHPUT[NUM_SETS] = '{1, 1, 1, 1, 0, 0, 0};

  localparam int WR_START_PS = 300;
  localparam int RD_START_PS = 750;
  localparam int DRIVE_PS = 100;  // inputs change this long after the own clock edge
  localparam int RESET_OFFSET_PS = 613;  // off the 50 ps grid of all clock edges
  localparam int THROUGHPUT_WINDOW = 1024;
  localparam int LATENCY_PROBES = 100;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam longint unsigned SEED = 64'h5EED_A5F0_0000_0001;

  // Phases of the traffic, set by the controller of each set.
  localparam int PH_RESET = 0;
  localparam int PH_RANDOM = 1;
  localparam int PH_FILL = 2;
  localparam int PH_LATENCY = 3;
  localparam int PH_THROUGHPUT = 4;
  localparam int PH_DRAIN = 5;

  localparam int NUM_MIXES = 7;
  localparam int MIX_WR_PCT[NUM_MIXES] = '{100, 90, 30, 50, 100, 10, 75};
  localparam int MIX_RD_PCT[NUM_MIXES] = '{100, 30, 90, 50, 10, 100, 75};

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
    localparam int AB = SET_ADDR_BITS[g];
    localparam int SS = SET_SYNC[g];
    localparam int DEPTH = 2 ** AB;
    localparam int WR_PERIOD = SET_WR_PERIOD_PS[g];
    localparam int RD_PERIOD = SET_RD_PERIOD_PS[g];
    localparam int SLOW_PERIOD = (WR_PERIOD > RD_PERIOD) ? WR_PERIOD : RD_PERIOD;
    localparam bit WR_IS_SLOW = WR_PERIOD >= RD_PERIOD;

    logic         wr_clk;
    logic         wr_rst_n;
    logic         wr_valid;
    logic         wr_ready;
    logic [W-1:0] wr_data;
    logic         rd_clk;
    logic         rd_rst_n;
    logic         rd_valid;
    logic         rd_ready;
    logic [W-1:0] rd_data;

    wh_fifo_async #(
        .WIDTH      (W),
        .ADDR_BITS  (AB),
        .SYNC_STAGES(SS)
    ) u_dut (
        .wr_clk  (wr_clk),
        .wr_rst_n(wr_rst_n),
        .wr_valid(wr_valid),
        .wr_ready(wr_ready),
        .wr_data (wr_data),
        .rd_clk  (rd_clk),
        .rd_rst_n(rd_rst_n),
        .rd_valid(rd_valid),
        .rd_ready(rd_ready),
        .rd_data (rd_data)
    );

    initial begin : p_wr_clk
      wr_clk = 1'b0;
      #(WR_START_PS * 1ps);
      forever begin
        wr_clk = 1'b1;
        #((WR_PERIOD / 2) * 1ps);
        wr_clk = 1'b0;
        #((WR_PERIOD - WR_PERIOD / 2) * 1ps);
      end
    end

    initial begin : p_rd_clk
      rd_clk = 1'b0;
      #(RD_START_PS * 1ps);
      forever begin
        rd_clk = 1'b1;
        #((RD_PERIOD / 2) * 1ps);
        rd_clk = 1'b0;
        #((RD_PERIOD - RD_PERIOD / 2) * 1ps);
      end
    end

    // Model: beats written and not yet read, with their write-edge time and
    // whether they are latency probes (written into an empty FIFO).
    logic [W-1:0] model_data[$];
    longint model_t_wr[$];
    bit model_probe[$];

    int phase;
    bit in_reset;
    int unsigned wr_pct;
    int unsigned rd_pct;
    bit fill_stall;
    longint thr_t0;
    longint thr_t1;
    int unsigned thr_beats;
    int unsigned n_writes;
    int unsigned n_reads;
    int unsigned n_probes;
    int unsigned lat_min;
    int unsigned lat_max;

    function automatic string tag();
      return $sformatf(
          "set %0d (WIDTH %0d ADDR_BITS %0d SYNC_STAGES %0d, wr %0d ps rd %0d ps) at %0d ps",
          g,
          W,
          AB,
          SS,
          WR_PERIOD,
          RD_PERIOD,
          now_ps()
      );
    endfunction

    task automatic slow_cycles(int n);
      if (WR_IS_SLOW) repeat (n) @(posedge wr_clk);
      else repeat (n) @(posedge rd_clk);
    endtask

    // Write side: offers beats, holds valid and data until taken.
    task automatic writer();
      longint unsigned rng = SEED + 64'(2 * g);
      bit offer = 1'b0;
      int unsigned gap = 0;
      longint t_edge;
      $display("set %0d: writer seed %h", g, rng);
      wr_valid = 1'b0;
      wr_data = '0;
      forever begin
        @(posedge wr_clk);
        t_edge = now_ps();
        #(DRIVE_PS * 1ps);
        if (in_reset || phase == PH_RESET) begin
          offer = 1'b0;
        end else if (!offer && phase != PH_DRAIN) begin
          case (phase)
            PH_RANDOM: offer = rng_chance(rng, wr_pct);
            PH_LATENCY: begin
              if (model_data.size() == 0) begin
                if (gap == 0) begin
                  offer = 1'b1;
                  gap = rng_range(rng, 0, 5);
                end else begin
                  gap--;
                end
              end
            end
            default: offer = 1'b1;
          endcase
          if (offer) wr_data = W'(rng_next(rng));
        end
        wr_valid = offer;
        @(negedge wr_clk);
        if (!in_reset && wr_valid === 1'b1 && wr_ready === 1'b1) begin
          if (model_data.size() >= DEPTH) begin
            tb_fail($sformatf(
                    "%s: write accepted with %0d beats held (depth %0d)",
                    tag(),
                    model_data.size(),
                    DEPTH
                    ));
          end
          model_probe.push_back(phase == PH_LATENCY && model_data.size() == 0);
          model_data.push_back(wr_data);
          model_t_wr.push_back(t_edge + longint'(WR_PERIOD));
          if (phase == PH_LATENCY) n_probes++;
          n_writes++;
          offer = 1'b0;
        end
      end
    endtask

    // Read side: takes beats and checks them against the model.
    task automatic reader();
      longint unsigned rng = SEED + 64'(2 * g + 1);
      longint rd_edges[$];
      bit head_seen = 1'b0;
      bit prev_wait = 1'b0;
      bit hs_pending = 1'b0;
      bit reset_edge = 1'b0;
      longint t_edge;
      int unsigned n;
      $display("set %0d: reader seed %h", g, rng);
      rd_ready = 1'b0;
      forever begin
        @(posedge rd_clk);
        t_edge = now_ps();
        rd_edges.push_back(t_edge);
        if (rd_edges.size() > 64) void'(rd_edges.pop_front());
        if (hs_pending && t_edge > thr_t0 && t_edge <= thr_t1) thr_beats++;
        reset_edge = (rd_rst_n === 1'b0);
        #(DRIVE_PS * 1ps);
        if (in_reset) rd_ready = rng_chance(rng, 50);
        else if (phase == PH_RANDOM) rd_ready = rng_chance(rng, rd_pct);
        else if (phase == PH_FILL) rd_ready = !fill_stall;
        else rd_ready = 1'b1;
        @(negedge rd_clk);
        hs_pending = 1'b0;
        if (in_reset) begin
          if (reset_edge && rd_valid !== 1'b0) tb_fail({tag(), ": rd_valid high after reset"});
          head_seen = 1'b0;
          prev_wait = 1'b0;
          continue;
        end
        if (rd_valid === 1'b1) begin
          if (model_data.size() == 0) begin
            tb_fail($sformatf("%s: rd_valid with no beat written (data %h)", tag(), rd_data));
          end
          if (rd_data !== model_data[0]) begin
            tb_fail($sformatf(
                    "%s: rd_data %h, expected %h (beat %0d)", tag(), rd_data, model_data[0], n_reads
                    ));
          end
          if (!head_seen) begin
            head_seen = 1'b1;
            n = 0;
            foreach (rd_edges[i]) if (rd_edges[i] > model_t_wr[0]) n++;
            if (n < SS) begin
              tb_fail($sformatf(
                      "%s: beat visible %0d read edges after its write, below %0d", tag(), n, SS));
            end
            if (model_probe[0]) begin
              if (n > SS + 1) begin
                tb_fail($sformatf(
                        "%s: write into an empty FIFO visible after %0d read edges, %s",
                        tag(),
                        n,
                        $sformatf(
                            "above SYNC_STAGES+1 = %0d", SS + 1
                        )
                        ));
              end
              if (n < lat_min) lat_min = n;
              if (n > lat_max) lat_max = n;
            end
          end
          if (rd_ready) begin
            void'(model_data.pop_front());
            void'(model_t_wr.pop_front());
            void'(model_probe.pop_front());
            head_seen = 1'b0;
            hs_pending = 1'b1;
            n_reads++;
          end
        end else if (rd_valid === 1'b0) begin
          if (prev_wait) tb_fail({tag(), ": rd_valid withdrawn before the beat was taken"});
        end else begin
          tb_fail({tag(), ": rd_valid unknown"});
        end
        prev_wait = rd_valid && !rd_ready;
      end
    endtask

    // Both resets asserted at one instant, released synchronously to each clock.
    task automatic do_reset(ref int unsigned n_with_data);
      @(posedge wr_clk);
      #(RESET_OFFSET_PS * 1ps);
      in_reset = 1'b1;
      wr_rst_n = 1'b0;
      rd_rst_n = 1'b0;
      if (model_data.size() != 0) n_with_data++;
      model_data.delete();
      model_t_wr.delete();
      model_probe.delete();
      repeat (4) @(posedge wr_clk);
      repeat (4) @(posedge rd_clk);
      fork
        begin
          @(posedge wr_clk);
          #(DRIVE_PS * 1ps);
          wr_rst_n = 1'b1;
        end
        begin
          @(posedge rd_clk);
          #(DRIVE_PS * 1ps);
          rd_rst_n = 1'b1;
        end
      join
      repeat (4) @(posedge wr_clk);
      repeat (4) @(posedge rd_clk);
      in_reset = 1'b0;
    endtask

    task automatic random_traffic(ref longint unsigned rng, input int cycles);
      phase = PH_RANDOM;
      for (int c = 0; c < cycles; c += 200) begin
        logic [$clog2(NUM_MIXES)-1:0] mix;
        mix = $clog2(NUM_MIXES)'(rng_range(rng, 0, NUM_MIXES - 1));
        wr_pct = MIX_WR_PCT[mix];
        rd_pct = MIX_RD_PCT[mix];
        slow_cycles(200);
      end
    endtask

    task automatic controller();
      longint unsigned rng = SEED + 64'(1000 + g);
      int unsigned n_reset_data = 0;
      int unsigned wait_cycles;
      phase = PH_RESET;
      in_reset = 1'b1;
      wr_rst_n = 1'b0;
      rd_rst_n = 1'b0;
      fill_stall = 1'b0;
      wr_pct = 50;
      rd_pct = 50;
      thr_t0 = 0;
      thr_t1 = 0;
      thr_beats = 0;
      n_writes = 0;
      n_reads = 0;
      n_probes = 0;
      lat_min = 1000;
      lat_max = 0;
      $display("set %0d: controller seed %h", g, rng);
      do_reset(n_reset_data);
      n_reset_data = 0;

      random_traffic(rng, 3000);

      // Reset in the middle of traffic, with beats held.
      wait_cycles = 0;
      while (model_data.size() < 2 && wait_cycles < 1000) begin
        slow_cycles(1);
        wait_cycles++;
      end
      do_reset(n_reset_data);
      random_traffic(rng, 1000);

      // Reader stalls until the FIFO must be full.
      phase = PH_FILL;
      fill_stall = 1'b1;
      slow_cycles(4 * DEPTH + 4 * SS + 20);
      if (model_data.size() != DEPTH) begin
        tb_fail($sformatf(
                "%s: FIFO holds %0d beats while the reader stalls, depth %0d",
                tag(),
                model_data.size(),
                DEPTH
                ));
      end
      @(negedge wr_clk);
      if (wr_ready !== 1'b0) tb_fail({tag(), ": wr_ready high while full"});
      fill_stall = 1'b0;
      slow_cycles(200);

      // Single writes into an empty FIFO with the reader ready.
      phase = PH_LATENCY;
      n_probes = 0;
      wait_cycles = 0;
      while (n_probes < LATENCY_PROBES && wait_cycles < 100000) begin
        slow_cycles(1);
        wait_cycles++;
      end
      if (n_probes < LATENCY_PROBES) tb_fail({tag(), ": latency probes not written"});

      // Writer always valid, reader always ready.
      phase = PH_THROUGHPUT;
      slow_cycles(64);
      thr_beats = 0;
      thr_t0 = now_ps();
      thr_t1 = thr_t0 + longint'(THROUGHPUT_WINDOW) * longint'(SLOW_PERIOD);
      slow_cycles(THROUGHPUT_WINDOW + 8);
      $display("set %0d (depth %0d, SYNC_STAGES %0d, wr %0d ps rd %0d ps): %0d beats in %0d %s", g,
               DEPTH, SS, WR_PERIOD, RD_PERIOD, thr_beats, THROUGHPUT_WINDOW,
               "slower-clock cycles");
      if (SET_CHECK_THROUGHPUT[g] && thr_beats < THROUGHPUT_WINDOW - 1) begin
        tb_fail($sformatf(
                "%s: %0d beats in %0d slower-clock cycles, at least %0d required",
                tag(),
                thr_beats,
                THROUGHPUT_WINDOW,
                THROUGHPUT_WINDOW - 1
                ));
      end

      // Reset while streaming.
      do_reset(n_reset_data);
      random_traffic(rng, 1000);

      // Drain: every written beat must arrive.
      phase = PH_DRAIN;
      wait_cycles = 0;
      while (model_data.size() != 0 && wait_cycles < 200) begin
        slow_cycles(1);
        wait_cycles++;
      end
      if (model_data.size() != 0) begin
        tb_fail($sformatf("%s: %0d beats written and never read", tag(), model_data.size()));
      end
      slow_cycles(20);

      $display("set %0d: %0d beats written, %0d read, latency %0d..%0d read edges, %s %0d", g,
               n_writes, n_reads, lat_min, lat_max, "resets with data held", n_reset_data);
      if (n_reset_data < 2) tb_fail({tag(), ": fewer than two resets with data held"});
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      fork
        writer();
        reader();
      join_none
      controller();
      set_done[g] = 1'b1;
    end
  end

endmodule
