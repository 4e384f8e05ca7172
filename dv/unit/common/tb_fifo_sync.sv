// Unit test of wh_fifo_sync against a queue model, for several WIDTH/DEPTH sets
// (DEPTH 1, 2, 3, 5 and 8). Every cycle the bench checks pop_valid, pop_data,
// push_ready and count against the model: first-word-fall-through (a beat pushed
// in cycle t is at the pop side in t+1), push_ready independent of pop_ready (a
// full FIFO takes no push in the cycle it is popped), flush (clears in one cycle,
// drops a push of the same cycle) and synchronous reset in the middle of traffic.
// Traffic runs in phases of fixed push/pop probabilities drawn from fixed seeds;
// the sender holds valid and data until taken. The test also fails if the
// stimulus never reached full, a flush or a reset with data held, or a pop of a
// full FIFO with a push waiting.
module tb_fifo_sync;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_fifo_sync wh_fifo_sync_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  localparam int NUM_SETS = 5;
  localparam int SET_WIDTH[NUM_SETS] = '{8, 3, 32, 17, 1};
  localparam int SET_DEPTH[NUM_SETS] = '{1, 3, 8, 5, 2};
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int PHASE_CYCLES = 250;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam longint unsigned SEED = 64'h5EED_F1F0_0000_0001;

  // Push and pop probabilities (percent) of the traffic phases.
  localparam int NUM_PHASES = 8;
  localparam int PHASE_PUSH_PCT[NUM_PHASES] = '{100, 90, 20, 50, 100, 0, 70, 100};
  localparam int PHASE_POP_PCT[NUM_PHASES] = '{100, 20, 90, 50, 0, 100, 70, 60};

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
    localparam int W = SET_WIDTH[g];
    localparam int D = SET_DEPTH[g];
    localparam int CW = $clog2(D + 1);

    logic          rst_n;
    logic          flush;
    logic          push_valid;
    logic          push_ready;
    logic [W-1:0]  push_data;
    logic          pop_valid;
    logic          pop_ready;
    logic [W-1:0]  pop_data;
    logic [CW-1:0] count;

    wh_fifo_sync #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (flush),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );

    function automatic string tag();
      return $sformatf("set %0d (WIDTH %0d DEPTH %0d) cycle %0d", g, W, D, cycle_count);
    endfunction

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      logic [W-1:0] model[$];
      bit offer;  // a beat is offered and not yet taken
      bit state_known;  // the FIFO has seen a reset edge
      bit after_reset;  // the last clock edge was a reset edge
      int unsigned reset_left;
      int unsigned push_pct;
      int unsigned pop_pct;
      int unsigned flush_pct;
      int unsigned n_full = 0;
      int unsigned n_flush_data = 0;
      int unsigned n_reset_data = 0;
      int unsigned n_pop_full_push_wait = 0;
      int unsigned n_pushes = 0;
      int unsigned n_pops = 0;
      bit push_hs;
      bit pop_hs;

      $display("set %0d (WIDTH %0d DEPTH %0d): seed %h", g, W, D, rng);
      offer = 1'b0;
      state_known = 1'b0;
      after_reset = 1'b0;
      reset_left = 3;
      push_pct = 50;
      pop_pct = 50;
      flush_pct = 0;
      rst_n = 1'b0;
      flush = 1'b0;
      push_valid = 1'b0;
      push_data = '0;
      pop_ready = 1'b0;

      for (int cyc = 0; cyc < TRAFFIC_CYCLES; cyc++) begin
        @(posedge clk);
        #0.2ns;
        // Phase and reset decisions.
        if (cyc % PHASE_CYCLES == 0) begin
          logic [$clog2(NUM_PHASES)-1:0] ph;
          ph = $clog2(NUM_PHASES)'(rng_range(rng, 0, NUM_PHASES - 1));
          push_pct = PHASE_PUSH_PCT[ph];
          pop_pct = PHASE_POP_PCT[ph];
          flush_pct = rng_chance(rng, 50) ? 3 : 0;
        end
        if (reset_left == 0 && cyc > 10 && rng_range(rng, 0, 999) < 3) begin
          reset_left = rng_range(rng, 1, 3);
        end
        // Drive this cycle's inputs.
        if (reset_left != 0) begin
          rst_n = 1'b0;
          offer = 1'b0;
          push_valid = 1'b0;
          flush = rng_chance(rng, 50);
          pop_ready = rng_chance(rng, 50);
        end else begin
          rst_n = 1'b1;
          if (!offer && rng_chance(rng, push_pct)) begin
            offer = 1'b1;
            push_data = W'(rng_next(rng));
          end
          push_valid = offer;
          pop_ready = rng_chance(rng, pop_pct);
          flush = rng_chance(rng, flush_pct);
        end

        @(negedge clk);
        if (!rst_n) begin
          // After a reset edge the FIFO is empty.
          if (after_reset) begin
            if (pop_valid !== 1'b0) tb_fail({tag(), ": pop_valid high after reset"});
            if (count !== '0) tb_fail({tag(), ": count not zero after reset"});
          end
          if (model.size() != 0) n_reset_data++;
          model.delete();
          state_known = 1'b1;
          after_reset = 1'b1;
          reset_left--;
          continue;
        end
        after_reset = 1'b0;
        if (!state_known) continue;

        // Outputs against the model.
        if (pop_valid !== (model.size() != 0)) begin
          tb_fail($sformatf("%s: pop_valid %b, model holds %0d", tag(), pop_valid, model.size()));
        end
        if (model.size() != 0 && pop_data !== model[0]) begin
          tb_fail($sformatf("%s: pop_data %h, expected %h", tag(), pop_data, model[0]));
        end
        if (push_ready !== (model.size() < D)) begin
          tb_fail($sformatf(
                  "%s: push_ready %b, model holds %0d of %0d", tag(), push_ready, model.size(), D));
        end
        if (count !== CW'(model.size())) begin
          tb_fail($sformatf("%s: count %0d, expected %0d", tag(), count, model.size()));
        end

        // Handshakes of this cycle and the model update.
        push_hs = push_valid && push_ready;
        pop_hs = pop_valid && pop_ready;
        if (model.size() == D) n_full++;
        if (model.size() == D && push_valid && pop_hs) n_pop_full_push_wait++;
        if (push_hs) offer = 1'b0;
        if (pop_hs) n_pops++;
        if (flush) begin
          if (model.size() != 0) n_flush_data++;
          model.delete();
        end else begin
          if (pop_hs) void'(model.pop_front());
          if (push_hs) begin
            model.push_back(push_data);
            n_pushes++;
          end
        end
      end

      $display("set %0d (WIDTH %0d DEPTH %0d): %0d pushes, %0d pops, %0d full cycles,", g, W, D,
               n_pushes, n_pops, n_full, " %0d flushes and %0d resets with data held",
               n_flush_data, n_reset_data);
      if (n_full == 0) tb_fail({tag(), ": stimulus never filled the FIFO"});
      if (n_flush_data == 0) tb_fail({tag(), ": no flush with data held"});
      if (n_reset_data == 0) tb_fail({tag(), ": no reset with data held"});
      if (n_pop_full_push_wait == 0) begin
        tb_fail({tag(), ": no pop of a full FIFO with a push waiting"});
      end
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
