// wh_dcache_chk: assertions for wh_dcache (bound; ports, bus port and internal state).
//
// Checks: one P4 outcome per LSU load and none without one, a replay carries a cause; bus
//   read requests, write requests and write data held with their payload until taken;
//   read beats only for an outstanding read id, write responses only for an outstanding
//   write id, write data never ahead of its request; refill_valid never names the MSHR of
//   a miss answer of the same cycle; done only for an accepted store; at most one head and
//   one walker operation outstanding; no two busy MSHRs with one line; every data bank has
//   at most one user a cycle; dcache_clean_done only in or just after a clean request;
//   exclusive bus accesses are single aligned 8-byte beats; no MSHR is allocated for the
//   line of a compare-and-set under way.
// Bound into every instance of wh_dcache at the end of this file.
module wh_dcache_chk #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned NM = CFG.dcache_mshrs,
  localparam int unsigned BANKS = wh_dcache_pkg::BANKS
) (
  input logic                    clk,
  input logic                    rst_n,
  // Ports of the cache
  wh_dcache_ld_if.dcache         ld_i,
  wh_dcache_st_if.dcache         st_i,
  wh_dcache_head_if.dcache       head_i,
  wh_ptw_if.dcache               ptw_i,
  wh_flush_if.dcache             flush_i,
  wh_mem_if.requester            mem_o,
  // Internal state
  input logic [NM-1:0]           mshr_busy,
  input wh_core_pkg::line_addr_t mshr_line[NM],
  input logic [BANKS-1:0]        bank_use_ln,
  input logic [BANKS-1:0]        bank_use_dww,
  input logic [BANKS-1:0]        bank_use_ld,
  input logic [BANKS-1:0]        bank_use_dwr,
  input logic                    cas_block,
  input wh_core_pkg::line_addr_t cas_line,
  input wh_dcache_pkg::aux_state_e aux_state
);

  import wh_core_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam int unsigned IDS = 1 << mem_o.ID_BITS;

  logic [IDS-1:0] rd_out_q;
  logic [IDS-1:0] wr_out_q;
  int unsigned wr_data_due_q;   // accepted write requests whose data is not complete
  int unsigned st_out_q;        // accepted stores without done
  logic head_out_q;
  logic ptw_out_q;
  logic mshr_dup;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
      wr_data_due_q <= 0;
      st_out_q <= 0;
      head_out_q <= 1'b0;
      ptw_out_q <= 1'b0;
    end else begin
      if (mem_o.rd_req_valid && mem_o.rd_req_ready) rd_out_q[mem_o.rd_req_id] <= 1'b1;
      if (mem_o.rd_resp_valid && mem_o.rd_resp_last) rd_out_q[mem_o.rd_resp_id] <= 1'b0;
      if (mem_o.wr_req_valid && mem_o.wr_req_ready) wr_out_q[mem_o.wr_req_id] <= 1'b1;
      if (mem_o.wr_resp_valid) wr_out_q[mem_o.wr_resp_id] <= 1'b0;
      wr_data_due_q <= wr_data_due_q + ((mem_o.wr_req_valid && mem_o.wr_req_ready) ? 1 : 0) -
          ((mem_o.wr_data_valid && mem_o.wr_data_ready && mem_o.wr_data_last) ? 1 : 0);
      st_out_q <= st_out_q + ((st_i.req_valid && st_i.req_ready) ? 1 : 0) - (st_i.done ? 1 : 0);
      if (head_i.req_valid && head_i.req_ready) head_out_q <= 1'b1;
      else if (head_i.resp_valid) head_out_q <= 1'b0;
      if (ptw_i.req_valid && ptw_i.req_ready) ptw_out_q <= 1'b1;
      else if (ptw_i.resp_valid) ptw_out_q <= 1'b0;
    end
  end

  always_comb begin : p_mshr_dup
    mshr_dup = 1'b0;
    for (int unsigned i = 0; i < NM; i++) begin
      for (int unsigned j = i + 1; j < NM; j++) begin
        if (mshr_busy[i] && mshr_busy[j] && mshr_line[i] == mshr_line[j]) mshr_dup = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load port
  // ---------------------------------------------------------------------------
  a_p4_one_outcome :
  assert property (@(posedge clk) disable iff (!chk_en) ld_i.resp_valid |-> $onehot(
      {ld_i.resp_hit, ld_i.resp_miss, ld_i.resp_replay, ld_i.resp_err}
  ))
  else $error("wh_dcache_chk: P4 answer without exactly one outcome");

  a_p4_no_outcome_idle :
  assert property (@(posedge clk) disable iff (!chk_en)
      !ld_i.resp_valid |-> !(ld_i.resp_hit || ld_i.resp_miss || ld_i.resp_replay ||
                             ld_i.resp_err))
  else $error("wh_dcache_chk: P4 outcome without a load");

  a_p4_answer_follows_request :
  assert property (@(posedge clk) disable iff (!chk_en) ld_i.resp_valid == $past(ld_i.req_valid))
  else $error("wh_dcache_chk: P4 answer not in the cycle after the request");

  a_replay_cause :
  assert property (@(posedge clk) disable iff (!chk_en)
      ld_i.resp_replay |-> (ld_i.resp_cause == REPLAY_BANK_CONFLICT ||
                            ld_i.resp_cause == REPLAY_DCACHE_MISS))
  else $error("wh_dcache_chk: replay without a D-cache cause");

  a_refill_not_with_own_miss :
  assert property (@(posedge clk) disable iff (!chk_en)
      ld_i.refill_valid && ld_i.resp_miss |-> ld_i.resp_mshr != ld_i.refill_mshr)
  else $error("wh_dcache_chk: refill_valid and a miss answer name the same MSHR");

  a_refill_busy_mshr :
  assert property (@(posedge clk) disable iff (!chk_en)
      ld_i.refill_valid |-> mshr_busy[ld_i.refill_mshr])
  else $error("wh_dcache_chk: refill_valid for an idle MSHR");

  a_mshr_unique_line :
  assert property (@(posedge clk) disable iff (!chk_en) !mshr_dup)
  else $error("wh_dcache_chk: two busy MSHRs hold one line");

  // ---------------------------------------------------------------------------
  // Store, head and walker ports
  // ---------------------------------------------------------------------------
  a_done_with_store :
  assert property (@(posedge clk) disable iff (!chk_en) st_i.done |-> st_out_q != 0)
  else $error("wh_dcache_chk: done without an accepted store");

  a_head_one :
  assert property (@(posedge clk) disable iff (!chk_en) head_i.resp_valid |-> head_out_q)
  else $error("wh_dcache_chk: head response without a request");

  a_ptw_one :
  assert property (@(posedge clk) disable iff (!chk_en) ptw_i.resp_valid |-> ptw_out_q)
  else $error("wh_dcache_chk: walker response without a request");

  a_ptw_ready_idle :
  assert property (@(posedge clk) disable iff (!chk_en) ptw_i.req_ready |-> !ptw_out_q)
  else $error("wh_dcache_chk: a second walker request taken");

  a_clean_done :
  assert property (@(posedge clk) disable iff (!chk_en) flush_i.dcache_clean_done |-> $past(
      flush_i.dcache_clean_req
  ))
  else $error("wh_dcache_chk: dcache_clean_done without a clean request");

  // ---------------------------------------------------------------------------
  // Bus port
  // ---------------------------------------------------------------------------
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_req_valid && !mem_o.rd_req_ready |=> mem_o.rd_req_valid &&
      $stable(
      mem_o.rd_req_addr
  ) && $stable(
      mem_o.rd_req_id
  ) && $stable(
      mem_o.rd_req_line
  ) && $stable(
      mem_o.rd_req_size
  ))
  else $error("wh_dcache_chk: read request changed before it was taken");

  a_wr_req_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.wr_req_valid && !mem_o.wr_req_ready |=> mem_o.wr_req_valid &&
      $stable(
      mem_o.wr_req_addr
  ) && $stable(
      mem_o.wr_req_id
  ) && $stable(
      mem_o.wr_req_line
  ) && $stable(
      mem_o.wr_req_size
  ))
  else $error("wh_dcache_chk: write request changed before it was taken");

  a_wr_data_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.wr_data_valid && !mem_o.wr_data_ready |=> mem_o.wr_data_valid &&
      $stable(
      mem_o.wr_data
  ) && $stable(
      mem_o.wr_strb
  ) && $stable(
      mem_o.wr_data_last
  ))
  else $error("wh_dcache_chk: write data changed before it was taken");

  a_wr_data_after_req :
  assert property (@(posedge clk) disable iff (!chk_en) mem_o.wr_data_valid |-> wr_data_due_q != 0)
  else $error("wh_dcache_chk: write data ahead of its request");

  a_rd_id_free :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_req_valid |-> !rd_out_q[mem_o.rd_req_id])
  else $error("wh_dcache_chk: read request on an id still outstanding");

  a_wr_id_free :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.wr_req_valid |-> !wr_out_q[mem_o.wr_req_id])
  else $error("wh_dcache_chk: write request on an id still outstanding");

  a_rd_beat_expected :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_resp_valid |-> rd_out_q[mem_o.rd_resp_id])
  else $error("wh_dcache_chk: read beat for an id without a request");

  a_wr_resp_expected :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.wr_resp_valid |-> wr_out_q[mem_o.wr_resp_id])
  else $error("wh_dcache_chk: write response for an id without a request");

  // ---------------------------------------------------------------------------
  // Compare-and-set at memory
  // ---------------------------------------------------------------------------
  a_excl_read_single :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.rd_req_valid && mem_o.rd_req_excl |->
      !mem_o.rd_req_line && mem_o.rd_req_size == 3'd3 && mem_o.rd_req_addr[2:0] == 3'd0)
  else $error("wh_dcache_chk: exclusive read that is not one aligned 8-byte beat");

  a_excl_write_single :
  assert property (@(posedge clk) disable iff (!chk_en)
      mem_o.wr_req_valid && mem_o.wr_req_excl |->
      !mem_o.wr_req_line && mem_o.wr_req_size == 3'd3 && mem_o.wr_req_addr[2:0] == 3'd0)
  else $error("wh_dcache_chk: exclusive write that is not one aligned 8-byte beat");

  // From the lookup that sent the compare-and-set to memory (its line in no MSHR) to its
  // answer, no MSHR takes the line (an allocation before the lookup is waited for there)
  logic cas_mem_phase;

  assign cas_mem_phase = cas_block && (aux_state >= wh_dcache_pkg::A_FLUSH);

  for (genvar m = 0; m < NM; m++) begin : g_cas_alloc
    a_cas_line_not_allocated :
    assert property (@(posedge clk) disable iff (!chk_en) $past(
        cas_mem_phase
    ) && mshr_busy[m] && !$past(
        mshr_busy[m]
    ) |-> mshr_line[m] != $past(
        cas_line
    ))
    else $error("wh_dcache_chk: MSHR %0d allocated for the line of a compare-and-set", m);
  end

  // ---------------------------------------------------------------------------
  // Data banks: one user a cycle
  // ---------------------------------------------------------------------------
  a_bank_one_user :
  assert property (@(posedge clk) disable iff (!chk_en)
      ((bank_use_ln & bank_use_dww) | (bank_use_ln & bank_use_ld) |
       (bank_use_ln & bank_use_dwr) | (bank_use_dww & bank_use_ld) |
       (bank_use_dww & bank_use_dwr) | (bank_use_ld & bank_use_dwr)) == '0)
  else $error("wh_dcache_chk: two users of one data bank in a cycle");

endmodule

// Bound into every instance of wh_dcache (unit and top-level benches).
bind wh_dcache wh_dcache_chk #(
    .CFG(CFG)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ld_i        (ld_i),
    .st_i        (st_i),
    .head_i      (head_i),
    .ptw_i       (ptw_i),
    .flush_i     (flush_i),
    .mem_o       (mem_o),
    .mshr_busy   (u_mshr.busy_mask),
    .mshr_line   (u_mshr.line_of),
    .bank_use_ln (u_arrays.bank_use_ln),
    .bank_use_dww(u_arrays.bank_use_dww),
    .bank_use_ld (u_arrays.bank_use_ld),
    .cas_block   (u_aux.cas_block),
    .cas_line    (u_aux.cas_line),
    .aux_state   (u_aux.state_q),
    .bank_use_dwr(u_arrays.bank_use_dwr)
);
