// wh_dcache_seq: array sequencer and line state of the L1 data cache.
//
// Function: the valid, dirty and pseudo-LRU flops; one array operation at a time: the
//   install of a ready MSHR (victim: lowest invalid way, else pseudo-LRU, never the line an
//   LR holds; a dirty victim is read in R1 and captured into the write-back buffer in R2,
//   where the MSHR's line and the set's tag word are written, and a valid victim's line
//   address is sent as an eviction notice), the notify of an MSHR whose refill failed, the
//   eviction of a dirty line for the fence.i sweep (read in R1, captured in R2, made clean),
//   and the flush of a compare-and-set's line (if the way still holds it in R2: a dirty copy
//   captured, the line invalidated, an eviction notice).
//   The start conditions keep stores, atomic operations and write-backs consistent with
//   the line being replaced (see the D-cache chapter, "Array sequencer" and "Hazards").
// Latency: an operation taken in cycle t (S_IDLE) starts from S_WAIT, at the earliest in
//   t+1, with its candidate in registers; one that starts in cycle s has R1 in s+1 and R2
//   in s+2.
// Handshakes: seq_take to the MSHR file; the write-back capture needs a free entry, which
//   the start conditions guarantee.
module wh_dcache_seq #(
  parameter int unsigned WAYS = 8,
  parameter int unsigned SETS = 64,
  parameter int unsigned TAG_BITS = 28,
  parameter int unsigned NM = 8,
  parameter int unsigned NWB = 4,
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = wh_dcache_pkg::BANK_BITS,
  localparam int unsigned IDX_BITS = (NM > 1) ? $clog2(NM) : 1
) (
  input  logic                          clk,
  input  logic                          rst_n,
  // MSHR file
  input  logic                          rdy_valid,
  input  logic [IDX_BITS-1:0]           rdy_idx,
  input  wh_core_pkg::line_addr_t       rdy_line,
  input  logic                          rdy_err,
  output logic                          seq_take,
  output logic                          seq_r1,
  output logic [IDX_BITS-1:0]           inst_idx,
  input  wh_dcache_pkg::bank_words_t    inst_data,
  input  logic                          inst_dirty,
  // Start conditions: store pipeline, auxiliary engine, write-back buffer
  input  logic                          st1_valid,
  input  logic                          st1_hit,
  input  logic [SET_BITS-1:0]           st1_set,
  input  logic [WAY_BITS-1:0]           st1_way,
  input  wh_core_pkg::line_addr_t       st1_line,
  input  logic [wh_dcache_pkg::STB_DEPTH-1:0] stb_write,
  input  logic [SET_BITS-1:0]           stb_set[wh_dcache_pkg::STB_DEPTH],
  input  logic [WAY_BITS-1:0]           stb_way[wh_dcache_pkg::STB_DEPTH],
  input  logic                          wr_valid,
  input  logic [SET_BITS-1:0]           wr_set,
  input  logic [WAY_BITS-1:0]           wr_way,
  input  logic                          aux_atomic_busy,
  input  logic                          resv_hold,     // line held after an LR
  input  logic [SET_BITS-1:0]           resv_set,
  input  logic [WAY_BITS-1:0]           resv_way,
  input  logic                          wbb_free_avail,
  input  logic [NWB-1:0]                wbb_valid,
  input  logic [SET_BITS-1:0]           wbb_set[NWB],
  input  logic [WAY_BITS-1:0]           wbb_way[NWB],
  // Sequencer activity seen by the other users
  output logic                          seq_go,        // R1 next cycle
  output logic                          seq_active,    // S_WAIT, S_R1 or S_R2
  output logic                          seq_arr,       // S_R1 or S_R2
  output logic                          seq_idle,
  output logic                          seq_bank_busy, // all banks taken this cycle
  output logic                          seq_tl_busy,   // load tag copy written this cycle
  // Arrays
  output logic                          ts_rd_en,
  output logic [SET_BITS-1:0]           ts_rd_set,
  input  logic [WAYS-1:0][TAG_BITS-1:0] ts_tags,
  output logic                          ln_rd_en,
  output logic                          ln_wr_en,
  output logic [SET_BITS-1:0]           ln_set,
  output logic [WAY_BITS-1:0]           ln_way,
  output wh_dcache_pkg::bank_words_t    ln_wr_line,
  input  wh_dcache_pkg::bank_words_t    ln_rd_line,
  output logic                          tag_wr_en,
  output logic [SET_BITS-1:0]           tag_wr_set,
  output logic [WAYS-1:0][TAG_BITS-1:0] tag_wr_tags,
  // Write-back buffer capture (R2)
  output logic                          cap_valid,
  output wh_core_pkg::line_addr_t       cap_line,
  output logic [SET_BITS-1:0]           cap_set,
  output logic [WAY_BITS-1:0]           cap_way,
  output wh_dcache_pkg::bank_words_t    cap_data,
  // Line state
  output logic [SETS-1:0][WAYS-1:0]     valid_q,
  output logic [SETS-1:0][WAYS-1:0]     dirty_q,
  input  logic                          dirty_st_en,   // store WR
  input  logic [SET_BITS-1:0]           dirty_st_set,
  input  logic [WAY_BITS-1:0]           dirty_st_way,
  input  logic                          dirty_aux_en,  // atomic write
  input  logic [SET_BITS-1:0]           dirty_aux_set,
  input  logic [WAY_BITS-1:0]           dirty_aux_way,
  input  logic                          touch_st_en,   // ST1 hit
  input  logic [SET_BITS-1:0]           touch_st_set,
  input  logic [WAY_BITS-1:0]           touch_st_way,
  input  logic                          touch_ld_en,   // P4 hit
  input  logic [SET_BITS-1:0]           touch_ld_set,
  input  logic [WAY_BITS-1:0]           touch_ld_way,
  // Flush of a compare-and-set's line (auxiliary engine); flush_done in its R2
  input  logic                          flush_req,
  input  logic [SET_BITS-1:0]           flush_set,
  input  logic [WAY_BITS-1:0]           flush_way,
  input  wh_core_pkg::line_addr_t       flush_line,
  output logic                          flush_done,
  // fence.i sweep
  input  logic                          clean_req,
  output logic                          any_dirty,
  output logic                          evict_capture, // perf: a line captured this cycle
  // Line being replaced: an install starting in this cycle, or in R1 or R2
  output logic                          repl_valid,
  output logic [SET_BITS-1:0]           repl_set,
  output logic [WAY_BITS-1:0]           repl_way,
  // Eviction notice: a valid line replaced by an install (registered, the cycle after R2)
  output logic                          evict_valid,
  output wh_core_pkg::line_addr_t       evict_line
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  localparam int unsigned TAG_LSB = LINE_OFFSET_BITS + SET_BITS;
  localparam int unsigned WAY_IDX_BITS = $clog2(WAYS);

  // The victim redirect away from a held line takes the other way of its pair
  if (WAYS < 2 || (WAYS & (WAYS - 1)) != 0) begin : g_check_ways
    $fatal(1, "wh_dcache_seq: WAYS must be a power of two of at least 2");
  end

  seq_state_e state_q;
  logic op_evict_q;              // the operation is a sweep eviction
  logic op_flush_q;              // the operation is a compare-and-set's flush
  logic [SET_BITS-1:0] set_q;
  logic [WAY_BITS-1:0] way_q;
  line_addr_t line_q;
  logic [IDX_BITS-1:0] idx_q;
  logic vict_dirty_q;            // R1/R2: the victim is valid and dirty
  logic [SET_BITS-1:0] sweep_set_q;
  plru_t plru_q[SETS];

  // Candidate operation of this cycle
  logic cand_valid;
  logic cand_evict;
  logic cand_flush;
  logic [SET_BITS-1:0] cand_set;
  logic [WAY_BITS-1:0] cand_way;
  line_addr_t cand_line;
  logic cand_vict_dirty;
  logic [SET_BITS-1:0] take_set;
  line_addr_t take_line;
  logic take_err;
  logic take_install;
  logic take_evict;
  logic take_flush;
  logic sweep_has_dirty;
  logic [WAY_BITS-1:0] sweep_way;
  logic [WAY_BITS-1:0] inst_victim;
  logic [SET_BITS-1:0] rdy_set;
  logic cond_ok;
  logic [WAY_IDX_BITS-1:0] cand_way_idx;
  logic [WAY_IDX_BITS-1:0] way_idx_q;

  assign rdy_set = rdy_line[LINE_OFFSET_BITS+:SET_BITS];

  // ---------------------------------------------------------------------------
  // Victim of an install and way of a sweep eviction
  // ---------------------------------------------------------------------------
  // A line held after an LR is never the victim: the other way of its pseudo-LRU pair is
  // taken instead (an invalid way is never the held line, which is valid)
  always_comb begin : p_victim
    logic [SET_BITS-1:0] s;
    logic found;
    s = set_q;
    inst_victim = plru_victim(plru_q[s], WAYS);
    found = 1'b0;
    for (int unsigned v = 0; v < WAYS; v++) begin
      if (!found && !valid_q[s][v]) begin
        inst_victim = WAY_BITS'(v);
        found = 1'b1;
      end
    end
    if (resv_hold && s == resv_set && inst_victim == resv_way) begin
      inst_victim[0] = !inst_victim[0];
    end
  end

  always_comb begin : p_sweep_way
    sweep_has_dirty = 1'b0;
    sweep_way = '0;
    for (int v = WAYS - 1; v >= 0; v--) begin
      if (dirty_q[sweep_set_q][v] && valid_q[sweep_set_q][v]) begin
        sweep_has_dirty = 1'b1;
        sweep_way = WAY_BITS'(v);
      end
    end
  end

  // In S_IDLE: a ready MSHR first (install or notify), then a flush, else the sweep,
  // taken into S_WAIT with its set and line (and the way of a flush or sweep) in registers
  always_comb begin : p_take
    take_err = 1'b0;
    take_install = 1'b0;
    take_evict = 1'b0;
    take_flush = 1'b0;
    take_set = rdy_set;
    take_line = rdy_line;
    if (state_q == S_IDLE) begin
      if (rdy_valid) begin
        take_err = rdy_err;
        take_install = !rdy_err;
      end else if (flush_req) begin
        take_flush = 1'b1;
        take_set = flush_set;
        take_line = flush_line;
      end else if (clean_req && sweep_has_dirty) begin
        take_evict = 1'b1;
        take_set = sweep_set_q;
      end
    end
  end

  // The candidate is the operation held in S_WAIT, with the victim of this cycle: it is
  // built from registers only. The start (seq_go) blocks the store pipeline's bank read
  // and acceptance and takes the banks from the load pipeline in its own cycle, so no
  // MSHR lookup or bus beat may reach it, not even through a multiplexer that a state
  // test would make inactive (the timing is structural).
  always_comb begin : p_candidate
    cand_valid = (state_q == S_WAIT);
    cand_evict = op_evict_q;
    cand_flush = op_flush_q;
    cand_set = set_q;
    cand_way = (op_evict_q || op_flush_q) ? way_q : inst_victim;
    cand_line = line_q;
    cand_way_idx = cand_way[WAY_IDX_BITS-1:0];
    cand_vict_dirty = cand_evict || (valid_q[cand_set][cand_way_idx] &&
                                      dirty_q[cand_set][cand_way_idx]);
  end

  // ---------------------------------------------------------------------------
  // Start conditions
  // ---------------------------------------------------------------------------
  always_comb begin : p_cond
    logic ok;
    ok = 1'b1;
    // ST1: a store that hit the victim, or a miss of the line being installed
    if (st1_valid && st1_hit && st1_set == cand_set && st1_way == cand_way) ok = 1'b0;
    if (st1_valid && !st1_hit && !cand_evict && st1_line == cand_line) ok = 1'b0;
    // Store buffer write entries and WR on the victim
    for (int unsigned i = 0; i < STB_DEPTH; i++) begin
      if (stb_write[i] && stb_set[i] == cand_set && stb_way[i] == cand_way) ok = 1'b0;
    end
    if (wr_valid && wr_set == cand_set && wr_way == cand_way) ok = 1'b0;
    // An atomic read-modify-write between its read and its write
    if (aux_atomic_busy) ok = 1'b0;
    // A write-back needs a free entry and no write-back of the same place on the bus
    if (cand_vict_dirty) begin
      if (!wbb_free_avail) ok = 1'b0;
      for (int unsigned e = 0; e < NWB; e++) begin
        if (wbb_valid[e] && wbb_set[e] == cand_set && wbb_way[e] == cand_way) ok = 1'b0;
      end
    end
    cond_ok = ok;
  end

  assign seq_go = cand_valid && cond_ok;

  // The line an install replaces, from its start to its tag write (a sweep eviction keeps
  // its line); an LR that hits it is not taken as a hit (the auxiliary engine retries it)
  logic repl_arr;

  assign repl_arr = ((state_q == S_R1) || (state_q == S_R2)) && !op_evict_q && !op_flush_q;
  assign repl_valid = repl_arr || (seq_go && !cand_evict && !cand_flush);
  assign repl_set = repl_arr ? set_q : cand_set;
  assign repl_way = repl_arr ? way_q : cand_way;
  assign seq_take = take_err || take_install;
  assign seq_active = (state_q != S_IDLE);
  assign seq_idle = (state_q == S_IDLE);
  assign seq_arr = (state_q == S_R1) || (state_q == S_R2);
  assign seq_r1 = (state_q == S_R1) && !op_evict_q && !op_flush_q;
  assign inst_idx = idx_q;
  assign way_idx_q = way_q[WAY_IDX_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Array accesses
  // ---------------------------------------------------------------------------
  assign ts_rd_en = (state_q == S_R1);
  assign ts_rd_set = set_q;
  assign ln_rd_en = (state_q == S_R1) && vict_dirty_q;
  assign ln_wr_en = (state_q == S_R2) && !op_evict_q && !op_flush_q;
  assign ln_set = set_q;
  assign ln_way = way_q;
  assign ln_wr_line = inst_data;
  assign tag_wr_en = ln_wr_en;
  assign tag_wr_set = set_q;
  assign seq_bank_busy = ln_rd_en || ln_wr_en;
  assign seq_tl_busy = tag_wr_en;

  always_comb begin : p_tag_word
    tag_wr_tags = ts_tags;
    tag_wr_tags[way_idx_q] = line_q[PADDR_BITS-1:TAG_LSB];
  end

  // A flush acts only if the way still holds its line (an install may have replaced it
  // since the compare-and-set's lookup; that install wrote the line back)
  logic flush_match;
  logic flush_inval;

  assign flush_match = valid_q[set_q][way_idx_q] &&
      (ts_tags[way_idx_q] == line_q[PADDR_BITS-1:TAG_LSB]);
  assign flush_inval = (state_q == S_R2) && op_flush_q && flush_match;
  assign flush_done = (state_q == S_R2) && op_flush_q;

  assign cap_valid = (state_q == S_R2) && vict_dirty_q && (!op_flush_q || flush_match);
  assign cap_line = {ts_tags[way_idx_q], set_q};
  assign cap_set = set_q;
  assign cap_way = way_q;
  assign cap_data = ln_rd_line;
  assign evict_capture = cap_valid;

  // Eviction notice of a valid line replaced in R2 (its tag from the tag copy read in R1)
  logic evict_valid_q;
  line_addr_t evict_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_valid_q <= 1'b0;
    end else begin
      evict_valid_q <= (ln_wr_en && valid_q[set_q][way_idx_q]) || flush_inval;
    end
  end

  always_ff @(posedge clk) begin
    if (ln_wr_en || flush_inval) begin
      evict_line_q <= {ts_tags[way_idx_q], set_q};
    end
  end

  assign evict_valid = evict_valid_q;
  assign evict_line = evict_line_q;

  // ---------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      op_evict_q <= 1'b0;
      op_flush_q <= 1'b0;
      vict_dirty_q <= 1'b0;
      sweep_set_q <= '0;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (take_install || take_evict || take_flush) begin
            op_evict_q <= take_evict;
            op_flush_q <= take_flush;
            state_q <= S_WAIT;
          end else if (clean_req && !rdy_valid) begin
            sweep_set_q <= sweep_set_q + 1'b1;
          end
        end
        S_WAIT: begin
          if (seq_go) state_q <= S_R1;
        end
        S_R1: state_q <= S_R2;
        S_R2: state_q <= S_IDLE;
        default: state_q <= S_IDLE;
      endcase
      if (seq_go) begin
        vict_dirty_q <= cand_vict_dirty;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_IDLE && (take_install || take_evict || take_flush)) begin
      set_q <= take_set;
      line_q <= take_line;
      idx_q <= rdy_idx;
    end
    if (seq_go) begin
      way_q <= cand_way;
    end else if (state_q == S_IDLE && take_evict) begin
      way_q <= sweep_way;
    end else if (state_q == S_IDLE && take_flush) begin
      way_q <= flush_way;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid, dirty and pseudo-LRU flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      dirty_q <= '0;
      for (int unsigned s = 0; s < SETS; s++) plru_q[s] <= '0;
    end else begin
      for (int unsigned s = 0; s < SETS; s++) begin
        plru_t p;
        p = plru_q[s];
        if (touch_st_en && touch_st_set == SET_BITS'(s)) p = plru_touch(p, touch_st_way, WAYS);
        if (touch_ld_en && touch_ld_set == SET_BITS'(s)) p = plru_touch(p, touch_ld_way, WAYS);
        if (ln_wr_en && set_q == SET_BITS'(s)) p = plru_touch(p, way_q, WAYS);
        plru_q[s] <= p;
        for (int unsigned v = 0; v < WAYS; v++) begin
          logic d;
          d = dirty_q[s][v];
          if (state_q == S_R2 && set_q == SET_BITS'(s) && way_q == WAY_BITS'(v)) begin
            if (op_flush_q) d = d && !flush_match;
            else d = op_evict_q ? 1'b0 : inst_dirty;
          end
          if (dirty_st_en && dirty_st_set == SET_BITS'(s) && dirty_st_way == WAY_BITS'(v)) begin
            d = 1'b1;
          end
          if (dirty_aux_en && dirty_aux_set == SET_BITS'(s) && dirty_aux_way == WAY_BITS'(v)) begin
            d = 1'b1;
          end
          dirty_q[s][v] <= d;
          if (ln_wr_en && set_q == SET_BITS'(s) && way_q == WAY_BITS'(v)) begin
            valid_q[s][v] <= 1'b1;
          end else if (flush_inval && set_q == SET_BITS'(s) && way_q == WAY_BITS'(v)) begin
            valid_q[s][v] <= 1'b0;
          end
        end
      end
    end
  end

  assign any_dirty = |dirty_q;

endmodule
