// wh_lsu_lq: load queue of the LSU.
//
// Function: one entry per load, allocated at DS in program order (index from rename),
//   freed at commit, by a branch kill (tail restored to the oldest killed entry) or by a
//   flush. Each entry records the SQ position of the first younger store, its state
//   (issue, wait, ready, done, head), its wait cause, the store-set prediction (written
//   two cycles after DS) and, once it has produced data, the physical doubleword, byte
//   mask and forwarding source for the ordering check. Waiting entries become ready on the
//   D-cache refill of their MSHR, any refill, a walk, the address of the predicted store or
//   the free of the SQ entry they could not forward from. The oldest ready entry is offered
//   to the S+3 slot arbiter for a re-execution; its address and destination (register and
//   class: an FP load writes the FP file) are read from the VA RAM (registered read) into
//   TR.
// Latency: allocation in cycle c is visible from c+1; free_count registered; the VA RAM
//   word read for a grant in c is at tr_* in c+1.
// Handshakes: none (allocation within free_count is the dispatcher's rule).
module wh_lsu_lq #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  // Derived sizes, not to be overridden
  localparam int unsigned N = CFG.lq_entries,
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned IB = $clog2(N)
) (
  // Clock and synchronous reset
  input  logic                                   clk,
  input  logic                                   rst_n,
  // Allocation (DS), gated by the top with kill and flush
  input  logic                  [W-1:0]          alloc_valid,
  input  wh_core_pkg::lsq_alloc_t [W-1:0]        alloc_entry,
  input  wh_lsu_pkg::qptr_t                      sq_tail,
  output wh_lsu_pkg::qidx_t                      lq_tail,
  output logic [wh_lsu_pkg::QIDX_BITS:0]         free_count,
  // Commit slots
  input  wh_core_pkg::commit_slot_t [W-1:0]      commit_slot,
  // Branch kill, correct resolutions, flush
  input  logic                                   kill_valid,
  input  wh_core_pkg::br_tag_t                   kill_tag,
  input  wh_core_pkg::br_mask_t                  mask_clear,
  input  logic                                   flush,
  // AG: a live load from the scheduler
  input  logic                                   ag_valid,
  input  wh_lsu_pkg::qidx_t                      ag_idx,
  input  wh_core_pkg::vaddr_t                    ag_vaddr,
  input  wh_core_pkg::preg_t                     ag_pdst,
  input  logic                                   ag_pdst_fp,
  input  logic                                   ag_pdst_valid,
  input  logic                                   ag_bumped,
  output wh_lsu_pkg::qptr_t                      ag_sq_ptr,
  output logic                                   ag_pred_valid,
  output wh_lsu_pkg::qidx_t                      ag_pred_idx,
  output wh_core_pkg::trig_hit_t                 ag_trig_exec,
  // Re-execution select (AG) and the selected entry's VA RAM word (TR)
  output logic                                   rx_valid,
  output wh_lsu_pkg::qidx_t                      rx_idx,
  output wh_core_pkg::rob_idx_t                  rx_rob_idx,
  output wh_core_pkg::br_mask_t                  rx_br_mask,
  output wh_core_pkg::mem_size_e                 rx_size,
  output logic                                   rx_unsigned,
  output wh_lsu_pkg::qptr_t                      rx_sq_ptr,
  output logic                                   rx_pred_valid,
  output wh_lsu_pkg::qidx_t                      rx_pred_idx,
  output wh_core_pkg::trig_hit_t                 rx_trig_exec,
  input  logic                                   rx_grant,
  output wh_core_pkg::vaddr_t                    tr_vaddr,
  output wh_core_pkg::preg_t                     tr_pdst,
  output logic                                   tr_pdst_fp,
  output logic                                   tr_pdst_valid,
  // Store-set prediction of the loads of a group (two cycles after DS)
  input  logic                  [W-1:0]          pred_wr,
  input  wh_lsu_pkg::qidx_t                      pred_lq_idx      [W],
  input  logic                  [W-1:0]          pred_valid,
  input  wh_lsu_pkg::qidx_t                      pred_sq_idx      [W],
  // WB result of a load
  input  wh_lsu_pkg::lq_upd_t                    wb_upd,
  // Wake-up events
  input  logic                                   refill_valid,
  input  wh_core_pkg::mshr_idx_t                 refill_mshr,
  input  logic                                   walk_done,
  input  logic                                   sq_free_valid,
  input  wh_lsu_pkg::qidx_t                      sq_free_idx,
  input  logic [CFG.sq_entries-1:0]              sq_unknown,
  // Head engine: the LQ head entry waiting for the ROB head, and its trigger
  output logic                                   head_io_wait,
  output wh_core_pkg::rob_idx_t                  head_rob_idx,
  input  logic                                   head_trigger,
  // Ordering check: entry fields and this cycle's kill
  output logic [$clog2(CFG.lq_entries)-1:0]      head,
  output logic                  [N-1:0]          e_valid,
  output logic                  [N-1:0]          e_killed,
  output logic                  [N-1:0]          e_has_data,
  output logic                  [N-1:0]          e_fwd,
  output wh_lsu_pkg::qptr_t                      e_fwd_ptr        [N],
  output wh_lsu_pkg::qptr_t                      e_sq_ptr         [N],
  output wh_lsu_pkg::ppn_t                       e_ppn            [N],
  output wh_lsu_pkg::dw_off_t                    e_off            [N],
  output logic                  [7:0]            e_mask           [N],
  output wh_core_pkg::rob_idx_t                  e_rob_idx        [N],
  output logic [$clog2(CFG.ssit_entries)-1:0]    e_ssit_idx       [N]
);

  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  localparam logic [N-1:0] ONE_N = {{(N - 1) {1'b0}}, 1'b1};

  localparam int unsigned RAM_BITS = $bits(vaddr_t) + $bits(preg_t) + 2;
  localparam logic [QIDX_BITS:0] NPTR = (QIDX_BITS + 1)'(N);
  localparam int unsigned SB = $clog2(CFG.sq_entries);
  localparam int unsigned TB = $clog2(CFG.ssit_entries);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_lsu_lq: unsupported configuration record");
  end
  if (N < 2 * W || N > wh_cfg_pkg::MAX_LQ_ENTRIES) begin : g_check_n
    $fatal(1, "wh_lsu_lq: lq_entries must be between 2 * decode_width and 32");
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic      [N-1:0] valid_q;
  lq_state_e         state_q    [N];
  lq_wait_e          cause_q    [N];
  qidx_t             wait_idx_q [N];
  rob_idx_t          rob_q      [N];
  trig_hit_t         trig_q     [N];  // execute trigger matches of the load's PC
  br_mask_t          mask_q     [N];
  mem_size_e         size_q     [N];
  logic              uns_q      [N];
  qptr_t             sqp_q      [N];
  logic      [N-1:0] pred_q;
  qidx_t             pred_idx_q [N];
  logic [TB-1:0]     ssit_q     [N];
  logic      [N-1:0] data_q;
  logic      [N-1:0] fwd_q;
  qptr_t             fwd_ptr_q  [N];
  ppn_t              ppn_q      [N];
  dw_off_t           off_q      [N];
  logic      [7:0]   bmask_q    [N];
  qptr_t             head_q;
  qptr_t             tail_q;
  logic [QIDX_BITS:0] free_q;

  logic      [N-1:0] valid_d;
  logic      [N-1:0] pred_d;
  logic      [N-1:0] data_d;
  logic      [N-1:0] fwd_d;
  lq_state_e         state_d    [N];
  lq_wait_e          cause_d    [N];
  br_mask_t          mask_d     [N];
  qptr_t             head_d;
  qptr_t             tail_d;

  assign lq_tail    = tail_q.idx;
  assign free_count = free_q;

  // ---------------------------------------------------------------------------
  // Allocation decode: slot k writes entry alloc_entry[k].lq_idx
  // ---------------------------------------------------------------------------
  logic [N-1:0] alloc_hit;
  logic [2:0]   alloc_slot [N];
  logic [2:0]   n_alloc;

  always_comb begin : p_alloc_decode
    n_alloc = '0;
    for (int unsigned e = 0; e < N; e++) begin
      alloc_hit[e]  = 1'b0;
      alloc_slot[e] = '0;
    end
    for (int unsigned k = 0; k < W; k++) begin
      if (alloc_valid[k] && alloc_entry[k].is_load) begin
        n_alloc = n_alloc + 3'd1;
        for (int unsigned e = 0; e < N; e++) begin
          if (alloc_entry[k].lq_idx == QIDX_BITS'(e)) begin
            alloc_hit[e]  = 1'b1;
            alloc_slot[e] = 3'(k);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Commit decode: retiring loads free their entries
  // ---------------------------------------------------------------------------
  logic [N-1:0] commit_free;
  logic [2:0]   n_commit;

  always_comb begin : p_commit_decode
    commit_free = '0;
    n_commit    = '0;
    for (int unsigned i = 0; i < W; i++) begin
      if (commit_slot[i].valid && commit_slot[i].is_load) begin
        n_commit = n_commit + 3'd1;
        commit_free[commit_slot[i].lq_idx[IB-1:0]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Branch kill: killed entries are the youngest; the new tail is the killed entry whose
  // predecessor is not killed (or the head entry itself)
  // ---------------------------------------------------------------------------
  logic  [N-1:0] killed;
  logic  [N-1:0] kill_boundary;
  logic          kill_any;
  qidx_t         kill_first;

  for (genvar e = 0; e < N; e++) begin : g_kill
    localparam int unsigned EU = e;
    localparam int unsigned PREV = (e == 0) ? N - 1 : e - 1;
    assign killed[e] = kill_valid && valid_q[e] && mask_q[e][kill_tag];
    assign kill_boundary[e] = killed[e] && ((head_q.idx == QIDX_BITS'(EU)) || !killed[PREV]);
  end

  logic [31:0] kill_boundary32;

  always_comb begin : p_kill_widen
    kill_boundary32       = '0;
    kill_boundary32[N-1:0] = kill_boundary;
  end

  assign kill_any   = (kill_boundary != '0);
  assign kill_first = onehot_index(kill_boundary32);

  // ---------------------------------------------------------------------------
  // Wake-up conditions of waiting entries
  // ---------------------------------------------------------------------------
  function automatic logic wake_now(lq_wait_e cause, qidx_t widx);
    case (cause)
      WAIT_REFILL: return refill_valid && (widx[MSHR_IDX_BITS-1:0] == refill_mshr);
      WAIT_MSHR:   return refill_valid;
      WAIT_WALK:   return walk_done;
      WAIT_STSET:  return !sq_unknown[widx[SB-1:0]];
      WAIT_SQFREE: return sq_free_valid && (widx == sq_free_idx);
      WAIT_IOHEAD: return 1'b0;
      default:     return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------
  always_comb begin : p_entry_next
    for (int unsigned e = 0; e < N; e++) begin
      valid_d[e]    = valid_q[e];
      pred_d[e]     = pred_q[e];
      data_d[e]     = data_q[e];
      fwd_d[e]      = fwd_q[e];
      state_d[e]    = state_q[e];
      cause_d[e]    = cause_q[e];
      mask_d[e]     = mask_q[e] & ~mask_clear;
      // Waiting entries whose condition holds
      if (state_q[e] == LQ_WAIT && wake_now(cause_q[e], wait_idx_q[e])) begin
        state_d[e] = LQ_READY;
      end
      if (head_trigger && head_q.idx == QIDX_BITS'(e)) begin
        state_d[e] = LQ_READY;
      end
      // A new load that lost the S+3 slot re-executes from the queue
      if (ag_valid && ag_bumped && ag_idx == QIDX_BITS'(e)) begin
        state_d[e] = LQ_READY;
      end
      if (rx_grant && rx_idx == QIDX_BITS'(e)) begin
        state_d[e] = LQ_ISSUE;
      end
      // WB result; a wait whose event is in this very cycle is ready at once
      if (wb_upd.valid && wb_upd.idx == QIDX_BITS'(e)) begin
        state_d[e]    = wb_upd.state;
        cause_d[e]    = wb_upd.cause;
        data_d[e]     = wb_upd.has_data;
        fwd_d[e]      = wb_upd.fwd;
        if (wb_upd.state == LQ_WAIT && wake_now(wb_upd.cause, wb_upd.wait_idx)) begin
          state_d[e] = LQ_READY;
        end
      end
      for (int unsigned k = 0; k < W; k++) begin
        if (pred_wr[k] && pred_lq_idx[k] == QIDX_BITS'(e)) begin
          pred_d[e] = pred_valid[k];
        end
      end
      if (commit_free[e] || killed[e] || flush) begin
        valid_d[e] = 1'b0;
      end
      if (alloc_hit[e]) begin
        valid_d[e] = 1'b1;
        pred_d[e]  = 1'b0;
        data_d[e]  = 1'b0;
        fwd_d[e]   = 1'b0;
        state_d[e] = LQ_ISSUE;
        // Dispatch writes the mask without the bits of this cycle's correct resolutions, so
        // it is taken as written (this cycle's mask clear is not applied to it)
        mask_d[e]  = alloc_entry[alloc_slot[e]].br_mask;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and free count
  // ---------------------------------------------------------------------------
  always_comb begin : p_pointers
    head_d = qptr_add(head_q, n_commit, NPTR);
    if (flush) begin
      tail_d = head_d;
    end else if (kill_any) begin
      tail_d = qptr_of(kill_first, head_q);
    end else begin
      tail_d = qptr_add(tail_q, n_alloc, NPTR);
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin : p_ctrl_regs
    if (!rst_n) begin
      valid_q <= '0;
      pred_q  <= '0;
      data_q  <= '0;
      fwd_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      free_q  <= NPTR;
      for (int unsigned e = 0; e < N; e++) begin
        state_q[e] <= LQ_ISSUE;
        cause_q[e] <= WAIT_REFILL;
        mask_q[e]  <= '0;
      end
    end else begin
      valid_q <= valid_d;
      pred_q  <= pred_d;
      data_q  <= data_d;
      fwd_q   <= fwd_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      free_q  <= NPTR - qptr_count(tail_d, head_d, NPTR);
      for (int unsigned e = 0; e < N; e++) begin
        state_q[e] <= state_d[e];
        cause_q[e] <= cause_d[e];
        mask_q[e]  <= mask_d[e];
      end
    end
  end

  // Payload written at allocation, and the wait index with the WB result
  always_ff @(posedge clk) begin : p_payload_regs
    for (int unsigned e = 0; e < N; e++) begin
      if (wb_upd.valid && wb_upd.idx == QIDX_BITS'(e)) begin
        wait_idx_q[e] <= wb_upd.wait_idx;
      end
      // Ordering-check record of a load that produced data
      if (wb_upd.valid && wb_upd.has_data && wb_upd.idx == QIDX_BITS'(e)) begin
        fwd_ptr_q[e] <= wb_upd.fwd_ptr;
        ppn_q[e]     <= wb_upd.ppn;
        off_q[e]     <= wb_upd.off;
        bmask_q[e]   <= wb_upd.mask;
      end
      for (int unsigned k = 0; k < W; k++) begin
        if (pred_wr[k] && pred_valid[k] && pred_lq_idx[k] == QIDX_BITS'(e)) begin
          pred_idx_q[e] <= pred_sq_idx[k];
        end
      end
      if (alloc_hit[e]) begin
        rob_q[e]  <= alloc_entry[alloc_slot[e]].rob_idx;
        trig_q[e] <= alloc_entry[alloc_slot[e]].trig_exec;
        size_q[e] <= alloc_entry[alloc_slot[e]].mem_size;
        uns_q[e]  <= alloc_entry[alloc_slot[e]].mem_unsigned;
        sqp_q[e]  <= qptr_of(alloc_entry[alloc_slot[e]].sq_idx, sq_tail);
        ssit_q[e] <= TB'(ssit_hash(alloc_entry[alloc_slot[e]].ssp_pc, TB));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads: the new load's SQ boundary, the re-execution select, the head entry
  // ---------------------------------------------------------------------------
  assign ag_sq_ptr     = sqp_q[ag_idx[IB-1:0]];
  assign ag_pred_valid = pred_q[ag_idx[IB-1:0]];
  assign ag_pred_idx   = pred_idx_q[ag_idx[IB-1:0]];
  assign ag_trig_exec  = trig_q[ag_idx[IB-1:0]];

  logic [N-1:0] ready;
  logic [N-1:0] ready_upper;
  logic [N-1:0] rx_onehot;
  logic [31:0]  rx_onehot32;

  for (genvar e = 0; e < N; e++) begin : g_ready
    assign ready[e] = valid_q[e] && (state_q[e] == LQ_READY);
  end

  // Oldest ready entry: lowest index at or above the head index (a thermometer mask of the
  // head index), else the lowest overall; lowest set bit by v & ~(v - 1)
  always_comb begin : p_rx_select
    ready_upper = ready & ~((ONE_N << head_q.idx[IB-1:0]) - ONE_N);
    rx_onehot = (ready_upper != '0) ? (ready_upper & ~(ready_upper - ONE_N)) :
                                      (ready & ~(ready - ONE_N));
    rx_onehot32        = '0;
    rx_onehot32[N-1:0] = rx_onehot;
  end

  logic [IB-1:0] rx_sel;
  assign rx_idx      = onehot_index(rx_onehot32);
  assign rx_sel      = rx_idx[IB-1:0];
  assign rx_valid    = (ready != '0);
  assign rx_rob_idx  = rob_q[rx_sel];
  assign rx_trig_exec = trig_q[rx_sel];
  assign rx_br_mask  = mask_q[rx_sel];
  assign rx_size     = size_q[rx_sel];
  assign rx_unsigned = uns_q[rx_sel];
  assign rx_sq_ptr   = sqp_q[rx_sel];
  assign rx_pred_valid = pred_q[rx_sel];
  assign rx_pred_idx   = pred_idx_q[rx_sel];

  assign head_io_wait = valid_q[head_q.idx[IB-1:0]] &&
      (state_q[head_q.idx[IB-1:0]] == LQ_WAIT) && (cause_q[head_q.idx[IB-1:0]] == WAIT_IOHEAD);
  assign head_rob_idx = rob_q[head_q.idx[IB-1:0]];

  // ---------------------------------------------------------------------------
  // Entry fields for the ordering check
  // ---------------------------------------------------------------------------
  assign head = head_q.idx[IB-1:0];

  for (genvar e = 0; e < N; e++) begin : g_view
    assign e_valid[e]    = valid_q[e];
    assign e_killed[e]   = killed[e];
    assign e_has_data[e] = data_q[e];
    assign e_fwd[e]      = fwd_q[e];
    assign e_fwd_ptr[e]  = fwd_ptr_q[e];
    assign e_sq_ptr[e]   = sqp_q[e];
    assign e_ppn[e]      = ppn_q[e];
    assign e_off[e]      = off_q[e];
    assign e_mask[e]     = bmask_q[e];
    assign e_rob_idx[e]  = rob_q[e];
    assign e_ssit_idx[e] = ssit_q[e];
  end

  // ---------------------------------------------------------------------------
  // VA RAM: address and destination (register and class), written when the load arrives
  // in AG
  // ---------------------------------------------------------------------------
  logic [RAM_BITS-1:0] ram_rdata;

  wh_ram_1r1w #(
      .WIDTH  (RAM_BITS),
      .DEPTH  (N),
      // The load and store queues stay in flops (architecture: searched structures)
      .STORAGE(wh_ram_macro_pkg::RAM_STORAGE_FLOPS)
  ) u_va_ram (
      .clk    (clk),
      .rd_en  (rx_grant),
      .rd_addr(rx_sel),
      .rd_data(ram_rdata),
      .wr_en  (ag_valid),
      .wr_addr(ag_idx[IB-1:0]),
      .wr_data({ag_vaddr, ag_pdst, ag_pdst_fp, ag_pdst_valid})
  );

  assign {tr_vaddr, tr_pdst, tr_pdst_fp, tr_pdst_valid} = ram_rdata;

endmodule
