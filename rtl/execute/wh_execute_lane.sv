// wh_execute_lane: ALU lane 0 or 1 with its waiting station (RF, EX and WB stages).
//
// Function: executes ALU singles and pairs. A pair's head runs RF t+1, EX t+2, WB t+3; its tail
//   waits in the waiting station (WS) during t+1, reads its own source in RF t+2 (the port has
//   no instruction from the scheduler then) and executes in t+3 with the head's result taken
//   from this lane's result register (tail_link: local forwarding). Lane 0 also resolves
//   branch tails (resolve_o, EX) and executes CSR accesses and SFENCE.VMA (request in EX, the
//   CSR unit's response in the next cycle written as the result); lane 1 computes store-tail
//   addresses (st_o, EX, address in base). Kill and flush remove an instruction in any stage;
//   a load replay squashes it in RF or EX (ld_resolve comes in the RF or the EX cycle of an
//   instruction woken by the load; a pair's tail is squashed in RF, in its head's EX cycle).
// Latency: result register (WB) two cycles after RF; completion and register write from WB.
// Handshakes: none; the scheduler's port rules keep the RF stage free for the tail and lane 0's
//   EX stage free in the cycle of a CSR response (the checker asserts both).
module wh_execute_lane #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  parameter int unsigned LANE = 0
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Issue (RF stage, from the scheduler's issue register)
  input logic iss_valid,
  input wh_core_pkg::exe_uop_t iss_uop,
  input wh_core_pkg::ld_spec_t iss_spec,
  input logic iss_is_pair,
  input wh_core_pkg::exe_uop_t iss_tail,
  input wh_core_pkg::tail_link_t iss_tail_link,
  // Kill, flush, mask bits cleared and load slots resolved or replayed in this cycle
  input wh_execute_pkg::exe_kill_t kill,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::ld_spec_t resolved,
  input wh_core_pkg::ld_spec_t replayed,
  // Register-file read ports (rs1, rs2) of the RF stage
  output wh_core_pkg::preg_t [1:0] rf_addr,
  input wh_isa_pkg::xlen_t [1:0] rf_data,
  // FTQ read port of the RF stage
  output wh_core_pkg::ftq_idx_t ftq_idx,
  input logic [63:4] ftq_block_base,  // block base (16-byte aligned)
  input wh_core_pkg::vaddr_t ftq_next_pc,
  // Bypass network: result registers and next records of every write port
  input wh_execute_pkg::wb_bus_t wb,
  input wh_execute_pkg::wb_bus_t wb_next,
  // This lane's write port: next record, result register, register-file write
  output wh_core_pkg::reg_write_t wb_next_o,
  output wh_core_pkg::reg_write_t wb_o,
  output wh_core_pkg::reg_write_t wr_o,
  // Completion (WB)
  output wh_core_pkg::complete_t complete_o,
  // Lane 0: branch-tail resolution (EX), CSR request (EX) and response (next cycle)
  output wh_core_pkg::br_resolve_t resolve_o,
  output wh_execute_pkg::csr_req_t csr_req_o,
  input wh_execute_pkg::csr_resp_t csr_resp_i,
  // Lane 1: store tail to the store pipeline (EX)
  output wh_execute_pkg::st_req_t st_o,
  // Status for the checker
  output logic ws_valid_o,
  output logic ex_valid_o,
  output logic csr_wait_o,
  output wh_execute_pkg::wp_sel_t [2:0] ex_sel_o,
  // Performance: [0] the EX instruction, [1] a waiting-station tail in RF, squashed by a replay
  output logic [1:0] replay_drop_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;

  localparam int unsigned OWN_WP = (LANE == 0) ? WP_ALU0 : WP_ALU1;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_execute_lane: unsupported configuration record");
  end
  if (LANE > 1) begin : g_check_lane
    $fatal(1, "wh_execute_lane: LANE must be 0 or 1");
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // Waiting station
  logic ws_valid_q;
  exe_uop_t ws_uop_q;
  tail_link_t ws_link_q;
  ld_spec_t ws_spec_q;
  // EX stage
  logic ex_valid_q;
  exe_uop_t ex_uop_q;
  ld_spec_t ex_spec_q;
  opnd_t ex_opa_q;
  opnd_t ex_opb_q;
  opnd_t ex_opd_q;
  vaddr_t ex_pc_q;
  vaddr_t ex_pred_next_q;
  // WB stage
  logic wb_valid_q;
  preg_t wb_pdst_q;
  xlen_t wb_data_q;
  br_mask_t wb_mask_q;
  logic cpl_valid_q;
  rob_idx_t cpl_rob_idx_q;
  br_mask_t cpl_mask_q;
  logic cpl_exc_q;

  // ---------------------------------------------------------------------------
  // RF stage: the scheduler's instruction, or the tail in the waiting station
  // ---------------------------------------------------------------------------
  logic rf_valid;
  exe_uop_t rf_uop;
  ld_spec_t rf_spec;
  tail_link_t rf_link;
  logic rf_drop;
  vaddr_t rf_pc;
  opnd_t rf_opa;
  opnd_t rf_opb;
  opnd_t rf_opd;
  logic ws_load;

  always_comb begin : p_rf_select
    rf_valid = ws_valid_q || iss_valid;
    rf_uop = ws_valid_q ? ws_uop_q : iss_uop;
    rf_spec = ws_valid_q ? ws_spec_q : iss_spec;
    rf_link = ws_valid_q ? ws_link_q : '0;
    rf_drop = is_killed(rf_uop.br_mask, kill) || is_squashed(rf_spec, replayed);
    rf_addr[0] = rf_uop.prs1;
    rf_addr[1] = rf_uop.prs2;
    ftq_idx = rf_uop.ftq_idx;
    rf_pc = insn_pc(ftq_block_base, rf_uop.ftq_offset);
  end

  // A head whose pair survives the RF cycle leaves its tail in the waiting station. A kill
  // that hits the head also hits the tail (the tail is younger); a squash hits both (one set).
  always_comb begin : p_ws_load
    ws_load = iss_valid && iss_is_pair && !ws_valid_q && !rf_drop &&
        !is_killed(iss_tail.br_mask, kill);
  end

  // Operands. rs1: register, PC, zero, or the zero-extended CSR immediate; rs2: register or
  // the immediate (a store's address offset); lane 1's third operand is a store's data. A
  // tail's link operands select this lane's own result register in EX.
  always_comb begin : p_rf_operands
    if (rf_link.src1) begin
      rf_opa = opnd_link(OWN_WP);
    end else if (rf_uop.fu == FU_CSR && rf_uop.csr_imm) begin
      rf_opa = opnd_const({59'b0, rf_uop.rs1});
    end else begin
      case (rf_uop.src1_sel)
        SRC1_PC: rf_opa = opnd_const(rf_pc);
        SRC1_ZERO: rf_opa = opnd_const('0);
        SRC1_REG: rf_opa = opnd_read(rf_uop.prs1_valid, rf_uop.prs1, rf_data[0], wb, wb_next);
        default: rf_opa = opnd_read(rf_uop.prs1_valid, rf_uop.prs1, rf_data[0], wb, wb_next);
      endcase
    end
    if (rf_uop.fu == FU_STORE || rf_uop.src2_sel == SRC2_IMM) begin
      rf_opb = opnd_const(sext_imm(rf_uop.imm));
    end else if (rf_link.src2) begin
      rf_opb = opnd_link(OWN_WP);
    end else begin
      rf_opb = opnd_read(rf_uop.prs2_valid, rf_uop.prs2, rf_data[1], wb, wb_next);
    end
    if (rf_link.src2) begin
      rf_opd = opnd_link(OWN_WP);
    end else begin
      rf_opd = opnd_read(rf_uop.prs2_valid, rf_uop.prs2, rf_data[1], wb, wb_next);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ws_valid_q <= 1'b0;
      ex_valid_q <= 1'b0;
    end else begin
      ws_valid_q <= ws_load;
      ex_valid_q <= rf_valid && !rf_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (ws_load) begin
      ws_uop_q <= iss_tail;
      ws_uop_q.br_mask <= iss_tail.br_mask & ~cleared;
      ws_link_q <= iss_tail_link;
      ws_spec_q <= iss_spec & ~resolved;
    end
    if (rf_valid) begin
      ex_uop_q <= rf_uop;
      ex_uop_q.br_mask <= rf_uop.br_mask & ~cleared;
      ex_spec_q <= rf_spec & ~resolved;
      ex_opa_q <= rf_opa;
      ex_opb_q <= rf_opb;
      ex_opd_q <= rf_opd;
      ex_pc_q <= rf_pc;
      ex_pred_next_q <= ftq_next_pc;
    end
  end

  // ---------------------------------------------------------------------------
  // EX stage
  // ---------------------------------------------------------------------------
  logic ex_live;
  logic ex_squash;
  xlen_t ex_a;
  xlen_t ex_b;
  alu_op_e alu_op;
  logic alu_op32;
  xlen_t alu_result;
  reg_write_t ex_wb_next;
  logic ex_cpl;

  always_comb begin : p_ex
    // ld_resolve is a register: the replay reaches the EX outputs after a slot decode
    ex_squash = ex_valid_q && is_squashed(ex_spec_q, replayed);
    ex_live = ex_valid_q && !is_killed(ex_uop_q.br_mask, kill) && !ex_squash;
    ex_a = opnd_value(ex_opa_q, wb);
    ex_b = opnd_value(ex_opb_q, wb);
    // A store tail's address is rs1 + imm on the ALU adder.
    alu_op = (ex_uop_q.fu == FU_ALU) ? ex_uop_q.op.alu : ALU_ADD;
    alu_op32 = (ex_uop_q.fu == FU_ALU) && ex_uop_q.op32;
    // ALU ops and branch tails complete here; a store tail is completed by the LSU; a CSR
    // access completes with its response.
    ex_cpl = ex_live && (ex_uop_q.fu == FU_ALU || ex_uop_q.fu == FU_BRU);
  end

  // The ALU's result is taken apart from p_ex, which drives the ALU's inputs (a simulator
  // orders whole blocks, so one block doing both is a loop through the ALU)
  always_comb begin : p_ex_wb
    ex_wb_next.valid = ex_live && (ex_uop_q.fu == FU_ALU) && ex_uop_q.pdst_valid;
    ex_wb_next.pdst = ex_uop_q.pdst;
    ex_wb_next.fp = 1'b0;
    ex_wb_next.data = alu_result;
  end

  wh_execute_alu u_alu (
      .op    (alu_op),
      .op32  (alu_op32),
      .a     (ex_a),
      .b     (ex_b),
      .result(alu_result)
  );

  // ---------------------------------------------------------------------------
  // Lane-specific work: branch tails and CSR accesses (lane 0), store tails (lane 1)
  // ---------------------------------------------------------------------------
  reg_write_t lane_wb_next;
  logic lane_cpl;
  logic lane_cpl_exc;
  rob_idx_t lane_cpl_rob_idx;
  br_mask_t lane_cpl_mask;
  br_mask_t lane_wb_mask;

  if (LANE == 0) begin : g_lane0
    logic br_taken;
    vaddr_t br_target;
    logic br_mispredict;
    cfi_type_e br_cfi;
    xlen_t br_link;
    logic csr_wait_q;
    preg_t csr_pdst_q;
    logic csr_pdst_valid_q;
    rob_idx_t csr_rob_idx_q;
    br_mask_t csr_mask_q;
    logic csr_live;
    (* unused *) logic unused_lane0;

    wh_execute_brcheck u_brcheck (
        .op        (ex_uop_q.op.br),
        .is_rvc    (ex_uop_q.is_rvc),
        .rd        (ex_uop_q.rd),
        .rs1       (ex_uop_q.rs1),
        .pred_taken(ex_uop_q.pred_taken),
        .a         (ex_a),
        .b         (ex_b),
        .pc        (ex_pc_q),
        .imm       (sext_imm(ex_uop_q.imm)),
        .pred_next (ex_pred_next_q),
        .taken     (br_taken),
        .target    (br_target),
        .mispredict(br_mispredict),
        .cfi_type  (br_cfi),
        .link      (br_link)
    );

    always_comb begin : p_resolve
      resolve_o.valid = ex_live && (ex_uop_q.fu == FU_BRU);
      resolve_o.br_tag = ex_uop_q.br_tag;
      resolve_o.rob_idx = ex_uop_q.rob_idx;
      resolve_o.ftq_idx = ex_uop_q.ftq_idx;
      resolve_o.ftq_offset = ex_uop_q.ftq_offset;
      resolve_o.is_rvc = ex_uop_q.is_rvc;
      resolve_o.cfi_type = br_cfi;
      resolve_o.taken = br_taken;
      resolve_o.target = br_target;
      resolve_o.mispredict = br_mispredict;
    end

    // CSR request in EX. RS and RC with rs1 = x0 (or uimm = 0) only read.
    always_comb begin : p_csr_req
      csr_req_o.valid = ex_live && (ex_uop_q.fu == FU_CSR);
      csr_req_o.op = ex_uop_q.op.csr;
      csr_req_o.addr = ex_uop_q.imm[11:0];
      csr_req_o.wdata = ex_a;
      case (ex_uop_q.op.csr)
        CSR_OP_RW: csr_req_o.write = 1'b1;
        CSR_OP_RS, CSR_OP_RC: csr_req_o.write = (ex_uop_q.rs1 != 5'd0);
        CSR_OP_SFENCE_VMA: csr_req_o.write = 1'b0;
        default: csr_req_o.write = 1'b0;
      endcase
      csr_req_o.sfence_vaddr_valid = (ex_uop_q.op.csr == CSR_OP_SFENCE_VMA) &&
          (ex_uop_q.rs1 != 5'd0);
      csr_req_o.sfence_asid_valid = (ex_uop_q.op.csr == CSR_OP_SFENCE_VMA) &&
          (ex_uop_q.rs2 != 5'd0);
      csr_req_o.sfence_asid = ex_b;
    end

    // The CSR unit answers a CSR access in the cycle after the request, and an SFENCE.VMA
    // once the MMU's invalidation is done (a later cycle). Lane 0 waits for the answer.
    // The CSR instruction is the oldest in the ROB and flushes everything after it
    // retires, so a younger instruction that lane 0 drops while it waits (no register
    // write, no completion) is flushed before anything can depend on it.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        csr_wait_q <= 1'b0;
      end else if (csr_req_o.valid) begin
        csr_wait_q <= 1'b1;
      end else if (csr_resp_i.valid || is_killed(csr_mask_q, kill)) begin
        csr_wait_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (csr_req_o.valid) begin
        csr_pdst_q <= ex_uop_q.pdst;
        csr_pdst_valid_q <= ex_uop_q.pdst_valid;
        csr_rob_idx_q <= ex_uop_q.rob_idx;
        csr_mask_q <= ex_uop_q.br_mask & ~cleared;
      end
    end

    always_comb begin : p_lane0_wb
      csr_live = csr_wait_q && csr_resp_i.valid && !is_killed(csr_mask_q, kill);
      if (csr_wait_q) begin
        lane_wb_next.valid = csr_live && csr_pdst_valid_q && !csr_resp_i.illegal;
        lane_wb_next.pdst = csr_pdst_q;
        lane_wb_next.fp = 1'b0;
        lane_wb_next.data = csr_resp_i.rdata;
        lane_cpl = csr_live;
        lane_cpl_exc = csr_resp_i.illegal;
        lane_cpl_rob_idx = csr_rob_idx_q;
        lane_cpl_mask = csr_mask_q & ~cleared;
      end else begin
        lane_wb_next = ex_wb_next;
        lane_cpl = ex_cpl;
        lane_cpl_exc = 1'b0;
        lane_cpl_rob_idx = ex_uop_q.rob_idx;
        lane_cpl_mask = ex_uop_q.br_mask & ~cleared;
      end
      lane_wb_mask = lane_cpl_mask;
    end

    assign st_o = '0;
    assign csr_wait_o = csr_wait_q;
    assign unused_lane0 = ^{br_link, ex_opd_q};
  end else begin : g_lane1
    (* unused *) logic unused_lane1;

    always_comb begin : p_store_tail
      st_o.valid = ex_live && (ex_uop_q.fu == FU_STORE);
      st_o.uop = ex_uop_q;
      st_o.base = alu_result;
      st_o.data = opnd_value(ex_opd_q, wb);
    end

    always_comb begin : p_lane1_wb
      lane_wb_next = ex_wb_next;
      lane_cpl = ex_cpl;
      lane_cpl_exc = 1'b0;
      lane_cpl_rob_idx = ex_uop_q.rob_idx;
      lane_cpl_mask = ex_uop_q.br_mask & ~cleared;
      lane_wb_mask = lane_cpl_mask;
    end

    assign resolve_o = '0;
    assign csr_req_o = '0;
    assign csr_wait_o = 1'b0;
    assign unused_lane1 = ^{csr_resp_i, ex_pc_q, ex_pred_next_q};
  end

  // ---------------------------------------------------------------------------
  // WB stage: result register, register-file write, completion
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= lane_wb_next.valid;
      cpl_valid_q <= lane_cpl;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_wb_next.valid) begin
      wb_pdst_q <= lane_wb_next.pdst;
      wb_data_q <= lane_wb_next.data;
      wb_mask_q <= lane_wb_mask;
    end
    if (lane_cpl) begin
      cpl_rob_idx_q <= lane_cpl_rob_idx;
      cpl_mask_q <= lane_cpl_mask;
      cpl_exc_q <= lane_cpl_exc;
    end
  end

  always_comb begin : p_wb_out
    wb_next_o = lane_wb_next;
    wb_o.valid = wb_valid_q;
    wb_o.fp = 1'b0;
    wb_o.pdst = wb_pdst_q;
    wb_o.data = wb_data_q;
    wr_o = wb_o;
    wr_o.valid = wb_valid_q && !is_killed(wb_mask_q, kill);
    complete_o = '0;
    complete_o.valid = cpl_valid_q && !is_killed(cpl_mask_q, kill);
    complete_o.rob_idx = cpl_rob_idx_q;
    complete_o.exc_valid = cpl_exc_q;
    complete_o.exc_code = EXC_ILLEGAL_INSN;
  end

  // ---------------------------------------------------------------------------
  // Status for the checker
  // ---------------------------------------------------------------------------
  assign ws_valid_o = ws_valid_q;
  assign ex_valid_o = ex_valid_q;
  assign replay_drop_o[0] = ex_squash;
  assign replay_drop_o[1] = ws_valid_q && is_squashed(ws_spec_q, replayed);
  assign ex_sel_o[0] = ex_opa_q.sel;
  assign ex_sel_o[1] = ex_opb_q.sel;
  assign ex_sel_o[2] = ex_opd_q.sel;

  // exe_uop_t fields that this unit does not read (memory, queue-index and other units'
  // fields; an ALU tail has no third operand); synthesis removes their flops.
  (* unused *) logic unused_uop_fields;
  assign unused_uop_fields = ^{ex_uop_q, rf_link.src3};

endmodule
