// wh_biu_chk: assertions for wh_biu (bound; AXI port signals and internal state).
//
// Checks: the per-cycle violation report follows each violating beat or response in the
//   next cycle, and only then; a beat with a missing RLAST reaches its requester in the next
//   cycle as a last beat with the error flag, and no beat of a draining read ID reaches a
//   requester; a read ID is returned only after its AR was transferred at the port, and a
//   drain lasts at most two violation-timeout periods; a write ID is returned only after the
//   write's last W beat was transferred at the port (the W burst is never cut short) and only
//   for an outstanding write; a write answered early is marked expired within two timeout
//   periods and then completes within 8 cycles without a B on the channel once its data has
//   been sent; a completion by timeout reaches its requester in the next cycle with the
//   error flag and without EXOKAY.
// Bind: the bind statement at the end of this file binds the checker into every wh_biu;
//   a bench compiles this file and adds no bind of its own.
module wh_biu_chk #(
  parameter int unsigned NUM_IDS = 8,
  parameter int unsigned TRK_IDS = 16,
  parameter int unsigned TIMEOUT_PERIOD = 1024,
  localparam int unsigned IDX_BITS = $clog2(NUM_IDS)
) (
  input logic                clk,
  input logic                rst_n,
  // AXI port
  input logic                b_valid,
  input logic                r_valid,
  input logic [IDX_BITS-1:0] r_idx,
  // Requester ports (both requesters)
  input logic [1:0]          rd_resp_valid,
  input logic                rd_resp_last,
  input logic                rd_resp_err,
  input logic [1:0]          wr_resp_valid,
  input logic                wr_resp_err,
  input logic                wr_resp_exokay,
  // Violation report
  input logic                r_violation,
  input logic                b_violation,
  input logic                r_missing,
  input logic                proto_err_valid,
  // Read pool
  input logic [NUM_IDS-1:0]  rd_id_busy,
  input logic [NUM_IDS-1:0]  rd_sent,
  input logic [NUM_IDS-1:0]  rd_drain,
  // Write pool and the port's write tracker
  input logic [NUM_IDS-1:0]  wr_id_busy,
  input logic [NUM_IDS-1:0]  wr_early,
  input logic [NUM_IDS-1:0]  wr_expired,
  input logic                wr_done,
  input logic [IDX_BITS-1:0] wr_done_idx,
  input logic                wr_timeout_done,
  input logic [TRK_IDS-1:0]  trk_out,
  input logic [TRK_IDS-1:0]  trk_sent
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  if (TRK_IDS < NUM_IDS) begin : g_check_trk
    $fatal(1, "wh_biu_chk: tracker narrower than the ID pool");
  end

  // A drain or the wait of an early-answered write for its timeout: at most two periods
  localparam int unsigned HOLD_MAX = 2 * TIMEOUT_PERIOD;
  // Cycles without a B on the channel before an expired write whose data was sent completes
  localparam int unsigned SCAN_MAX = NUM_IDS;
  localparam int unsigned CNT_BITS = $clog2(HOLD_MAX + 2);

  // ---------------------------------------------------------------------------
  // Violation report and read completions
  // ---------------------------------------------------------------------------
  a_report_next_cycle :
  assert property (@(posedge clk) disable iff (!chk_en)
      (r_violation || b_violation) |=> proto_err_valid)
  else $error("wh_biu_chk: protocol violation not reported in the next cycle");

  a_report_only_violation :
  assert property (@(posedge clk) disable iff (!chk_en)
      !(r_violation || b_violation) |=> !proto_err_valid)
  else $error("wh_biu_chk: protocol violation reported without one");

  a_missing_rlast_ends :
  assert property (@(posedge clk) disable iff (!chk_en)
      r_missing |=> (rd_resp_valid != '0) && rd_resp_last && rd_resp_err)
  else $error("wh_biu_chk: a beat without RLAST did not end its transaction with an error");

  a_drain_not_delivered :
  assert property (@(posedge clk) disable iff (!chk_en)
      r_valid && rd_drain[r_idx] |=> rd_resp_valid == '0)
  else $error("wh_biu_chk: a beat of a draining read ID reached a requester");

  // ---------------------------------------------------------------------------
  // Per ID: returns to the pools and bounded holds
  // ---------------------------------------------------------------------------
  logic [CNT_BITS-1:0] drain_cycles_q[NUM_IDS];
  logic [CNT_BITS-1:0] early_cycles_q[NUM_IDS];
  logic [CNT_BITS-1:0] scan_cycles_q[NUM_IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        drain_cycles_q[i] <= '0;
        early_cycles_q[i] <= '0;
        scan_cycles_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        drain_cycles_q[i] <= rd_drain[i] ? drain_cycles_q[i] + 1'b1 : '0;
        early_cycles_q[i] <= (wr_early[i] && !wr_expired[i]) ? early_cycles_q[i] + 1'b1 : '0;
        if (!wr_expired[i] || !trk_sent[i]) begin
          scan_cycles_q[i] <= '0;
        end else if (!b_valid) begin
          scan_cycles_q[i] <= scan_cycles_q[i] + 1'b1;
        end
      end
    end
  end

  for (genvar g = 0; g < NUM_IDS; g++) begin : g_id
    a_rd_return_after_ar :
    assert property (@(posedge clk) disable iff (!chk_en) $fell(
        rd_id_busy[g]
    ) |-> $past(
        rd_sent[g]
    ))
    else $error("wh_biu_chk: read ID %0d returned before its AR was transferred", g);

    a_rd_ar_for_busy :
    assert property (@(posedge clk) disable iff (!chk_en) rd_sent[g] |-> rd_id_busy[g])
    else $error("wh_biu_chk: read ID %0d has an AR transferred but is free", g);

    a_drain_bounded :
    assert property (@(posedge clk) disable iff (!chk_en) drain_cycles_q[g] <= CNT_BITS'(HOLD_MAX))
    else $error("wh_biu_chk: read ID %0d drained past the violation timeout", g);

    a_wr_return_after_data :
    assert property (@(posedge clk) disable iff (!chk_en) $fell(
        wr_id_busy[g]
    ) |-> $past(
        trk_out[g] && trk_sent[g]
    ))
    else $error("wh_biu_chk: write ID %0d returned before its data was transferred", g);

    a_wr_early_only_busy :
    assert property (@(posedge clk) disable iff (!chk_en)
        wr_early[g] |-> wr_id_busy[g] && trk_out[g])
    else $error("wh_biu_chk: write ID %0d marked answered early but not outstanding", g);

    a_wr_expire_bounded :
    assert property (@(posedge clk) disable iff (!chk_en) early_cycles_q[g] <= CNT_BITS'(HOLD_MAX))
    else $error("wh_biu_chk: write ID %0d answered early not expired by the timeout", g);

    a_wr_timeout_completes :
    assert property (@(posedge clk) disable iff (!chk_en) scan_cycles_q[g] <= CNT_BITS'(SCAN_MAX))
    else $error("wh_biu_chk: expired write ID %0d with its data sent did not complete", g);
  end

  // ---------------------------------------------------------------------------
  // Write completions
  // ---------------------------------------------------------------------------
  a_wr_done_busy :
  assert property (@(posedge clk) disable iff (!chk_en) wr_done |-> wr_id_busy[wr_done_idx])
  else $error("wh_biu_chk: write completion for a free write ID");

  a_wr_timeout_no_b :
  assert property (@(posedge clk) disable iff (!chk_en)
      wr_timeout_done |-> !b_valid && wr_expired[wr_done_idx] && trk_sent[wr_done_idx])
  else $error("wh_biu_chk: completion by timeout of a write that is not expired or not sent");

  a_wr_timeout_error :
  assert property (@(posedge clk) disable iff (!chk_en)
      wr_timeout_done |=> (wr_resp_valid != '0) && wr_resp_err && !wr_resp_exokay)
  else $error("wh_biu_chk: completion by timeout without the error flag");

endmodule

bind wh_biu wh_biu_chk #(
    .NUM_IDS       (NUM_IDS),
    .TRK_IDS       (1 << wh_core_pkg::AXI_ID_BITS),
    .TIMEOUT_PERIOD(1 << VIOL_TICK_BITS)
) u_biu_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .b_valid        (axi.b_valid),
    .r_valid        (axi.r_valid),
    .r_idx          (r_idx),
    .rd_resp_valid  (rd_resp_valid_q),
    .rd_resp_last   (rd_resp_last_q),
    .rd_resp_err    (rd_resp_err_q),
    .wr_resp_valid  (wr_resp_valid_q),
    .wr_resp_err    (wr_resp_err_q),
    .wr_resp_exokay (wr_resp_exokay_q),
    .r_violation    (r_violation),
    .b_violation    (b_violation),
    .r_missing      (r_missing),
    .proto_err_valid(proto_err_valid),
    .rd_id_busy     (rd_id_busy_q),
    .rd_sent        (rd_sent_q),
    .rd_drain       (rd_drain_q),
    .wr_id_busy     (wr_id_busy_q),
    .wr_early       (wr_early_q),
    .wr_expired     (wr_expired_q),
    .wr_done        (wr_done),
    .wr_done_idx    (wr_done_idx),
    .wr_timeout_done(wr_timeout_done),
    .trk_out        (u_wr_track.out_q),
    .trk_sent       (u_wr_track.sent_q)
);
