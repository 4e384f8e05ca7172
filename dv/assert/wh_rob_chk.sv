// wh_rob_chk: bound checker of wh_rob (reorder buffer and commit).
//
// Checks the dispatch and completion rules the ROB relies on (dispatch within free_count,
// packed slots, kill and completion indices inside the ROB, execute sources reporting only
// illegal-instruction exceptions, FP sources none, FP flags only from the FP sources, an FP
// rd always with rd_valid) and the ROB's own rules: packed commit slots, each retired slot
// occupied and done without exception, a serializing instruction retired alone in slot 0,
// FP flags and the FS dirty mark only with a retirement, at most one trap-interface event
// and only in the trap stage, the flush exactly two cycles after the commit cycle that
// chose an event, the count consistent with the pointers, the fence.i clean request held
// until done, FTQ release only after a retirement. Bind (in the bench):
//   bind wh_rob wh_rob_chk #(.W(W), .N(N)) u_chk (.*, .ev_valid(ev.valid),
//       .alloc_valid(alloc.valid), .alloc_free(alloc.free_count), .slots(commit.slot), .flush_valid(flush.valid),
//       .trap_valid(trap.trap_valid), .xret_valid(trap.xret_valid),
//       .debug_entry(trap.debug_entry), .clean_done(flush.dcache_clean_done),
//       .kill_idx(branch.kill.rob_idx));
module wh_rob_chk
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
#(
  parameter int unsigned W = 4,
  parameter int unsigned N = 128
) (
  input logic                clk,
  input logic                rst_n,
  input rob_state_e          state_q,
  input rob_ptr_t            head_q,
  input rob_ptr_t            tail_q,
  input rob_count_t          count_q,
  input rob_count_t          free_q,
  input logic        [W-1:0] retire,
  input logic        [W-1:0] occupied,
  input rob_static_t [W-1:0] win_static,
  input rob_flags_t  [W-1:0] win_flags,
  input logic                ev_valid,
  input logic                kill_valid,
  input logic                clean_req_q,
  input logic                ftq_release_q,
  input complete_t           comp          [10],
  // Interface signals
  input logic        [W-1:0] alloc_valid,
  input rob_count_t          alloc_free,
  input commit_slot_t [W-1:0] slots,
  input logic                flush_valid,
  input logic                trap_valid,
  input logic                xret_valid,
  input logic                debug_entry,
  input logic                clean_done,
  input rob_idx_t            kill_idx,
  input fflags_t             fflags_accrue,
  input logic                fp_dirty
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam rob_count_t NC = rob_count_t'(N);

  logic [W-1:0] slot_valid;

  always_comb begin
    for (int unsigned j = 0; j < W; j++) begin
      slot_valid[j] = slots[j].valid;
    end
  end

  function automatic int unsigned popcount(logic [W-1:0] v);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < W; i++) begin
      n += int'(v[i]);
    end
    return n;
  endfunction

  function automatic logic packed_ok(logic [W-1:0] v);
    for (int unsigned i = 1; i < W; i++) begin
      if (v[i] && !v[i-1]) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic run;
  assign run = state_q == ROB_RUN;

  // ---------------------------------------------------------------------------
  // Dispatch and completion rules
  // ---------------------------------------------------------------------------
  a_alloc_packed :
  assert property (@(posedge clk) disable iff (!chk_en) packed_ok(alloc_valid))
  else $error("wh_rob_chk: allocation slots not packed");

  // While the ROB is not running (an event is taken, the flush follows) it publishes no
  // free entries and drops what dispatch writes; only a group that completes a pending
  // pair is written then, and the flush removes it from the other queues.
  a_alloc_within_free :
  assert property (@(posedge clk) disable iff (!chk_en) run |-> popcount(
      alloc_valid
  ) <= int'(alloc_free))
  else $error("wh_rob_chk: dispatch wrote more entries than free_count");

  a_kill_inside :
  assert property (@(posedge clk) disable iff (!chk_en) kill_valid |-> idx_dist(
      head_q[ROB_IDX_BITS-1:0], kill_idx, NC
  ) < count_q)
  else $error("wh_rob_chk: kill.rob_idx outside the ROB");

  for (genvar c = 0; c < 10; c++) begin : g_comp
    a_comp_inside :
    assert property (@(posedge clk) disable iff (!chk_en)
        (comp[c].valid && state_q != ROB_FLUSH) |->
        idx_dist(
        head_q[ROB_IDX_BITS-1:0], comp[c].rob_idx, NC
    ) < count_q)
    else $error("wh_rob_chk: completion source %0d outside the ROB", c);
  end

  for (genvar c = 0; c < 4; c++) begin : g_exe_exc
    a_exe_exc_illegal :
    assert property (@(posedge clk) disable iff (!chk_en)
        (comp[c].valid && comp[c].exc_valid) |-> comp[c].exc_code == EXC_ILLEGAL_INSN)
    else $error("wh_rob_chk: execute source %0d reported a code with a trap value", c);
  end

  // Sources 7 to 9 (fp0, fp1, fdiv): FP operations raise no exception in execution; the
  // other sources carry no FP flags (the ROB takes flags from the FP sources only)
  for (genvar c = 0; c < 10; c++) begin : g_fp_src
    if (c >= 7) begin : g_fp
      a_fp_no_exc :
      assert property (@(posedge clk) disable iff (!chk_en) comp[c].valid |-> !comp[c].exc_valid)
      else $error("wh_rob_chk: FP source %0d reported an exception", c);
    end else begin : g_int
      a_int_no_fflags :
      assert property (@(posedge clk) disable iff (!chk_en) comp[c].valid |-> comp[c].fflags == '0)
      else $error("wh_rob_chk: source %0d reported FP flags", c);
    end
  end

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  a_commit_packed :
  assert property (@(posedge clk) disable iff (!chk_en) packed_ok(slot_valid))
  else $error("wh_rob_chk: commit slots not packed");

  a_commit_eq_retire :
  assert property (@(posedge clk) disable iff (!chk_en) slot_valid == retire)
  else $error("wh_rob_chk: commit slots differ from the retire mask");

  a_retire_only_run :
  assert property (@(posedge clk) disable iff (!chk_en) !run |-> retire == '0)
  else $error("wh_rob_chk: retirement while an event is pending");

  for (genvar j = 0; j < W; j++) begin : g_slot
    a_retire_done :
    assert property (@(posedge clk) disable iff (!chk_en)
        retire[j] |-> (occupied[j] && win_flags[j].done && !win_flags[j].exc &&
        !win_static[j].exc.valid && !win_flags[j].ov))
    else $error("wh_rob_chk: slot %0d retired without being done and exception-free", j);

    // The trace and the free lists take rd_fp as the class of a written rd
    a_rd_fp_valid :
    assert property (@(posedge clk) disable iff (!chk_en)
        (slots[j].valid && slots[j].rd_fp) |-> slots[j].rd_valid)
    else $error("wh_rob_chk: slot %0d retired an FP rd without rd_valid", j);

    if (j > 0) begin : g_ser
      a_ser_alone :
      assert property (@(posedge clk) disable iff (!chk_en)
          retire[j] |-> !(win_static[j].serialize || win_static[j].fu == FU_SYS ||
          win_static[j].fu == FU_CSR || win_static[0].serialize ||
          win_static[0].fu == FU_SYS || win_static[0].fu == FU_CSR))
      else $error("wh_rob_chk: serializing instruction not retired alone in slot 0");
    end
  end

  a_fp_state_with_retire :
  assert property (@(posedge clk) disable iff (!chk_en)
      (fflags_accrue != '0 || fp_dirty) |-> retire != '0)
  else $error("wh_rob_chk: FP flags or FS dirty mark without a retirement");

  // ---------------------------------------------------------------------------
  // Events and flush
  // ---------------------------------------------------------------------------
  a_one_event :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(
      {trap_valid, xret_valid, debug_entry}
  ))
  else $error("wh_rob_chk: more than one trap-interface event in a cycle");

  a_event_in_x1 :
  assert property (@(posedge clk) disable iff (!chk_en)
      (trap_valid || xret_valid || debug_entry) |-> state_q == ROB_EVENT)
  else $error("wh_rob_chk: trap-interface event outside the trap stage");

  a_flush_after_event :
  assert property (@(posedge clk) disable iff (!chk_en) (run && ev_valid) |-> ##2 flush_valid)
  else $error("wh_rob_chk: no flush two cycles after the commit event");

  a_flush_has_event :
  assert property (@(posedge clk) disable iff (!chk_en) flush_valid |-> $past(run && ev_valid, 2))
  else $error("wh_rob_chk: flush without a commit event two cycles earlier");

  // ---------------------------------------------------------------------------
  // Pointers, handshakes
  // ---------------------------------------------------------------------------
  a_count_ptrs :
  assert property (@(posedge clk) disable iff (!chk_en)
      (count_q == NC) ? (head_q[ROB_IDX_BITS-1:0] == tail_q[ROB_IDX_BITS-1:0] &&
      head_q[ROB_IDX_BITS] != tail_q[ROB_IDX_BITS]) :
      (idx_dist(
      head_q[ROB_IDX_BITS-1:0], tail_q[ROB_IDX_BITS-1:0], NC
  ) == count_q))
  else $error("wh_rob_chk: count differs from tail - head");

  a_count_free :
  assert property (@(posedge clk) disable iff (!chk_en) count_q + free_q == NC)
  else $error("wh_rob_chk: count + free differs from the ROB size");

  a_clean_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      (clean_req_q && !clean_done) |=> clean_req_q)
  else $error("wh_rob_chk: dcache_clean_req dropped before dcache_clean_done");

  a_ftq_release :
  assert property (@(posedge clk) disable iff (!chk_en) ftq_release_q |-> $past(retire[0]))
  else $error("wh_rob_chk: FTQ release without a retirement");

endmodule

// Bound into every instance of wh_rob (unit and top-level benches).
bind wh_rob wh_rob_chk #(
    .W(W),
    .N(N)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .state_q      (state_q),
    .head_q       (head_q),
    .tail_q       (tail_q),
    .count_q      (count_q),
    .free_q       (free_q),
    .retire       (retire),
    .occupied     (occupied),
    .win_static   (win_static),
    .win_flags    (win_flags),
    .ev_valid     (ev.valid),
    .kill_valid   (kill_valid),
    .clean_req_q  (clean_req_q),
    .ftq_release_q(ftq_release_q),
    .comp         (comp),
    .alloc_valid  (alloc.valid),
    .alloc_free   (alloc.free_count),
    .slots        (commit.slot),
    .flush_valid  (flush.valid),
    .trap_valid   (trap.trap_valid),
    .xret_valid   (trap.xret_valid),
    .debug_entry  (trap.debug_entry),
    .clean_done   (flush.dcache_clean_done),
    .kill_idx     (branch.kill.rob_idx),
    .fflags_accrue(trap.fflags_accrue),
    .fp_dirty     (trap.fp_dirty)
);
