// wh_dcache_aux: auxiliary engine of the L1 data cache (page walkers and cacheable head
// accesses).
//
// Function: one operation at a time, taken from the page-walker port (PTE read, or the
//   compare-and-set of the A/D update) or from the head port (LR, SC, AMOs), alternating
//   when both ask. The operation asks for the load pipeline's P3 slot, is looked up in P4
//   and, on a hit, answers (reads) or writes the new doubleword formed by the AMO ALU in P5.
//   A miss waits for the refill of the MSHR holding the line (or for a free MSHR) and asks
//   again; a failed refill answers with an error. An SC that misses fails and answers 1. An
//   LR hit holds its line for RESV_HOLD_CYCLES (resv_*). A compare-and-set is made at
//   memory: its line is written back if dirty and invalidated (flush_*), the write-back
//   completes, then the uncached engine performs the exclusive pair (cas_*); no MSHR is
//   allocated for the line meanwhile (cas_block). Atomic operations issue only with the
//   store pipeline empty, close ST0 while held, and keep the sequencer from starting
//   between their read and their write.
// Latency: a read hit accepted in t answers in t+3, an atomic hit in t+4 (at the earliest).
// Handshakes: req_valid/req_ready on both ports (ready in A_IDLE for the granted side);
//   one response per request, registered; flushes do not affect the engine.
module wh_dcache_aux #(
  parameter int unsigned SETS = 64,
  parameter int unsigned NM = 8,
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = wh_dcache_pkg::BANK_BITS,
  localparam int unsigned IDX_BITS = (NM > 1) ? $clog2(NM) : 1
) (
  input  logic                        clk,
  input  logic                        rst_n,
  // Page walkers
  wh_ptw_if.dcache                    ptw_i,
  // Cacheable head accesses (head_i with req_io = 0)
  input  logic                        head_valid,
  output logic                        head_ready,
  input  wh_core_pkg::mem_op_e        head_op,
  input  wh_core_pkg::mem_size_e      head_size,
  input  wh_core_pkg::paddr_t         head_paddr,
  input  logic [63:0]                 head_wdata,
  output logic                        head_resp_valid,
  output logic [63:0]                 head_resp_rdata,
  output logic                        head_resp_err,
  // Load pipeline P3 slot and P4 outcome
  output logic                        aux_req,
  output logic                        aux_bump_ok,
  output wh_core_pkg::paddr_t         aux_paddr,
  input  logic                        aux_grant,
  input  logic                        p4_hit,
  input  logic [WAY_BITS-1:0]         p4_way,
  input  logic [SET_BITS-1:0]         p4_set,
  input  logic [63:0]                 p4_data,
  input  logic                        p4_wait_mshr,
  input  logic                        p4_held,       // an MSHR holds the line
  input  logic                        p4_retry,      // its holder writes it, or no MSHR free
  input  logic [IDX_BITS-1:0]         p4_mshr,
  input  logic                        p4_err,
  // MSHR events
  input  logic                        refill_valid,
  input  logic [IDX_BITS-1:0]         refill_idx,
  input  logic                        mshr_any_free,
  // Atomic operation guards and effects
  input  logic                        clean_req,     // fence.i clean: no A/D update taken
  input  logic                        st_pipe_empty,
  input  logic                        seq_idle,
  input  logic                        seq_go,
  output logic                        atomic_held,   // closes ST0
  output logic                        atomic_busy,   // between read and write: no install
  output logic                        dw_wr_en,
  output logic [SET_BITS-1:0]         dw_wr_set,
  output logic [WAY_BITS-1:0]         dw_wr_way,
  output logic [2:0]                  dw_wr_word,
  output logic [63:0]                 dw_wr_data,
  output logic [wh_dcache_pkg::BANKS-1:0] wr_banks,
  // The operation under way came from the page walkers (privileged bus accesses)
  output logic                        walk_op,
  // Line an install is replacing (an LR hit on it is retried)
  input  logic                        repl_valid,
  input  logic [SET_BITS-1:0]         repl_set,
  input  logic [WAY_BITS-1:0]         repl_way,
  // Line held after an LR (no victim of an install)
  output logic                        resv_hold,
  output logic [SET_BITS-1:0]         resv_set,
  output logic [WAY_BITS-1:0]         resv_way,
  // Compare-and-set: write-back and invalidation of its line by the sequencer
  output logic                        flush_req,
  output logic [SET_BITS-1:0]         flush_set,
  output logic [WAY_BITS-1:0]         flush_way,
  output wh_core_pkg::line_addr_t     flush_line,
  input  logic                        flush_done,
  input  logic                        wb_pending,    // a write-back of flush_line is in the WBB
  // Compare-and-set: no MSHR is allocated for its line while it is under way
  output logic                        cas_block,
  output wh_core_pkg::line_addr_t     cas_line,
  // Compare-and-set at memory (uncached engine)
  output logic                        cas_valid,
  input  logic                        cas_ready,
  output wh_core_pkg::paddr_t         cas_paddr,
  output logic [63:0]                 cas_cmp,
  output logic [63:0]                 cas_new,
  input  logic                        cas_resp_valid,
  input  logic [63:0]                 cas_resp_rdata,
  input  logic                        cas_resp_err,
  input  logic                        cas_resp_retry
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  localparam int unsigned WAIT_BITS = $clog2(AUX_WAIT_MAX + 1);
  localparam int unsigned HOLD_BITS = $clog2(RESV_HOLD_CYCLES + 1);

  aux_state_e state_q;
  logic src_ptw_q;           // the operation came from the page walkers
  logic walker_q;
  logic cas_q;               // page-walker compare-and-set (A/D update)
  logic [63:0] cmp_q;        // its compare value
  logic sc_fail_q;           // SC missed: no write, answers 1
  logic retry_q;             // compare-and-set: the exclusive write was lost
  mem_op_e op_q;
  mem_size_e size_q;
  paddr_t paddr_q;
  logic [63:0] operand_q;
  logic [63:0] data_q;       // old doubleword (the response)
  logic err_q;
  logic [WAY_BITS-1:0] way_q;
  logic [SET_BITS-1:0] set_q;
  logic [IDX_BITS-1:0] mshr_q;
  logic [WAIT_BITS-1:0] wait_q;
  logic prefer_ptw_q;
  logic lr_on_victim;
  logic atomic_q;
  logic ptw_ok;
  logic take_ptw;
  logic take_head;
  logic new_atomic;
  logic issue_ok;
  logic [63:0] new_value;
  logic [7:0] wr_mask;
  logic is_cas;

  // ---------------------------------------------------------------------------
  // Request capture, alternating between the walkers and the head port
  // ---------------------------------------------------------------------------
  // An A/D update is not taken during a fence.i clean, which must end with no dirty line
  assign ptw_ok = ptw_i.req_valid && !(ptw_i.req_cas && clean_req);
  assign take_ptw = (state_q == A_IDLE) && ptw_ok && (!head_valid || prefer_ptw_q);
  assign take_head = (state_q == A_IDLE) && head_valid && !take_ptw;
  assign ptw_i.req_ready = take_ptw;
  assign head_ready = take_head;
  assign new_atomic = take_ptw ? ptw_i.req_cas :
      (head_op != MEM_LOAD && head_op != MEM_LR && head_op != MEM_STORE);

  // ---------------------------------------------------------------------------
  // P3 request
  // ---------------------------------------------------------------------------
  assign issue_ok = !atomic_q || (st_pipe_empty && seq_idle && !seq_go);
  assign aux_req = (state_q == A_ISSUE) && issue_ok;
  assign aux_bump_ok = (32'(wait_q) >= AUX_WAIT_MAX);
  assign aux_paddr = paddr_q;

  assign atomic_held = atomic_q && (state_q != A_IDLE) && (state_q != A_RESP);
  assign atomic_busy = atomic_q && ((state_q == A_P4) || (state_q == A_WRITE));

  // ---------------------------------------------------------------------------
  // P5: atomic write of an SC or an AMO
  // ---------------------------------------------------------------------------
  assign new_value = amo_result(op_q, size_q == MEM_SIZE_W, paddr_q[2], data_q, operand_q);
  assign wr_mask = size_mask(size_q, paddr_q[2:0]);
  assign dw_wr_en = (state_q == A_WRITE);
  assign dw_wr_set = set_q;
  assign dw_wr_way = way_q;
  assign dw_wr_word = paddr_q[5:3];
  assign dw_wr_data = merge_bytes(data_q, new_value, wr_mask);

  always_comb begin : p_wr_banks
    wr_banks = '0;
    if (dw_wr_en) wr_banks[bank_of(paddr_q[5:3], way_q)] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Responses (registered: A_RESP)
  // ---------------------------------------------------------------------------
  assign ptw_i.resp_valid = (state_q == A_RESP) && src_ptw_q;
  assign walk_op = src_ptw_q;
  assign ptw_i.resp_walker = walker_q;
  assign ptw_i.resp_data = data_q;
  assign ptw_i.resp_err = err_q;
  assign ptw_i.resp_retry = retry_q;
  assign head_resp_valid = (state_q == A_RESP) && !src_ptw_q;
  assign head_resp_rdata = (op_q == MEM_SC) ? {63'd0, sc_fail_q} : data_q;
  assign head_resp_err = err_q;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= A_IDLE;
      prefer_ptw_q <= 1'b0;
      atomic_q <= 1'b0;
      src_ptw_q <= 1'b0;
      err_q <= 1'b0;
      retry_q <= 1'b0;
      wait_q <= '0;
    end else begin
      case (state_q)
        A_IDLE: begin
          if (take_ptw || take_head) begin
            state_q <= A_ISSUE;
            src_ptw_q <= take_ptw;
            atomic_q <= new_atomic;
            prefer_ptw_q <= !take_ptw;
            err_q <= 1'b0;
            retry_q <= 1'b0;
            wait_q <= '0;
          end
        end
        A_ISSUE: begin
          if (aux_grant) begin
            state_q <= A_P4;
            wait_q <= '0;
          end else if (!aux_bump_ok) begin
            wait_q <= wait_q + 1'b1;
          end
        end
        A_P4: begin
          if (is_cas) begin
            // The line leaves the cache before the exclusive pair: written back if dirty
            // and invalidated when it hits; after the refill of an MSHR holding it, looked up
            // again; otherwise only an outstanding write-back of it is waited for
            if (p4_hit) state_q <= A_FLUSH;
            else if (p4_held && !p4_retry) state_q <= A_WAIT_REFILL;
            else if (p4_held) state_q <= A_ISSUE;
            else state_q <= A_WB_WAIT;
          end else if (lr_on_victim) begin
            state_q <= A_ISSUE;
          end else if (p4_hit) begin
            state_q <= atomic_q ? A_WRITE : A_RESP;
          end else if (op_q == MEM_SC && !src_ptw_q) begin
            state_q <= A_RESP;
          end else if (p4_err) begin
            err_q <= 1'b1;
            state_q <= A_RESP;
          end else if (p4_wait_mshr) begin
            state_q <= A_WAIT_REFILL;
          end else begin
            state_q <= A_WAIT_FREE;
          end
        end
        A_WRITE: state_q <= A_RESP;
        A_WAIT_REFILL: begin
          if (refill_valid && refill_idx == mshr_q) state_q <= A_ISSUE;
        end
        A_WAIT_FREE: begin
          if (mshr_any_free) state_q <= A_ISSUE;
        end
        A_FLUSH: begin
          if (flush_done) state_q <= A_WB_WAIT;
        end
        // AXI does not order the exclusive read after a write-back on another ID
        A_WB_WAIT: begin
          if (!wb_pending) state_q <= A_MEM_REQ;
        end
        A_MEM_REQ: begin
          if (cas_ready) state_q <= A_MEM_WAIT;
        end
        A_MEM_WAIT: begin
          if (cas_resp_valid) begin
            err_q <= cas_resp_err;
            retry_q <= cas_resp_retry;
            state_q <= A_RESP;
          end
        end
        A_RESP: state_q <= A_IDLE;
        default: state_q <= A_IDLE;
      endcase
    end
  end

  // Operation record and P4 results (datapath)
  always_ff @(posedge clk) begin
    if (take_ptw) begin
      walker_q <= ptw_i.req_walker;
      cas_q <= ptw_i.req_cas;
      op_q <= MEM_LOAD;
      size_q <= MEM_SIZE_D;
      paddr_q <= {ptw_i.req_paddr[PADDR_BITS-1:3], 3'b000};
      operand_q <= ptw_i.req_new_data;
      cmp_q <= ptw_i.req_cmp_data;
    end else if (take_head) begin
      walker_q <= 1'b0;
      cas_q <= 1'b0;
      op_q <= head_op;
      size_q <= head_size;
      paddr_q <= head_paddr;
      operand_q <= head_wdata;
    end
    if (state_q == A_P4) begin
      data_q <= p4_data;
      way_q <= p4_way;
      set_q <= p4_set;
      mshr_q <= p4_mshr;
      sc_fail_q <= !p4_hit;
    end else if (state_q == A_MEM_WAIT && cas_resp_valid) begin
      data_q <= cas_resp_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Compare-and-set at memory. The PTE's line leaves the cache first (a dirty copy is
  // written back: memory is then current, and no later write-back can overwrite the
  // update), and no MSHR may allocate the line until the pair has ended: a refill read
  // issued before the exclusive write could bring the line back without the update. The
  // store drain is closed (atomic_held), and LSU loads that would allocate replay. A walk
  // after a failed compare re-reads the line from memory.
  // ---------------------------------------------------------------------------
  assign is_cas = src_ptw_q && cas_q;
  assign flush_req = (state_q == A_FLUSH);
  assign flush_set = set_q;
  assign flush_way = way_q;
  assign flush_line = paddr_q[PADDR_BITS-1:LINE_OFFSET_BITS];
  assign cas_block = (state_q != A_IDLE) && is_cas;
  assign cas_line = paddr_q[PADDR_BITS-1:LINE_OFFSET_BITS];
  assign cas_valid = (state_q == A_MEM_REQ);
  assign cas_paddr = paddr_q;
  assign cas_cmp = cmp_q;
  assign cas_new = operand_q;

  // ---------------------------------------------------------------------------
  // Reserved line: an LR hit holds its line against eviction for RESV_HOLD_CYCLES, so
  // that a constrained LR/SC loop (at most 16 instructions between LR and SC) finds it at
  // its SC; the SC's lookup ends the hold. A hold never stalls an install (the sequencer
  // takes another way), so an unconstrained loop cannot keep the line forever.
  // ---------------------------------------------------------------------------
  logic [HOLD_BITS-1:0] hold_left_q;
  logic lr_hit;
  logic sc_lookup;

  // An LR that hits the line an install has chosen as its victim (the hold did not cover
  // it: the choice was made before the hit) would lose its reservation at once: it is
  // looked up again and then misses, refills and holds the new copy
  assign lr_on_victim = (state_q == A_P4) && !src_ptw_q && (op_q == MEM_LR) && p4_hit &&
      repl_valid && (repl_set == p4_set) && (repl_way == p4_way);
  assign lr_hit = (state_q == A_P4) && !src_ptw_q && (op_q == MEM_LR) && p4_hit &&
      !lr_on_victim;
  assign sc_lookup = (state_q == A_P4) && !src_ptw_q && (op_q == MEM_SC);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_left_q <= '0;
    end else if (lr_hit) begin
      hold_left_q <= HOLD_BITS'(RESV_HOLD_CYCLES);
    end else if (sc_lookup) begin
      hold_left_q <= '0;
    end else if (hold_left_q != '0) begin
      hold_left_q <= hold_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lr_hit) begin
      resv_set <= p4_set;
      resv_way <= p4_way;
    end
  end

  assign resv_hold = (hold_left_q != '0);

endmodule
