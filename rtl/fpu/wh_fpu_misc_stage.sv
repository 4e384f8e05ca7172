// wh_fpu_misc_stage: valid bit and tag of one pipeline stage of the FP units.
//
// Function: valid_o is valid_i of the previous cycle unless the operation was killed in it
//   (its mask bit killed, or a flush); tag_o is tag_i with the mask bits cleared in that
//   cycle removed. The valid bit is reset; the tag register is enabled by valid_i.
// Latency: one cycle.
// Handshakes: none.
module wh_fpu_misc_stage (
  // Clock and synchronous reset
  input  logic                      clk,
  input  logic                      rst_n,
  // Kill, flush and mask bits cleared in this cycle
  input  wh_execute_pkg::exe_kill_t kill_i,
  input  wh_core_pkg::br_mask_t     cleared_i,
  // Operation entering the stage
  input  logic                      valid_i,
  input  wh_fpu_pkg::fp_tag_t       tag_i,
  // Operation in the stage
  output logic                      valid_o,
  output wh_fpu_pkg::fp_tag_t       tag_o
);

  import wh_execute_pkg::is_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i && !is_killed(tag_i.br_mask, kill_i);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      tag_o.pdst <= tag_i.pdst;
      tag_o.rob_idx <= tag_i.rob_idx;
      tag_o.br_mask <= tag_i.br_mask & ~cleared_i;
    end
  end

endmodule
