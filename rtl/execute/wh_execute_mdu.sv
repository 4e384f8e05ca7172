// wh_execute_mdu: port P3, multiply and divide, and the shared write port MDU.
//
// Function: RF reads rs1/rs2 with the bypass; EX sends a multiply into the multiplier's M1 or
//   starts the divider (idle by the scheduler's div_ready rule). The result register R_MDU
//   takes the multiplier's M3 result when there is one, otherwise a divider result waiting in
//   FIN; div_wakeup is sent in the cycle the divider's result is taken, one cycle before it is
//   in R_MDU. WB writes the register file and completes on complete.mdu. div_ready is the
//   divider's idle state (a register). Kill and flush remove an instruction in any stage; a
//   load replay squashes it in RF or EX (before M1 or the divider start).
// Latency: multiply granted in t: RF t+1, M1 t+2, M2 t+3, M3 t+4, WB t+5. Divide: see
//   wh_execute_div; WB one cycle after its FIN cycle.
// Handshakes: div_ready to the scheduler.
module wh_execute_mdu #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Issue (RF stage)
  input logic iss_valid,
  input wh_core_pkg::exe_uop_t iss_uop,
  input wh_core_pkg::ld_spec_t iss_spec,
  output logic div_ready,
  // Kill, flush, mask bits cleared and load slots resolved or replayed in this cycle
  input wh_execute_pkg::exe_kill_t kill,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::ld_spec_t resolved,
  input wh_core_pkg::ld_spec_t replayed,
  // Register-file read ports (rs1, rs2)
  output wh_core_pkg::preg_t [1:0] rf_addr,
  input wh_isa_pkg::xlen_t [1:0] rf_data,
  // Bypass network
  input wh_execute_pkg::wb_bus_t wb,
  input wh_execute_pkg::wb_bus_t wb_next,
  // Write port MDU: next record, result register, register-file write
  output wh_core_pkg::reg_write_t wb_next_o,
  output wh_core_pkg::reg_write_t wb_o,
  output wh_core_pkg::reg_write_t wr_o,
  // Divider wakeup (one cycle before the result is in R_MDU)
  output wh_core_pkg::wakeup_t div_wakeup_o,
  // Completion (WB)
  output wh_core_pkg::complete_t complete_o,
  // Status for the checker
  output logic div_start_o,
  output logic div_idle_o,
  output logic div_done_o,
  output logic mul_done_o,
  output logic mul_m3_busy_o,
  output logic ex_valid_o,
  output wh_execute_pkg::wp_sel_t [1:0] ex_sel_o,
  // Performance: the EX instruction is squashed by a replay
  output logic replay_drop_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_execute_mdu: unsupported configuration record");
  end

  logic ex_valid_q;
  exe_uop_t ex_uop_q;
  ld_spec_t ex_spec_q;
  opnd_t ex_opa_q;
  opnd_t ex_opb_q;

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
    end
  end

  // ---------------------------------------------------------------------------
  // EX stage: multiplier M1 or divider start
  // ---------------------------------------------------------------------------
  xlen_t ex_a;
  xlen_t ex_b;
  logic ex_squash;
  logic mul_start;
  logic div_start;
  logic div_idle;

  always_comb begin : p_ex
    ex_a = opnd_value(ex_opa_q, wb);
    ex_b = opnd_value(ex_opb_q, wb);
    ex_squash = ex_valid_q && is_squashed(ex_spec_q, replayed);
    mul_start = ex_valid_q && (ex_uop_q.fu == FU_MUL) && !ex_squash;
    div_start = ex_valid_q && (ex_uop_q.fu == FU_DIV) && !is_killed(ex_uop_q.br_mask, kill) &&
        !ex_squash && div_idle;
  end

  logic mul_valid;
  logic mul_m3_busy;
  xlen_t mul_data;
  preg_t mul_pdst;
  logic mul_pdst_valid;
  rob_idx_t mul_rob_idx;
  br_mask_t mul_mask;

  wh_execute_mul u_mul (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (mul_start),
      .in_op         (ex_uop_q.op.mdu),
      .in_op32       (ex_uop_q.op32),
      .in_a          (ex_a),
      .in_b          (ex_b),
      .in_pdst       (ex_uop_q.pdst),
      .in_pdst_valid (ex_uop_q.pdst_valid),
      .in_rob_idx    (ex_uop_q.rob_idx),
      .in_mask       (ex_uop_q.br_mask),
      .kill          (kill),
      .cleared       (cleared),
      .res_valid     (mul_valid),
      .m3_busy       (mul_m3_busy),
      .res_data      (mul_data),
      .res_pdst      (mul_pdst),
      .res_pdst_valid(mul_pdst_valid),
      .res_rob_idx   (mul_rob_idx),
      .res_mask      (mul_mask)
  );

  logic div_valid;
  xlen_t div_data;
  preg_t div_pdst;
  logic div_pdst_valid;
  rob_idx_t div_rob_idx;
  br_mask_t div_mask;

  wh_execute_div u_div (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (div_start),
      .start_op        (ex_uop_q.op.mdu),
      .start_op32      (ex_uop_q.op32),
      .start_a         (ex_a),
      .start_b         (ex_b),
      .start_pdst      (ex_uop_q.pdst),
      .start_pdst_valid(ex_uop_q.pdst_valid),
      .start_rob_idx   (ex_uop_q.rob_idx),
      .start_mask      (ex_uop_q.br_mask),
      .idle            (div_idle),
      .kill            (kill),
      .cleared         (cleared),
      .port_free       (!mul_m3_busy),
      .res_valid       (div_valid),
      .res_data        (div_data),
      .res_pdst        (div_pdst),
      .res_pdst_valid  (div_pdst_valid),
      .res_rob_idx     (div_rob_idx),
      .res_mask        (div_mask)
  );

  // ---------------------------------------------------------------------------
  // Write port MDU: the multiplier's M3 has the port; a divide takes it when M3 is empty
  // ---------------------------------------------------------------------------
  logic cpl_next;
  rob_idx_t cpl_rob_idx_next;
  br_mask_t cpl_mask_next;
  logic wb_valid_q;
  preg_t wb_pdst_q;
  xlen_t wb_data_q;
  logic cpl_valid_q;
  rob_idx_t cpl_rob_idx_q;
  br_mask_t cpl_mask_q;

  always_comb begin : p_port
    if (mul_m3_busy) begin
      cpl_next = mul_valid;
      wb_next_o.valid = mul_valid && mul_pdst_valid;
      wb_next_o.fp = 1'b0;
      wb_next_o.pdst = mul_pdst;
      wb_next_o.data = mul_data;
      cpl_rob_idx_next = mul_rob_idx;
      cpl_mask_next = mul_mask;
    end else begin
      cpl_next = div_valid;
      wb_next_o.valid = div_valid && div_pdst_valid;
      wb_next_o.fp = 1'b0;
      wb_next_o.pdst = div_pdst;
      wb_next_o.data = div_data;
      cpl_rob_idx_next = div_rob_idx;
      cpl_mask_next = div_mask;
    end
    div_wakeup_o.valid = div_valid && div_pdst_valid;
    div_wakeup_o.tag = div_pdst;
    div_wakeup_o.fp = 1'b0;
    div_wakeup_o.ld_spec = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_next_o.valid;
      cpl_valid_q <= cpl_next;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_next_o.valid) begin
      wb_pdst_q <= wb_next_o.pdst;
      wb_data_q <= wb_next_o.data;
    end
    if (cpl_next) begin
      cpl_rob_idx_q <= cpl_rob_idx_next;
      cpl_mask_q <= cpl_mask_next;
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

  assign div_ready = div_idle;
  assign div_start_o = ex_valid_q && (ex_uop_q.fu == FU_DIV);
  assign div_idle_o = div_idle;
  assign div_done_o = div_valid;
  assign mul_done_o = mul_valid;
  assign ex_sel_o[0] = ex_opa_q.sel;
  assign ex_sel_o[1] = ex_opb_q.sel;
  assign mul_m3_busy_o = mul_m3_busy;
  assign ex_valid_o = ex_valid_q;
  assign replay_drop_o = ex_squash;

  // exe_uop_t fields that this unit does not read (memory, queue-index and other units'
  // fields); synthesis removes their flops.
  (* unused *) logic unused_uop_fields;
  assign unused_uop_fields = ^ex_uop_q;

endmodule
