// wh_lsu_head: accesses performed only at the ROB head (uncached loads and stores, LR, SC,
// AMOs) and the LR/SC reservation.
//
// Function: one access at a time. It triggers the re-translation of an uncached load (LQ
//   head) or store (SQ commit entry) once it is the ROB head, and captures the op from the
//   WB stage (LR, SC and AMOs are captured after their first translation: the scheduler
//   issues them only at the head). LR, SC and AMOs wait until every older store has
//   drained; SC checks and clears the reservation (a failing SC makes no access and
//   returns 1; an SC whose line the cache no longer holds fails there and answers 1). The
//   request goes out on wh_dcache_head_if; the response is selected and extended (uncached
//   load by size and signedness, an uncached FLW NaN-boxed, LR and AMO sign-extended, SC
//   the cache's 0 or 1). A result for a register is written back through the S+3 slot
//   (the pipe completes it; an uncached FP load's result goes to the FP file); otherwise,
//   and on a bus error (access fault), lsu_head completes from here. LR sets the
//   reservation (its 64-byte line); a trap or debug-entry flush and the eviction notice of
//   that line from the D-cache clear it.
// Latency: capture to request 1 cycle (uncached) or after the drain; completion registered.
// Handshakes: req_valid/req_ready, then resp_valid; a flush drops a request not taken and
//   discards the response of one taken.
module wh_lsu_head (
  // Clock and synchronous reset
  input  logic                           clk,
  input  logic                           rst_n,
  // Flush
  input  logic                           flush,
  input  wh_core_pkg::flush_kind_e       flush_kind,
  // ROB head
  input  logic                           head_valid,
  input  wh_core_pkg::rob_idx_t          head_idx,
  // Triggers: LQ head entry waiting for the ROB head, SQ commit entry (uncached store)
  input  logic                           lq_io_wait,
  input  wh_core_pkg::rob_idx_t          lq_rob_idx,
  output logic                           lq_trigger,
  input  logic                           sq_io_store,
  input  wh_core_pkg::rob_idx_t          sq_rob_idx,
  output logic                           sq_trigger,
  // Capture from WB
  output logic                           can_capture,
  input  wh_lsu_pkg::head_cap_t          capture,
  input  logic                           wb_head_nocap,
  // SQ: older stores drained, store data at the commit pointer, entry done
  input  logic                           older_drained,
  input  wh_isa_pkg::xlen_t              sq_wdata,
  output logic                           sq_drained,
  output wh_lsu_pkg::qidx_t              sq_drained_idx,
  // Head port of the D-cache
  output logic                           req_valid,
  input  logic                           req_ready,
  output wh_core_pkg::mem_op_e           req_op,
  output wh_core_pkg::mem_size_e         req_size,
  output wh_core_pkg::paddr_t            req_paddr,
  output wh_isa_pkg::xlen_t              req_wdata,
  output logic                           req_io,
  input  logic                           resp_valid,
  input  wh_isa_pkg::xlen_t              resp_rdata,
  input  logic                           resp_err,
  // Eviction notice of the D-cache (a valid line left the cache)
  input  logic                           evict_valid,
  input  wh_core_pkg::line_addr_t        evict_line,
  // Register write-back through the S+3 slot
  output logic                           wb_req,
  input  logic                           wb_grant,
  input  logic                           wb_done,
  output wh_isa_pkg::xlen_t              wb_data,
  output wh_core_pkg::preg_t             wb_pdst,
  output logic                           wb_fp,
  output wh_core_pkg::rob_idx_t          wb_rob_idx,
  output logic                           wb_is_io,
  output wh_lsu_pkg::qidx_t              wb_lq_idx,
  // Completion without a register write
  output wh_core_pkg::complete_t         complete
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  typedef enum logic [3:0] {
    H_IDLE,
    H_LD_XLATE,
    H_ST_XLATE,
    H_DRAIN,
    H_REQ,
    H_RESP,
    H_WB,
    H_WB_PIPE,
    H_DISCARD
  } head_state_e;

  head_state_e state_q;
  head_state_e state_d;
  head_cap_t   cap_q;
  xlen_t       result_q;
  logic        res_valid_q;
  line_addr_t  res_line_q;
  complete_t   comp_q;
  logic        comp_valid_q;

  // ---------------------------------------------------------------------------
  // Decode of the captured op
  // ---------------------------------------------------------------------------
  logic cap_is_io;
  logic cap_has_rd;
  logic cap_is_store;
  logic res_hit;

  assign cap_is_io    = (cap_q.kind == HK_IO_LOAD) || (cap_q.kind == HK_IO_STORE);
  assign cap_has_rd   = (cap_q.kind != HK_IO_STORE) && cap_q.pdst_valid;
  assign cap_is_store = (cap_q.kind != HK_IO_LOAD);
  assign res_hit      = res_valid_q && (res_line_q == cap_q.paddr[PADDR_BITS-1:6]);

  assign can_capture = (state_q == H_IDLE) || (state_q == H_LD_XLATE) ||
      (state_q == H_ST_XLATE);

  // Triggers when idle; the uncached load first
  assign lq_trigger = (state_q == H_IDLE) && !flush && !capture.valid && head_valid &&
      lq_io_wait && (lq_rob_idx == head_idx);
  assign sq_trigger = (state_q == H_IDLE) && !flush && !capture.valid && !lq_trigger &&
      head_valid && sq_io_store && (sq_rob_idx == head_idx);

  // ---------------------------------------------------------------------------
  // Response data
  // ---------------------------------------------------------------------------
  xlen_t resp_value;

  always_comb begin : p_resp_value
    resp_value = load_extract(resp_rdata, cap_q.paddr[2:0], cap_q.size, 1'b0, 1'b0);
    if (cap_q.kind == HK_IO_LOAD) begin
      resp_value =
          load_extract(resp_rdata, cap_q.paddr[2:0], cap_q.size, cap_q.is_unsigned, cap_q.fp);
    end else if (cap_q.kind == HK_SC) begin
      resp_value = {{(XLEN - 1) {1'b0}}, resp_rdata[0]};
    end
  end

  // ---------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------
  logic resp_ok;
  logic resp_fail;
  logic sc_fail;

  assign resp_ok   = (state_q == H_RESP) && resp_valid && !resp_err && !flush;
  assign resp_fail = (state_q == H_RESP) && resp_valid && resp_err && !flush;
  assign sc_fail   = (state_q == H_DRAIN) && older_drained && (cap_q.kind == HK_SC) &&
      !res_hit && !flush;

  always_comb begin : p_state_next
    state_d = state_q;
    case (state_q)
      H_IDLE, H_LD_XLATE, H_ST_XLATE: begin
        if (capture.valid) begin
          state_d = ((capture.kind == HK_IO_LOAD) || (capture.kind == HK_IO_STORE)) ?
              H_REQ : H_DRAIN;
        end else if (lq_trigger) begin
          state_d = H_LD_XLATE;
        end else if (sq_trigger) begin
          state_d = H_ST_XLATE;
        end else if (wb_head_nocap) begin
          state_d = H_IDLE;
        end
      end
      H_DRAIN: begin
        if (older_drained) begin
          if (sc_fail) begin
            state_d = cap_q.pdst_valid ? H_WB : H_IDLE;
          end else begin
            state_d = H_REQ;
          end
        end
      end
      H_REQ: begin
        if (req_ready) state_d = H_RESP;
      end
      H_RESP: begin
        if (resp_valid) begin
          state_d = (!resp_err && cap_has_rd) ? H_WB : H_IDLE;
        end
      end
      H_WB: begin
        if (wb_grant) state_d = H_WB_PIPE;
      end
      H_WB_PIPE: begin
        if (wb_done) state_d = H_IDLE;
      end
      H_DISCARD: begin
        if (resp_valid) state_d = H_IDLE;
      end
      default: state_d = H_IDLE;
    endcase
    // A flush ends everything but a request the cache has taken
    if (flush) begin
      if ((state_q == H_REQ && req_ready) || (state_q == H_RESP && !resp_valid) ||
          (state_q == H_DISCARD && !resp_valid)) begin
        state_d = H_DISCARD;
      end else begin
        state_d = H_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign req_valid = (state_q == H_REQ);
  assign req_size  = cap_q.size;
  assign req_paddr = cap_q.paddr;
  // The operand is the data of the SQ entry at the commit pointer, which is the captured
  // store, SC or AMO itself (it is the ROB head, so every older store is committed). An
  // uncached load has no SQ entry: the entry at the commit pointer is a younger store whose
  // data may be written while the request waits, so the field is forced to zero to hold the
  // request stable until req_ready.
  assign req_wdata = cap_is_store ? sq_wdata : '0;
  assign req_io    = cap_is_io;

  always_comb begin : p_req_op
    req_op = cap_q.mem_op;
    if (cap_q.kind == HK_IO_LOAD) begin
      req_op = MEM_LOAD;
    end else if (cap_q.kind == HK_IO_STORE) begin
      req_op = MEM_STORE;
    end
  end

  assign wb_req     = (state_q == H_WB) && !flush;
  assign wb_data    = result_q;
  assign wb_pdst    = cap_q.pdst;
  assign wb_fp      = cap_q.fp;
  assign wb_rob_idx = cap_q.rob_idx;
  assign wb_is_io   = (cap_q.kind == HK_IO_LOAD);
  assign wb_lq_idx  = cap_q.lq_idx;

  // The memory effect of a store-type access is done (drain passes its SQ entry)
  assign sq_drained     = (resp_ok && cap_is_store) || sc_fail;
  assign sq_drained_idx = cap_q.sq_idx;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic comp_valid_d;
  assign comp_valid_d = (resp_ok && !cap_has_rd) || resp_fail || (sc_fail && !cap_q.pdst_valid);

  always_ff @(posedge clk) begin : p_state_regs
    if (!rst_n) begin
      state_q      <= H_IDLE;
      res_valid_q  <= 1'b0;
      comp_valid_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      comp_valid_q <= comp_valid_d;
      // Reservation: set by LR, cleared by every SC, by trap and debug entry, and when its
      // line leaves the D-cache (also a notice in the cycle of the LR's response, for a line
      // replaced after the LR's lookup)
      if (flush && (flush_kind == FLUSH_TRAP || flush_kind == FLUSH_DEBUG)) begin
        res_valid_q <= 1'b0;
      end else if (resp_ok && cap_q.kind == HK_LR) begin
        res_valid_q <= !(evict_valid && evict_line == cap_q.paddr[PADDR_BITS-1:6]);
      end else if (state_q == H_DRAIN && older_drained && cap_q.kind == HK_SC) begin
        res_valid_q <= 1'b0;
      end else if (evict_valid && evict_line == res_line_q) begin
        res_valid_q <= 1'b0;
      end
    end
  end

  // Completion without a register write, or with a bus error (payload)
  always_ff @(posedge clk) begin : p_comp_regs
    if (comp_valid_d) begin
      comp_q.valid           <= 1'b1;
      comp_q.rob_idx         <= cap_q.rob_idx;
      comp_q.exc_valid       <= resp_fail;
      comp_q.exc_code        <= (cap_q.kind == HK_IO_LOAD || cap_q.kind == HK_LR) ?
          EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      comp_q.tval            <= cap_q.vaddr;
      comp_q.order_violation <= 1'b0;
      comp_q.is_io           <= cap_is_io;
      comp_q.fflags          <= '0;
    end
  end

  always_ff @(posedge clk) begin : p_data_regs
    if (capture.valid && can_capture) begin
      cap_q <= capture;
    end
    if (resp_ok) begin
      result_q <= resp_value;
    end else if (sc_fail) begin
      result_q <= 64'd1;
    end
    if (resp_ok && cap_q.kind == HK_LR) begin
      res_line_q <= cap_q.paddr[PADDR_BITS-1:6];
    end
  end

  always_comb begin : p_complete
    complete       = comp_q;
    complete.valid = comp_valid_q;
  end

endmodule
