// wh_fpu_misc_result: result register of the FP units (the res_o record).
//
// Function: the valid bit and tag pass through a wh_fpu_misc_stage (dropped on a kill of
//   the mask bit or a flush, cleared mask bits removed); data, flags and to_int are
//   registered when an operation enters, and are not reset.
// Latency: one cycle.
// Handshakes: none.
module wh_fpu_misc_result (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill_i,
  input  wh_core_pkg::br_mask_t     cleared_i,
  // Result of the operation leaving the unit's last stage
  input  logic                      valid_i,
  input  wh_fpu_pkg::fp_tag_t       tag_i,
  input  logic                      to_int_i,
  input  wh_fpu_pkg::fp_reg_t       data_i,
  input  wh_fpu_pkg::fp_flags_t     flags_i,
  // Result record
  output wh_fpu_pkg::fp_res_t       res_o
);

  wh_fpu_misc_stage u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill_i),
      .cleared_i(cleared_i),
      .valid_i  (valid_i),
      .tag_i    (tag_i),
      .valid_o  (res_o.valid),
      .tag_o    (res_o.tag)
  );

  always_ff @(posedge clk) begin
    if (valid_i) begin
      res_o.to_int <= to_int_i;
      res_o.data <= data_i;
      res_o.flags <= flags_i;
    end
  end

endmodule
