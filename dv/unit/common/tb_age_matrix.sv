// Unit test of wh_age_matrix against a model that gives every allocation a
// sequence number (allocation slot 0 first within a cycle): per selector, the
// grant must be the one-hot of the requester with the smallest number, and zero
// without a request. Sets (N, ALLOC_W, NUM_SEL): (2, 1, 1), (5, 2, 2), (8, 4, 3),
// (16, 1, 2) and (48, 4, 6). Each cycle the bench frees random allocated
// entries, allocates random free entries on random slots (gaps between valid
// slots included; an entry may be freed and allocated again in the same cycle,
// and it may still request in that cycle under its old allocation), and each
// selector requests a random subset of the entries allocated in earlier cycles.
// Slots that are not valid carry random indices. Synchronous reset in the
// middle of traffic frees every entry. Checked every cycle for every selector.
module tb_age_matrix;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance.
  bind wh_age_matrix wh_age_matrix_chk #(
      .N      (N),
      .ALLOC_W(ALLOC_W),
      .NUM_SEL(NUM_SEL)
  ) u_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_index (alloc_index),
      .req         (req),
      .grant_onehot(grant_onehot)
  );

  localparam int NUM_SETS = 5;
  localparam int SET_N[NUM_SETS] = '{2, 5, 8, 16, 48};
  localparam int SET_ALLOC_W[NUM_SETS] = '{1, 2, 4, 1, 4};
  localparam int SET_NUM_SEL[NUM_SETS] = '{1, 2, 3, 2, 6};
  localparam int TRAFFIC_CYCLES = 30000;
  localparam int PHASE_CYCLES = 300;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam longint unsigned SEED = 64'h5EED_A6E0_0000_0001;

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
    localparam int A = SET_ALLOC_W[g];
    localparam int S = SET_NUM_SEL[g];
    localparam int IW = $clog2(N);

    logic          rst_n;
    logic          alloc_valid [A];
    logic [IW-1:0] alloc_index [A];
    logic [ N-1:0] req         [S];
    logic [ N-1:0] grant_onehot[S];

    wh_age_matrix #(
        .N      (N),
        .ALLOC_W(A),
        .NUM_SEL(S)
    ) u_dut (
        .clk         (clk),
        .rst_n       (rst_n),
        .alloc_valid (alloc_valid),
        .alloc_index (alloc_index),
        .req         (req),
        .grant_onehot(grant_onehot)
    );

    function automatic string tag();
      return
          $sformatf("set %0d (N %0d ALLOC_W %0d NUM_SEL %0d) cycle %0d", g, N, A, S, cycle_count);
    endfunction

    // The model's grant: the requester with the smallest sequence number.
    function automatic logic [N-1:0] model_grant(logic [N-1:0] r, const ref longint seq[N]);
      /*verilator no_inline_task*/
      int best = -1;
      for (int i = 0; i < N; i++) begin
        if (r[i] && (best < 0 || seq[i] < seq[best])) best = i;
      end
      return (best < 0) ? '0 : N'(1) << best;
    endfunction

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      longint seq[N];
      longint next_seq = 0;
      bit allocated[N];
      bit freeing[N];
      int unsigned alloc_pct = 50;
      int unsigned free_pct = 10;
      int unsigned req_pct = 50;
      int unsigned reset_left = 2;
      int unsigned n_compared = 0;
      int unsigned n_contested = 0;
      int unsigned n_reuse = 0;
      int unsigned n_resets = 0;
      int unsigned n_alloc = 0;
      int cand[$];
      logic a_valid[A];
      logic [IW-1:0] a_index[A];
      logic [N-1:0] r[S];
      $display("set %0d: seed %h", g, rng);
      foreach (allocated[i]) allocated[i] = 1'b0;
      foreach (seq[i]) seq[i] = 0;
      foreach (a_valid[s]) a_valid[s] = 1'b0;
      foreach (a_index[s]) a_index[s] = '0;
      foreach (r[k]) r[k] = '0;
      rst_n <= 1'b0;
      foreach (a_valid[s]) alloc_valid[s] <= a_valid[s];
      foreach (a_index[s]) alloc_index[s] <= a_index[s];
      foreach (r[k]) req[k] <= r[k];
      for (int cyc = 0; cyc < TRAFFIC_CYCLES; cyc++) begin
        @(posedge clk);
        #200ps;
        if (cyc % PHASE_CYCLES == 0) begin
          alloc_pct = rng_range(rng, 5, 100);
          free_pct = rng_range(rng, 2, 50);
          req_pct = rng_range(rng, 5, 100);
        end
        if (reset_left == 0 && cyc > 10 && rng_range(rng, 0, 999) < 2) begin
          reset_left = rng_range(rng, 1, 3);
          n_resets++;
        end
        if (reset_left != 0) begin
          foreach (a_valid[s]) a_valid[s] = 1'b0;
          foreach (r[k]) r[k] = '0;
          rst_n <= 1'b0;
          foreach (a_valid[s]) alloc_valid[s] <= a_valid[s];
          foreach (r[k]) req[k] <= r[k];
          foreach (allocated[i]) allocated[i] = 1'b0;
          reset_left--;
          @(negedge clk);
          continue;
        end
        rst_n <= 1'b1;
        // Entries freed at the end of this cycle; they may still request now.
        foreach (freeing[i]) freeing[i] = allocated[i] && rng_chance(rng, free_pct);
        // Requests from entries allocated in earlier cycles.
        foreach (r[k]) begin
          for (int i = 0; i < N; i++) r[k][i] = allocated[i] && rng_chance(rng, req_pct);
        end
        // Allocations from free entries and entries freed in this cycle.
        cand.delete();
        for (int i = 0; i < N; i++) if (!allocated[i] || freeing[i]) cand.push_back(i);
        for (int s = 0; s < A; s++) begin
          a_valid[s] = (cand.size() != 0) && rng_chance(rng, alloc_pct);
          if (a_valid[s]) begin
            int unsigned c = rng_range(rng, 0, cand.size() - 1);
            a_index[s] = IW'(cand[c]);
            cand.delete(c);
          end else begin
            a_index[s] = IW'(rng_range(rng, 0, N - 1));
          end
        end
        // The unit's inputs are driven with nonblocking assignments (built in variables
        // first, one assignment per element: Verilator 5.052 drops a nonblocking assignment
        // of a whole unpacked array from a task's variable): its combinational logic then
        // reads only variables written in the NBA region and is evaluated there alone, not
        // also in the active region.
        foreach (a_valid[s]) alloc_valid[s] <= a_valid[s];
        foreach (a_index[s]) alloc_index[s] <= a_index[s];
        foreach (r[k]) req[k] <= r[k];

        @(negedge clk);
        for (int k = 0; k < S; k++) begin
          if (grant_onehot[k] !== model_grant(req[k], seq)) begin
            tb_fail($sformatf(
                    "%s: selector %0d req %b, grant %b, expected %b",
                    tag(),
                    k,
                    req[k],
                    grant_onehot[k],
                    model_grant(
                        req[k], seq
                    )
                    ));
          end
          n_compared++;
          if (!$onehot0(req[k])) n_contested++;
        end
        // Model update at the clock edge.
        for (int i = 0; i < N; i++) if (freeing[i]) allocated[i] = 1'b0;
        for (int s = 0; s < A; s++) begin
          if (alloc_valid[s]) begin
            logic [IW-1:0] e = alloc_index[s];
            if (freeing[e]) n_reuse++;
            seq[e] = next_seq;
            next_seq++;
            allocated[e] = 1'b1;
            n_alloc++;
          end
        end
      end
      $display("set %0d: %0d allocations, %0d grants compared (%0d with several requesters), %s",
               g, n_alloc, n_compared, n_contested,
               $sformatf("%0d entries freed and allocated in one cycle, %0d resets", n_reuse,
                         n_resets));
      if (n_contested == 0 || n_reuse == 0 || n_resets == 0) begin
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
