// wh_execute_fp_lane: FP issue port P6 (PORT 0) or P7 (PORT 1): RF and EX stages, the FP
//   units of the port, its result register and its write ports.
//
// Function: RF reads FP operands a, b, c (c: the R4 addend, or a pair tail's own operand)
//   and, on P7, the integer operand, with the RF-stage bypass of both files, and registers
//   them with their EX-stage bypass selects and the unit requests decoded from the uop. EX
//   is the request cycle of the units: P6 has FMA pipe 0, the non-arithmetic unit and the
//   conversion unit (FP to integer, between the formats); P7 has FMA pipe 1, the conversion
//   unit (integer to FP), the FMV.W.X/FMV.D.X path and the divide and square-root unit. An
//   FP pair's head enters the FMA pipe while its tail waits in the port's station
//   (wh_execute_fp_ws), which sends it into the pipe with the head's result forwarded into
//   every linked operand, FMA_LATENCY cycles later. The port's result register
//   is the OR of its units' result registers (one is valid a cycle, by the scheduler's
//   result-slot reservation); it writes the FP file (P6 also the integer file), is a bypass
//   source and completes to the ROB with its flags. The divide unit has its own write port,
//   completion and wakeup. Kill and flush remove an operation in RF, EX and in the units; a
//   load replay squashes it in RF or EX, before it enters its unit.
// Latency: granted in t: RF t+1, EX (unit request) t+2, result register t+2+L with L =
//   FMA_LATENCY (4), a pair's tail 2 * FMA_LATENCY, FMISC, FCVT and FMV 2; divide and square
//   root variable (wakeup one cycle before its result register).
// Handshakes: fdiv_ready_o (the divide unit is idle) to the scheduler.
module wh_execute_fp_lane #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  parameter int unsigned PORT = 0
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Issue (RF stage, from the scheduler's issue register), with an FP pair's tail
  input logic iss_valid,
  input wh_core_pkg::exe_uop_t iss_uop,
  input wh_core_pkg::ld_spec_t iss_spec,
  input logic iss_is_pair,
  input wh_core_pkg::exe_uop_t iss_tail,
  input wh_core_pkg::tail_link_t iss_tail_link,
  // Kill, flush, mask bits cleared and load slots resolved or replayed in this cycle
  input wh_execute_pkg::exe_kill_t kill,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::ld_spec_t resolved,
  input wh_core_pkg::ld_spec_t replayed,
  // FP register-file read ports (a, b, c) and the integer read port (P7) of the RF stage
  output wh_core_pkg::preg_t [2:0] frf_addr,
  input wh_isa_pkg::xlen_t [2:0] frf_data,
  output wh_core_pkg::preg_t rf_addr,
  input wh_isa_pkg::xlen_t rf_data,
  // Bypass networks: result registers and next records of every write port of both files
  input wh_execute_pkg::wb_bus_t wb,
  input wh_execute_pkg::wb_bus_t wb_next,
  input wh_execute_pkg::fp_wb_bus_t fwb,
  input wh_execute_pkg::fp_wb_bus_t fwb_next,
  // This port's FP write port and (P6) integer write port: next record, result, write
  output wh_core_pkg::reg_write_t fwb_next_o,
  output wh_core_pkg::reg_write_t fwb_o,
  output wh_core_pkg::reg_write_t fwr_o,
  output wh_core_pkg::reg_write_t wb_next_o,
  output wh_core_pkg::reg_write_t wb_o,
  output wh_core_pkg::reg_write_t wr_o,
  // Divide and square root (P7): write port, wakeup, completion, ready
  output wh_core_pkg::reg_write_t fdiv_wb_next_o,
  output wh_core_pkg::reg_write_t fdiv_wb_o,
  output wh_core_pkg::reg_write_t fdiv_wr_o,
  output wh_core_pkg::wakeup_t fdiv_wakeup_o,
  output wh_core_pkg::complete_t fdiv_complete_o,
  output logic fdiv_ready_o,
  // Completion of the port's result register
  output wh_core_pkg::complete_t complete_o,
  // Status for the checker
  output logic ex_valid_o,
  output logic [2:0][wh_execute_pkg::NUM_WR_PORTS+wh_execute_pkg::NUM_FP_WR_PORTS-1:0] ex_sel_o,
  output logic [2:0] unit_res_valid_o,
  output logic slot_conflict_o,
  output logic slot_now_valid_o,
  output wh_core_pkg::preg_t slot_now_pdst_o,
  output logic fdiv_req_o,
  output logic fma_conflict_o,
  // Performance: the EX operation squashed by a replay ([1]: with its pair's tail)
  output logic [1:0] replay_drop_o
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_execute_pkg::*;
  import wh_fpu_pkg::FMA_LATENCY;
  import wh_fpu_pkg::MISC_LATENCY;
  import wh_fpu_pkg::CVT_LATENCY;
  import wh_fpu_pkg::NAN_BOX;
  import wh_fpu_pkg::fp_res_t;
  import wh_fpu_pkg::fp_tag_t;
  import wh_fpu_pkg::fp_reg_t;

  localparam int unsigned SLOT_DEPTH = 2 * FMA_LATENCY;
  localparam int unsigned SLOT_W = $clog2(SLOT_DEPTH);
  localparam int unsigned SHORT_LATENCY = 2;  // FMISC, FCVT and the FMV path

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_execute_fp_lane: unsupported configuration record");
  end
  if (PORT > 1) begin : g_check_port
    $fatal(1, "wh_execute_fp_lane: PORT must be 0 (P6) or 1 (P7)");
  end
  if (MISC_LATENCY != SHORT_LATENCY || CVT_LATENCY != SHORT_LATENCY) begin : g_check_latency
    $fatal(1, "wh_execute_fp_lane: FMISC and FCVT must have the FMV path's latency (2)");
  end

  // Unit of an operation on this port
  typedef struct packed {
    logic fma;
    logic misc;   // P6: the non-arithmetic unit
    logic cvt;
    logic fdiv;   // P7: divide and square root
    logic fmv;    // P7: FMV.W.X, FMV.D.X
  } unit_t;

  // Unit request fields decoded in RF
  typedef struct packed {
    unit_t unit;
    wh_fpu_pkg::fma_op_e fma_op;
    wh_fpu_pkg::misc_op_e misc_op;
    wh_fpu_pkg::cvt_op_e cvt_op;
    wh_fpu_pkg::divsqrt_op_e ds_op;
    wh_fpu_pkg::int_fmt_e ifmt;
    wh_fpu_pkg::fp_fmt_e fmt;
    wh_fpu_pkg::fp_rm_e rm;
    fp_tag_t tag;
    logic pdst_valid;
    logic pdst_fp;
  } ctl_t;

  // A pair's tail as held in EX (its own operands are operand c)
  typedef struct packed {
    wh_fpu_pkg::fma_op_e op;
    wh_fpu_pkg::fp_fmt_e fmt;
    wh_fpu_pkg::fp_rm_e rm;
    tail_link_t link;
    fp_tag_t tag;
  } tail_ctl_t;

  // ---------------------------------------------------------------------------
  // Operation decode: exe_uop_t to the units' request fields
  // ---------------------------------------------------------------------------
  // Operations of other classes map onto an arbitrary operation of the unit: the unit's
  // request is not valid for them.
  function automatic wh_fpu_pkg::fma_op_e fma_op(fp_op_e op);
    wh_fpu_pkg::fma_op_e r;
    r = wh_fpu_pkg::FMA_ADD;
    if (op == FP_MADD) r = wh_fpu_pkg::FMA_MADD;
    if (op == FP_MSUB) r = wh_fpu_pkg::FMA_MSUB;
    if (op == FP_NMSUB) r = wh_fpu_pkg::FMA_NMSUB;
    if (op == FP_NMADD) r = wh_fpu_pkg::FMA_NMADD;
    if (op == FP_SUB) r = wh_fpu_pkg::FMA_SUB;
    if (op == FP_MUL) r = wh_fpu_pkg::FMA_MUL;
    return r;
  endfunction

  function automatic wh_fpu_pkg::misc_op_e misc_op(fp_op_e op);
    wh_fpu_pkg::misc_op_e r;
    r = wh_fpu_pkg::MISC_SGNJ;
    if (op == FP_SGNJN) r = wh_fpu_pkg::MISC_SGNJN;
    if (op == FP_SGNJX) r = wh_fpu_pkg::MISC_SGNJX;
    if (op == FP_MIN) r = wh_fpu_pkg::MISC_MIN;
    if (op == FP_MAX) r = wh_fpu_pkg::MISC_MAX;
    if (op == FP_EQ) r = wh_fpu_pkg::MISC_EQ;
    if (op == FP_LT) r = wh_fpu_pkg::MISC_LT;
    if (op == FP_LE) r = wh_fpu_pkg::MISC_LE;
    if (op == FP_CLASS) r = wh_fpu_pkg::MISC_CLASS;
    if (op == FP_MV_X_F) r = wh_fpu_pkg::MISC_MV_X_F;
    if (op == FP_MV_F_X) r = wh_fpu_pkg::MISC_MV_F_X;
    return r;
  endfunction

  function automatic wh_fpu_pkg::cvt_op_e cvt_op(fp_op_e op);
    wh_fpu_pkg::cvt_op_e r;
    r = wh_fpu_pkg::CVT_F_F;
    if (op == FP_CVT_X_F) r = wh_fpu_pkg::CVT_X_F;
    if (op == FP_CVT_F_X) r = wh_fpu_pkg::CVT_F_X;
    return r;
  endfunction

  function automatic fp_tag_t uop_tag(preg_t pdst, rob_idx_t rob_idx, br_mask_t mask,
                                      br_mask_t clr);
    fp_tag_t t;
    t.pdst = pdst;
    t.rob_idx = rob_idx;
    t.br_mask = mask & ~clr;
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // RF stage: read addresses, operands with the RF-stage bypass, request decode
  // ---------------------------------------------------------------------------
  logic rf_drop;
  logic own_valid;
  preg_t own_prs;
  logic c_valid;
  preg_t c_prs;
  xopnd_t rf_a;
  xopnd_t rf_b;
  xopnd_t rf_c;
  ctl_t rf_ctl;
  tail_ctl_t rf_tail;

  // Operand c: the R4 addend, else the tail's own operand (the one register that its
  // operands other than the link name: IQ source field 2)
  always_comb begin : p_rf_addr
    own_valid = 1'b0;
    own_prs = iss_tail.prs3;
    if (!iss_tail_link.src1 && iss_tail.prs1_valid) begin
      own_valid = 1'b1;
      own_prs = iss_tail.prs1;
    end else if (!iss_tail_link.src2 && iss_tail.prs2_valid) begin
      own_valid = 1'b1;
      own_prs = iss_tail.prs2;
    end else if (!iss_tail_link.src3 && iss_tail.prs3_valid) begin
      own_valid = 1'b1;
    end
    c_valid = iss_uop.prs3_valid || (iss_is_pair && own_valid);
    c_prs = iss_uop.prs3_valid ? iss_uop.prs3 : own_prs;
    frf_addr[0] = iss_uop.prs1;
    frf_addr[1] = iss_uop.prs2;
    frf_addr[2] = c_prs;
    rf_addr = iss_uop.prs1;
    rf_drop = is_killed(iss_uop.br_mask, kill) || is_squashed(iss_spec, replayed);
  end

  always_comb begin : p_rf_operands
    rf_a =
        fopnd_read(iss_uop.prs1_valid && iss_uop.prs1_fp, iss_uop.prs1, frf_data[0], fwb, fwb_next);
    if (PORT == 1 && !iss_uop.prs1_fp) begin
      rf_a = xopnd_int(opnd_read(iss_uop.prs1_valid, iss_uop.prs1, rf_data, wb, wb_next));
    end
    rf_b = fopnd_read(iss_uop.prs2_valid && iss_uop.prs2_fp, iss_uop.prs2, frf_data[1], fwb,
                      fwb_next);
    rf_c = fopnd_read(c_valid, c_prs, frf_data[2], fwb, fwb_next);
  end

  always_comb begin : p_rf_decode
    rf_ctl.unit.fma = (iss_uop.fu == FU_FMA);
    rf_ctl.unit.misc = (PORT == 0) && (iss_uop.fu == FU_FMISC);
    rf_ctl.unit.cvt = (iss_uop.fu == FU_FCVT);
    rf_ctl.unit.fdiv = (PORT == 1) && (iss_uop.fu == FU_FDIV);
    rf_ctl.unit.fmv = (PORT == 1) && (iss_uop.fu == FU_FMISC);
    rf_ctl.fma_op = fma_op(iss_uop.op.fp);
    rf_ctl.misc_op = misc_op(iss_uop.op.fp);
    rf_ctl.cvt_op = cvt_op(iss_uop.op.fp);
    rf_ctl.ds_op = (iss_uop.op.fp == FP_SQRT) ? wh_fpu_pkg::DS_SQRT : wh_fpu_pkg::DS_DIV;
    rf_ctl.ifmt = wh_fpu_pkg::int_fmt_e'(iss_uop.rs2[1:0]);
    rf_ctl.fmt = wh_fpu_pkg::fp_fmt_e'(iss_uop.fp_fmt);
    rf_ctl.rm = wh_fpu_pkg::fp_rm_e'(iss_uop.fp_rm);
    rf_ctl.tag = uop_tag(iss_uop.pdst, iss_uop.rob_idx, iss_uop.br_mask, cleared);
    rf_ctl.pdst_valid = iss_uop.pdst_valid;
    rf_ctl.pdst_fp = iss_uop.pdst_fp;
    rf_tail.op = fma_op(iss_tail.op.fp);
    rf_tail.fmt = wh_fpu_pkg::fp_fmt_e'(iss_tail.fp_fmt);
    rf_tail.rm = wh_fpu_pkg::fp_rm_e'(iss_tail.fp_rm);
    rf_tail.link = iss_tail_link;
    rf_tail.tag = uop_tag(iss_tail.pdst, iss_tail.rob_idx, iss_tail.br_mask, cleared);
  end

  // ---------------------------------------------------------------------------
  // EX stage registers
  // ---------------------------------------------------------------------------
  logic ex_valid_q;
  logic ex_pair_q;
  ld_spec_t ex_spec_q;
  xopnd_t ex_a_q;
  xopnd_t ex_b_q;
  xopnd_t ex_c_q;
  ctl_t ex_ctl_q;
  tail_ctl_t ex_tail_q;

  // A tail killed alone in RF (its mask holds more bits than its head's) does not go on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ex_valid_q <= 1'b0;
      ex_pair_q <= 1'b0;
    end else begin
      ex_valid_q <= iss_valid && !rf_drop;
      ex_pair_q <= iss_valid && !rf_drop && iss_is_pair && !is_killed(iss_tail.br_mask, kill);
    end
  end

  always_ff @(posedge clk) begin
    if (iss_valid) begin
      ex_spec_q <= iss_spec & ~resolved;
      ex_a_q <= rf_a;
      ex_b_q <= rf_b;
      ex_c_q <= rf_c;
      ex_ctl_q <= rf_ctl;
      ex_tail_q <= rf_tail;
    end
  end

  // ---------------------------------------------------------------------------
  // EX stage: EX-stage bypass and the unit requests. ld_resolve is a register: the replay
  // reaches the request valid bits after a slot decode; the units apply the kill themselves.
  // ---------------------------------------------------------------------------
  logic ex_squash;
  logic ex_go;
  xlen_t ex_a;
  xlen_t ex_b;
  xlen_t ex_c;
  wh_fpu_pkg::fma_req_t fma_req;
  logic tail_go;

  always_comb begin : p_ex
    ex_squash = ex_valid_q && is_squashed(ex_spec_q, replayed);
    ex_go = ex_valid_q && !ex_squash;
    ex_a = xopnd_value(ex_a_q, wb, fwb);
    ex_b = xopnd_value(ex_b_q, wb, fwb);
    ex_c = xopnd_value(ex_c_q, wb, fwb);
    fma_req.valid = ex_go && ex_ctl_q.unit.fma;
    fma_req.op = ex_ctl_q.fma_op;
    fma_req.fmt = ex_ctl_q.fmt;
    fma_req.rm = ex_ctl_q.rm;
    fma_req.a = ex_a;
    fma_req.b = ex_b;
    fma_req.c = ex_c;
    fma_req.tag = ex_ctl_q.tag;
    tail_go = fma_req.valid && ex_pair_q;
  end

  // ---------------------------------------------------------------------------
  // Units of the port; res[0] FMA pipe, res[1] FMISC (P6) or FMV (P7), res[2] FCVT
  // ---------------------------------------------------------------------------
  fp_res_t [2:0] res;
  wh_fpu_pkg::cvt_req_t cvt_req;
  logic unused_ws_busy;
  logic ws_due;
  wh_fpu_pkg::fma_req_t ws_req;
  wh_fpu_pkg::fma_req_t fma_in;

  // Pair tails wait here, not in the FMA pipe's station (which forwards into one operand):
  // the tail's own operands are operand c
  wh_execute_fp_ws u_ws (
      .clk     (clk),
      .rst_n   (rst_n),
      .kill    (kill),
      .cleared (cleared),
      .wr_valid(tail_go),
      .wr_op   (ex_tail_q.op),
      .wr_fmt  (ex_tail_q.fmt),
      .wr_rm   (ex_tail_q.rm),
      .wr_link (ex_tail_q.link),
      .wr_own  (ex_c),
      .wr_tag  (ex_tail_q.tag),
      .fwd_data(res[0].data),
      .due_o   (ws_due),
      .req_o   (ws_req)
  );

  // The select does not wait for the kill (the tail's valid bit does); the scheduler keeps
  // the FMA input free in the cycle a tail is due
  assign fma_in = ws_due ? ws_req : fma_req;

  wh_fpu_fma u_fma (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill),
      .cleared_i(cleared),
      .req_i    (fma_in),
      .tail_i   ('0),
      .res_o    (res[0]),
      .ws_busy_o(unused_ws_busy)
  );

  always_comb begin : p_cvt_req
    cvt_req.valid = ex_go && ex_ctl_q.unit.cvt;
    cvt_req.op = ex_ctl_q.cvt_op;
    cvt_req.fmt = ex_ctl_q.fmt;
    cvt_req.ifmt = ex_ctl_q.ifmt;
    cvt_req.rm = ex_ctl_q.rm;
    cvt_req.a = ex_a;
    cvt_req.tag = ex_ctl_q.tag;
  end

  wh_fpu_cvt u_cvt (
      .clk      (clk),
      .rst_n    (rst_n),
      .kill_i   (kill),
      .cleared_i(cleared),
      .req_i    (cvt_req),
      .res_o    (res[2])
  );

  if (PORT == 0) begin : g_p6
    wh_fpu_pkg::misc_req_t misc_req;

    always_comb begin : p_misc_req
      misc_req.valid = ex_go && ex_ctl_q.unit.misc;
      misc_req.op = ex_ctl_q.misc_op;
      misc_req.fmt = ex_ctl_q.fmt;
      misc_req.a = ex_a;
      misc_req.b = ex_b;
      misc_req.tag = ex_ctl_q.tag;
    end

    wh_fpu_misc u_misc (
        .clk      (clk),
        .rst_n    (rst_n),
        .kill_i   (kill),
        .cleared_i(cleared),
        .req_i    (misc_req),
        .res_o    (res[1])
    );

    assign fdiv_wb_next_o = '0;
    assign fdiv_wb_o = '0;
    assign fdiv_wr_o = '0;
    assign fdiv_wakeup_o = '0;
    assign fdiv_complete_o = '0;
    assign fdiv_ready_o = 1'b0;
    assign fdiv_req_o = 1'b0;

    (* unused *) logic unused_p6;
    assign unused_p6 = ^{ex_ctl_q.unit.fdiv, ex_ctl_q.ds_op};
  end else begin : g_p7
    // FMV.W.X and FMV.D.X: two registers, so that the move has the latency of FMISC; the
    // valid bits and tags are the FPU's stage cells (kill, flush and cleared bits applied)
    logic [1:0] mv_valid;
    fp_tag_t [1:0] mv_tag;
    fp_reg_t mv1_data_q;
    fp_reg_t mv2_data_q;
    logic mv_in;

    assign mv_in = ex_go && ex_ctl_q.unit.fmv;

    wh_fpu_misc_stage u_mv1 (
        .clk      (clk),
        .rst_n    (rst_n),
        .kill_i   (kill),
        .cleared_i(cleared),
        .valid_i  (mv_in),
        .tag_i    (ex_ctl_q.tag),
        .valid_o  (mv_valid[0]),
        .tag_o    (mv_tag[0])
    );

    wh_fpu_misc_stage u_mv2 (
        .clk      (clk),
        .rst_n    (rst_n),
        .kill_i   (kill),
        .cleared_i(cleared),
        .valid_i  (mv_valid[0]),
        .tag_i    (mv_tag[0]),
        .valid_o  (mv_valid[1]),
        .tag_o    (mv_tag[1])
    );

    // FMV.W.X NaN-boxes the low 32 bits of the integer register
    always_ff @(posedge clk) begin
      if (mv_in) begin
        mv1_data_q <= (ex_ctl_q.fmt == wh_fpu_pkg::FMT_S) ? {NAN_BOX, ex_a[31:0]} : ex_a;
      end
      if (mv_valid[0]) begin
        mv2_data_q <= mv1_data_q;
      end
    end

    always_comb begin : p_mv_res
      res[1].valid = mv_valid[1];
      res[1].to_int = 1'b0;
      res[1].data = mv2_data_q;
      res[1].flags = '0;
      res[1].tag = mv_tag[1];
    end

    // Divide and square root: one operation in flight, own write port and completion
    wh_fpu_pkg::divsqrt_req_t ds_req;
    fp_res_t ds_res;
    logic ds_wake;
    fp_tag_t ds_wake_tag;

    always_comb begin : p_ds_req
      ds_req.valid = ex_go && ex_ctl_q.unit.fdiv;
      ds_req.op = ex_ctl_q.ds_op;
      ds_req.fmt = ex_ctl_q.fmt;
      ds_req.rm = ex_ctl_q.rm;
      ds_req.a = ex_a;
      ds_req.b = ex_b;
      ds_req.tag = ex_ctl_q.tag;
    end

    wh_fpu_divsqrt u_divsqrt (
        .clk       (clk),
        .rst_n     (rst_n),
        .kill_i    (kill),
        .cleared_i (cleared),
        .req_i     (ds_req),
        .ready_o   (fdiv_ready_o),
        .wake_o    (ds_wake),
        .wake_tag_o(ds_wake_tag),
        .res_o     (ds_res)
    );

    always_comb begin : p_ds_out
      fdiv_wb_next_o.valid = ds_wake;
      fdiv_wb_next_o.fp = 1'b1;
      fdiv_wb_next_o.pdst = ds_wake_tag.pdst;
      fdiv_wb_next_o.data = '0;
      fdiv_wb_o.valid = ds_res.valid;
      fdiv_wb_o.fp = 1'b1;
      fdiv_wb_o.pdst = ds_res.tag.pdst;
      fdiv_wb_o.data = ds_res.data;
      fdiv_wr_o = fdiv_wb_o;
      fdiv_wr_o.valid = ds_res.valid && !is_killed(ds_res.tag.br_mask, kill);
      fdiv_wakeup_o.valid = ds_wake;
      fdiv_wakeup_o.fp = 1'b1;
      fdiv_wakeup_o.tag = ds_wake_tag.pdst;
      fdiv_wakeup_o.ld_spec = '0;
      fdiv_complete_o = '0;
      fdiv_complete_o.valid = fdiv_wr_o.valid;
      fdiv_complete_o.rob_idx = ds_res.tag.rob_idx;
      fdiv_complete_o.fflags = ds_res.flags;
    end

    assign fdiv_req_o = ds_req.valid;

    (* unused *) logic unused_p7;
    assign unused_p7 = ^{ds_wake_tag.rob_idx, ds_wake_tag.br_mask, ds_res.to_int, ex_ctl_q.misc_op};
  end

  // ---------------------------------------------------------------------------
  // Result register of the port: the OR of the units' result registers, one valid a cycle
  // ---------------------------------------------------------------------------
  localparam int unsigned RES_BITS = $bits(fp_res_t);

  fp_res_t port_res;
  logic [RES_BITS-1:0] port_res_bits;

  always_comb begin : p_port_res
    port_res_bits = '0;
    for (int unsigned u = 0; u < 3; u++) begin
      port_res_bits |= RES_BITS'(res[u]) & {RES_BITS{res[u].valid}};
    end
    port_res = fp_res_t'(port_res_bits);
  end

  // Result slots: the next record of the result register and its destination
  logic slot_ins;
  logic [SLOT_W-1:0] slot_idx;
  logic next_valid;
  preg_t next_pdst;
  logic next_pdst_valid;
  logic next_pdst_fp;
  logic now_valid;
  preg_t now_pdst;
  logic now_pdst_valid;
  logic now_pdst_fp;

  assign slot_ins = ex_go && (ex_ctl_q.unit.fma || ex_ctl_q.unit.misc || ex_ctl_q.unit.cvt ||
                              ex_ctl_q.unit.fmv);
  assign slot_idx = ex_ctl_q.unit.fma ? SLOT_W'(FMA_LATENCY - 1) : SLOT_W'(SHORT_LATENCY - 1);

  wh_execute_fp_slots #(
      .DEPTH(SLOT_DEPTH)
  ) u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .cleared        (cleared),
      .ins_valid      (slot_ins),
      .ins_slot       (slot_idx),
      .ins_pdst       (ex_ctl_q.tag.pdst),
      .ins_pdst_valid (ex_ctl_q.pdst_valid),
      .ins_pdst_fp    (ex_ctl_q.pdst_fp),
      .ins_mask       (ex_ctl_q.tag.br_mask),
      .tail_valid     (tail_go),
      .tail_pdst      (ex_tail_q.tag.pdst),
      .tail_mask      (ex_tail_q.tag.br_mask),
      .next_valid     (next_valid),
      .next_pdst      (next_pdst),
      .next_pdst_valid(next_pdst_valid),
      .next_pdst_fp   (next_pdst_fp),
      .now_valid      (now_valid),
      .now_pdst       (now_pdst),
      .now_pdst_valid (now_pdst_valid),
      .now_pdst_fp    (now_pdst_fp),
      .conflict_o     (slot_conflict_o)
  );

  // ---------------------------------------------------------------------------
  // Write ports and completion (the result register is the WB stage). An integer result
  // of P6 with rd = x0 completes without a register write.
  // ---------------------------------------------------------------------------
  logic res_killed;

  always_comb begin : p_wb_out
    res_killed = is_killed(port_res.tag.br_mask, kill);
    fwb_next_o.valid = next_valid && next_pdst_fp;
    fwb_next_o.fp = 1'b1;
    fwb_next_o.pdst = next_pdst;
    fwb_next_o.data = '0;
    fwb_o.valid = port_res.valid && !port_res.to_int;
    fwb_o.fp = 1'b1;
    fwb_o.pdst = port_res.tag.pdst;
    fwb_o.data = port_res.data;
    fwr_o = fwb_o;
    fwr_o.valid = fwb_o.valid && !res_killed;
    wb_next_o = '0;
    wb_o = '0;
    if (PORT == 0) begin
      wb_next_o.valid = next_valid && !next_pdst_fp && next_pdst_valid;
      wb_next_o.pdst = next_pdst;
      wb_o.valid = port_res.valid && port_res.to_int && now_pdst_valid;
      wb_o.pdst = port_res.tag.pdst;
      wb_o.data = port_res.data;
    end
    wr_o = wb_o;
    wr_o.valid = wb_o.valid && !res_killed;
    complete_o = '0;
    complete_o.valid = port_res.valid && !res_killed;
    complete_o.rob_idx = port_res.tag.rob_idx;
    complete_o.fflags = port_res.flags;
  end

  // ---------------------------------------------------------------------------
  // Status for the checker
  // ---------------------------------------------------------------------------
  assign ex_valid_o = ex_valid_q;
  assign ex_sel_o[0] = {ex_a_q.fsel, ex_a_q.sel};
  assign ex_sel_o[1] = {ex_b_q.fsel, ex_b_q.sel};
  assign ex_sel_o[2] = {ex_c_q.fsel, ex_c_q.sel};
  assign unit_res_valid_o = {res[2].valid, res[1].valid, res[0].valid};
  assign slot_now_valid_o = now_valid;
  assign slot_now_pdst_o = now_pdst;
  assign replay_drop_o = {ex_squash && ex_pair_q, ex_squash};
  assign fma_conflict_o = ws_due && fma_req.valid;

  // Issue fields this port does not read (memory, branch, queue-index and integer fields);
  // the slot class of the result register is the checker's; P7 has no integer write.
  (* unused *) logic unused_fields;
  assign unused_fields = ^{iss_uop, iss_tail, unused_ws_busy, now_pdst_fp, port_res.to_int};

endmodule
