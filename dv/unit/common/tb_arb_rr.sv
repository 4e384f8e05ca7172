// Unit test of wh_arb_rr for N = 1, 2, 3, 5, 8 and 16. Checks every cycle:
// grant_onehot has at most one bit set, grants only a requester, and is
// non-zero whenever a request is present; a requester that keeps requesting
// sees at most N-1 served grants (advance with a grant) to others before its
// own. From the first served grant after reset on, the grant is also compared
// with a rotating-priority model: the requester after the one served gets top
// priority from the next cycle, priority then runs in increasing index order
// with wrap-around, and the state moves only on advance. The priority after
// reset is not given by the specification, so it is not compared.
// Stimulus phases: persistent requesters (a request stays until served, as a
// real user does), independent random requests each cycle, and all requesting;
// advance probabilities 100%, 50% and 10% (the served side's back-pressure);
// synchronous reset in the middle of traffic.
module tb_arb_rr;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_arb_rr wh_arb_rr_chk #(
      .N(N)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .grant_onehot(grant_onehot),
      .advance     (advance)
  );

  localparam int NUM_SETS = 6;
  localparam int SET_N[NUM_SETS] = '{1, 2, 3, 5, 8, 16};
  localparam int TRAFFIC_CYCLES = 30000;
  localparam int PHASE_CYCLES = 300;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam longint unsigned SEED = 64'h5EED_A4B0_0000_0001;

  localparam int MODE_PERSISTENT = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_ALL = 2;
  localparam int NUM_ADV = 3;
  localparam int ADV_PCT[NUM_ADV] = '{100, 50, 10};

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
    localparam int N = SET_N[g];

    logic         rst_n;
    logic [N-1:0] req;
    logic [N-1:0] grant_onehot;
    logic         advance;

    wh_arb_rr #(
        .N(N)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .req         (req),
        .grant_onehot(grant_onehot),
        .advance     (advance)
    );

    function automatic string tag();
      return $sformatf("set %0d (N %0d) cycle %0d", g, N, cycle_count);
    endfunction

    // The model's grant: the first requester at or after the top priority.
    function automatic logic [N-1:0] model_grant(logic [N-1:0] r, int top);
      for (int k = 0; k < N; k++) begin
        int i = (top + k) % N;
        if (r[i]) return N'(1) << i;
      end
      return '0;
    endfunction

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      int mode = MODE_PERSISTENT;
      int unsigned adv_pct = 100;
      int unsigned arrive_pct = 30;
      int unsigned req_pct = 50;
      int unsigned reset_left = 0;
      bit top_known = 1'b0;
      int top = 0;
      int unsigned waits[N];
      int unsigned n_grants[N];
      int unsigned max_wait = 0;
      int unsigned n_compared = 0;
      int unsigned n_resets = 0;
      logic [N-1:0] pending = '0;
      int gi;
      $display("set %0d (N %0d): seed %h", g, N, rng);
      foreach (waits[i]) waits[i] = 0;
      foreach (n_grants[i]) n_grants[i] = 0;
      rst_n = 1'b0;
      req = '0;
      advance = 1'b0;
      repeat (3) @(posedge clk);
      for (int cyc = 0; cyc < TRAFFIC_CYCLES; cyc++) begin
        @(posedge clk);
        #200ps;
        if (cyc % PHASE_CYCLES == 0) begin
          logic [1:0] a;
          mode = int'(rng_range(rng, 0, 2));
          a = 2'(rng_range(rng, 0, NUM_ADV - 1));
          adv_pct = ADV_PCT[a];
          arrive_pct = rng_range(rng, 5, 60);
          req_pct = rng_range(rng, 10, 90);
        end
        if (reset_left == 0 && cyc > 10 && rng_range(rng, 0, 999) < 2) begin
          reset_left = rng_range(rng, 1, 3);
          n_resets++;
        end
        if (reset_left != 0) begin
          rst_n = 1'b0;
          req = '0;
          advance = 1'b0;
          pending = '0;
          top_known = 1'b0;
          foreach (waits[i]) waits[i] = 0;
          reset_left--;
          @(negedge clk);
          continue;
        end
        rst_n = 1'b1;
        case (mode)
          MODE_PERSISTENT: begin
            for (int i = 0; i < N; i++) if (rng_chance(rng, arrive_pct)) pending[i] = 1'b1;
            req = pending;
          end
          MODE_RANDOM: begin
            for (int i = 0; i < N; i++) req[i] = rng_chance(rng, req_pct);
          end
          MODE_ALL: req = '1;
          default: tb_fail({tag(), ": unknown stimulus mode"});
        endcase
        advance = (req != '0) && rng_chance(rng, adv_pct);

        @(negedge clk);
        if (!$onehot0(grant_onehot)) begin
          tb_fail($sformatf("%s: grant %b not one-hot", tag(), grant_onehot));
        end
        if ((grant_onehot & ~req) != '0) begin
          tb_fail($sformatf("%s: grant %b to a non-requester, req %b", tag(), grant_onehot, req));
        end
        if (req != '0 && grant_onehot == '0) begin
          tb_fail($sformatf("%s: no grant with req %b", tag(), req));
        end
        if (top_known) begin
          if (grant_onehot !== model_grant(req, top)) begin
            tb_fail($sformatf(
                    "%s: grant %b, model %b (req %b, top priority %0d)",
                    tag(),
                    grant_onehot,
                    model_grant(
                        req, top
                    ),
                    req,
                    top
                    ));
          end
          n_compared++;
        end
        gi = -1;
        for (int i = 0; i < N; i++) if (grant_onehot[i]) gi = i;
        if (advance && gi >= 0) begin
          n_grants[gi]++;
          for (int i = 0; i < N; i++) begin
            if (i == gi || !req[i]) begin
              waits[i] = 0;
            end else begin
              waits[i]++;
              if (waits[i] > max_wait) max_wait = waits[i];
              if (waits[i] > N - 1) begin
                tb_fail($sformatf("%s: requester %0d passed over %0d times", tag(), i, waits[i]));
              end
            end
          end
          pending[gi] = 1'b0;
          top = (gi + 1) % N;
          top_known = 1'b1;
        end else begin
          for (int i = 0; i < N; i++) if (!req[i]) waits[i] = 0;
        end
      end
      $display("set %0d (N %0d): %0d grants compared with the model, longest wait %0d %s, %0d %s",
               g, N, n_compared, max_wait, "served grants to others", n_resets, "resets");
      for (int i = 0; i < N; i++) begin
        if (n_grants[i] == 0) tb_fail($sformatf("%s: requester %0d never served", tag(), i));
      end
      if (n_resets == 0) tb_fail({tag(), ": no reset in the middle of traffic"});
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
