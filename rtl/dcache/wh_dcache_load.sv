// wh_dcache_load: load pipeline (P3 = S+3, P4 = S+4) of the L1 data cache.
//
// Function: P3 takes the LSU load or, when the auxiliary engine asks (and has waited long
//   enough if a load is present, which is then bumped), the auxiliary access; it detects
//   bank conflicts with the cycle's fixed users (sequencer, store WR, atomic write, a
//   starved store RD) and reads the load tag copy and the word's banks. P4 compares the
//   tags with the physical address, selects the hit way's doubleword, and otherwise looks
//   the line up in the MSHRs: an LSU load whose doubleword has arrived in the MSHR's line
//   buffer is served from it (early restart), else secondary miss, error record, primary
//   miss (allocation) or replay. The LSU's answer is combinational in P4; the auxiliary
//   engine gets the same outcome without the line-buffer answer.
// Latency: P3 request, P4 answer (one cycle).
// Handshakes: none on ld_i (every P3 request is answered in P4); aux_grant to the
//   auxiliary engine.
module wh_dcache_load #(
  parameter int unsigned WAYS = 8,
  parameter int unsigned SETS = 64,
  parameter int unsigned TAG_BITS = 28,
  parameter int unsigned NM = 8,
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = wh_dcache_pkg::BANK_BITS,
  localparam int unsigned IDX_BITS = (NM > 1) ? $clog2(NM) : 1
) (
  input  logic                          clk,
  input  logic                          rst_n,
  // LSU load pipeline
  wh_dcache_ld_if.dcache                ld_i,
  // Auxiliary engine's P3 request; its address is held through P4
  input  logic                          aux_req,
  input  logic                          aux_bump_ok,
  input  wh_core_pkg::paddr_t           aux_paddr,
  output logic                          aux_grant,
  // Fixed bank users of this cycle
  input  logic                          seq_bank_busy,
  input  logic                          seq_tl_busy,
  input  logic [wh_dcache_pkg::BANKS-1:0] fixed_banks,
  output logic [wh_dcache_pkg::BANKS-1:0] p3_need,
  // Arrays
  output logic                          ld_rd_en,
  output logic [SET_BITS-1:0]           ld_rd_set,
  output logic [2:0]                    ld_rd_word,
  input  logic [WAYS-1:0][TAG_BITS-1:0] ld_tags,
  input  logic [WAYS-1:0][63:0]         ld_way_word,
  input  logic [SETS-1:0][WAYS-1:0]     valid_q,
  // MSHR port B
  output wh_core_pkg::line_addr_t       b_line,
  input  logic                          b_match,
  input  logic [IDX_BITS-1:0]           b_match_idx,
  input  logic                          b_match_writing,
  input  logic                          b_err,
  input  logic                          b_free,
  input  logic [IDX_BITS-1:0]           b_free_idx,
  output logic                          b_alloc,
  output logic [2:0]                    b_word,
  input  logic                          b_buf_hit,
  input  logic [63:0]                   b_buf_word,
  // LSU refill notification (install or early restart) of this cycle; the final pulse of
  // an MSHR (it is free from the next cycle)
  input  logic                          wake_now,
  input  logic [IDX_BITS-1:0]           wake_idx,
  input  logic                          refill_now,
  // An idle MSHR is held for its error record (it frees without a notification)
  input  logic                          err_hold,
  // LSU loads may wait for any refill (an MSHR-full replay since the last final pulse)
  output logic                          full_wait,
  // Line of a compare-and-set under way: not allocated (a miss of it replays)
  input  logic                          cas_block,
  input  wh_core_pkg::line_addr_t       cas_line,
  // P4 outcome of an auxiliary access
  output logic                          p4_aux,
  output logic                          p4_hit,
  output logic [WAY_BITS-1:0]           p4_way,
  output logic [SET_BITS-1:0]           p4_set,
  output logic [63:0]                   p4_data,
  output logic                          p4_wait_mshr,  // held or allocated: wait for it
  output logic                          p4_held,       // an MSHR holds the line
  output logic [IDX_BITS-1:0]           p4_mshr,
  output logic                          p4_err,
  output logic                          p4_retry,      // conflict, M_WRITE, or no MSHR
  // Pseudo-LRU touch and events
  output logic                          touch_en,
  output logic [WAY_BITS-1:0]           touch_way,
  output logic                          perf_bank_conflict,
  output logic                          perf_secondary_miss  // merged into a held MSHR
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  localparam int unsigned TAG_LSB = LINE_OFFSET_BITS + SET_BITS;

  logic [BANKS-1:0] ld_need;
  logic [BANKS-1:0] aux_need;
  logic [BANKS-1:0] busy_banks;
  logic ld_conflict;
  logic aux_conflict;
  logic [2:0] ld_word;
  logic [2:0] aux_word;
  // P4 registers
  logic p4_ld_q;
  logic p4_aux_q;
  logic p4_replay_q;   // LSU load bumped or in conflict
  logic [SET_BITS-1:0] p4_set_q;
  // P4
  paddr_t p4_paddr;
  logic [WAYS-1:0] hitvec;
  logic hit;
  logic [WAY_BITS-1:0] hit_way;
  logic [63:0] hit_data;
  logic miss_wait;      // secondary miss or allocation
  logic miss_retry;     // the holder is writing, or no MSHR free
  logic blocked;        // the line of a compare-and-set under way, in no MSHR

  // ---------------------------------------------------------------------------
  // P3: slot, bank conflicts, array read
  // ---------------------------------------------------------------------------
  assign ld_word = ld_i.req_vaddr[5:3];
  assign aux_word = aux_paddr[5:3];

  always_comb begin : p_need
    for (int unsigned b = 0; b < BANKS; b++) begin
      logic [BANK_BITS-1:0] ld_way;
      logic [BANK_BITS-1:0] aux_way;
      ld_way = BANK_BITS'(b) - ld_word;
      aux_way = BANK_BITS'(b) - aux_word;
      ld_need[b] = 32'(ld_way) < WAYS;
      aux_need[b] = 32'(aux_way) < WAYS;
    end
  end

  assign busy_banks = {BANKS{seq_bank_busy}} | fixed_banks;
  assign ld_conflict = ((ld_need & busy_banks) != '0) || seq_tl_busy;
  assign aux_conflict = ((aux_need & busy_banks) != '0) || seq_tl_busy;
  assign aux_grant = aux_req && !aux_conflict && (!ld_i.req_valid || aux_bump_ok);

  assign ld_rd_en = aux_grant || (ld_i.req_valid && !ld_conflict);
  assign ld_rd_set = aux_grant ? aux_paddr[LINE_OFFSET_BITS+:SET_BITS] :
                                 ld_i.req_vaddr[LINE_OFFSET_BITS+:SET_BITS];
  assign ld_rd_word = aux_grant ? aux_word : ld_word;
  assign p3_need = !ld_rd_en ? '0 : (aux_grant ? aux_need : ld_need);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p4_ld_q <= 1'b0;
      p4_aux_q <= 1'b0;
      p4_replay_q <= 1'b0;
    end else begin
      p4_ld_q <= ld_i.req_valid;
      p4_aux_q <= aux_grant;
      p4_replay_q <= ld_i.req_valid && (aux_grant || ld_conflict);
    end
  end

  always_ff @(posedge clk) begin
    if (ld_rd_en) begin
      p4_set_q <= ld_rd_set;
    end
  end

  // ---------------------------------------------------------------------------
  // P4: tag compare, way select
  // ---------------------------------------------------------------------------
  assign p4_paddr = p4_aux_q ? aux_paddr : ld_i.s4_paddr;

  always_comb begin : p_hit
    hit_way = '0;
    hit_data = '0;
    for (int unsigned v = 0; v < WAYS; v++) begin
      hitvec[v] = valid_q[p4_set_q][v] && (ld_tags[v] == p4_paddr[PADDR_BITS-1:TAG_LSB]);
      if (hitvec[v]) hit_way = WAY_BITS'(v);
      hit_data |= hitvec[v] ? ld_way_word[v] : '0;
    end
  end

  assign hit = |hitvec;

  // Address bits the pipeline does not need: the byte offset (the LSU aligns), the word
  // (registered in P3), the virtual page number (the tag is physical) and the size
  (* unused *) logic unused_addr_bits;
  assign unused_addr_bits = ^{ld_i.req_vaddr[63:TAG_LSB], ld_i.req_vaddr[2:0], ld_i.req_size,
                              p4_paddr[LINE_OFFSET_BITS-1:0], aux_paddr[2:0]};

  // ---------------------------------------------------------------------------
  // P4: miss handling (the access of P4 is the auxiliary one, or the LSU load when it
  // was neither bumped nor in conflict)
  // ---------------------------------------------------------------------------
  assign b_line = p4_paddr[PADDR_BITS-1:LINE_OFFSET_BITS];
  assign b_word = p4_paddr[5:3];
  assign miss_wait = b_match ? !b_match_writing : (!b_err && b_free);
  assign miss_retry = b_match ? b_match_writing : (!b_err && !b_free);
  // A refill of the line of a compare-and-set at memory could read it before the exclusive
  // write and bring back a copy without the update (the compare-and-set itself never
  // allocates: its line is the blocked one)
  assign blocked = cas_block && (b_line == cas_line) && !b_match;

  always_comb begin : p_alloc
    b_alloc = 1'b0;
    if (p4_aux_q) begin
      b_alloc = !hit && !b_match && !b_err && b_free && !blocked;
    end else if (p4_ld_q && !p4_replay_q) begin
      b_alloc = !hit && !b_match && !b_err && b_free && !blocked && !ld_i.s4_kill;
    end
  end

  // LSU response
  always_comb begin : p_resp
    ld_i.resp_valid = p4_ld_q;
    ld_i.resp_hit = 1'b0;
    ld_i.resp_miss = 1'b0;
    ld_i.resp_replay = 1'b0;
    ld_i.resp_err = 1'b0;
    ld_i.resp_cause = REPLAY_BANK_CONFLICT;
    ld_i.resp_mshr = b_match ? mshr_idx_t'(b_match_idx) : mshr_idx_t'(b_free_idx);
    ld_i.resp_data = hit ? hit_data : b_buf_word;
    if (p4_ld_q) begin
      if (p4_replay_q) begin
        ld_i.resp_replay = 1'b1;
      end else if (hit) begin
        ld_i.resp_hit = 1'b1;
      end else if (b_match && b_buf_hit) begin
        ld_i.resp_hit = 1'b1;
      end else if (b_match) begin
        // Never a miss in the cycle of the MSHR's notification: the load would not see it
        ld_i.resp_replay = b_match_writing || (wake_now && wake_idx == b_match_idx);
        ld_i.resp_miss = !ld_i.resp_replay;
      end else if (b_err) begin
        ld_i.resp_err = 1'b1;
      end else if (blocked) begin
        ld_i.resp_replay = 1'b1;
      end else if (b_free) begin
        ld_i.resp_miss = 1'b1;
      end else begin
        // No MSHR free: the LSU waits for the next refill_valid; in a cycle with one the
        // load is sent back as a conflict, so that it cannot miss its wake-up, and so while
        // an MSHR is held for its error record (it frees without a notification)
        ld_i.resp_replay = 1'b1;
        ld_i.resp_cause = (wake_now || err_hold) ? REPLAY_BANK_CONFLICT : REPLAY_DCACHE_MISS;
      end
    end
  end

  assign perf_bank_conflict = p4_ld_q && !ld_i.s4_kill && ld_i.resp_replay &&
      (ld_i.resp_cause == REPLAY_BANK_CONFLICT);
  // Secondary miss (event 31, loads): an LSU load answered with a miss whose line an MSHR
  // already holds, so that it waits for that refill. Not a load answered from the line
  // buffer, nor one sent back while the holder writes its line or in the holder's
  // notification cycle (it asks again), nor an auxiliary access (page walk, LR, SC, AMO).
  assign perf_secondary_miss = ld_i.resp_miss && b_match && !ld_i.s4_kill;

  // A load sent back for want of an MSHR waits for any notification; early-restart pulses
  // free no MSHR, so they are held back until the next final pulse has woken such loads
  logic full_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_wait_q <= 1'b0;
    end else if (p4_ld_q && ld_i.resp_replay && ld_i.resp_cause == REPLAY_DCACHE_MISS) begin
      full_wait_q <= 1'b1;
    end else if (refill_now) begin
      full_wait_q <= 1'b0;
    end
  end

  assign full_wait = full_wait_q;

  // Auxiliary outcome
  assign p4_aux = p4_aux_q;
  assign p4_hit = hit;
  assign p4_way = hit_way;
  assign p4_set = p4_set_q;
  assign p4_data = hit_data;
  assign p4_wait_mshr = !hit && miss_wait;
  assign p4_held = !hit && b_match;
  assign p4_mshr = b_match ? b_match_idx : b_free_idx;
  assign p4_err = !hit && !b_match && b_err;
  assign p4_retry = !hit && miss_retry;

  assign touch_en = hit && (p4_aux_q || (p4_ld_q && !p4_replay_q && !ld_i.s4_kill));
  assign touch_way = hit_way;

  // Refill notification to the LSU: an MSHR's line was written, or its critical beat is in
  // its line buffer
  assign ld_i.refill_valid = wake_now;
  assign ld_i.refill_mshr = wh_core_pkg::mshr_idx_t'(wake_idx);

endmodule
