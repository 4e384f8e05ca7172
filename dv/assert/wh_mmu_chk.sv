// wh_mmu_chk: assertions for wh_mmu (bound; ports, interfaces and internal state).
//
// Checks: every request is answered in the next cycle with at most one of miss and
//   fault, and nothing is answered without a request; at most one L1 entry matches a
//   lookup and at most one superpage entry matches in the L2 TLB; the PTE request holds
//   its payload until taken; each walker has at most one PTE request outstanding and
//   gets responses only for one; walker starts and fill-stage grants are one-hot, a start
//   only for an idle walker and a grant only for a finished one; no L2 TLB lookup or
//   write while it is being invalidated; no sfence.vma while busy; a miss that was not
//   killed is followed by a walk_done on its port after its response cycle (bounded).
// Bind: the bind statement at the end of this file binds the checker into every wh_mmu;
//   a bench compiles this file and adds no bind of its own.
module wh_mmu_chk #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  localparam int unsigned WALKERS = CFG.page_walkers,
  localparam int unsigned SP_ENTRIES = (CFG.l2tlb_entries >= 256) ? 16 : 4
) (
  input logic                       clk,
  input logic                       rst_n,
  // Interfaces of the MMU
  wh_tlb_if.mmu                     itlb,
  wh_tlb_if.mmu                     dtlb,
  wh_ptw_if.walker                  ptw,
  wh_sfence_if.mmu                  sfence,
  // Internal state
  input logic [CFG.itlb_entries-1:0] itlb_hit_vec,
  input logic [CFG.dtlb_entries-1:0] dtlb_hit_vec,
  input logic [SP_ENTRIES-1:0]      sp_hit_vec,
  input logic [WALKERS-1:0]         wk_busy,
  input logic [WALKERS-1:0]         wk_done,
  input logic [WALKERS-1:0]         wk_start,
  input logic [WALKERS-1:0]         wk_done_ack,
  input logic                       sfence_go,
  input logic                       m0_go,
  input logic                       l2_busy,
  input logic                       l2_wr_valid
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  // Watchdog on walk_done after a miss (cycles)
  localparam int unsigned WALK_DONE_LIMIT = 20000;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  a_itlb_answer :
  assert property (@(posedge clk) disable iff (!chk_en) itlb.req_valid |=> itlb.resp_valid)
  else $error("wh_mmu_chk: ITLB request not answered in the next cycle");

  a_dtlb_answer :
  assert property (@(posedge clk) disable iff (!chk_en) dtlb.req_valid |=> dtlb.resp_valid)
  else $error("wh_mmu_chk: DTLB request not answered in the next cycle");

  a_itlb_no_spurious :
  assert property (@(posedge clk) disable iff (!chk_en)
      !itlb.req_valid |=> !itlb.resp_valid && !itlb.resp_miss && !itlb.resp_exc_valid)
  else $error("wh_mmu_chk: ITLB response without a request");

  a_dtlb_no_spurious :
  assert property (@(posedge clk) disable iff (!chk_en)
      !dtlb.req_valid |=> !dtlb.resp_valid && !dtlb.resp_miss && !dtlb.resp_exc_valid)
  else $error("wh_mmu_chk: DTLB response without a request");

  a_itlb_one_outcome :
  assert property (@(posedge clk) disable iff (!chk_en) !(itlb.resp_miss && itlb.resp_exc_valid))
  else $error("wh_mmu_chk: ITLB miss and fault together");

  a_dtlb_one_outcome :
  assert property (@(posedge clk) disable iff (!chk_en) !(dtlb.resp_miss && dtlb.resp_exc_valid))
  else $error("wh_mmu_chk: DTLB miss and fault together");

  a_dirty_wait_alone :
  assert property (@(posedge clk) disable iff (!chk_en)
      dtlb.resp_dirty_wait |-> dtlb.resp_valid && !dtlb.resp_miss && !dtlb.resp_exc_valid)
  else $error("wh_mmu_chk: DTLB dirty wait with a miss or fault, or without a response");

  a_no_fetch_dirty_wait :
  assert property (@(posedge clk) disable iff (!chk_en) !itlb.resp_dirty_wait)
  else $error("wh_mmu_chk: ITLB dirty wait");

  // D is set only by the compare-and-set of a non-speculative store walk: the new value
  // differs from the compare value only in A and D
  a_cas_sets_only_ad :
  assert property (@(posedge clk) disable iff (!chk_en)
      ptw.req_valid && ptw.req_cas |-> ((ptw.req_new_data ^ ptw.req_cmp_data) &
                                        ~64'hC0) == '0)
  else $error("wh_mmu_chk: A/D compare-and-set changes bits other than A and D");

  // ---------------------------------------------------------------------------
  // At most one matching entry
  // ---------------------------------------------------------------------------
  a_itlb_hit_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) itlb.req_valid |-> $onehot0(itlb_hit_vec))
  else $error("wh_mmu_chk: two ITLB entries match one address");

  a_dtlb_hit_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) dtlb.req_valid |-> $onehot0(dtlb_hit_vec))
  else $error("wh_mmu_chk: two DTLB entries match one address");

  a_sp_hit_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(sp_hit_vec))
  else $error("wh_mmu_chk: two superpage entries match one address");

  // ---------------------------------------------------------------------------
  // PTE port
  // ---------------------------------------------------------------------------
  a_ptw_req_held :
  assert property (@(posedge clk) disable iff (!chk_en)
      ptw.req_valid && !ptw.req_ready |=> ptw.req_valid && $stable(
      ptw.req_paddr
  ) && $stable(
      ptw.req_cas
  ) && $stable(
      ptw.req_cmp_data
  ) && $stable(
      ptw.req_new_data
  ) && $stable(
      ptw.req_walker
  ))
  else $error("wh_mmu_chk: PTE request changed or withdrawn before it was taken");

  logic [WALKERS-1:0] outstanding_q;
  logic [WALKERS-1:0] taken_vec;
  logic [WALKERS-1:0] resp_vec;

  always_comb begin
    for (int unsigned w = 0; w < WALKERS; w++) begin
      taken_vec[w] = ptw.req_valid && ptw.req_ready && ptw.req_walker == 1'(w);
      resp_vec[w] = ptw.resp_valid && ptw.resp_walker == 1'(w);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q & ~resp_vec) | taken_vec;
    end
  end

  a_ptw_one_outstanding :
  assert property (@(posedge clk) disable iff (!chk_en) (taken_vec & outstanding_q) == '0)
  else $error("wh_mmu_chk: a walker sent a PTE request with one outstanding");

  a_ptw_resp_expected :
  assert property (@(posedge clk) disable iff (!chk_en) (resp_vec & ~outstanding_q) == '0)
  else $error("wh_mmu_chk: PTE response for a walker with no request outstanding");

  a_ptw_walker_range :
  assert property (@(posedge clk) disable iff (!chk_en)
      ptw.req_valid |-> 32'(ptw.req_walker) < WALKERS)
  else $error("wh_mmu_chk: PTE request from a walker that does not exist");

  // ---------------------------------------------------------------------------
  // Walker start and fill-stage grant
  // ---------------------------------------------------------------------------
  a_start_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(
      wk_start
  ) && (wk_start & wk_busy) == '0)
  else $error("wh_mmu_chk: walker start not one-hot or to a busy walker");

  a_done_ack_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(
      wk_done_ack
  ) && (wk_done_ack & ~wk_done) == '0)
  else $error("wh_mmu_chk: fill-stage grant not one-hot or to an unfinished walker");

  a_start_no_sfence :
  assert property (@(posedge clk) disable iff (!chk_en) sfence_go |-> wk_start == '0)
  else $error("wh_mmu_chk: walker started in an sfence.vma cycle");

  // ---------------------------------------------------------------------------
  // L2 TLB and sfence.vma
  // ---------------------------------------------------------------------------
  a_no_lookup_busy :
  assert property (@(posedge clk) disable iff (!chk_en) m0_go |-> !l2_busy && !sfence_go)
  else $error("wh_mmu_chk: L2 TLB lookup while it is invalidated");

  a_no_write_busy :
  assert property (@(posedge clk) disable iff (!chk_en) l2_wr_valid |-> !l2_busy && !m0_go)
  else $error("wh_mmu_chk: L2 TLB write while it is invalidated or read");

  a_sfence_not_busy :
  assert property (@(posedge clk) disable iff (!chk_en) sfence.valid |-> !sfence.busy)
  else $error("wh_mmu_chk: sfence.vma while busy");

  // ---------------------------------------------------------------------------
  // walk_done after every miss that was not killed (strictly after its response)
  // ---------------------------------------------------------------------------
  logic [1:0] wait_q;
  logic [1:0] miss_now;
  logic [1:0] done_now;
  int unsigned wait_cycles_q[2];

  assign miss_now[0] = itlb.resp_valid && itlb.resp_miss && !itlb.req_kill;
  assign miss_now[1] = dtlb.resp_valid && dtlb.resp_miss && !dtlb.req_kill;
  assign done_now[0] = itlb.walk_done;
  assign done_now[1] = dtlb.walk_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
      wait_cycles_q[0] <= 0;
      wait_cycles_q[1] <= 0;
    end else begin
      wait_q <= miss_now | (wait_q & ~done_now);
      for (int unsigned p = 0; p < 2; p++) begin
        if (!wait_q[p] || done_now[p]) begin
          wait_cycles_q[p] <= 0;
        end else begin
          wait_cycles_q[p] <= wait_cycles_q[p] + 1;
        end
      end
    end
  end

  a_itlb_walk_done :
  assert property (@(posedge clk) disable iff (!chk_en) wait_cycles_q[0] < WALK_DONE_LIMIT)
  else $error("wh_mmu_chk: ITLB miss without walk_done");

  a_dtlb_walk_done :
  assert property (@(posedge clk) disable iff (!chk_en) wait_cycles_q[1] < WALK_DONE_LIMIT)
  else $error("wh_mmu_chk: DTLB miss without walk_done");

endmodule

bind wh_mmu wh_mmu_chk #(
    .CFG(CFG)
) u_mmu_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .itlb        (itlb),
    .dtlb        (dtlb),
    .ptw         (ptw),
    .sfence      (sfence),
    .itlb_hit_vec(u_itlb.hit_vec),
    .dtlb_hit_vec(u_dtlb.hit_vec),
    .sp_hit_vec  (u_l2tlb.sp_hit_vec),
    .wk_busy     (wk_busy),
    .wk_done     (wk_done),
    .wk_start    (wk_start),
    .wk_done_ack (wk_done_ack),
    .sfence_go   (sfence_go),
    .m0_go       (m0_go),
    .l2_busy     (l2_busy),
    .l2_wr_valid (u_l2tlb.wr_valid)
);
