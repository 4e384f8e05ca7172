// wh_lsu_sq: store queue of the LSU.
//
// Function: one entry per store, LR, SC or AMO, allocated at DS in program order, committed
//   by the ROB, freed at the head once committed and drained (one a cycle), or by a branch
//   kill (uncommitted entries; tail restored) or a flush (every uncommitted entry). AG
//   writes the page offset, byte mask, data in its lanes and the VA RAM word; WB writes the
//   physical page, the I/O mark or a fault. A store that did not get the S+3 slot, or
//   waits for a walk, or is re-translated for the head engine, or was in dirty wait (D
//   clear, translated again once it is the ROB head), is offered to the slot arbiter (oldest
//   first). Entry fields are exported for the forwarding search, the
//   store-set wait (entries without a known address), the drain (at its pointer), the head
//   engine (at the commit pointer) and the ordering check (the SSIT index of the store in
//   WB).
// Latency: every write in cycle c is visible from c+1; free_count and sq_empty are
//   registered.
// Handshakes: none.
module wh_lsu_sq #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  // Derived sizes, not to be overridden
  localparam int unsigned N = CFG.sq_entries,
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned IB = $clog2(N)
) (
  // Clock and synchronous reset
  input  logic                                 clk,
  input  logic                                 rst_n,
  // Allocation (DS), gated by the top with kill and flush
  input  logic                  [W-1:0]        alloc_valid,
  input  wh_core_pkg::lsq_alloc_t [W-1:0]      alloc_entry,
  // Pointers, counts
  output wh_lsu_pkg::qptr_t                    sq_head,
  output wh_lsu_pkg::qptr_t                    sq_commit,
  output wh_lsu_pkg::qptr_t                    sq_tail,
  output logic [wh_lsu_pkg::QIDX_BITS:0]       free_count,
  output logic                                 sq_empty,
  output logic                                 older_drained,
  // Commit slots
  input  wh_core_pkg::commit_slot_t [W-1:0]    commit_slot,
  // Branch kill, correct resolutions, flush
  input  logic                                 kill_valid,
  input  wh_core_pkg::br_tag_t                 kill_tag,
  input  wh_core_pkg::br_mask_t                mask_clear,
  input  logic                                 flush,
  output logic [CFG.sq_entries-1:0]            killed_o,    // entries the kill removes
  // AG: a live store from the scheduler
  input  logic                                 ag_valid,
  input  wh_lsu_pkg::qidx_t                    ag_idx,
  input  wh_core_pkg::vaddr_t                  ag_vaddr,
  input  wh_core_pkg::preg_t                   ag_pdst,
  input  logic                                 ag_pdst_valid,
  input  wh_isa_pkg::xlen_t                    ag_data,
  input  logic                                 ag_data_valid,
  input  logic                                 ag_pending,
  output wh_core_pkg::trig_hit_t               ag_trig_exec,
  // Data of a store sent without it, one cycle later
  input  logic                                 late_valid,
  input  wh_lsu_pkg::qidx_t                    late_idx,
  input  wh_isa_pkg::xlen_t                    late_data,
  // Pending translation select (AG) and the selected entry's VA RAM word (TR)
  output logic                                 ps_valid,
  output wh_lsu_pkg::qidx_t                    ps_idx,
  output wh_core_pkg::rob_idx_t                ps_rob_idx,
  output wh_core_pkg::br_mask_t                ps_br_mask,
  output wh_core_pkg::mem_size_e               ps_size,
  output wh_core_pkg::mem_op_e                 ps_mem_op,
  output logic                                 ps_head_pass,
  output wh_core_pkg::trig_hit_t               ps_trig_exec,
  input  logic                                 ps_grant,
  output wh_core_pkg::vaddr_t                  tr_vaddr,
  output wh_core_pkg::preg_t                   tr_pdst,
  output logic                                 tr_pdst_valid,
  // WB result of a store, and the SSIT index of that store
  input  wh_lsu_pkg::sq_upd_t                  wb_upd,
  output logic [$clog2(CFG.ssit_entries)-1:0]  wb_ssit_idx,
  input  logic                                 walk_done,
  // ROB head: a store in dirty wait is translated again once it is the head
  input  logic                                 rob_head_valid,
  input  wh_core_pkg::rob_idx_t                rob_head_idx,
  // Head engine: the entry at the commit pointer, its re-translation and its completion
  output logic                                 commit_io_store,
  output wh_core_pkg::rob_idx_t                commit_rob_idx,
  output wh_isa_pkg::xlen_t                    commit_data,
  input  logic                                 head_trigger,
  input  logic                                 head_drained,
  input  wh_lsu_pkg::qidx_t                    head_drained_idx,
  // Drain: entry at the drain pointer, and the done of a drained store
  input  wh_lsu_pkg::qptr_t                    drain_ptr,
  output logic                                 dr_needs_write,
  output wh_core_pkg::paddr_t                  dr_paddr,
  output wh_isa_pkg::xlen_t                    dr_data,
  output logic                  [7:0]          dr_mask,
  input  logic                                 drain_accept,
  input  logic                                 drain_done,
  // Free of the head entry (to the LQ)
  output logic                                 free_valid,
  output wh_lsu_pkg::qidx_t                    free_idx,
  // Entry fields for the forwarding search
  output logic                  [N-1:0]        e_valid,
  output logic                  [N-1:0]        e_unknown,
  output logic                  [N-1:0]        e_addr_valid,
  output logic                  [N-1:0]        e_fault,
  output logic                  [N-1:0]        e_io,
  output logic                  [N-1:0]        e_no_write,
  output logic                  [N-1:0]        e_plain,
  output logic                  [N-1:0]        e_data_valid,
  output wh_lsu_pkg::dw_off_t                  e_off      [N],
  output logic                  [7:0]          e_mask     [N],
  output wh_lsu_pkg::ppn_t                     e_ppn      [N],
  output wh_isa_pkg::xlen_t                    e_data     [N]
);

  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_lsu_pkg::*;

  localparam logic [N-1:0] ONE_N = {{(N - 1) {1'b0}}, 1'b1};

  localparam int unsigned RAM_BITS = $bits(vaddr_t) + $bits(preg_t) + 1;
  localparam logic [QIDX_BITS:0] NPTR = (QIDX_BITS + 1)'(N);
  localparam int unsigned TB = $clog2(CFG.ssit_entries);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_lsu_sq: unsupported configuration record");
  end
  if (N < 2 * W || N > wh_cfg_pkg::MAX_SQ_ENTRIES) begin : g_check_n
    $fatal(1, "wh_lsu_sq: sq_entries must be between 2 * decode_width and 32");
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [N-1:0] valid_q;
  logic [N-1:0] committed_q;
  logic [N-1:0] addr_valid_q;
  logic [N-1:0] fault_q;
  logic [N-1:0] io_q;
  logic [N-1:0] data_valid_q;
  logic [N-1:0] drained_q;
  logic [N-1:0] xlate_q;
  logic [N-1:0] walk_q;
  logic [N-1:0] dwait_q;
  logic [N-1:0] head_pass_q;
  logic [N-1:0] requested_q;
  logic [N-1:0] busy_q;
  br_mask_t     mask_q    [N];
  rob_idx_t     rob_q     [N];
  trig_hit_t    trig_q    [N];  // execute trigger matches of the instruction's PC
  mem_size_e    size_q    [N];
  mem_op_e      op_q      [N];
  dw_off_t      off_q     [N];
  logic [7:0]   bmask_q   [N];
  ppn_t         ppn_q     [N];
  xlen_t        data_q    [N];
  logic [TB-1:0] ssit_q   [N];
  qptr_t        head_q;
  qptr_t        commit_q;
  qptr_t        tail_q;
  logic [QIDX_BITS:0] free_q;
  logic         empty_q;

  logic [N-1:0] valid_d;
  logic [N-1:0] committed_d;
  logic [N-1:0] addr_valid_d;
  logic [N-1:0] fault_d;
  logic [N-1:0] io_d;
  logic [N-1:0] data_valid_d;
  logic [N-1:0] drained_d;
  logic [N-1:0] xlate_d;
  logic [N-1:0] walk_d;
  logic [N-1:0] dwait_d;
  logic [N-1:0] head_pass_d;
  logic [N-1:0] requested_d;
  logic [N-1:0] busy_d;
  br_mask_t     mask_d    [N];
  qptr_t        head_d;
  qptr_t        commit_d;
  qptr_t        tail_d;

  assign sq_head       = head_q;
  assign sq_commit     = commit_q;
  assign sq_tail       = tail_q;
  assign free_count    = free_q;
  assign sq_empty      = empty_q;
  assign older_drained = (head_q == commit_q);

  // ---------------------------------------------------------------------------
  // Allocation and commit decode
  // ---------------------------------------------------------------------------
  logic [N-1:0] alloc_hit;
  logic [2:0]   alloc_slot [N];
  logic [2:0]   n_alloc;
  logic [N-1:0] commit_set;
  logic [2:0]   n_commit;

  always_comb begin : p_alloc_decode
    n_alloc = '0;
    for (int unsigned e = 0; e < N; e++) begin
      alloc_hit[e]  = 1'b0;
      alloc_slot[e] = '0;
    end
    for (int unsigned k = 0; k < W; k++) begin
      if (alloc_valid[k] && alloc_entry[k].is_store) begin
        n_alloc = n_alloc + 3'd1;
        for (int unsigned e = 0; e < N; e++) begin
          if (alloc_entry[k].sq_idx == QIDX_BITS'(e)) begin
            alloc_hit[e]  = 1'b1;
            alloc_slot[e] = 3'(k);
          end
        end
      end
    end
  end

  always_comb begin : p_commit_decode
    commit_set = '0;
    n_commit   = '0;
    for (int unsigned i = 0; i < W; i++) begin
      if (commit_slot[i].valid && commit_slot[i].is_store) begin
        n_commit = n_commit + 3'd1;
        commit_set[commit_slot[i].sq_idx[IB-1:0]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head free: committed, drained and passed by the drain pointer; one a cycle
  // ---------------------------------------------------------------------------
  logic [IB-1:0] head_i;
  logic          free_now;

  assign head_i     = head_q.idx[IB-1:0];
  assign free_now   = valid_q[head_i] && committed_q[head_i] && drained_q[head_i] &&
      (head_q != drain_ptr);
  assign free_valid = free_now;
  assign free_idx   = head_q.idx;

  // ---------------------------------------------------------------------------
  // Drain: the request taken at the drain pointer, and the entry a done belongs to (the
  // oldest requested entry not yet drained; done is in request order)
  // ---------------------------------------------------------------------------
  logic [N-1:0] req_now;
  logic [N-1:0] done_cand;
  logic [N-1:0] done_upper;
  logic [N-1:0] done_hit;

  assign req_now = drain_accept ? (ONE_N << drain_ptr.idx[IB-1:0]) : '0;

  always_comb begin : p_done_select
    done_cand  = (requested_q | req_now) & ~drained_q;
    done_upper = done_cand & ~((ONE_N << head_i) - ONE_N);
    done_hit   = (done_upper != '0) ? (done_upper & ~(done_upper - ONE_N)) :
                                      (done_cand & ~(done_cand - ONE_N));
    if (!drain_done) done_hit = '0;
  end

  // ---------------------------------------------------------------------------
  // Branch kill of uncommitted entries; the new tail is the oldest killed entry
  // ---------------------------------------------------------------------------
  logic  [N-1:0] killed;
  logic  [N-1:0] kill_boundary;
  logic          kill_any;
  qidx_t         kill_first;

  for (genvar e = 0; e < N; e++) begin : g_kill
    localparam int unsigned EU = e;
    localparam int unsigned PREV = (e == 0) ? N - 1 : e - 1;
    assign killed[e] = kill_valid && valid_q[e] && !committed_q[e] && mask_q[e][kill_tag];
    assign kill_boundary[e] = killed[e] && ((head_q.idx == QIDX_BITS'(EU)) || !killed[PREV]);
  end

  logic [31:0] kill_boundary32;

  always_comb begin : p_kill_widen
    kill_boundary32        = '0;
    kill_boundary32[N-1:0] = kill_boundary;
  end

  assign killed_o   = killed;
  assign kill_any   = (kill_boundary != '0);
  assign kill_first = onehot_index(kill_boundary32);

  // ---------------------------------------------------------------------------
  // Entry next state
  // ---------------------------------------------------------------------------
  always_comb begin : p_entry_next
    for (int unsigned e = 0; e < N; e++) begin
      valid_d[e]      = valid_q[e];
      committed_d[e]  = committed_q[e] || commit_set[e];
      addr_valid_d[e] = addr_valid_q[e];
      fault_d[e]      = fault_q[e];
      io_d[e]         = io_q[e];
      data_valid_d[e] = data_valid_q[e];
      drained_d[e]    = drained_q[e];
      xlate_d[e]      = xlate_q[e];
      walk_d[e]       = walk_q[e];
      dwait_d[e]      = dwait_q[e];
      head_pass_d[e]  = head_pass_q[e];
      requested_d[e]  = requested_q[e] || req_now[e];
      busy_d[e]       = busy_q[e];
      mask_d[e]       = mask_q[e] & ~mask_clear;
      // AG write; a store without the slot waits for a translation, a store with it is in
      // TR and WB (busy) until its WB result
      if (ag_valid && ag_idx == QIDX_BITS'(e)) begin
        data_valid_d[e] = ag_data_valid;
        xlate_d[e]      = ag_pending;
        busy_d[e]       = !ag_pending;
      end
      if (late_valid && late_idx == QIDX_BITS'(e)) begin
        data_valid_d[e] = 1'b1;
      end
      if (ps_grant && ps_idx == QIDX_BITS'(e)) begin
        xlate_d[e] = 1'b0;
        busy_d[e]  = 1'b1;
      end
      if (walk_done && walk_q[e]) begin
        walk_d[e]  = 1'b0;
        xlate_d[e] = 1'b1;
      end
      // WB result
      if (wb_upd.valid && wb_upd.idx == QIDX_BITS'(e)) begin
        busy_d[e] = 1'b0;
        case (wb_upd.kind)
          SQ_UPD_ADDR: begin
            addr_valid_d[e] = 1'b1;
            io_d[e]         = wb_upd.io;
          end
          SQ_UPD_FAULT: begin
            addr_valid_d[e] = 1'b1;
            fault_d[e]      = 1'b1;
          end
          SQ_UPD_WALK: begin
            walk_d[e]  = !walk_done;
            xlate_d[e] = walk_done;
          end
          SQ_UPD_RETRY: begin
            xlate_d[e] = 1'b1;
          end
          SQ_UPD_DWAIT: begin
            dwait_d[e] = 1'b1;
          end
          default: ;
        endcase
      end
      // Dirty wait: the entry at the commit pointer is the oldest uncommitted store; it is
      // translated again once its ROB entry is the head
      if (dwait_q[e] && commit_q.idx == QIDX_BITS'(e) && rob_head_valid &&
          rob_q[e] == rob_head_idx) begin
        dwait_d[e] = 1'b0;
        xlate_d[e] = 1'b1;
      end
      if (head_trigger && commit_q.idx == QIDX_BITS'(e)) begin
        xlate_d[e]     = 1'b1;
        head_pass_d[e] = 1'b1;
      end
      if ((head_drained && head_drained_idx == QIDX_BITS'(e)) || done_hit[e]) begin
        drained_d[e] = 1'b1;
      end
      if ((free_now && head_q.idx == QIDX_BITS'(e)) || killed[e] ||
          (flush && !committed_d[e])) begin
        valid_d[e] = 1'b0;
      end
      if (alloc_hit[e]) begin
        valid_d[e]      = 1'b1;
        committed_d[e]  = 1'b0;
        addr_valid_d[e] = (alloc_entry[alloc_slot[e]].mem_op == MEM_LR);
        fault_d[e]      = 1'b0;
        io_d[e]         = 1'b0;
        data_valid_d[e] = 1'b0;
        drained_d[e]    = 1'b0;
        xlate_d[e]      = 1'b0;
        walk_d[e]       = 1'b0;
        dwait_d[e]      = 1'b0;
        head_pass_d[e]  = 1'b0;
        requested_d[e]  = 1'b0;
        busy_d[e]       = 1'b0;
        // Dispatch writes the mask without the bits of this cycle's correct resolutions, so
        // it is taken as written (this cycle's mask clear is not applied to it)
        mask_d[e]       = alloc_entry[alloc_slot[e]].br_mask;
      end
      // Waits of entries that are not allocated are cleared
      if (!valid_d[e]) begin
        xlate_d[e] = 1'b0;
        walk_d[e]  = 1'b0;
        dwait_d[e] = 1'b0;
        busy_d[e]  = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always_comb begin : p_pointers
    head_d   = qptr_add(head_q, 3'(free_now), NPTR);
    commit_d = qptr_add(commit_q, n_commit, NPTR);
    if (flush) begin
      tail_d = commit_d;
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
      valid_q      <= '0;
      committed_q  <= '0;
      addr_valid_q <= '0;
      fault_q      <= '0;
      io_q         <= '0;
      data_valid_q <= '0;
      drained_q    <= '0;
      xlate_q      <= '0;
      walk_q       <= '0;
      dwait_q      <= '0;
      head_pass_q  <= '0;
      requested_q  <= '0;
      busy_q       <= '0;
      head_q       <= '0;
      commit_q     <= '0;
      tail_q       <= '0;
      free_q       <= NPTR;
      empty_q      <= 1'b1;
      for (int unsigned e = 0; e < N; e++) begin
        mask_q[e] <= '0;
      end
    end else begin
      valid_q      <= valid_d;
      committed_q  <= committed_d;
      addr_valid_q <= addr_valid_d;
      fault_q      <= fault_d;
      io_q         <= io_d;
      data_valid_q <= data_valid_d;
      drained_q    <= drained_d;
      xlate_q      <= xlate_d;
      walk_q       <= walk_d;
      dwait_q      <= dwait_d;
      head_pass_q  <= head_pass_d;
      requested_q  <= requested_d;
      busy_q       <= busy_d;
      head_q       <= head_d;
      commit_q     <= commit_d;
      tail_q       <= tail_d;
      free_q       <= NPTR - qptr_count(tail_d, head_d, NPTR);
      empty_q      <= (head_d == commit_d);
      for (int unsigned e = 0; e < N; e++) begin
        mask_q[e] <= mask_d[e];
      end
    end
  end

  always_ff @(posedge clk) begin : p_payload_regs
    for (int unsigned e = 0; e < N; e++) begin
      if (alloc_hit[e]) begin
        rob_q[e]  <= alloc_entry[alloc_slot[e]].rob_idx;
        trig_q[e] <= alloc_entry[alloc_slot[e]].trig_exec;
        size_q[e] <= alloc_entry[alloc_slot[e]].mem_size;
        op_q[e]   <= alloc_entry[alloc_slot[e]].mem_op;
        ssit_q[e] <= TB'(ssit_hash(alloc_entry[alloc_slot[e]].ssp_pc, TB));
      end
      if (ag_valid && ag_idx == QIDX_BITS'(e)) begin
        off_q[e]   <= ag_vaddr[PAGE_OFFSET_BITS-1:3];
        bmask_q[e] <= byte_mask(size_q[e], ag_vaddr[2:0]);
      end
      if (ag_valid && ag_data_valid && ag_idx == QIDX_BITS'(e)) begin
        data_q[e] <= to_lanes(ag_data, ag_vaddr[2:0]);
      end else if (late_valid && late_idx == QIDX_BITS'(e)) begin
        data_q[e] <= late_data;
      end
      if (wb_upd.valid && wb_upd.kind == SQ_UPD_ADDR && wb_upd.idx == QIDX_BITS'(e)) begin
        ppn_q[e] <= wb_upd.ppn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pending translation select: oldest entry with xlate_pending
  // ---------------------------------------------------------------------------
  logic [N-1:0]  pend;
  logic [N-1:0]  pend_upper;
  logic [31:0]   pend_onehot32;
  logic [IB-1:0] ps_sel;

  always_comb begin : p_pending_select
    pend       = valid_q & xlate_q;
    pend_upper = pend & ~((ONE_N << head_i) - ONE_N);
    pend_onehot32 = '0;
    pend_onehot32[N-1:0] = (pend_upper != '0) ? (pend_upper & ~(pend_upper - ONE_N)) :
                                                (pend & ~(pend - ONE_N));
    ps_idx = onehot_index(pend_onehot32);
  end
  assign ps_sel       = ps_idx[IB-1:0];
  assign ps_valid     = (pend != '0);
  assign ps_rob_idx   = rob_q[ps_sel];
  assign ps_br_mask   = mask_q[ps_sel];
  assign ps_size      = size_q[ps_sel];
  assign ps_mem_op    = op_q[ps_sel];
  assign ps_head_pass = head_pass_q[ps_sel];
  assign ps_trig_exec = trig_q[ps_sel];
  assign ag_trig_exec = trig_q[ag_idx[IB-1:0]];

  // ---------------------------------------------------------------------------
  // Views: the commit-pointer entry (head engine), the drain-pointer entry
  // ---------------------------------------------------------------------------
  logic [IB-1:0] commit_i;
  logic [IB-1:0] drain_i;

  assign commit_i = commit_q.idx[IB-1:0];
  assign drain_i  = drain_ptr.idx[IB-1:0];

  // An uncached store whose re-translation is still pending, waiting for a walk or in TR
  // or WB (busy) is not triggered again: a second pass would perform the store twice
  assign commit_io_store = valid_q[commit_i] && !committed_q[commit_i] && io_q[commit_i] &&
      addr_valid_q[commit_i] && !fault_q[commit_i] && !drained_q[commit_i] &&
      !xlate_q[commit_i] && !walk_q[commit_i] && !busy_q[commit_i] &&
      (op_q[commit_i] == MEM_STORE);
  assign commit_rob_idx = rob_q[commit_i];
  assign commit_data    = data_q[commit_i];

  assign wb_ssit_idx = ssit_q[wb_upd.idx[IB-1:0]];

  assign dr_needs_write = !is_amo_op(op_q[drain_i]) && !io_q[drain_i];
  assign dr_paddr       = {ppn_q[drain_i], off_q[drain_i], 3'b000};
  assign dr_data        = data_q[drain_i];
  assign dr_mask        = bmask_q[drain_i];

  for (genvar e = 0; e < N; e++) begin : g_view
    assign e_valid[e]      = valid_q[e];
    assign e_unknown[e]    = valid_q[e] && !addr_valid_q[e];
    assign e_addr_valid[e] = addr_valid_q[e];
    assign e_fault[e]      = fault_q[e];
    assign e_io[e]         = io_q[e];
    assign e_no_write[e]   = (op_q[e] == MEM_LR);
    assign e_plain[e]      = (op_q[e] == MEM_STORE);
    assign e_data_valid[e] = data_valid_q[e];
    assign e_off[e]        = off_q[e];
    assign e_mask[e]       = bmask_q[e];
    assign e_ppn[e]        = ppn_q[e];
    assign e_data[e]       = data_q[e];
  end

  // ---------------------------------------------------------------------------
  // VA RAM: address and destination, written in AG, read for a pending translation
  // ---------------------------------------------------------------------------
  logic [RAM_BITS-1:0] ram_rdata;

  wh_ram_1r1w #(
      .WIDTH  (RAM_BITS),
      .DEPTH  (N),
      // The load and store queues stay in flops (architecture: searched structures)
      .STORAGE(wh_ram_macro_pkg::RAM_STORAGE_FLOPS)
  ) u_va_ram (
      .clk    (clk),
      .rd_en  (ps_grant),
      .rd_addr(ps_sel),
      .rd_data(ram_rdata),
      .wr_en  (ag_valid),
      .wr_addr(ag_idx[IB-1:0]),
      .wr_data({ag_vaddr, ag_pdst, ag_pdst_valid})
  );

  assign {tr_vaddr, tr_pdst, tr_pdst_valid} = ram_rdata;

endmodule
