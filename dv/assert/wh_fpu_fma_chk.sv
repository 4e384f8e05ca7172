// wh_fpu_fma_chk: assertions for one FMA pipe, wh_fpu_fma (bound; ports and internal nets).
//
// Checks: the port rules of the issuer (no operation in req_i in a cycle in which a station
//   tail enters stage 1; tail_i only with req_i; a tail's mask holds its head's bits); a
//   tail entering stage 1 finds its head's result on res_o (local forwarding); a result
//   comes exactly FMA_LATENCY cycles after its operation entered stage 1, so at most one
//   a cycle; no X on res_o.valid and ws_busy_o, nor on a valid result; flags: no DZ,
//   OF and UF only with NX, to_int clear; a NaN result is the canonical NaN of its
//   format, and a binary32 result is NaN-boxed; nothing is left in the stages, the
//   result register or the station in the cycle after a flush.
// Bind (from a bench), inside wh_fpu_fma so that internal nets are reachable:
//   bind wh_fpu_fma wh_fpu_fma_chk u_chk (.clk(clk), .rst_n(rst_n), .kill_i(kill_i),
//       .req_i(req_i), .tail_i(tail_i), .res_o(res_o), .ws_busy_o(ws_busy_o),
//       .tail_due(tail_due), .tail_enter(tail_req.valid), .s1_valid(s1.valid),
//       .s1_mask(s1.tag.br_mask), .s1_fmt(s1.fmt), .s2_valid(s2_valid_q), .s3_valid(s3_valid_q),
//       .s4_valid(s4_valid_q));
module wh_fpu_fma_chk (
  // Clock and synchronous reset
  input logic                      clk,
  input logic                      rst_n,
  // Ports of the pipe
  input wh_execute_pkg::exe_kill_t kill_i,
  input wh_fpu_pkg::fma_req_t      req_i,
  input wh_fpu_pkg::fma_tail_t     tail_i,
  input wh_fpu_pkg::fp_res_t       res_o,
  input logic                      ws_busy_o,
  // Internal state: a station slot read in this cycle, its tail entering stage 1, the
  // operation entering stage 1 and its format, and the valid bits of stages 2 to 4
  input logic                      tail_due,
  input logic                      tail_enter,
  input logic                      s1_valid,
  input wh_core_pkg::br_mask_t     s1_mask,
  input wh_fpu_pkg::fp_fmt_e       s1_fmt,
  input logic                      s2_valid,
  input logic                      s3_valid,
  input logic                      s4_valid
);

  import wh_fpu_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam int unsigned LAT = FMA_LATENCY;

  // An operation enters stage 1 and is not killed in that cycle
  logic s1_live;
  assign s1_live = s1_valid && !wh_execute_pkg::is_killed(s1_mask, kill_i);

  // Format of the operation in each stage; the last is the one whose result is on res_o
  fp_fmt_e fmt_q[LAT];
  fp_fmt_e res_fmt;
  logic res_nan_d;
  logic res_nan_s;

  always_ff @(posedge clk) begin
    fmt_q[0] <= s1_fmt;
    for (int unsigned i = 1; i < LAT; i++) begin
      fmt_q[i] <= fmt_q[i-1];
    end
  end

  assign res_fmt = fmt_q[LAT-1];
  assign res_nan_d = (res_o.data[62:52] == '1) && (res_o.data[51:0] != '0);
  assign res_nan_s = (res_o.data[30:23] == '1) && (res_o.data[22:0] != '0);

  // ---------------------------------------------------------------------------
  // Port rules of the issuer
  // ---------------------------------------------------------------------------
  a_port_busy :
  assert property (@(posedge clk) disable iff (!chk_en) tail_due |-> !req_i.valid)
  else $error("wh_fpu_fma_chk: an operation issued in the cycle a station tail enters");

  a_tail_with_head :
  assert property (@(posedge clk) disable iff (!chk_en) tail_i.valid |-> req_i.valid)
  else $error("wh_fpu_fma_chk: tail_i valid without req_i");

  a_tail_mask :
  assert property (@(posedge clk) disable iff (!chk_en)
      tail_i.valid |-> (req_i.tag.br_mask & ~tail_i.tag.br_mask) == '0)
  else $error("wh_fpu_fma_chk: a tail's mask lacks a bit of its head's");

  // ---------------------------------------------------------------------------
  // Local forwarding and latency
  // ---------------------------------------------------------------------------
  a_tail_head_result :
  assert property (@(posedge clk) disable iff (!chk_en) tail_enter |-> res_o.valid)
  else $error("wh_fpu_fma_chk: a tail enters stage 1 without its head's result on res_o");

  a_latency :
  assert property (@(posedge clk) disable iff (!chk_en) res_o.valid |-> $past(s1_live, LAT))
  else $error("wh_fpu_fma_chk: a result without an operation %0d cycles before", LAT);

  // ---------------------------------------------------------------------------
  // Known values and result rules
  // ---------------------------------------------------------------------------
  a_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown({res_o.valid, ws_busy_o}))
  else $error("wh_fpu_fma_chk: res_o.valid or ws_busy_o unknown");

  a_result_known :
  assert property (@(posedge clk) disable iff (!chk_en) res_o.valid |-> !$isunknown(
      {res_o.to_int, res_o.data, res_o.flags, res_o.tag}
  ))
  else $error("wh_fpu_fma_chk: a valid result has unknown bits");

  a_flags :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid |-> !res_o.to_int && !res_o.flags.dz && (!res_o.flags.of || res_o.flags.nx) &&
      (!res_o.flags.uf || res_o.flags.nx))
  else $error("wh_fpu_fma_chk: flags %b impossible for an FMA result", res_o.flags);

  a_canonical_nan_d :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && (res_fmt == FMT_D) && res_nan_d |-> res_o.data == CANON_NAN_D)
  else $error("wh_fpu_fma_chk: binary64 NaN result %h not canonical", res_o.data);

  a_boxed_s :
  assert property (@(posedge clk) disable iff (!chk_en)
      res_o.valid && (res_fmt == FMT_S) |->
      (res_o.data[63:32] == NAN_BOX) && (!res_nan_s || (res_o.data[31:0] == CANON_NAN_S)))
  else $error("wh_fpu_fma_chk: binary32 result %h not NaN-boxed or NaN not canonical", res_o.data);

  // ---------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------
  a_flush_empties :
  assert property (@(posedge clk) disable iff (!chk_en) $past(
      kill_i.flush
  ) |-> !s2_valid && !s3_valid && !s4_valid && !res_o.valid && !ws_busy_o)
  else $error("wh_fpu_fma_chk: an operation survived a flush");

endmodule
