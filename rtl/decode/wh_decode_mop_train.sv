// wh_decode_mop_train: MOP pointer training and detector event counters.
//
// Function: merges the detector's decisions into one record per fetch-block visit
//   (consecutive decisions with the same ftq_idx and block address); a closed record
//   whose computed pointers differ from the delivered ones at some known position is
//   pushed into a write queue of MPT_WQ_DEPTH entries (records that find it full are
//   dropped). The queue head is written into the MPT, one write a cycle. Refusal
//   reasons and stale delivered pointers are counted in backlog counters that give one
//   pulse a cycle each on perf_o.
// Latency: decisions in cycle u close records at the end of u; a pushed record is
//   presented to the MPT from u+1. Event pulses follow their decisions by one cycle or
//   more.
// Handshakes: the MPT takes wr_valid_o every cycle (no ready). brk_i discards the
//   decisions of its cycle and the open record; queue_clear_i empties the queue.
module wh_decode_mop_train #(
  parameter int unsigned W = 4
) (
  // Clock and reset
  input  logic                                clk,
  input  logic                                rst_n,
  // Decisions of the detector (registered there), oldest in slot 0
  input  logic                      [W-1:0]   dec_valid_i,
  input  wh_decode_pkg::mop_dec_t   [W-1:0]   dec_i,
  // Break (kill, flush, grouping disabled) and queue clear (fence.i, grouping disabled)
  input  logic                                brk_i,
  input  logic                                queue_clear_i,
  // Training write to the MPT
  output logic                                wr_valid_o,
  output wh_decode_pkg::mpt_wr_t              wr_o,
  // Performance events
  output wh_core_pkg::perf_decode_t           perf_o
);
  import wh_core_pkg::*;
  import wh_decode_pkg::*;

  localparam int unsigned QPTR_BITS = $clog2(MPT_WQ_DEPTH);
  localparam int unsigned QCNT_BITS = $clog2(MPT_WQ_DEPTH + 1);
  localparam int unsigned PUSH_BITS = $clog2(W + 1);

  if (!wh_cfg_pkg::is_pow2(MPT_WQ_DEPTH) || (MPT_WQ_DEPTH < 2)) begin : g_check_queue
    $fatal(1, "wh_decode_mop_train: MPT_WQ_DEPTH must be a power of two of at least 2");
  end

  // Record of one fetch-block visit
  typedef struct packed {
    logic valid;
    blk_addr_t blk;
    ftq_idx_t ftq_idx;
    logic [BLOCK_POS-1:0] known;
    mpt_ptr_t [BLOCK_POS-1:0] ptr;  // computed pointers at the known positions
    logic changed;
    logic any_valid;
  } record_t;

  // A decided instruction at position pos merged into a record
  function automatic record_t merge(record_t r, ftq_offset_t pos, mpt_ptr_t new_ptr,
                                    mpt_ptr_t old_ptr);
    record_t m;
    m = r;
    m.known[pos] = 1'b1;
    m.ptr[pos] = new_ptr;
    m.changed = r.changed || !ptr_equal(new_ptr, old_ptr);
    m.any_valid = r.any_valid || new_ptr.valid;
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  record_t rec_q;
  record_t rec_d;
  logic [W-1:0] close;  // a changed record closes before slot i
  mpt_wr_t [W-1:0] close_wr;

  always_comb begin : p_records
    record_t cur;
    cur = rec_q;
    close = '0;
    close_wr = '0;
    for (int unsigned i = 0; i < W; i++) begin
      if (dec_valid_i[i]) begin
        if (!cur.valid || (cur.blk != dec_i[i].blk) || (cur.ftq_idx != dec_i[i].ftq_idx)) begin
          // The open record closes; its write has invalid pointers at the positions the
          // visit did not see
          close[i] = cur.valid && cur.changed;
          close_wr[i].blk = cur.blk;
          close_wr[i].any_valid = cur.any_valid;
          for (int unsigned p = 0; p < BLOCK_POS; p++) begin
            close_wr[i].ptr[p] = cur.known[p] ? cur.ptr[p] : '0;
          end
          cur = '0;
          cur.valid = 1'b1;
          cur.blk = dec_i[i].blk;
          cur.ftq_idx = dec_i[i].ftq_idx;
        end
        cur = merge(cur, dec_i[i].pos, dec_i[i].new_ptr, dec_i[i].old_ptr);
      end
    end
    rec_d = cur;
    if (brk_i) begin
      rec_d.valid = 1'b0;
      close = '0;
    end
  end

  always_ff @(posedge clk) begin : p_record_valid
    if (!rst_n) begin
      rec_q.valid <= 1'b0;
    end else begin
      rec_q.valid <= rec_d.valid;
    end
  end

  always_ff @(posedge clk) begin : p_record
    rec_q.blk <= rec_d.blk;
    rec_q.ftq_idx <= rec_d.ftq_idx;
    rec_q.known <= rec_d.known;
    rec_q.ptr <= rec_d.ptr;
    rec_q.changed <= rec_d.changed;
    rec_q.any_valid <= rec_d.any_valid;
  end

  // ---------------------------------------------------------------------------
  // Write queue: up to W pushes a cycle, one write to the MPT a cycle
  // ---------------------------------------------------------------------------
  mpt_wr_t [MPT_WQ_DEPTH-1:0] q_data_q;
  logic [QPTR_BITS-1:0] q_head_q;
  logic [QCNT_BITS-1:0] q_cnt_q;
  logic [QPTR_BITS-1:0] q_head_d;
  logic [QCNT_BITS-1:0] q_cnt_d;
  logic pop;
  logic [QCNT_BITS-1:0] q_free;
  logic [MPT_WQ_DEPTH-1:0] q_we;
  mpt_wr_t [MPT_WQ_DEPTH-1:0] q_wdata;

  assign pop = (q_cnt_q != '0) && !queue_clear_i;
  assign wr_valid_o = pop;
  assign wr_o = q_data_q[q_head_q];

  always_comb begin : p_queue_push
    logic [QCNT_BITS-1:0] pushed;
    logic [QPTR_BITS-1:0] slot;
    slot = '0;
    q_free = QCNT_BITS'(MPT_WQ_DEPTH) - q_cnt_q + QCNT_BITS'(pop);
    pushed = '0;
    q_we = '0;
    q_wdata = q_data_q;
    for (int unsigned i = 0; i < W; i++) begin
      if (close[i] && (pushed < q_free)) begin
        slot = q_head_q + QPTR_BITS'(q_cnt_q) + QPTR_BITS'(pushed);
        q_we[slot] = 1'b1;
        q_wdata[slot] = close_wr[i];
        pushed = pushed + 1'b1;
      end
    end
    q_head_d = q_head_q + QPTR_BITS'(pop);
    q_cnt_d = q_cnt_q - QCNT_BITS'(pop) + pushed;
    if (queue_clear_i) begin
      q_cnt_d = '0;
    end
  end

  always_ff @(posedge clk) begin : p_queue_ctrl
    if (!rst_n) begin
      q_head_q <= '0;
      q_cnt_q <= '0;
    end else begin
      q_head_q <= q_head_d;
      q_cnt_q <= q_cnt_d;
    end
  end

  always_ff @(posedge clk) begin : p_queue_data
    for (int unsigned e = 0; e < MPT_WQ_DEPTH; e++) begin
      if (q_we[e]) begin
        q_data_q[e] <= q_wdata[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event backlog counters: refusal reasons 1..7 and stale delivered pointers
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_EVENTS = 8;
  localparam int unsigned EV_STALE = 7;
  typedef logic [EVENT_CNT_BITS-1:0] ev_cnt_t;

  logic [NUM_EVENTS-1:0][PUSH_BITS-1:0] ev_add;
  ev_cnt_t [NUM_EVENTS-1:0] ev_cnt_q;
  ev_cnt_t [NUM_EVENTS-1:0] ev_cnt_d;

  always_comb begin : p_event_count
    ev_add = '0;
    if (!brk_i) begin
      for (int unsigned i = 0; i < W; i++) begin
        if (dec_valid_i[i]) begin
          for (int unsigned r = 0; r < NUM_EVENTS - 1; r++) begin
            if (dec_i[i].refuse == refuse_e'(r + 1)) begin
              ev_add[r] = ev_add[r] + 1'b1;
            end
          end
          if (dec_i[i].old_ptr.valid && !ptr_equal(dec_i[i].new_ptr, dec_i[i].old_ptr)) begin
            ev_add[EV_STALE] = ev_add[EV_STALE] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin : p_event_next
    logic [EVENT_CNT_BITS:0] sum;
    for (int unsigned r = 0; r < NUM_EVENTS; r++) begin
      sum = {1'b0, ev_cnt_q[r]} - (EVENT_CNT_BITS + 1)'(ev_cnt_q[r] != '0) +
          (EVENT_CNT_BITS + 1)'(ev_add[r]);
      ev_cnt_d[r] = sum[EVENT_CNT_BITS] ? '1 : sum[EVENT_CNT_BITS-1:0];
    end
  end

  always_ff @(posedge clk) begin : p_event_regs
    if (!rst_n) begin
      ev_cnt_q <= '0;
    end else begin
      ev_cnt_q <= ev_cnt_d;
    end
  end

  always_comb begin : p_perf
    perf_o.refuse_cycle = (ev_cnt_q[0] != '0);
    perf_o.refuse_store_load = (ev_cnt_q[1] != '0);
    perf_o.refuse_serializing = (ev_cnt_q[2] != '0);
    perf_o.refuse_indirect = (ev_cnt_q[3] != '0);
    perf_o.refuse_two_taken = (ev_cnt_q[4] != '0);
    perf_o.refuse_harmful = (ev_cnt_q[5] != '0);
    perf_o.refuse_fp_sources = (ev_cnt_q[6] != '0);
    perf_o.mpt_pointer_stale = (ev_cnt_q[EV_STALE] != '0);
  end

endmodule
