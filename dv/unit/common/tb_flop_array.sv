// Unit test of wh_flop_array against an array model written from the common-cells chapter,
// for several ENTRIES/WIDTH/port sets: the physical register file's and the scheduler
// payload's shapes, the smallest array, and two sets whose write ports may collide. Each
// cycle every write port writes nothing, one entry or several entries (a port writes all
// its entries with its data), and every read port selects one entry or none; half of the
// picks come from four hot entries, and a quarter of the reads select an entry written in
// the same cycle. In the sets with WR_EXCLUSIVE = 0, a third of the writes pick an entry
// that another port writes too. Checks every cycle, on every read port: the data of the
// selected entry as last written before this cycle (the lowest-numbered port winning a
// collision), zero without a select. Entries never written are not compared (the content
// after power-up is undefined); the data is not reset, the bench's control is (the cell's
// rst_n, which qualifies its checker, is the bench's reset). The cell's inputs are built in
// variables of the task and driven with nonblocking assignments, so the cell's
// combinational logic reads only variables written in the NBA region and Verilator
// evaluates it there alone, not also in the active region.
module tb_flop_array;
  import tb_common_pkg::*;

  localparam int NUM_SETS = 6;
  localparam int SET_ENTRIES[NUM_SETS] = '{128, 48, 2, 5, 24, 48};
  localparam int SET_WIDTH[NUM_SETS] = '{64, 135, 1, 17, 70, 2};
  localparam int SET_RD[NUM_SETS] = '{11, 6, 1, 3, 2, 2};
  localparam int SET_WR[NUM_SETS] = '{5, 5, 1, 3, 4, 3};
  localparam bit SET_EXCL[NUM_SETS] = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1};
  localparam int TRAFFIC_CYCLES = 20000;
  localparam int PHASE_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam longint unsigned SEED = 64'h5EED_F10A_0000_0001;

  // Write and read-select probabilities (percent) of the traffic phases
  localparam int NUM_PHASES = 4;
  localparam int PHASE_WRITE_PCT[NUM_PHASES] = '{50, 90, 10, 100};
  localparam int PHASE_READ_PCT[NUM_PHASES] = '{90, 50, 100, 100};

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
    localparam int E = SET_ENTRIES[g];
    localparam int W = SET_WIDTH[g];
    localparam int RD = SET_RD[g];
    localparam int WR = SET_WR[g];
    localparam bit EXCL = SET_EXCL[g];

    logic [WR-1:0][E-1:0] wr_en;
    logic [WR-1:0][W-1:0] wr_data;
    logic [RD-1:0][E-1:0] rd_sel;
    logic [RD-1:0][W-1:0] rd_data;

    wh_flop_array #(
        .ENTRIES     (E),
        .WIDTH       (W),
        .RD_PORTS    (RD),
        .WR_PORTS    (WR),
        .WR_EXCLUSIVE(EXCL)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (wr_en),
        .wr_data(wr_data),
        .rd_sel (rd_sel),
        .rd_data(rd_data)
    );

    function automatic string tag();
      return $sformatf("set %0d (ENTRIES %0d WIDTH %0d RD %0d WR %0d) cycle %0d", g, E, W, RD, WR,
                       cycle_count);
    endfunction

    function automatic logic [W-1:0] random_word(ref longint unsigned rng);
      logic [W-1:0] v = '0;
      for (int i = 0; i < W; i += 64) v = (v << 64) | W'(rng_next(rng));
      return v;
    endfunction

    function automatic int unsigned pick_entry(ref longint unsigned rng,
                                               const ref int unsigned hot[4]);
      if (rng_chance(rng, 50)) return hot[rng_range(rng, 0, 3)];
      return rng_range(rng, 0, E - 1);
    endfunction

    task automatic run_set();
      longint unsigned rng = SEED + 64'(g);
      logic [W-1:0] mem[E];
      bit known[E];
      int unsigned hot[4];
      int unsigned write_pct = 50;
      int unsigned read_pct = 90;
      int unsigned n_writes = 0;
      int unsigned n_multi = 0;
      int unsigned n_collide = 0;
      int unsigned n_checked = 0;
      int unsigned n_none = 0;
      int unsigned n_same = 0;
      int unsigned sel_entry[RD];
      bit sel_valid[RD];
      bit taken[E];  // entries written this cycle by a lower port
      bit written_now[E];
      int unsigned cnt;
      int unsigned ent;
      logic [WR-1:0][E-1:0] wr_en_v;
      logic [WR-1:0][W-1:0] wr_data_v;
      logic [RD-1:0][E-1:0] rd_sel_v;
      $display("set %0d (ENTRIES %0d WIDTH %0d RD %0d WR %0d EXCL %0d): seed %h", g, E, W, RD, WR,
               EXCL, rng);
      foreach (known[i]) known[i] = 1'b0;
      foreach (hot[i]) hot[i] = rng_range(rng, 0, E - 1);
      wr_en_v = '0;
      wr_data_v = '0;
      rd_sel_v = '0;
      wr_en <= '0;
      wr_data <= '0;
      rd_sel <= '0;
      for (int cyc = 0; cyc < TRAFFIC_CYCLES; cyc++) begin
        @(posedge clk);
        #200ps;
        if (cyc % PHASE_CYCLES == 0) begin
          int unsigned ph = rng_range(rng, 0, NUM_PHASES - 1);
          write_pct = PHASE_WRITE_PCT[ph];
          read_pct  = PHASE_READ_PCT[ph];
        end
        // Writes of this cycle: the first cycles write every entry once, by port 0
        foreach (taken[i]) taken[i] = 1'b0;
        wr_en_v = '0;
        for (int k = 0; k < WR; k++) begin
          wr_data_v[k] = random_word(rng);
          if (cyc < E) begin
            if (k == 0) wr_en_v[k][cyc] = 1'b1;
          end else if (rng_chance(rng, write_pct)) begin
            cnt = rng_chance(rng, 10) ? rng_range(rng, 2, 4) : 1;
            for (int j = 0; j < cnt; j++) begin
              ent = pick_entry(rng, hot);
              if (!EXCL && k > 0 && rng_chance(rng, 33)) begin
                // Collide with an entry a lower port writes, when there is one
                for (int e = 0; e < E; e++) if (taken[e]) ent = e;
              end
              if (EXCL && taken[ent]) continue;
              wr_en_v[k][ent] = 1'b1;
            end
          end
          for (int e = 0; e < E; e++) begin
            if (wr_en_v[k][e]) begin
              if (taken[e]) n_collide++;
              taken[e] = 1'b1;
            end
          end
          n_writes += (wr_en_v[k] != '0);
          n_multi += !$onehot0(wr_en_v[k]);
        end
        // Reads of this cycle
        rd_sel_v = '0;
        for (int p = 0; p < RD; p++) begin
          sel_valid[p] = rng_chance(rng, read_pct);
          sel_entry[p] = pick_entry(rng, hot);
          if (sel_valid[p] && rng_chance(rng, 25)) begin
            for (int e = 0; e < E; e++) if (taken[e]) sel_entry[p] = e;
          end
          if (sel_valid[p]) rd_sel_v[p][sel_entry[p]] = 1'b1;
        end

        wr_en <= wr_en_v;
        wr_data <= wr_data_v;
        rd_sel <= rd_sel_v;
        // Reads see the content before this cycle's writes
        @(negedge clk);
        for (int p = 0; p < RD; p++) begin
          if (!sel_valid[p]) begin
            if (rd_data[p] !== '0) begin
              tb_fail($sformatf("%s: port %0d without a select reads %h", tag(), p, rd_data[p]));
            end
            n_none++;
          end else if (known[sel_entry[p]]) begin
            if (rd_data[p] !== mem[sel_entry[p]]) begin
              tb_fail($sformatf(
                      "%s: port %0d entry %0d reads %h, expected %h",
                      tag(),
                      p,
                      sel_entry[p],
                      rd_data[p],
                      mem[sel_entry[p]]
                      ));
            end
            n_checked++;
            if (taken[sel_entry[p]]) n_same++;
          end
        end
        // Writes at the next edge, the lowest-numbered port of an entry winning
        foreach (written_now[i]) written_now[i] = 1'b0;
        for (int k = 0; k < WR; k++) begin
          for (int e = 0; e < E; e++) begin
            if (wr_en_v[k][e] && !written_now[e]) begin
              mem[e] = wr_data_v[k];
              known[e] = 1'b1;
              written_now[e] = 1'b1;
            end
          end
        end
      end
      $display(
          "set %0d: %0d port writes (%0d to several entries, %0d %s), %0d reads %s, %0d %s, %0d %s",
          g, n_writes, n_multi, n_collide, "entry collisions", n_checked, "compared", n_same,
          "of an entry written in the same cycle", n_none, "without a select");
      if (n_multi == 0 || n_same == 0 || n_none == 0 || (!EXCL && n_collide == 0)) begin
        tb_fail({tag(), ": a stimulus class did not occur"});
      end
      if (EXCL && n_collide != 0) tb_fail({tag(), ": the bench wrote an entry twice"});
    endtask

    initial begin : p_test
      set_done[g] = 1'b0;
      run_set();
      set_done[g] = 1'b1;
    end
  end

endmodule
