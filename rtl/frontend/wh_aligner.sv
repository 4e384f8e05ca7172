// wh_aligner: IF2, instruction boundaries of a fetch block and its check of the prediction.
//
// Function: takes the FBQ head and splits its 16 bytes into instructions (a parcel with
//   bits 1:0 = 11 starts a 32-bit instruction), from the start position (or position 1
//   when a first half from the previous block is pending) up to the predicted-taken CFI
//   or the end of the block. A 32-bit instruction starting at position 7 stays pending
//   until the next block, or the continuation block of a taken straddling CFI, brings its
//   second parcel. A block whose predicted-taken position is not the start of a CFI of the
//   predicted length is delivered as a fall-through block (fix). A direct jump or call
//   (JAL, C.J) or a return (JALR or C.JR through ra or t0) before the predicted-taken CFI
//   ends the block there, marked predicted taken (the BTB missed it). For both the FBQ is
//   cleared in the same cycle and fix_o asks the FTQ for a redirect in the next cycle (to
//   the next block, the jump target or the return-stack top). A faulting block delivers
//   one instruction carrying the fault.
// Latency: combinational from the FBQ head to the instruction buffer write; the fix
//   request is registered.
// Handshakes: the block is taken (item_ready_o) when the buffer has room for all its
//   instructions and no redirect is seen; a flush or kill drops the pending parcel.
module wh_aligner (
  // Clock and synchronous reset
  input  logic                              clk,
  input  logic                              rst_n,
  // FBQ head
  input  logic                              item_valid_i,
  input  wh_frontend_pkg::fbq_item_t        item_i,
  output logic                              item_ready_o,
  // Redirect of this cycle, and whether it is a flush or kill
  input  logic                              redirect_i,
  input  logic                              redirect_clear_i,
  // Instruction buffer: free entries and the write of this cycle
  input  logic                       [ 4:0] ibuf_free_i,
  output logic                       [ 3:0] wr_count_o,
  output wh_core_pkg::fetch_slot_t          wr_slot_o   [wh_core_pkg::FETCH_PARCELS],
  // IF2 redirect: clear the FBQ now, redirect in the next cycle
  output logic                              fix_now_o,
  output wh_frontend_pkg::if2_redirect_t    fix_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  localparam int unsigned NP = FETCH_PARCELS;

  typedef logic [$bits(fetch_slot_t)-1:0] slot_bits_t;

  logic [15:0] parcel[NP];
  logic [NP-1:0] is_rvc;
  logic [NP-1:0] is_cfi;
  // Direct jumps and returns found by predecode
  logic [NP-1:0] is_jump;
  logic [NP-1:0] is_ret;
  logic [NP-1:0] is_call;
  logic [JUMP_IMM_BITS-1:0] jump_imm[NP];
  logic [NP-1:0] jump_at;
  logic [NP-1:0] jump_before;
  logic [NP-1:0] jump_first;
  logic early;
  pos_t early_pos;
  logic early_ret;
  logic early_call;
  logic [JUMP_IMM_BITS-1:0] early_imm;
  if2_redirect_t fix_d;
  logic normal;
  logic has_pend;
  pos_t first_pos;
  logic [NP-1:0] from_first;
  logic [NP-1:0] starts;
  logic fix;
  logic eff_taken;
  pos_t end_pos;
  logic [NP-1:0] upto_end;
  logic [NP-1:0] deliver;
  logic new_pend;
  logic complete_pend;
  logic exc_single;
  logic [3:0] slot_of[NP];
  logic [3:0] count;
  logic accept;
  fetch_slot_t rec[NP];
  fetch_slot_t pend_rec;
  fetch_slot_t exc_rec;
  // Pending first half of a 32-bit instruction at position 7
  logic pend_valid_q;
  logic [15:0] pend_parcel_q;
  ftq_idx_t pend_idx_q;
  block_base_t pend_base_q;
  logic pend_pred_q;
  mop_ptr_t pend_mop_q;
  if2_redirect_t fix_q;

  // ---------------------------------------------------------------------------
  // Predecode
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_predecode
    assign parcel[p] = item_i.data[16*p+:16];
    assign is_rvc[p] = parcel[p][1:0] != 2'b11;
    assign is_cfi[p] = parcel_is_cfi(parcel[p]);
  end

  // Direct jumps (JAL, C.J; a JAL with rd = ra or t0 is a call) and returns (JALR with
  // rs1 = ra or t0, rd not a link register and offset 0; C.JR ra or t0). A 32-bit one at
  // position 7 straddles into the next block and is left to the BTB and execution.
  for (genvar p = 0; p < NP; p++) begin : g_jump
    logic [31:0] word;
    logic jal32;
    logic ret32;
    logic cj;
    logic cret;
    if (p + 1 < int'(NP)) begin : g_word
      assign word = {parcel[p+1], parcel[p]};
    end else begin : g_no_word
      assign word = '0;
    end
    assign jal32 = !is_rvc[p] && p + 1 < int'(NP) && word[6:0] == OPC_JAL;
    assign ret32 = !is_rvc[p] && p + 1 < int'(NP) && word[6:0] == OPC_JALR &&
        word[14:12] == 3'b000 && !is_link_reg(word[11:7]) && is_link_reg(word[19:15]) &&
        word[31:20] == 12'd0;
    assign cj = parcel[p][1:0] == 2'b01 && parcel[p][15:13] == 3'b101;
    assign cret = parcel[p][1:0] == 2'b10 && parcel[p][15:12] == 4'b1000 &&
        parcel[p][6:2] == 5'd0 && is_link_reg(parcel[p][11:7]);
    assign is_jump[p] = jal32 || cj;
    assign is_ret[p] = ret32 || cret;
    assign is_call[p] = jal32 && is_link_reg(word[11:7]);
    assign jump_imm[p] = cj ?
        JUMP_IMM_BITS'($signed({parcel[p][12], parcel[p][8], parcel[p][10:9], parcel[p][6],
                                parcel[p][7], parcel[p][2], parcel[p][11], parcel[p][5:3],
                                1'b0})) :
        {word[31], word[19:12], word[20], word[30:21], 1'b0};
  end

  assign normal = !item_i.cont && !item_i.exc_valid;
  assign has_pend = pend_valid_q;
  assign first_pos = has_pend ? pos_t'(1) : item_i.start_pos;

  // ---------------------------------------------------------------------------
  // Boundaries: a parcel in range starts an instruction unless it is the second half of a
  // 32-bit instruction that started one parcel before
  // ---------------------------------------------------------------------------
  assign from_first = {NP{1'b1}} << first_pos;

  always_comb begin : p_starts
    logic prev_start;
    logic prev_rvc;
    prev_start = 1'b0;
    prev_rvc = 1'b1;
    for (int unsigned p = 0; p < NP; p++) begin
      starts[p] = from_first[p] && !(prev_start && !prev_rvc);
      prev_start = starts[p];
      prev_rvc = is_rvc[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Check of the predicted-taken CFI, and the instructions delivered
  // ---------------------------------------------------------------------------
  assign fix = normal && item_i.taken && !(starts[item_i.taken_pos] &&
                                          is_cfi[item_i.taken_pos] &&
                                          (item_i.taken_len32 == !is_rvc[item_i.taken_pos]));
  assign eff_taken = normal && item_i.taken && !fix;
  assign end_pos = eff_taken ? item_i.taken_pos : pos_t'(LAST_POS);

  // Positions up to end_pos; a 32-bit instruction starting at 7 is not complete here
  assign upto_end = {NP{1'b1}} >> (pos_t'(LAST_POS) - end_pos);

  // A jump or return delivered before the predicted-taken CFI (which the BTB predicted,
  // so it is not a miss there) ends the block: the positions after the first one are not
  // delivered
  for (genvar p = 0; p < NP; p++) begin : g_jump_at
    assign jump_at[p] = normal && starts[p] && upto_end[p] && (is_jump[p] || is_ret[p]) &&
        !(eff_taken && item_i.taken_pos == pos_t'(p));
  end

  always_comb begin : p_jump_before
    logic seen;
    seen = 1'b0;
    for (int unsigned p = 0; p < NP; p++) begin
      jump_before[p] = seen;
      seen = seen || jump_at[p];
    end
  end

  assign jump_first = jump_at & ~jump_before;
  assign early = jump_at != '0;
  assign deliver = {NP{normal}} & starts & upto_end & ~jump_before &
      (is_rvc | {1'b0, {(NP - 1) {1'b1}}});

  // The first jump's position, kind and offset (one-hot AND-OR select)
  always_comb begin : p_early_sel
    early_pos = '0;
    early_ret = 1'b0;
    early_call = 1'b0;
    early_imm = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      early_pos |= {POS_BITS{jump_first[p]}} & pos_t'(p);
      early_ret |= jump_first[p] && is_ret[p];
      early_call |= jump_first[p] && is_call[p];
      early_imm |= {JUMP_IMM_BITS{jump_first[p]}} & jump_imm[p];
    end
  end

  assign new_pend = normal && starts[LAST_POS] && !is_rvc[LAST_POS] &&
      end_pos == pos_t'(LAST_POS) && !early;
  assign complete_pend = has_pend;
  assign exc_single = item_i.exc_valid && !has_pend && !item_i.cont;

  // Output slot of each delivered position: the completed pending instruction comes first
  always_comb begin : p_slot_of
    logic [3:0] running;
    running = complete_pend ? 4'd1 : 4'd0;
    for (int unsigned p = 0; p < NP; p++) begin
      slot_of[p] = running;
      running = running + 4'(deliver[p]);
    end
    count = running + 4'(exc_single);
  end

  // ---------------------------------------------------------------------------
  // Instruction records
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_rec
    logic [15:0] upper;
    if (p + 1 < int'(NP)) begin : g_upper
      assign upper = parcel[p+1];
    end else begin : g_no_upper
      assign upper = '0;
    end
    always_comb begin : p_rec
      rec[p] = '0;
      rec[p].insn = is_rvc[p] ? {16'b0, parcel[p]} : {upper, parcel[p]};
      rec[p].is_rvc = is_rvc[p];
      rec[p].pc = {item_i.base, pos_t'(p), 1'b0};
      rec[p].ftq_idx = item_i.ftq_idx;
      rec[p].ftq_offset = ftq_offset_t'(p);
      rec[p].pred_taken = (eff_taken && item_i.taken_pos == pos_t'(p)) || jump_first[p];
      rec[p].mop_ptr = item_i.mop[p];
    end
  end

  always_comb begin : p_pend_rec
    pend_rec = '0;
    pend_rec.insn = {parcel[0], pend_parcel_q};
    pend_rec.is_rvc = 1'b0;
    pend_rec.pc = {pend_base_q, pos_t'(LAST_POS), 1'b0};
    pend_rec.ftq_idx = pend_idx_q;
    pend_rec.ftq_offset = ftq_offset_t'(LAST_POS);
    pend_rec.pred_taken = pend_pred_q;
    pend_rec.mop_ptr = pend_mop_q;
    pend_rec.exc.valid = item_i.exc_valid;
    pend_rec.exc.code = item_i.exc_code;
    pend_rec.exc.second_parcel = item_i.exc_valid;
    if (item_i.exc_valid) begin
      pend_rec.insn = '0;
    end
  end

  always_comb begin : p_exc_rec
    exc_rec = '0;
    exc_rec.pc = {item_i.base, item_i.start_pos, 1'b0};
    exc_rec.ftq_idx = item_i.ftq_idx;
    exc_rec.ftq_offset = item_i.start_pos;
    exc_rec.exc.valid = 1'b1;
    exc_rec.exc.code = item_i.exc_code;
  end

  // Compaction: slot j takes the instruction whose slot number is j (an AND-OR select; at
  // most one position has a given slot number)
  for (genvar j = 0; j < NP; j++) begin : g_slot
    always_comb begin : p_slot
      slot_bits_t acc;
      acc = '0;
      for (int unsigned p = 0; p < NP; p++) begin
        acc |= {$bits(slot_bits_t) {deliver[p] && slot_of[p] == 4'(unsigned'(j))}} &
            slot_bits_t'(rec[p]);
      end
      if (j == 0 && complete_pend) begin
        acc = slot_bits_t'(pend_rec);
      end else if (j == 0 && exc_single) begin
        acc = slot_bits_t'(exc_rec);
      end
      wr_slot_o[j] = fetch_slot_t'(acc);
    end
  end

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  assign accept = item_valid_i && !redirect_i && (5'(count) <= ibuf_free_i);
  assign item_ready_o = accept;
  assign wr_count_o = accept ? count : 4'd0;
  assign fix_now_o = accept && (fix || early);
  assign fix_o = fix_q;

  always_comb begin : p_fix_d
    fix_d = '0;
    fix_d.valid = fix_now_o;
    fix_d.ftq_idx = item_i.ftq_idx;
    fix_d.kind = !early ? IF2_FALL : (early_ret ? IF2_RET : IF2_JUMP);
    fix_d.btb_inv = fix;
    fix_d.pos = early_pos;
    fix_d.len32 = !is_rvc[early_pos];
    fix_d.cfi = early_ret ? CFI_RET : (early_call ? CFI_CALL : CFI_JAL);
    fix_d.imm = early_imm;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
      fix_q.valid  <= 1'b0;
    end else begin
      if (redirect_i && redirect_clear_i) begin
        pend_valid_q <= 1'b0;
      end else if (accept) begin
        pend_valid_q <= new_pend;
      end
      fix_q.valid <= fix_d.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && new_pend) begin
      pend_parcel_q <= parcel[LAST_POS];
      pend_idx_q <= item_i.ftq_idx;
      pend_base_q <= item_i.base;
      pend_pred_q <= eff_taken && item_i.taken_pos == pos_t'(LAST_POS);
      pend_mop_q <= item_i.mop[LAST_POS];
    end
    if (fix_now_o) begin
      fix_q.ftq_idx <= fix_d.ftq_idx;
      fix_q.kind <= fix_d.kind;
      fix_q.btb_inv <= fix_d.btb_inv;
      fix_q.pos <= fix_d.pos;
      fix_q.len32 <= fix_d.len32;
      fix_q.cfi <= fix_d.cfi;
      fix_q.imm <= fix_d.imm;
    end
  end

endmodule
