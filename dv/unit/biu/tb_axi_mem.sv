// tb_axi_mem: AXI4 slave memory model of the unit benches (storage and settings in
// tb_axi_mem_pkg).
//
// AR and AW are taken under random back-pressure (ar/aw_ready_pct) and W beats likewise
// (w_ready_pct). A read is answered after lat_min..lat_max cycles of clk counted from its
// AR handshake to its first beat; the R channel then picks any answerable burst, keeps
// or switches bursts between beats (r_switch_pct: read data of different IDs
// interleave), leaves random gaps and holds each beat until RREADY. Bursts of one ID are
// answered in AR order; different IDs complete in any order. A write is performed when
// its last W beat arrives, and its B comes lat_min..lat_max cycles later, in any order
// across IDs and in AW order within an ID. Responses follow the error map of the
// package. Protocol checks on the master's side: AR, AW and W hold valid and payload
// until ready, WLAST on exactly the last beat of each burst, INCR bursts only.
// Counters (stat_*) are read by the benches.
module tb_axi_mem #(
  parameter longint unsigned SEED = 64'h0A11_0000_0000_0001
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
    int unsigned beat;
    longint unsigned due;
  } rd_txn_t;

  typedef struct {
    logic [AXI_ID_BITS-1:0] id;
    paddr_t addr;
    int unsigned len;
    int unsigned size;
    int unsigned beats;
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
  int r_sel;  // index in rd_q of the beat on R, -1 when none
  int b_sel;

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

  initial begin
    rng = SEED;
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
      b_q.push_back(b);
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
      ar_stall_q <= 1'b0;
      aw_stall_q <= 1'b0;
      w_stall_q <= 1'b0;
      last_r_mid_q <= 1'b0;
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
        if (axi.ar_burst != 2'b01) tb_fail("axi slave: AR burst is not INCR");
        rt.id = axi.ar_id;
        rt.addr = axi.ar_addr;
        rt.len = int'(axi.ar_len);
        rt.size = int'(axi.ar_size);
        rt.beat = 0;
        rt.due = due_after();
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
      if (axi.r_valid && axi.r_ready) begin
        stat_r_beats++;
        if (last_r_mid_q && last_r_id_q != rd_q[r_sel].id) stat_interleaved++;
        rd_q[r_sel].beat = rd_q[r_sel].beat + 1;
        if (rd_q[r_sel].beat > rd_q[r_sel].len) begin
          rd_q.delete(r_sel);
          r_sel = -1;
          last_r_mid_q <= 1'b0;
        end else begin
          last_r_mid_q <= 1'b1;
          last_r_id_q <= rd_q[r_sel].id;
        end
      end
      if (!(axi.r_valid && !axi.r_ready)) begin
        // Choose the next beat: continue the current burst or switch
        if (r_sel < 0 || rng_chance(rng, r_switch_pct)) begin
          k = pick_read();
          if (k >= 0) r_sel = k;
        end
        if (r_sel >= 0 && !rng_chance(rng, r_gap_pct)) begin
          rt = rd_q[r_sel];
          axi.r_valid <= 1'b1;
          axi.r_id <= rt.id;
          axi.r_data <= read_beat(beat_addr(rt.addr, rt.size, rt.beat));
          axi.r_resp <= beat_resp(beat_addr(rt.addr, rt.size, rt.beat));
          axi.r_last <= (rt.beat == rt.len);
        end else begin
          axi.r_valid <= 1'b0;
        end
      end
      // B
      if (axi.b_valid && axi.b_ready) begin
        stat_b++;
        b_q.delete(b_sel);
        b_sel = -1;
      end
      if (!(axi.b_valid && !axi.b_ready)) begin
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
      axi.aw_ready <= rng_chance(rng, aw_ready_pct);
      axi.w_ready <= rng_chance(rng, w_ready_pct);
    end
  end

endmodule
