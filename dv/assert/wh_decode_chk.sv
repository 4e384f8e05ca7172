// wh_decode_chk: assertions for wh_decode (bound; interface members and the ID register).
//
// Checks: both interface widths equal CFG.decode_width; fetch and decode slots in
//   program order (slot i valid only with slot i-1); fetch ready exactly when the ID
//   register is empty or taken; an offered decode group held unchanged while rename is
//   not ready and nothing drops it; no valid integer register field names x0; an
//   instruction with an exception names no register, executes nothing, does not
//   serialize and sets no FP field; serialize set exactly for CSR, SYS and AMO
//   instructions without an exception; a rounding mode never DYN or reserved; rs3 read
//   only by FMA operations; the ID register empty after a kill or a flush.
// Bind:
//   bind wh_decode wh_decode_chk #(.W(W), .FETCH_W($bits(fetch_i.valid)),
//       .DECODE_W($bits(decode_o.valid))) u_chk (.clk(clk), .rst_n(rst_n),
//       .fetch_valid(fetch_i.valid), .fetch_ready(fetch_i.ready),
//       .decode_valid(decode_o.valid), .decode_uop(decode_o.uop),
//       .decode_ready(decode_o.ready), .id_drop(id_drop));
module wh_decode_chk #(
  parameter int unsigned W = 4,
  parameter int unsigned FETCH_W = 4,
  parameter int unsigned DECODE_W = 4
) (
  // Clock and synchronous reset
  input logic                            clk,
  input logic                            rst_n,
  // Unit ports
  input logic                  [W-1:0] fetch_valid,
  input logic                            fetch_ready,
  input logic                  [W-1:0] decode_valid,
  input wh_core_pkg::dec_uop_t [W-1:0] decode_uop,
  input logic                            decode_ready,
  // Kill or flush seen in the cycle
  input logic                            id_drop
);
  import wh_core_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  initial begin : p_width
    a_width :
    assert ((FETCH_W == W) && (DECODE_W == W))
    else $error("wh_decode_chk: interface WIDTH differs from CFG.decode_width");
  end

  for (genvar i = 1; i < W; i++) begin : g_order
    a_fetch_order :
    assert property (@(posedge clk) disable iff (!chk_en) fetch_valid[i] |-> fetch_valid[i-1])
    else $error("wh_decode_chk: fetch slot %0d valid without slot %0d", i, i - 1);

    a_decode_order :
    assert property (@(posedge clk) disable iff (!chk_en) decode_valid[i] |-> decode_valid[i-1])
    else $error("wh_decode_chk: decode slot %0d valid without slot %0d", i, i - 1);
  end

  a_fetch_ready :
  assert property (@(posedge clk) disable iff (!chk_en)
      fetch_ready == (decode_ready || (decode_valid == '0)))
  else $error("wh_decode_chk: fetch ready differs from an empty or taken ID register");

  a_decode_hold :
  assert property (@(posedge clk) disable iff (!chk_en)
      decode_valid[0] && !decode_ready && !id_drop |=>
      $stable(
      decode_valid
  ) && $stable(
      decode_uop
  ))
  else $error("wh_decode_chk: offered decode group changed before it was taken");

  a_drop_empty :
  assert property (@(posedge clk) disable iff (!chk_en) id_drop |=> decode_valid == '0)
  else $error("wh_decode_chk: ID register not empty after a kill or flush");

  for (genvar i = 0; i < W; i++) begin : g_slot
    a_no_x0 :
    assert property (@(posedge clk) disable iff (!chk_en)
        decode_valid[i] |->
        (!decode_uop[i].rd_valid || decode_uop[i].rd_fp || (decode_uop[i].rd != '0)) &&
        (!decode_uop[i].rs1_valid || decode_uop[i].rs1_fp || (decode_uop[i].rs1 != '0)) &&
        (!decode_uop[i].rs2_valid || decode_uop[i].rs2_fp || (decode_uop[i].rs2 != '0)))
    else $error("wh_decode_chk: slot %0d has a valid register field naming x0", i);

    a_exc_no_exec :
    assert property (@(posedge clk) disable iff (!chk_en)
        decode_valid[i] && decode_uop[i].exc.valid |->
        !decode_uop[i].rd_valid && !decode_uop[i].rs1_valid && !decode_uop[i].rs2_valid &&
        !decode_uop[i].rs3_valid && !decode_uop[i].fp_dirty &&
        (decode_uop[i].fu == FU_SYS) && !decode_uop[i].serialize)
    else $error("wh_decode_chk: slot %0d has an exception but names a register", i);

    a_fp_rm :
    assert property (@(posedge clk) disable iff (!chk_en)
        decode_valid[i] |-> (decode_uop[i].fp_rm <= 3'd4))
    else $error("wh_decode_chk: slot %0d has a DYN or reserved rounding mode", i);

    a_rs3_fma :
    assert property (@(posedge clk) disable iff (!chk_en)
        decode_valid[i] && decode_uop[i].rs3_valid |-> (decode_uop[i].fu == FU_FMA))
    else $error("wh_decode_chk: slot %0d reads rs3 but is no FMA operation", i);

    a_serialize :
    assert property (@(posedge clk) disable iff (!chk_en)
        decode_valid[i] && !decode_uop[i].exc.valid |->
        decode_uop[i].serialize == ((decode_uop[i].fu == FU_CSR) ||
        (decode_uop[i].fu == FU_SYS) || (decode_uop[i].fu == FU_AMO)))
    else $error("wh_decode_chk: slot %0d serialize differs from its class", i);
  end

endmodule

// Bound into every instance of wh_decode (unit and top-level benches).
bind wh_decode wh_decode_chk #(
    .W       (W),
    .FETCH_W ($bits(fetch_i.valid)),
    .DECODE_W($bits(decode_o.valid))
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fetch_valid (fetch_i.valid),
    .fetch_ready (fetch_i.ready),
    .decode_valid(decode_o.valid),
    .decode_uop  (decode_o.uop),
    .decode_ready(decode_o.ready),
    .id_drop     (id_drop)
);
