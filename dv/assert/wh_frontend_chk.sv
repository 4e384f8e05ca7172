// wh_frontend_chk: assertions across the modules of wh_frontend (bound; top-level signals).
//
// Checks: the fetch pointer never passes the FTQ tail; BP1 never writes the FTQ in a
//   redirect cycle; IF0 makes no I-cache or MPT request in a redirect cycle; a flush or
//   kill is a redirect; the aligner takes no block and asks for no fix in a redirect
//   cycle; the decode slots carry no valid bit in a flush or kill cycle.
// Bind:
//   bind wh_frontend wh_frontend_chk #(.CFG(CFG)) u_chk (.*);
module wh_frontend_chk #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned PTR_BITS = $clog2(CFG.ftq_entries) + 1
) (
  input logic                                  clk,
  input logic                                  rst_n,
  wh_icache_if.fetch                           icache_o,
  wh_mpt_if.frontend                           mpt_o,
  wh_fetch_if.frontend                         fetch_o,
  input logic                   [PTR_BITS-1:0] ftq_tail,
  input logic                   [PTR_BITS-1:0] fetch_ptr,
  input logic                                  ftq_wr_valid,
  input wh_frontend_pkg::bp_redirect_t         bp_redirect,
  input wh_frontend_pkg::fetch_redirect_t      fetch_redirect,
  input logic                                  fbq_ready,
  input logic                                  fix_now
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic [PTR_BITS-1:0] ahead;
  assign ahead = ftq_tail - fetch_ptr;

  a_fetch_behind_tail :
  assert property (@(posedge clk) disable iff (!chk_en) 32'(ahead) <= CFG.ftq_entries)
  else $error("wh_frontend_chk: fetch pointer passed the FTQ tail");

  a_no_write_in_redirect :
  assert property (@(posedge clk) disable iff (!chk_en) !(ftq_wr_valid && bp_redirect.valid))
  else $error("wh_frontend_chk: FTQ write in a redirect cycle");

  a_no_request_in_redirect :
  assert property (@(posedge clk) disable iff (!chk_en)
      fetch_redirect.valid |-> !icache_o.req_valid && !mpt_o.rd_valid)
  else $error("wh_frontend_chk: fetch request in a redirect cycle");

  a_redirects_agree :
  assert property (@(posedge clk) disable iff (!chk_en) fetch_redirect.valid == bp_redirect.valid)
  else $error("wh_frontend_chk: redirects of BPU and fetch disagree");

  a_clear_is_redirect :
  assert property (@(posedge clk) disable iff (!chk_en)
      (fetch_redirect.clear_all || fetch_redirect.fence_i) |-> fetch_redirect.valid)
  else $error("wh_frontend_chk: flush or kill without a redirect");

  a_no_align_in_redirect :
  assert property (@(posedge clk) disable iff (!chk_en)
      fetch_redirect.valid |-> !fbq_ready && !fix_now)
  else $error("wh_frontend_chk: block taken by the aligner in a redirect cycle");

  a_no_slot_in_clear :
  assert property (@(posedge clk) disable iff (!chk_en)
      fetch_redirect.valid && fetch_redirect.clear_all |-> fetch_o.valid == '0)
  else $error("wh_frontend_chk: decode slot valid in a flush or kill cycle");

endmodule

// Bound into every instance of wh_frontend (unit and top-level benches).
bind wh_frontend wh_frontend_chk #(.CFG(CFG)) u_chk (.*);
