// wh_dcache_store: committed-store drain of the L1 data cache.
//
// Function: ST0 accepts one store a cycle and reads the store tag copy; ST1 compares the
//   tags (the result is kept while ST1 holds); a hit goes to the store buffer as a write
//   entry, a miss merges its bytes into an MSHR (held or allocated) and leaves a token in
//   the store buffer. The head write entry reads its bank in RD (yielding to the load
//   pipeline, at most STORE_YIELD_MAX cycles in a row; WR's value is forwarded for the same
//   doubleword) and WR merges the bytes into the doubleword and writes it. done pulses for
//   WR and for a token at the head, in request order.
// Latency: a hit accepted in t is written with done in t+3 at the earliest; a miss gives
//   done in t+2 at the earliest. Throughput one store a cycle.
// Handshakes: st_i.req_valid/req_ready; req_ready depends on flops only.
module wh_dcache_store #(
  parameter int unsigned WAYS = 8,
  parameter int unsigned SETS = 64,
  parameter int unsigned TAG_BITS = 28,
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = wh_dcache_pkg::BANK_BITS
) (
  input  logic                          clk,
  input  logic                          rst_n,
  // LSU store drain
  wh_dcache_st_if.dcache                st_i,
  // Blocks ST0: sequencer busy or starting, atomic operation held
  input  logic                          st0_block,
  // Store tag copy
  output logic                          ts_rd_en,
  output logic [SET_BITS-1:0]           ts_rd_set,
  input  logic [WAYS-1:0][TAG_BITS-1:0] ts_tags,
  input  logic [SETS-1:0][WAYS-1:0]     valid_q,
  // MSHR port A
  output wh_core_pkg::line_addr_t       a_line,
  input  logic                          a_can,
  output logic                          a_valid,
  output logic [2:0]                    a_word,
  output logic [63:0]                   a_data,
  output logic [7:0]                    a_mask,
  // Bank access: RD read, WR write
  input  logic                          seq_arr,       // sequencer R1 or R2 this cycle
  input  logic                          seq_go,        // sequencer starts this cycle
  input  logic [wh_dcache_pkg::BANKS-1:0] p3_need,     // banks the P3 access reads
  output logic                          dw_rd_en,
  output logic [SET_BITS-1:0]           dw_rd_set,
  output logic [WAY_BITS-1:0]           dw_rd_way,
  output logic [2:0]                    dw_rd_word,
  input  logic [63:0]                   dw_rd_data,
  output logic                          dw_wr_en,
  output logic [SET_BITS-1:0]           dw_wr_set,
  output logic [WAY_BITS-1:0]           dw_wr_way,
  output logic [2:0]                    dw_wr_word,
  output logic [63:0]                   dw_wr_data,
  output logic [wh_dcache_pkg::BANKS-1:0] fixed_banks, // WR write, or a starved RD
  // Pseudo-LRU touch of a hit
  output logic                          touch_en,
  output logic [SET_BITS-1:0]           touch_set,
  output logic [WAY_BITS-1:0]           touch_way,
  // State seen by the sequencer and the auxiliary engine
  output logic                          st1_valid,
  output logic                          st1_hit,
  output logic [SET_BITS-1:0]           st1_set,
  output logic [WAY_BITS-1:0]           st1_way,
  output wh_core_pkg::line_addr_t       st1_line,
  output logic [wh_dcache_pkg::STB_DEPTH-1:0] stb_write,
  output logic [SET_BITS-1:0]           stb_set[wh_dcache_pkg::STB_DEPTH],
  output logic [WAY_BITS-1:0]           stb_way[wh_dcache_pkg::STB_DEPTH],
  output logic                          wr_valid,
  output logic [SET_BITS-1:0]           wr_set,
  output logic [WAY_BITS-1:0]           wr_way,
  output logic                          pipe_empty
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  localparam int unsigned TAG_LSB = LINE_OFFSET_BITS + SET_BITS;
  localparam int unsigned STB_PTR_BITS = (STB_DEPTH > 1) ? $clog2(STB_DEPTH) : 1;
  localparam int unsigned YIELD_BITS = $clog2(STORE_YIELD_MAX + 1);

  typedef struct packed {
    logic write;                 // 1: hit, write entry; 0: token of a merged miss
    logic [SET_BITS-1:0] set;
    logic [WAY_BITS-1:0] way;
    logic [2:0] word;
    logic [63:0] data;
    logic [7:0] mask;
  } stb_entry_t;

  // ST1
  logic st1_valid_q;
  logic st1_first_q;
  paddr_t st1_paddr_q;
  logic [63:0] st1_data_q;
  logic [7:0] st1_mask_q;
  logic [WAYS-1:0] st1_hitvec_q;
  logic [WAYS-1:0] st1_hitvec;
  logic st1_move;
  logic st0_take;
  // Store buffer
  stb_entry_t stb_q[STB_DEPTH];
  logic [STB_DEPTH-1:0] stb_valid_q;
  logic [STB_PTR_BITS-1:0] stb_head_q;
  logic [STB_PTR_BITS-1:0] stb_tail_q;
  logic stb_room;
  logic stb_push;
  logic stb_pop;
  stb_entry_t stb_head;
  stb_entry_t stb_new;
  // RD and WR
  logic [YIELD_BITS-1:0] yield_q;
  logic rd_want;
  logic rd_block;
  logic rd_starved;
  logic rd_issue;
  logic rd_same_dw;
  logic [BANK_BITS-1:0] rd_bank;
  logic token_pop;
  logic wr_valid_q;
  stb_entry_t wr_q;
  logic wr_fwd_q;
  logic [63:0] wr_fwd_data_q;
  logic [63:0] wr_merged;
  logic [BANK_BITS-1:0] wr_bank;

  // ---------------------------------------------------------------------------
  // ST0: accept, store tag copy read
  // ---------------------------------------------------------------------------
  assign st_i.req_ready = !st0_block && (!st1_valid_q || st1_move);
  assign st0_take = st_i.req_valid && st_i.req_ready;
  assign ts_rd_en = st0_take;
  assign ts_rd_set = st_i.req_paddr[LINE_OFFSET_BITS+:SET_BITS];

  // ---------------------------------------------------------------------------
  // ST1: compare (kept while ST1 holds), move to the store buffer / MSHR
  // ---------------------------------------------------------------------------
  assign st1_set = st1_paddr_q[LINE_OFFSET_BITS+:SET_BITS];
  assign st1_line = st1_paddr_q[PADDR_BITS-1:LINE_OFFSET_BITS];

  always_comb begin : p_st1_compare
    for (int unsigned v = 0; v < WAYS; v++) begin
      st1_hitvec[v] = st1_first_q ?
          (valid_q[st1_set][v] && ts_tags[v] == st1_paddr_q[PADDR_BITS-1:TAG_LSB]) :
          st1_hitvec_q[v];
    end
  end

  always_comb begin : p_st1_way
    st1_way = '0;
    for (int unsigned v = 0; v < WAYS; v++) begin
      if (st1_hitvec[v]) st1_way = WAY_BITS'(v);
    end
  end

  assign st1_valid = st1_valid_q;
  assign st1_hit = |st1_hitvec;
  assign st1_move = st1_valid_q && stb_room && (st1_hit || a_can);

  assign a_line = st1_line;
  assign a_valid = st1_move && !st1_hit;
  assign a_word = st1_paddr_q[5:3];
  assign a_data = st1_data_q;
  assign a_mask = st1_mask_q;

  assign touch_en = st1_move && st1_hit;
  assign touch_set = st1_set;
  assign touch_way = st1_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st1_valid_q <= 1'b0;
      st1_first_q <= 1'b0;
    end else begin
      if (st0_take) begin
        st1_valid_q <= 1'b1;
        st1_first_q <= 1'b1;
      end else begin
        if (st1_move) st1_valid_q <= 1'b0;
        st1_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (st0_take) begin
      st1_paddr_q <= st_i.req_paddr;
      st1_data_q <= st_i.req_data;
      st1_mask_q <= st_i.req_mask;
    end
    if (st1_first_q) begin
      st1_hitvec_q <= st1_hitvec;
    end
  end

  // ---------------------------------------------------------------------------
  // Store buffer (in order)
  // ---------------------------------------------------------------------------
  assign stb_room = !stb_valid_q[stb_tail_q];
  assign stb_push = st1_move;
  assign stb_head = stb_q[stb_head_q];
  assign stb_new = '{
      write: st1_hit,
      set: st1_set,
      way: st1_way,
      word: st1_paddr_q[5:3],
      data: st1_data_q,
      mask: st1_mask_q
  };

  always_comb begin : p_stb_view
    for (int unsigned i = 0; i < STB_DEPTH; i++) begin
      stb_write[i] = stb_valid_q[i] && stb_q[i].write;
      stb_set[i] = stb_q[i].set;
      stb_way[i] = stb_q[i].way;
    end
  end

  // ---------------------------------------------------------------------------
  // RD: bank read of the head write entry; token pop
  // ---------------------------------------------------------------------------
  assign rd_want = stb_valid_q[stb_head_q] && stb_head.write;
  assign rd_bank = bank_of(stb_head.word, stb_head.way);
  assign wr_bank = bank_of(wr_q.word, wr_q.way);
  assign rd_same_dw = wr_valid_q && (wr_q.set == stb_head.set) && (wr_q.way == stb_head.way) &&
      (wr_q.word == stb_head.word);
  // No read in a sequencer array cycle or start cycle (WR must be empty in R1 and R2), nor
  // while WR writes another word of the same bank
  assign rd_block = seq_arr || seq_go || (wr_valid_q && !rd_same_dw && (wr_bank == rd_bank));
  assign rd_starved = (32'(yield_q) >= STORE_YIELD_MAX);
  assign rd_issue = rd_want && !rd_block && (rd_starved || rd_same_dw || !p3_need[rd_bank]);
  assign token_pop = stb_valid_q[stb_head_q] && !stb_head.write && !wr_valid_q;
  assign stb_pop = rd_issue || token_pop;

  assign dw_rd_en = rd_issue && !rd_same_dw;
  assign dw_rd_set = stb_head.set;
  assign dw_rd_way = stb_head.way;
  assign dw_rd_word = stb_head.word;

  always_comb begin : p_fixed_banks
    fixed_banks = '0;
    if (wr_valid_q) fixed_banks[wr_bank] = 1'b1;
    if (rd_want && !rd_block && rd_starved && !rd_same_dw) fixed_banks[rd_bank] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stb_valid_q <= '0;
      stb_head_q <= '0;
      stb_tail_q <= '0;
      yield_q <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      if (stb_push) begin
        stb_valid_q[stb_tail_q] <= 1'b1;
        stb_tail_q <= (32'(stb_tail_q) == STB_DEPTH - 1) ? '0 : stb_tail_q + 1'b1;
      end
      if (stb_pop) begin
        stb_valid_q[stb_head_q] <= 1'b0;
        stb_head_q <= (32'(stb_head_q) == STB_DEPTH - 1) ? '0 : stb_head_q + 1'b1;
      end
      if (rd_issue || !rd_want || rd_block) begin
        yield_q <= '0;
      end else if (!rd_starved) begin
        yield_q <= yield_q + 1'b1;
      end
      wr_valid_q <= rd_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (stb_push) begin
      stb_q[stb_tail_q] <= stb_new;
    end
    if (rd_issue) begin
      wr_q <= stb_head;
      wr_fwd_q <= rd_same_dw;
      wr_fwd_data_q <= wr_merged;
    end
  end

  // ---------------------------------------------------------------------------
  // WR: merge and write, done
  // ---------------------------------------------------------------------------
  assign wr_merged = merge_bytes(wr_fwd_q ? wr_fwd_data_q : dw_rd_data, wr_q.data, wr_q.mask);
  assign dw_wr_en = wr_valid_q;
  assign dw_wr_set = wr_q.set;
  assign dw_wr_way = wr_q.way;
  assign dw_wr_word = wr_q.word;
  assign dw_wr_data = wr_merged;
  assign wr_valid = wr_valid_q;
  assign wr_set = wr_q.set;
  assign wr_way = wr_q.way;

  assign st_i.done = wr_valid_q || token_pop;

  // The drain's address is doubleword aligned; WR holds only write entries
  (* unused *) logic unused_st_bits;
  assign unused_st_bits = ^{st1_paddr_q[2:0], wr_q.write};
  assign pipe_empty = !st1_valid_q && (stb_valid_q == '0) && !wr_valid_q;

endmodule
