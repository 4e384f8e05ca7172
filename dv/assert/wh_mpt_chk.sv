// wh_mpt_chk: assertions for wh_mpt (bound, internal state).
//
// Checks: at most one way hits for a read, a training write and a harmful mark; at most
//   one way RAM is written a cycle; nothing is written and no entry allocated while
//   grouping is disabled or in an invalidation cycle; every valid bit is clear after an
//   invalidation; read pointers are all invalid while grouping is disabled.
// Bind:
//   bind wh_mpt wh_mpt_chk #(.WAYS(WAYS), .POS(BLOCK_POS)) u_chk (.clk(clk),
//       .rst_n(rst_n), .group_en(group_en_i), .inval(inval_i), .rd_valid(mpt_i.rd_valid),
//       .rd_hit(rd_hit), .wr_hit(wr_hit), .fb_hit(fb_hit), .ram_we(ram_we),
//       .wr_alloc(wr_alloc), .any_valid(|valid_q), .rd_ptr(mpt_i.rd_ptr));
module wh_mpt_chk #(
  parameter int unsigned WAYS = 2,
  parameter int unsigned POS = 8
) (
  // Clock and synchronous reset
  input logic                              clk,
  input logic                              rst_n,
  // Enable, invalidation, look-ups, writes
  input logic                              group_en,
  input logic                              inval,
  input logic                              rd_valid,
  input logic                   [WAYS-1:0] rd_hit,
  input logic                   [WAYS-1:0] wr_hit,
  input logic                   [WAYS-1:0] fb_hit,
  input logic                   [WAYS-1:0] ram_we,
  input logic                              wr_alloc,
  input logic                              any_valid,
  input wh_core_pkg::mop_ptr_t  [ POS-1:0] rd_ptr
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  a_rd_hit :
  assert property (@(posedge clk) disable iff (!chk_en) rd_valid |-> $onehot0(rd_hit))
  else $error("wh_mpt_chk: a read hits more than one way");

  a_wr_hit :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(wr_hit))
  else $error("wh_mpt_chk: a training write hits more than one way");

  a_fb_hit :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(fb_hit))
  else $error("wh_mpt_chk: a harmful mark hits more than one way");

  a_one_write :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(ram_we))
  else $error("wh_mpt_chk: more than one way written in a cycle");

  a_no_write_disabled :
  assert property (@(posedge clk) disable iff (!chk_en)
      !group_en || inval |-> (ram_we == '0) && !wr_alloc)
  else $error("wh_mpt_chk: written while disabled or invalidating");

  a_inval :
  assert property (@(posedge clk) disable iff (!chk_en) inval |=> !any_valid)
  else $error("wh_mpt_chk: valid entry left after an invalidation");

  for (genvar p = 0; p < POS; p++) begin : g_pos
    a_disabled_read :
    assert property (@(posedge clk) disable iff (!chk_en) !group_en |-> !rd_ptr[p].valid)
    else $error("wh_mpt_chk: valid pointer read while grouping is disabled");
  end

endmodule

// Bound into every instance of wh_mpt (unit and top-level benches).
bind wh_mpt wh_mpt_chk #(
    .WAYS(WAYS),
    .POS (wh_decode_pkg::BLOCK_POS)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .group_en (group_en_i),
    .inval    (inval_i),
    .rd_valid (mpt_i.rd_valid),
    .rd_hit   (rd_hit),
    .wr_hit   (wr_hit),
    .fb_hit   (fb_hit),
    .ram_we   (ram_we),
    .wr_alloc (wr_alloc),
    .any_valid(|valid_q),
    .rd_ptr   (mpt_i.rd_ptr)
);
