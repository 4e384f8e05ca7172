// wh_execute: execute unit. Integer and FP register files, bypass networks, ALU lanes 0 and 1
// with waiting stations, branch unit, multiplier, divider, FP ports P6 and P7, LSU operands.
//
// Function: each of the eight issue ports takes its instruction in RF from wh_issue_if, reads
//   the integer file (12 read ports) and the FP file (7) with the RF-stage bypass from the
//   result registers of their write ports (6 integer, 4 FP), registers its operands with an
//   EX-stage bypass select, executes in EX (the FP units: their request cycle) and writes its
//   result register (WB), which writes a register file, is a bypass source and completes to
//   the ROB. Pairs execute head and tail in one lane with the head's result forwarded locally
//   (FP pairs in the FMA pipe's waiting station). Branches resolve in EX (resolve[0] branch
//   unit, resolve[1] lane 0's branch tail); the oldest mispredict of a cycle is the kill of
//   the next cycle. Kill and flush remove instructions in every stage and FP unit; a load
//   replay (ld_resolve, a register of the LSU, in S+5 of the load) squashes in RF and in the
//   first EX stage of every port.
// Latency: ALU and branch WB 2 cycles after RF; multiply 4; divide variable (div_wakeup one
//   cycle before R_MDU); FP: WB 1 + L after RF (FMA 4, a pair's tail 8, FMISC, FCVT, FMV 2),
//   divide and square root variable (fdiv_wakeup one cycle before R_FDIV); loads to the LSU 1
//   cycle after RF, ld_wb into R_LOAD or R_FLOAD 1 cycle later.
// Handshakes: div_ready and fdiv_ready to the scheduler; CSR request and response on the next
//   cycle. See the execute chapter of the specification.
module wh_execute #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Issue ports (RF) from the scheduler; div_ready back
  wh_issue_if.exe issue_i,
  // Divider wakeup out, load resolution in
  wh_wakeup_if.exe wakeup_o,
  // Completions to the ROB
  wh_complete_if.exe complete_o,
  // Branch resolution and kill
  wh_branch_if.exe branch_o,
  // Flush at commit
  wh_flush_if.sink flush_i,
  // Oldest ROB entry (age of two resolutions of one cycle)
  wh_commit_if.sink commit_i,
  // Load and store operands to the LSU, load results back
  wh_lsu_issue_if.exe lsu_o,
  // CSR access and SFENCE.VMA (lane 0)
  wh_csr_access_if.exe csr_o,
  // FTQ PC reads: [0] lane 0, [1] lane 1, [2] branch unit
  wh_ftq_read_if.reader ftq_i,
  // Register-file read ports for the commit trace (either file, by rd_fp)
  wh_prf_read_if.prf prf_o,
  // Performance events
  wh_perf_if.execute_src perf_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;

  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned NUM_RD = NUM_RD_PORTS + W;
  localparam int unsigned NUM_FRD = NUM_FP_RD_PORTS + W;
  localparam int unsigned P0 = 32'(PORT_ALU0);
  localparam int unsigned P1 = 32'(PORT_ALU1);
  localparam int unsigned P2 = 32'(PORT_BRU);
  localparam int unsigned P3 = 32'(PORT_MDU);
  localparam int unsigned P4 = 32'(PORT_LOAD);
  localparam int unsigned P5 = 32'(PORT_STORE);
  localparam int unsigned P6 = 32'(PORT_FP0);
  localparam int unsigned P7 = 32'(PORT_FP1);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_execute: unsupported configuration record");
  end
  if (ftq_i.N != NUM_FTQ_PORTS) begin : g_check_ftq
    $fatal(1, "wh_execute: the FTQ read interface must have 3 ports");
  end
  if (prf_o.N != W) begin : g_check_prf
    $fatal(1, "wh_execute: the trace read interface must have decode_width ports");
  end
  if (LD_SPEC_SLOTS < 4) begin : g_check_slots
    $fatal(1, "wh_execute: a slot is reused 4 grant cycles later; need 4 or more slots");
  end
  if (MUL_LATENCY != 3) begin : g_check_mul
    $fatal(1, "wh_execute: the multiplier datapath has exactly 3 stages");
  end

  // ---------------------------------------------------------------------------
  // Kill, flush, cleared mask bits and load resolution of the cycle
  // ---------------------------------------------------------------------------
  exe_kill_t kill;
  br_mask_t cleared;
  ld_spec_t resolved;
  ld_spec_t replayed;
  br_resolve_t [1:0] resolve;
  br_kill_t kill_rec;

  always_comb begin : p_ctl
    kill.kill_valid = kill_rec.valid;
    kill.kill_tag = kill_rec.br_tag;
    kill.flush = flush_i.valid;
    resolved = wakeup_o.ld_resolve.valid ?
        (ld_spec_t'(1) << wakeup_o.ld_resolve.slot) : '0;
    replayed = wakeup_o.ld_resolve.replay ? resolved : '0;
  end

  // ---------------------------------------------------------------------------
  // Register files and bypass buses
  // ---------------------------------------------------------------------------
  preg_t [NUM_RD-1:0] rf_addr;
  xlen_t [NUM_RD-1:0] rf_data;
  wb_bus_t wb;
  wb_bus_t wb_next;
  wb_bus_t wr;
  preg_t [NUM_FRD-1:0] frf_addr;
  xlen_t [NUM_FRD-1:0] frf_data;
  fp_wb_bus_t fwb;
  fp_wb_bus_t fwb_next;
  fp_wb_bus_t fwr;

  wh_execute_regfile #(
      .N_REGS(CFG.phys_regs),
      .NUM_RD(NUM_RD),
      .NUM_WR(NUM_WR_PORTS)
  ) u_regfile (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_addr(rf_addr),
      .rd_data(rf_data),
      .wr     (wr)
  );

  wh_execute_regfile #(
      .N_REGS(CFG.fp_phys_regs),
      .NUM_RD(NUM_FRD),
      .NUM_WR(NUM_FP_WR_PORTS)
  ) u_fp_regfile (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_addr(frf_addr),
      .rd_data(frf_data),
      .wr     (fwr)
  );

  // Trace reads: both files are read, rd_fp (a register of the ROB) selects
  for (genvar i = 0; i < W; i++) begin : g_trace_port
    assign rf_addr[NUM_RD_PORTS+i] = prf_o.rd_preg[i];
    assign frf_addr[NUM_FP_RD_PORTS+i] = prf_o.rd_preg[i];
    assign prf_o.rd_data[i] = prf_o.rd_fp[i] ? frf_data[NUM_FP_RD_PORTS+i] :
        rf_data[NUM_RD_PORTS+i];
  end

  // ---------------------------------------------------------------------------
  // ALU lanes
  // ---------------------------------------------------------------------------
  csr_req_t csr_req;
  csr_resp_t csr_resp;
  csr_req_t unused_csr_req1;
  br_resolve_t unused_resolve1;
  st_req_t st_tail;
  st_req_t unused_st0;
  logic [1:0] ws_valid;
  logic [1:0] lane_ex_valid;
  logic [1:0] csr_wait;
  wp_sel_t [1:0][2:0] lane_ex_sel;
  logic [1:0][1:0] lane_replay_drop;

  assign csr_resp.valid = csr_o.resp_valid;
  assign csr_resp.rdata = csr_o.resp_rdata;
  assign csr_resp.illegal = csr_o.resp_illegal;

  wh_execute_lane #(
      .CFG (CFG),
      .LANE(0)
  ) u_lane0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_valid    (issue_i.valid[P0]),
      .iss_uop      (issue_i.uop[P0]),
      .iss_spec     (issue_i.ld_spec[P0]),
      .iss_is_pair  (issue_i.is_pair[0]),
      .iss_tail     (issue_i.tail[0]),
      .iss_tail_link(issue_i.tail_link[0]),
      .kill         (kill),
      .cleared      (cleared),
      .resolved     (resolved),
      .replayed     (replayed),
      .rf_addr      (rf_addr[RP_ALU0_B:RP_ALU0_A]),
      .rf_data      (rf_data[RP_ALU0_B:RP_ALU0_A]),
      .ftq_idx      (ftq_i.rd_idx[FP_ALU0]),
      .ftq_block_base(ftq_i.rd_block_pc[FP_ALU0][63:4]),
      .ftq_next_pc  (ftq_i.rd_next_pc[FP_ALU0]),
      .wb           (wb),
      .wb_next      (wb_next),
      .wb_next_o    (wb_next[WP_ALU0]),
      .wb_o         (wb[WP_ALU0]),
      .wr_o         (wr[WP_ALU0]),
      .complete_o   (complete_o.alu0),
      .resolve_o    (resolve[1]),
      .csr_req_o    (csr_req),
      .csr_resp_i   (csr_resp),
      .st_o         (unused_st0),
      .ws_valid_o   (ws_valid[0]),
      .ex_valid_o   (lane_ex_valid[0]),
      .csr_wait_o   (csr_wait[0]),
      .ex_sel_o     (lane_ex_sel[0]),
      .replay_drop_o(lane_replay_drop[0])
  );

  wh_execute_lane #(
      .CFG (CFG),
      .LANE(1)
  ) u_lane1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_valid    (issue_i.valid[P1]),
      .iss_uop      (issue_i.uop[P1]),
      .iss_spec     (issue_i.ld_spec[P1]),
      .iss_is_pair  (issue_i.is_pair[1]),
      .iss_tail     (issue_i.tail[1]),
      .iss_tail_link(issue_i.tail_link[1]),
      .kill         (kill),
      .cleared      (cleared),
      .resolved     (resolved),
      .replayed     (replayed),
      .rf_addr      (rf_addr[RP_ALU1_B:RP_ALU1_A]),
      .rf_data      (rf_data[RP_ALU1_B:RP_ALU1_A]),
      .ftq_idx      (ftq_i.rd_idx[FP_ALU1]),
      .ftq_block_base(ftq_i.rd_block_pc[FP_ALU1][63:4]),
      .ftq_next_pc  (ftq_i.rd_next_pc[FP_ALU1]),
      .wb           (wb),
      .wb_next      (wb_next),
      .wb_next_o    (wb_next[WP_ALU1]),
      .wb_o         (wb[WP_ALU1]),
      .wr_o         (wr[WP_ALU1]),
      .complete_o   (complete_o.alu1),
      .resolve_o    (unused_resolve1),
      .csr_req_o    (unused_csr_req1),
      .csr_resp_i   ('0),
      .st_o         (st_tail),
      .ws_valid_o   (ws_valid[1]),
      .ex_valid_o   (lane_ex_valid[1]),
      .csr_wait_o   (csr_wait[1]),
      .ex_sel_o     (lane_ex_sel[1]),
      .replay_drop_o(lane_replay_drop[1])
  );

  always_comb begin : p_csr_out
    csr_o.req_valid = csr_req.valid;
    csr_o.req_op = csr_req.op;
    csr_o.req_addr = csr_req.addr;
    csr_o.req_wdata = csr_req.wdata;
    csr_o.req_write = csr_req.write;
    csr_o.sfence_vaddr_valid = csr_req.sfence_vaddr_valid;
    csr_o.sfence_asid_valid = csr_req.sfence_asid_valid;
    csr_o.sfence_asid = csr_req.sfence_asid;
  end

  // ---------------------------------------------------------------------------
  // Branch unit (P2)
  // ---------------------------------------------------------------------------
  logic bru_ex_valid;
  logic bru_replay_drop;
  wp_sel_t [1:0] bru_ex_sel;

  wh_execute_bru #(
      .CFG(CFG)
  ) u_bru (
      .clk         (clk),
      .rst_n       (rst_n),
      .iss_valid   (issue_i.valid[P2]),
      .iss_uop     (issue_i.uop[P2]),
      .iss_spec    (issue_i.ld_spec[P2]),
      .kill        (kill),
      .cleared     (cleared),
      .resolved    (resolved),
      .replayed    (replayed),
      .rf_addr     (rf_addr[RP_BRU_B:RP_BRU_A]),
      .rf_data     (rf_data[RP_BRU_B:RP_BRU_A]),
      .ftq_idx     (ftq_i.rd_idx[FP_BRU]),
      .ftq_block_base(ftq_i.rd_block_pc[FP_BRU][63:4]),
      .ftq_next_pc (ftq_i.rd_next_pc[FP_BRU]),
      .wb          (wb),
      .wb_next     (wb_next),
      .wb_next_o   (wb_next[WP_BRU]),
      .wb_o        (wb[WP_BRU]),
      .wr_o        (wr[WP_BRU]),
      .resolve_o   (resolve[0]),
      .complete_o  (complete_o.bru),
      .ex_valid_o  (bru_ex_valid),
      .ex_sel_o    (bru_ex_sel),
      .replay_drop_o(bru_replay_drop)
  );

  // ---------------------------------------------------------------------------
  // Multiply/divide (P3)
  // ---------------------------------------------------------------------------
  logic div_start;
  logic div_idle;
  logic div_done;
  logic mul_done;
  logic mul_m3_busy;
  logic mdu_ex_valid;
  logic mdu_replay_drop;
  wp_sel_t [1:0] mdu_ex_sel;

  wh_execute_mdu #(
      .CFG(CFG)
  ) u_mdu (
      .clk         (clk),
      .rst_n       (rst_n),
      .iss_valid   (issue_i.valid[P3]),
      .iss_uop     (issue_i.uop[P3]),
      .iss_spec    (issue_i.ld_spec[P3]),
      .div_ready   (issue_i.div_ready),
      .kill        (kill),
      .cleared     (cleared),
      .resolved    (resolved),
      .replayed    (replayed),
      .rf_addr     (rf_addr[RP_MDU_B:RP_MDU_A]),
      .rf_data     (rf_data[RP_MDU_B:RP_MDU_A]),
      .wb          (wb),
      .wb_next     (wb_next),
      .wb_next_o   (wb_next[WP_MDU]),
      .wb_o        (wb[WP_MDU]),
      .wr_o        (wr[WP_MDU]),
      .div_wakeup_o(wakeup_o.div_wakeup),
      .complete_o  (complete_o.mdu),
      .div_start_o (div_start),
      .div_idle_o  (div_idle),
      .div_done_o  (div_done),
      .mul_done_o  (mul_done),
      .mul_m3_busy_o(mul_m3_busy),
      .ex_valid_o  (mdu_ex_valid),
      .ex_sel_o    (mdu_ex_sel),
      .replay_drop_o(mdu_replay_drop)
  );

  // ---------------------------------------------------------------------------
  // Load and store ports (P4, P5) and the load write port
  // ---------------------------------------------------------------------------
  logic st_port_valid;
  logic [1:0] mem_ex_valid;
  logic [1:0] mem_replay_drop;
  wp_sel_t [2:0] mem_ex_sel;
  fwp_sel_t mem_st_ex_fsel;

  wh_execute_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld_iss_valid      (issue_i.valid[P4]),
      .ld_iss_uop        (issue_i.uop[P4]),
      .ld_iss_spec       (issue_i.ld_spec[P4]),
      .ld_iss_slot       (issue_i.ld_slot),
      .st_iss_valid      (issue_i.valid[P5]),
      .st_iss_uop        (issue_i.uop[P5]),
      .st_iss_spec       (issue_i.ld_spec[P5]),
      .kill              (kill),
      .cleared           (cleared),
      .resolved          (resolved),
      .replayed          (replayed),
      .ld_rf_addr        (rf_addr[RP_LOAD_A]),
      .ld_rf_data        (rf_data[RP_LOAD_A]),
      .st_rf_addr        (rf_addr[RP_STORE_B:RP_STORE_A]),
      .st_rf_data        (rf_data[RP_STORE_B:RP_STORE_A]),
      .st_frf_addr       (frf_addr[FRP_STORE]),
      .st_frf_data       (frf_data[FRP_STORE]),
      .wb                (wb),
      .wb_next           (wb_next),
      .fwb               (fwb),
      .fwb_next          (fwb_next),
      .st_tail           (st_tail),
      .ld_valid_o        (lsu_o.ld_valid),
      .ld_uop_o          (lsu_o.ld_uop),
      .ld_base_o         (lsu_o.ld_base),
      .ld_slot_o         (lsu_o.ld_slot),
      .st_valid_o        (lsu_o.st_valid),
      .st_uop_o          (lsu_o.st_uop),
      .st_base_o         (lsu_o.st_base),
      .st_addr_computed_o(lsu_o.st_addr_computed),
      .st_data_valid_o   (lsu_o.st_data_valid),
      .st_data_o         (lsu_o.st_data),
      .ld_wb_i           (lsu_o.ld_wb),
      .wb_next_o         (wb_next[WP_LOAD]),
      .wb_o              (wb[WP_LOAD]),
      .wr_o              (wr[WP_LOAD]),
      .fwb_next_o        (fwb_next[FWP_LOAD]),
      .fwb_o             (fwb[FWP_LOAD]),
      .fwr_o             (fwr[FWP_LOAD]),
      .st_port_valid_o   (st_port_valid),
      .ex_valid_o        (mem_ex_valid),
      .ex_sel_o          (mem_ex_sel),
      .st_ex_fsel_o      (mem_st_ex_fsel),
      .replay_drop_o     (mem_replay_drop)
  );

  // ---------------------------------------------------------------------------
  // FP ports P6 and P7 (the divide and square-root unit is on P7)
  // ---------------------------------------------------------------------------
  localparam int unsigned FP_SEL_W = NUM_WR_PORTS + NUM_FP_WR_PORTS;

  logic [1:0] fp_ex_valid;
  logic [1:0][2:0][FP_SEL_W-1:0] fp_ex_sel;
  logic [1:0][2:0] fp_unit_res_valid;
  logic [1:0] fp_slot_conflict;
  logic [1:0] fp_slot_now_valid;
  preg_t [1:0] fp_slot_now_pdst;
  logic [1:0] fp_fdiv_req;
  logic [1:0] fp_fma_conflict;
  logic [1:0][1:0] fp_replay_drop;
  preg_t unused_fp0_rf_addr;
  reg_write_t [2:0] unused_fp1_int_wb;
  reg_write_t [2:0] unused_fp0_fdiv_wb;
  wakeup_t unused_fp0_fdiv_wakeup;
  complete_t unused_fp0_fdiv_complete;
  logic unused_fp0_fdiv_ready;

  wh_execute_fp_lane #(
      .CFG (CFG),
      .PORT(0)
  ) u_fp0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_valid      (issue_i.valid[P6]),
      .iss_uop        (issue_i.uop[P6]),
      .iss_spec       (issue_i.ld_spec[P6]),
      .iss_is_pair    (issue_i.fp_is_pair[0]),
      .iss_tail       (issue_i.fp_tail[0]),
      .iss_tail_link  (issue_i.fp_tail_link[0]),
      .kill           (kill),
      .cleared        (cleared),
      .resolved       (resolved),
      .replayed       (replayed),
      .frf_addr       (frf_addr[FRP_FP0_C:FRP_FP0_A]),
      .frf_data       (frf_data[FRP_FP0_C:FRP_FP0_A]),
      .rf_addr        (unused_fp0_rf_addr),
      .rf_data        ('0),
      .wb             (wb),
      .wb_next        (wb_next),
      .fwb            (fwb),
      .fwb_next       (fwb_next),
      .fwb_next_o     (fwb_next[FWP_FP0]),
      .fwb_o          (fwb[FWP_FP0]),
      .fwr_o          (fwr[FWP_FP0]),
      .wb_next_o      (wb_next[WP_FP0]),
      .wb_o           (wb[WP_FP0]),
      .wr_o           (wr[WP_FP0]),
      .fdiv_wb_next_o (unused_fp0_fdiv_wb[0]),
      .fdiv_wb_o      (unused_fp0_fdiv_wb[1]),
      .fdiv_wr_o      (unused_fp0_fdiv_wb[2]),
      .fdiv_wakeup_o  (unused_fp0_fdiv_wakeup),
      .fdiv_complete_o(unused_fp0_fdiv_complete),
      .fdiv_ready_o   (unused_fp0_fdiv_ready),
      .complete_o     (complete_o.fp0),
      .ex_valid_o     (fp_ex_valid[0]),
      .ex_sel_o       (fp_ex_sel[0]),
      .unit_res_valid_o(fp_unit_res_valid[0]),
      .slot_conflict_o(fp_slot_conflict[0]),
      .slot_now_valid_o(fp_slot_now_valid[0]),
      .slot_now_pdst_o(fp_slot_now_pdst[0]),
      .fdiv_req_o     (fp_fdiv_req[0]),
      .fma_conflict_o (fp_fma_conflict[0]),
      .replay_drop_o  (fp_replay_drop[0])
  );

  wh_execute_fp_lane #(
      .CFG (CFG),
      .PORT(1)
  ) u_fp1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_valid      (issue_i.valid[P7]),
      .iss_uop        (issue_i.uop[P7]),
      .iss_spec       (issue_i.ld_spec[P7]),
      .iss_is_pair    (issue_i.fp_is_pair[1]),
      .iss_tail       (issue_i.fp_tail[1]),
      .iss_tail_link  (issue_i.fp_tail_link[1]),
      .kill           (kill),
      .cleared        (cleared),
      .resolved       (resolved),
      .replayed       (replayed),
      .frf_addr       (frf_addr[FRP_FP1_C:FRP_FP1_A]),
      .frf_data       (frf_data[FRP_FP1_C:FRP_FP1_A]),
      .rf_addr        (rf_addr[RP_FP1_X]),
      .rf_data        (rf_data[RP_FP1_X]),
      .wb             (wb),
      .wb_next        (wb_next),
      .fwb            (fwb),
      .fwb_next       (fwb_next),
      .fwb_next_o     (fwb_next[FWP_FP1]),
      .fwb_o          (fwb[FWP_FP1]),
      .fwr_o          (fwr[FWP_FP1]),
      .wb_next_o      (unused_fp1_int_wb[0]),
      .wb_o           (unused_fp1_int_wb[1]),
      .wr_o           (unused_fp1_int_wb[2]),
      .fdiv_wb_next_o (fwb_next[FWP_FDIV]),
      .fdiv_wb_o      (fwb[FWP_FDIV]),
      .fdiv_wr_o      (fwr[FWP_FDIV]),
      .fdiv_wakeup_o  (wakeup_o.fdiv_wakeup),
      .fdiv_complete_o(complete_o.fdiv),
      .fdiv_ready_o   (issue_i.fdiv_ready),
      .complete_o     (complete_o.fp1),
      .ex_valid_o     (fp_ex_valid[1]),
      .ex_sel_o       (fp_ex_sel[1]),
      .unit_res_valid_o(fp_unit_res_valid[1]),
      .slot_conflict_o(fp_slot_conflict[1]),
      .slot_now_valid_o(fp_slot_now_valid[1]),
      .slot_now_pdst_o(fp_slot_now_pdst[1]),
      .fdiv_req_o     (fp_fdiv_req[1]),
      .fma_conflict_o (fp_fma_conflict[1]),
      .replay_drop_o  (fp_replay_drop[1])
  );

  // ---------------------------------------------------------------------------
  // Instructions dropped in RF or EX because a load of their speculative set replays (a
  // pair in RF counts two; a pair in EX counts its head there and its tail, from the
  // waiting station, in RF; an FP pair counts two in RF and in EX): performance event only,
  // saturated
  // ---------------------------------------------------------------------------
  logic [4:0] replay_drop_sum;
  logic [3:0] replay_squashed;

  always_comb begin : p_squashed
    replay_drop_sum = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (issue_i.valid[p] && ((issue_i.ld_spec[p] & replayed) != '0)) begin
        if (p < 2) begin
          replay_drop_sum += issue_i.is_pair[p%2] ? 5'd2 : 5'd1;
        end else if (p >= P6) begin
          replay_drop_sum += issue_i.fp_is_pair[(p-P6)%2] ? 5'd2 : 5'd1;
        end else begin
          replay_drop_sum += 5'd1;
        end
      end
    end
    for (int unsigned l = 0; l < 2; l++) begin
      replay_drop_sum += 5'(lane_replay_drop[l][0]) + 5'(lane_replay_drop[l][1]);
      replay_drop_sum += 5'(fp_replay_drop[l][0]) + 5'(fp_replay_drop[l][1]);
    end
    replay_drop_sum += 5'(bru_replay_drop) + 5'(mdu_replay_drop) + 5'(mem_replay_drop[0]) +
        5'(mem_replay_drop[1]);
    replay_squashed = replay_drop_sum[4] ? 4'hf : replay_drop_sum[3:0];
  end

  // ---------------------------------------------------------------------------
  // Branch resolution and kill
  // ---------------------------------------------------------------------------
  wh_execute_kill #(
      .CFG(CFG)
  ) u_kill (
      .clk         (clk),
      .rst_n       (rst_n),
      .resolve     (resolve),
      .head        (commit_i.head),
      .flush       (flush_i.valid),
      .replay_squashed(replay_squashed),
      .cleared     (cleared),
      .kill        (kill_rec),
      .kill_resolve(branch_o.kill_resolve),
      .perf        (perf_o.execute)
  );

  assign branch_o.resolve = resolve;
  assign branch_o.kill = kill_rec;

  // ---------------------------------------------------------------------------
  // Signals used only by the bound checker, and inputs execute does not use
  // ---------------------------------------------------------------------------
  (* unused *) logic unused_signals;
  assign unused_signals = ^{unused_csr_req1, unused_resolve1, unused_st0, ws_valid,
                            lane_ex_valid, csr_wait, lane_ex_sel, bru_ex_valid, bru_ex_sel,
                            div_start, div_idle, div_done, mul_done, mul_m3_busy, mdu_ex_valid,
                            mdu_ex_sel, st_port_valid, mem_ex_valid, mem_ex_sel,
                            mem_st_ex_fsel, fp_ex_valid, fp_ex_sel, fp_unit_res_valid,
                            fp_slot_conflict, fp_slot_now_valid, fp_slot_now_pdst, fp_fdiv_req,
                            fp_fma_conflict, unused_fp0_rf_addr, unused_fp1_int_wb, unused_fp0_fdiv_wb,
                            unused_fp0_fdiv_wakeup, unused_fp0_fdiv_complete,
                            unused_fp0_fdiv_ready};

endmodule
