// wh_frontend_ibuf_chk: assertions for wh_ibuf (bound; ports and occupancy).
//
// Checks: a write never exceeds the free entries; the occupancy stays within ENTRIES;
//   decode slots are valid from slot 0 up without a gap; no slot is valid in a flush
//   cycle; an offered slot that decode does not take stays, with the same content, in
//   the next cycle unless a flush comes.
// Bind:
//   bind wh_ibuf wh_frontend_ibuf_chk #(.ENTRIES(ENTRIES), .WIDTH(WIDTH)) u_chk (.*);
module wh_frontend_ibuf_chk #(
  parameter int unsigned ENTRIES = 16,
  parameter int unsigned WIDTH = 4
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  flush_i,
  input logic [           3:0] wr_count_i,
  input logic [           4:0] free_o,
  input logic [           4:0] count_q,
  wh_fetch_if.frontend         fetch_o
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!chk_en) !flush_i |-> 5'(wr_count_i) <= free_o)
  else $error("wh_frontend_ibuf_chk: write of more instructions than free entries");

  a_count_range :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(count_q) <= ENTRIES)
  else $error("wh_frontend_ibuf_chk: occupancy above ENTRIES");

  for (genvar i = 1; i < WIDTH; i++) begin : g_order
    a_no_gap :
    assert property (@(posedge clk) disable iff (!chk_en) fetch_o.valid[i] |-> fetch_o.valid[i-1])
    else $error("wh_frontend_ibuf_chk: slot %0d valid without slot %0d", i, i - 1);
  end

  a_flush_gates :
  assert property (@(posedge clk) disable iff (!chk_en) flush_i |-> fetch_o.valid == '0)
  else $error("wh_frontend_ibuf_chk: valid slot in a flush cycle");

  for (genvar i = 0; i < WIDTH; i++) begin : g_hold
    a_hold :
    assert property (@(posedge clk) disable iff (!chk_en)
        fetch_o.valid[i] && !fetch_o.ready ##1 !flush_i |->
        fetch_o.valid[i] && $stable(
        fetch_o.slot[i]
    ))
    else $error("wh_frontend_ibuf_chk: slot %0d changed while not taken", i);
  end

endmodule

// Bound into every instance of wh_ibuf (unit and top-level benches).
bind wh_ibuf wh_frontend_ibuf_chk #(
    .ENTRIES(ENTRIES),
    .WIDTH(WIDTH)
) u_chk (.*);
