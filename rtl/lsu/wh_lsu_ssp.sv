// wh_lsu_ssp: store-set predictor of the LSU (SSIT and LFST, in flops).
//
// Function: the SSIT (CFG.ssit_entries) maps a hash of a load's or store's PC bits
//   [SSP_PC_BITS:1] (from the LSQ allocation) to a store-set identifier (SSID); the LFST (one
//   entry per SSID) holds the SQ index of the youngest dispatched store of the set whose
//   address is not written. Two registered stages after DS: P1 reads the SSIT per slot,
//   P2 reads the LFST for the loads (an older store of the same group and set first) and
//   writes it for the stores. Each load's prediction goes to the LQ at the end of P2, and
//   to the scheduler as a hold (stset_hold) unless the store writes its address in that
//   cycle. A kill or flush drops P1 and P2; a flush clears the LFST, a kill the entries
//   naming a store it removes, so an entry always names a store older than the loads that
//   read it; a store's address write clears the entries naming it. Training (an ordering
//   violation) gives the load's and the store's SSIT entries one set: the smaller valid
//   SSID, else a new one from a round-robin counter. The SSIT valid bits are cleared once
//   every 2**CLEAR_PERIOD_BITS cycles. store_set_en = 0 stops the training and the holds.
// Latency: prediction and hold at the end of DS+2; SSIT written two cycles after
//   train_valid.
// Handshakes: none.
module wh_lsu_ssp #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  // Derived sizes, not to be overridden
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned NSSIT = CFG.ssit_entries,
  localparam int unsigned NLFST = CFG.lfst_entries,
  localparam int unsigned TB = $clog2(NSSIT),
  localparam int unsigned LB = $clog2(NLFST)
) (
  // Clock and synchronous reset
  input  logic                                 clk,
  input  logic                                 rst_n,
  // Allocation (DS), gated by the top with kill and flush
  input  logic                  [W-1:0]        alloc_valid,
  input  wh_core_pkg::lsq_alloc_t [W-1:0]      alloc_entry,
  // Kill, flush, enable
  input  logic                                 kill_valid,
  input  logic                  [CFG.sq_entries-1:0] sq_killed,  // SQ entries the kill removes
  input  logic                                 flush,
  input  logic                                 store_set_en,
  // Store address written into the SQ (WB)
  input  logic                                 st_addr_valid,
  input  wh_lsu_pkg::qidx_t                    st_addr_idx,
  // Prediction of the loads of the group in P2 (to the LQ)
  output logic                  [W-1:0]        pred_wr,
  output wh_lsu_pkg::qidx_t                    pred_lq_idx [W],
  output logic                  [W-1:0]        pred_valid,
  output wh_lsu_pkg::qidx_t                    pred_sq_idx [W],
  // Holds of the loads of the group in P2 (to the scheduler), number of holds (event)
  output wh_core_pkg::stset_hold_t [W-1:0]     hold,
  output logic                  [2:0]          hold_count,
  // Training on an ordering violation
  input  logic                                 train_valid,
  input  logic                  [TB-1:0]       train_ld_idx,
  input  logic                  [TB-1:0]       train_st_idx
);

  import wh_lsu_pkg::*;

  localparam int unsigned CLEAR_PERIOD_BITS = 16;  // SSIT cleared every 65,536 cycles
  localparam int unsigned RB = wh_core_pkg::ROB_IDX_BITS;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_lsu_ssp: unsupported configuration record");
  end
  if (NSSIT < 2 || NSSIT > (1 << SSIT_IDX_BITS)) begin : g_check_ssit
    $fatal(1, "wh_lsu_ssp: ssit_entries must be a power of two from 2 to %0d", 1 << SSIT_IDX_BITS);
  end
  if (NLFST < 2 || NLFST > (1 << SSID_BITS) || (NLFST & (NLFST - 1)) != 0) begin : g_check_lfst
    $fatal(1, "wh_lsu_ssp: lfst_entries must be a power of two from 2 to %0d", 1 << SSID_BITS);
  end

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  logic [NSSIT-1:0] ssit_valid_q;
  logic [LB-1:0]    ssit_id_q  [NSSIT];
  logic [NLFST-1:0] lfst_valid_q;
  qidx_t            lfst_idx_q [NLFST];

  // ---------------------------------------------------------------------------
  // P1: SSIT index of every slot (registered at the end of DS), SSIT read
  // ---------------------------------------------------------------------------
  logic [W-1:0]  p1_valid_q;
  logic [W-1:0]  p1_load_q;
  logic [TB-1:0] p1_tidx_q [W];
  qidx_t         p1_lq_q   [W];
  qidx_t         p1_sq_q   [W];
  logic [RB-1:0] p1_rob_q  [W];

  always_ff @(posedge clk) begin : p_p1_ctrl
    if (!rst_n) begin
      p1_valid_q <= '0;
    end else begin
      for (int unsigned k = 0; k < W; k++) begin
        p1_valid_q[k] <= alloc_valid[k] && (alloc_entry[k].is_load || alloc_entry[k].is_store);
      end
    end
  end

  always_ff @(posedge clk) begin : p_p1_data
    for (int unsigned k = 0; k < W; k++) begin
      if (alloc_valid[k]) begin
        p1_load_q[k] <= alloc_entry[k].is_load;
        p1_tidx_q[k] <= TB'(ssit_hash(alloc_entry[k].ssp_pc, TB));
        p1_lq_q[k]   <= alloc_entry[k].lq_idx;
        p1_sq_q[k]   <= alloc_entry[k].sq_idx;
        p1_rob_q[k]  <= alloc_entry[k].rob_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // P2: SSID of every slot (registered), LFST read and write
  // ---------------------------------------------------------------------------
  logic [W-1:0]  p2_valid_q;
  logic [W-1:0]  p2_load_q;
  logic [W-1:0]  p2_ss_valid_q;
  logic [LB-1:0] p2_ssid_q [W];
  qidx_t         p2_lq_q   [W];
  qidx_t         p2_sq_q   [W];
  logic [RB-1:0] p2_rob_q  [W];

  always_ff @(posedge clk) begin : p_p2_ctrl
    if (!rst_n) begin
      p2_valid_q <= '0;
    end else begin
      p2_valid_q <= (kill_valid || flush) ? '0 : p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin : p_p2_data
    for (int unsigned k = 0; k < W; k++) begin
      if (p1_valid_q[k]) begin
        p2_load_q[k]     <= p1_load_q[k];
        p2_ss_valid_q[k] <= ssit_valid_q[p1_tidx_q[k]];
        p2_ssid_q[k]     <= ssit_id_q[p1_tidx_q[k]];
        p2_lq_q[k]       <= p1_lq_q[k];
        p2_sq_q[k]       <= p1_sq_q[k];
        p2_rob_q[k]      <= p1_rob_q[k];
      end
    end
  end

  // A group in P2 is used unless this cycle's kill or flush may have removed part of it
  logic [W-1:0] p2_go;
  assign p2_go = (kill_valid || flush) ? '0 : (p2_valid_q & p2_ss_valid_q);

  // Loads: the LFST entry of the set, or the youngest older store of the group in the set
  always_comb begin : p_predict
    for (int unsigned k = 0; k < W; k++) begin
      pred_wr[k]     = p2_valid_q[k] && p2_load_q[k] && !kill_valid && !flush;
      pred_lq_idx[k] = p2_lq_q[k];
      pred_valid[k]  = p2_go[k] && lfst_valid_q[p2_ssid_q[k]];
      pred_sq_idx[k] = lfst_idx_q[p2_ssid_q[k]];
      for (int unsigned j = 0; j < k; j++) begin
        if (p2_go[j] && !p2_load_q[j] && (p2_ssid_q[j] == p2_ssid_q[k])) begin
          pred_valid[k]  = p2_go[k];
          pred_sq_idx[k] = p2_sq_q[j];
        end
      end
    end
  end

  // Holds: a predicted load waits in the scheduler for the store's address write. A store
  // whose address is written in this cycle ends no later wait, so it holds nothing.
  always_comb begin : p_hold
    hold_count = '0;
    for (int unsigned k = 0; k < W; k++) begin
      hold[k].valid = pred_wr[k] && pred_valid[k] && store_set_en &&
          !(st_addr_valid && (st_addr_idx == pred_sq_idx[k]));
      hold[k].rob_idx = wh_core_pkg::rob_idx_t'(p2_rob_q[k]);
      hold[k].sq_idx = wh_core_pkg::sq_idx_t'(pred_sq_idx[k]);
      hold_count += 3'(hold[k].valid);
    end
  end

  // ---------------------------------------------------------------------------
  // LFST next state: stores of the group in P2 (the youngest of a set wins), clear of the
  // entries naming a store whose address is now known, kill and flush
  // ---------------------------------------------------------------------------
  logic [NLFST-1:0] lfst_valid_d;
  qidx_t            lfst_idx_d [NLFST];
  logic [2**QIDX_BITS-1:0] sq_killed_w;  // the SQ's killed entries, indexed by any qidx_t

  assign sq_killed_w = (2 ** QIDX_BITS)'(sq_killed);

  always_comb begin : p_lfst_next
    for (int unsigned s = 0; s < NLFST; s++) begin
      lfst_valid_d[s] = lfst_valid_q[s];
      lfst_idx_d[s]   = lfst_idx_q[s];
      if (st_addr_valid && lfst_idx_q[s] == st_addr_idx) begin
        lfst_valid_d[s] = 1'b0;
      end
      for (int unsigned k = 0; k < W; k++) begin
        if (p2_go[k] && !p2_load_q[k] && p2_ssid_q[k] == LB'(s)) begin
          lfst_valid_d[s] = 1'b1;
          lfst_idx_d[s]   = p2_sq_q[k];
        end
      end
      // A kill that removes the store an entry names clears the entry (the store's SQ index
      // is then reused by a store younger than later loads); an entry naming a store older
      // than the killed branch stays, so the loads fetched after the kill still wait for it.
      if (flush || (kill_valid && sq_killed_w[lfst_idx_q[s]])) begin
        lfst_valid_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin : p_lfst_regs
    if (!rst_n) begin
      lfst_valid_q <= '0;
    end else begin
      lfst_valid_q <= lfst_valid_d;
    end
  end

  always_ff @(posedge clk) begin : p_lfst_data
    for (int unsigned s = 0; s < NLFST; s++) begin
      if (lfst_valid_d[s]) begin
        lfst_idx_q[s] <= lfst_idx_d[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Training: T1 registers the pair, T2 reads both SSIT entries and writes the set
  // ---------------------------------------------------------------------------
  logic          t1_valid_q;
  logic [TB-1:0] t1_ld_q;
  logic [TB-1:0] t1_st_q;
  logic [LB-1:0] next_ssid_q;

  always_ff @(posedge clk) begin : p_t1_ctrl
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= train_valid && store_set_en;
    end
  end

  always_ff @(posedge clk) begin : p_t1_data
    if (train_valid) begin
      t1_ld_q <= train_ld_idx;
      t1_st_q <= train_st_idx;
    end
  end

  logic          ld_has;
  logic          st_has;
  logic [LB-1:0] ld_id;
  logic [LB-1:0] st_id;
  logic [LB-1:0] set_id;
  logic          set_new;

  assign ld_has = ssit_valid_q[t1_ld_q];
  assign st_has = ssit_valid_q[t1_st_q];
  assign ld_id  = ssit_id_q[t1_ld_q];
  assign st_id  = ssit_id_q[t1_st_q];

  always_comb begin : p_set_choice
    set_new = 1'b0;
    if (ld_has && st_has) begin
      set_id = (ld_id < st_id) ? ld_id : st_id;
    end else if (ld_has) begin
      set_id = ld_id;
    end else if (st_has) begin
      set_id = st_id;
    end else begin
      set_id  = next_ssid_q;
      set_new = 1'b1;
    end
  end

  // Periodic clear of the SSIT valid bits
  logic [CLEAR_PERIOD_BITS-1:0] clear_cnt_q;
  logic                         clear_now;

  assign clear_now = (clear_cnt_q == '1);

  always_ff @(posedge clk) begin : p_ssit_ctrl
    if (!rst_n) begin
      ssit_valid_q <= '0;
      clear_cnt_q  <= '0;
      next_ssid_q  <= '0;
    end else begin
      clear_cnt_q <= clear_cnt_q + 1'b1;
      if (clear_now) begin
        ssit_valid_q <= '0;
      end
      if (t1_valid_q) begin
        ssit_valid_q[t1_ld_q] <= 1'b1;
        ssit_valid_q[t1_st_q] <= 1'b1;
      end
      if (t1_valid_q && set_new) begin
        next_ssid_q <= next_ssid_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin : p_ssit_data
    if (t1_valid_q) begin
      ssit_id_q[t1_ld_q] <= set_id;
      ssit_id_q[t1_st_q] <= set_id;
    end
  end

endmodule
