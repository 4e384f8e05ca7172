// wh_dcache: L1 data cache, 32 KiB 8-way (vision-host), write-back, write-allocate, VIPT.
//
// Function: word-skewed data banks and two tag copies (wh_dcache_arrays); the load pipeline
//   P3/P4 shared by LSU loads, page walkers and cacheable head accesses (wh_dcache_load,
//   wh_dcache_aux with the AMO ALU); the committed-store drain with read-modify-write
//   (wh_dcache_store); non-blocking misses with secondary-miss and store merging
//   (wh_dcache_mshr); installs, victim write-backs and the fence.i clean (wh_dcache_seq);
//   the write-back buffer and write channel (wh_dcache_wbb); uncached accesses
//   and the page walkers' compare-and-set at memory as an AXI exclusive pair (wh_dcache_io).
//   This module routes the bus port: read requests (uncached first, then MSHRs, id = MSHR
//   index or UNC_ID), beats and write responses by id; it reports imprecise bus errors and
//   drives the performance record.
// Latency: load answer in S+4; store done in t+3 (hit) or t+2 (miss) after acceptance;
//   PTE read hit answered 3 cycles after acceptance; see the D-cache chapter.
// Handshakes: interfaces of rtl/if; ld_i has no back-pressure; flush_i.valid is not used
//   (committed work completes); dcache_clean_done is registered and falls the cycle after
//   dcache_clean_req.
module wh_dcache #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input  logic                    clk,
  input  logic                    rst_n,
  // LSU load pipeline (S+3 request, S+4 answer)
  wh_dcache_ld_if.dcache          ld_i,
  // Committed-store drain
  wh_dcache_st_if.dcache          st_i,
  // AMO, LR, SC and uncached accesses at the ROB head
  wh_dcache_head_if.dcache        head_i,
  // Page walkers (PTE reads, A/D update by compare-and-set at memory)
  wh_ptw_if.dcache                ptw_i,
  // dcache_clean_req/done for fence.i
  wh_flush_if.dcache              flush_i,
  // Bus interface unit (ID_BITS = 4)
  wh_mem_if.requester             mem_o,
  // Effective privilege of loads and stores (AxPROT bit 0 of the bus accesses)
  wh_csr_status_if.sink           csr_i,
  // Performance events
  wh_perf_if.dcache_src           perf_o,
  // Imprecise bus errors (mwhbuserr)
  output logic                    bus_err_valid,
  output logic                    bus_err_refill,
  output wh_core_pkg::line_addr_t bus_err_line
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  localparam int unsigned WAYS = CFG.dcache_ways;
  localparam int unsigned SETS = CFG.dcache_bytes / (CFG.dcache_ways * LINE_BYTES);
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = BANK_BITS;
  localparam int unsigned TAG_BITS = PADDR_BITS - LINE_OFFSET_BITS - SET_BITS;
  localparam int unsigned NM = CFG.dcache_mshrs;
  localparam int unsigned NWB = CFG.dcache_wb_entries;
  localparam int unsigned IDX_BITS = (NM > 1) ? $clog2(NM) : 1;
  localparam int unsigned ID_BITS = mem_o.ID_BITS;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_dcache: configuration record fails cfg_check");
  end
  if (WAYS < 2 || WAYS > BANKS || (WAYS & (WAYS - 1)) != 0) begin : g_check_ways
    $fatal(1, "wh_dcache: dcache_ways must be a power of two from 2 to 8");
  end
  if (SETS < 2) begin : g_check_sets
    $fatal(1, "wh_dcache: a way must hold at least 2 lines");
  end
  if (NM > UNC_ID) begin : g_check_mshrs
    $fatal(1, "wh_dcache: at most 8 MSHRs (read ids below UNC_ID)");
  end
  if (NWB < 1 || NWB > UNC_ID) begin : g_check_wbb
    $fatal(1, "wh_dcache: 1 to 8 write-back buffer entries");
  end
  if (ID_BITS < 4) begin : g_check_ids
    $fatal(1, "wh_dcache: mem_o needs ID_BITS of at least 4");
  end

  // Arrays
  logic ld_rd_en;
  logic [SET_BITS-1:0] ld_rd_set;
  logic [2:0] ld_rd_word;
  logic [WAYS-1:0][TAG_BITS-1:0] ld_tags;
  logic [WAYS-1:0][63:0] ld_way_word;
  logic ts_rd_en;
  logic [SET_BITS-1:0] ts_rd_set;
  logic [WAYS-1:0][TAG_BITS-1:0] ts_tags;
  logic tag_wr_en;
  logic [SET_BITS-1:0] tag_wr_set;
  logic [WAYS-1:0][TAG_BITS-1:0] tag_wr_tags;
  logic ln_rd_en;
  logic ln_wr_en;
  logic [SET_BITS-1:0] ln_set;
  logic [WAY_BITS-1:0] ln_way;
  bank_words_t ln_wr_line;
  bank_words_t ln_rd_line;
  logic dw_rd_en;
  logic [SET_BITS-1:0] dw_rd_set;
  logic [WAY_BITS-1:0] dw_rd_way;
  logic [2:0] dw_rd_word;
  logic [63:0] dw_rd_data;
  logic dw_wr_en;
  logic [SET_BITS-1:0] dw_wr_set;
  logic [WAY_BITS-1:0] dw_wr_way;
  logic [2:0] dw_wr_word;
  logic [63:0] dw_wr_data;
  // Line state
  logic [SETS-1:0][WAYS-1:0] valid_q;
  logic any_dirty;
  // Load pipeline
  logic aux_req;
  logic aux_bump_ok;
  paddr_t aux_paddr;
  logic aux_grant;
  logic [BANKS-1:0] p3_need;
  logic [BANKS-1:0] fixed_banks;
  logic p4_aux;
  logic p4_hit;
  logic [WAY_BITS-1:0] p4_way;
  logic [SET_BITS-1:0] p4_set;
  logic [63:0] p4_data;
  logic p4_wait_mshr;
  logic p4_held;
  logic p4_retry;
  logic [IDX_BITS-1:0] p4_mshr;
  logic p4_err;
  logic touch_ld_en;
  logic [WAY_BITS-1:0] touch_ld_way;
  logic perf_bank_conflict;
  logic perf_load_secondary;
  // Store pipeline
  logic st0_block;
  logic st_ts_rd_en;
  logic [SET_BITS-1:0] st_ts_rd_set;
  logic [BANKS-1:0] st_fixed_banks;
  logic st_dw_wr_en;
  logic [SET_BITS-1:0] st_dw_wr_set;
  logic [WAY_BITS-1:0] st_dw_wr_way;
  logic [2:0] st_dw_wr_word;
  logic [63:0] st_dw_wr_data;
  logic touch_st_en;
  logic [SET_BITS-1:0] touch_st_set;
  logic [WAY_BITS-1:0] touch_st_way;
  logic st1_valid;
  logic st1_hit;
  logic [SET_BITS-1:0] st1_set;
  logic [WAY_BITS-1:0] st1_way;
  line_addr_t st1_line;
  logic [STB_DEPTH-1:0] stb_write;
  logic [SET_BITS-1:0] stb_set[STB_DEPTH];
  logic [WAY_BITS-1:0] stb_way[STB_DEPTH];
  logic wr_valid;
  logic [SET_BITS-1:0] wr_set;
  logic [WAY_BITS-1:0] wr_way;
  logic st_pipe_empty;
  // MSHRs
  line_addr_t a_line;
  logic a_can;
  logic a_valid;
  logic [2:0] a_word;
  logic [63:0] a_data;
  logic [7:0] a_mask;
  logic a_alloc;
  line_addr_t b_line;
  logic b_match;
  logic [IDX_BITS-1:0] b_match_idx;
  logic b_match_writing;
  logic b_err;
  logic b_free;
  logic [IDX_BITS-1:0] b_free_idx;
  logic b_alloc;
  logic [2:0] b_word;
  logic b_buf_hit;
  logic [63:0] b_buf_word;
  logic b_priv;
  logic data_priv;
  logic aux_walk;
  logic wake_valid;
  logic full_wait;
  logic [IDX_BITS-1:0] wake_idx;
  logic [BEAT_BITS-1:0] mshr_rd_beat;
  logic mshr_rd_priv;
  logic mshr_rd_valid;
  logic [IDX_BITS-1:0] mshr_rd_idx;
  line_addr_t mshr_rd_line;
  logic mshr_rd_take;
  logic mshr_rd_shown;
  logic rd_sel_io;
  logic rd_mshr_hold_q;
  logic mshr_beat;
  logic rdy_valid;
  logic [IDX_BITS-1:0] rdy_idx;
  line_addr_t rdy_line;
  logic rdy_err;
  logic seq_take;
  logic seq_r1;
  logic [IDX_BITS-1:0] inst_idx;
  bank_words_t inst_data;
  logic inst_dirty;
  logic refill_valid;
  logic [IDX_BITS-1:0] refill_idx;
  logic lost_store_err;
  line_addr_t lost_store_line;
  logic mshr_all_busy;
  logic mshr_err_hold;
  logic store_bytes_pending;
  // Sequencer
  logic seq_go;
  logic seq_active;
  logic seq_arr;
  logic seq_idle;
  logic seq_bank_busy;
  logic seq_tl_busy;
  logic seq_ts_rd_en;
  logic [SET_BITS-1:0] seq_ts_rd_set;
  logic cap_valid;
  line_addr_t cap_line;
  logic [SET_BITS-1:0] cap_set;
  logic [WAY_BITS-1:0] cap_way;
  bank_words_t cap_data;
  logic evict_capture;
  // Write-back buffer
  logic wbb_free_avail;
  logic wbb_empty;
  logic [NWB-1:0] wbb_valid;
  line_addr_t wbb_line[NWB];
  logic [SET_BITS-1:0] wbb_set[NWB];
  logic [WAY_BITS-1:0] wbb_way[NWB];
  logic [NWB-1:0] wbb_free_now;
  logic wb_err_valid;
  line_addr_t wb_err_line;
  // Auxiliary and uncached engines
  logic aux_head_valid;
  logic aux_head_ready;
  logic aux_resp_valid;
  logic [63:0] aux_resp_rdata;
  logic aux_resp_err;
  logic aux_atomic_held;
  logic aux_atomic_busy;
  logic resv_hold;
  logic flush_req;
  logic [SET_BITS-1:0] flush_set;
  logic [WAY_BITS-1:0] flush_way;
  line_addr_t flush_line;
  logic flush_done;
  logic flush_wb_pending;
  logic cas_block;
  line_addr_t cas_line;
  logic cas_valid;
  logic cas_ready;
  paddr_t cas_paddr;
  logic [63:0] cas_cmp;
  logic [63:0] cas_new;
  logic cas_resp_valid;
  logic [63:0] cas_resp_rdata;
  logic cas_resp_err;
  logic cas_resp_retry;
  logic io_walk;
  logic io_rd_excl;
  logic io_wr_excl;
  logic repl_valid;
  logic [SET_BITS-1:0] repl_set;
  logic [WAY_BITS-1:0] repl_way;
  logic [SET_BITS-1:0] resv_set;
  logic [WAY_BITS-1:0] resv_way;
  logic aux_dw_wr_en;
  logic [SET_BITS-1:0] aux_dw_wr_set;
  logic [WAY_BITS-1:0] aux_dw_wr_way;
  logic [2:0] aux_dw_wr_word;
  logic [63:0] aux_dw_wr_data;
  logic [BANKS-1:0] aux_wr_banks;
  logic io_head_valid;
  logic io_head_ready;
  logic io_resp_valid;
  logic [63:0] io_resp_rdata;
  logic io_resp_err;
  logic io_rd_valid;
  paddr_t io_rd_addr;
  logic [2:0] io_rd_size;
  logic io_rd_take;
  logic io_beat;
  logic io_wr_valid;
  paddr_t io_wr_addr;
  logic [2:0] io_wr_size;
  bus_data_t io_wr_data;
  bus_strb_t io_wr_strb;
  logic io_wr_take;
  logic io_wr_resp_valid;
  logic io_wr_resp_err;
  // Outputs
  logic clean_done_q;
  logic bus_err_valid_q;
  logic bus_err_refill_q;
  line_addr_t bus_err_line_q;
  logic lost_pend_q;
  line_addr_t lost_pend_line_q;
  logic [1:0] miss_pend_q;
  perf_dcache_t perf_q;

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  assign ts_rd_en = seq_ts_rd_en || st_ts_rd_en;
  assign ts_rd_set = seq_ts_rd_en ? seq_ts_rd_set : st_ts_rd_set;
  // The store WR and the atomic write never fall in one cycle (the atomic operation issues
  // with the store pipeline empty and closes ST0)
  assign dw_wr_en = st_dw_wr_en || aux_dw_wr_en;
  assign dw_wr_set = aux_dw_wr_en ? aux_dw_wr_set : st_dw_wr_set;
  assign dw_wr_way = aux_dw_wr_en ? aux_dw_wr_way : st_dw_wr_way;
  assign dw_wr_word = aux_dw_wr_en ? aux_dw_wr_word : st_dw_wr_word;
  assign dw_wr_data = aux_dw_wr_en ? aux_dw_wr_data : st_dw_wr_data;
  assign fixed_banks = st_fixed_banks | aux_wr_banks;

  wh_dcache_arrays #(
      .WAYS    (WAYS),
      .SETS    (SETS),
      .TAG_BITS(TAG_BITS)
  ) u_arrays (
      .clk         (clk),
      .ld_rd_en    (ld_rd_en),
      .ld_rd_set   (ld_rd_set),
      .ld_rd_word  (ld_rd_word),
      .ld_tags     (ld_tags),
      .ld_way_word (ld_way_word),
      .ts_rd_en    (ts_rd_en),
      .ts_rd_set   (ts_rd_set),
      .ts_tags     (ts_tags),
      .tag_wr_en   (tag_wr_en),
      .tag_wr_set  (tag_wr_set),
      .tag_wr_tags (tag_wr_tags),
      .ln_rd_en    (ln_rd_en),
      .ln_wr_en    (ln_wr_en),
      .ln_set      (ln_set),
      .ln_way      (ln_way),
      .ln_wr_line  (ln_wr_line),
      .ln_rd_line  (ln_rd_line),
      .dw_rd_en    (dw_rd_en),
      .dw_rd_set   (dw_rd_set),
      .dw_rd_way   (dw_rd_way),
      .dw_rd_word  (dw_rd_word),
      .dw_rd_data  (dw_rd_data),
      .dw_wr_en    (dw_wr_en),
      .dw_wr_set   (dw_wr_set),
      .dw_wr_way   (dw_wr_way),
      .dw_wr_word  (dw_wr_word),
      .dw_wr_data  (dw_wr_data),
      .bank_use_ln (),
      .bank_use_dww(),
      .bank_use_ld (),
      .bank_use_dwr()
  );

  // ---------------------------------------------------------------------------
  // Load pipeline
  // ---------------------------------------------------------------------------
  wh_dcache_load #(
      .WAYS    (WAYS),
      .SETS    (SETS),
      .TAG_BITS(TAG_BITS),
      .NM      (NM)
  ) u_load (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld_i              (ld_i),
      .aux_req           (aux_req),
      .aux_bump_ok       (aux_bump_ok),
      .aux_paddr         (aux_paddr),
      .aux_grant         (aux_grant),
      .seq_bank_busy     (seq_bank_busy),
      .seq_tl_busy       (seq_tl_busy),
      .fixed_banks       (fixed_banks),
      .p3_need           (p3_need),
      .ld_rd_en          (ld_rd_en),
      .ld_rd_set         (ld_rd_set),
      .ld_rd_word        (ld_rd_word),
      .ld_tags           (ld_tags),
      .ld_way_word       (ld_way_word),
      .valid_q           (valid_q),
      .b_line            (b_line),
      .b_match           (b_match),
      .b_match_idx       (b_match_idx),
      .b_match_writing   (b_match_writing),
      .b_err             (b_err),
      .b_free            (b_free),
      .b_free_idx        (b_free_idx),
      .b_alloc           (b_alloc),
      .b_word            (b_word),
      .b_buf_hit         (b_buf_hit),
      .b_buf_word        (b_buf_word),
      .wake_now          (wake_valid),
      .wake_idx          (wake_idx),
      .refill_now        (refill_valid),
      .err_hold          (mshr_err_hold),
      .full_wait         (full_wait),
      .cas_block         (cas_block),
      .cas_line          (cas_line),
      .p4_aux            (p4_aux),
      .p4_hit            (p4_hit),
      .p4_way            (p4_way),
      .p4_set            (p4_set),
      .p4_data           (p4_data),
      .p4_wait_mshr      (p4_wait_mshr),
      .p4_held           (p4_held),
      .p4_mshr           (p4_mshr),
      .p4_err            (p4_err),
      .p4_retry          (p4_retry),
      .touch_en          (touch_ld_en),
      .touch_way         (touch_ld_way),
      .perf_bank_conflict(perf_bank_conflict),
      .perf_secondary_miss(perf_load_secondary)
  );


  // ---------------------------------------------------------------------------
  // Store drain
  // ---------------------------------------------------------------------------
  assign st0_block = seq_active || seq_go || aux_atomic_held;

  wh_dcache_store #(
      .WAYS    (WAYS),
      .SETS    (SETS),
      .TAG_BITS(TAG_BITS)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .st_i       (st_i),
      .st0_block  (st0_block),
      .ts_rd_en   (st_ts_rd_en),
      .ts_rd_set  (st_ts_rd_set),
      .ts_tags    (ts_tags),
      .valid_q    (valid_q),
      .a_line     (a_line),
      .a_can      (a_can),
      .a_valid    (a_valid),
      .a_word     (a_word),
      .a_data     (a_data),
      .a_mask     (a_mask),
      .seq_arr    (seq_arr),
      .seq_go     (seq_go),
      .p3_need    (p3_need),
      .dw_rd_en   (dw_rd_en),
      .dw_rd_set  (dw_rd_set),
      .dw_rd_way  (dw_rd_way),
      .dw_rd_word (dw_rd_word),
      .dw_rd_data (dw_rd_data),
      .dw_wr_en   (st_dw_wr_en),
      .dw_wr_set  (st_dw_wr_set),
      .dw_wr_way  (st_dw_wr_way),
      .dw_wr_word (st_dw_wr_word),
      .dw_wr_data (st_dw_wr_data),
      .fixed_banks(st_fixed_banks),
      .touch_en   (touch_st_en),
      .touch_set  (touch_st_set),
      .touch_way  (touch_st_way),
      .st1_valid  (st1_valid),
      .st1_hit    (st1_hit),
      .st1_set    (st1_set),
      .st1_way    (st1_way),
      .st1_line   (st1_line),
      .stb_write  (stb_write),
      .stb_set    (stb_set),
      .stb_way    (stb_way),
      .wr_valid   (wr_valid),
      .wr_set     (wr_set),
      .wr_way     (wr_way),
      .pipe_empty (st_pipe_empty)
  );

  // ---------------------------------------------------------------------------
  // MSHRs
  // ---------------------------------------------------------------------------
  // Privilege of a line read (AxPROT bit 0): the MPRV-effective privilege of the load, the
  // head access or the draining store (the status as the access is made); a page walk is
  // privileged
  assign data_priv = csr_i.ld_st_priv != wh_isa_pkg::PRIV_U;
  assign b_priv = (p4_aux && aux_walk) || data_priv;

  assign mshr_beat = mem_o.rd_resp_valid && (32'(mem_o.rd_resp_id) < NM);

  wh_dcache_mshr #(
      .NM (NM),
      .NWB(NWB)
  ) u_mshr (
      .clk                (clk),
      .rst_n              (rst_n),
      .a_line             (a_line),
      .a_can              (a_can),
      .a_valid            (a_valid),
      .a_word             (a_word),
      .a_data             (a_data),
      .a_mask             (a_mask),
      .a_priv             (data_priv),
      .a_alloc            (a_alloc),
      .b_line             (b_line),
      .b_match            (b_match),
      .b_match_idx        (b_match_idx),
      .b_match_writing    (b_match_writing),
      .b_err              (b_err),
      .b_free             (b_free),
      .b_free_idx         (b_free_idx),
      .b_alloc            (b_alloc),
      .b_word             (b_word),
      .b_priv             (b_priv),
      .b_buf_hit          (b_buf_hit),
      .b_buf_word         (b_buf_word),
      .wbb_valid          (wbb_valid),
      .wbb_line           (wbb_line),
      .wbb_free_now       (wbb_free_now),
      .rd_valid           (mshr_rd_valid),
      .rd_idx             (mshr_rd_idx),
      .rd_line            (mshr_rd_line),
      .rd_beat            (mshr_rd_beat),
      .rd_priv            (mshr_rd_priv),
      .rd_take            (mshr_rd_take),
      .rd_shown           (mshr_rd_shown),
      .beat_valid         (mshr_beat),
      .beat_idx           (IDX_BITS'(mem_o.rd_resp_id)),
      .beat_data          (mem_o.rd_resp_data),
      .beat_err           (mem_o.rd_resp_err),
      .beat_last          (mem_o.rd_resp_last),
      .rdy_valid          (rdy_valid),
      .rdy_idx            (rdy_idx),
      .rdy_line           (rdy_line),
      .rdy_err            (rdy_err),
      .seq_take           (seq_take),
      .seq_r1             (seq_r1),
      .inst_idx           (inst_idx),
      .inst_data          (inst_data),
      .inst_dirty         (inst_dirty),
      .refill_valid       (refill_valid),
      .refill_idx         (refill_idx),
      .wake_valid         (wake_valid),
      .wake_idx           (wake_idx),
      .wake_hold          (full_wait),
      .lost_store_err     (lost_store_err),
      .lost_store_line    (lost_store_line),
      .all_busy           (mshr_all_busy),
      .err_hold           (mshr_err_hold),
      .store_bytes_pending(store_bytes_pending),
      .busy_mask          (),
      .line_of            ()
  );

  // ---------------------------------------------------------------------------
  // Array sequencer and line state
  // ---------------------------------------------------------------------------
  wh_dcache_seq #(
      .WAYS    (WAYS),
      .SETS    (SETS),
      .TAG_BITS(TAG_BITS),
      .NM      (NM),
      .NWB     (NWB)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .rdy_valid      (rdy_valid),
      .rdy_idx        (rdy_idx),
      .rdy_line       (rdy_line),
      .rdy_err        (rdy_err),
      .seq_take       (seq_take),
      .seq_r1         (seq_r1),
      .inst_idx       (inst_idx),
      .inst_data      (inst_data),
      .inst_dirty     (inst_dirty),
      .st1_valid      (st1_valid),
      .st1_hit        (st1_hit),
      .st1_set        (st1_set),
      .st1_way        (st1_way),
      .st1_line       (st1_line),
      .stb_write      (stb_write),
      .stb_set        (stb_set),
      .stb_way        (stb_way),
      .wr_valid       (wr_valid),
      .wr_set         (wr_set),
      .wr_way         (wr_way),
      .aux_atomic_busy(aux_atomic_busy),
      .resv_hold      (resv_hold),
      .resv_set       (resv_set),
      .resv_way       (resv_way),
      .wbb_free_avail (wbb_free_avail),
      .wbb_valid      (wbb_valid),
      .wbb_set        (wbb_set),
      .wbb_way        (wbb_way),
      .seq_go         (seq_go),
      .seq_active     (seq_active),
      .seq_arr        (seq_arr),
      .seq_idle       (seq_idle),
      .seq_bank_busy  (seq_bank_busy),
      .seq_tl_busy    (seq_tl_busy),
      .ts_rd_en       (seq_ts_rd_en),
      .ts_rd_set      (seq_ts_rd_set),
      .ts_tags        (ts_tags),
      .ln_rd_en       (ln_rd_en),
      .ln_wr_en       (ln_wr_en),
      .ln_set         (ln_set),
      .ln_way         (ln_way),
      .ln_wr_line     (ln_wr_line),
      .ln_rd_line     (ln_rd_line),
      .tag_wr_en      (tag_wr_en),
      .tag_wr_set     (tag_wr_set),
      .tag_wr_tags    (tag_wr_tags),
      .cap_valid      (cap_valid),
      .cap_line       (cap_line),
      .cap_set        (cap_set),
      .cap_way        (cap_way),
      .cap_data       (cap_data),
      .valid_q        (valid_q),
      .dirty_q        (),
      .dirty_st_en    (st_dw_wr_en),
      .dirty_st_set   (st_dw_wr_set),
      .dirty_st_way   (st_dw_wr_way),
      .dirty_aux_en   (aux_dw_wr_en),
      .dirty_aux_set  (aux_dw_wr_set),
      .dirty_aux_way  (aux_dw_wr_way),
      .touch_st_en    (touch_st_en),
      .touch_st_set   (touch_st_set),
      .touch_st_way   (touch_st_way),
      .touch_ld_en    (touch_ld_en),
      .touch_ld_set   (p4_set),
      .touch_ld_way   (touch_ld_way),
      .flush_req      (flush_req),
      .flush_set      (flush_set),
      .flush_way      (flush_way),
      .flush_line     (flush_line),
      .flush_done     (flush_done),
      .clean_req      (flush_i.dcache_clean_req),
      .any_dirty      (any_dirty),
      .evict_capture  (evict_capture),
      .repl_valid     (repl_valid),
      .repl_set       (repl_set),
      .repl_way       (repl_way),
      .evict_valid    (head_i.evict_valid),
      .evict_line     (head_i.evict_line)
  );

  // ---------------------------------------------------------------------------
  // Write-back buffer and write channel
  // ---------------------------------------------------------------------------
  wh_dcache_wbb #(
      .NWB    (NWB),
      .SETS   (SETS),
      .ID_BITS(ID_BITS)
  ) u_wbb (
      .clk          (clk),
      .rst_n        (rst_n),
      .cap_valid    (cap_valid),
      .cap_line     (cap_line),
      .cap_set      (cap_set),
      .cap_way      (cap_way),
      .cap_data     (cap_data),
      .free_avail   (wbb_free_avail),
      .empty        (wbb_empty),
      .entry_valid  (wbb_valid),
      .entry_line   (wbb_line),
      .entry_set    (wbb_set),
      .entry_way    (wbb_way),
      .free_now     (wbb_free_now),
      .io_wr_valid  (io_wr_valid),
      .io_wr_addr   (io_wr_addr),
      .io_wr_size   (io_wr_size),
      .io_wr_data   (io_wr_data),
      .io_wr_strb   (io_wr_strb),
      .io_wr_take   (io_wr_take),
      .io_resp_valid(io_wr_resp_valid),
      .io_resp_err  (io_wr_resp_err),
      .wr_req_valid (mem_o.wr_req_valid),
      .wr_req_ready (mem_o.wr_req_ready),
      .wr_req_addr  (mem_o.wr_req_addr),
      .wr_req_line  (mem_o.wr_req_line),
      .wr_req_size  (mem_o.wr_req_size),
      .wr_req_id    (mem_o.wr_req_id),
      .wr_data_valid(mem_o.wr_data_valid),
      .wr_data_ready(mem_o.wr_data_ready),
      .wr_data      (mem_o.wr_data),
      .wr_strb      (mem_o.wr_strb),
      .wr_data_last (mem_o.wr_data_last),
      .wr_resp_valid(mem_o.wr_resp_valid),
      .wr_resp_id   (mem_o.wr_resp_id),
      .wr_resp_err  (mem_o.wr_resp_err),
      .wb_err_valid (wb_err_valid),
      .wb_err_line  (wb_err_line)
  );

  // ---------------------------------------------------------------------------
  // Head port: cacheable accesses to the auxiliary engine, uncached ones to the I/O engine
  // ---------------------------------------------------------------------------
  assign aux_head_valid = head_i.req_valid && !head_i.req_io;
  assign io_head_valid = head_i.req_valid && head_i.req_io;
  assign head_i.req_ready = head_i.req_io ? io_head_ready : aux_head_ready;
  // One head access at a time: the two responses never coincide
  assign head_i.resp_valid = io_resp_valid || aux_resp_valid;
  assign head_i.resp_rdata = io_resp_valid ? io_resp_rdata : aux_resp_rdata;
  assign head_i.resp_err = io_resp_valid ? io_resp_err : aux_resp_err;

  wh_dcache_aux #(
      .SETS(SETS),
      .NM  (NM)
  ) u_aux (
      .clk            (clk),
      .rst_n          (rst_n),
      .ptw_i          (ptw_i),
      .head_valid     (aux_head_valid),
      .head_ready     (aux_head_ready),
      .head_op        (head_i.req_op),
      .head_size      (head_i.req_size),
      .head_paddr     (head_i.req_paddr),
      .head_wdata     (head_i.req_wdata),
      .head_resp_valid(aux_resp_valid),
      .head_resp_rdata(aux_resp_rdata),
      .head_resp_err  (aux_resp_err),
      .aux_req        (aux_req),
      .aux_bump_ok    (aux_bump_ok),
      .aux_paddr      (aux_paddr),
      .aux_grant      (aux_grant),
      .p4_hit         (p4_hit),
      .p4_way         (p4_way),
      .p4_set         (p4_set),
      .p4_data        (p4_data),
      .p4_wait_mshr   (p4_wait_mshr),
      .p4_held        (p4_held),
      .p4_retry       (p4_retry),
      .p4_mshr        (p4_mshr),
      .p4_err         (p4_err),
      .refill_valid   (refill_valid),
      .refill_idx     (refill_idx),
      .mshr_any_free  (!mshr_all_busy),
      .clean_req      (flush_i.dcache_clean_req),
      .st_pipe_empty  (st_pipe_empty),
      .seq_idle       (seq_idle),
      .seq_go         (seq_go),
      .atomic_held    (aux_atomic_held),
      .atomic_busy    (aux_atomic_busy),
      .dw_wr_en       (aux_dw_wr_en),
      .dw_wr_set      (aux_dw_wr_set),
      .dw_wr_way      (aux_dw_wr_way),
      .dw_wr_word     (aux_dw_wr_word),
      .dw_wr_data     (aux_dw_wr_data),
      .wr_banks       (aux_wr_banks),
      .walk_op        (aux_walk),
      .repl_valid     (repl_valid),
      .repl_set       (repl_set),
      .repl_way       (repl_way),
      .resv_hold      (resv_hold),
      .resv_set       (resv_set),
      .resv_way       (resv_way),
      .flush_req      (flush_req),
      .flush_set      (flush_set),
      .flush_way      (flush_way),
      .flush_line     (flush_line),
      .flush_done     (flush_done),
      .wb_pending     (flush_wb_pending),
      .cas_block      (cas_block),
      .cas_line       (cas_line),
      .cas_valid      (cas_valid),
      .cas_ready      (cas_ready),
      .cas_paddr      (cas_paddr),
      .cas_cmp        (cas_cmp),
      .cas_new        (cas_new),
      .cas_resp_valid (cas_resp_valid),
      .cas_resp_rdata (cas_resp_rdata),
      .cas_resp_err   (cas_resp_err),
      .cas_resp_retry (cas_resp_retry)
  );

  // A write-back of the compare-and-set's line still in the write-back buffer
  always_comb begin : p_flush_wb_pending
    flush_wb_pending = 1'b0;
    for (int unsigned e = 0; e < NWB; e++) begin
      if (wbb_valid[e] && wbb_line[e] == flush_line) flush_wb_pending = 1'b1;
    end
  end

  assign io_beat = mem_o.rd_resp_valid && (mem_o.rd_resp_id == ID_BITS'(UNC_ID));

  wh_dcache_io u_io (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (io_head_valid),
      .head_ready     (io_head_ready),
      .head_op        (head_i.req_op),
      .head_size      (head_i.req_size),
      .head_paddr     (head_i.req_paddr),
      .head_wdata     (head_i.req_wdata),
      .head_resp_valid(io_resp_valid),
      .head_resp_rdata(io_resp_rdata),
      .head_resp_err  (io_resp_err),
      .cas_valid      (cas_valid),
      .cas_ready      (cas_ready),
      .cas_paddr      (cas_paddr),
      .cas_cmp        (cas_cmp),
      .cas_new        (cas_new),
      .cas_resp_valid (cas_resp_valid),
      .cas_resp_rdata (cas_resp_rdata),
      .cas_resp_err   (cas_resp_err),
      .cas_resp_retry (cas_resp_retry),
      .walk_op        (io_walk),
      .rd_valid       (io_rd_valid),
      .rd_addr        (io_rd_addr),
      .rd_size        (io_rd_size),
      .rd_excl        (io_rd_excl),
      .rd_take        (io_rd_take),
      .beat_valid     (io_beat),
      .beat_data      (mem_o.rd_resp_data),
      .beat_err       (mem_o.rd_resp_err),
      .beat_exokay    (mem_o.rd_resp_exokay),
      .wr_valid       (io_wr_valid),
      .wr_addr        (io_wr_addr),
      .wr_size        (io_wr_size),
      .wr_excl        (io_wr_excl),
      .wr_data        (io_wr_data),
      .wr_strb        (io_wr_strb),
      .wr_take        (io_wr_take),
      .wr_resp_valid  (io_wr_resp_valid),
      .wr_resp_err    (io_wr_resp_err),
      .wr_resp_exokay (mem_o.wr_resp_exokay)
  );

  // ---------------------------------------------------------------------------
  // Bus read requests: the uncached read first, then the lowest MSHR; a request shown and
  // not taken is shown again (rd_mshr_hold_q: the MSHR's)
  // ---------------------------------------------------------------------------
  assign rd_sel_io = io_rd_valid && !rd_mshr_hold_q;
  assign mem_o.rd_req_valid = rd_sel_io || mshr_rd_valid;
  // A line from its critical beat (the BIU makes it a wrapping burst)
  assign mem_o.rd_req_addr = rd_sel_io ? io_rd_addr :
      {mshr_rd_line, mshr_rd_beat, 4'b0};
  // The compare-and-set of a page walk is privileged, as its walk
  assign mem_o.rd_req_priv = rd_sel_io ? (data_priv || io_walk) : mshr_rd_priv;
  assign mem_o.rd_req_excl = rd_sel_io && io_rd_excl;
  // Write-backs are the cache's own (privileged); an uncached store has the head's privilege
  assign mem_o.wr_req_priv = mem_o.wr_req_line || data_priv || io_walk;
  // The single-beat write is the uncached engine's
  assign mem_o.wr_req_excl = !mem_o.wr_req_line && io_wr_excl;
  assign mem_o.rd_req_line = !rd_sel_io;
  assign mem_o.rd_req_size = rd_sel_io ? io_rd_size : SIZE_BEAT;
  assign mem_o.rd_req_id = rd_sel_io ? ID_BITS'(UNC_ID) : ID_BITS'(mshr_rd_idx);
  assign io_rd_take = mem_o.rd_req_ready && rd_sel_io;
  assign mshr_rd_shown = !rd_sel_io && mshr_rd_valid;
  assign mshr_rd_take = mem_o.rd_req_ready && mshr_rd_shown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_mshr_hold_q <= 1'b0;
    end else begin
      rd_mshr_hold_q <= mshr_rd_shown && !mem_o.rd_req_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // fence.i clean, imprecise bus errors, performance record (registered)
  // ---------------------------------------------------------------------------
  assign flush_i.dcache_clean_done = clean_done_q;
  assign bus_err_valid = bus_err_valid_q;
  assign bus_err_refill = bus_err_refill_q;
  assign bus_err_line = bus_err_line_q;
  assign perf_o.dcache = perf_q;

  always_ff @(posedge clk) begin
    logic [2:0] misses;
    if (!rst_n) begin
      clean_done_q <= 1'b0;
      bus_err_valid_q <= 1'b0;
      bus_err_refill_q <= 1'b0;
      lost_pend_q <= 1'b0;
      miss_pend_q <= '0;
      perf_q <= '0;
    end else begin
      clean_done_q <= flush_i.dcache_clean_req && !any_dirty && !store_bytes_pending &&
          wbb_empty && st_pipe_empty && seq_idle && !aux_atomic_held;
      // A write-back error first; a refill error with lost store bytes of the same cycle
      // is reported in the next cycle
      bus_err_valid_q <= wb_err_valid || lost_store_err || lost_pend_q;
      bus_err_refill_q <= !wb_err_valid;
      lost_pend_q <= wb_err_valid && lost_store_err;
      // Primary misses: up to two allocations a cycle, one pulse a cycle
      misses = 3'(miss_pend_q) + 3'(a_alloc) + 3'(b_alloc);
      perf_q.dcache_miss <= (misses != '0);
      miss_pend_q <= (misses == '0) ? 2'd0 : ((misses > 3'd4) ? 2'd3 : 2'(misses - 3'd1));
      perf_q.dcache_writeback <= evict_capture;
      perf_q.mshr_full_cycle <= mshr_all_busy;
      perf_q.bank_conflict <= perf_bank_conflict;
      // A committed store whose line an MSHR holds merges its bytes into it
      perf_q.secondary_miss <= 2'(perf_load_secondary) + 2'(a_valid && a_can && !a_alloc);
    end
  end

  always_ff @(posedge clk) begin
    if (wb_err_valid) begin
      bus_err_line_q <= wb_err_line;
    end else if (lost_store_err) begin
      bus_err_line_q <= lost_store_line;
    end else if (lost_pend_q) begin
      bus_err_line_q <= lost_pend_line_q;
    end
    if (lost_store_err) begin
      lost_pend_line_q <= lost_store_line;
    end
  end

endmodule
