// Unit test of wh_ram_1p against an array model: the flop model (test ram_1p), or
// under WH_ASAP7 the macro tilings with the project's macro models (ram_1p_macro);
// several WIDTH/DEPTH sets including non-power-of-two depths, arrays above 4,096
// bits, arrays below it that tile from macros, and one kept in flops by its
// STORAGE parameter. Each set first checks the wrapper's choice (macros or
// flops) against the bench's table. One access a cycle: read, write or idle, from
// phases of different mixes, with half of the addresses drawn from four hot
// addresses so that reads follow writes to the same word closely. Checks every
// cycle: rdata equals the word read by the last read (registered: valid the
// cycle after the read) and holds through idle cycles and writes, including
// writes to the word just read. Words never written are not compared (the
// content after power-up is undefined). The cell has no reset; the bench's
// rst_n only serves the checker.
module tb_ram_1p;
  import tb_common_pkg::*;

  // Checker of the cell, bound to every instance; rst_n is the bench's reset.
  bind wh_ram_1p wh_ram_1p_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_chk (
      .clk  (clk),
      .rst_n(tb_ram_1p.rst_n),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  localparam int NUM_SETS = 9;
  localparam int SET_WIDTH[NUM_SETS] = '{8, 39, 64, 128, 1, 256, 29, 64, 58};
  localparam int SET_DEPTH[NUM_SETS] = '{2, 24, 128, 256, 5, 64, 32, 64, 32};
  // Set 8 is kept in flops by its STORAGE parameter
  localparam bit SET_FLOPS[NUM_SETS] = '{0, 0, 0, 0, 0, 0, 0, 0, 1};
  // Expected choice under WH_ASAP7, from the macro list (depth x width): sets 0 and 4
  // are too small for any shape (the smallest tiling, fakeram_32x46, has 1,472 bits);
  // sets 2, 3 and 5 are above 4,096 bits; set 1 (936 bits) and set 6 (928 bits, the
  // I-cache tag way at bringup-min) fill one fakeram_32x46 to 64 % and 63 %; set 7
  // (4,096 bits, the D-cache bank at bringup-min) fills fakeram7_128x64 to 50 %; set 8
  // would fill two fakeram_32x46 to 63 % but is kept in flops.
`ifdef WH_ASAP7
  localparam bit SET_MACROS[NUM_SETS] = '{0, 1, 1, 1, 0, 1, 1, 1, 0};
`else
  localparam bit SET_MACROS[NUM_SETS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0};
`endif
  localparam int TRAFFIC_CYCLES = 30000;
  localparam int PHASE_CYCLES = 500;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam longint unsigned SEED = 64'h5EED_0A11_0000_0001;

  // Read, write and idle probabilities (percent) of the traffic phases.
  localparam int NUM_PHASES = 5;
  localparam int PHASE_READ_PCT[NUM_PHASES] = '{40, 10, 80, 20, 5};
  localparam int PHASE_WRITE_PCT[NUM_PHASES] = '{40, 85, 15, 20, 5};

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

    logic          req;
    logic          we;
    logic [AW-1:0] addr;
    logic [ W-1:0] wdata;
    logic [ W-1:0] rdata;

    wh_ram_1p #(
        .WIDTH  (W),
        .DEPTH  (D),
        .STORAGE(SET_FLOPS[g] ? wh_ram_macro_pkg::RAM_STORAGE_FLOPS :
                                wh_ram_macro_pkg::RAM_STORAGE_PLATFORM)
    ) u_dut (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

    function automatic string tag();
      return $sformatf("set %0d (WIDTH %0d DEPTH %0d) cycle %0d", g, W, D, cycle_count);
    endfunction

    function automatic logic [W-1:0] random_word(ref longint unsigned rng);
      logic [W-1:0] v = '0;
      for (int i = 0; i < W; i += 64) v = (v << 64) | W'(rng_next(rng));
      return v;
    endfunction

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      logic [W-1:0] mem[D];
      bit known[D];
      logic [W-1:0] exp_rdata;
      bit exp_known = 1'b0;
      int unsigned hot[4];
      int unsigned read_pct = 40;
      int unsigned write_pct = 40;
      int unsigned n_reads = 0;
      int unsigned n_writes = 0;
      int unsigned n_checked = 0;
      int unsigned n_hold = 0;
      int unsigned n_write_after_read = 0;
      int unsigned a;
      bit last_read = 1'b0;
      int unsigned last_addr = 0;
      $display("set %0d (WIDTH %0d DEPTH %0d): seed %h", g, W, D, rng);
      foreach (known[i]) known[i] = 1'b0;
      foreach (hot[i]) hot[i] = rng_range(rng, 0, D - 1);
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      for (int cyc = 0; cyc < TRAFFIC_CYCLES; cyc++) begin
        int unsigned op;
        @(posedge clk);
        #200ps;
        if (cyc % PHASE_CYCLES == 0) begin
          logic [$clog2(NUM_PHASES)-1:0] ph;
          ph = $clog2(NUM_PHASES)'(rng_range(rng, 0, NUM_PHASES - 1));
          read_pct = PHASE_READ_PCT[ph];
          write_pct = PHASE_WRITE_PCT[ph];
        end
        // The first cycles write every word once, in order.
        if (cyc < D) begin
          op = 2;
          a = cyc;
        end else begin
          int unsigned r = rng_range(rng, 0, 99);
          op = (r < read_pct) ? 1 : (r < read_pct + write_pct) ? 2 : 0;
          a = rng_chance(rng, 50) ? hot[rng_range(rng, 0, 3)] : rng_range(rng, 0, D - 1);
          if (op == 2 && last_read && rng_chance(rng, 30)) a = last_addr;
        end
        req = (op != 0);
        we = (op == 2);
        // Idle cycles still drive random address and data.
        addr = AW'(op != 0 ? a : rng_range(rng, 0, D - 1));
        wdata = random_word(rng);

        @(negedge clk);
        if (exp_known) begin
          if (rdata !== exp_rdata) begin
            tb_fail($sformatf("%s: rdata %h, expected %h", tag(), rdata, exp_rdata));
          end
          n_checked++;
          if (!last_read) n_hold++;
        end
        if (op == 1) begin
          exp_rdata = mem[a];
          exp_known = known[a];
          n_reads++;
        end else if (op == 2) begin
          if (last_read && a == last_addr) n_write_after_read++;
          mem[a] = wdata;
          known[a] = 1'b1;
          n_writes++;
        end
        last_read = (op == 1);
        last_addr = a;
      end
      $display("set %0d: %0d reads, %0d writes, %0d cycles compared, %0d of them %s, %0d %s", g,
               n_reads, n_writes, n_checked, n_hold, "after an idle cycle or a write",
               n_write_after_read, "writes to the word read the cycle before");
      if (n_hold == 0 || n_write_after_read == 0) begin
        tb_fail({tag(), ": a stimulus class did not occur"});
      end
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
