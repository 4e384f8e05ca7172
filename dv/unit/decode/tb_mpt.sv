// Unit test of wh_mpt against tb_mpt_model.
//
// Random traffic on a pool of block addresses that share few sets (so that entries are
// replaced) and differ in the tag bits: IF0 reads (also of the set and block written in
// the same cycle, with random low address bits), training writes (hits, allocations,
// writes without a valid pointer), last-arriving-operand reports through the FTQ read
// port, fence.i invalidations and grouping-disable periods, with a reset in the middle
// of the traffic. The IF1 pointers are compared with the model every cycle. The test
// fails if a hit, an eviction, a harmful pointer read, a write without allocation, a
// same-cycle read of a written set or an invalidation never happened.
module tb_mpt #(
  parameter int unsigned CONFIG = 0
);
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import tb_decode_pkg::*;
  import tb_mop_model_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned RUN_CYCLES = 60000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned POOL = 24;
  localparam longint unsigned SEED = 64'h3A7F_0000_0000_00E1;


  logic clk;
  logic rst_n;
  logic group_en;
  logic inval;
  logic wr_valid;
  wh_decode_pkg::mpt_wr_t wr;
  logic [63:0] ftq_table[32];

  wh_mpt_if mpt_if ();
  wh_mop_feedback_if fb_if ();
  wh_ftq_read_if #(.N(1)) ftq_if ();

  initial clk = 1'b0;
  always #1.25ns clk = ~clk;

  initial begin : p_watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tb_fail($sformatf("watchdog: not finished after %0d cycles", WATCHDOG_CYCLES));
  end

  wh_mpt #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .group_en_i(group_en),
      .inval_i   (inval),
      .mpt_i     (mpt_if.mpt),
      .feedback_i(fb_if.decode),
      .ftq_o     (ftq_if.reader),
      .wr_valid_i(wr_valid),
      .wr_i      (wr)
  );

  always_comb ftq_if.rd_block_pc[0] = ftq_table[ftq_if.rd_idx[0]];
  initial ftq_if.rd_next_pc = '0;

  longint unsigned rng;
  bit [63:0] pool[POOL];
  tb_mpt_model model;
  int unsigned same_set_reads;
  int unsigned harmful_reads;
  int unsigned no_alloc_writes;
  int unsigned invals;
  int unsigned resets;

  function automatic m_wr_t to_model(wh_decode_pkg::mpt_wr_t w);
    m_wr_t m;
    m.blk = w.blk;
    m.any_valid = w.any_valid;
    for (int p = 0; p < 8; p++) m.ptr[p] = m_ptr_t'(w.ptr[p]);
    return m;
  endfunction

  task automatic drive();
    int b;
    b = int'(rng_range(rng, 0, POOL - 1));
    // Training write
    wr_valid = rng_chance(rng, 40);
    wr.blk = pool[b][63:4];
    wr.any_valid = 1'b0;
    for (int p = 0; p < 8; p++) begin
      wr.ptr[p] = wh_decode_pkg::mpt_ptr_t'(rng_next(rng));
      if (rng_chance(rng, 50)) wr.ptr[p].valid = 1'b0;
      wr.any_valid |= wr.ptr[p].valid;
    end
    // Read, sometimes of the block written in this cycle
    mpt_if.rd_valid = rng_chance(rng, 70);
    if (!rng_chance(rng, 25)) b = int'(rng_range(rng, 0, POOL - 1));
    mpt_if.rd_vaddr = pool[b] + 64'(rng_range(rng, 0, 15));
    // Report for a block of the pool
    fb_if.valid = rng_chance(rng, 10);
    fb_if.ftq_idx = ftq_idx_t'(rng_range(rng, 0, 31));
    fb_if.ftq_offset = ftq_offset_t'(rng_range(rng, 0, 7));
    inval = rng_chance(rng, 1) && rng_chance(rng, 30);
    if (rng_chance(rng, 1)) group_en = ~group_en;
    else if (!group_en && rng_chance(rng, 5)) group_en = 1'b1;
  endtask

  task automatic check_and_step();
    mop_ptr_t exp_ptr[8];
    if (wr_valid && mpt_if.rd_valid && (mpt_if.rd_vaddr[11:4] == wr.blk[11:4])) same_set_reads++;
    if (wr_valid && group_en && !inval && !wr.any_valid && model.hit_way(wr.blk) < 0) begin
      no_alloc_writes++;
    end
    invals += int'(inval);
    model.step(group_en, inval, mpt_if.rd_valid, mpt_if.rd_vaddr, wr_valid, to_model(wr),
               fb_if.valid, ftq_table[fb_if.ftq_idx][63:4], int'(fb_if.ftq_offset), exp_ptr);
    for (int p = 0; p < 8; p++) begin
      if (mpt_if.rd_ptr[p] !== exp_ptr[p]) begin
        tb_fail($sformatf("read pointer %0d: %b, model %b", p, mpt_if.rd_ptr[p], exp_ptr[p]));
      end
      harmful_reads += int'(exp_ptr[p].harmful);
    end
  endtask

  initial begin : p_main
    rng = SEED;
    for (int i = 0; i < POOL; i++) begin
      bit fresh;
      do begin
        // Four sets (index bits below 12 in both configurations), tags differing in
        // the bits above
        pool[i] = 64'h8000_0000 + 64'(rng_range(rng, 0, 3)) * 16 +
            (64'(rng_range(rng, 0, 63)) << 12);
        fresh = 1;
        for (int j = 0; j < i; j++) if (pool[j] == pool[i]) fresh = 0;
      end while (!fresh);
    end
    foreach (ftq_table[i]) ftq_table[i] = pool[rng_range(rng, 0, POOL-1)];
    model = new(CFG.mpt_entries, CFG.mpt_ways);
    model.reset();
    group_en = 1'b1;
    inval = 1'b0;
    wr_valid = 1'b0;
    wr = '0;
    mpt_if.rd_valid = 1'b0;
    mpt_if.rd_vaddr = '0;
    fb_if.valid = 1'b0;
    fb_if.ftq_idx = '0;
    fb_if.ftq_offset = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < RUN_CYCLES; c++) begin
      drive();
      if (c == RUN_CYCLES / 2) rst_n = 1'b0;
      @(posedge clk);
      if (!rst_n) begin
        model.reset();
        resets++;
      end else begin
        check_and_step();
      end
      @(negedge clk);
      rst_n = 1'b1;
    end
    $display("tb_mpt: %0d entries, %0d ways: hits %0d, allocations %0d, evictions %0d,",
             CFG.mpt_entries, CFG.mpt_ways, model.read_hits, model.allocations, model.evictions);
    $display("  hit writes %0d, marks %0d, harmful reads %0d, no-allocation writes %0d,",
             model.hit_writes, model.marks, harmful_reads, no_alloc_writes);
    $display("  same-set reads %0d, invalidations %0d", same_set_reads, invals);
    if (model.read_hits == 0 || model.evictions == 0 || harmful_reads == 0 ||
        no_alloc_writes == 0 || same_set_reads == 0 || invals == 0 || resets == 0) begin
      tb_fail("a table case was never exercised");
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end

endmodule
