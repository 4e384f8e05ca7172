// Unit test of wh_prio_enc (combinational) against a lowest-set-bit model:
// exhaustive over all input vectors for N = 2, 3, 4, 5, 7, 8, 13 and 16; for
// N = 48, 64 and 128 the zero vector, all ones, walking ones, walking zeros,
// every pair of bits and 20,000 random vectors of random density. One vector a
// cycle of the bench clock, compared half a cycle later: valid is high exactly
// when a bit is set; with valid, index is the position of the lowest set bit
// and onehot its one-hot; without valid, onehot is zero (index is not given by
// the specification then and is not compared). N = 1 is not tested: the
// specification's index width $clog2(N) is zero for it.
module tb_prio_enc;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance; clk and rst_n are the bench's.
  bind wh_prio_enc wh_prio_enc_chk #(
      .N(N)
  ) u_chk (
      .clk   (tb_prio_enc.clk),
      .rst_n (tb_prio_enc.rst_n),
      .in    (in),
      .valid (valid),
      .index (index),
      .onehot(onehot)
  );

  localparam int NUM_SETS = 11;
  localparam int SET_N[NUM_SETS] = '{2, 3, 4, 5, 7, 8, 13, 16, 48, 64, 128};
  localparam int EXHAUSTIVE_MAX_N = 16;
  localparam int RANDOM_VECTORS = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint unsigned SEED = 64'h5EED_9E1C_0000_0001;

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

    localparam int IW = $clog2(N);

    logic [N-1:0]  in;
    logic          valid;
    logic [IW-1:0] index;
    logic [N-1:0]  onehot;

    wh_prio_enc #(
        .N(N)
    ) u_dut (
        .in    (in),
        .valid (valid),
        .index (index),
        .onehot(onehot)
    );

    int unsigned n_vectors;

    // Position of the lowest set bit, -1 without one.
    function automatic int model_lowest(logic [N-1:0] v);
      for (int i = 0; i < N; i++) if (v[i]) return i;
      return -1;
    endfunction

    function automatic logic [N-1:0] random_vector(ref longint unsigned rng);
      int unsigned density = rng_range(rng, 1, 99);
      logic [N-1:0] v = '0;
      for (int i = 0; i < N; i++) v[i] = rng_chance(rng, density);
      return v;
    endfunction

    task automatic apply(logic [N-1:0] v);
      int lo;
      @(posedge clk);
      #200ps;
      in = v;
      @(negedge clk);
      lo = model_lowest(v);
      if (valid !== (lo >= 0)) begin
        tb_fail($sformatf("set %0d (N %0d): in %b, valid %b", g, N, v, valid));
      end
      if (lo >= 0 && (index !== IW'(lo) || onehot !== (N'(1) << lo))) begin
        tb_fail(
            $sformatf(
            "set %0d (N %0d): in %b, index %0d onehot %b, expected %0d", g, N, v, index, onehot, lo
            ));
      end
      if (lo < 0 && onehot !== '0) begin
        tb_fail($sformatf("set %0d (N %0d): in zero, onehot %b", g, N, onehot));
      end
      n_vectors++;
    endtask

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      $display("set %0d (N %0d): seed %h", g, N, rng);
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
      $display("set %0d (N %0d): %0d vectors", g, N, n_vectors);
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
