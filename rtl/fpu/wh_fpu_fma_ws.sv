// wh_fpu_fma_ws: waiting station of an FMA pipe, holding the tails of FP pairs.
//
// Function: a tail issued with its head in cycle t is written into slot (t mod
//   FMA_LATENCY) of a ring indexed by a free-running counter, and read from the same slot
//   in cycle t + FMA_LATENCY, the cycle its head's result is on res_o: tail_o then carries
//   it into stage 1 with that result forwarded into the operand its src names. A pair may
//   issue every cycle; the issuer keeps req_i free in each cycle a tail enters. Slots are
//   killed and flushed like pipeline stages (a head's kill also kills its tail, whose mask
//   holds the head's bits), and cleared mask bits are removed in every slot each cycle.
// Latency: a tail written in cycle t is on tail_o in cycle t + FMA_LATENCY.
// Handshakes: none; busy_o is set while any slot holds a tail.
module wh_fpu_fma_ws (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill_i,
  input  wh_core_pkg::br_mask_t     cleared_i,
  // Pair issue: the head in the pipe's req_i, its tail here
  input  logic                      head_valid_i,
  input  wh_fpu_pkg::fma_tail_t     tail_i,
  // The pipe's result register (the head's result in the cycle its tail enters)
  input  wh_fpu_pkg::fp_reg_t       fwd_data_i,
  // Tail entering stage 1 in this cycle, and the station's state
  output wh_fpu_pkg::fma_req_t      tail_o,
  output logic                      tail_due_o,  // a slot is read now, killed or not
  output logic                      busy_o
);

  import wh_fpu_pkg::*;
  import wh_core_pkg::br_mask_t;
  import wh_execute_pkg::is_killed;

  localparam int unsigned SLOTS = FMA_LATENCY;
  localparam int unsigned IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef logic [IDX_W-1:0] slot_idx_t;

  // A tail's payload (its valid bit and mask are kept apart, as control state)
  typedef struct packed {
    fma_op_e op;
    fp_fmt_e fmt;
    fp_rm_e rm;
    fp_tail_src_e src;
    fp_reg_t a;
    fp_reg_t b;
    fp_reg_t c;
    wh_core_pkg::preg_t pdst;
    wh_core_pkg::rob_idx_t rob_idx;
  } slot_t;

  slot_idx_t idx_q;
  logic [SLOTS-1:0] valid_q;
  br_mask_t mask_q[SLOTS];
  slot_t slot_q[SLOTS];

  // Ring index: the slot written now is read FMA_LATENCY cycles later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idx_q <= '0;
    end else if (idx_q == slot_idx_t'(SLOTS - 1)) begin
      idx_q <= '0;
    end else begin
      idx_q <= idx_q + 1'b1;
    end
  end

  logic write;
  slot_t due;
  br_mask_t due_mask;
  logic due_live;

  always_comb begin : p_read
    write = head_valid_i && tail_i.valid && !is_killed(tail_i.tag.br_mask, kill_i);
    due = slot_q[idx_q];
    due_mask = mask_q[idx_q];
    due_live = valid_q[idx_q] && !is_killed(due_mask, kill_i);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic here;
    assign here = (idx_q == slot_idx_t'(s));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[s] <= 1'b0;
      end else if (here) begin
        valid_q[s] <= write;
      end else begin
        valid_q[s] <= valid_q[s] && !is_killed(mask_q[s], kill_i);
      end
    end

    always_ff @(posedge clk) begin
      if (here && write) begin
        mask_q[s] <= tail_i.tag.br_mask & ~cleared_i;
      end else if (valid_q[s]) begin
        mask_q[s] <= mask_q[s] & ~cleared_i;
      end
    end

    always_ff @(posedge clk) begin
      if (here && write) begin
        slot_q[s].op <= tail_i.op;
        slot_q[s].fmt <= tail_i.fmt;
        slot_q[s].rm <= tail_i.rm;
        slot_q[s].src <= tail_i.src;
        slot_q[s].a <= tail_i.a;
        slot_q[s].b <= tail_i.b;
        slot_q[s].c <= tail_i.c;
        slot_q[s].pdst <= tail_i.tag.pdst;
        slot_q[s].rob_idx <= tail_i.tag.rob_idx;
      end
    end
  end

  // Local forwarding of the head's result
  always_comb begin : p_tail
    tail_o.valid = due_live;
    tail_due_o = valid_q[idx_q];
    tail_o.op = due.op;
    tail_o.fmt = due.fmt;
    tail_o.rm = due.rm;
    tail_o.a = (due.src == TAIL_A) ? fwd_data_i : due.a;
    tail_o.b = (due.src == TAIL_B) ? fwd_data_i : due.b;
    tail_o.c = (due.src == TAIL_C) ? fwd_data_i : due.c;
    tail_o.tag.pdst = due.pdst;
    tail_o.tag.rob_idx = due.rob_idx;
    tail_o.tag.br_mask = due_mask;
    busy_o = (valid_q != '0);
  end

endmodule
