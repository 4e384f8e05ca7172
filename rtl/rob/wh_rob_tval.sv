// wh_rob_tval: trap value of the oldest excepting instruction (one register for the ROB).
//
// Function: the load, store and head-access completion sources carry a trap value with
//   their exception (misaligned, page-fault and access-fault codes). In the completion
//   cycle w the records with an exception are registered; in w+1 the oldest of them (age
//   = distance from the head) replaces the held value when none is held or it is not
//   younger than the held one. A branch kill drops the records and the held value of the
//   entries it removes; a flush drops everything.
// Latency: a value completed in w is held from the end of w+1; the trap stage (X1) that
//   uses it is at w+2 or later (the entry is done at the end of w, retires or traps in
//   w+1 at the earliest, and X1 follows).
// Handshakes: none.
module wh_rob_tval
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
#(
  parameter int unsigned N = 128,
  parameter int unsigned NUM_SRC = 3
) (
  input  logic      clk,
  input  logic      rst_n,
  // Completions that carry a trap value
  input  complete_t comp     [NUM_SRC],
  // Current head, branch kill (applied only while the ROB runs), flush
  input  rob_idx_t  head_idx,
  input  logic      kill_valid,
  input  rob_idx_t  kill_idx,
  input  logic      clear,
  // Held value
  output xlen_t     tval
);

  typedef rob_count_t age_t;
  localparam age_t NC = age_t'(N);

  // Entries younger than the killed branch are removed by the kill
  age_t kill_age;
  assign kill_age = idx_dist(head_idx, kill_idx, NC);

  function automatic logic killed(rob_idx_t idx, rob_idx_t head, logic kv, age_t ka);
    return kv && (idx_dist(head, idx, NC) > ka);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: records of the completion cycle
  // ---------------------------------------------------------------------------
  logic     rec_valid_q[NUM_SRC];
  rob_idx_t rec_idx_q  [NUM_SRC];
  xlen_t    rec_tval_q [NUM_SRC];

  for (genvar c = 0; c < NUM_SRC; c++) begin : g_rec
    logic rec_take;
    assign rec_take = comp[c].valid && comp[c].exc_valid && !killed(
        comp[c].rob_idx, head_idx, kill_valid, kill_age
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rec_valid_q[c] <= 1'b0;
      end else begin
        rec_valid_q[c] <= rec_take && !clear;
      end
    end

    // Datapath registers: used only when rec_valid_q is set
    always_ff @(posedge clk) begin
      if (rec_take) begin
        rec_idx_q[c] <= comp[c].rob_idx;
        rec_tval_q[c] <= comp[c].tval;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: oldest record against the held value
  // ---------------------------------------------------------------------------
  logic     held_valid_q;
  rob_idx_t held_idx_q;
  xlen_t    held_tval_q;

  logic     best_valid;
  rob_idx_t best_idx;
  xlen_t    best_tval;
  age_t     best_age;

  always_comb begin
    best_valid = 1'b0;
    best_idx = rec_idx_q[0];
    best_tval = rec_tval_q[0];
    best_age = '1;
    for (int unsigned c = 0; c < NUM_SRC; c++) begin
      age_t a;
      a = idx_dist(head_idx, rec_idx_q[c], NC);
      if (rec_valid_q[c] && !(kill_valid && a > kill_age) && (!best_valid || a < best_age)) begin
        best_valid = 1'b1;
        best_idx = rec_idx_q[c];
        best_tval = rec_tval_q[c];
        best_age = a;
      end
    end
  end

  logic held_keep;
  logic held_take;
  assign held_keep = held_valid_q && !killed(held_idx_q, head_idx, kill_valid, kill_age);
  assign held_take = best_valid &&
      (!held_keep || best_age <= idx_dist(head_idx, held_idx_q, NC));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (clear) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= held_keep || held_take;
    end
  end

  // Datapath registers
  always_ff @(posedge clk) begin
    if (held_take) begin
      held_idx_q <= best_idx;
      held_tval_q <= best_tval;
    end
  end

  assign tval = held_tval_q;

endmodule
