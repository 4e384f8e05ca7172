// wh_csr_chk: bound checker of wh_csr (trap and CSR unit).
//
// Checks: one CSR request at a time and one response per request (SFENCE.VMA may answer
// later); sfence.valid a one-cycle pulse; trap, xRET and debug entry mutually exclusive
// and never with a CSR response; no interrupt offered in debug mode (after the cycle of
// the entry, since irq_pending is registered); the unit's counter-address decode agrees
// with the monitor's rd_hit; a counter write only with a response; priv never 2; FP flags
// and the FS dirty mark from commit never in the cycle of a CSR response and never while FS
// is Off (decode makes every F and D instruction illegal then). Bind:
//   bind wh_csr wh_csr_chk u_chk (.clk(clk), .rst_n(rst_n), .req_valid(access.req_valid),
//       .resp_valid(access.resp_valid), .sfence_valid(sfence.valid),
//       .trap_valid(trap.trap_valid), .xret_valid(trap.xret_valid),
//       .debug_entry(trap.debug_entry), .irq_pending(trap.irq_pending),
//       .debug_mode(debug_mode), .priv(trap.priv), .pmu_addr(unused_pmu_addr),
//       .pmu_rd_hit(pmu.rd_hit), .pmu_wr_valid(pmu.wr_valid),
//       .fflags_accrue(trap.fflags_accrue), .fp_dirty(trap.fp_dirty), .fs(status.fs));
module wh_csr_chk
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
(
  input logic  clk,
  input logic  rst_n,
  input logic  req_valid,
  input logic  resp_valid,
  input logic  sfence_valid,
  input logic  trap_valid,
  input logic  xret_valid,
  input logic  debug_entry,
  input logic  irq_pending,
  input logic  debug_mode,
  input priv_e priv,
  input logic  pmu_addr,
  input logic  pmu_rd_hit,
  input logic  pmu_wr_valid,
  input fflags_t fflags_accrue,
  input logic  fp_dirty,
  input fs_e   fs
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  // Requests waiting for their response
  logic outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (req_valid) begin
      outstanding_q <= 1'b1;
    end else if (resp_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!chk_en)
      req_valid |-> !(outstanding_q && !resp_valid))
  else $error("wh_csr_chk: CSR request while another waits for its response");

  a_resp_has_req :
  assert property (@(posedge clk) disable iff (!chk_en) resp_valid |-> outstanding_q)
  else $error("wh_csr_chk: CSR response without a request");

  a_resp_next_cycle :
  assert property (@(posedge clk) disable iff (!chk_en)
      (req_valid && !sfence_valid) |=> (resp_valid || sfence_valid))
  else $error("wh_csr_chk: no response (or SFENCE.VMA start) in the cycle after a request");

  a_sfence_pulse :
  assert property (@(posedge clk) disable iff (!chk_en) sfence_valid |=> !sfence_valid)
  else $error("wh_csr_chk: sfence.valid longer than one cycle");

  a_events_exclusive :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(
      {trap_valid, xret_valid, debug_entry}
  ))
  else $error("wh_csr_chk: trap, xRET and debug entry in one cycle");

  a_no_event_with_resp :
  assert property (@(posedge clk) disable iff (!chk_en)
      resp_valid |-> !(trap_valid || xret_valid || debug_entry))
  else $error("wh_csr_chk: trap event in the cycle of a CSR response");

  a_no_irq_in_debug :
  assert property (@(posedge clk) disable iff (!chk_en) (debug_mode && $past(
      debug_mode
  )) |-> !irq_pending)
  else $error("wh_csr_chk: interrupt offered in debug mode");

  a_counter_decode :
  assert property (@(posedge clk) disable iff (!chk_en) pmu_addr == pmu_rd_hit)
  else $error("wh_csr_chk: counter-address decode differs from the monitor's rd_hit");

  a_counter_write_with_resp :
  assert property (@(posedge clk) disable iff (!chk_en) pmu_wr_valid |-> resp_valid)
  else $error("wh_csr_chk: counter write without a CSR response");

  // A CSR instruction is at the ROB head while it is answered: nothing retires then
  a_fp_accrue_no_resp :
  assert property (@(posedge clk) disable iff (!chk_en)
      (fflags_accrue != '0 || fp_dirty) |-> !resp_valid)
  else $error("wh_csr_chk: FP flags accrued in the cycle of a CSR response");

  a_fp_accrue_fs_on :
  assert property (@(posedge clk) disable iff (!chk_en)
      (fflags_accrue != '0 || fp_dirty) |-> fs != FS_OFF)
  else $error("wh_csr_chk: an F or D instruction retired while mstatus.FS is Off");

  a_priv_legal :
  assert property (@(posedge clk) disable iff (!chk_en) priv != priv_e'(2'd2))
  else $error("wh_csr_chk: privilege 2");

endmodule

// Bound into every instance of wh_csr (unit and top-level benches).
bind wh_csr wh_csr_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (access.req_valid),
    .resp_valid   (access.resp_valid),
    .sfence_valid (sfence.valid),
    .trap_valid   (trap.trap_valid),
    .xret_valid   (trap.xret_valid),
    .debug_entry  (trap.debug_entry),
    .irq_pending  (trap.irq_pending),
    .debug_mode   (debug_mode),
    .priv         (trap.priv),
    .pmu_addr     (unused_pmu_addr),
    .pmu_rd_hit   (pmu.rd_hit),
    .pmu_wr_valid (pmu.wr_valid),
    .fflags_accrue(trap.fflags_accrue),
    .fp_dirty     (trap.fp_dirty),
    .fs           (status.fs)
);
