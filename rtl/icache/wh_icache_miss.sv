// wh_icache_miss: refill engine, next-line prefetch engine, error line and uncached block.
//
// Function: a demand miss (IF1) claims the prefetch buffer when it holds or is fetching the line,
//   else starts a refill when the refill engine is idle (and queues a probe of the next line in the
//   same page), else waits. Refill (bus id 0) and prefetch (id 1) each collect four beats into
//   their own line buffer; a refill asks for the demand's block first (wrapping burst) and its
//   buffer answers fetches of the blocks that have arrived (rb_*) until the line is installed
//   (early restart). A completed refill, or a claimed prefetch, is installed through install_req
//   (always taken in its cycle). A refill that ends with a bus error, or a claimed prefetch with an
//   error, sets the error line that the cache answers with an access fault once (err_taken). An
//   uncached demand (I/O
//   region) uses the idle refill engine for one single-beat read (id 0) into the uncached block,
//   valid until the next IF1 fetch (ub_clear); it installs nothing and starts no prefetch. fence.i
//   (inval) marks bus transactions under way as not to be installed and drops the prefetch buffer,
//   the error line and the uncached block.
// Latency: a refill installs in the cycle after its last beat; an uncached block is valid in the
//   cycle after its beat; a probe reads the tags in a free cycle and decides in the next one.
// Handshakes: rd_req valid/ready (payload held until taken; a presented request is kept until
//   taken); read beats are always accepted. retry_event marks a refill beat, the end of a refill,
//   an install, or an error claim; the cache turns it into the registered retry pulse.
module wh_icache_miss #(
  parameter int unsigned SETS = 128,
  parameter int unsigned TAG_BITS = 28,
  // Derived widths, not to be overridden
  localparam int unsigned SET_BITS = $clog2(SETS)
) (
  // Clock and synchronous reset
  input  logic                            clk,
  input  logic                            rst_n,
  // Demand miss (IF1, not killed)
  input  logic                            dm_valid,
  input  wh_core_pkg::line_addr_t         dm_line,
  input  logic                   [SET_BITS-1:0] dm_set,
  input  logic                            dm_io,
  input  logic                   [wh_icache_pkg::BANK_BITS-1:0] dm_blk,
  // Probe of the prefetch candidate: tag read request, issue and result
  output logic                            probe_req,
  output logic                   [SET_BITS-1:0] probe_set,
  output logic                   [TAG_BITS-1:0] probe_tag,
  input  logic                            probe_issue,
  input  logic                            probe_present,
  // Line install into the arrays (taken in the cycle it is requested)
  output logic                            install_req,
  output logic                   [SET_BITS-1:0] install_set,
  output logic                   [TAG_BITS-1:0] install_tag,
  output wh_core_pkg::line_data_t         install_line,
  // Error line: a miss on it is answered with an instruction access fault; err_taken, an
  // unkilled fetch was so answered, ends it
  output logic                            err_valid,
  output wh_core_pkg::line_addr_t         err_line,
  input  logic                            err_taken,
  // Uncached block: the last single-beat read, until the next IF1 fetch clears it
  output logic                            ub_valid,
  output wh_core_pkg::line_addr_t         ub_line,
  output logic                   [wh_icache_pkg::BANK_BITS-1:0] ub_blk,
  output logic                            ub_err,
  output wh_core_pkg::fetch_block_t       ub_data,
  input  logic                            ub_clear,
  // Refill buffer: the line of the refill under way and the blocks it already holds
  output logic                            rb_valid,
  output wh_core_pkg::line_addr_t         rb_line,
  output logic                   [wh_icache_pkg::BANKS-1:0] rb_blocks,
  input  logic                   [wh_icache_pkg::BANK_BITS-1:0] rb_sel,
  output wh_core_pkg::fetch_block_t       rb_data,
  // Events
  output logic                            retry_event,
  output logic                            perf_miss,
  output logic                            perf_prefetch,
  // Control
  input  logic                            prefetch_en,
  input  logic                            inval,
  // Privilege of the fetches (AxPROT bit 0)
  input  logic                            fetch_priv,
  // Bus port
  wh_mem_if.requester                     mem_o
);

  import wh_core_pkg::*;
  import wh_icache_pkg::*;

  localparam int unsigned BEAT_BITS = $clog2(LINE_BEATS);
  localparam int unsigned LINE_TAG_LSB = tag_lsb(SET_BITS) - LINE_OFFSET_BITS;
  localparam int unsigned LINE_BITS_ADDR = $bits(line_addr_t);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (TAG_BITS != PADDR_BITS - tag_lsb(SET_BITS)) begin : g_check_tag_bits
    $fatal(1, "wh_icache_miss: TAG_BITS does not match the geometry");
  end

  refill_state_e rf_state_q;
  refill_state_e rf_state_d;
  line_addr_t rf_line_q;
  logic [SET_BITS-1:0] rf_set_q;
  logic [BEAT_BITS-1:0] rf_beat_q;
  logic rf_err_q;
  logic rf_discard_q;
  logic rf_uc_q;  // the refill engine serves an uncached single-beat read
  logic [BANK_BITS-1:0] rf_blk_q;
  logic [LINE_BEATS-1:0] rf_have_q;  // beats of the refill received without error
  logic rf_priv_q;
  bus_data_t rf_buf_q[LINE_BEATS];

  prefetch_state_e pf_state_q;
  prefetch_state_e pf_state_d;
  line_addr_t pf_line_q;
  logic [SET_BITS-1:0] pf_set_q;
  logic [BEAT_BITS-1:0] pf_beat_q;
  logic pf_err_q;
  logic pf_discard_q;
  logic pf_demand_q;  // a demand miss waits for this prefetch
  logic pf_claimed_q;  // claimed without error: install pending
  logic probe_inflight_q;
  bus_data_t pf_buf_q[LINE_BEATS];

  logic err_valid_q;
  line_addr_t err_line_q;
  logic pf_presented_q;  // the prefetch request was presented and not yet taken
  logic pf_priv_q;
  logic ub_valid_q;
  logic ub_err_q;

  logic pf_hold;
  logic claim_done;
  logic claim_wait;
  logic start_rf;
  logic start_uc;
  logic start_any;
  logic uc_end;
  logic rf_beat;
  logic rf_last;
  logic rf_end_install;
  logic rf_end_error;
  logic pf_beat;
  logic pf_last;
  logic pf_free;
  logic pf_demand_now;
  logic pf_err_claim;
  logic rf_install;
  logic pf_install;
  logic [PAGE_LINE_BITS-1:0] dm_page_line;
  logic [PAGE_LINE_BITS-1:0] pf_page_line;
  logic cand_from_rf;
  logic cand_from_pf;
  logic cand_valid;
  line_addr_t cand_line;
  logic [SET_BITS-1:0] cand_set;
  logic probe_drop;
  logic sel_pf_req;
  logic req_fire;
  logic rf_req_fire;
  logic pf_req_fire;

  // Next line inside the same 4 KiB page (paddr[11:6] equals vaddr[11:6])
  function automatic logic line_has_next_in_page(logic [PAGE_LINE_BITS-1:0] page_line);
    return page_line != '1;
  endfunction

  // ---------------------------------------------------------------------------
  // Demand miss
  // ---------------------------------------------------------------------------
  // The prefetch buffer only ever holds cacheable lines; an uncached demand never claims it
  assign pf_hold = (pf_state_q == PF_REQ || pf_state_q == PF_DATA || pf_state_q == PF_DONE) &&
      !pf_discard_q && !dm_io && pf_line_q == dm_line && pf_set_q == dm_set;
  assign claim_done = dm_valid && pf_hold && pf_state_q == PF_DONE && !pf_claimed_q;
  assign claim_wait = dm_valid && pf_hold && (pf_state_q == PF_REQ || pf_state_q == PF_DATA);
  assign start_rf = dm_valid && !dm_io && !pf_hold && rf_state_q == RF_IDLE;
  assign start_uc = dm_valid && dm_io && rf_state_q == RF_IDLE;
  assign start_any = start_rf || start_uc;

  // ---------------------------------------------------------------------------
  // Bus read requests: refill first, but a presented prefetch request stays until taken
  // ---------------------------------------------------------------------------
  assign sel_pf_req = pf_state_q == PF_REQ && (rf_state_q != RF_REQ || pf_presented_q);
  assign mem_o.rd_req_valid = rf_state_q == RF_REQ || pf_state_q == PF_REQ;
  // An uncached read is one beat of the aligned 16-byte block, also at the full bus width
  assign mem_o.rd_req_line = sel_pf_req || !rf_uc_q;
  assign mem_o.rd_req_size = 3'($clog2(BUS_DATA_BITS / 8));
  // Ids 0 (refill) and 1 (prefetch): bit 0 tells them apart, the other bits are zero
  always_comb begin : p_req_id
    mem_o.rd_req_id = '0;
    mem_o.rd_req_id[0] = sel_pf_req ? 1'(PREFETCH_ID) : 1'(REFILL_ID);
  end
  // A refill starts at the demand's block (the BIU wraps the burst); the prefetch at block 0
  assign mem_o.rd_req_addr = sel_pf_req ? {pf_line_q, 6'b0} :
      {rf_line_q, rf_blk_q, BLOCK_OFFSET_BITS'(0)};
  // Both engines serve fetches of the privilege the demand had (the prefetch follows the
  // demand that queued it)
  assign mem_o.rd_req_priv = sel_pf_req ? pf_priv_q : rf_priv_q;
  assign mem_o.rd_req_excl = 1'b0;
  assign req_fire = mem_o.rd_req_valid && mem_o.rd_req_ready;
  assign rf_req_fire = req_fire && !sel_pf_req;
  assign pf_req_fire = req_fire && sel_pf_req;

  // The write channel is not used
  assign mem_o.wr_req_valid = 1'b0;
  assign mem_o.wr_req_addr = '0;
  assign mem_o.wr_req_line = 1'b0;
  assign mem_o.wr_req_size = '0;
  assign mem_o.wr_req_id = '0;
  assign mem_o.wr_req_priv = 1'b0;
  assign mem_o.wr_req_excl = 1'b0;
  assign mem_o.wr_data_valid = 1'b0;
  assign mem_o.wr_data = '0;
  assign mem_o.wr_strb = '0;
  assign mem_o.wr_data_last = 1'b0;

  // ---------------------------------------------------------------------------
  // Read beats
  // ---------------------------------------------------------------------------
  assign rf_beat = mem_o.rd_resp_valid && mem_o.rd_resp_id[0] == 1'(REFILL_ID) &&
      rf_state_q == RF_DATA;
  assign pf_beat = mem_o.rd_resp_valid && mem_o.rd_resp_id[0] == 1'(PREFETCH_ID) &&
      pf_state_q == PF_DATA;
  assign rf_last = rf_beat && mem_o.rd_resp_last;
  assign pf_last = pf_beat && mem_o.rd_resp_last;
  assign rf_end_error = rf_last && !rf_uc_q && !rf_discard_q && !inval &&
      (rf_err_q || mem_o.rd_resp_err);
  assign rf_end_install = rf_last && !rf_uc_q && !rf_discard_q && !inval && !rf_err_q &&
      !mem_o.rd_resp_err;
  assign uc_end = rf_last && rf_uc_q && !rf_discard_q && !inval;

  // ---------------------------------------------------------------------------
  // Installs: the refill first; a claimed prefetch waits one cycle behind it
  // ---------------------------------------------------------------------------
  assign rf_install = rf_state_q == RF_INSTALL;
  assign pf_install = pf_claimed_q && !rf_install;
  assign install_req = rf_install || pf_install;
  assign install_set = rf_install ? rf_set_q : pf_set_q;
  assign install_tag = rf_install ? rf_line_q[LINE_BITS_ADDR-1+6:LINE_TAG_LSB+6] :
      pf_line_q[LINE_BITS_ADDR-1+6:LINE_TAG_LSB+6];
  for (genvar b = 0; b < LINE_BEATS; b++) begin : g_install_line
    assign install_line[b*BUS_DATA_BITS+:BUS_DATA_BITS] = rf_install ? rf_buf_q[b] : pf_buf_q[b];
  end

  // ---------------------------------------------------------------------------
  // Prefetch candidate: the line after a refill start, or after a prefetch install
  // ---------------------------------------------------------------------------
  assign pf_free = (pf_state_q == PF_IDLE || pf_state_q == PF_DONE) && !pf_claimed_q;
  assign dm_page_line = dm_line[PAGE_BITS-1:LINE_OFFSET_BITS];
  assign pf_page_line = pf_line_q[PAGE_BITS-1:LINE_OFFSET_BITS];
  assign cand_from_rf = start_rf && line_has_next_in_page(dm_page_line);
  assign cand_from_pf = pf_install && line_has_next_in_page(pf_page_line);
  assign cand_valid = prefetch_en && !inval && ((cand_from_rf && pf_free) || cand_from_pf);
  assign cand_line = cand_from_pf ? pf_line_q + 1'b1 : dm_line + 1'b1;
  assign cand_set = cand_from_pf ? pf_set_q + 1'b1 : dm_set + 1'b1;

  assign probe_req = pf_state_q == PF_PROBE && !probe_inflight_q;
  assign probe_set = pf_set_q;
  assign probe_tag = pf_line_q[LINE_BITS_ADDR-1+6:LINE_TAG_LSB+6];
  // The candidate is already cached, or is the line the refill engine is fetching
  assign probe_drop = probe_present || (rf_state_q != RF_IDLE && rf_line_q == pf_line_q);

  // A demand waits on the prefetch now or from before; an error of a claimed line
  assign pf_demand_now = pf_demand_q || claim_wait;
  assign pf_err_claim = (claim_done && pf_err_q) ||
      (pf_last && !pf_discard_q && !inval && pf_demand_now && (pf_err_q || mem_o.rd_resp_err));

  // ---------------------------------------------------------------------------
  // Refill engine state
  // ---------------------------------------------------------------------------
  always_comb begin : p_rf_state
    rf_state_d = rf_state_q;
    case (rf_state_q)
      RF_IDLE:    if (start_any) rf_state_d = RF_REQ;
      RF_REQ:     if (rf_req_fire) rf_state_d = RF_DATA;
      RF_DATA:    if (rf_end_install) rf_state_d = RF_INSTALL;
        else if (rf_last) rf_state_d = RF_IDLE;
      RF_INSTALL: rf_state_d = RF_IDLE;
      default:    rf_state_d = RF_IDLE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Prefetch engine state
  // ---------------------------------------------------------------------------
  always_comb begin : p_pf_state
    pf_state_d = pf_state_q;
    case (pf_state_q)
      PF_IDLE:  ;
      PF_PROBE: if (probe_inflight_q) pf_state_d = probe_drop ? PF_IDLE : PF_REQ;
      PF_REQ:   if (pf_req_fire) pf_state_d = PF_DATA;
      PF_DATA:
      if (pf_last) begin
        pf_state_d = (pf_discard_q || inval || pf_err_claim) ? PF_IDLE : PF_DONE;
      end
      PF_DONE:  if (pf_err_claim || pf_install) pf_state_d = PF_IDLE;
      default:  pf_state_d = PF_IDLE;
    endcase
    // fence.i drops a probe and a full buffer; transactions on the bus finish first
    if (inval && (pf_state_q == PF_PROBE || pf_state_q == PF_DONE)) begin
      pf_state_d = PF_IDLE;
    end
    // A new candidate replaces an idle engine or a full, unclaimed buffer
    if (cand_valid) begin
      pf_state_d = PF_PROBE;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign err_valid = err_valid_q;
  assign err_line = err_line_q;
  assign ub_valid = ub_valid_q;
  assign ub_line = rf_line_q;
  assign ub_blk = rf_blk_q;
  assign ub_err = ub_err_q;
  assign ub_data = rf_buf_q[rf_blk_q];
  // Every refill beat: a fetch that missed on a block of the line under way asks again
  assign retry_event = rf_beat || rf_install || pf_install || pf_err_claim;

  // Refill buffer answers: a cacheable refill that is neither failed nor discarded, from
  // its first beat to its install cycle
  assign rb_valid = (rf_state_q == RF_DATA || rf_state_q == RF_INSTALL) && !rf_uc_q &&
      !rf_discard_q && !rf_err_q;
  assign rb_line = rf_line_q;
  assign rb_blocks = rf_have_q;
  assign rb_data = rf_buf_q[rb_sel];
  assign perf_miss = start_rf || claim_done || (claim_wait && !pf_demand_q);
  assign perf_prefetch = pf_req_fire;

  // ---------------------------------------------------------------------------
  // Registers: control state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rf_state_q <= RF_IDLE;
      pf_state_q <= PF_IDLE;
      probe_inflight_q <= 1'b0;
      pf_presented_q <= 1'b0;
    end else begin
      rf_state_q <= rf_state_d;
      pf_state_q <= pf_state_d;
      probe_inflight_q <= probe_issue && !inval && !cand_valid;
      pf_presented_q <= sel_pf_req && !mem_o.rd_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rf_discard_q <= 1'b0;
      rf_err_q <= 1'b0;
      rf_uc_q <= 1'b0;
      rf_have_q <= '0;
    end else begin
      if (start_any) begin
        rf_uc_q <= dm_io;
      end
      if (rf_req_fire) begin
        rf_err_q <= 1'b0;
      end else if (rf_beat && mem_o.rd_resp_err) begin
        rf_err_q <= 1'b1;
      end
      if (rf_req_fire) begin
        rf_have_q <= '0;
      end else if (rf_beat && !mem_o.rd_resp_err) begin
        rf_have_q[rf_beat_q] <= 1'b1;
      end
      if (start_any) begin
        rf_discard_q <= 1'b0;
      end else if (inval && (rf_state_q == RF_REQ || rf_state_q == RF_DATA)) begin
        rf_discard_q <= 1'b1;
      end
    end
  end

  // Uncached block: set by the end of an uncached read (its address and data stay in the
  // refill engine's registers, which only a later demand can reuse, and any IF1 demand
  // clears the block first); cleared by the next IF1 fetch, so that it serves at most the
  // re-request after retry and nothing is cached. Set wins: the fetch in IF1 in the cycle
  // of the beat was answered without the block and is followed by a retry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ub_valid_q <= 1'b0;
      ub_err_q <= 1'b0;
    end else if (uc_end) begin
      ub_valid_q <= 1'b1;
      ub_err_q <= rf_err_q || mem_o.rd_resp_err;
    end else if (ub_clear || inval) begin
      ub_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_discard_q <= 1'b0;
      pf_err_q <= 1'b0;
      pf_demand_q <= 1'b0;
      pf_claimed_q <= 1'b0;
    end else begin
      if (cand_valid) begin
        pf_err_q <= 1'b0;
      end else if (pf_beat && mem_o.rd_resp_err) begin
        pf_err_q <= 1'b1;
      end
      if (cand_valid) begin
        pf_discard_q <= 1'b0;
      end else if (inval && (pf_state_q == PF_REQ || pf_state_q == PF_DATA)) begin
        pf_discard_q <= 1'b1;
      end
      if (cand_valid || inval || pf_last) begin
        pf_demand_q <= 1'b0;
      end else if (claim_wait) begin
        pf_demand_q <= 1'b1;
      end
      if (inval || pf_install) begin
        pf_claimed_q <= 1'b0;
      end else if ((claim_done && !pf_err_q) || (pf_last && pf_state_d == PF_DONE &&
                                                  pf_demand_now)) begin
        pf_claimed_q <= 1'b1;
      end
    end
  end

  // Error line: set by an error on a line a demand needs; cleared by a refill start and by
  // the fetch that it answers, so that the fault goes to the demand that waited on the
  // failed read and a later fetch of the line reads it again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
    end else if (inval) begin
      err_valid_q <= 1'b0;
    end else if (rf_end_error || pf_err_claim) begin
      err_valid_q <= 1'b1;
    end else if (start_rf || err_taken) begin
      err_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers: addresses, beat counters and line buffers (no reset)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rf_end_error) begin
      err_line_q <= rf_line_q;
    end else if (pf_err_claim) begin
      err_line_q <= pf_line_q;
    end
  end

  always_ff @(posedge clk) begin
    if (start_any) begin
      rf_line_q <= dm_line;
      rf_set_q  <= dm_set;
      rf_blk_q  <= dm_blk;
      rf_priv_q <= fetch_priv;
    end
    // Beats come in wrapping order from the demand's block
    if (rf_req_fire) begin
      rf_beat_q <= rf_blk_q;
    end else if (rf_beat) begin
      rf_beat_q <= rf_beat_q + 1'b1;
    end
    if (rf_beat) begin
      rf_buf_q[rf_beat_q] <= mem_o.rd_resp_data;
    end
  end

  // The prefetch line and set are compared with every demand (pf_hold, probe_drop) and
  // feed the next candidate, so they are reset: no unknown value reaches that control
  // logic before the first candidate (the gate-level X check found one)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pf_line_q <= '0;
      pf_set_q  <= '0;
    end else if (cand_valid) begin
      pf_line_q <= cand_line;
      pf_set_q  <= cand_set;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      pf_priv_q <= fetch_priv;
    end
    if (pf_req_fire) begin
      pf_beat_q <= '0;
    end else if (pf_beat) begin
      pf_beat_q <= pf_beat_q + 1'b1;
    end
    if (pf_beat) begin
      pf_buf_q[pf_beat_q] <= mem_o.rd_resp_data;
    end
  end

endmodule
