// Unit test of wh_ram_1r1w against an array model: the flop model (test ram_1r1w),
// or under WH_ASAP7 the register-file macro tilings with the project's macro models
// (ram_1r1w_macro); several WIDTH/DEPTH sets including non-power-of-two depths,
// arrays above 4,096 bits, arrays below it that tile from macros or are too small
// for any shape, and one kept in flops by its STORAGE parameter. Each set first
// checks the wrapper's choice (macros or flops) against the bench's table. Each cycle a read and a write are enabled at
// random, from phases of different mixes; half of the addresses come from four
// hot addresses and a quarter of the cycles with both enabled read the address
// being written. Checks every cycle: rd_data equals the word read by the last
// read (registered: valid the cycle after the read), a read of the address
// written in the same cycle returns the old content, and rd_data holds through
// cycles without a read. Words never written are not compared (the content
// after power-up is undefined). The cell has no reset; the bench's rst_n only
// serves the checker.
module tb_ram_1r1w;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance; rst_n is the bench's reset.
  bind wh_ram_1r1w wh_ram_1r1w_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk    (clk),
      .rst_n  (tb_ram_1r1w.rst_n),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  localparam int NUM_SETS = 9;
  localparam int SET_WIDTH[NUM_SETS] = '{8, 39, 64, 128, 1, 256, 97, 40, 73};
  localparam int SET_DEPTH[NUM_SETS] = '{2, 24, 128, 256, 5, 64, 32, 16, 32};
  // Set 8 is kept in flops by its STORAGE parameter
  localparam bit SET_FLOPS[NUM_SETS] = '{0, 0, 0, 0, 0, 0, 0, 0, 1};
  // Expected choice under WH_ASAP7, from the register-file macro list (depth x width):
  // sets 0 and 4 are too small for any shape (the smallest, fakeregfile_32x46, has
  // 1,472 bits), and so is set 7 (640 bits, the MOP pointer table way at bringup-min:
  // 43 %); sets 2, 3 and 5 are above 4,096 bits; set 1 (936 bits) fills one
  // fakeregfile_32x46 to 64 % and set 6 (3,104 bits, the ROB bank at vision-host) three
  // of them to 70 %; set 8 (the load queue's shape at vision-host) would fill two to 79 %
  // but is kept in flops.
`ifdef WH_ASAP7
  localparam bit SET_MACROS[NUM_SETS] = '{0, 1, 1, 1, 0, 1, 1, 0, 0};
`else
  localparam bit SET_MACROS[NUM_SETS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0};
`endif
  localparam int TRAFFIC_CYCLES = 30000;
  localparam int PHASE_CYCLES = 500;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam longint unsigned SEED = 64'h5EED_1A12_0000_0001;

  // Read and write probabilities (percent) of the traffic phases.
  localparam int NUM_PHASES = 5;
  localparam int PHASE_READ_PCT[NUM_PHASES] = '{50, 10, 90, 100, 5};
  localparam int PHASE_WRITE_PCT[NUM_PHASES] = '{50, 90, 10, 100, 5};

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
    repeat (4) @(posedge clk);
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
    localparam int W = SET_WIDTH[g];
    localparam int D = SET_DEPTH[g];
    localparam int AW = $clog2(D);

    logic          rd_en;
    logic [AW-1:0] rd_addr;
    logic [ W-1:0] rd_data;
    logic          wr_en;
    logic [AW-1:0] wr_addr;
    logic [ W-1:0] wr_data;

    wh_ram_1r1w #(
        .WIDTH  (W),
        .DEPTH  (D),
        .STORAGE(SET_FLOPS[g] ? wh_ram_macro_pkg::RAM_STORAGE_FLOPS :
                                wh_ram_macro_pkg::RAM_STORAGE_PLATFORM)
    ) u_dut (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

    function automatic string tag();
      return $sformatf("set %0d (WIDTH %0d DEPTH %0d) cycle %0d", g, W, D, cycle_count);
    endfunction

    function automatic logic [W-1:0] random_word(ref longint unsigned rng);
      logic [W-1:0] v = '0;
      for (int i = 0; i < W; i += 64) v = (v << 64) | W'(rng_next(rng));
      return v;
    endfunction

    function automatic int unsigned pick_addr(ref longint unsigned rng,
                                              const ref int unsigned hot[4]);
      if (rng_chance(rng, 50)) return hot[rng_range(rng, 0, 3)];
      return rng_range(rng, 0, D - 1);
    endfunction

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      logic [W-1:0] mem[D];
      bit known[D];
      logic [W-1:0] exp_rdata;
      bit exp_known = 1'b0;
      int unsigned hot[4];
      int unsigned read_pct = 50;
      int unsigned write_pct = 50;
      int unsigned n_reads = 0;
      int unsigned n_writes = 0;
      int unsigned n_checked = 0;
      int unsigned n_hold = 0;
      int unsigned n_same = 0;
      int unsigned ra;
      int unsigned wa;
      bit last_read = 1'b0;
      $display("set %0d (WIDTH %0d DEPTH %0d): seed %h", g, W, D, rng);
      foreach (known[i]) known[i] = 1'b0;
      foreach (hot[i]) hot[i] = rng_range(rng, 0, D - 1);
      rd_en = 1'b0;
      rd_addr = '0;
      wr_en = 1'b0;
      wr_addr = '0;
      wr_data = '0;
      for (int cyc = 0; cyc < TRAFFIC_CYCLES; cyc++) begin
        @(posedge clk);
        #200ps;
        if (cyc % PHASE_CYCLES == 0) begin
          logic [$clog2(NUM_PHASES)-1:0] ph;
          ph = $clog2(NUM_PHASES)'(rng_range(rng, 0, NUM_PHASES - 1));
          read_pct = PHASE_READ_PCT[ph];
          write_pct = PHASE_WRITE_PCT[ph];
        end
        // The first cycles write every word once, in order, and read at random.
        ra = pick_addr(rng, hot);
        if (cyc < D) begin
          wr_en = 1'b1;
          wa = cyc;
          rd_en = rng_chance(rng, 50);
        end else begin
          wr_en = rng_chance(rng, write_pct);
          rd_en = rng_chance(rng, read_pct);
          wa = pick_addr(rng, hot);
          if (rd_en && wr_en && rng_chance(rng, 25)) ra = wa;
        end
        // Disabled ports still see random address and data.
        rd_addr = AW'(ra);
        wr_addr = AW'(wa);
        wr_data = random_word(rng);

        @(negedge clk);
        if (exp_known) begin
          if (rd_data !== exp_rdata) begin
            tb_fail($sformatf("%s: rd_data %h, expected %h", tag(), rd_data, exp_rdata));
          end
          n_checked++;
          if (!last_read) n_hold++;
        end
        // The read sees the content before this cycle's write.
        if (rd_en) begin
          exp_rdata = mem[ra];
          exp_known = known[ra];
          n_reads++;
          if (wr_en && ra == wa && known[ra]) n_same++;
        end
        if (wr_en) begin
          mem[wa] = wr_data;
          known[wa] = 1'b1;
          n_writes++;
        end
        last_read = rd_en;
      end
      $display("set %0d: %0d reads, %0d writes, %0d cycles compared, %0d of them %s, %0d %s", g,
               n_reads, n_writes, n_checked, n_hold, "after a cycle without a read", n_same,
               "reads of the address written in the same cycle");
      if (n_hold == 0 || n_same == 0) tb_fail({tag(), ": a stimulus class did not occur"});
    endtask

    initial begin : p_test
      string choice;
      set_done[g] = 1'b0;
      choice = u_dut.USE_MACROS ? "macro tiling" : "flops";
      $display("set %0d (WIDTH %0d DEPTH %0d): %s", g, W, D, choice);
      if (u_dut.USE_MACROS != SET_MACROS[g]) begin
        tb_fail($sformatf(
                "%s: built from %s, expected %s",
                tag(),
                u_dut.USE_MACROS ? "macros" : "flops",
                SET_MACROS[g] ? "macros" : "flops"
                ));
      end
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
