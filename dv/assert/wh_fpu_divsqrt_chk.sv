// wh_fpu_divsqrt_chk: assertions for wh_fpu_divsqrt (bound inside it: ports and state).
//
// Checks: a request only while ready_o; ready_o low from an accepted request until the
//   result or a kill of the operation, and high in the cycle after such a kill or a flush;
//   wake_o exactly one cycle before each result, with the result's tag; no result after a
//   flush; the iteration counter within the binary64 iteration count; the state never
//   unknown; results are FP results, NaN-boxed for binary32, a NaN result is canonical,
//   DZ only from a division and without other flags, OF and UF only with NX.
// Bind (from the unit bench):
//   bind wh_fpu_divsqrt wh_fpu_divsqrt_chk #(.ITER_MAX(ITER_D), .COUNT_BITS(COUNT_BITS))
//       u_chk (.clk(clk), .rst_n(rst_n), .kill_i(kill_i), .req_i(req_i), .ready_o(ready_o),
//       .wake_o(wake_o), .wake_tag_o(wake_tag_o), .res_o(res_o),
//       .busy(state_q != ST_IDLE), .iterating(state_q == ST_ITER), .count(count_q),
//       .mask(mask_q), .op(op_q), .fmt(fmt_q));
module wh_fpu_divsqrt_chk #(
  parameter int unsigned ITER_MAX   = 14,
  parameter int unsigned COUNT_BITS = 5
) (
  // Clock and synchronous reset
  input logic                      clk,
  input logic                      rst_n,
  // Unit ports
  input wh_execute_pkg::exe_kill_t kill_i,
  input wh_fpu_pkg::divsqrt_req_t  req_i,
  input logic                      ready_o,
  input logic                      wake_o,
  input wh_fpu_pkg::fp_tag_t       wake_tag_o,
  input wh_fpu_pkg::fp_res_t       res_o,
  // Internal state
  input logic                      busy,
  input logic                      iterating,
  input logic [    COUNT_BITS-1:0] count,
  input wh_core_pkg::br_mask_t     mask,
  input wh_fpu_pkg::divsqrt_op_e   op,
  input wh_fpu_pkg::fp_fmt_e       fmt
);

  import wh_fpu_pkg::*;
  import wh_execute_pkg::is_killed;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic res_nan;

  always_comb begin
    if (fmt == FMT_S) begin
      res_nan = (res_o.data[30:23] == '1) && (res_o.data[22:0] != '0);
    end else begin
      res_nan = (res_o.data[62:52] == '1) && (res_o.data[51:0] != '0);
    end
  end

  a_req_when_ready :
  assert property (@(posedge clk) disable iff (!chk_en) req_i.valid |-> ready_o)
  else $error("wh_fpu_divsqrt_chk: request while an operation is in flight");

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!chk_en) req_i.valid && !is_killed(
      req_i.tag.br_mask, kill_i
  ) |=> !ready_o)
  else $error("wh_fpu_divsqrt_chk: ready_o high with an operation in flight");

  a_kill_frees :
  assert property (@(posedge clk) disable iff (!chk_en) busy && is_killed(
      mask, kill_i
  ) |=> ready_o && !res_o.valid)
  else $error("wh_fpu_divsqrt_chk: a killed operation holds the unit or gives a result");

  a_flush_frees :
  assert property (@(posedge clk) disable iff (!chk_en) kill_i.flush |=> ready_o && !res_o.valid)
  else $error("wh_fpu_divsqrt_chk: an operation survives a flush");

  a_wake_result :
  assert property (@(posedge clk) disable iff (!chk_en) wake_o |=> res_o.valid)
  else $error("wh_fpu_divsqrt_chk: wakeup without a result in the next cycle");

  a_result_woken :
  assert property (@(posedge clk) disable iff (!chk_en) res_o.valid |-> $past(
      wake_o
  ) && res_o.tag == $past(
      wake_tag_o
  ))
  else $error("wh_fpu_divsqrt_chk: result without a wakeup in the cycle before, or its tag");

  a_count :
  assert property (@(posedge clk) disable iff (!chk_en) iterating |-> count < COUNT_BITS'(ITER_MAX))
  else $error("wh_fpu_divsqrt_chk: iteration counter beyond the binary64 count");

  a_state_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown({busy, ready_o, wake_o}))
  else $error("wh_fpu_divsqrt_chk: control state unknown");

  a_fp_result :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid |-> !res_o.to_int && (fmt == FMT_D || res_o.data[63:32] == NAN_BOX))
  else $error("wh_fpu_divsqrt_chk: integer or non-NaN-boxed binary32 result");

  a_canonical_nan :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && res_nan
          |-> res_o.data == ((fmt == FMT_S) ? {NAN_BOX, CANON_NAN_S} : CANON_NAN_D))
  else $error("wh_fpu_divsqrt_chk: NaN result is not the canonical NaN");

  a_flags :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid |-> (!res_o.flags.dz || (op == DS_DIV && !res_o.flags.nv && !res_o.flags.of
          && !res_o.flags.uf && !res_o.flags.nx))
          && (!(res_o.flags.of || res_o.flags.uf) || res_o.flags.nx))
  else
    $error("wh_fpu_divsqrt_chk: DZ with another flag or from a square root, OF or UF without NX");

endmodule
