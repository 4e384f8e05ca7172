// wh_issue_chk: assertions for wh_issue (bound; ports and a few internal nets).
//
// Checks: one-hot grants per port and no entry granted on two ports; grants only to
//   valid entries; dispatch slots packed and within free_count; free_count within the
//   free entries; at
//   most one pending entry and a completion or release in the cycle after a pending write;
//   pair outputs only on valid lanes, no branch tail on lane 1 and no store tail on lane 0;
//   the port rules after a pair (its port idle, P2 idle after a branch tail, P5 idle after
//   a store tail) and after a CSR access; CSR and sfence.vma only on lane 0 and only for
//   the instruction that was the ROB head when granted; divides only with div_ready and
//   not within two cycles of the previous divide; nothing issued after a flush or with the
//   bit of the previous cycle's kill; resolved slots absent from the next cycle's sets;
//   only multiplies and divides on P3 and only loads on P4 (with the lane 0 rule after a
//   CSR access, this keeps at most one record of a port in its broadcast stage, which
//   the broadcast bus relies on when it picks the stage from registers alone); FP
//   operations only on P6 and P7 (FP loads and stores excepted) and nothing else there;
//   FP pair outputs only with an FMA head and tail; one result per FP port and cycle
//   (which keeps one record of P6 and P7 in its broadcast stage) and no FMA entering the
//   pipe with a pair's tail; FDIV only with fdiv_ready and not within two cycles of the
//   previous one; feedback only with an issue on a pair port.
// Bind: at the end of this file, into every instance of wh_issue.
module wh_issue_chk #(
  parameter int unsigned N = 8,
  parameter int unsigned W = 2,
  parameter int unsigned FMA_LATENCY = 4
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Dispatch
  input logic [W-1:0] disp_valid,
  input wh_core_pkg::iq_entry_t [W-1:0] disp_entry,
  input logic pend_tail_valid,
  input logic pend_release,
  input logic [wh_core_pkg::IQ_IDX_BITS:0] free_count,
  // Issue ports
  input logic [wh_core_pkg::NUM_PORTS-1:0] iss_valid,
  input wh_core_pkg::exe_uop_t [wh_core_pkg::NUM_PORTS-1:0] iss_uop,
  input wh_core_pkg::ld_spec_t [wh_core_pkg::NUM_PORTS-1:0] iss_ld_spec,
  input logic [1:0] iss_is_pair,
  input wh_core_pkg::exe_uop_t [1:0] iss_tail,
  input logic [1:0] iss_fp_is_pair,
  input wh_core_pkg::exe_uop_t [1:0] iss_fp_tail,
  input logic div_ready,
  input logic fdiv_ready,
  // Kill, flush, load resolution, ROB head
  input wh_core_pkg::br_kill_t kill,
  input logic flush,
  input wh_core_pkg::ld_resolve_t ld_resolve,
  input wh_core_pkg::rob_ptr_t head,
  input logic head_valid,
  // Feedback
  input logic feedback_valid,
  // Internal: grants and entry state
  input logic [N-1:0] grant_port[wh_core_pkg::NUM_PORTS],
  input logic [N-1:0] grant_entry,
  input logic [N-1:0] entry_valid,
  input logic [N-1:0] entry_pending
);

  import wh_core_pkg::*;

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  localparam int unsigned P0 = 32'(PORT_ALU0);
  localparam int unsigned P1 = 32'(PORT_ALU1);
  localparam int unsigned P2 = 32'(PORT_BRU);
  localparam int unsigned P3 = 32'(PORT_MDU);
  localparam int unsigned P4 = 32'(PORT_LOAD);
  localparam int unsigned P5 = 32'(PORT_STORE);
  localparam int unsigned P6 = 32'(PORT_FP0);
  localparam int unsigned P7 = 32'(PORT_FP1);
  // Result register of an FP port, in cycles after the issue register (RF): FMISC and FCVT,
  // FMA, a pair's tail
  localparam int unsigned RES_SHORT = 3;
  localparam int unsigned RES_FMA = 1 + FMA_LATENCY;
  localparam int unsigned RES_TAIL = 1 + 2 * FMA_LATENCY;

  function automatic logic is_fp_fu(fu_e fu);
    return fu inside {FU_FMA, FU_FDIV, FU_FMISC, FU_FCVT};
  endfunction

  // ---------------------------------------------------------------------------
  // Select
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!chk_en) $onehot0(grant_port[p]))
    else $error("wh_issue_chk: port %0d grants more than one entry", p);

    for (genvar q = p + 1; q < NUM_PORTS; q++) begin : g_other
      a_grant_one_port :
      assert property (@(posedge clk) disable iff (!chk_en) (grant_port[p] & grant_port[q]) == '0)
      else $error("wh_issue_chk: an entry is granted on ports %0d and %0d", p, q);
    end

    a_no_issue_after_flush :
    assert property (@(posedge clk) disable iff (!chk_en) flush |=> !iss_valid[p])
    else $error("wh_issue_chk: port %0d issues in the cycle after a flush", p);

    a_no_issue_of_killed :
    assert property (@(posedge clk) disable iff (!chk_en)
        kill.valid |=> !(iss_valid[p] && iss_uop[p].br_mask[$past(
        kill.br_tag
    )]))
    else $error("wh_issue_chk: port %0d issues an instruction killed in the SL cycle", p);

    a_resolved_slot_gone :
    assert property (@(posedge clk) disable iff (!chk_en)
        ld_resolve.valid |=> !(iss_valid[p] && iss_ld_spec[p][$past(
        ld_resolve.slot
    )]))
    else $error("wh_issue_chk: port %0d carries a slot resolved in the SL cycle", p);

    a_csr_lane0_head :
    assert property (@(posedge clk) disable iff (!chk_en)
        (iss_valid[p] && (iss_uop[p].fu == FU_CSR)) |->
        ((p == P0) && $past(
        head_valid, 2
    ) && ($past(
        head[ROB_IDX_BITS-1:0], 2
    ) == iss_uop[p].rob_idx)))
    else $error("wh_issue_chk: CSR issued on port %0d or not at the ROB head", p);
  end

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!chk_en) (grant_entry & ~entry_valid) == '0)
  else $error("wh_issue_chk: grant of a free entry");

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  for (genvar i = 1; i < W; i++) begin : g_slot
    a_disp_packed :
    assert property (@(posedge clk) disable iff (!chk_en) disp_valid[i] |-> disp_valid[i-1])
    else $error("wh_issue_chk: dispatch slot %0d valid without slot %0d", i, i - 1);
  end

  a_disp_within_free :
  assert property (@(posedge clk) disable iff (!chk_en) $countones(disp_valid) <= int'(free_count))
  else $error("wh_issue_chk: dispatch writes more entries than free_count");

  a_free_count_range :
  assert property (@(posedge clk) disable iff (!chk_en) int'(free_count) <= int'(N))
  else $error("wh_issue_chk: free_count above the number of entries");

  // The free count is conservative: entries freed by a kill or flush are counted a cycle
  // later, so it never exceeds the entries that are free.
  a_free_count_safe :
  assert property (@(posedge clk) disable iff (!chk_en) int'(free_count) <= $countones(
      ~entry_valid
  ))
  else $error("wh_issue_chk: free_count above the number of free entries");

  a_one_pending :
  assert property (@(posedge clk) disable iff (!chk_en) $onehot0(entry_pending))
  else $error("wh_issue_chk: more than one pending entry");

  logic pending_written;
  always_comb begin : p_pending_written
    pending_written = 1'b0;
    for (int unsigned i = 0; i < W; i++) begin
      if (disp_valid[i] && disp_entry[i].pending) begin
        pending_written = 1'b1;
      end
    end
  end

  a_pending_resolved :
  assert property (@(posedge clk) disable iff (!chk_en)
      (pending_written && !flush && !kill.valid) |=>
      (pend_tail_valid || pend_release || flush || kill.valid))
  else $error("wh_issue_chk: pending entry neither completed nor released");

  a_pend_exclusive :
  assert property (@(posedge clk) disable iff (!chk_en) !(pend_tail_valid && pend_release))
  else $error("wh_issue_chk: pend_tail_valid and pend_release together");

  // ---------------------------------------------------------------------------
  // Pair and port rules at the issue registers
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < 2; p++) begin : g_lane
    a_pair_valid :
    assert property (@(posedge clk) disable iff (!chk_en) iss_is_pair[p] |-> iss_valid[p])
    else $error("wh_issue_chk: pair flag on idle lane %0d", p);

    a_pair_port_busy :
    assert property (@(posedge clk) disable iff (!chk_en) iss_is_pair[p] |=> !iss_valid[p])
    else $error("wh_issue_chk: lane %0d issues in the cycle after a pair", p);
  end

  a_branch_tail_lane0 :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_is_pair[P1] |-> (iss_tail[P1].fu != FU_BRU))
  else $error("wh_issue_chk: branch tail on lane 1");

  a_store_tail_lane1 :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_is_pair[P0] |-> (iss_tail[P0].fu != FU_STORE))
  else $error("wh_issue_chk: store tail on lane 0");

  a_branch_tail_p2 :
  assert property (@(posedge clk) disable iff (!chk_en)
      (iss_is_pair[P0] && (iss_tail[P0].fu == FU_BRU)) |=> !iss_valid[P2])
  else $error("wh_issue_chk: P2 issues while a branch tail resolves");

  a_store_tail_p5 :
  assert property (@(posedge clk) disable iff (!chk_en)
      (iss_is_pair[P1] && (iss_tail[P1].fu == FU_STORE)) |=> !iss_valid[P5])
  else $error("wh_issue_chk: P5 issues while a store tail uses the store pipeline");

  a_mdu_port_fu :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_valid[P3] |-> (iss_uop[P3].fu inside {FU_MUL, FU_DIV}))
  else $error("wh_issue_chk: P3 issues an instruction that is not a multiply or divide");

  a_load_port_fu :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_valid[P4] |-> (iss_uop[P4].fu == FU_LOAD))
  else $error("wh_issue_chk: P4 issues an instruction that is not a load");

  a_csr_lane0_busy :
  assert property (@(posedge clk) disable iff (!chk_en)
      (iss_valid[P0] && (iss_uop[P0].fu == FU_CSR)) |=> !iss_valid[P0])
  else $error("wh_issue_chk: lane 0 issues in the cycle after a CSR access");

  logic div_issue;
  always_comb begin : p_div_issue
    div_issue = iss_valid[P3] && (iss_uop[P3].fu == FU_DIV);
  end

  a_div_ready :
  assert property (@(posedge clk) disable iff (!chk_en) div_issue |-> ($past(
      div_ready
  ) && !$past(
      div_issue
  ) && !$past(
      div_issue, 2
  )))
  else $error("wh_issue_chk: divide granted while the divider is busy");

  a_feedback_lane :
  assert property (@(posedge clk) disable iff (!chk_en)
      feedback_valid |-> (iss_valid[P0] || iss_valid[P1] || iss_valid[P6] || iss_valid[P7]))
  else $error("wh_issue_chk: feedback without an issue on a pair port");

  // ---------------------------------------------------------------------------
  // FP ports
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < P6; p++) begin : g_int_port
    a_no_fp_op :
    assert property (@(posedge clk) disable iff (!chk_en) iss_valid[p] |-> !is_fp_fu(iss_uop[p].fu))
    else $error("wh_issue_chk: FP operation issued on integer port %0d", p);
  end

  logic [1:0][RES_TAIL:0] res_busy_q;
  logic [1:0][RES_TAIL:0] res_new;
  logic [1:0] res_conflict;
  logic fdiv_issue;

  always_comb begin : p_fp_results
    fdiv_issue = 1'b0;
    for (int unsigned f = 0; f < 2; f++) begin
      res_new[f] = '0;
      if (iss_valid[P6+f]) begin
        case (iss_uop[P6+f].fu)
          FU_FMA: begin
            res_new[f][RES_FMA] = 1'b1;
            if (iss_fp_is_pair[f]) begin
              res_new[f][RES_TAIL] = 1'b1;
            end
          end
          FU_FMISC, FU_FCVT: res_new[f][RES_SHORT] = 1'b1;
          FU_FDIV: fdiv_issue = 1'b1;
          default: ;
        endcase
      end
      res_conflict[f] = (res_new[f] & res_busy_q[f]) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_busy_q <= '0;
    end else begin
      for (int unsigned f = 0; f < 2; f++) begin
        res_busy_q[f] <= (res_busy_q[f] | res_new[f]) >> 1;
      end
    end
  end

  for (genvar f = 0; f < 2; f++) begin : g_fp_port
    a_fp_port_fu :
    assert property (@(posedge clk) disable iff (!chk_en) iss_valid[P6+f] |-> is_fp_fu(
        iss_uop[P6+f].fu
    ))
    else $error("wh_issue_chk: port %0d issues an instruction that is not an FP operation", P6 + f);

    a_fp_pair_valid :
    assert property (@(posedge clk) disable iff (!chk_en)
        iss_fp_is_pair[f] |-> (iss_valid[P6+f] && (iss_uop[P6+f].fu == FU_FMA) &&
        (iss_fp_tail[f].fu == FU_FMA)))
    else $error("wh_issue_chk: FP pair flag on port %0d without an FMA head and tail", P6 + f);

    a_fp_one_result :
    assert property (@(posedge clk) disable iff (!chk_en) !res_conflict[f])
    else $error("wh_issue_chk: two results in one cycle on port %0d", P6 + f);

    a_fp_tail_pipe_free :
    assert property (@(posedge clk) disable iff (!chk_en)
        (iss_valid[P6+f] && (iss_uop[P6+f].fu == FU_FMA)) |->
        !$past(
        iss_fp_is_pair[f], FMA_LATENCY
    ))
    else $error("wh_issue_chk: FMA on port %0d enters the pipe with a pair's tail", P6 + f);
  end

  a_fdiv_ready :
  assert property (@(posedge clk) disable iff (!chk_en) fdiv_issue |-> ($past(
      fdiv_ready
  ) && !$past(
      fdiv_issue
  ) && !$past(
      fdiv_issue, 2
  )))
  else $error("wh_issue_chk: FP divide granted while the FP divider is busy");

endmodule

// Bound into every instance of wh_issue (unit and top-level benches).
bind wh_issue wh_issue_chk #(
    .N          (CFG.iq_entries),
    .W          (CFG.decode_width),
    .FMA_LATENCY(FMA_LATENCY)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .disp_valid     (alloc_i.valid),
    .disp_entry     (alloc_i.entry),
    .pend_tail_valid(alloc_i.pend_tail_valid),
    .pend_release   (alloc_i.pend_release),
    .free_count     (alloc_i.free_count),
    .iss_valid      (issue_o.valid),
    .iss_uop        (issue_o.uop),
    .iss_ld_spec    (issue_o.ld_spec),
    .iss_is_pair    (issue_o.is_pair),
    .iss_tail       (issue_o.tail),
    .iss_fp_is_pair (issue_o.fp_is_pair),
    .iss_fp_tail    (issue_o.fp_tail),
    .div_ready      (issue_o.div_ready),
    .fdiv_ready     (issue_o.fdiv_ready),
    .kill           (branch_i.kill),
    .flush          (flush_i.valid),
    .ld_resolve     (wakeup_i.ld_resolve),
    .head           (commit_i.head),
    .head_valid     (commit_i.head_valid),
    .feedback_valid (feedback_o.valid),
    .grant_port     (grant_port),
    .grant_entry    (grant_entry),
    .entry_valid    (entry_valid),
    .entry_pending  (entry_pending)
);
