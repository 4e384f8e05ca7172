// wh_execute_bru: branch unit of port P2 (conditional branches, JAL, JALR, split branch tails).
//
// Function: RF reads rs1/rs2 with the bypass and, through the FTQ read port, the instruction's
//   PC and its block's predicted next PC; EX evaluates direction, target and misprediction
//   (wh_execute_brcheck) and drives resolve[0]; the link value of a JAL/JALR with a
//   destination enters the result register R_BRU; WB writes the register file and completes
//   on complete.bru. Kill and flush remove an instruction in any stage; a load replay squashes
//   it in RF or EX (no resolution is sent for a squashed branch).
// Latency: granted in t: RF t+1, EX t+2 (resolution), WB t+3.
// Handshakes: none.
module wh_execute_bru #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Issue (RF stage)
  input logic iss_valid,
  input wh_core_pkg::exe_uop_t iss_uop,
  input wh_core_pkg::ld_spec_t iss_spec,
  // Kill, flush, mask bits cleared and load slots resolved or replayed in this cycle
  input wh_execute_pkg::exe_kill_t kill,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::ld_spec_t resolved,
  input wh_core_pkg::ld_spec_t replayed,
  // Register-file read ports (rs1, rs2)
  output wh_core_pkg::preg_t [1:0] rf_addr,
  input wh_isa_pkg::xlen_t [1:0] rf_data,
  // FTQ read port
  output wh_core_pkg::ftq_idx_t ftq_idx,
  input logic [63:4] ftq_block_base,  // block base (16-byte aligned)
  input wh_core_pkg::vaddr_t ftq_next_pc,
  // Bypass network
  input wh_execute_pkg::wb_bus_t wb,
  input wh_execute_pkg::wb_bus_t wb_next,
  // Write port BRU: next record, result register, register-file write
  output wh_core_pkg::reg_write_t wb_next_o,
  output wh_core_pkg::reg_write_t wb_o,
  output wh_core_pkg::reg_write_t wr_o,
  // Resolution (EX) and completion (WB)
  output wh_core_pkg::br_resolve_t resolve_o,
  output wh_core_pkg::complete_t complete_o,
  // Status for the checker
  output logic ex_valid_o,
  output wh_execute_pkg::wp_sel_t [1:0] ex_sel_o,
  // Performance: the EX instruction is squashed by a replay
  output logic replay_drop_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_execute_bru: unsupported configuration record");
  end

  logic ex_valid_q;
  exe_uop_t ex_uop_q;
  ld_spec_t ex_spec_q;
  opnd_t ex_opa_q;
  opnd_t ex_opb_q;
  vaddr_t ex_pc_q;
  vaddr_t ex_pred_next_q;
  logic wb_valid_q;
  preg_t wb_pdst_q;
  xlen_t wb_data_q;
  logic cpl_valid_q;
  rob_idx_t cpl_rob_idx_q;
  br_mask_t cpl_mask_q;

  // ---------------------------------------------------------------------------
  // RF stage
  // ---------------------------------------------------------------------------
  logic rf_drop;
  opnd_t rf_opa;
  opnd_t rf_opb;

  // The read addresses in their own block: p_rf takes the register file's data for them,
  // and a simulator orders whole blocks, so one block doing both is a loop through the file
  always_comb begin : p_rf_addr
    rf_addr[0] = iss_uop.prs1;
    rf_addr[1] = iss_uop.prs2;
    ftq_idx = iss_uop.ftq_idx;
  end

  always_comb begin : p_rf
    rf_drop = is_killed(iss_uop.br_mask, kill) || is_squashed(iss_spec, replayed);
    rf_opa = opnd_read(iss_uop.prs1_valid, iss_uop.prs1, rf_data[0], wb, wb_next);
    rf_opb = opnd_read(iss_uop.prs2_valid, iss_uop.prs2, rf_data[1], wb, wb_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ex_valid_q <= 1'b0;
    end else begin
      ex_valid_q <= iss_valid && !rf_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (iss_valid) begin
      ex_uop_q <= iss_uop;
      ex_uop_q.br_mask <= iss_uop.br_mask & ~cleared;
      ex_spec_q <= iss_spec & ~resolved;
      ex_opa_q <= rf_opa;
      ex_opb_q <= rf_opb;
      ex_pc_q <= insn_pc(ftq_block_base, iss_uop.ftq_offset);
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
  logic br_taken;
  vaddr_t br_target;
  logic br_mispredict;
  cfi_type_e br_cfi;
  xlen_t br_link;

  always_comb begin : p_ex
    ex_squash = ex_valid_q && is_squashed(ex_spec_q, replayed);
    ex_live = ex_valid_q && !is_killed(ex_uop_q.br_mask, kill) && !ex_squash;
    ex_a = opnd_value(ex_opa_q, wb);
    ex_b = opnd_value(ex_opb_q, wb);
  end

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
    resolve_o.valid = ex_live;
    resolve_o.br_tag = ex_uop_q.br_tag;
    resolve_o.rob_idx = ex_uop_q.rob_idx;
    resolve_o.ftq_idx = ex_uop_q.ftq_idx;
    resolve_o.ftq_offset = ex_uop_q.ftq_offset;
    resolve_o.is_rvc = ex_uop_q.is_rvc;
    resolve_o.cfi_type = br_cfi;
    resolve_o.taken = br_taken;
    resolve_o.target = br_target;
    resolve_o.mispredict = br_mispredict;
    wb_next_o.valid = ex_live && ex_uop_q.pdst_valid;
    wb_next_o.fp = 1'b0;
    wb_next_o.pdst = ex_uop_q.pdst;
    wb_next_o.data = br_link;
  end

  // ---------------------------------------------------------------------------
  // WB stage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_next_o.valid;
      cpl_valid_q <= ex_live;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_next_o.valid) begin
      wb_pdst_q <= wb_next_o.pdst;
      wb_data_q <= wb_next_o.data;
    end
    if (ex_live) begin
      cpl_rob_idx_q <= ex_uop_q.rob_idx;
      cpl_mask_q <= ex_uop_q.br_mask & ~cleared;
    end
  end

  always_comb begin : p_wb_out
    wb_o.valid = wb_valid_q;
    wb_o.fp = 1'b0;
    wb_o.pdst = wb_pdst_q;
    wb_o.data = wb_data_q;
    wr_o = wb_o;
    wr_o.valid = wb_valid_q && !is_killed(cpl_mask_q, kill);
    complete_o = '0;
    complete_o.valid = cpl_valid_q && !is_killed(cpl_mask_q, kill);
    complete_o.rob_idx = cpl_rob_idx_q;
  end

  assign ex_sel_o[0] = ex_opa_q.sel;
  assign ex_sel_o[1] = ex_opb_q.sel;
  assign ex_valid_o = ex_valid_q;
  assign replay_drop_o = ex_squash;

  // exe_uop_t fields that this unit does not read (memory, queue-index and other units'
  // fields); synthesis removes their flops.
  (* unused *) logic unused_uop_fields;
  assign unused_uop_fields = ^ex_uop_q;

endmodule
