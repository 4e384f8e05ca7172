// wh_biu: bus interface unit. Joins the I-cache and D-cache memory ports (wh_mem_if) onto one
// AXI4 master (core clock side of the asynchronous bridge).
// Function: round-robin arbitration per channel; AXI IDs from two pools (reads 0..7, writes 0..7),
//   the lowest free one per transaction; responses routed back by ID through owner tables, so the
//   slave may complete and interleave them in any order. Line reads are WRAP bursts from the
//   critical beat, line writes INCR bursts at the line address, single requests one beat of their
//   size; AxPROT and AxCACHE from the requester, privilege and kind. Exclusive single beats set
//   AxLOCK; an exclusive write takes the AXI ID of the last exclusive read once that write ID is
//   free; EXOKAY is passed back. W beats follow AW order without interleaving (a FIFO of granted
//   writes). rd_resp_err is sticky over a transaction; wr_resp_err from BRESP. Protocol
//   violations of the slave (unknown ID, RLAST early or missing, a write response before the
//   data) are dropped and reported on proto_err_*; the hit access completes (an error beat; a
//   write answered early waits for a response after its data); an ID left waiting by one (drain
//   after a missing RLAST, a write answered early) is released by a timeout of 1,025 to 2,048
//   cycles, such a write completing with an error (bus interface chapter).
// Latency: a request granted in t is on the AXI channel (AR/AW output registers) in t+1; a
//   response beat (a violation) from AXI in t is on the requester's port (proto_err_*) in t+1.
// Handshakes: wh_mem_if valid/ready on requests (ready needs a free ID, a free output register and
//   sys_ready); read beats and write responses are never back-pressured.
module wh_biu #(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST
) (
  input logic            clk,
  input logic            rst_n,
  // The system side of the bridge is out of reset (synchronized into core_clk)
  input logic            sys_ready,
  // Requesters
  wh_mem_if.biu          icache,
  wh_mem_if.biu          dcache,
  // AXI4 master, core clock
  wh_axi_if.master       axi,
  // Protocol violation of the slave (mwhbuserr): one report a cycle, `more` when another
  // violation of the same cycle is not reported
  output logic           proto_err_valid,
  output wh_core_pkg::buserr_cause_e proto_err_cause,
  output logic [wh_core_pkg::AXI_ID_BITS-1:0] proto_err_id,
  output logic           proto_err_more
);
  import wh_core_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameters and checks
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_IDS = 8;  // per pool; AXI ID bit 3 is always 0
  localparam int unsigned ID_IDX_BITS = $clog2(NUM_IDS);
  localparam int unsigned SRC_ID_BITS = 4;  // widest requester id carried in the tables
  localparam int unsigned NUM_SRC = 2;
  localparam int unsigned SRC_ICACHE = 0;
  localparam int unsigned SRC_DCACHE = 1;
  localparam logic [2:0] SIZE_BUS = 3'($clog2(BUS_DATA_BITS / 8));
  localparam logic [7:0] LEN_LINE = 8'(LINE_BEATS - 1);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned BEAT_BITS = $clog2(LINE_BEATS);
  localparam int unsigned BEAT_OFFSET_BITS = $clog2(BUS_DATA_BITS / 8);
  localparam logic [3:0] CACHE_WB_ALLOC = 4'b1111;
  localparam logic [3:0] CACHE_DEVICE = 4'b0000;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;

  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_biu: unsupported configuration record");
  end
  if (icache.ID_BITS > SRC_ID_BITS || dcache.ID_BITS > SRC_ID_BITS) begin : g_check_ids
    $fatal(1, "wh_biu: requester id wider than the owner table");
  end
  if (AXI_ID_BITS < ID_IDX_BITS) begin : g_check_axi_id
    $fatal(1, "wh_biu: AXI ID too narrow for the ID pools");
  end

  typedef logic [SRC_ID_BITS-1:0] src_id_t;
  typedef logic [ID_IDX_BITS-1:0] pool_idx_t;

  // Owner of an outstanding AXI transaction
  typedef struct packed {
    logic src;          // SRC_ICACHE or SRC_DCACHE
    src_id_t src_id;
  } owner_t;

  // ---------------------------------------------------------------------------
  // Requests of both sources in a common form
  // ---------------------------------------------------------------------------
  typedef struct packed {
    paddr_t addr;
    logic line;
    logic [2:0] size;
    logic priv;
    logic excl;
    src_id_t src_id;
  } mem_req_t;

  logic [NUM_SRC-1:0] rd_req_valid;
  mem_req_t rd_req [NUM_SRC];
  logic [NUM_SRC-1:0] wr_req_valid;
  mem_req_t wr_req [NUM_SRC];

  always_comb begin : p_requests
    rd_req_valid = {dcache.rd_req_valid, icache.rd_req_valid};
    wr_req_valid = {dcache.wr_req_valid, icache.wr_req_valid};
    rd_req[SRC_ICACHE] = '{
        addr: icache.rd_req_addr,
        line: icache.rd_req_line,
        size: icache.rd_req_size,
        priv: icache.rd_req_priv,
        excl: icache.rd_req_excl,
        src_id: src_id_t'(icache.rd_req_id)
    };
    rd_req[SRC_DCACHE] = '{
        addr: dcache.rd_req_addr,
        line: dcache.rd_req_line,
        size: dcache.rd_req_size,
        priv: dcache.rd_req_priv,
        excl: dcache.rd_req_excl,
        src_id: src_id_t'(dcache.rd_req_id)
    };
    wr_req[SRC_ICACHE] = '{
        addr: icache.wr_req_addr,
        line: icache.wr_req_line,
        size: icache.wr_req_size,
        priv: icache.wr_req_priv,
        excl: icache.wr_req_excl,
        src_id: src_id_t'(icache.wr_req_id)
    };
    wr_req[SRC_DCACHE] = '{
        addr: dcache.wr_req_addr,
        line: dcache.wr_req_line,
        size: dcache.wr_req_size,
        priv: dcache.wr_req_priv,
        excl: dcache.wr_req_excl,
        src_id: src_id_t'(dcache.wr_req_id)
    };
  end

  // ---------------------------------------------------------------------------
  // Violation timeout: a free-running counter ticks every 2**VIOL_TICK_BITS cycles; an ID held
  // after a protocol violation is released at the second tick after it
  // ---------------------------------------------------------------------------
  localparam int unsigned VIOL_TICK_BITS = 10;

  logic [VIOL_TICK_BITS-1:0] viol_timer_q;
  logic viol_tick;

  assign viol_tick = viol_timer_q == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      viol_timer_q <= '0;
    end else begin
      viol_timer_q <= viol_timer_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ID pools: lowest free ID
  // ---------------------------------------------------------------------------
  logic [NUM_IDS-1:0] rd_id_busy_q;
  logic [NUM_IDS-1:0] wr_id_busy_q;
  logic rd_id_free_valid;
  pool_idx_t rd_id_free;
  logic [NUM_IDS-1:0] rd_id_free_onehot;
  logic wr_id_free_valid;
  pool_idx_t wr_id_free;

  wh_prio_enc #(
      .N(NUM_IDS)
  ) u_rd_id_enc (
      .in    (~rd_id_busy_q),
      .valid (rd_id_free_valid),
      .index (rd_id_free),
      .onehot(rd_id_free_onehot)
  );

  wh_prio_enc #(
      .N(NUM_IDS)
  ) u_wr_id_enc (
      .in    (~wr_id_busy_q),
      .valid (wr_id_free_valid),
      .index (wr_id_free),
      .onehot()
  );

  // ---------------------------------------------------------------------------
  // Read address: arbitration, ID allocation, output register
  // ---------------------------------------------------------------------------
  logic [NUM_SRC-1:0] rd_grant;
  logic rd_grant_src;
  logic ar_out_valid_q;
  logic ar_out_free;
  logic ar_take;
  mem_req_t ar_req_sel;

  assign ar_out_free = !ar_out_valid_q || axi.ar_ready;
  assign ar_take = (|rd_req_valid) && rd_id_free_valid && ar_out_free && sys_ready;

  wh_arb_rr #(
      .N(NUM_SRC)
  ) u_rd_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (rd_req_valid),
      .grant_onehot(rd_grant),
      .advance     (ar_take)
  );

  assign rd_grant_src = rd_grant[SRC_DCACHE];
  assign ar_req_sel = rd_grant_src ? rd_req[SRC_DCACHE] : rd_req[SRC_ICACHE];
  assign icache.rd_req_ready = ar_take && rd_grant[SRC_ICACHE];
  assign dcache.rd_req_ready = ar_take && rd_grant[SRC_DCACHE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_out_valid_q <= 1'b0;
    end else if (ar_out_free) begin
      ar_out_valid_q <= ar_take;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      axi.ar_id <= AXI_ID_BITS'(rd_id_free);
      // A line starts at its critical beat and wraps at the line boundary
      axi.ar_addr <= ar_req_sel.line ?
          {ar_req_sel.addr[PADDR_BITS-1:BEAT_OFFSET_BITS], BEAT_OFFSET_BITS'(0)} :
          ar_req_sel.addr;
      axi.ar_len <= ar_req_sel.line ? LEN_LINE : 8'd0;
      axi.ar_size <= ar_req_sel.line ? SIZE_BUS : ar_req_sel.size;
      axi.ar_burst <= ar_req_sel.line ? BURST_WRAP : BURST_INCR;
      axi.ar_cache <= ar_req_sel.line ? CACHE_WB_ALLOC : CACHE_DEVICE;
      // Instruction, secure, privileged
      axi.ar_prot <= {rd_grant_src == 1'(SRC_ICACHE), 1'b0, ar_req_sel.priv};
      axi.ar_lock <= ar_req_sel.excl;
    end
  end

  // AXI ID of the last exclusive read: its exclusive write must carry the same ID. Only the
  // D-cache makes exclusive accesses, one pair at a time.
  pool_idx_t excl_id_q;

  always_ff @(posedge clk) begin
    if (ar_take && ar_req_sel.excl) begin
      excl_id_q <= rd_id_free;
    end
  end

  assign axi.ar_valid = ar_out_valid_q;
  assign axi.ar_qos = '0;

  // ---------------------------------------------------------------------------
  // Read owner table, burst checks and response routing
  // ---------------------------------------------------------------------------
  owner_t rd_owner_q [NUM_IDS];
  logic [NUM_IDS-1:0] rd_err_q;    // an earlier beat of the transaction failed
  logic [NUM_IDS-1:0] rd_line_q;   // the burst has LINE_BEATS beats (else one)
  logic [NUM_IDS-1:0] rd_drain_q;  // RLAST was missing: beats are dropped until RLAST
  logic [NUM_IDS-1:0] rd_drain_aged_q;  // a timeout tick has passed during the drain
  logic [NUM_IDS-1:0] rd_sent_q;   // the AR was transferred at this port
  logic [BEAT_BITS-1:0] rd_beat_q [NUM_IDS];  // beats received
  pool_idx_t r_idx;
  logic r_beat;
  logic r_known;      // the ID has a read outstanding
  logic r_last_due;   // this beat is the burst's last one
  logic r_early;      // RLAST before the last beat
  logic r_missing;    // the last beat without RLAST
  logic r_drop;       // not delivered: unknown ID, or a beat after a missing RLAST
  logic r_deliver;
  logic r_end;        // the transaction ends for its requester
  logic r_free;       // the ID is returned to the pool by this beat
  logic [NUM_IDS-1:0] r_hit;          // the beat is one of this ID's read
  logic [NUM_IDS-1:0] rd_drain_end;   // the violation timeout ends the ID's drain
  logic [NUM_IDS-1:0] rd_id_release;  // the ID is returned to the pool
  logic [NUM_IDS-1:0] rd_drain_next;
  logic [NUM_IDS-1:0] rd_drain_aged_next;
  logic r_beat_err;
  owner_t r_owner;

  assign r_idx = pool_idx_t'(axi.r_id);
  assign r_beat = axi.r_valid;
  assign r_owner = rd_owner_q[r_idx];
  // Outstanding from the AR handshake (at this port, and at the system port behind the
  // bridge); IDs of the pool have bit 3 (and any bit above the index) clear
  assign r_known = rd_id_busy_q[r_idx] && rd_sent_q[r_idx] && !axi.r_unknown &&
      (axi.r_id >> ID_IDX_BITS) == '0;
  assign r_last_due = !rd_line_q[r_idx] || rd_beat_q[r_idx] == BEAT_BITS'(LINE_BEATS - 1);
  assign r_early = r_beat && r_known && !rd_drain_q[r_idx] && axi.r_last && !r_last_due;
  assign r_missing = r_beat && r_known && !rd_drain_q[r_idx] && !axi.r_last && r_last_due;
  assign r_drop = !r_known || rd_drain_q[r_idx];
  assign r_deliver = r_beat && !r_drop;
  // A wrong RLAST ends the transaction with an error beat, so that its requester neither
  // waits for beats that will not come nor takes beats of another burst
  assign r_end = axi.r_last || r_missing;
  assign r_free = r_beat && r_known && axi.r_last;
  assign r_beat_err = axi.r_resp[1] || rd_err_q[r_idx] || r_early || r_missing;
  assign axi.r_ready = 1'b1;

  // A drain ends with a beat with RLAST or, for a slave that never sends one, at the second
  // timeout tick after the missing RLAST (a late beat of the ID after that is not outstanding)
  assign r_hit = (r_beat && r_known) ? (NUM_IDS'(1) << r_idx) : '0;
  assign rd_drain_end = viol_tick ? (rd_drain_q & rd_drain_aged_q) : '0;
  assign rd_id_release = (r_free ? r_hit : '0) | rd_drain_end;
  // A missing RLAST starts the drain (its first tick ages it); RLAST or the timeout ends it
  assign rd_drain_next = (rd_drain_q | (r_missing ? r_hit : '0)) &
      ~(axi.r_last ? r_hit : '0) & ~rd_drain_end;
  assign rd_drain_aged_next = rd_drain_q & (viol_tick ? ~rd_drain_aged_q : rd_drain_aged_q) &
      ~(r_missing ? r_hit : '0);

  always_ff @(posedge clk) begin
    if (ar_take) begin
      rd_owner_q[rd_id_free] <= '{src: rd_grant_src, src_id: ar_req_sel.src_id};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_id_busy_q <= '0;
      rd_sent_q <= '0;
    end else begin
      // An ID is never allocated and released in the same cycle
      rd_id_busy_q <= (rd_id_busy_q & ~rd_id_release) | (ar_take ? rd_id_free_onehot : '0);
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (axi.ar_valid && axi.ar_ready && axi.ar_id == AXI_ID_BITS'(i)) begin
          rd_sent_q[i] <= 1'b1;
        end else if (rd_id_release[i]) begin
          rd_sent_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_err_q <= '0;
      rd_line_q <= '0;
      rd_drain_q <= '0;
      rd_drain_aged_q <= '0;
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        rd_beat_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (ar_take && rd_id_free_onehot[i]) begin
          rd_err_q[i] <= 1'b0;
          rd_line_q[i] <= ar_req_sel.line;
          rd_drain_q[i] <= 1'b0;
          rd_drain_aged_q[i] <= 1'b0;
          rd_beat_q[i] <= '0;
        end else begin
          if (r_hit[i]) begin
            rd_err_q[i] <= r_beat_err && !r_end;
            rd_beat_q[i] <= rd_beat_q[i] + 1'b1;
          end
          rd_drain_q[i] <= rd_drain_next[i];
          rd_drain_aged_q[i] <= rd_drain_aged_next[i];
        end
      end
    end
  end

  // Response register: one cycle from the AXI beat to the requester
  logic [NUM_SRC-1:0] rd_resp_valid_q;
  src_id_t rd_resp_id_q;
  bus_data_t rd_resp_data_q;
  logic rd_resp_last_q;
  logic rd_resp_err_q;
  logic rd_resp_exokay_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_resp_valid_q <= '0;
    end else begin
      rd_resp_valid_q[SRC_ICACHE] <= r_deliver && (r_owner.src == 1'(SRC_ICACHE));
      rd_resp_valid_q[SRC_DCACHE] <= r_deliver && (r_owner.src == 1'(SRC_DCACHE));
    end
  end

  always_ff @(posedge clk) begin
    if (r_deliver) begin
      rd_resp_id_q <= r_owner.src_id;
      rd_resp_data_q <= axi.r_data;
      rd_resp_last_q <= r_end;
      rd_resp_err_q <= r_beat_err;
      rd_resp_exokay_q <= (axi.r_resp == AXI_RESP_EXOKAY) && !r_early && !r_missing;
    end
  end

  assign icache.rd_resp_valid = rd_resp_valid_q[SRC_ICACHE];
  assign icache.rd_resp_id = rd_resp_id_q[icache.ID_BITS-1:0];
  assign icache.rd_resp_data = rd_resp_data_q;
  assign icache.rd_resp_last = rd_resp_last_q;
  assign icache.rd_resp_err = rd_resp_err_q;
  assign icache.rd_resp_exokay = rd_resp_exokay_q;
  assign dcache.rd_resp_valid = rd_resp_valid_q[SRC_DCACHE];
  assign dcache.rd_resp_id = rd_resp_id_q[dcache.ID_BITS-1:0];
  assign dcache.rd_resp_data = rd_resp_data_q;
  assign dcache.rd_resp_last = rd_resp_last_q;
  assign dcache.rd_resp_err = rd_resp_err_q;
  assign dcache.rd_resp_exokay = rd_resp_exokay_q;

  // ---------------------------------------------------------------------------
  // Write address: arbitration, ID allocation, output register, W order
  // ---------------------------------------------------------------------------
  localparam int unsigned W_ORDER_DEPTH = NUM_IDS;

  // Source of a granted write waiting for (or sending) its data beats; the source marks
  // the write's last beat with wr_data_last
  typedef logic w_order_t;

  logic [NUM_SRC-1:0] wr_grant;
  logic wr_grant_src;
  logic aw_out_valid_q;
  logic aw_out_free;
  logic aw_take;
  mem_req_t aw_req_sel;
  logic w_order_push_ready;
  logic w_order_pop_valid;
  logic w_order_pop_ready;
  w_order_t w_order_head;

  // An exclusive write takes the ID of its exclusive read, once that write ID is free
  pool_idx_t aw_id;
  logic aw_id_ok;
  logic [NUM_IDS-1:0] aw_id_onehot;

  assign aw_id = aw_req_sel.excl ? excl_id_q : wr_id_free;
  assign aw_id_ok = aw_req_sel.excl ? !wr_id_busy_q[excl_id_q] : wr_id_free_valid;
  assign aw_id_onehot = NUM_IDS'(1) << aw_id;
  assign aw_out_free = !aw_out_valid_q || axi.aw_ready;
  assign aw_take = (|wr_req_valid) && aw_id_ok && aw_out_free && w_order_push_ready && sys_ready;

  wh_arb_rr #(
      .N(NUM_SRC)
  ) u_wr_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (wr_req_valid),
      .grant_onehot(wr_grant),
      .advance     (aw_take)
  );

  assign wr_grant_src = wr_grant[SRC_DCACHE];
  assign aw_req_sel = wr_grant_src ? wr_req[SRC_DCACHE] : wr_req[SRC_ICACHE];
  assign icache.wr_req_ready = aw_take && wr_grant[SRC_ICACHE];
  assign dcache.wr_req_ready = aw_take && wr_grant[SRC_DCACHE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_out_valid_q <= 1'b0;
    end else if (aw_out_free) begin
      aw_out_valid_q <= aw_take;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      axi.aw_id <= AXI_ID_BITS'(aw_id);
      axi.aw_addr <= aw_req_sel.line ? {aw_req_sel.addr[PADDR_BITS-1:6], 6'b0}
                                     : aw_req_sel.addr;
      axi.aw_len <= aw_req_sel.line ? LEN_LINE : 8'd0;
      axi.aw_size <= aw_req_sel.line ? SIZE_BUS : aw_req_sel.size;
      axi.aw_cache <= aw_req_sel.line ? CACHE_WB_ALLOC : CACHE_DEVICE;
      // Data, secure, privileged
      axi.aw_prot <= {1'b0, 1'b0, aw_req_sel.priv};
      axi.aw_lock <= aw_req_sel.excl;
    end
  end

  assign axi.aw_valid = aw_out_valid_q;
  assign axi.aw_burst = BURST_INCR;
  assign axi.aw_qos = '0;

  wh_fifo_sync #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_take),
      .push_ready(w_order_push_ready),
      .push_data (wr_grant_src),
      .pop_valid (w_order_pop_valid),
      .pop_ready (w_order_pop_ready),
      .pop_data  (w_order_head),
      .count     ()
  );

  // ---------------------------------------------------------------------------
  // Write data: beats of the oldest granted write, through an output register
  // ---------------------------------------------------------------------------
  logic w_src_valid;
  logic w_src_last;
  logic w_out_valid_q;
  logic w_out_free;
  logic w_take;

  assign w_src_valid = w_order_pop_valid
      && (w_order_head ? dcache.wr_data_valid : icache.wr_data_valid);
  assign w_src_last = w_order_head ? dcache.wr_data_last : icache.wr_data_last;
  assign w_out_free = !w_out_valid_q || axi.w_ready;
  assign w_take = w_src_valid && w_out_free;
  assign w_order_pop_ready = w_take && w_src_last;
  assign icache.wr_data_ready = w_take && (w_order_head == 1'(SRC_ICACHE));
  assign dcache.wr_data_ready = w_take && (w_order_head == 1'(SRC_DCACHE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_out_valid_q <= 1'b0;
    end else if (w_out_free) begin
      w_out_valid_q <= w_take;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      axi.w_data <= w_order_head ? dcache.wr_data : icache.wr_data;
      axi.w_strb <= w_order_head ? dcache.wr_strb : icache.wr_strb;
      axi.w_last <= w_src_last;
    end
  end

  assign axi.w_valid = w_out_valid_q;

  // ---------------------------------------------------------------------------
  // Write owner table, response check and routing
  // ---------------------------------------------------------------------------
  owner_t wr_owner_q [NUM_IDS];
  pool_idx_t b_idx;
  logic b_known;      // the ID has a write outstanding at this port and the system port
  logic b_known_here; // an AW of the ID was transferred at this port
  logic b_sent_here;  // its last W beat left this port
  logic b_ok;         // a response to a write whose data was sent: the completion
  logic b_early;      // a response to an outstanding write before its data was sent
  logic b_resp_valid;

  // A write answered early (b_early) waits for a response after its data; at the second
  // timeout tick after the first early response it is marked expired and completes without
  // one, with an error, once its data has been sent. wr_scan_q steps through the IDs in
  // cycles without a response on the B channel, when the tracker's lookup is free for it.
  logic [NUM_IDS-1:0] wr_early_q;
  logic [NUM_IDS-1:0] wr_early_aged_q;
  logic [NUM_IDS-1:0] wr_expired_q;
  pool_idx_t wr_scan_q;
  logic wr_timeout_done;  // the write of wr_scan_q completes by timeout
  logic wr_done;          // a write completes: its response, or by timeout
  pool_idx_t wr_done_idx;
  logic [NUM_IDS-1:0] wr_done_onehot;
  logic [NUM_IDS-1:0] wr_early_set;
  logic [AXI_ID_BITS-1:0] trk_id;  // ID looked up in the tracker
  owner_t wr_done_owner;

  assign b_idx = pool_idx_t'(axi.b_id);
  // Behind the bridge the system side checks the response against the port's handshakes
  // (b_unknown, b_unsent); attached to a slave directly, this port's own record does
  assign b_known = wr_id_busy_q[b_idx] && (axi.b_id >> ID_IDX_BITS) == '0 && b_known_here &&
      !axi.b_unknown;
  assign b_ok = b_known && b_sent_here && !axi.b_unsent;
  assign b_early = axi.b_valid && b_known && !b_ok;
  assign b_resp_valid = axi.b_valid && b_ok;
  assign axi.b_ready = 1'b1;

  assign trk_id = axi.b_valid ? axi.b_id : AXI_ID_BITS'(wr_scan_q);
  assign wr_timeout_done = !axi.b_valid && wr_expired_q[wr_scan_q] && b_known_here &&
      b_sent_here;
  assign wr_done = b_resp_valid || wr_timeout_done;
  assign wr_done_idx = axi.b_valid ? b_idx : wr_scan_q;
  assign wr_done_onehot = wr_done ? (NUM_IDS'(1) << wr_done_idx) : '0;
  assign wr_done_owner = wr_owner_q[wr_done_idx];
  assign wr_early_set = b_early ? (NUM_IDS'(1) << b_idx) : '0;

  wh_axi_wr_track #(
      .ID_BITS(AXI_ID_BITS),
      .DEPTH  (NUM_IDS)
  ) u_wr_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .aw_fire    (axi.aw_valid && axi.aw_ready),
      .aw_id      (axi.aw_id),
      .w_last_fire(axi.w_valid && axi.w_ready && axi.w_last),
      .b_fire     (wr_done),
      .b_id       (trk_id),
      .b_known    (b_known_here),
      .b_sent     (b_sent_here),
      .b_ok       ()
  );

  always_ff @(posedge clk) begin
    if (aw_take) begin
      wr_owner_q[aw_id] <= '{src: wr_grant_src, src_id: aw_req_sel.src_id};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_id_busy_q <= '0;
    end else begin
      // An ID is never allocated and completed in the same cycle
      wr_id_busy_q <= (wr_id_busy_q & ~wr_done_onehot) | (aw_take ? aw_id_onehot : '0);
    end
  end

  // Early-answered writes: the timer starts with the first early response of the write
  logic [NUM_IDS-1:0] wr_early_next;
  logic [NUM_IDS-1:0] wr_early_aged_next;
  logic [NUM_IDS-1:0] wr_expired_next;

  assign wr_early_next = (wr_early_q | wr_early_set) & ~wr_done_onehot;
  assign wr_early_aged_next = wr_early_q & ~wr_done_onehot &
      (wr_early_aged_q | {NUM_IDS{viol_tick}});
  assign wr_expired_next = (wr_expired_q | (viol_tick ? wr_early_q & wr_early_aged_q : '0)) &
      ~wr_done_onehot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_early_q <= '0;
      wr_early_aged_q <= '0;
      wr_expired_q <= '0;
      wr_scan_q <= '0;
    end else begin
      wr_early_q <= wr_early_next;
      wr_early_aged_q <= wr_early_aged_next;
      wr_expired_q <= wr_expired_next;
      if (!axi.b_valid) begin
        wr_scan_q <= wr_scan_q + 1'b1;
      end
    end
  end

  logic [NUM_SRC-1:0] wr_resp_valid_q;
  src_id_t wr_resp_id_q;
  logic wr_resp_err_q;
  logic wr_resp_exokay_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_resp_valid_q <= '0;
    end else begin
      wr_resp_valid_q[SRC_ICACHE] <= wr_done && (wr_done_owner.src == 1'(SRC_ICACHE));
      wr_resp_valid_q[SRC_DCACHE] <= wr_done && (wr_done_owner.src == 1'(SRC_DCACHE));
    end
  end

  // A completion by timeout carries an error: whether the slave wrote the data is unknown
  always_ff @(posedge clk) begin
    if (wr_done) begin
      wr_resp_id_q <= wr_done_owner.src_id;
      wr_resp_err_q <= !axi.b_valid || axi.b_resp[1];
      wr_resp_exokay_q <= axi.b_valid && (axi.b_resp == AXI_RESP_EXOKAY);
    end
  end

  assign icache.wr_resp_valid = wr_resp_valid_q[SRC_ICACHE];
  assign icache.wr_resp_id = wr_resp_id_q[icache.ID_BITS-1:0];
  assign icache.wr_resp_err = wr_resp_err_q;
  assign icache.wr_resp_exokay = wr_resp_exokay_q;
  assign dcache.wr_resp_valid = wr_resp_valid_q[SRC_DCACHE];
  assign dcache.wr_resp_id = wr_resp_id_q[dcache.ID_BITS-1:0];
  assign dcache.wr_resp_err = wr_resp_err_q;
  assign dcache.wr_resp_exokay = wr_resp_exokay_q;

  // ---------------------------------------------------------------------------
  // Protocol violations of the slave: registered report, read channel first
  // ---------------------------------------------------------------------------
  logic r_violation;
  logic b_violation;
  buserr_cause_e r_cause;
  buserr_cause_e b_cause;
  logic proto_valid_q;
  logic proto_more_q;
  buserr_cause_e proto_cause_q;
  logic [AXI_ID_BITS-1:0] proto_id_q;

  assign r_violation = r_beat && (!r_known || r_early || r_missing);
  assign r_cause = !r_known ? BUSERR_R_NO_TXN : (r_early ? BUSERR_RLAST_EARLY :
                                                           BUSERR_RLAST_MISSING);
  assign b_violation = axi.b_valid && !b_ok;
  assign b_cause = b_known ? BUSERR_B_EARLY : BUSERR_B_NO_TXN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      proto_valid_q <= 1'b0;
      proto_more_q <= 1'b0;
    end else begin
      proto_valid_q <= r_violation || b_violation;
      proto_more_q <= r_violation && b_violation;
    end
  end

  always_ff @(posedge clk) begin
    if (r_violation || b_violation) begin
      proto_cause_q <= r_violation ? r_cause : b_cause;
      proto_id_q <= r_violation ? axi.r_id : axi.b_id;
    end
  end

  assign proto_err_valid = proto_valid_q;
  assign proto_err_more = proto_more_q;
  assign proto_err_cause = proto_cause_q;
  assign proto_err_id = proto_id_q;

endmodule
