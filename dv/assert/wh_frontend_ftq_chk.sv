// wh_frontend_ftq_chk: assertions for wh_ftq (bound; pointers and inputs).
//
// Checks: the occupancy stays within the queue size; BP1 writes only with room; a kill
//   and a fix name an entry held by the queue; a release does not pass the tail; a flush
//   empties the queue.
// Bind:
//   bind wh_ftq wh_frontend_ftq_chk #(.CFG(CFG)) u_chk (.*);
module wh_frontend_ftq_chk #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned IDX_BITS = $clog2(CFG.ftq_entries),
  localparam int unsigned PTR_BITS = IDX_BITS + 1
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                  [PTR_BITS-1:0] head_q,
  input logic                  [PTR_BITS-1:0] tail_q,
  input logic                                 wr_valid_i,
  input logic                                 flush_valid_i,
  input logic                                 kill_valid_i,
  input wh_frontend_pkg::if2_redirect_t       fix_i,
  input logic                                 release_valid_i,
  input logic                  [PTR_BITS-1:0] kill_ptr,
  input logic                  [PTR_BITS-1:0] fix_ptr,
  input logic                  [PTR_BITS-1:0] release_ptr
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic [PTR_BITS-1:0] count;
  assign count = tail_q - head_q;

  a_count :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(count) <= CFG.ftq_entries)
  else $error("wh_frontend_ftq_chk: occupancy above the queue size");

  a_write_room :
  assert property (@(posedge clk) disable iff (!chk_en)
      wr_valid_i && !(flush_valid_i || kill_valid_i || fix_i.valid) |->
      32'(count) < CFG.ftq_entries)
  else $error("wh_frontend_ftq_chk: BP1 write into a full queue");

  a_kill_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      kill_valid_i && !flush_valid_i |-> PTR_BITS'(kill_ptr - head_q) < count)
  else $error("wh_frontend_ftq_chk: kill of an entry the queue does not hold");

  a_fix_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      fix_i.valid && !flush_valid_i && !kill_valid_i |-> PTR_BITS'(fix_ptr - head_q) < count)
  else $error("wh_frontend_ftq_chk: fix of an entry the queue does not hold");

  a_release_in_range :
  assert property (@(posedge clk) disable iff (!chk_en)
      release_valid_i && !flush_valid_i |-> PTR_BITS'(release_ptr - head_q) <= count)
  else $error("wh_frontend_ftq_chk: release beyond the tail");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!chk_en) flush_valid_i |=> head_q == tail_q)
  else $error("wh_frontend_ftq_chk: flush did not empty the queue");

endmodule

// Bound into every instance of wh_ftq (unit and top-level benches).
bind wh_ftq wh_frontend_ftq_chk #(.CFG(CFG)) u_chk (.*);
