// wh_decode_mop_detect: MOP detector over the decoded stream.
//
// Function: pairs each head candidate with at most one later tail (distance 1..7) of
//   the decoded stream (attributes formed by wh_decode), oldest head first, after the
//   pairing rule of the decode chapter (consumers, tail candidates, refusal rules 1 to
//   7, claimed tails): integer pairs and FP pairs of FMA operations. A register is its
//   class and number throughout (x5 and f5 are different registers). Stages: D0 holds
//   the attributes of the group that transferred to rename in the previous cycle; D1
//   (same cycle as D0) finds each of the three sources' nearest earlier writer within 7
//   instructions and appends the group to the window (W+7 entries); D2 decides every
//   head whose 7 successors are in the window and registers the decisions.
// Latency: decisions of a head are visible two cycles after the group holding its 7th
//   successor is in D0 (three after its transfer). Throughput: W a cycle; the window
//   never overflows, so the detector never stalls decode.
// Handshakes: none. brk_i (kill, flush or grouping disabled) clears D0, the history and
//   the window, and discards the decisions of its cycle.
module wh_decode_mop_detect #(
  parameter int unsigned W = 4
) (
  // Clock and reset
  input  logic                                 clk,
  input  logic                                 rst_n,
  // Decoded stream: the slots of the group that transfers to rename in this cycle
  input  logic                       [W-1:0]   in_valid_i,
  input  wh_decode_pkg::mop_attr_t   [W-1:0]   in_attr_i,
  // Break in this cycle: branch kill, flush, or grouping disabled
  input  logic                                 brk_i,
  // Decisions, registered: slots 0..n-1 valid, oldest in slot 0
  output logic                       [W-1:0]   dec_valid_o,
  output wh_decode_pkg::mop_dec_t    [W-1:0]   dec_o
);
  import wh_isa_pkg::*;
  import wh_decode_pkg::*;

  localparam int unsigned WIN = W + MOP_DIST;  // window entries
  localparam int unsigned CNT_BITS = $clog2(WIN + 1);
  localparam int unsigned K_BITS = $clog2(W + 1);

  if (W < 1) begin : g_check_width
    $fatal(1, "wh_decode_mop_detect: W must be at least 1");
  end

  // Lowest set bit of a distance vector
  function automatic dist_vec_t first_one(dist_vec_t v);
    dist_vec_t r;
    logic found;
    r = '0;
    found = 1'b0;
    for (int unsigned d = 0; d < MOP_DIST; d++) begin
      if (v[d] && !found) begin
        r[d] = 1'b1;
        found = 1'b1;
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // D0: attributes of the transferred group
  // ---------------------------------------------------------------------------
  logic [W-1:0] d0_valid_q;
  mop_attr_t [W-1:0] d0_attr_q;

  always_ff @(posedge clk) begin : p_d0_valid
    if (!rst_n) begin
      d0_valid_q <= '0;
    end else begin
      d0_valid_q <= brk_i ? '0 : in_valid_i;
    end
  end

  always_ff @(posedge clk) begin : p_d0_attr
    for (int unsigned s = 0; s < W; s++) begin
      if (in_valid_i[s]) begin
        d0_attr_q[s] <= in_attr_i[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // D1: producer search against the earlier slots of the group and the history of
  // the last 7 instructions of the stream (newest in entry 0)
  // ---------------------------------------------------------------------------
  logic [MOP_DIST-1:0] hist_wr_q;  // entry writes a register (cleared by a break)
  logic [MOP_DIST-1:0] hist_fp_q;  // the register is an FP register
  areg_t [MOP_DIST-1:0] hist_rd_q;
  logic [MOP_DIST-1:0] hist_wr_d;
  logic [MOP_DIST-1:0] hist_fp_d;
  areg_t [MOP_DIST-1:0] hist_rd_d;
  dist_vec_t [W-1:0] d0_prod1;
  dist_vec_t [W-1:0] d0_prod2;
  dist_vec_t [W-1:0] d0_prod3;

  // Writer of register (fp, r) at distance d (1..7) before slot s of D0
  function automatic logic writes_at(
      int unsigned s, int unsigned d, logic fp, areg_t r, logic [W-1:0] vld, mop_attr_t [W-1:0] grp,
      logic [MOP_DIST-1:0] hwr, logic [MOP_DIST-1:0] hfp, areg_t [MOP_DIST-1:0] hrd);
    if (d <= s) begin
      return vld[s-d] && grp[s-d].wr && (grp[s-d].rd_fp == fp) && (grp[s-d].rd == r);
    end
    return hwr[d-s-1] && (hfp[d-s-1] == fp) && (hrd[d-s-1] == r);
  endfunction

  always_comb begin : p_producers
    dist_vec_t m1;
    dist_vec_t m2;
    dist_vec_t m3;
    for (int unsigned s = 0; s < W; s++) begin
      m1 = '0;
      m2 = '0;
      m3 = '0;
      for (int unsigned d = 1; d <= MOP_DIST; d++) begin
        m1[d-1] = writes_at(s, d, d0_attr_q[s].rs1_fp, d0_attr_q[s].rs1, d0_valid_q, d0_attr_q,
                            hist_wr_q, hist_fp_q, hist_rd_q);
        m2[d-1] = writes_at(s, d, d0_attr_q[s].rs2_fp, d0_attr_q[s].rs2, d0_valid_q, d0_attr_q,
                            hist_wr_q, hist_fp_q, hist_rd_q);
        m3[d-1] = writes_at(s, d, 1'b1, d0_attr_q[s].rs3, d0_valid_q, d0_attr_q, hist_wr_q,
                            hist_fp_q, hist_rd_q);
      end
      d0_prod1[s] = (d0_valid_q[s] && d0_attr_q[s].rs1_v) ? first_one(m1) : '0;
      d0_prod2[s] = (d0_valid_q[s] && d0_attr_q[s].rs2_v) ? first_one(m2) : '0;
      d0_prod3[s] = (d0_valid_q[s] && d0_attr_q[s].rs3_v) ? first_one(m3) : '0;
    end
  end

  // The slots of D0 enter the history in order
  always_comb begin : p_history_next
    hist_wr_d = hist_wr_q;
    hist_fp_d = hist_fp_q;
    hist_rd_d = hist_rd_q;
    for (int unsigned s = 0; s < W; s++) begin
      if (d0_valid_q[s]) begin
        for (int unsigned i = MOP_DIST - 1; i > 0; i--) begin
          hist_wr_d[i] = hist_wr_d[i-1];
          hist_fp_d[i] = hist_fp_d[i-1];
          hist_rd_d[i] = hist_rd_d[i-1];
        end
        hist_wr_d[0] = d0_attr_q[s].wr;
        hist_fp_d[0] = d0_attr_q[s].rd_fp;
        hist_rd_d[0] = d0_attr_q[s].rd;
      end
    end
    if (brk_i) begin
      hist_wr_d = '0;
    end
  end

  always_ff @(posedge clk) begin : p_history_wr
    if (!rst_n) begin
      hist_wr_q <= '0;
    end else begin
      hist_wr_q <= hist_wr_d;
    end
  end

  always_ff @(posedge clk) begin : p_history_rd
    hist_fp_q <= hist_fp_d;
    hist_rd_q <= hist_rd_d;
  end

  // ---------------------------------------------------------------------------
  // D2: decisions on the window
  // ---------------------------------------------------------------------------
  logic [CNT_BITS-1:0] win_cnt_q;
  mop_entry_t [WIN-1:0] win_q;
  logic [K_BITS-1:0] num_dec;  // heads decided this cycle

  always_comb begin : p_num_dec
    if (win_cnt_q > CNT_BITS'(MOP_DIST + W)) begin
      num_dec = K_BITS'(W);  // not reached: the count never exceeds W + 7
    end else if (win_cnt_q > CNT_BITS'(MOP_DIST)) begin
      num_dec = K_BITS'(win_cnt_q - CNT_BITS'(MOP_DIST));
    end else begin
      num_dec = '0;
    end
  end

  // Per head h (window entry h) and distance d: tail candidate and the first rule
  // that refuses the tail at d; bit d-1 of each vector. The producer distances already
  // compare class and number, so an integer head is never linked to an FMA tail and an
  // FP head never to an integer tail.
  dist_vec_t [W-1:0] cand;
  dist_vec_t [W-1:0] allowed;
  dist_vec_t [W-1:0] ctrl_at;
  refuse_e [W-1:0][MOP_DIST-1:0] reason_at;

  always_comb begin : p_rules
    logic cons_b;  // a consumer of h lies between
    logic st_b;  // a store lies between
    logic sl_b;  // a store and a later load lie between
    logic ser_b;
    logic ind_b;
    logic [1:0] tk_b;  // taken transfers between, saturating at 2
    logic cons_d;
    logic src_b;  // the tail reads a value produced between
    logic e_tail_reg;  // entry at distance d: ALU or branch tail kind
    logic e_tail_st;
    logic e_tail_fma;
    logic fp_src_bad;  // an FMA tail at d: the pair needs more source fields than an entry
    logic nl1;  // tail source not linked to the head: it needs field 2
    logic nl2;
    logic nl3;
    logic e_load;
    logic e_store;
    logic e_serial;
    logic e_indirect;
    logic e_taken;
    dist_vec_t p1;
    dist_vec_t p2;
    dist_vec_t p3;
    dist_vec_t below;
    for (int unsigned h = 0; h < W; h++) begin
      cons_b = 1'b0;
      st_b = 1'b0;
      sl_b = 1'b0;
      ser_b = 1'b0;
      ind_b = 1'b0;
      tk_b = 2'd0;
      for (int unsigned d = 1; d <= MOP_DIST; d++) begin
        e_tail_reg = win_q[h+d].attr.tail_alu || win_q[h+d].attr.tail_branch;
        e_tail_st = win_q[h+d].attr.tail_store;
        e_tail_fma = win_q[h+d].attr.tail_fma;
        e_load = win_q[h+d].attr.is_load;
        e_store = win_q[h+d].attr.is_store;
        e_serial = win_q[h+d].attr.is_serial;
        e_indirect = win_q[h+d].attr.is_indirect;
        e_taken = win_q[h+d].attr.taken;
        p1 = win_q[h+d].prod1;
        p2 = win_q[h+d].prod2;
        p3 = win_q[h+d].prod3;
        below = dist_vec_t'((1 << (d - 1)) - 1);
        cons_d = p1[d-1] || p2[d-1] || p3[d-1];
        src_b = |(p1 & below) || |(p2 & below) || |(p3 & below);
        cand[h][d-1] = ((e_tail_reg || e_tail_fma) && cons_d) || (e_tail_st && p1[d-1]);
        ctrl_at[h][d-1] = (tk_b == 2'd1);
        // Source fields of an FP pair: 0 and 1 hold the head's rs1 and rs2, 2 the head's
        // rs3 or the one register that the tail's unlinked operands name
        nl1 = win_q[h+d].attr.rs1_v && !p1[d-1];
        nl2 = win_q[h+d].attr.rs2_v && !p2[d-1];
        nl3 = win_q[h+d].attr.rs3_v && !p3[d-1];
        if (win_q[h].attr.rs3_v) begin
          fp_src_bad = e_tail_fma && (nl1 || nl2 || nl3);
        end else begin
          fp_src_bad = e_tail_fma && ((nl1 && nl2 && !win_q[h+d].attr.eq12) ||
              (nl1 && nl3 && !win_q[h+d].attr.eq13) || (nl2 && nl3 && !win_q[h+d].attr.eq23));
        end
        if (cons_b && src_b) begin
          reason_at[h][d-1] = REFUSE_CYCLE;
        end else if (sl_b) begin
          reason_at[h][d-1] = REFUSE_STORE_LOAD;
        end else if (ser_b) begin
          reason_at[h][d-1] = REFUSE_SERIAL;
        end else if (ind_b) begin
          reason_at[h][d-1] = REFUSE_INDIRECT;
        end else if (tk_b == 2'd2) begin
          reason_at[h][d-1] = REFUSE_TWO_TAKEN;
        end else if (win_q[h].attr.harmful) begin
          reason_at[h][d-1] = REFUSE_HARMFUL;
        end else if (fp_src_bad) begin
          reason_at[h][d-1] = REFUSE_FP_SOURCES;
        end else begin
          reason_at[h][d-1] = REFUSE_NONE;
        end
        allowed[h][d-1] = cand[h][d-1] && (reason_at[h][d-1] == REFUSE_NONE);
        // Entry d now lies between h and every later distance
        cons_b = cons_b || cons_d;
        sl_b = sl_b || (st_b && e_load);
        st_b = st_b || e_store;
        ser_b = ser_b || e_serial;
        ind_b = ind_b || e_indirect;
        if (e_taken && (tk_b != 2'd2)) begin
          tk_b = tk_b + 2'd1;
        end
      end
    end
  end

  // Oldest head first: each head's tail is claimed before the younger heads choose.
  logic [WIN-1:0] claimed;  // claims after the decisions of this cycle
  mpt_ptr_t [W-1:0] new_ptr;
  refuse_e [W-1:0] refuse;

  always_comb begin : p_select
    logic act;
    dist_vec_t avail;
    dist_vec_t sel;
    dist_vec_t first_cand;
    for (int unsigned j = 0; j < WIN; j++) begin
      claimed[j] = win_q[j].claimed;
    end
    for (int unsigned h = 0; h < W; h++) begin
      act = (K_BITS'(h) < num_dec) && win_q[h].attr.head_cand && !claimed[h];
      avail = ~claimed[h+1+:MOP_DIST];
      sel = first_one(allowed[h] & avail);
      first_cand = first_one(cand[h] & avail);
      new_ptr[h] = '0;
      refuse[h] = REFUSE_NONE;
      if (act && (sel != '0)) begin
        new_ptr[h].valid = 1'b1;
        new_ptr[h].ctrl = |(sel & ctrl_at[h]);
        for (int unsigned d = 1; d <= MOP_DIST; d++) begin
          if (sel[d-1]) begin
            new_ptr[h].offset = 3'(d);
          end
        end
        claimed[h+1+:MOP_DIST] = claimed[h+1+:MOP_DIST] | sel;
      end else if (act && (first_cand != '0)) begin
        for (int unsigned d = 1; d <= MOP_DIST; d++) begin
          if (first_cand[d-1]) begin
            refuse[h] = reason_at[h][d-1];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window update: the decided entries leave, the D0 group is appended
  // ---------------------------------------------------------------------------
  logic [CNT_BITS-1:0] win_cnt_d;
  mop_entry_t [WIN-1:0] win_d;
  logic [CNT_BITS-1:0] remain;
  logic [K_BITS-1:0] num_app;

  always_comb begin : p_window_next
    remain = win_cnt_q - CNT_BITS'(num_dec);
    num_app = '0;
    for (int unsigned s = 0; s < W; s++) begin
      num_app = num_app + K_BITS'(d0_valid_q[s]);
    end
    win_d = win_q;
    for (int unsigned i = 0; i < WIN; i++) begin
      for (int unsigned k = 0; k <= W; k++) begin
        if ((num_dec == K_BITS'(k)) && (i + k < WIN) && (CNT_BITS'(i) < remain)) begin
          win_d[i] = win_q[i+k];
          win_d[i].claimed = claimed[i+k];
        end
      end
      for (int unsigned s = 0; s < W; s++) begin
        if (d0_valid_q[s] && (CNT_BITS'(i) == remain + CNT_BITS'(s))) begin
          win_d[i].attr = d0_attr_q[s];
          win_d[i].prod1 = d0_prod1[s];
          win_d[i].prod2 = d0_prod2[s];
          win_d[i].prod3 = d0_prod3[s];
          win_d[i].claimed = 1'b0;
        end
      end
    end
    win_cnt_d = brk_i ? '0 : remain + CNT_BITS'(num_app);
  end

  always_ff @(posedge clk) begin : p_window_cnt
    if (!rst_n) begin
      win_cnt_q <= '0;
    end else begin
      win_cnt_q <= win_cnt_d;
    end
  end

  always_ff @(posedge clk) begin : p_window
    win_q <= win_d;
  end

  // ---------------------------------------------------------------------------
  // Decision register
  // ---------------------------------------------------------------------------
  logic [W-1:0] dec_valid_q;
  mop_dec_t [W-1:0] dec_q;

  always_ff @(posedge clk) begin : p_dec_valid
    if (!rst_n) begin
      dec_valid_q <= '0;
    end else begin
      for (int unsigned h = 0; h < W; h++) begin
        dec_valid_q[h] <= !brk_i && (K_BITS'(h) < num_dec);
      end
    end
  end

  always_ff @(posedge clk) begin : p_dec
    for (int unsigned h = 0; h < W; h++) begin
      if (K_BITS'(h) < num_dec) begin
        dec_q[h].blk <= win_q[h].attr.blk;
        dec_q[h].ftq_idx <= win_q[h].attr.ftq_idx;
        dec_q[h].pos <= win_q[h].attr.pos;
        dec_q[h].old_ptr <= win_q[h].attr.old_ptr;
        dec_q[h].new_ptr <= new_ptr[h];
        dec_q[h].refuse <= refuse[h];
      end
    end
  end

  assign dec_valid_o = dec_valid_q;
  assign dec_o = dec_q;

endmodule
