// wh_execute_fp_slots: result slots of one FP issue port (P6 or P7): which operation its
//   result register holds in each of the next DEPTH cycles.
//
// Function: slot d holds the destination (register, valid, class) and branch mask of the
//   operation whose result is in the port's result register d cycles from now. An operation
//   entering a unit in cycle e with latency L is written into slot L - 1 at the end of e
//   (ins_*: FMA pipe L = FMA_LATENCY, FMISC, FCVT and FMV L = 2; tail_*: a pair's tail,
//   L = 2 * FMA_LATENCY); every other slot moves down by one each cycle. Slot 1 is the next
//   record of the port's result register (the EX-stage bypass selects of the RF stage),
//   slot 0 its destination in this cycle. Kills and flushes remove entries and cleared
//   mask bits are dropped exactly as in the FP units' stages, so slot 0 is valid in every
//   cycle in which a unit of the port has its result valid (the checker asserts it).
// Latency: an entry written in cycle e reaches slot 0 in e + L.
// Handshakes: none. The scheduler's result-slot reservation keeps every write off an
//   occupied slot; conflict_o flags a write onto a slot that is still taken.
module wh_execute_fp_slots #(
  parameter int unsigned DEPTH = 8
) (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill,
  input  wh_core_pkg::br_mask_t     cleared,
  // Operation entering a unit in this cycle (its EX cycle) and its latency
  input  logic                      ins_valid,
  input  logic [$clog2(DEPTH)-1:0]  ins_slot,      // L - 1
  input  wh_core_pkg::preg_t        ins_pdst,
  input  logic                      ins_pdst_valid,
  input  logic                      ins_pdst_fp,
  input  wh_core_pkg::br_mask_t     ins_mask,
  // A pair's tail issued with its head in this cycle (slot DEPTH - 1)
  input  logic                      tail_valid,
  input  wh_core_pkg::preg_t        tail_pdst,
  input  wh_core_pkg::br_mask_t     tail_mask,
  // Slot 1 (the result register's next record) and slot 0 (its destination now)
  output logic                      next_valid,
  output wh_core_pkg::preg_t        next_pdst,
  output logic                      next_pdst_valid,
  output logic                      next_pdst_fp,
  output logic                      now_valid,
  output wh_core_pkg::preg_t        now_pdst,
  output logic                      now_pdst_valid,
  output logic                      now_pdst_fp,
  // A write onto a slot that holds an operation (result-slot conflict)
  output logic                      conflict_o
);

  import wh_core_pkg::*;
  import wh_execute_pkg::is_killed;

  if (DEPTH < 2) begin : g_check_depth
    $fatal(1, "wh_execute_fp_slots: DEPTH must be at least 2");
  end

  typedef struct packed {
    preg_t pdst;
    logic pdst_valid;
    logic pdst_fp;
  } dst_t;

  logic [DEPTH-1:0] valid_q;
  br_mask_t [DEPTH-1:0] mask_q;
  dst_t [DEPTH-1:0] dst_q;
  logic [DEPTH-1:0] live;      // held and not removed in this cycle
  logic [DEPTH-1:0] write;     // written by an entering operation at the end of this cycle
  dst_t ins_dst;
  dst_t tail_dst;

  always_comb begin : p_write
    ins_dst = '{pdst: ins_pdst, pdst_valid: ins_pdst_valid, pdst_fp: ins_pdst_fp};
    tail_dst = '{pdst: tail_pdst, pdst_valid: 1'b1, pdst_fp: 1'b1};
    for (int unsigned d = 0; d < DEPTH; d++) begin
      live[d] = valid_q[d] && !is_killed(mask_q[d], kill);
      write[d] = (ins_valid && !is_killed(ins_mask, kill) && 32'(ins_slot) == d) ||
          (d == DEPTH - 1 && tail_valid && !is_killed(tail_mask, kill));
    end
  end

  for (genvar d = 0; d < DEPTH; d++) begin : g_slot
    localparam int unsigned D = d;
    localparam int unsigned UP = (D + 1 < DEPTH) ? D + 1 : 0;  // the slot above
    logic from_above;  // slot d + 1 moves down into slot d
    logic tail_here;

    assign from_above = (D + 1 < DEPTH) ? live[UP] : 1'b0;
    assign tail_here = (D == DEPTH - 1) && tail_valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[d] <= 1'b0;
      end else begin
        valid_q[d] <= write[d] || from_above;
      end
    end

    // A write takes the slot; a conflicting entry from above is lost (conflict_o)
    always_ff @(posedge clk) begin
      if (write[d]) begin
        mask_q[d] <= (tail_here ? tail_mask : ins_mask) & ~cleared;
        dst_q[d] <= tail_here ? tail_dst : ins_dst;
      end else if (from_above) begin
        mask_q[d] <= mask_q[UP] & ~cleared;
        dst_q[d] <= dst_q[UP];
      end
    end
  end

  always_comb begin : p_out
    next_valid = live[1];
    next_pdst = dst_q[1].pdst;
    next_pdst_valid = dst_q[1].pdst_valid;
    next_pdst_fp = dst_q[1].pdst_fp;
    now_valid = valid_q[0];
    now_pdst = dst_q[0].pdst;
    now_pdst_valid = dst_q[0].pdst_valid;
    now_pdst_fp = dst_q[0].pdst_fp;
    conflict_o = 1'b0;
    for (int unsigned d = 0; d < DEPTH - 1; d++) begin
      conflict_o |= write[d] && live[d+1];
    end
    // A head and a tail onto the top slot at once
    conflict_o |= ins_valid && 32'(ins_slot) == DEPTH - 1 && tail_valid;
  end

endmodule
