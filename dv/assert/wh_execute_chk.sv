// wh_execute_chk: assertions for wh_execute (bound; interface signals and internal nets).
//
// Checks: the scheduler gives a lane no instruction while its waiting station holds a tail;
//   lane 0's EX stage is empty in the cycle of a CSR response; lane 1's store tail and P5
//   never send a store in one cycle; a divide reaches the divider only when it is idle; a
//   CSR response comes exactly one cycle after each request; at most one resolution a cycle;
//   a kill only after a mispredicting resolution, with its record; no two register-file
//   write ports write one register in a cycle; every EX-stage bypass select is one-hot or
//   empty; a divider result never meets a multiply in M3, and its completion follows one
//   cycle after div_wakeup; every slot of an RF-stage instruction resolves in its RF cycle
//   (so EX and later stages need no squash); nothing is in RF, EX or a waiting station in
//   the cycle after a flush; pair tails are ALU or branch on lane 0 and ALU or store on
//   lane 1; each port receives only its kinds of instruction. FP ports: an FP pair is two FMA
//   operations whose tail links an operand; no FMA request in the cycle in which a pair's
//   tail leaves the port's waiting station; at most one unit result per FP port and cycle
//   (the scheduler's result-slot reservation) and no entering operation onto a taken result
//   slot; the result slots predict every unit result (valid and destination); a divide or
//   square root reaches its unit only when it is ready, and its result follows fdiv_wakeup
//   by one cycle; no two FP write ports write one register; FP bypass selects one-hot.
// Bind (from a bench), inside wh_execute so that internal nets are reachable:
//   bind wh_execute wh_execute_chk u_chk (.clk(clk), .rst_n(rst_n), ... see tb_execute.sv);
module wh_execute_chk (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Issue ports
  input logic [wh_core_pkg::NUM_PORTS-1:0] iss_valid,
  input wh_core_pkg::exe_uop_t [wh_core_pkg::NUM_PORTS-1:0] iss_uop,
  input wh_core_pkg::ld_spec_t [wh_core_pkg::NUM_PORTS-1:0] iss_spec,
  input logic [1:0] iss_is_pair,
  input wh_core_pkg::exe_uop_t [1:0] iss_tail,
  input logic [1:0] iss_fp_is_pair,
  input wh_core_pkg::exe_uop_t [1:0] iss_fp_tail,
  input wh_core_pkg::tail_link_t [1:0] iss_fp_tail_link,
  // Load resolution, flush, resolutions and kill
  input wh_core_pkg::ld_resolve_t ld_resolve,
  input logic flush,
  input wh_core_pkg::br_resolve_t [1:0] resolve,
  input wh_core_pkg::br_kill_t kill,
  input wh_core_pkg::br_resolve_t kill_resolve,
  // CSR access
  input logic csr_req_valid,
  input logic csr_req_sfence,
  input logic csr_resp_valid,
  // Register-file writes and EX-stage bypass selects
  input wh_core_pkg::reg_write_t [wh_execute_pkg::NUM_WR_PORTS-1:0] wr,
  input wh_execute_pkg::wp_sel_t [1:0][2:0] lane_ex_sel,
  input wh_execute_pkg::wp_sel_t [1:0] bru_ex_sel,
  input wh_execute_pkg::wp_sel_t [1:0] mdu_ex_sel,
  input wh_execute_pkg::wp_sel_t [2:0] mem_ex_sel,
  input wh_execute_pkg::fwp_sel_t mem_st_ex_fsel,
  // FP ports P6 and P7, FP register-file writes, divide and square root
  input wh_core_pkg::reg_write_t [wh_execute_pkg::NUM_FP_WR_PORTS-1:0] fwr,
  input wh_core_pkg::reg_write_t [wh_execute_pkg::NUM_FP_WR_PORTS-1:0] fwb,
  input logic [1:0] fp_ex_valid,
  input logic [1:0][2:0][wh_execute_pkg::NUM_WR_PORTS+wh_execute_pkg::NUM_FP_WR_PORTS-1:0]
      fp_ex_sel,
  input logic [1:0][2:0] fp_unit_res_valid,
  input wh_core_pkg::preg_t [1:0] fp_res_pdst,
  input logic [1:0] fp_slot_conflict,
  input logic [1:0] fp_fma_conflict,
  input logic [1:0] fp_slot_now_valid,
  input wh_core_pkg::preg_t [1:0] fp_slot_now_pdst,
  input logic fdiv_req,
  input logic fdiv_ready,
  input wh_core_pkg::wakeup_t fdiv_wakeup,
  // Internal state
  input logic [1:0] ws_valid,
  input logic [1:0] lane_ex_valid,
  input logic csr_wait,
  input logic st_tail_valid,
  input logic st_port_valid,
  input logic div_start,
  input logic div_idle,
  input logic div_done,
  input logic mul_m3_busy,
  input logic mdu_cpl_valid_next,
  input logic bru_ex_valid,
  input logic mdu_ex_valid,
  input logic [1:0] mem_ex_valid
);

  import wh_core_pkg::*;
  import wh_execute_pkg::*;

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

  ld_spec_t resolved;
  exe_kill_t kill_now;
  assign resolved = ld_resolve.valid ? (ld_spec_t'(1) << ld_resolve.slot) : '0;
  assign kill_now = '{kill_valid: kill.valid, kill_tag: kill.br_tag, flush: flush};

  // ---------------------------------------------------------------------------
  // Lanes and waiting stations
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < 2; l++) begin : g_lane
    a_ws_port_free :
    assert property (@(posedge clk) disable iff (!chk_en) ws_valid[l] |-> !iss_valid[l])
    else $error("wh_execute_chk: lane %0d gets an instruction while its WS holds a tail", l);

    a_pair_valid :
    assert property (@(posedge clk) disable iff (!chk_en) iss_is_pair[l] |-> iss_valid[l])
    else $error("wh_execute_chk: lane %0d pair flag without an instruction", l);

    a_flush_clears_lane :
    assert property (@(posedge clk) disable iff (!chk_en)
        flush |=> !ws_valid[l] && !lane_ex_valid[l])
    else $error("wh_execute_chk: lane %0d holds an instruction after a flush", l);

    for (genvar o = 0; o < 3; o++) begin : g_opnd
      a_sel_onehot :
      assert property (@(posedge clk) disable iff (!chk_en) lane_ex_valid[l] |-> $onehot0(
          lane_ex_sel[l][o]
      ))
      else $error("wh_execute_chk: lane %0d operand %0d has two bypass selects", l, o);
    end
  end

  a_lane0_tail_kind :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_is_pair[0] |-> iss_tail[0].fu inside {FU_ALU, FU_BRU})
  else $error("wh_execute_chk: lane 0 tail is not an ALU op or a branch");

  a_lane1_tail_kind :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_is_pair[1] |-> iss_tail[1].fu inside {FU_ALU, FU_STORE})
  else $error("wh_execute_chk: lane 1 tail is not an ALU op or a store");

  // ---------------------------------------------------------------------------
  // Port kinds
  // ---------------------------------------------------------------------------
  a_p0_kind :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_valid[P0] |-> iss_uop[P0].fu inside {FU_ALU, FU_CSR})
  else $error("wh_execute_chk: P0 gets an instruction of another unit");

  a_p1_kind :
  assert property (@(posedge clk) disable iff (!chk_en) iss_valid[P1] |-> iss_uop[P1].fu == FU_ALU)
  else $error("wh_execute_chk: P1 gets an instruction of another unit");

  a_p2_kind :
  assert property (@(posedge clk) disable iff (!chk_en) iss_valid[P2] |-> iss_uop[P2].fu == FU_BRU)
  else $error("wh_execute_chk: P2 gets an instruction of another unit");

  a_p3_kind :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_valid[P3] |-> iss_uop[P3].fu inside {FU_MUL, FU_DIV})
  else $error("wh_execute_chk: P3 gets an instruction of another unit");

  a_p4_kind :
  assert property (@(posedge clk) disable iff (!chk_en) iss_valid[P4] |-> iss_uop[P4].fu == FU_LOAD)
  else $error("wh_execute_chk: P4 gets an instruction of another unit");

  a_p5_kind :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_valid[P5] |-> iss_uop[P5].fu inside {FU_STORE, FU_AMO})
  else $error("wh_execute_chk: P5 gets an instruction of another unit");

  // Every slot of an instruction in RF resolves in that cycle or the next, its EX cycle (a
  // load's consumers are granted no earlier than S+3 and the load resolves in S+5), so no
  // stage after the first EX stage needs a squash. An instruction removed in its RF or EX
  // cycle is exempt: its load may be removed with it.
  ld_spec_t [NUM_PORTS-1:0] rf_left_q;
  br_mask_t [NUM_PORTS-1:0] rf_mask_q;
  logic [NUM_PORTS-1:0] rf_live_q;

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rf_live_q[p] <= rst_n && iss_valid[p] && !is_killed(iss_uop[p].br_mask, kill_now);
      rf_left_q[p] <= iss_spec[p] & ~resolved;
      rf_mask_q[p] <= iss_uop[p].br_mask;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_set_resolves :
    assert property (@(posedge clk) disable iff (!chk_en) rf_live_q[p] && !is_killed(
        rf_mask_q[p], kill_now
    ) |-> (rf_left_q[p] & ~resolved) == '0)
    else $error("wh_execute_chk: port %0d instruction has a slot that resolves after its EX", p);
  end

  // ---------------------------------------------------------------------------
  // CSR access, store issue, divider, write ports
  // ---------------------------------------------------------------------------
  a_csr_lane0_free :
  assert property (@(posedge clk) disable iff (!chk_en) csr_req_valid |=> !lane_ex_valid[0])
  else $error("wh_execute_chk: lane 0 EX is busy in the cycle after a CSR request");

  a_csr_response :
  assert property (@(posedge clk) disable iff (!chk_en)
                   csr_req_valid && !csr_req_sfence |=> csr_resp_valid)
  else $error("wh_execute_chk: no CSR response in the cycle after a CSR access");

  a_csr_response_only :
  assert property (@(posedge clk) disable iff (!chk_en) csr_resp_valid |-> csr_wait)
  else $error("wh_execute_chk: CSR response without a request in the previous cycle");

  a_one_store :
  assert property (@(posedge clk) disable iff (!chk_en) !(st_tail_valid && st_port_valid))
  else $error("wh_execute_chk: store tail and P5 store in the same cycle");

  a_div_idle :
  assert property (@(posedge clk) disable iff (!chk_en) div_start |-> div_idle)
  else $error("wh_execute_chk: divide in EX while the divider is busy");

  a_div_port :
  assert property (@(posedge clk) disable iff (!chk_en) div_done |-> !mul_m3_busy)
  else $error("wh_execute_chk: divider result in a cycle with a multiply in M3");

  a_div_completion :
  assert property (@(posedge clk) disable iff (!chk_en) div_done |-> mdu_cpl_valid_next)
  else $error("wh_execute_chk: divider result not taken into the MDU write port");

  for (genvar k = 0; k < NUM_WR_PORTS; k++) begin : g_wr
    for (genvar j = k + 1; j < NUM_WR_PORTS; j++) begin : g_other
      a_wr_unique :
      assert property (@(posedge clk) disable iff (!chk_en)
          !(wr[k].valid && wr[j].valid && wr[k].pdst == wr[j].pdst))
      else $error("wh_execute_chk: write ports %0d and %0d write one register", k, j);
    end
  end

  for (genvar o = 0; o < 2; o++) begin : g_sel2
    a_bru_sel_onehot :
    assert property (@(posedge clk) disable iff (!chk_en) bru_ex_valid |-> $onehot0(bru_ex_sel[o]))
    else $error("wh_execute_chk: branch unit operand %0d has two bypass selects", o);

    a_mdu_sel_onehot :
    assert property (@(posedge clk) disable iff (!chk_en) mdu_ex_valid |-> $onehot0(mdu_ex_sel[o]))
    else $error("wh_execute_chk: MDU operand %0d has two bypass selects", o);
  end

  a_ld_sel_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) mem_ex_valid[0] |-> $onehot0(mem_ex_sel[0]))
  else $error("wh_execute_chk: load base has two bypass selects");

  for (genvar o = 1; o < 3; o++) begin : g_sel3
    a_st_sel_onehot :
    assert property (@(posedge clk) disable iff (!chk_en) mem_ex_valid[1] |-> $onehot0(
        mem_ex_sel[o]
    ))
    else $error("wh_execute_chk: store operand %0d has two bypass selects", o);
  end

  // ---------------------------------------------------------------------------
  // FP ports P6 and P7
  // ---------------------------------------------------------------------------
  localparam int unsigned P6 = 32'(PORT_FP0);
  localparam int unsigned P7 = 32'(PORT_FP1);

  a_p6_kind :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_valid[P6] |-> iss_uop[P6].fu == FU_FMA ||
      (iss_uop[P6].fu == FU_FMISC && iss_uop[P6].op.fp != FP_MV_F_X) ||
      (iss_uop[P6].fu == FU_FCVT && iss_uop[P6].op.fp inside {FP_CVT_X_F, FP_CVT_F_F}))
  else $error("wh_execute_chk: P6 gets an instruction of another unit");

  a_p7_kind :
  assert property (@(posedge clk) disable iff (!chk_en)
      iss_valid[P7] |-> iss_uop[P7].fu inside {FU_FMA, FU_FDIV} ||
      (iss_uop[P7].fu == FU_FMISC && iss_uop[P7].op.fp == FP_MV_F_X) ||
      (iss_uop[P7].fu == FU_FCVT && iss_uop[P7].op.fp == FP_CVT_F_X))
  else $error("wh_execute_chk: P7 gets an instruction of another unit");

  for (genvar f = 0; f < 2; f++) begin : g_fp
    a_fp_pair_kind :
    assert property (@(posedge clk) disable iff (!chk_en)
        iss_fp_is_pair[f] |-> iss_valid[P6+f] && iss_uop[P6+f].fu == FU_FMA &&
        iss_fp_tail[f].fu == FU_FMA && iss_fp_tail_link[f] != '0)
    else $error("wh_execute_chk: P%0d pair is not two linked FMA operations", 6 + f);

    a_fp_tail_port :
    assert property (@(posedge clk) disable iff (!chk_en) !fp_fma_conflict[f])
    else $error("wh_execute_chk: P%0d FMA request in the cycle its pair's tail is due", 6 + f);

    a_fp_one_result :
    assert property (@(posedge clk) disable iff (!chk_en) $onehot0(fp_unit_res_valid[f]))
    else $error("wh_execute_chk: P%0d has two unit results in one cycle", 6 + f);

    a_fp_slot_free :
    assert property (@(posedge clk) disable iff (!chk_en) !fp_slot_conflict[f])
    else $error("wh_execute_chk: P%0d operation enters a unit onto a taken result slot", 6 + f);

    a_fp_slot_valid :
    assert property (@(posedge clk) disable iff (!chk_en)
        fp_slot_now_valid[f] == (fp_unit_res_valid[f] != '0))
    else $error("wh_execute_chk: P%0d result slot and unit result disagree", 6 + f);

    a_fp_slot_pdst :
    assert property (@(posedge clk) disable iff (!chk_en)
        fp_slot_now_valid[f] |-> fp_slot_now_pdst[f] == fp_res_pdst[f])
    else $error("wh_execute_chk: P%0d result slot names another destination", 6 + f);

    a_flush_clears_fp :
    assert property (@(posedge clk) disable iff (!chk_en) flush |=> !fp_ex_valid[f])
    else $error("wh_execute_chk: P%0d holds an operation after a flush", 6 + f);

    for (genvar o = 0; o < 3; o++) begin : g_opnd
      a_fp_sel_onehot :
      assert property (@(posedge clk) disable iff (!chk_en) fp_ex_valid[f] |-> $onehot0(
          fp_ex_sel[f][o]
      ))
      else $error("wh_execute_chk: P%0d operand %0d has two bypass selects", 6 + f, o);
    end
  end

  a_fdiv_ready :
  assert property (@(posedge clk) disable iff (!chk_en) fdiv_req |-> fdiv_ready)
  else $error("wh_execute_chk: divide or square root in EX while its unit is busy");

  a_fdiv_result :
  assert property (@(posedge clk) disable iff (!chk_en)
      fdiv_wakeup.valid |=> fwb[FWP_FDIV].valid && fwb[FWP_FDIV].pdst == $past(
      fdiv_wakeup.tag
  ))
  else $error("wh_execute_chk: no divide result in the cycle after fdiv_wakeup");

  for (genvar k = 0; k < NUM_FP_WR_PORTS; k++) begin : g_fwr
    for (genvar j = k + 1; j < NUM_FP_WR_PORTS; j++) begin : g_other
      a_fwr_unique :
      assert property (@(posedge clk) disable iff (!chk_en)
          !(fwr[k].valid && fwr[j].valid && fwr[k].pdst == fwr[j].pdst))
      else $error("wh_execute_chk: FP write ports %0d and %0d write one register", k, j);
    end
  end

  a_st_data_onehot :
  assert property (@(posedge clk) disable iff (!chk_en) mem_ex_valid[1] |-> $onehot0(
      {mem_st_ex_fsel, mem_ex_sel[2]}
  ))
  else $error("wh_execute_chk: store data has two bypass selects");

  // ---------------------------------------------------------------------------
  // Resolutions and kill
  // ---------------------------------------------------------------------------
  a_one_resolve :
  assert property (@(posedge clk) disable iff (!chk_en) !(resolve[0].valid && resolve[1].valid))
  else $error("wh_execute_chk: branch unit and lane 0 resolve in the same cycle");

  a_kill_record :
  assert property (@(posedge clk) disable iff (!chk_en)
      kill.valid |-> kill_resolve.valid && kill_resolve.mispredict &&
      kill_resolve.br_tag == kill.br_tag && kill_resolve.rob_idx == kill.rob_idx)
  else $error("wh_execute_chk: kill without a matching mispredicting record");

  a_kill_cause :
  assert property (@(posedge clk) disable iff (!chk_en) kill.valid |-> $past(
      (resolve[0].valid && resolve[0].mispredict) || (resolve[1].valid && resolve[1].mispredict)
  ))
  else $error("wh_execute_chk: kill without a mispredict in the previous cycle");

endmodule

// Bound into every instance of wh_execute (unit and top-level benches).
bind wh_execute wh_execute_chk u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .iss_valid         (issue_i.valid),
    .iss_uop           (issue_i.uop),
    .iss_spec          (issue_i.ld_spec),
    .iss_is_pair       (issue_i.is_pair),
    .iss_tail          (issue_i.tail),
    .iss_fp_is_pair    (issue_i.fp_is_pair),
    .iss_fp_tail       (issue_i.fp_tail),
    .iss_fp_tail_link  (issue_i.fp_tail_link),
    .ld_resolve        (wakeup_o.ld_resolve),
    .flush             (flush_i.valid),
    .resolve           (branch_o.resolve),
    .kill              (branch_o.kill),
    .kill_resolve      (branch_o.kill_resolve),
    .csr_req_valid     (csr_o.req_valid),
    .csr_req_sfence    (csr_o.req_op == wh_core_pkg::CSR_OP_SFENCE_VMA),
    .csr_resp_valid    (csr_o.resp_valid),
    .wr                (wr),
    .lane_ex_sel       (lane_ex_sel),
    .bru_ex_sel        (bru_ex_sel),
    .mdu_ex_sel        (mdu_ex_sel),
    .mem_ex_sel        (mem_ex_sel),
    .mem_st_ex_fsel    (mem_st_ex_fsel),
    .fwr               (fwr),
    .fwb               (fwb),
    .fp_ex_valid       (fp_ex_valid),
    .fp_ex_sel         (fp_ex_sel),
    .fp_unit_res_valid (fp_unit_res_valid),
    .fp_res_pdst       ({u_fp1.port_res.tag.pdst, u_fp0.port_res.tag.pdst}),
    .fp_slot_conflict  (fp_slot_conflict),
    .fp_fma_conflict   (fp_fma_conflict),
    .fp_slot_now_valid (fp_slot_now_valid),
    .fp_slot_now_pdst  (fp_slot_now_pdst),
    .fdiv_req          (fp_fdiv_req[1]),
    .fdiv_ready        (issue_i.fdiv_ready),
    .fdiv_wakeup       (wakeup_o.fdiv_wakeup),
    .ws_valid          (ws_valid),
    .lane_ex_valid     (lane_ex_valid),
    .csr_wait          (csr_wait[0]),
    .st_tail_valid     (st_tail.valid),
    .st_port_valid     (st_port_valid),
    .div_start         (div_start),
    .div_idle          (div_idle),
    .div_done          (div_done),
    .mul_m3_busy       (mul_m3_busy),
    .mdu_cpl_valid_next(u_mdu.cpl_next),
    .bru_ex_valid      (bru_ex_valid),
    .mdu_ex_valid      (mdu_ex_valid),
    .mem_ex_valid      (mem_ex_valid)
);
