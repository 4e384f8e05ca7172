// wh_dcache_mshr: miss status holding registers of the L1 data cache.
//
// Function: NM MSHRs, each with a line address, a 64-byte line buffer, the mask of bytes
//   written by merged stores, an error flag and the write-back entries it waits for.
//   Lookup port A (store ST1) merges a missing store's bytes into the MSHR holding the line,
//   or allocates one; lookup port B (P4) finds the MSHR holding a load's line, the error
//   record of a failed refill, and allocates for a primary miss. Line reads go to the bus
//   with id = MSHR index, critical beat first (the beat of the allocating access; the bus
//   wraps the burst); beats fill the buffer except the store bytes, and port B reports the
//   beats that have arrived (b_buf_hit, b_buf_word) so that a load is served from the
//   buffer before the install (early restart). The sequencer takes ready MSHRs (install,
//   or notify after an error) and frees them with refill_valid; a failed one keeps its
//   error record, and is not allocated, for ERR_HOLD_CYCLES after its notify (err_hold):
//   the accesses it woke find the record on their replay, and once the hold ends the line
//   misses and refills again. wake_* is the refill
//   notification of the LSU: refill_valid, or else a pending early-restart pulse of an
//   MSHR whose critical beat has arrived.
// Latency: an allocation in cycle t presents its read request in t+1 (or after the
//   write-back it waits for); the last beat in t makes the MSHR ready in t+1; the critical
//   beat in t is in the buffer and its wake pulse pending from t+1.
// Handshakes: rd_take accepts the presented read request; beats have no back-pressure.
module wh_dcache_mshr #(
  parameter int unsigned NM = 8,
  parameter int unsigned NWB = 4,
  localparam int unsigned IDX_BITS = (NM > 1) ? $clog2(NM) : 1
) (
  input  logic                        clk,
  input  logic                        rst_n,
  // Port A (store ST1): lookup, then merge or allocate when a_valid
  input  wh_core_pkg::line_addr_t     a_line,
  output logic                        a_can,       // held by an MSHR, or one is free
  input  logic                        a_valid,
  input  logic [2:0]                  a_word,
  input  logic [63:0]                 a_data,
  input  logic [7:0]                  a_mask,
  input  logic                        a_priv,      // the store is privileged (AxPROT bit 0)
  output logic                        a_alloc,     // a_valid and a new MSHR is taken
  // Port B (P4): lookup, allocation when b_alloc
  input  wh_core_pkg::line_addr_t     b_line,
  output logic                        b_match,     // held (or allocated by A this cycle)
  output logic [IDX_BITS-1:0]         b_match_idx,
  output logic                        b_match_writing, // the holder is in M_WRITE
  output logic                        b_err,       // error record of an idle MSHR
  output logic                        b_free,
  output logic [IDX_BITS-1:0]         b_free_idx,
  input  logic                        b_alloc,
  input  logic [2:0]                  b_word,      // doubleword of the access (bits 5:3)
  input  logic                        b_priv,      // the access is privileged
  output logic                        b_buf_hit,   // held, its doubleword's beat arrived
  output logic [63:0]                 b_buf_word,  // and failed in no beat so far
  // Write-back buffer entries (hazard of a read after a write on another id)
  input  logic [NWB-1:0]              wbb_valid,
  input  wh_core_pkg::line_addr_t     wbb_line[NWB],
  input  logic [NWB-1:0]              wbb_free_now,
  // Bus read requests and beats
  output logic                        rd_valid,
  output logic [IDX_BITS-1:0]         rd_idx,
  output wh_core_pkg::line_addr_t     rd_line,
  output logic [wh_dcache_pkg::BEAT_BITS-1:0] rd_beat,  // critical beat
  output logic                        rd_priv,
  input  logic                        rd_take,
  input  logic                        rd_shown,    // the request is on the bus this cycle
  input  logic                        beat_valid,
  input  logic [IDX_BITS-1:0]         beat_idx,
  input  wh_core_pkg::bus_data_t      beat_data,
  input  logic                        beat_err,
  input  logic                        beat_last,
  // Sequencer
  output logic                        rdy_valid,   // lowest MSHR in M_READY
  output logic [IDX_BITS-1:0]         rdy_idx,
  output wh_core_pkg::line_addr_t     rdy_line,
  output logic                        rdy_err,
  input  logic                        seq_take,    // rdy_idx taken (install or notify)
  input  logic                        seq_r1,      // R1 of inst_idx this cycle
  input  logic [IDX_BITS-1:0]         inst_idx,
  output wh_dcache_pkg::bank_words_t  inst_data,
  output logic                        inst_dirty,
  // Refill notification and status
  output logic                        refill_valid,
  output logic [IDX_BITS-1:0]         refill_idx,
  output logic                        wake_valid,
  output logic [IDX_BITS-1:0]         wake_idx,
  input  logic                        wake_hold,   // give no early-restart pulse now
  output logic                        lost_store_err,  // failed refill with store bytes
  output wh_core_pkg::line_addr_t     lost_store_line,
  output logic                        all_busy,
  output logic                        err_hold,    // an idle MSHR is held for its record
  output logic                        store_bytes_pending,
  output logic [NM-1:0]               busy_mask,
  output wh_core_pkg::line_addr_t     line_of[NM]
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  mshr_state_e state_q[NM];
  line_addr_t line_q[NM];
  line_data_t buf_q[NM];
  logic [LINE_BYTES-1:0] st_mask_q[NM];
  logic [NM-1:0] err_q;        // refill failed (while busy)
  logic [NM-1:0] err_rec_q;    // error record (while idle, until the hold ends)
  localparam int unsigned HOLD_BITS = $clog2(ERR_HOLD_CYCLES + 1);
  localparam logic [HOLD_BITS-1:0] HOLD_LAST = 1;  // last held cycle
  logic [HOLD_BITS-1:0] err_hold_q[NM];  // record held: not allocated
  logic [BEAT_BITS-1:0] beat_cnt_q[NM];  // buffer beat of the next bus beat (wrapping)
  logic [BEAT_BITS-1:0] crit_q[NM];      // first beat of the burst
  logic [LINE_BEATS-1:0] have_q[NM];     // beats received without error
  logic [NM-1:0] priv_q;
  logic [NM-1:0] wake_pend_q;            // early-restart pulse not yet given
  logic [NM-1:0] wake_take;
  logic [NWB-1:0] wb_wait_q[NM];

  logic [NM-1:0] is_busy;
  logic [NM-1:0] a_hit;
  logic [NM-1:0] b_hit;
  logic [NM-1:0] free_any;
  logic [NM-1:0] idle;
  logic [NM-1:0] a_free_pick;
  logic a_match;
  logic [IDX_BITS-1:0] a_match_idx;
  logic a_free;
  logic [IDX_BITS-1:0] a_free_idx;
  logic [IDX_BITS-1:0] a_idx;
  logic [NM-1:0] a_sel;
  logic [NM-1:0] b_sel;
  logic [NM-1:0] req_mask;
  logic [NM-1:0] ready_mask;
  logic [NM-1:0] notify_mask;
  logic rd_hold_q;             // the request shown last cycle was not taken: keep it
  logic [IDX_BITS-1:0] rd_hold_idx_q;

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  always_comb begin : p_lookup
    for (int unsigned m = 0; m < NM; m++) begin
      is_busy[m] = (state_q[m] != M_IDLE) && (state_q[m] != M_NOTIFY);
      a_hit[m] = is_busy[m] && (line_q[m] == a_line);
      b_hit[m] = is_busy[m] && (line_q[m] == b_line);
      idle[m] = (state_q[m] == M_IDLE);
      // An MSHR with an error record is held (err_hold_q is not zero): not free
      free_any[m] = idle[m] && (err_hold_q[m] == '0);
    end
  end

  // Lowest-index choices
  always_comb begin : p_pick_a
    a_match = 1'b0;
    a_match_idx = '0;
    a_free = 1'b0;
    a_free_idx = '0;
    for (int m = NM - 1; m >= 0; m--) begin
      if (a_hit[m]) begin
        a_match = 1'b1;
        a_match_idx = IDX_BITS'(m);
      end
    end
    for (int m = NM - 1; m >= 0; m--) begin
      if (free_any[m]) begin
        a_free = 1'b1;
        a_free_idx = IDX_BITS'(m);
      end
    end
  end

  assign a_can = a_match || a_free;
  assign a_alloc = a_valid && !a_match && a_free;
  assign a_idx = a_match ? a_match_idx : a_free_idx;

  always_comb begin : p_sel_a
    a_sel = '0;
    a_free_pick = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      a_sel[m] = a_valid && a_can && (a_idx == IDX_BITS'(m));
      a_free_pick[m] = a_alloc && (a_free_idx == IDX_BITS'(m));
    end
  end

  always_comb begin : p_pick_b
    logic [NM-1:0] avail;
    b_match = 1'b0;
    b_match_idx = '0;
    b_match_writing = 1'b0;
    b_err = 1'b0;
    b_free = 1'b0;
    b_free_idx = '0;
    avail = free_any & ~a_free_pick;
    for (int m = NM - 1; m >= 0; m--) begin
      if (b_hit[m]) begin
        b_match = 1'b1;
        b_match_idx = IDX_BITS'(m);
        b_match_writing = (state_q[m] == M_WRITE);
      end
      // Error record: an idle MSHR whose refill failed, from its M_NOTIFY cycle to the end
      // of its hold
      if (((idle[m] && err_rec_q[m]) || state_q[m] == M_NOTIFY) && (line_q[m] == b_line)) begin
        b_err = 1'b1;
      end
    end
    if (a_alloc && (a_line == b_line)) begin
      b_match = 1'b1;
      b_match_idx = a_free_idx;
      b_match_writing = 1'b0;
    end
    for (int m = NM - 1; m >= 0; m--) begin
      if (avail[m]) begin
        b_free = 1'b1;
        b_free_idx = IDX_BITS'(m);
      end
    end
  end

  always_comb begin : p_sel_b
    for (int unsigned m = 0; m < NM; m++) begin
      b_sel[m] = b_alloc && b_free && (b_free_idx == IDX_BITS'(m));
    end
  end

  // Early restart: the doubleword of the MSHR holding the line, once its beat has arrived
  // and no beat has failed. One-hot on the lookup (at most one MSHR holds a line); the
  // word select does not depend on the lookup. Not in M_WRITE (the load replays then, and
  // hits the array in the next cycle).
  always_comb begin : p_buf_hit
    b_buf_hit = 1'b0;
    b_buf_word = '0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (b_hit[m] && state_q[m] != M_WRITE && !err_q[m] && have_q[m][b_word[2:1]]) begin
        b_buf_hit = 1'b1;
      end
      b_buf_word |= b_hit[m] ? buf_q[m][{b_word, 6'b000000}+:64] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Read requests, sequencer choice, notification
  // ---------------------------------------------------------------------------
  always_comb begin : p_masks
    for (int unsigned m = 0; m < NM; m++) begin
      req_mask[m] = (state_q[m] == M_REQ);
      // Ready from the cycle of the last beat: the sequencer's R2 reads the buffer two
      // cycles later, when the beat is in it
      ready_mask[m] = (state_q[m] == M_READY) || ((state_q[m] == M_FILL) && beat_valid &&
                                                  beat_last && (beat_idx == IDX_BITS'(m)));
      notify_mask[m] = (state_q[m] == M_WRITE) || (state_q[m] == M_NOTIFY);
    end
  end

  always_comb begin : p_first
    rd_valid = 1'b0;
    rd_idx = '0;
    rdy_valid = 1'b0;
    rdy_idx = '0;
    refill_valid = 1'b0;
    refill_idx = '0;
    for (int m = NM - 1; m >= 0; m--) begin
      if (req_mask[m]) begin
        rd_valid = 1'b1;
        rd_idx = IDX_BITS'(m);
      end
      if (ready_mask[m]) begin
        rdy_valid = 1'b1;
        rdy_idx = IDX_BITS'(m);
      end
      if (notify_mask[m]) begin
        refill_valid = 1'b1;
        refill_idx = IDX_BITS'(m);
      end
    end
    // A request shown on the bus and not taken stays the one shown (valid/ready rule)
    if (rd_hold_q) begin
      rd_valid = 1'b1;
      rd_idx = rd_hold_idx_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_hold_q <= 1'b0;
    end else begin
      rd_hold_q <= rd_shown && !rd_take;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_shown) begin
      rd_hold_idx_q <= rd_idx;
    end
  end

  assign rd_line = line_q[rd_idx];
  assign rd_beat = crit_q[rd_idx];
  assign rd_priv = priv_q[rd_idx];
  assign rdy_line = line_q[rdy_idx];

  // LSU notification: the install or error notify first (a hard cycle), else the lowest
  // pending early-restart pulse unless held (loads wait for a free MSHR)
  always_comb begin : p_wake
    wake_valid = refill_valid;
    wake_idx = refill_idx;
    wake_take = '0;
    if (!refill_valid && !wake_hold) begin
      for (int m = NM - 1; m >= 0; m--) begin
        if (wake_pend_q[m]) begin
          wake_valid = 1'b1;
          wake_idx = IDX_BITS'(m);
        end
      end
      for (int unsigned m = 0; m < NM; m++) begin
        wake_take[m] = wake_pend_q[m] && wake_idx == IDX_BITS'(m);
      end
    end
  end
  assign rdy_err = err_q[rdy_idx] || ((state_q[rdy_idx] == M_FILL) && beat_err);
  assign inst_data = bank_words_t'(buf_q[inst_idx]);
  assign inst_dirty = (st_mask_q[inst_idx] != '0);
  assign lost_store_err = refill_valid && (state_q[refill_idx] == M_NOTIFY) &&
      (st_mask_q[refill_idx] != '0);
  assign lost_store_line = line_q[refill_idx];

  always_comb begin : p_status
    all_busy = 1'b1;
    err_hold = 1'b0;
    store_bytes_pending = 1'b0;
    for (int unsigned m = 0; m < NM; m++) begin
      if (state_q[m] == M_IDLE && err_hold_q[m] != '0) err_hold = 1'b1;
      busy_mask[m] = (state_q[m] != M_IDLE);
      if (state_q[m] == M_IDLE) all_busy = 1'b0;
      if (state_q[m] != M_IDLE && st_mask_q[m] != '0) store_bytes_pending = 1'b1;
      line_of[m] = line_q[m];
    end
  end

  // ---------------------------------------------------------------------------
  // Per-MSHR state
  // ---------------------------------------------------------------------------
  for (genvar gm = 0; gm < NM; gm++) begin : g_mshr
    localparam logic [IDX_BITS-1:0] M = IDX_BITS'(unsigned'(gm));
    logic alloc_now;
    logic merge_now;
    logic beat_now;
    logic [NWB-1:0] wb_match;
    logic [NWB-1:0] wb_wait_next;
    logic [LINE_BYTES-1:0] st_bytes;
    logic [LINE_BYTES-1:0] beat_bytes;
    line_addr_t new_line;
    logic [BEAT_BITS-1:0] new_crit;
    logic first_beat;

    assign alloc_now = a_free_pick[gm] || b_sel[gm];
    assign new_crit = a_free_pick[gm] ? a_word[2:1] : b_word[2:1];
    // The first beat of the burst is the critical one (the only beat with that index)
    assign first_beat = beat_now && beat_cnt_q[gm] == crit_q[gm];
    assign merge_now = a_sel[gm];
    assign beat_now = beat_valid && (beat_idx == M) && (state_q[gm] == M_FILL);
    assign new_line = a_free_pick[gm] ? a_line : b_line;
    assign st_bytes = merge_now ? (LINE_BYTES'(a_mask) << {a_word, 3'b000}) : '0;
    assign beat_bytes = beat_now ? (LINE_BYTES'({16{1'b1}}) << {beat_cnt_q[gm], 4'b0000}) : '0;

    always_comb begin : p_wb_match
      for (int unsigned e = 0; e < NWB; e++) begin
        wb_match[e] = wbb_valid[e] && !wbb_free_now[e] && (wbb_line[e] == new_line);
      end
      wb_wait_next = wb_wait_q[gm] & ~wbb_free_now;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[gm] <= M_IDLE;
        err_q[gm] <= 1'b0;
        err_rec_q[gm] <= 1'b0;
        beat_cnt_q[gm] <= '0;
        crit_q[gm] <= '0;
        have_q[gm] <= '0;
        priv_q[gm] <= 1'b0;
        wake_pend_q[gm] <= 1'b0;
        wb_wait_q[gm] <= '0;
        st_mask_q[gm] <= '0;
        err_hold_q[gm] <= '0;
      end else begin
        // The error record lasts as long as the hold: the last held cycle clears it, so a
        // later access of the line misses and reads it again
        if (state_q[gm] == M_NOTIFY) begin
          err_hold_q[gm] <= ($bits(err_hold_q[gm]))'(ERR_HOLD_CYCLES);
        end else if (err_hold_q[gm] != '0) begin
          err_hold_q[gm] <= err_hold_q[gm] - 1'b1;
          if (err_hold_q[gm] == HOLD_LAST) begin
            err_rec_q[gm] <= 1'b0;
          end
        end
        // Early-restart pulse: pending from the critical beat (unless it failed or is the
        // last, whose install pulses anyway) until given or superseded by refill_valid
        if (alloc_now || wake_take[gm] || notify_mask[gm]) begin
          wake_pend_q[gm] <= 1'b0;
        end else if (first_beat && !beat_err && !beat_last) begin
          wake_pend_q[gm] <= 1'b1;
        end
        case (state_q[gm])
          M_IDLE: begin
            if (alloc_now) begin
              state_q[gm] <= (wb_match != '0) ? M_WAIT_WB : M_REQ;
              wb_wait_q[gm] <= wb_match;
              err_q[gm] <= 1'b0;
              err_rec_q[gm] <= 1'b0;
              beat_cnt_q[gm] <= new_crit;
              crit_q[gm] <= new_crit;
              have_q[gm] <= '0;
              priv_q[gm] <= a_free_pick[gm] ? a_priv : b_priv;
            end
          end
          M_WAIT_WB: begin
            wb_wait_q[gm] <= wb_wait_next;
            if (wb_wait_next == '0) state_q[gm] <= M_REQ;
          end
          M_REQ: begin
            if (rd_take && rd_idx == M) state_q[gm] <= M_FILL;
          end
          M_FILL: begin
            if (beat_now) begin
              beat_cnt_q[gm] <= beat_cnt_q[gm] + 1'b1;
              if (!beat_err) have_q[gm][beat_cnt_q[gm]] <= 1'b1;
              if (beat_err) err_q[gm] <= 1'b1;
              if (beat_last) begin
                if (seq_take && rdy_idx == M) begin
                  state_q[gm] <= (err_q[gm] || beat_err) ? M_NOTIFY : M_INSTALL;
                end else begin
                  state_q[gm] <= M_READY;
                end
              end
            end
          end
          M_READY: begin
            if (seq_take && rdy_idx == M) begin
              state_q[gm] <= err_q[gm] ? M_NOTIFY : M_INSTALL;
            end
          end
          M_INSTALL: begin
            if (seq_r1 && inst_idx == M) state_q[gm] <= M_WRITE;
          end
          M_WRITE: begin
            state_q[gm] <= M_IDLE;
          end
          M_NOTIFY: begin
            state_q[gm] <= M_IDLE;
            err_rec_q[gm] <= 1'b1;
          end
          default: state_q[gm] <= M_IDLE;
        endcase
        // Store byte mask: cleared by the allocation, grown by merges
        if (alloc_now) begin
          st_mask_q[gm] <= st_bytes;
        end else begin
          st_mask_q[gm] <= st_mask_q[gm] | st_bytes;
        end
      end
    end

    // Line address and buffer (datapath, no reset)
    always_ff @(posedge clk) begin
      if (alloc_now) begin
        line_q[gm] <= new_line;
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned i = 0; i < LINE_BYTES; i++) begin
        if (st_bytes[i]) begin
          buf_q[gm][8*i+:8] <= a_data[8*(i%8)+:8];
        end else if (beat_bytes[i] && !st_mask_q[gm][i]) begin
          buf_q[gm][8*i+:8] <= beat_data[8*(i%16)+:8];
        end
      end
    end
  end

endmodule
