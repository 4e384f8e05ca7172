// wh_lsu_pipe: AG and TR stages of the LSU's memory pipeline and the S+3 slot arbiter.
//
// Function: AG (S+2 for a load, the store's EX cycle) adds the immediate to the base (a
//   store tail brings its address), writes the LQ or SQ VA RAM, the store's page offset,
//   byte mask and data. The slot arbiter gives the single TR/WB slot to a new load, else
//   to the head engine's write-back, a store translation (oldest pending, else the new
//   store) or a load re-execution; a queue-side request that has waited STARVE_LIMIT
//   cycles takes the slot from a new load, which is bumped to the LQ (ld_resolve replay,
//   bank conflict, in its S+4). TR (S+3) sends the DTLB and D-cache requests and runs the
//   SQ forwarding search (wh_lsu_sq_search, outside) with the load's store-set prediction
//   (used only with store_set_en), compares the debug triggers (completing chains with the
//   op's execute matches) and registers the op and the fired action into WB. A store's
//   DTLB request is marked non-speculative when the store is the ROB head.
// Latency: AG -> TR -> WB one cycle each; TR outputs are combinational from the TR
//   register and the VA RAM outputs.
// Handshakes: none; kill and flush drop ops in every stage.
module wh_lsu_pipe (
  // Clock and synchronous reset
  input  logic                          clk,
  input  logic                          rst_n,
  // Load and store issue (AG)
  input  logic                          ld_valid,
  input  wh_core_pkg::exe_uop_t         ld_uop,
  input  wh_isa_pkg::xlen_t             ld_base,
  input  wh_lsu_pkg::ld_slot_t          ld_slot,
  input  logic                          st_valid,
  input  wh_core_pkg::exe_uop_t         st_uop,
  input  wh_isa_pkg::xlen_t             st_base,
  input  logic                          st_addr_computed,
  input  logic                          st_data_valid,
  input  wh_isa_pkg::xlen_t             st_data,
  // Kill, mask clear, flush, speculation enable
  input  logic                          kill_valid,
  input  wh_core_pkg::br_tag_t          kill_tag,
  input  wh_core_pkg::br_mask_t         mask_clear,
  input  logic                          flush,
  input  logic                          load_spec_en,
  // ROB head (a store translated at the head may have D set by its walk)
  input  logic                          head_valid,
  input  wh_core_pkg::rob_idx_t         head_idx,
  input  logic                          store_set_en,
  // Debug triggers (load and store address matches)
  input  wh_core_pkg::trig_cfg_t [wh_core_pkg::NUM_TRIGGERS-1:0] trig_cfg,
  // LQ: new load write and its SQ boundary
  output logic                          lq_ag_valid,
  output wh_lsu_pkg::qidx_t             lq_ag_idx,
  output wh_core_pkg::vaddr_t           lq_ag_vaddr,
  output wh_core_pkg::preg_t            lq_ag_pdst,
  output logic                          lq_ag_pdst_fp,
  output logic                          lq_ag_pdst_valid,
  output logic                          lq_ag_bumped,
  input  wh_lsu_pkg::qptr_t             lq_ag_sq_ptr,
  input  logic                          lq_ag_pred_valid,
  input  wh_lsu_pkg::qidx_t             lq_ag_pred_idx,
  input  wh_core_pkg::trig_hit_t        lq_ag_trig_exec,
  // LQ: re-execution
  input  logic                          rx_valid,
  input  wh_lsu_pkg::qidx_t             rx_idx,
  input  wh_core_pkg::rob_idx_t         rx_rob_idx,
  input  wh_core_pkg::br_mask_t         rx_br_mask,
  input  wh_core_pkg::mem_size_e        rx_size,
  input  logic                          rx_unsigned,
  input  wh_lsu_pkg::qptr_t             rx_sq_ptr,
  input  logic                          rx_pred_valid,
  input  wh_lsu_pkg::qidx_t             rx_pred_idx,
  input  wh_core_pkg::trig_hit_t        rx_trig_exec,
  output logic                          rx_grant,
  input  wh_core_pkg::vaddr_t           lq_tr_vaddr,
  input  wh_core_pkg::preg_t            lq_tr_pdst,
  input  logic                          lq_tr_pdst_fp,
  input  logic                          lq_tr_pdst_valid,
  // SQ: new store write, late data
  output logic                          sq_ag_valid,
  output wh_lsu_pkg::qidx_t             sq_ag_idx,
  output wh_core_pkg::vaddr_t           sq_ag_vaddr,
  output wh_core_pkg::preg_t            sq_ag_pdst,
  output logic                          sq_ag_pdst_valid,
  output wh_isa_pkg::xlen_t             sq_ag_data,
  output logic                          sq_ag_data_valid,
  output logic                          sq_ag_pending,
  input  wh_core_pkg::trig_hit_t        sq_ag_trig_exec,
  output logic                          late_valid,
  output wh_lsu_pkg::qidx_t             late_idx,
  output wh_isa_pkg::xlen_t             late_data,
  // SQ: pending translation
  input  logic                          ps_valid,
  input  wh_lsu_pkg::qidx_t             ps_idx,
  input  wh_core_pkg::rob_idx_t         ps_rob_idx,
  input  wh_core_pkg::br_mask_t         ps_br_mask,
  input  wh_core_pkg::mem_size_e        ps_size,
  input  wh_core_pkg::mem_op_e          ps_mem_op,
  input  logic                          ps_head_pass,
  input  wh_core_pkg::trig_hit_t        ps_trig_exec,
  output logic                          ps_grant,
  input  wh_core_pkg::vaddr_t           sq_tr_vaddr,
  input  wh_core_pkg::preg_t            sq_tr_pdst,
  input  logic                          sq_tr_pdst_valid,
  // Head engine write-back request
  input  logic                          hw_req,
  input  wh_core_pkg::preg_t            hw_pdst,
  input  logic                          hw_fp,
  input  wh_core_pkg::rob_idx_t         hw_rob_idx,
  input  logic                          hw_is_io,
  input  wh_lsu_pkg::qidx_t             hw_lq_idx,
  output logic                          hw_grant,
  // TR: forwarding search key and result
  output wh_lsu_pkg::qptr_t             srch_sq_ptr,
  output logic [wh_isa_pkg::PAGE_OFFSET_BITS-1:0] srch_addr,
  output wh_core_pkg::mem_size_e        srch_size,
  output logic                          srch_pred_valid,
  output wh_lsu_pkg::qidx_t             srch_pred_idx,
  input  wh_lsu_pkg::sq_fwd_t           srch_result,
  // TR: DTLB and D-cache requests
  output logic                          tlb_req_valid,
  output wh_core_pkg::vaddr_t           tlb_req_vaddr,
  output wh_core_pkg::tlb_access_e      tlb_req_access,
  output logic                          tlb_req_nonspec,
  output logic                          dc_req_valid,
  output wh_core_pkg::vaddr_t           dc_req_vaddr,
  output wh_core_pkg::mem_size_e        dc_req_size,
  // WB stage registers
  output logic                          wb_valid,
  output wh_lsu_pkg::wb_op_t            wb_op,
  output logic                          bump_valid,
  output wh_lsu_pkg::ld_slot_t          bump_slot,
  output wh_core_pkg::br_mask_t         bump_br_mask
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  function automatic logic killed_by(br_mask_t mask, logic kv, br_tag_t tag);
    return kv && mask[tag];
  endfunction

  // ---------------------------------------------------------------------------
  // AG: address generation
  // ---------------------------------------------------------------------------
  logic   ld_live;
  logic   st_live;
  vaddr_t ld_vaddr;
  vaddr_t st_vaddr;
  mem_op_e st_mem_op;

  assign ld_live  = ld_valid && !flush && !killed_by(ld_uop.br_mask, kill_valid, kill_tag);
  assign st_live  = st_valid && !flush && !killed_by(st_uop.br_mask, kill_valid, kill_tag);
  assign ld_vaddr = ld_base + {{32{ld_uop.imm[31]}}, ld_uop.imm};
  assign st_vaddr = st_addr_computed ? st_base : st_base + {{32{st_uop.imm[31]}}, st_uop.imm};
  assign st_mem_op = (st_uop.fu == FU_AMO) ? st_uop.op.mem : MEM_STORE;

  // ---------------------------------------------------------------------------
  // Slot arbiter
  // ---------------------------------------------------------------------------
  localparam int unsigned STARVE_BITS = $clog2(STARVE_LIMIT + 1);

  logic [STARVE_BITS-1:0] starve_q;
  logic side_req;
  logic g_side;
  logic g_l;
  logic g_h;
  logic g_t;
  logic g_r;
  logic g_ps;
  logic g_st;
  logic bumped;

  assign side_req = hw_req || ps_valid || st_live || rx_valid;
  assign g_side   = side_req && !flush && (!ld_live || (starve_q == STARVE_BITS'(STARVE_LIMIT)));
  assign g_l      = ld_live && !g_side;
  assign g_h      = g_side && hw_req;
  assign g_t      = g_side && !hw_req && (ps_valid || st_live);
  assign g_r      = g_side && !hw_req && !(ps_valid || st_live) && rx_valid;
  assign g_ps     = g_t && ps_valid;
  assign g_st     = g_t && !ps_valid;
  assign bumped   = ld_live && g_side;

  assign rx_grant   = g_r;
  assign ps_grant   = g_ps;
  assign hw_grant   = g_h;

  always_ff @(posedge clk) begin : p_starve
    if (!rst_n) begin
      starve_q <= '0;
    end else if (flush || g_side || !side_req) begin
      starve_q <= '0;
    end else if (starve_q != STARVE_BITS'(STARVE_LIMIT)) begin
      starve_q <= starve_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AG writes into the queues
  // ---------------------------------------------------------------------------
  assign lq_ag_valid      = ld_live;
  assign lq_ag_idx        = ld_uop.lq_idx;
  assign lq_ag_vaddr      = ld_vaddr;
  assign lq_ag_pdst       = ld_uop.pdst;
  assign lq_ag_pdst_fp    = ld_uop.pdst_fp;
  assign lq_ag_pdst_valid = ld_uop.pdst_valid;
  assign lq_ag_bumped     = bumped;

  assign sq_ag_valid      = st_live;
  assign sq_ag_idx        = st_uop.sq_idx;
  assign sq_ag_vaddr      = st_vaddr;
  assign sq_ag_pdst       = st_uop.pdst;
  assign sq_ag_pdst_valid = st_uop.pdst_valid;
  assign sq_ag_data       = st_data;
  assign sq_ag_data_valid = st_data_valid;
  assign sq_ag_pending    = st_live && !g_st;

  // Data of a store sent without it arrives in the next cycle
  logic       late_q;
  qidx_t      late_idx_q;
  logic [2:0] late_off_q;
  br_mask_t   late_mask_q;

  always_ff @(posedge clk) begin : p_late_ctrl
    if (!rst_n) begin
      late_q <= 1'b0;
    end else begin
      late_q <= st_live && !st_data_valid;
    end
  end

  always_ff @(posedge clk) begin : p_late_data
    if (st_live && !st_data_valid) begin
      late_idx_q  <= st_uop.sq_idx;
      late_off_q  <= st_vaddr[2:0];
      late_mask_q <= st_uop.br_mask & ~mask_clear;
    end
  end

  assign late_valid = late_q && st_data_valid && !st_valid && !flush &&
      !killed_by(late_mask_q, kill_valid, kill_tag);
  assign late_idx   = late_idx_q;
  assign late_data  = to_lanes(st_data, late_off_q);

  // ---------------------------------------------------------------------------
  // TR register
  // ---------------------------------------------------------------------------
  lsu_op_t tr_d;
  lsu_op_t tr_q;
  logic    tr_valid_d;
  logic    tr_valid_q;

  always_comb begin : p_tr_next
    tr_d = '0;
    if (g_l) begin
      tr_d.kind        = OP_LOAD;
      tr_d.vaddr       = ld_vaddr;
      tr_d.spec        = load_spec_en;
      tr_d.slot        = ld_slot;
      tr_d.lq_idx      = ld_uop.lq_idx;
      tr_d.sq_idx      = ld_uop.sq_idx;
      tr_d.sq_ptr      = lq_ag_sq_ptr;
      tr_d.rob_idx     = ld_uop.rob_idx;
      tr_d.br_mask     = ld_uop.br_mask;
      tr_d.size        = ld_uop.mem_size;
      tr_d.is_unsigned = ld_uop.mem_unsigned;
      tr_d.mem_op      = MEM_LOAD;
      tr_d.pdst        = ld_uop.pdst;
      tr_d.pdst_valid  = ld_uop.pdst_valid;
      tr_d.fp          = ld_uop.pdst_fp;
      tr_d.pred_valid  = lq_ag_pred_valid;
      tr_d.pred_idx    = lq_ag_pred_idx;
      tr_d.trig_exec   = lq_ag_trig_exec;
    end else if (g_h) begin
      tr_d.kind       = OP_HEADWB;
      tr_d.lq_idx     = hw_lq_idx;
      tr_d.rob_idx    = hw_rob_idx;
      tr_d.mem_op     = MEM_LOAD;
      tr_d.pdst       = hw_pdst;
      tr_d.pdst_valid = 1'b1;
      tr_d.fp         = hw_fp;
      tr_d.head_pass  = hw_is_io;
    end else if (g_ps) begin
      tr_d.kind          = OP_STORE;
      tr_d.addr_from_ram = 1'b1;
      tr_d.sq_idx        = ps_idx;
      tr_d.rob_idx       = ps_rob_idx;
      tr_d.br_mask       = ps_br_mask;
      tr_d.size          = ps_size;
      tr_d.mem_op        = ps_mem_op;
      tr_d.head_pass     = ps_head_pass;
      tr_d.trig_exec     = ps_trig_exec;
    end else if (g_st) begin
      tr_d.kind       = OP_STORE;
      tr_d.vaddr      = st_vaddr;
      tr_d.sq_idx     = st_uop.sq_idx;
      tr_d.rob_idx    = st_uop.rob_idx;
      tr_d.br_mask    = st_uop.br_mask;
      tr_d.size       = st_uop.mem_size;
      tr_d.mem_op     = st_mem_op;
      tr_d.pdst       = st_uop.pdst;
      tr_d.pdst_valid = st_uop.pdst_valid;
      tr_d.trig_exec  = sq_ag_trig_exec;
    end else begin
      tr_d.kind          = OP_LOAD;
      tr_d.addr_from_ram = 1'b1;
      tr_d.lq_idx        = rx_idx;
      tr_d.sq_ptr        = rx_sq_ptr;
      tr_d.rob_idx       = rx_rob_idx;
      tr_d.br_mask       = rx_br_mask;
      tr_d.size          = rx_size;
      tr_d.is_unsigned   = rx_unsigned;
      tr_d.mem_op        = MEM_LOAD;
      tr_d.pred_valid    = rx_pred_valid;
      tr_d.pred_idx      = rx_pred_idx;
      tr_d.trig_exec     = rx_trig_exec;
    end
    tr_d.br_mask = tr_d.br_mask & ~mask_clear;
  end

  // The op granted in AG enters TR unless this cycle's kill removes it
  always_comb begin : p_tr_valid
    logic mask_kill;
    mask_kill = 1'b0;
    if (g_l) mask_kill = killed_by(ld_uop.br_mask, kill_valid, kill_tag);
    else if (g_ps) mask_kill = killed_by(ps_br_mask, kill_valid, kill_tag);
    else if (g_st) mask_kill = killed_by(st_uop.br_mask, kill_valid, kill_tag);
    else if (g_r) mask_kill = killed_by(rx_br_mask, kill_valid, kill_tag);
    tr_valid_d = (g_l || g_side) && !flush && !mask_kill;
  end

  // Bumped new load: its ld_resolve is due in its S+4
  logic     bump_tr_q;
  ld_slot_t bump_tr_slot_q;
  br_mask_t bump_tr_mask_q;
  logic     bump_wb_q;
  ld_slot_t bump_wb_slot_q;
  br_mask_t bump_wb_mask_q;

  // ---------------------------------------------------------------------------
  // TR stage
  // ---------------------------------------------------------------------------
  vaddr_t tr_vaddr;
  preg_t  tr_pdst;
  logic   tr_pdst_fp;
  logic   tr_pdst_valid;
  logic   tr_live;
  logic   tr_mis;
  logic   tr_is_mem;

  always_comb begin : p_tr_operands
    tr_vaddr      = tr_q.vaddr;
    tr_pdst       = tr_q.pdst;
    tr_pdst_fp    = tr_q.fp;
    tr_pdst_valid = tr_q.pdst_valid;
    if (tr_q.addr_from_ram && tr_q.kind == OP_LOAD) begin
      tr_vaddr      = lq_tr_vaddr;
      tr_pdst       = lq_tr_pdst;
      tr_pdst_fp    = lq_tr_pdst_fp;
      tr_pdst_valid = lq_tr_pdst_valid;
    end else if (tr_q.addr_from_ram) begin
      // A store-pipeline op with a destination (SC, AMO) writes an integer register
      tr_vaddr      = sq_tr_vaddr;
      tr_pdst       = sq_tr_pdst;
      tr_pdst_fp    = 1'b0;
      tr_pdst_valid = sq_tr_pdst_valid;
    end
  end

  assign tr_live   = tr_valid_q && !flush && !killed_by(tr_q.br_mask, kill_valid, kill_tag);
  assign tr_is_mem = (tr_q.kind != OP_HEADWB);
  assign tr_mis    = tr_is_mem && is_misaligned(tr_q.size, tr_vaddr[2:0]);

  // Load and store triggers compare the virtual address before translation (LR is a load;
  // SC a store; an AMO both); a chain of an execute and a load or store trigger is
  // completed with the execute matches of the instruction's PC from decode. The fired
  // action is registered into WB, which cancels the access (its DTLB miss and its D-cache
  // miss) like any other WB kill, so that no compare is on the DTLB or D-cache request
  // valids: the access reads the DTLB (a load also the cache) but makes no page walk, no
  // refill and no I/O access.
  logic tr_amo;
  logic tr_as_load;
  logic tr_as_store;
  wh_core_pkg::trig_hit_t tr_trig_acc;
  wh_core_pkg::trig_action_e tr_trig;

  assign tr_amo = tr_q.mem_op inside {MEM_AMO_SWAP, MEM_AMO_ADD, MEM_AMO_XOR, MEM_AMO_AND,
                                      MEM_AMO_OR, MEM_AMO_MIN, MEM_AMO_MAX, MEM_AMO_MINU,
                                      MEM_AMO_MAXU};
  assign tr_as_load = (tr_q.kind == OP_LOAD) ||
      (tr_q.kind == OP_STORE && (tr_q.mem_op == MEM_LR || tr_amo));
  assign tr_as_store = (tr_q.kind == OP_STORE) && (tr_q.mem_op != MEM_LR);
  assign tr_trig_acc = wh_core_pkg::trig_access_hits(
      trig_cfg, wh_core_pkg::trig_compare(trig_cfg, tr_vaddr), tr_as_load, tr_as_store);
  assign tr_trig = tr_is_mem ? wh_core_pkg::trig_action(
      trig_cfg, wh_core_pkg::trig_fire_access(trig_cfg, tr_trig_acc, tr_q.trig_exec)) :
      wh_core_pkg::TRIG_NONE;

  assign tlb_req_valid  = tr_live && tr_is_mem && !tr_mis;
  assign tlb_req_vaddr  = tr_vaddr;
  assign tlb_req_access = (tr_q.kind == OP_LOAD || tr_q.mem_op == MEM_LR) ? TLB_LOAD : TLB_STORE;
  // A store at the ROB head can no longer be squashed by a branch or an older exception
  assign tlb_req_nonspec = (tr_q.kind == OP_STORE) && head_valid && (head_idx == tr_q.rob_idx);

  assign srch_sq_ptr = tr_q.sq_ptr;
  assign srch_addr   = tr_vaddr[PAGE_OFFSET_BITS-1:0];
  assign srch_size   = tr_q.size;
  assign srch_pred_valid = tr_q.pred_valid && store_set_en && (tr_q.kind == OP_LOAD);
  assign srch_pred_idx   = tr_q.pred_idx;

  // A load held by the predictor is stopped in WB by s4_kill (no MSHR is allocated for it)
  assign dc_req_valid = tr_live && (tr_q.kind == OP_LOAD) && !tr_mis;
  assign dc_req_vaddr = tr_vaddr;
  assign dc_req_size  = tr_q.size;

  wb_op_t wb_d;

  always_comb begin : p_wb_next
    wb_d                = '0;
    wb_d.op             = tr_q;
    wb_d.op.vaddr       = tr_vaddr;
    wb_d.op.pdst        = tr_pdst;
    wb_d.op.pdst_valid  = tr_pdst_valid;
    wb_d.op.fp          = tr_pdst_fp;
    wb_d.op.br_mask     = tr_q.br_mask & ~mask_clear;
    wb_d.misaligned     = tr_mis;
    wb_d.trig           = tr_trig;
    wb_d.dc_req         = dc_req_valid;
    wb_d.fwd            = srch_result;
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------
  wb_op_t wb_q;
  logic   wb_valid_q;

  always_ff @(posedge clk) begin : p_stage_ctrl
    if (!rst_n) begin
      tr_valid_q <= 1'b0;
      wb_valid_q <= 1'b0;
      bump_tr_q  <= 1'b0;
      bump_wb_q  <= 1'b0;
    end else begin
      tr_valid_q <= tr_valid_d;
      wb_valid_q <= tr_live;
      bump_tr_q  <= bumped && load_spec_en &&
          !killed_by(ld_uop.br_mask, kill_valid, kill_tag);
      bump_wb_q  <= bump_tr_q && !flush && !killed_by(bump_tr_mask_q, kill_valid, kill_tag);
    end
  end

  always_ff @(posedge clk) begin : p_stage_data
    if (tr_valid_d) begin
      tr_q <= tr_d;
    end
    if (tr_live) begin
      wb_q <= wb_d;
    end
    if (bumped) begin
      bump_tr_slot_q <= ld_slot;
      bump_tr_mask_q <= ld_uop.br_mask & ~mask_clear;
    end
    if (bump_tr_q) begin
      bump_wb_slot_q <= bump_tr_slot_q;
      bump_wb_mask_q <= bump_tr_mask_q & ~mask_clear;
    end
  end

  assign wb_valid     = wb_valid_q;
  assign wb_op        = wb_q;
  assign bump_valid   = bump_wb_q;
  assign bump_slot    = bump_wb_slot_q;
  assign bump_br_mask = bump_wb_mask_q;

endmodule
