// wh_bp_train: training of the BTB and the direction counters from branch resolution.
//
// Function: T1 (the cycle after resolution) drops a resolution younger than that cycle's
//   kill, reads its FTQ entry and decides: a direction update for a conditional branch
//   whose counter read at prediction would move; a BTB write for a taken CFI that was
//   not in the BTB (allocate) or was mispredicted (overwrite its way), except a return
//   predicted from the stack. Up to two operations a cycle enter a TRAIN_QUEUE_DEPTH
//   queue; one that finds it full is dropped. T2 issues the head in any cycle without a
//   redirect; the BPU gives it the BTB and counter RAMs for that cycle.
// Latency: resolution in r, decision in r+1, earliest T2 in r+2 (queue write, then read).
// Handshakes: op_valid marks the T2 cycle; it does not wait for the BPU.
module wh_bp_train #(
  parameter int unsigned BTB_SETS = 128,
  parameter int unsigned BTB_WAYS = 4,
  parameter int unsigned BHT_ROWS = 512,
  parameter int unsigned FTQ_ENTRIES = 32
) (
  // Clock and synchronous reset
  input  logic                                         clk,
  input  logic                                         rst_n,
  // Branch resolution (r) and the kill of r+1
  input  wh_core_pkg::br_resolve_t                     resolve_i    [2],
  input  logic                                         kill_valid_i,
  input  wh_core_pkg::br_resolve_t                     kill_resolve_i,
  // FTQ: oldest entry, and the entries of the two resolutions (T1)
  input  wh_core_pkg::ftq_idx_t                        ftq_head_idx_i,
  output wh_core_pkg::ftq_idx_t                        ftq_rd_idx_o [2],
  input  wh_core_pkg::vaddr_t                          ftq_rd_pc_i  [2],
  input  wh_frontend_pkg::ftq_pred_t                   ftq_rd_pred_i[2],
  // T2 issue (not in a redirect cycle)
  input  logic                                         redirect_i,
  output logic                                         op_valid_o,
  output wh_frontend_pkg::bp_train_op_t                op_o,
  // Performance event: a taken CFI that was not in the BTB
  output logic                                         perf_btb_miss_taken_o
);

  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  localparam int unsigned SET_BITS = $clog2(BTB_SETS);
  localparam int unsigned WAY_BITS = (BTB_WAYS > 1) ? $clog2(BTB_WAYS) : 1;
  localparam int unsigned ROW_BITS = $clog2(BHT_ROWS);
  localparam int unsigned FTQ_BITS = $clog2(FTQ_ENTRIES);
  localparam int unsigned TAG_LSB = BLOCK_OFFSET_BITS + SET_BITS;
  localparam int unsigned HIST_LEN = hist_len(ROW_BITS);
  localparam int unsigned Q_BITS = $clog2(TRAIN_QUEUE_DEPTH);
  localparam int unsigned Q_COUNT_BITS = $clog2(TRAIN_QUEUE_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (SET_BITS > 8 || ROW_BITS > 12) begin : g_check_sizes
    $fatal(1, "wh_bp_train: BTB sets or counter rows exceed the training op fields");
  end
  if (TRAIN_QUEUE_DEPTH != (32'd1 << Q_BITS)) begin : g_check_queue
    $fatal(1, "wh_bp_train: TRAIN_QUEUE_DEPTH must be a power of two");
  end

  logic [1:0] res_valid_q;
  br_resolve_t res_q[2];  // payload; its valid field is not used (res_valid_q)
  logic [1:0] push;
  bp_train_op_t push_op[2];
  logic [1:0] miss_taken;
  bp_train_op_t queue_q[TRAIN_QUEUE_DEPTH];
  logic [Q_BITS-1:0] rd_ptr_q;
  logic [Q_BITS-1:0] wr_ptr_q;
  logic [Q_COUNT_BITS-1:0] count_q;
  logic [Q_COUNT_BITS-1:0] free;
  logic [1:0] accept;
  logic pop;
  logic [Q_COUNT_BITS-1:0] count_d;

  // Fold the newest HIST_LEN history bits into ROW_BITS by XOR of consecutive ROW_BITS-bit
  // pieces (the last piece zero-padded)
  function automatic logic [ROW_BITS-1:0] fold_hist(ghist_t hist);
    logic [ROW_BITS-1:0] folded;
    ghist_t used;
    used = hist & ghist_t'((64'd1 << HIST_LEN) - 1);
    folded = '0;
    for (int unsigned lsb = 0; lsb < HIST_LEN; lsb += ROW_BITS) begin
      folded ^= ROW_BITS'(used >> lsb);
    end
    return folded;
  endfunction

  // Instruction a is younger than instruction k (both in the FTQ, head is the oldest entry)
  function automatic logic is_younger(logic [FTQ_BITS-1:0] a_idx, ftq_offset_t a_offset,
                                      logic [FTQ_BITS-1:0] k_idx, ftq_offset_t k_offset,
                                      logic [FTQ_BITS-1:0] head);
    logic [FTQ_BITS-1:0] dist_a;
    logic [FTQ_BITS-1:0] dist_k;
    dist_a = a_idx - head;
    dist_k = k_idx - head;
    return (dist_a > dist_k) || (dist_a == dist_k && a_offset > k_offset);
  endfunction

  // ---------------------------------------------------------------------------
  // T1: decision per resolution
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < 2; i++) begin : g_decide
    br_resolve_t res;
    ftq_pred_t pred;
    vaddr_t start_pc;
    logic keep;
    logic in_btb;
    logic [WAY_BITS-1:0] hit_way;
    ctr_t ctr;
    logic pred_here;
    logic bht_update;
    logic btb_write;

    assign res = res_q[i];
    assign pred = ftq_rd_pred_i[i];
    assign start_pc = ftq_rd_pc_i[i];
    assign ftq_rd_idx_o[i] = res.ftq_idx;
    assign keep = res_valid_q[i] && !(kill_valid_i && is_younger(
        res.ftq_idx[FTQ_BITS-1:0], res.ftq_offset, kill_resolve_i.ftq_idx[FTQ_BITS-1:0],
        kill_resolve_i.ftq_offset, ftq_head_idx_i[FTQ_BITS-1:0]));

    always_comb begin : p_in_btb
      in_btb  = 1'b0;
      hit_way = '0;
      for (int unsigned w = BTB_WAYS; w > 0; w--) begin
        if (pred.btb_match[w-1] && pred.btb_pos[w-1] == res.ftq_offset) begin
          in_btb  = 1'b1;
          hit_way = WAY_BITS'(w - 1);
        end
      end
    end

    assign ctr = pred.bht_ctr[res.ftq_offset];
    assign pred_here = pred.taken && pred.pos == res.ftq_offset;
    assign bht_update = res.cfi_type == CFI_BRANCH && ctr_step(ctr, res.taken) != ctr;
    // A return predicted as a return at its position was mispredicted by the return stack,
    // not by the BTB; any other mispredicted taken CFI rewrites its way
    assign btb_write = res.taken && (!in_btb || (res.mispredict &&
        !(res.cfi_type == CFI_RET && pred_here && pred.cfi == CFI_RET)));

    assign push[i] = keep && (bht_update || btb_write);
    assign miss_taken[i] = keep && res.taken && !in_btb;

    always_comb begin : p_op
      push_op[i] = '0;
      push_op[i].btb_write = btb_write;
      push_op[i].btb_alloc = !in_btb;
      push_op[i].btb_set = 8'(start_pc[BLOCK_OFFSET_BITS+:SET_BITS]);
      push_op[i].btb_way = btb_way_t'(hit_way);
      push_op[i].btb_entry.tag = start_pc[TAG_LSB+:BTB_TAG_BITS] ^
          start_pc[TAG_LSB+BTB_TAG_BITS+:BTB_TAG_BITS];
      push_op[i].btb_entry.pos = res.ftq_offset;
      push_op[i].btb_entry.len32 = !res.is_rvc;
      push_op[i].btb_entry.cfi = res.cfi_type;
      push_op[i].btb_entry.target = res.target[BTB_TARGET_MSB:BTB_TARGET_LSB];
      push_op[i].bht_update = bht_update;
      push_op[i].bht_row = 12'(start_pc[BLOCK_OFFSET_BITS+:ROW_BITS] ^ fold_hist(pred.hist));
      push_op[i].bht_pos = res.ftq_offset;
      push_op[i].bht_taken = res.taken;
    end
  end

  assign perf_btb_miss_taken_o = |miss_taken;


  // ---------------------------------------------------------------------------
  // Training queue: two pushes and one pop a cycle; a push that finds it full is dropped
  // ---------------------------------------------------------------------------
  assign free = Q_COUNT_BITS'(TRAIN_QUEUE_DEPTH) - count_q;
  assign accept[0] = push[0] && free != '0;
  assign accept[1] = push[1] && (free > {{(Q_COUNT_BITS - 1) {1'b0}}, accept[0]});
  assign pop = count_q != '0 && !redirect_i;
  assign op_valid_o = pop;
  assign op_o = queue_q[rd_ptr_q];

  always_comb begin : p_count
    count_d = count_q + Q_COUNT_BITS'(accept[0]) + Q_COUNT_BITS'(accept[1]);
    if (pop) begin
      count_d = count_d - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q <= '0;
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q <= '0;
    end else begin
      res_valid_q <= {resolve_i[1].valid, resolve_i[0].valid};
      rd_ptr_q <= rd_ptr_q + Q_BITS'(pop);
      wr_ptr_q <= wr_ptr_q + Q_BITS'(accept[0]) + Q_BITS'(accept[1]);
      count_q <= count_d;
    end
  end

  // Resolution payload
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < 2; i++) begin
      if (resolve_i[i].valid) begin
        res_q[i] <= resolve_i[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept[0]) begin
      queue_q[wr_ptr_q] <= push_op[0];
    end
    if (accept[1]) begin
      queue_q[wr_ptr_q+Q_BITS'(accept[0])] <= push_op[1];
    end
  end

endmodule
