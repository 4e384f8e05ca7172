// Unit test of wh_arb_fixed (combinational) against a lowest-index-first model:
// exhaustive over all request vectors for N = 1, 2, 3, 4, 5, 8, 12 and 16;
// for N = 48, 64 and 128 the zero vector, all ones, walking ones, walking zeros,
// every pair of bits and 20,000 random vectors of random density. One vector a
// cycle of the bench clock, compared half a cycle later: grant_onehot must be
// the one-hot of the lowest set bit of req, and zero without a request.
module tb_arb_fixed;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance; clk and rst_n are the bench's.
  bind wh_arb_fixed wh_arb_fixed_chk #(
      .N(N)
  ) u_chk (
      .clk         (tb_arb_fixed.clk),
      .rst_n       (tb_arb_fixed.rst_n),
      .req         (req),
      .grant_onehot(grant_onehot)
  );

  localparam int NUM_SETS = 11;
  localparam int SET_N[NUM_SETS] = '{1, 2, 3, 4, 5, 8, 12, 16, 48, 64, 128};
  localparam int EXHAUSTIVE_MAX_N = 16;
  localparam int RANDOM_VECTORS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint unsigned SEED = 64'h5EED_F1ED_0000_0001;

  logic clk;
  logic rst_n;
  logic [NUM_SETS-1:0] set_done;
  int unsigned cycle_count;

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  initial begin : p_reset
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #200ps;
    rst_n = 1'b1;
  end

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
    // Width of the exhaustive loop; only used when N <= EXHAUSTIVE_MAX_N.
    localparam int EXH_BITS = (N <= EXHAUSTIVE_MAX_N) ? N : 1;

    logic [N-1:0] req;
    logic [N-1:0] grant_onehot;

    wh_arb_fixed #(
        .N(N)
    ) u_dut (
        .req         (req),
        .grant_onehot(grant_onehot)
    );

    int unsigned n_vectors;

    function automatic logic [N-1:0] model_grant(logic [N-1:0] r);
      for (int i = 0; i < N; i++) if (r[i]) return N'(1) << i;
      return '0;
    endfunction

    function automatic logic [N-1:0] random_vector(ref longint unsigned rng);
      int unsigned density = rng_range(rng, 1, 99);
      logic [N-1:0] v = '0;
      for (int i = 0; i < N; i++) v[i] = rng_chance(rng, density);
      return v;
    endfunction

    task automatic apply(logic [N-1:0] v);
      @(posedge clk);
      #200ps;
      req = v;
      @(negedge clk);
      if (grant_onehot !== model_grant(v)) begin
        tb_fail(
            $sformatf(
            "set %0d (N %0d): req %b, grant %b, expected %b", g, N, v, grant_onehot, model_grant(v)
            ));
      end
      n_vectors++;
    endtask

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      $display("set %0d (N %0d): seed %h", g, N, rng);
      n_vectors = 0;
      req = '0;
      wait (rst_n === 1'b1);
      if (N <= EXHAUSTIVE_MAX_N) begin
        for (longint v = 0; v < (64'd1 << EXH_BITS); v++) apply(N'(v));
      end else begin
        apply('0);
        apply('1);
        for (int i = 0; i < N; i++) apply(N'(1) << i);
        for (int i = 0; i < N; i++) apply(~(N'(1) << i));
        for (int i = 0; i < N; i++) begin
          for (int j = i + 1; j < N; j++) apply((N'(1) << i) | (N'(1) << j));
        end
        for (int k = 0; k < RANDOM_VECTORS; k++) apply(random_vector(rng));
      end
      $display("set %0d (N %0d): %0d vectors", g, N, n_vectors);
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
