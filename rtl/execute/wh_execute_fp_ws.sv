// wh_execute_fp_ws: waiting station of one FP port, holding the tails of FP pairs in front of
//   the port's FMA pipe.
//
// Function: a tail issued with its head in EX cycle e is written into slot (e mod
//   FMA_LATENCY) of a ring indexed by a free-running counter and read from the same slot in
//   e + FMA_LATENCY, the cycle its head's result is on the FMA pipe's res_o. It then enters
//   the pipe's req_i with that result in every operand its link marks (one, two or three:
//   the FMA pipe's own station forwards into one operand only) and its own operand value
//   (the one register of IQ source field 2, read with the head) in the others. The port's
//   scheduler keeps the FMA input free in that cycle (result-slot reservation). Slots are
//   killed and flushed like pipeline stages (a head's kill also kills its tail, whose mask
//   holds the head's bits); cleared mask bits are removed in every slot each cycle.
// Latency: a tail written in cycle e is on req_o in e + FMA_LATENCY.
// Handshakes: none. due_o (a slot is read now, killed or not) selects req_o into the pipe,
//   so that the kill reaches only the valid bit.
module wh_execute_fp_ws (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill,
  input  wh_core_pkg::br_mask_t     cleared,
  // Tail issued with its head in this cycle (EX): valid only with the head's request
  input  logic                      wr_valid,
  input  wh_fpu_pkg::fma_op_e       wr_op,
  input  wh_fpu_pkg::fp_fmt_e       wr_fmt,
  input  wh_fpu_pkg::fp_rm_e        wr_rm,
  input  wh_core_pkg::tail_link_t   wr_link,
  input  wh_fpu_pkg::fp_reg_t       wr_own,    // its own operand value
  input  wh_fpu_pkg::fp_tag_t       wr_tag,
  // The FMA pipe's result register (the head's result in the cycle its tail is due)
  input  wh_fpu_pkg::fp_reg_t       fwd_data,
  // Tail entering the FMA pipe in this cycle
  output logic                      due_o,
  output wh_fpu_pkg::fma_req_t      req_o
);

  import wh_fpu_pkg::*;
  import wh_core_pkg::br_mask_t;
  import wh_core_pkg::tail_link_t;
  import wh_execute_pkg::is_killed;

  localparam int unsigned SLOTS = FMA_LATENCY;
  localparam int unsigned IDX_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef logic [IDX_W-1:0] slot_idx_t;

  // A tail's payload (its valid bit and mask are kept apart, as control state)
  typedef struct packed {
    fma_op_e op;
    fp_fmt_e fmt;
    fp_rm_e rm;
    tail_link_t link;
    fp_reg_t own;
    wh_core_pkg::preg_t pdst;
    wh_core_pkg::rob_idx_t rob_idx;
  } slot_t;

  slot_idx_t idx_q;
  logic [SLOTS-1:0] valid_q;
  br_mask_t [SLOTS-1:0] mask_q;
  slot_t [SLOTS-1:0] slot_q;
  logic write;
  slot_t wr_slot;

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

  always_comb begin : p_write
    write = wr_valid && !is_killed(wr_tag.br_mask, kill);
    wr_slot.op = wr_op;
    wr_slot.fmt = wr_fmt;
    wr_slot.rm = wr_rm;
    wr_slot.link = wr_link;
    wr_slot.own = wr_own;
    wr_slot.pdst = wr_tag.pdst;
    wr_slot.rob_idx = wr_tag.rob_idx;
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
        valid_q[s] <= valid_q[s] && !is_killed(mask_q[s], kill);
      end
    end

    always_ff @(posedge clk) begin
      if (here && write) begin
        mask_q[s] <= wr_tag.br_mask & ~cleared;
        slot_q[s] <= wr_slot;
      end else if (valid_q[s]) begin
        mask_q[s] <= mask_q[s] & ~cleared;
      end
    end
  end

  // Local forwarding of the head's result into every linked operand
  slot_t due;

  always_comb begin : p_due
    due = slot_q[idx_q];
    due_o = valid_q[idx_q];
    req_o.valid = valid_q[idx_q] && !is_killed(mask_q[idx_q], kill);
    req_o.op = due.op;
    req_o.fmt = due.fmt;
    req_o.rm = due.rm;
    req_o.a = due.link.src1 ? fwd_data : due.own;
    req_o.b = due.link.src2 ? fwd_data : due.own;
    req_o.c = due.link.src3 ? fwd_data : due.own;
    req_o.tag.pdst = due.pdst;
    req_o.tag.rob_idx = due.rob_idx;
    req_o.tag.br_mask = mask_q[idx_q];
  end

endmodule
