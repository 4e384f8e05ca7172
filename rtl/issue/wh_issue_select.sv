// wh_issue_select: SL stage of the issue queue.
//
// Function: forms each port's request vector from the entry status (normal or split
//   request, bound port, port blocks, divider holds, the FP ports' result-slot
//   reservations), selects the oldest requester of every port with the age matrix,
//   captures the granted entry's status (registers only)
//   and qualifies it after the capture with this cycle's flush, kill, replay, resolution
//   and mask clears, and registers what every port issues (issue control, load slot)
//   together with the port blocks and result-slot reservations of the next cycles. It also
//   forms the broadcast record each issued grant starts and the count of entries its
//   grants free whatever the kill and flush do (for the free count).
// Latency: grant_port and grant_entry are combinational from registered state; the issue
//   control is registered (RF stage, cycle t+1 for a grant in t).
// Handshakes: div_ready and fdiv_ready are sampled in SL; the scheduler adds its own hold
//   of DIV_HOLD_CYCLES (FDIV_HOLD_CYCLES) cycles after a divide (FP divide or square root)
//   grant until the ready reflects it.
module wh_issue_select #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  parameter int unsigned MUL_LATENCY = 3,
  parameter int unsigned FMA_LATENCY = 4,
  localparam int unsigned N = CFG.iq_entries,
  localparam int unsigned W = CFG.decode_width,
  localparam int unsigned INDEX_BITS = $clog2(N)
) (
  // Clock and synchronous reset
  input logic clk,
  input logic rst_n,
  // Entry status and allocation
  input wh_issue_pkg::entry_stat_t [N-1:0] stat,
  input logic alloc_valid[W],
  input logic [INDEX_BITS-1:0] alloc_index[W],
  // Dividers and load speculation
  input logic div_ready,
  input logic fdiv_ready,
  input logic load_spec_en,
  // Load resolution, mask clears, kill (one-hot bit, or empty), flush of this cycle
  // (ld_resolve, a register of the LSU, and the slot replayed in the previous cycle)
  input wh_core_pkg::ld_resolve_t ld_resolve,
  input wh_core_pkg::ld_spec_t replay_prev,
  input wh_core_pkg::br_mask_t cleared,
  input wh_core_pkg::br_mask_t kill_mask,
  input logic flush,
  // Grants (SL, combinational)
  output logic [N-1:0] grant_port[wh_core_pkg::NUM_PORTS],
  output logic [N-1:0] grant_entry,
  output logic [wh_core_pkg::NUM_PORTS-1:0] capture_en,
  output logic [3:0] grant_free_count,
  // Issue control (RF, registered) and the broadcast records the grants start
  output wh_issue_pkg::iss_ctrl_t [wh_core_pkg::NUM_PORTS-1:0] iss_ctrl,
  output wh_issue_pkg::ld_slot_t iss_ld_slot,
  output wh_issue_pkg::wake_rec_t [wh_core_pkg::NUM_PORTS-1:0] rec_start
);

  import wh_core_pkg::*;
  import wh_issue_pkg::*;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_cfg_check
    $fatal(1, "wh_issue_select: unsupported configuration record");
  end
  if (MUL_LATENCY < 1 || MUL_LATENCY > MAX_WAKE_DELAY + 1) begin : g_check_mul
    $fatal(1, "wh_issue_select: MUL_LATENCY must be between 1 and 8");
  end
  if (FMA_LATENCY < 2 || 2 * FMA_LATENCY - 1 > MAX_WAKE_DELAY) begin : g_check_fma
    $fatal(1, "wh_issue_select: FMA_LATENCY must be between 2 and 4");
  end

  // A multiply granted in t broadcasts in t + MUL_LATENCY - 1, so that its consumer
  // executes in the cycle after the multiplier's last stage (never before t+1).
  localparam int unsigned MUL_WAKE_DELAY = (MUL_LATENCY > 1) ? MUL_LATENCY - 1 : 1;
  // An FMA granted in t has its result in the port's result register in t + 2 +
  // FMA_LATENCY, the EX cycle of a consumer granted in t + FMA_LATENCY: it broadcasts in
  // t + FMA_LATENCY - 1. A pair's tail result comes FMA_LATENCY cycles later.
  localparam int unsigned FMA_WAKE_DELAY = FMA_LATENCY - 1;
  localparam int unsigned FMA_PAIR_WAKE_DELAY = 2 * FMA_LATENCY - 1;
  // Result slots of an FP port, relative to the grant cycle: FMISC and FCVT, FMA (single,
  // split head or pair head), a pair's tail. The reservation register covers up to the
  // last of them.
  localparam int unsigned RES_AT_SHORT = FP_EX_DELAY + SHORT_LATENCY;
  localparam int unsigned RES_AT_FMA = FP_EX_DELAY + FMA_LATENCY;
  localparam int unsigned RES_AT_TAIL = FP_EX_DELAY + 2 * FMA_LATENCY;
  localparam int unsigned RES_DEPTH = RES_AT_TAIL - 1;
  localparam int unsigned NUM_FP_PORTS = 2;

  // ---------------------------------------------------------------------------
  // Load resolution of the cycle, decoded here: the scheduler's own decode drives the
  // compares of every entry and tag ready table (over 240 loads a slot bit), and the
  // grant qualification and the grant-free count, which reach the free count in this
  // cycle, stay off that net.
  // ---------------------------------------------------------------------------
  ld_sets_t ld;
  ld_spec_t resolved;
  ld_spec_t replay_clr;

  always_comb begin : p_ld_sets
    ld = ld_sets(ld_resolve.valid, ld_resolve.slot, ld_resolve.replay, replay_prev);
    resolved = ld.resolved;
    replay_clr = ld.replay_clr;
  end

  // The slot sets select does not use (the entries take the hits), and the replay cause
  (* unused *) logic unused_ld;
  assign unused_ld = ^{ld.replayed, ld.hits, ld_resolve.cause};

  // ---------------------------------------------------------------------------
  // Port blocks and divider hold (registered from the previous cycle's issue)
  // ---------------------------------------------------------------------------
  logic [NUM_PORTS-1:0] block_q;
  logic [NUM_PORTS-1:0] block_d;
  logic [DIV_HOLD_CYCLES-1:0] div_hold_q;
  logic [DIV_HOLD_CYCLES-1:0] div_hold_d;
  logic [FDIV_HOLD_CYCLES-1:0] fdiv_hold_q;
  logic [FDIV_HOLD_CYCLES-1:0] fdiv_hold_d;
  logic div_ok;
  logic fdiv_ok;
  ld_slot_t slot_q;   // grant cycle mod LD_SPEC_SLOTS

  always_comb begin : p_div_ok
    div_ok = div_ready && (div_hold_q == '0);
    fdiv_ok = fdiv_ready && (fdiv_hold_q == '0);
  end

  // ---------------------------------------------------------------------------
  // Result-slot reservations of P6 and P7: bit k of res_q[f] at the start of cycle c says
  // that the port's result register is taken in c + k by an operation granted before c.
  // The request masks of the cycle are single bits of these registers, so the
  // reservation adds no logic after select; the grants of the cycle only enter the
  // register's next state (after the capture, like the port blocks).
  // A pair granted in c takes the slots c + RES_AT_FMA (head) and c + RES_AT_TAIL (tail);
  // the tail enters the FMA pipe in c + 2 + FMA_LATENCY, which an FMA granted in
  // c + FMA_LATENCY would use: that FMA's result slot is the tail's, so the slot test
  // also keeps the pipe's input free. No grant before c reserves c + RES_AT_TAIL or the
  // input of c + 2 + FMA_LATENCY, so a pair needs only the test of a single FMA.
  // ---------------------------------------------------------------------------
  logic [NUM_FP_PORTS-1:0][RES_DEPTH:1] res_q;
  logic [NUM_FP_PORTS-1:0][RES_DEPTH:1] res_d;
  logic [NUM_PORTS-1:0] ok_short;
  logic [NUM_PORTS-1:0] ok_fma;

  always_comb begin : p_res_ok
    ok_short = '1;
    ok_fma = '1;
    for (int unsigned f = 0; f < NUM_FP_PORTS; f++) begin
      ok_short[32'(PORT_FP0)+f] = !res_q[f][RES_AT_SHORT];
      ok_fma[32'(PORT_FP0)+f] = !res_q[f][RES_AT_FMA];
    end
  end

  function automatic logic res_allows(res_kind_e kind, logic short_free, logic fma_free,
                                      logic fdiv_free);
    case (kind)
      RES_SHORT: return short_free;
      RES_FMA: return fma_free;
      RES_FDIV: return fdiv_free;
      RES_NONE: return 1'b1;
      default: return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Requests and age-matrix select
  // ---------------------------------------------------------------------------
  logic [N-1:0] req[NUM_PORTS];

  always_comb begin : p_request
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned e = 0; e < N; e++) begin
        req[p][e] = (stat[e].req_normal || stat[e].req_split) &&
            (stat[e].port == port_e'(p)) && !block_q[p] && (!stat[e].is_div || div_ok) &&
            res_allows(stat[e].res_kind, ok_short[p], ok_fma[p], fdiv_ok);
      end
    end
  end

  wh_age_matrix #(
      .N      (N),
      .ALLOC_W(W),
      .NUM_SEL(NUM_PORTS)
  ) u_age (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_index (alloc_index),
      .req         (req),
      .grant_onehot(grant_port)
  );

  // ---------------------------------------------------------------------------
  // Capture: one-hot AND-OR of the granted entry's status per port, then the late
  // qualification of the captured status (the kill, flush and ld_resolve enter after the
  // 48:1 capture, not in front of it)
  // ---------------------------------------------------------------------------
  entry_stat_t [NUM_PORTS-1:0] cap;
  logic [NUM_PORTS-1:0] issue;
  logic [NUM_PORTS-1:0] port_frees;
  logic [NUM_PORTS-1:0] kill_tail;
  logic [NUM_PORTS-1:0] split;
  logic [NUM_PORTS-1:0] cap_pair;
  ld_spec_t [NUM_PORTS-1:0] spec_left;

  always_comb begin : p_capture
    grant_entry = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cap[p] = '0;
      for (int unsigned e = 0; e < N; e++) begin
        cap[p] |= stat[e] & entry_stat_t'({$bits(entry_stat_t) {grant_port[p][e]}});
      end
      grant_entry |= grant_port[p];
      capture_en[p] = grant_port[p] != '0;
    end
  end

  always_comb begin : p_qualify
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      issue[p] = capture_en[p] && !flush && ((cap[p].head_mask & kill_mask) == '0) &&
          ((cap[p].spec & replay_clr) == '0);
      kill_tail[p] = cap[p].is_pair && ((cap[p].tail_mask & kill_mask) != '0);
      // A split grant whose tail the kill removes issues a single head.
      split[p] = cap[p].req_split && !kill_tail[p];
      cap_pair[p] = cap[p].is_pair && !kill_tail[p] && !cap[p].req_split;
      // A head that issues without its tail (removed by the kill) carries its own set only.
      spec_left[p] = (kill_tail[p] ? cap[p].head_spec : cap[p].spec) & ~resolved;
      // Freed by the grant whatever the kill and flush do: not a split request, and the set
      // fully resolved now as hits (a kill or flush frees such an entry as well).
      port_frees[p] = capture_en[p] && !cap[p].req_split && ((cap[p].spec & ~resolved) == '0) &&
          ((cap[p].spec & replay_clr) == '0);
    end
  end

  always_comb begin : p_free_count
    grant_free_count = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      grant_free_count += 4'(port_frees[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // Issue control, broadcast records, blocks of the next cycle
  // ---------------------------------------------------------------------------
  iss_ctrl_t [NUM_PORTS-1:0] iss_ctrl_d;

  function automatic wake_delay_t wake_delay_of(wake_kind_e kind, logic pair);
    case (kind)
      WAKE_MUL: return wake_delay_t'(MUL_WAKE_DELAY);
      WAKE_LOAD: return wake_delay_t'(LOAD_WAKE_DELAY);
      WAKE_CSR: return wake_delay_t'(CSR_WAKE_DELAY);
      WAKE_FMA: return wake_delay_t'(pair ? FMA_PAIR_WAKE_DELAY : FMA_WAKE_DELAY);
      WAKE_NONE, WAKE_FIXED1: return wake_delay_t'(1);
      default: return wake_delay_t'(1);
    endcase
  endfunction

  always_comb begin : p_issue_ctrl
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      iss_ctrl_d[p].valid = issue[p];
      iss_ctrl_d[p].spec = spec_left[p];
      iss_ctrl_d[p].is_pair = cap_pair[p];
      iss_ctrl_d[p].tail_kind = cap[p].tail_kind;
      iss_ctrl_d[p].split = split[p];
      iss_ctrl_d[p].feedback = cap[p].is_pair && !kill_tail[p] &&
          (cap[p].req_split || cap[p].tail_last);
      iss_ctrl_d[p].head_mask = cap[p].head_mask & ~cleared;
      iss_ctrl_d[p].tail_mask = cap[p].tail_mask & ~cleared;
    end
  end

  always_comb begin : p_rec_start
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rec_start[p].valid = issue[p] && cap[p].has_wake && !split[p] &&
          ((cap[p].wake_kind != WAKE_LOAD) || load_spec_en);
      rec_start[p].fp = cap[p].dst_fp;
      rec_start[p].tag = cap[p].dst_tag;
      rec_start[p].spec = spec_left[p];
      // The load's own broadcast adds its slot. It is kept apart from the set until the
      // broadcast: the slot's previous owner, granted four cycles earlier, resolves in the
      // cycle after this grant, and its hit or replay concerns only the set.
      rec_start[p].own = (cap[p].wake_kind == WAKE_LOAD) ? (ld_spec_t'(1) << slot_q) : '0;
      rec_start[p].mask = cap[p].head_mask & ~cleared;
      // A pair whose tail the kill removes in this cycle issues a single head, timed as one.
      rec_start[p].delay = wake_delay_of(cap[p].wake_kind, cap_pair[p]);
    end
  end

  always_comb begin : p_block_next
    block_d = '0;
    // An FP pair does not block its port: its tail waits in the FMA pipe's station and
    // takes a result slot (p_res_next).
    for (int unsigned p = 0; p < NUM_ALU_LANES; p++) begin
      if (issue[p] && cap_pair[p]) begin
        // The lane executes the tail in the EX cycle of a grant in the next cycle.
        block_d[p] = 1'b1;
        // A branch tail resolves through the branch unit's resolution path and a store
        // tail enters the store pipeline's translation stage in the cycles that P2 and P5
        // grants of the next cycle would use.
        if (cap[p].tail_kind == TAIL_BRANCH) begin
          block_d[PORT_BRU] = 1'b1;
        end
        if (cap[p].tail_kind == TAIL_STORE) begin
          block_d[PORT_STORE] = 1'b1;
        end
      end
    end
    // Lane 0 waits for the CSR unit's response in the EX cycle after a CSR access.
    if (issue[PORT_ALU0] && cap[PORT_ALU0].is_csr) begin
      block_d[PORT_ALU0] = 1'b1;
    end
    div_hold_d = {div_hold_q[DIV_HOLD_CYCLES-2:0], issue[PORT_MDU] && cap[PORT_MDU].is_div};
  end

  // The reservations move one cycle on; a grant that issues in c reserves its result slots
  // (stored relative to c + 1). A grant that does not issue reserves nothing, and one
  // squashed later keeps its slots (the port's result register stays idle then).
  logic fdiv_issue;

  always_comb begin : p_res_next
    fdiv_issue = 1'b0;
    for (int unsigned f = 0; f < NUM_FP_PORTS; f++) begin
      res_d[f] = res_q[f] >> 1;
      if (issue[32'(PORT_FP0)+f]) begin
        case (cap[32'(PORT_FP0)+f].res_kind)
          RES_SHORT: res_d[f][RES_AT_SHORT-1] = 1'b1;
          RES_FMA: begin
            res_d[f][RES_AT_FMA-1] = 1'b1;
            if (cap_pair[32'(PORT_FP0)+f]) begin
              res_d[f][RES_AT_TAIL-1] = 1'b1;
            end
          end
          RES_FDIV: fdiv_issue = 1'b1;
          RES_NONE: ;
          default: ;
        endcase
      end
    end
    fdiv_hold_d = {fdiv_hold_q[FDIV_HOLD_CYCLES-2:0], fdiv_issue};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_q <= '0;
      div_hold_q <= '0;
      fdiv_hold_q <= '0;
      res_q <= '0;
      slot_q <= '0;
      iss_ld_slot <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        iss_ctrl[p] <= '0;
      end
    end else begin
      block_q <= block_d;
      div_hold_q <= div_hold_d;
      fdiv_hold_q <= fdiv_hold_d;
      res_q <= res_d;
      slot_q <= slot_q + ld_slot_t'(1);
      iss_ld_slot <= slot_q;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        iss_ctrl[p] <= iss_ctrl_d[p];
      end
    end
  end

endmodule
