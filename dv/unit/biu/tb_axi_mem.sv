// tb_axi_mem: AXI4 slave memory model of the unit benches (storage and settings in
// tb_axi_mem_pkg).
//
// AR and AW are taken under random back-pressure (ar/aw_ready_pct) and W beats likewise
// (w_ready_pct), whether their AW has been taken or not; with aw_hold, AWREADY rises only
// after AWVALID has been high for aw_hold cycles. A read is answered after lat_min..lat_max cycles of clk counted from its
// AR handshake to its first beat; the R channel then picks any answerable burst, keeps
// or switches bursts between beats (r_switch_pct: read data of different IDs
// interleave), leaves random gaps and holds each beat until RREADY. Bursts of one ID are
// answered in AR order; different IDs complete in any order. A write is performed when
// its last W beat arrives, and its B comes lat_min..lat_max cycles later, in any order
// across IDs and in AW order within an ID. Responses follow the error map of the
// package; protocol violations on purpose as the package's viol_* settings say (r_inj_q
// and b_inj_q mark an injected beat or response on the channel, r_hang_q a beat that ends
// its burst without RLAST, b_hang_q an early response that is its write's only one; after
// these two the ID gets no extra beat or response until its next AR or AW). Checks on the
// master's side: AR, AW and W hold valid and payload
// until ready, WLAST on exactly the last beat of each burst, INCR bursts but for 4-beat
// reads, which are WRAP bursts (beat addresses as the AXI4 specification's burst address
// rules give them: from the start beat to the end of the line, then from its start).
// Counters (stat_*) are read by the benches. The seed is SEED, or, when SEED_PLUSARG names
// a plusarg given at run time (+<SEED_PLUSARG>=H), H XOR SEED_XOR.
module tb_axi_mem #(
  parameter longint unsigned SEED = 64'h0A11_0000_0000_0001,
  parameter string SEED_PLUSARG = "",
  parameter longint unsigned SEED_XOR = 64'h0
) (
  input logic      clk,
  input logic      rst_n,
  wh_axi_if.slave  axi
);
  import wh_core_pkg::*;
  import tb_common_pkg::*;
  import tb_axi_mem_pkg::*;

  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    paddr_t addr;
    int unsigned len;
    int unsigned size;
    bit wrap;
    int unsigned beat;
    longint unsigned due;
  } rd_txn_t;

  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    paddr_t addr;
    int unsigned len;
    int unsigned size;
    int unsigned beats;
    bit b_done;  // answered by an early response that is its only one
    bit b_early;  // an early response was injected for it
  } wr_txn_t;

  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } b_txn_t;

  typedef struct {
    bus_data_t data;
    bus_strb_t strb;
    logic last;
  } w_beat_t;

  longint unsigned rng;
  longint unsigned now;
  rd_txn_t rd_q[$];
  wr_txn_t wr_q[$];  // AW taken, data not complete, in AW order
  w_beat_t w_early[$];  // W beats taken before their AW
  b_txn_t b_q[$];
  int r_sel;  // index in rd_q of the beat on R, -1 when none, -2 an injected beat
  int b_sel;  // likewise; -2 an injected response for an idle ID, -3 one before the data
  logic r_inj_q;
  logic b_inj_q;
  logic r_hang_q;  // the beat on R ends its burst without RLAST (nothing follows)
  logic b_hang_q;  // the injected B on the channel is its write's only response
  bit r_quiet[16];  // IDs after a hang, until their next AR or AW: no extra beat or
  bit b_quiet[16];  // response for them (the master may still count them in use)
  logic [AXI_ID_BITS-1:0] inj_r_id;
  logic [AXI_ID_BITS-1:0] inj_b_id;

  // Counters
  longint unsigned stat_ar;
  longint unsigned stat_aw;
  longint unsigned stat_r_beats;
  longint unsigned stat_w_beats;
  longint unsigned stat_b;
  int unsigned stat_rd_outstanding_max;
  int unsigned stat_interleaved;  // R beats of one burst with another burst's beat between

  // Previous cycle's stalled payloads (valid && !ready) for the stability checks
  logic ar_stall_q;
  logic aw_stall_q;
  logic w_stall_q;
  logic [AXI_ID_BITS+AXI_ADDR_BITS+8+3+2-1:0] ar_prev_q;
  logic [AXI_ID_BITS+AXI_ADDR_BITS+8+3+2-1:0] aw_prev_q;
  logic [BUS_DATA_BITS+BUS_STRB_BITS:0] w_prev_q;
  logic [AXI_ID_BITS-1:0] last_r_id_q;
  bit last_r_mid_q;
  int unsigned aw_waited;  // cycles the AW on the channel has waited for AWREADY

  initial begin
    longint unsigned seed;
    rng = SEED;
    if (SEED_PLUSARG != "" && $value$plusargs({SEED_PLUSARG, "=%h"}, seed)) rng = seed ^ SEED_XOR;
    now = 0;
    stat_ar = 0;
    stat_aw = 0;
    stat_r_beats = 0;
    stat_w_beats = 0;
    stat_b = 0;
    stat_rd_outstanding_max = 0;
    stat_interleaved = 0;
  end

  function automatic paddr_t beat_addr(paddr_t addr, int unsigned size, int unsigned beat);
    paddr_t aligned;
    if (beat == 0) return addr;
    aligned = addr & ~((paddr_t'(1) << size) - 1);
    return aligned + (paddr_t'(beat) << size);
  endfunction

  // Beat of a read burst: a WRAP burst of len + 1 beats wraps at its aligned block
  function automatic paddr_t rd_beat_addr(rd_txn_t t);
    paddr_t block;
    paddr_t lower;
    if (!t.wrap) return beat_addr(t.addr, t.size, t.beat);
    block = paddr_t'(t.len + 1) << t.size;
    lower = t.addr & ~(block - 1);
    return lower + (((t.addr & ~((paddr_t'(1) << t.size) - 1)) - lower +
                     (paddr_t'(t.beat) << t.size)) & (block - 1));
  endfunction

  // Index of an answerable read: due, and no older read of the same ID outstanding
  function automatic bit rd_answerable(int i);
    if (rd_q[i].due > now) return 1'b0;
    for (int j = 0; j < i; j++) begin
      if (rd_q[j].id == rd_q[i].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit b_answerable(int i);
    if (b_q[i].due > now) return 1'b0;
    for (int j = 0; j < i; j++) begin
      if (b_q[j].id == b_q[i].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pick_read();
    int cand[$];
    for (int i = 0; i < rd_q.size(); i++) begin
      if (rd_answerable(i)) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[rng_range(rng, 0, cand.size()-1)];
  endfunction

  function automatic int pick_b();
    int cand[$];
    for (int i = 0; i < b_q.size(); i++) begin
      if (b_answerable(i)) cand.push_back(i);
    end
    if (cand.size() == 0) return -1;
    return cand[rng_range(rng, 0, cand.size()-1)];
  endfunction

  // A read or write ID of 0..7 with nothing outstanding, or -1
  function automatic int idle_id(bit is_write);
    bit used[8];
    int cand[$];
    foreach (used[i]) used[i] = is_write ? b_quiet[i] : r_quiet[i];
    if (is_write) begin
      foreach (wr_q[i]) if (wr_q[i].id < 8) used[wr_q[i].id] = 1'b1;
      foreach (b_q[i]) if (b_q[i].id < 8) used[b_q[i].id] = 1'b1;
    end else begin
      foreach (rd_q[i]) if (rd_q[i].id < 8) used[rd_q[i].id] = 1'b1;
    end
    foreach (used[i]) if (!used[i]) cand.push_back(i);
    if (cand.size() == 0) return -1;
    return cand[rng_range(rng, 0, cand.size()-1)];
  endfunction

  function automatic longint unsigned due_after();
    return now + 64'(rng_range(rng, lat_min, lat_max));
  endfunction

  // Attach a W beat to the oldest write without complete data; perform it on its last beat
  function automatic void take_w_beat(w_beat_t wb);
    wr_txn_t t;
    b_txn_t b;
    t = wr_q[0];
    if (wb.last != (t.beats == t.len)) begin
      tb_fail($sformatf(
              "axi slave: WLAST %0b on beat %0d of a burst of %0d (AWID %0d)",
              wb.last,
              t.beats,
              t.len + 1,
              t.id
              ));
    end
    if (write_resp(t.addr) == RESP_OKAY) begin
      write_beat(beat_addr(t.addr, t.size, t.beats), wb.data, wb.strb);
    end
    if (wb.last) begin
      b.id = t.id;
      b.resp = write_resp(t.addr);
      b.due = due_after();
      if (!t.b_done) b_q.push_back(b);
      void'(wr_q.pop_front());
    end else begin
      wr_q[0].beats = t.beats + 1;
    end
  endfunction

  always @(posedge clk) begin : p_slave
    rd_txn_t rt;
    wr_txn_t wt;
    w_beat_t wb;
    int k;
    int inj_k;
    int inj_sel;
    bit inj_hang;
    if (!rst_n) begin
      rd_q.delete();
      wr_q.delete();
      w_early.delete();
      b_q.delete();
      r_sel = -1;
      b_sel = -1;
      axi.ar_ready <= 1'b0;
      axi.aw_ready <= 1'b0;
      axi.w_ready <= 1'b0;
      axi.r_valid <= 1'b0;
      axi.b_valid <= 1'b0;
      axi.b_unknown <= 1'b0;
      axi.r_unknown <= 1'b0;
      axi.b_unsent <= 1'b0;
      r_inj_q <= 1'b0;
      b_inj_q <= 1'b0;
      r_hang_q <= 1'b0;
      b_hang_q <= 1'b0;
      foreach (r_quiet[i]) r_quiet[i] = 1'b0;
      foreach (b_quiet[i]) b_quiet[i] = 1'b0;
      ar_stall_q <= 1'b0;
      aw_stall_q <= 1'b0;
      w_stall_q <= 1'b0;
      last_r_mid_q <= 1'b0;
      aw_waited = 0;
    end else begin
      now++;
      // Stability of the master's channels
      if (ar_stall_q && (!axi.ar_valid || ar_prev_q != {axi.ar_id, axi.ar_addr, axi.ar_len,
                                                       axi.ar_size, axi.ar_burst})) begin
        tb_fail("axi slave: AR valid or payload changed before ARREADY");
      end
      if (aw_stall_q && (!axi.aw_valid || aw_prev_q != {axi.aw_id, axi.aw_addr, axi.aw_len,
                                                       axi.aw_size, axi.aw_burst})) begin
        tb_fail("axi slave: AW valid or payload changed before AWREADY");
      end
      if (w_stall_q && (!axi.w_valid || w_prev_q != {axi.w_data, axi.w_strb, axi.w_last})) begin
        tb_fail("axi slave: W valid or payload changed before WREADY");
      end
      ar_stall_q <= axi.ar_valid && !axi.ar_ready;
      aw_stall_q <= axi.aw_valid && !axi.aw_ready;
      w_stall_q <= axi.w_valid && !axi.w_ready;
      ar_prev_q <= {axi.ar_id, axi.ar_addr, axi.ar_len, axi.ar_size, axi.ar_burst};
      aw_prev_q <= {axi.aw_id, axi.aw_addr, axi.aw_len, axi.aw_size, axi.aw_burst};
      w_prev_q <= {axi.w_data, axi.w_strb, axi.w_last};

      // AR
      if (axi.ar_valid && axi.ar_ready) begin
        if (axi.ar_len == 8'd3 ? axi.ar_burst != 2'b10 : axi.ar_burst != 2'b01) begin
          tb_fail($sformatf("axi slave: AR burst %0d with length %0d", axi.ar_burst, axi.ar_len));
        end
        if (axi.ar_burst == 2'b10 && axi.ar_addr[3:0] != 4'd0) begin
          tb_fail("axi slave: WRAP burst not aligned to its size");
        end
        rt.id = axi.ar_id;
        rt.addr = axi.ar_addr;
        rt.len = int'(axi.ar_len);
        rt.size = int'(axi.ar_size);
        rt.wrap = axi.ar_burst == 2'b10;
        rt.beat = 0;
        rt.due = due_after();
        r_quiet[axi.ar_id] = 1'b0;
        rd_q.push_back(rt);
        stat_ar++;
        if (rd_q.size() > stat_rd_outstanding_max) stat_rd_outstanding_max = rd_q.size();
      end
      // AW
      if (axi.aw_valid && axi.aw_ready) begin
        if (axi.aw_burst != 2'b01) tb_fail("axi slave: AW burst is not INCR");
        wt.id = axi.aw_id;
        wt.addr = axi.aw_addr;
        wt.len = int'(axi.aw_len);
        wt.size = int'(axi.aw_size);
        wt.beats = 0;
        wt.b_done = 1'b0;
        wt.b_early = 1'b0;
        b_quiet[axi.aw_id] = 1'b0;
        wr_q.push_back(wt);
        stat_aw++;
        while (w_early.size() != 0 && wr_q.size() != 0) begin
          take_w_beat(w_early.pop_front());
        end
      end
      // W
      if (axi.w_valid && axi.w_ready) begin
        wb.data = axi.w_data;
        wb.strb = axi.w_strb;
        wb.last = axi.w_last;
        stat_w_beats++;
        if (wr_q.size() != 0 && w_early.size() == 0) take_w_beat(wb);
        else w_early.push_back(wb);
      end
      // R: the beat on the channel was taken
      if (axi.r_valid && axi.r_ready && r_sel == -2) begin
        viol_note(CAUSE_R_NO_TXN, inj_r_id);
        r_sel = -1;
      end else if (axi.r_valid && axi.r_ready) begin
        stat_r_beats++;
        if (last_r_mid_q && last_r_id_q != rd_q[r_sel].id) stat_interleaved++;
        rd_q[r_sel].beat = rd_q[r_sel].beat + 1;
        // A broken RLAST counts with its violating beat: the early RLAST, or the fourth
        // beat without it
        if (rd_q[r_sel].len == 3 && line_break(
                rd_q[r_sel].addr
            ) != 0 && rd_q[r_sel].beat == ((line_break(
                rd_q[r_sel].addr
            ) == CAUSE_RLAST_EARLY) ? 2 : 4)) begin
          viol_note(line_break(rd_q[r_sel].addr), rd_q[r_sel].id);
          if (line_hang(rd_q[r_sel].addr)) begin
            hang_injected++;
            r_quiet[rd_q[r_sel].id] = 1'b1;
          end
        end
        if (rd_q[r_sel].beat >= sent_beats(rd_q[r_sel].addr, rd_q[r_sel].len)) begin
          rd_q.delete(r_sel);
          r_sel = -1;
          last_r_mid_q <= 1'b0;
        end else begin
          last_r_mid_q <= 1'b1;
          last_r_id_q <= rd_q[r_sel].id;
        end
      end
      if (!(axi.r_valid && !axi.r_ready)) r_inj_q <= 1'b0;
      if (!(axi.r_valid && !axi.r_ready)) r_hang_q <= 1'b0;
      // An injected beat for an ID with nothing outstanding (forced, or by chance)
      inj_k = -1;
      if (!(axi.r_valid && !axi.r_ready) && r_sel < 0) begin
        if (force_kind == INJ_R_IDLE || force_kind == INJ_R_POOL) begin
          inj_k = (force_kind == INJ_R_POOL) ? int'(rng_range(rng, 8, 15)) : idle_id(1'b0);
          if (inj_k >= 0) begin
            force_busy = rd_q.size() + wr_q.size() + b_q.size();
            force_kind = INJ_NONE;
          end
        end else if (viol_on && rng_chance(rng, viol_pct) && idle_id(1'b0) >= 0) begin
          inj_k = (viol_ext_on && rng_chance(rng, 25)) ? int'(rng_range(rng, 8, 15)) :
              idle_id(1'b0);
        end
      end
      if (inj_k >= 0) begin
        k = inj_k;
        r_sel = -2;
        inj_r_id <= AXI_ID_BITS'(k);
        axi.r_valid <= 1'b1;
        axi.r_id <= AXI_ID_BITS'(k);
        axi.r_data <= {rng_next(rng), rng_next(rng)};
        axi.r_resp <= RESP_OKAY;
        axi.r_last <= 1'b1;
        r_inj_q <= 1'b1;
      end else if (!(axi.r_valid && !axi.r_ready)) begin
        // Choose the next beat: continue the current burst or switch
        if (r_sel < 0 || rng_chance(rng, r_switch_pct)) begin
          k = pick_read();
          if (k >= 0) r_sel = k;
        end
        if (r_sel >= 0 && !rng_chance(rng, r_gap_pct)) begin
          rt = rd_q[r_sel];
          axi.r_valid <= 1'b1;
          axi.r_id <= rt.id;
          axi.r_data <= read_beat(rd_beat_addr(rt));
          axi.r_resp <= beat_resp(rd_beat_addr(rt));
          axi.r_last <= (rt.beat == rlast_beat(rt.addr, rt.len));
          r_hang_q <= rt.len == 3 && rt.beat == 3 && line_hang(rt.addr);
        end else begin
          axi.r_valid <= 1'b0;
        end
      end
      // B
      if (axi.b_valid && axi.b_ready && b_sel < -1) begin
        viol_note(b_sel == -2 ? CAUSE_B_NO_TXN : CAUSE_B_EARLY, inj_b_id);
        if (b_hang_q) hang_injected++;
        if (viol_trace)
          $display(
              "[%0t] slave: injected B cause %0d id %0d",
              $time,
              b_sel == -2 ? CAUSE_B_NO_TXN : CAUSE_B_EARLY,
              inj_b_id
          );
        b_sel = -1;
      end else if (axi.b_valid && axi.b_ready) begin
        stat_b++;
        b_q.delete(b_sel);
        b_sel = -1;
      end
      b_inj_q <= 1'b0;
      b_hang_q <= 1'b0;
      // An injected response: for an idle ID or one outside the pool, or before the
      // oldest write's data (forced, or by chance)
      inj_k = -1;
      inj_sel = -1;
      inj_hang = 1'b0;
      if (!(axi.b_valid && !axi.b_ready)) begin
        if (force_kind >= INJ_B_IDLE) begin
          inj_sel = -2;
          if (force_kind == INJ_B_IDLE) begin
            inj_k = idle_id(1'b1);
          end else if (force_kind == INJ_B_POOL) begin
            inj_k = int'(rng_range(rng, 8, 15));
          end else if (wr_q.size() != 0 && !wr_q[0].b_done && !(force_kind == INJ_B_HANG &&
                                                              wr_q[0].b_early)) begin
            inj_k = int'(wr_q[0].id);
            inj_sel = -3;
            inj_hang = force_kind == INJ_B_HANG;
          end
          if (inj_k >= 0) begin
            force_busy = rd_q.size() + wr_q.size() + b_q.size();
            force_kind = INJ_NONE;
          end
        end else if (viol_on && rng_chance(
                rng, viol_pct
            ) && (rng_chance(
                rng, 50
            ) ? idle_id(
                1'b1
            ) >= 0 : wr_q.size() != 0 && !wr_q[0].b_done)) begin
          if (wr_q.size() != 0 && !wr_q[0].b_done && (idle_id(
                  1'b1
              ) < 0 || rng_chance(
                  rng, 50
              ))) begin
            inj_k = int'(wr_q[0].id);
            inj_sel = -3;
            // Only a write without an earlier early response gets its only one (the
            // unit's timeout counts from the first)
            inj_hang = viol_ext_on && !wr_q[0].b_early && rng_chance(rng, viol_b_hang_pct);
          end else begin
            inj_k = (viol_ext_on && rng_chance(rng, 25)) ? int'(rng_range(rng, 8, 15)) :
                idle_id(1'b1);
            inj_sel = -2;
          end
        end
      end
      if (inj_k >= 0) begin
        k = inj_k;
        b_sel = inj_sel;
        if (inj_sel == -3) wr_q[0].b_early = 1'b1;
        if (inj_hang) begin
          wr_q[0].b_done = 1'b1;
          b_quiet[k] = 1'b1;
        end
        inj_b_id <= AXI_ID_BITS'(k);
        axi.b_valid <= 1'b1;
        axi.b_id <= AXI_ID_BITS'(k);
        axi.b_resp <= RESP_OKAY;
        b_inj_q <= 1'b1;
        b_hang_q <= inj_hang;
      end else if (axi.b_valid && !axi.b_ready) begin
        b_inj_q <= b_inj_q;
        b_hang_q <= b_hang_q;
      end else begin
        b_sel = pick_b();
        if (b_sel >= 0 && !rng_chance(rng, b_gap_pct)) begin
          axi.b_valid <= 1'b1;
          axi.b_id <= b_q[b_sel].id;
          axi.b_resp <= b_q[b_sel].resp;
        end else begin
          axi.b_valid <= 1'b0;
          b_sel = -1;
        end
      end
      axi.ar_ready <= rng_chance(rng, ar_ready_pct);
      aw_waited = (axi.aw_valid && !axi.aw_ready) ? aw_waited + 1 : 0;
      if (aw_hold != 0) axi.aw_ready <= aw_waited >= aw_hold;
      else axi.aw_ready <= rng_chance(rng, aw_ready_pct);
      // An injected early response is taken before its write's data can complete
      axi.w_ready <= rng_chance(rng, w_ready_pct) && b_sel != -3;
    end
  end

endmodule
