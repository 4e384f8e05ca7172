// wh_fpu_misc_stage_chk: assertions for wh_fpu_misc_stage (bound, black-box: cell ports).
//
// Checks: an operation that enters and is not killed is in the stage the next cycle; a
//   killed one (its mask bit, or a flush) is not; the stage holds nothing that did not
//   enter; the stage's tag is the entering tag with the cleared mask bits removed; the
//   valid bit is never unknown after reset.
// Bind (every pipeline stage of the FP units):
//   bind wh_fpu_misc_stage wh_fpu_misc_stage_chk u_chk (.clk(clk), .rst_n(rst_n),
//       .kill_i(kill_i), .cleared_i(cleared_i), .valid_i(valid_i), .tag_i(tag_i),
//       .valid_o(valid_o), .tag_o(tag_o));
module wh_fpu_misc_stage_chk (
  // Clock and synchronous reset
  input logic                      clk,
  input logic                      rst_n,
  // Cell ports
  input wh_execute_pkg::exe_kill_t kill_i,
  input wh_core_pkg::br_mask_t     cleared_i,
  input logic                      valid_i,
  input wh_fpu_pkg::fp_tag_t       tag_i,
  input logic                      valid_o,
  input wh_fpu_pkg::fp_tag_t       tag_o
);

  import wh_execute_pkg::is_killed;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic enters;
  assign enters = valid_i && !is_killed(tag_i.br_mask, kill_i);

  a_enters :
  assert property (@(posedge clk) disable iff (!chk_en) enters |=> valid_o)
  else $error("wh_fpu_misc_stage_chk: an operation that entered is missing");

  a_killed_dropped :
  assert property (@(posedge clk) disable iff (!chk_en) !enters |=> !valid_o)
  else $error("wh_fpu_misc_stage_chk: a killed or absent operation is in the stage");

  a_tag :
  assert property (@(posedge clk) disable iff (!chk_en) enters |=> tag_o ==
  '{
      pdst: $past(tag_i.pdst),
      rob_idx: $past(tag_i.rob_idx),
      br_mask: $past(tag_i.br_mask & ~cleared_i)
  }
  )
  else $error("wh_fpu_misc_stage_chk: tag not taken with its cleared mask bits removed");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(valid_o))
  else $error("wh_fpu_misc_stage_chk: valid bit unknown");

endmodule
