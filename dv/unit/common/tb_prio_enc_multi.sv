// Unit test of wh_prio_enc_multi (combinational) against a model listing the set
// bits of the input in increasing order: exhaustive over all input vectors for
// (N, K) = (2, 1), (2, 2), (4, 2), (4, 4), (5, 3), (8, 4), (10, 4), (12, 6) and
// (16, 3); for (32, 1), (48, 6), (64, 8) and (128, 4) the zero vector, all
// ones, walking ones, walking zeros, every pair of bits and 20,000 random
// vectors of random density. One vector a cycle of the bench clock, compared
// half a cycle later, for each output k: valid[k] is high exactly when the input
// has more than k set bits; with valid[k], index[k] and onehot[k] give the k-th
// lowest set bit (counting from 0); without valid[k], onehot[k] is zero (index[k]
// is not given by the specification then and is not compared).
module tb_prio_enc_multi;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance; clk and rst_n are the bench's.
  bind wh_prio_enc_multi wh_prio_enc_multi_chk #(
      .N(N),
      .K(K)
  ) u_chk (
      .clk   (tb_prio_enc_multi.clk),
      .rst_n (tb_prio_enc_multi.rst_n),
      .in    (in),
      .valid (valid),
      .index (index),
      .onehot(onehot)
  );

  localparam int NUM_SETS = 13;
  localparam int SET_N[NUM_SETS] = '{2, 2, 4, 4, 5, 8, 10, 12, 16, 32, 48, 64, 128};
  localparam int SET_K[NUM_SETS] = '{1, 2, 2, 4, 3, 4, 4, 6, 3, 1, 6, 8, 4};
  localparam int EXHAUSTIVE_MAX_N = 16;
  localparam int RANDOM_VECTORS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint unsigned SEED = 64'h5EED_9E1C_0000_0002;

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

    localparam int K = SET_K[g];
    localparam int IW = $clog2(N);

    logic [N-1:0]  in;
    logic          valid  [K];
    logic [IW-1:0] index  [K];
    logic [N-1:0]  onehot [K];

    wh_prio_enc_multi #(
        .N(N),
        .K(K)
    ) u_dut (
        .in    (in),
        .valid (valid),
        .index (index),
        .onehot(onehot)
    );

    int unsigned n_vectors;

    // Positions of the K lowest set bits; -1 where the input has fewer.
    function automatic void model_lowest(logic [N-1:0] v, output int pos[K]);
      /*verilator no_inline_task*/
      int k = 0;
      foreach (pos[j]) pos[j] = -1;
      for (int i = 0; i < N; i++) begin
        if (v[i] && k < K) begin
          pos[k] = i;
          k++;
        end
      end
    endfunction

    function automatic logic [N-1:0] random_vector(ref longint unsigned rng);
      int unsigned density = rng_range(rng, 1, 99);
      logic [N-1:0] v = '0;
      for (int i = 0; i < N; i++) v[i] = rng_chance(rng, density);
      return v;
    endfunction

    function automatic string tag();
      return $sformatf("set %0d (N %0d K %0d)", g, N, K);
    endfunction

    task automatic apply(logic [N-1:0] v);
      int pos[K];
      @(posedge clk);
      #200ps;
      in = v;
      @(negedge clk);
      model_lowest(v, pos);
      for (int k = 0; k < K; k++) begin
        if (valid[k] !== (pos[k] >= 0)) begin
          tb_fail($sformatf("%s: in %b, valid[%0d] %b", tag(), v, k, valid[k]));
        end
        if (pos[k] >= 0 && (index[k] !== IW'(pos[k]) || onehot[k] !== (N'(1) << pos[k]))) begin
          tb_fail($sformatf(
                  "%s: in %b, index[%0d] %0d onehot[%0d] %b, expected %0d",
                  tag(),
                  v,
                  k,
                  index[k],
                  k,
                  onehot[k],
                  pos[k]
                  ));
        end
        if (pos[k] < 0 && onehot[k] !== '0) begin
          tb_fail($sformatf("%s: in %b, onehot[%0d] %b without valid", tag(), v, k, onehot[k]));
        end
      end
      n_vectors++;
    endtask

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      $display("%s: seed %h", tag(), rng);
      n_vectors = 0;
      in = '0;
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
      $display("%s: %0d vectors", tag(), n_vectors);
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
