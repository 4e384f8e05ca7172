// wh_icache_chk: assertions for wh_icache (bound; ports and internal state of the cache).
//
// Checks: the IF1 outcome is exactly one of hit, miss and fault when a request is in IF1
//   and none otherwise; a bus read request holds its payload until taken; line reads
//   (refill, prefetch) are for cacheable addresses and single-beat reads (id 0, 16 bytes)
//   for the I/O region; the write channel stays idle; read beats arrive only for a buffer
//   that waits for them and the last beat is the fourth of a line or the only one of a
//   single read; a line write never shares a cycle with a fetch read or a probe; at most
//   one way hits, and none for an I/O fetch; req_ready is low in a line write or
//   invalidation cycle; icache_inval_done pulses exactly in the cycle after a fence.i.
// Bind:
//   bind wh_icache wh_icache_chk #(.CFG(CFG)) u_chk (.*);
//   (every port below has the name of a wh_icache signal or port)
module wh_icache_chk #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned WAYS = CFG.icache_ways
) (
  input logic            clk,
  input logic            rst_n,
  // Fetch side
  wh_icache_if.icache    fetch_i,
  wh_mem_if.requester    mem_o,
  wh_flush_if.icache     flush_i,
  // Internal state
  input logic            if1_valid_q,
  input logic            fetch_go,
  input logic            probe_issue,
  input logic            install_req,
  input logic            inval_now,
  input logic [WAYS-1:0] hit_onehot,
  input logic            if1_probe_q,
  input logic            io_fetch
);

  import wh_core_pkg::*;
  import wh_icache_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam int unsigned ID_BITS = $bits(mem_o.rd_req_id);
  localparam logic [2:0] FETCH_SIZE = 3'($clog2(FETCH_BYTES));  // AXI size of 16 bytes

  logic [1:0] beats_q[2];
  logic rf_wait_q;
  logic pf_wait_q;
  logic rf_single_q;
  logic resp_id;
  logic rd_req_cacheable;

  assign resp_id = mem_o.rd_resp_id[0];
  assign rd_req_cacheable = mem_o.rd_req_addr >= MEM_REGION_BASE;

  // Beats expected per buffer: a line read returns four beats in address order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rf_wait_q <= 1'b0;
      pf_wait_q <= 1'b0;
      rf_single_q <= 1'b0;
      beats_q[0] <= '0;
      beats_q[1] <= '0;
    end else begin
      if (mem_o.rd_req_valid && mem_o.rd_req_ready) begin
        if (mem_o.rd_req_id == ID_BITS'(REFILL_ID)) begin
          rf_wait_q <= 1'b1;
          rf_single_q <= !mem_o.rd_req_line;
        end else begin
          pf_wait_q <= 1'b1;
        end
      end
      if (mem_o.rd_resp_valid) begin
        beats_q[resp_id] <= mem_o.rd_resp_last ? 2'd0 : beats_q[resp_id] + 1'b1;
        if (mem_o.rd_resp_last) begin
          if (resp_id == 1'b0) rf_wait_q <= 1'b0;
          else pf_wait_q <= 1'b0;
        end
      end
    end
  end

  a_if1_one_outcome :
  assert property (@(posedge clk) disable iff (!chk_en) if1_valid_q |-> $onehot(
      {fetch_i.resp_valid, fetch_i.resp_miss, fetch_i.resp_exc_valid}
  ))
  else $error("wh_icache_chk: IF1 request without exactly one outcome");

  a_no_outcome_idle :
  assert property (@(posedge clk) disable iff (!chk_en)
      !if1_valid_q |-> !(fetch_i.resp_valid || fetch_i.resp_miss || fetch_i.resp_exc_valid))
  else $error("wh_icache_chk: response without a request in IF1");

  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_req_valid && !mem_o.rd_req_ready |=> mem_o.rd_req_valid &&
      $stable(
      mem_o.rd_req_addr
  ) && $stable(
      mem_o.rd_req_id
  ) && $stable(
      mem_o.rd_req_line
  ))
  else $error("wh_icache_chk: read request changed before it was taken");

  a_rd_req_line :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_req_valid && mem_o.rd_req_line |-> rd_req_cacheable &&
      mem_o.rd_req_addr[3:0] == '0 && 32'(mem_o.rd_req_id) < 2 &&
      (mem_o.rd_req_id[0] == 1'(REFILL_ID) || mem_o.rd_req_addr[5:4] == '0))
  else
    $error(
        "wh_icache_chk: line read not cacheable, at a block, id 0 or 1 (%h %h)",
        mem_o.rd_req_addr,
        mem_o.rd_req_id
    );

  a_rd_req_single :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_req_valid && !mem_o.rd_req_line |-> !rd_req_cacheable &&
      mem_o.rd_req_addr[3:0] == '0 && mem_o.rd_req_id == ID_BITS'(REFILL_ID) &&
      mem_o.rd_req_size == FETCH_SIZE)
  else
    $error(
        "wh_icache_chk: single read not in the I/O region, aligned, 16 bytes, id 0 (%h %h)",
        mem_o.rd_req_addr,
        mem_o.rd_req_id
    );

  a_wr_idle :
  assert property (@(posedge clk) disable iff (!chk_en) !mem_o.wr_req_valid && !mem_o.wr_data_valid)
  else $error("wh_icache_chk: the I-cache used the write channel");

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_resp_valid |-> (resp_id == 1'b0 ? rf_wait_q : pf_wait_q))
  else $error("wh_icache_chk: read beat for a buffer that does not wait for one");

  a_last_beat :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_resp_valid |-> (mem_o.rd_resp_last == ((resp_id == 1'b0 && rf_single_q) ||
                                                      beats_q[resp_id] == 2'd3)))
  else $error("wh_icache_chk: rd_resp_last not on the fourth beat or the single beat");

  a_single_one_beat :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_resp_valid && resp_id == 1'b0 && rf_single_q |-> beats_q[0] == 2'd0)
  else $error("wh_icache_chk: a single read returned more than one beat");

  a_install_alone :
  assert property (@(posedge clk) disable iff (!chk_en) install_req |-> !fetch_go && !probe_issue)
  else $error("wh_icache_chk: line write in the cycle of an array read");

  a_probe_alone :
  assert property (@(posedge clk) disable iff (!chk_en) !(probe_issue && fetch_go))
  else $error("wh_icache_chk: probe and fetch read in one cycle");

  a_hit_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) (if1_valid_q || if1_probe_q) |-> $onehot0(
      hit_onehot
  ))
  else $error("wh_icache_chk: a line is present in two ways");

  a_io_no_hit :
  assert property (@(posedge clk) disable iff (!chk_en)
      if1_valid_q && io_fetch |-> hit_onehot == '0)
  else $error("wh_icache_chk: a way hits for an I/O fetch (an I/O line was installed)");

  a_ready_low :
  assert property (@(posedge clk) disable iff (!chk_en)
      (install_req || inval_now) |-> !fetch_i.req_ready)
  else $error("wh_icache_chk: req_ready high in a write or invalidation cycle");

  a_inval_done :
  assert property (@(posedge clk) disable iff (!chk_en) flush_i.icache_inval_done == $past(
      flush_i.valid && flush_i.fence_i
  ))
  else $error("wh_icache_chk: icache_inval_done not in the cycle after fence.i");

endmodule

// Bound into every instance of wh_icache (unit and top-level benches).
bind wh_icache wh_icache_chk #(.CFG(CFG)) u_chk (.*);
