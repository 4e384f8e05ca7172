// wh_tb_axi_slave: AXI4 slave memory agent on the system clock. Serves the core's
// reads and writes from the sparse memory (cacheable region) and the I/O devices.
// - Latency: the first R beat of a read is offered no earlier than mem_latency core
//   cycles after its AR handshake (counted from the AR edge to the edge that
//   transfers the beat; the system-clock grid adds up to one core cycle), plus a
//   random 0..mem_jitter; a B response mem_write_latency core cycles after the last W
//   beat. Beats of a burst follow at one a system cycle unless throttled.
// - Back-pressure on every channel: ARREADY, AWREADY and WREADY low, and R and B
//   offers withheld, with the configured chances per cycle; a valid once offered is
//   held with a stable payload until its handshake.
// - Completion order: AR order, or (mem_ooo) any ready transaction, with interleaving
//   of read beats of different IDs (mem_interleave).
// - Errors: a transaction that touches an error region gets its SLVERR/DECERR on
//   every beat (reads) or its B response (writes); a failed write changes nothing.
//   Unmapped I/O addresses answer DECERR. A transient fetch error (wh_tb_axi_fetch_error,
//   +axi_fetch_err_*): the n-th instruction read of one line fails, every other read of it
//   is served.
// - Protocol checks against the integration chapter's AXI usage (fail the test): read
//   or write ID reused while outstanding, burst not INCR, a line transfer that is not
//   4 beats of 16 bytes aligned to 64 bytes in cacheable memory, a single beat not
//   aligned to its size, a burst crossing 4 KiB, a wrong WLAST, and a W beat presented
//   before its AW (integration chapter, "Bursts and sizes": a W beat of a transaction is
//   presented only once its AW has been presented, AWVALID high or already accepted),
//   checked exactly on every edge: the beat on the channel belongs to the burst after
//   the completed ones, whose AW is that many AW handshakes plus one, or the AW valid now.
// - Write data before the address (+axi_w_first=<n>, n > 0): AXI4 lets a slave raise
//   WREADY before AWREADY. WREADY then does not wait for an accepted AW, and AWREADY is
//   held low until AWVALID has been high for n system cycles, so that a W burst is taken
//   whole while its AW waits; beats taken ahead of their AW are kept in order and
//   attached to the AWs as they are accepted. Without it, the slave takes write data
//   only for an address it has accepted (a slave may wait for AWVALID before WREADY).
// - Attributes: every AR and AW goes to wh_tb_axi_attr (AxCACHE and AxPROT against the
//   access that caused it).
// - Exclusive accesses (AXI4 specification, "Exclusive accesses"): an exclusive read sets
//   the monitor of its ID on its bytes when its data is read and answers EXOKAY; an
//   exclusive write answers EXOKAY and writes only if its ID's monitor still covers the same
//   bytes, else OKAY and nothing is written; any write to monitored bytes (the core's own
//   write-backs, another master's write through external_write) clears the monitors it
//   overlaps. +axi_excl=0: no exclusive support (OKAY to both; an exclusive write writes, as
//   at a slave that ignores AxLOCK). +axi_excl_fail=<percent>: exclusive writes whose
//   monitor holds fail anyway at that rate (a monitor lost to another master's access).
//   The core may lock only single 8-byte beats, and an exclusive write must follow an
//   exclusive read of the same ID and bytes (checked).
// - Protocol violations on purpose (wh_tb_axi_violation, +axi_violations): extra R
//   beats and B responses for IDs with nothing outstanding, an extra B before a write's
//   data (for a write-back also as its only B), and RLAST early or missing on the line
//   reads of violation regions.
// - A transient read error (wh_tb_axi_read_error, +axi_read_err_*): the n-th data read of
//   one line fails (with its RLAST broken if asked), every other access of it is served.
typedef class wh_tb_axi_attr;

class wh_tb_axi_slave;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;

  virtual wh_tb_axi_if vif;
  wh_tb_cfg            cfg;
  wh_tb_mem            mem;
  wh_tb_io             io;
  wh_tb_status         status;
  wh_tb_clock_count    clk;
  wh_tb_rng            rng;
  wh_tb_err_region     regions[$];
  wh_tb_axi_attr       attr;  // attribute checks (set by the environment)
  wh_tb_axi_violation  viol;  // violations to inject (set by the environment)
  wh_tb_axi_rewrite    rewrite;  // another master's PTE write (null: none)
  wh_tb_axi_fetch_error fetch_err;  // a transient error of one line's fetches (null: none)
  wh_tb_axi_read_error read_err;  // a transient read error of one line (null: none)

  protected wh_tb_axi_txn reads[$];    // outstanding reads, AR order
  protected wh_tb_axi_txn aw_wait[$];  // writes waiting for data, AW order
  protected wh_tb_axi_txn writes[$];   // writes waiting for their response
  protected wh_tb_axi_txn r_cur;       // read whose beat is offered
  protected wh_tb_axi_txn b_cur;       // write whose response is offered
  // W beats taken before the AW of their burst was accepted (+axi_w_first), in order
  protected bit [127:0] w_early_data[$];
  protected bit [15:0] w_early_strb[$];
  protected bit w_early_last[$];
  protected int unsigned aw_held;      // system cycles the AW on the channel has waited
  // For the W-after-AW rule, since the system reset: AW handshakes, W bursts completed
  protected longint unsigned n_aw_taken;
  protected longint unsigned n_w_bursts;
  protected bit [127:0] r_data_q;      // payload of the offered beat, held until taken
  protected bit arready_q;
  protected bit awready_q;
  protected bit wready_q;
  protected longint unsigned seq;
  // Exclusive monitor per ID: valid, first byte, byte count; the last exclusive read per ID
  protected bit              mon_valid[16];
  protected bit [39:0]       mon_addr[16];
  protected bit [63:0]       mon_bytes[16];
  protected bit              excl_rd_seen[16];
  protected bit [39:0]       excl_rd_addr[16];
  // The last exclusive read answered OKAY (no exclusive support): the core may follow it
  // with an ordinary write of the same doubleword
  protected bit              okay_excl_valid;
  protected bit [39:0]       okay_excl_addr;
  bit                        excl_enabled;
  int unsigned               excl_fail_pct;

  // Statistics
  longint unsigned n_reads;
  longint unsigned n_writes;
  longint unsigned n_read_beats;
  longint unsigned n_write_beats;
  longint unsigned n_err_reads;
  longint unsigned n_err_writes;
  longint unsigned n_excl_reads;
  longint unsigned n_excl_ok;      // exclusive writes performed (EXOKAY)
  longint unsigned n_excl_lost;    // exclusive writes refused (OKAY, nothing written)
  longint unsigned n_excl_plain;   // exclusive writes without exclusive support (written)
  longint unsigned n_out_of_order;
  longint unsigned n_interleaved;
  longint unsigned n_ar_stall;   // cycles with ARVALID high and ARREADY low
  longint unsigned n_aw_stall;
  longint unsigned n_w_stall;
  longint unsigned n_r_withheld;  // cycles with a ready beat not offered
  longint unsigned n_b_withheld;
  longint unsigned n_w_before_aw;  // W bursts complete before the handshake of their AW
  longint unsigned lat_min;
  longint unsigned lat_max;
  int unsigned     max_outstanding_reads;
  int unsigned     max_outstanding_writes;

  function new(virtual wh_tb_axi_if vif_arg, wh_tb_cfg cfg_arg, wh_tb_mem mem_arg, wh_tb_io io_arg,
               wh_tb_status status_arg, wh_tb_clock_count clk_arg);
    vif = vif_arg;
    cfg = cfg_arg;
    mem = mem_arg;
    io = io_arg;
    status = status_arg;
    clk = clk_arg;
    rng = new(64'(cfg.seed), 64'hA71);
    if (!$value$plusargs("axi_excl=%d", excl_enabled)) excl_enabled = 1'b1;
    if (!$value$plusargs("axi_excl_fail=%d", excl_fail_pct)) excl_fail_pct = 0;
    clear_stats();
    drop_all();
  endfunction

  function void clear_stats();
    n_reads = 0;
    n_writes = 0;
    n_read_beats = 0;
    n_write_beats = 0;
    n_err_reads = 0;
    n_err_writes = 0;
    n_excl_reads = 0;
    n_excl_ok = 0;
    n_excl_lost = 0;
    n_excl_plain = 0;
    n_out_of_order = 0;
    n_interleaved = 0;
    n_ar_stall = 0;
    n_aw_stall = 0;
    n_w_stall = 0;
    n_r_withheld = 0;
    n_b_withheld = 0;
    n_w_before_aw = 0;
    lat_min = '1;
    lat_max = 0;
    max_outstanding_reads = 0;
    max_outstanding_writes = 0;
  endfunction

  function void add_region(wh_tb_err_region r);
    regions.push_back(r);
  endfunction

  function int unsigned outstanding();
    return reads.size() + aw_wait.size() + writes.size();
  endfunction

  // Transactions are lost when the system reset is asserted.
  protected function void drop_all();
    reads.delete();
    aw_wait.delete();
    writes.delete();
    r_cur = null;
    b_cur = null;
    w_early_data.delete();
    w_early_strb.delete();
    w_early_last.delete();
    aw_held = 0;
    n_aw_taken = 0;
    n_w_bursts = 0;
    arready_q = 1'b0;
    awready_q = 1'b0;
    wready_q = 1'b0;
    foreach (mon_valid[i]) begin
      mon_valid[i] = 1'b0;
      excl_rd_seen[i] = 1'b0;
    end
    okay_excl_valid = 1'b0;
  endfunction

  // A write of bytes [addr, addr + bytes) clears every monitor it overlaps
  function void monitor_clear(bit [63:0] addr, bit [63:0] bytes);
    foreach (mon_valid[i]) begin
      if (mon_valid[i] && addr < 64'(mon_addr[i]) + mon_bytes[i] &&
          64'(mon_addr[i]) < addr + bytes) begin
        mon_valid[i] = 1'b0;
      end
    end
  endfunction

  // Another bus master's write: into the memory, clearing the monitors it overlaps
  function void external_write(bit [63:0] addr, bit [63:0] data, int unsigned size);
    mem.write(addr, data, size);
    monitor_clear(addr, 64'(size));
  endfunction

  // The exclusive accesses the core may make: one beat of 8 bytes, aligned, INCR
  protected function void check_exclusive(wh_tb_axi_txn t);
    if (t.len != 8'd0 || t.size != 3'd3 || t.addr[2:0] != 3'd0)
      protocol_error({"an exclusive access that is not one aligned 8-byte beat: ", t.to_string()});
    if (t.is_write && (!excl_rd_seen[t.id] || excl_rd_addr[t.id] != t.addr))
      protocol_error(
          {"an exclusive write without an exclusive read of its ID and address: ", t.to_string()});
  endfunction

  protected function void protocol_error(string m);
    status.fail({"AXI protocol: ", m});
  endfunction

  // One system clock edge (called right after it): handshakes of the edge, then the
  // outputs for the next one.
  function void tick();
    bit aw_fire;
    if (!vif.cb.rst_n) begin
      drop_all();
      drive();
      return;
    end
    count_stalls();
    check_w_order();
    aw_fire = awready_q && vif.cb.awvalid;
    if (r_cur != null && vif.cb.rready) read_beat_done();
    if (b_cur != null && vif.cb.bready) write_resp_done();
    if (arready_q && vif.cb.arvalid) accept_ar();
    if (aw_fire) accept_aw();
    if (wready_q && vif.cb.wvalid) accept_w();
    aw_held = (vif.cb.awvalid && !aw_fire) ? aw_held + 1 : 0;
    choose();
    drive();
  endfunction

  // A W beat on the channel belongs to burst n_w_bursts + 1 (W bursts are in AW order);
  // its AW has been presented if it was accepted (more AW handshakes than completed
  // bursts) or if it is the AW valid now (as many handshakes as completed bursts).
  protected function void check_w_order();
    if (!vif.cb.wvalid) return;
    if (n_aw_taken + 64'(vif.cb.awvalid) > n_w_bursts) return;
    protocol_error($sformatf(
                   "W beat of write burst %0d presented before its AW (%0d AWs %s %0b)",
                   n_w_bursts + 1,
                   n_aw_taken,
                   "accepted, AWVALID",
                   vif.cb.awvalid
                   ));
  endfunction

  protected function void count_stalls();
    if (vif.cb.arvalid && !arready_q) n_ar_stall++;
    if (vif.cb.awvalid && !awready_q) n_aw_stall++;
    if (vif.cb.wvalid && !wready_q) n_w_stall++;
  endfunction

  // Response code of a transaction: an error region it touches, DECERR for unmapped
  // I/O, else OKAY.
  protected function bit [1:0] resp_of(wh_tb_axi_txn t);
    foreach (regions[i]) begin
      if (regions[i].answers_error(64'(t.start_addr()), t.bytes(), t.is_write)) begin
        return regions[i].resp;
      end
    end
    if (wh_tb_io::is_io(64'(t.addr)) && !wh_tb_io::mapped(64'(t.addr), t.bytes())) begin
      return wh_tb_err_region::RESP_DECERR;
    end
    return 2'b00;
  endfunction

  protected function void check_addr_channel(wh_tb_axi_txn t);
    bit        io_access;
    bit [39:0] end_addr;
    bit [39:0] start_addr;
    io_access = wh_tb_io::is_io(64'(t.addr));
    // Line reads wrap from their critical beat; line writes and single beats are INCR
    if (t.len == 8'd3 && !t.is_write) begin
      if (t.burst != 2'b10)
        protocol_error($sformatf(
                       "line read with burst type %0d, not WRAP: %s", t.burst, t.to_string()));
    end else if (t.burst != 2'b01) begin
      protocol_error($sformatf("burst type %0d, not INCR: %s", t.burst, t.to_string()));
    end
    if (t.len == 8'd3) begin
      if (t.size != 3'd4 || t.addr[3:0] != 4'd0 || (t.is_write && t.addr[5:4] != 2'd0) ||
          io_access) begin
        protocol_error({"a 4-beat burst that is not a cacheable 64-byte line: ", t.to_string()});
      end
    end else if (t.len == 8'd0) begin
      if (t.size > 3'd4 || (t.addr & ((40'd1 << t.size) - 40'd1)) != 40'd0) begin
        protocol_error({"a single beat not aligned to its size: ", t.to_string()});
      end
    end else begin
      protocol_error({"burst length is neither 1 nor 4 beats: ", t.to_string()});
    end
    // A WRAP burst covers the aligned block of its bytes
    start_addr = t.start_addr();
    end_addr = start_addr + 40'(t.bytes()) - 40'd1;
    if (((end_addr ^ start_addr) >> 12) != 40'd0)
      protocol_error({"burst crosses 4 KiB: ", t.to_string()});
  endfunction

  protected function void accept_ar();
    wh_tb_axi_txn t;
    t = new(1'b0);
    t.id = vif.cb.arid;
    t.addr = vif.cb.araddr;
    t.len = vif.cb.arlen;
    t.size = vif.cb.arsize;
    t.burst = vif.cb.arburst;
    t.cache = vif.cb.arcache;
    t.prot = vif.cb.arprot;
    t.lock = vif.cb.arlock;
    t.addr_cycle = clk.core;
    t.ready_cycle = clk.core + 64'(cfg.mem_latency) + rng.range(0, 64'(cfg.mem_jitter));
    t.seq = seq++;
    foreach (reads[i]) begin
      if (reads[i].id == t.id)
        protocol_error($sformatf("read ID %0d reused while outstanding: %s", t.id, t.to_string()));
    end
    if (vif.cb.arqos != 4'd0) protocol_error({"ARQOS set: ", t.to_string()});
    check_addr_channel(t);
    if (t.lock) check_exclusive(t);
    if (attr != null) attr.check(t);
    t.resp = resp_of(t);
    if (fetch_err != null) fetch_err.accept(t, clk.core);
    if (read_err != null) read_err.accept(t, clk.core);
    if (t.resp != 2'b00) n_err_reads++;
    else if (t.lock && excl_enabled) t.resp = RESP_EXOKAY;
    if (t.lock) begin
      n_excl_reads++;
      excl_rd_seen[t.id] = 1'b1;
      excl_rd_addr[t.id] = t.addr;
      okay_excl_valid = t.resp == 2'b00;
      okay_excl_addr = t.addr;
    end
    // A line read of a violation region answers its error with its RLAST broken as well
    foreach (regions[i]) begin
      if (regions[i].rlast_break != 3'd0 && t.len == 8'd3 && regions[i].overlaps(
              64'(t.start_addr()), t.bytes()
          )) begin
        t.violation = regions[i].rlast_break;
      end
    end
    if (t.violation == wh_tb_axi_violation::C_RLAST_MISSING && viol != null) viol.missing_read(t);
    n_reads++;
    reads.push_back(t);
    if (reads.size() > max_outstanding_reads) max_outstanding_reads = reads.size();
  endfunction

  protected function void accept_aw();
    wh_tb_axi_txn t;
    t = new(1'b1);
    t.id = vif.cb.awid;
    t.addr = vif.cb.awaddr;
    t.len = vif.cb.awlen;
    t.size = vif.cb.awsize;
    t.burst = vif.cb.awburst;
    t.cache = vif.cb.awcache;
    t.prot = vif.cb.awprot;
    t.lock = vif.cb.awlock;
    t.addr_cycle = clk.core;
    t.seq = seq++;
    foreach (aw_wait[i]) begin
      if (aw_wait[i].id == t.id)
        protocol_error($sformatf("write ID %0d reused: %s", t.id, t.to_string()));
    end
    foreach (writes[i]) begin
      if (writes[i].id == t.id)
        protocol_error($sformatf("write ID %0d reused: %s", t.id, t.to_string()));
    end
    if (vif.cb.awqos != 4'd0) protocol_error({"AWQOS set: ", t.to_string()});
    check_addr_channel(t);
    if (t.lock) check_exclusive(t);
    if (!t.lock && okay_excl_valid && t.addr == okay_excl_addr && t.len == 8'd0 &&
        t.size == 3'd3) begin
      t.excl_plain = 1'b1;
    end
    if (t.lock || t.excl_plain) okay_excl_valid = 1'b0;
    if (attr != null) attr.check(t);
    t.resp = resp_of(t);
    if (t.resp != 2'b00) n_err_writes++;
    n_writes++;
    n_aw_taken++;
    aw_wait.push_back(t);
    // Data taken ahead of this address belongs to it (and to the AWs after it)
    while (w_early_data.size() != 0 && aw_wait.size() != 0) begin
      take_w(w_early_data.pop_front(), w_early_strb.pop_front(), w_early_last.pop_front());
    end
  endfunction

  // A W beat at the handshake: to the oldest write whose data is incomplete, or, before
  // any address of it was accepted (+axi_w_first), kept until its AW is
  protected function void accept_w();
    n_write_beats++;
    if (vif.cb.wlast) n_w_bursts++;
    if (aw_wait.size() != 0) begin
      take_w(vif.cb.wdata, vif.cb.wstrb, vif.cb.wlast);
    end else if (cfg.axi_w_first != 0) begin
      w_early_data.push_back(vif.cb.wdata);
      w_early_strb.push_back(vif.cb.wstrb);
      w_early_last.push_back(vif.cb.wlast);
      if (vif.cb.wlast) n_w_before_aw++;
    end else begin
      protocol_error("W beat with no write address accepted before it");
    end
  endfunction

  // One data beat of the oldest write whose data is incomplete; the write is performed
  // with its last beat
  protected function void take_w(bit [127:0] data, bit [15:0] strb, bit last);
    wh_tb_axi_txn t;
    t = aw_wait[0];
    t.wdata.push_back(data);
    t.wstrb.push_back(strb);
    t.beat++;
    if (last != (t.beat == int'(t.len) + 1)) begin
      protocol_error($sformatf("WLAST %0d on beat %0d of %s", last, t.beat, t.to_string()));
    end
    if (t.beat < int'(t.len) + 1) return;
    void'(aw_wait.pop_front());
    if (t.lock && t.resp == 2'b00) begin
      excl_rd_seen[t.id] = 1'b0;
      if (!excl_enabled) begin
        n_excl_plain++;
        perform_write(t);
      end else if (mon_valid[t.id] && mon_addr[t.id] == t.addr && mon_bytes[t.id] == t.bytes()
                   && !rng.chance(
              excl_fail_pct
          )) begin
        n_excl_ok++;
        t.resp = RESP_EXOKAY;
        perform_write(t);
      end else begin
        n_excl_lost++;
      end
      mon_valid[t.id] = 1'b0;
    end else if (t.resp == 2'b00) begin
      perform_write(t);
    end
    if (t.silent) return;  // answered by its early response only
    t.ready_cycle = clk.core + 64'(cfg.mem_write_latency) + rng.range(0, 64'(cfg.mem_jitter));
    writes.push_back(t);
    if (writes.size() > max_outstanding_writes) max_outstanding_writes = writes.size();
  endfunction

  protected function void perform_write(wh_tb_axi_txn t);
    bit [39:0] a;
    for (int unsigned k = 0; k <= t.len; k++) begin
      a = t.beat_addr(k);
      if (wh_tb_io::is_io(64'(a))) begin
        a[3:0] = 4'd0;
        if (t.wstrb[k][7:0] != 8'd0) io.write_dw(64'(a), t.wdata[k][63:0], t.wstrb[k][7:0]);
        if (t.wstrb[k][15:8] != 8'd0) begin
          io.write_dw(64'(a) + 64'd8, t.wdata[k][127:64], t.wstrb[k][15:8]);
        end
      end else begin
        mem.write_beat(64'(a), t.wdata[k], t.wstrb[k]);
      end
    end
    monitor_clear(64'(t.start_addr()), t.bytes());
    if (rewrite != null) rewrite.write_done(t);
  endfunction

  protected function bit [127:0] read_data(wh_tb_axi_txn t);
    bit [39:0] a;
    a = t.beat_addr(t.beat);
    a[3:0] = 4'd0;
    if (t.resp[1]) return '0;
    // An exclusive read sets its ID's monitor when its data is read
    if (t.lock && t.resp == RESP_EXOKAY) begin
      mon_valid[t.id] = 1'b1;
      mon_addr[t.id] = t.addr;
      mon_bytes[t.id] = t.bytes();
    end
    if (wh_tb_io::is_io(64'(a))) return {io.read_dw(64'(a) + 64'd8), io.read_dw(64'(a))};
    return mem.read_beat(64'(a));
  endfunction

  protected function void read_beat_done();
    wh_tb_axi_txn t;
    longint unsigned lat;
    t = r_cur;
    if (t.spurious) begin
      r_cur = null;
      return;
    end
    if (t.beat == 0) begin
      lat = clk.core - t.addr_cycle;
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
    end
    t.beat++;
    n_read_beats++;
    r_cur = null;
    if (t.beat < t.beats_sent()) return;
    if (t.violation != 3'd0 && viol != null) viol.injected(t.violation, t.id, clk.core);
    if (rewrite != null) rewrite.read_done(t);
    foreach (reads[i]) begin
      if (reads[i] == t) begin
        if (i != 0) n_out_of_order++;
        reads.delete(i);
        break;
      end
    end
  endfunction

  protected function void write_resp_done();
    if (b_cur.spurious) begin
      b_cur = null;
      return;
    end
    foreach (writes[i]) begin
      if (writes[i] == b_cur) begin
        if (i != 0) n_out_of_order++;
        writes.delete(i);
        break;
      end
    end
    b_cur = null;
  endfunction

  // A read may offer its first beat when the beat, transferred at the next edge at the
  // earliest, is at least its latency after the AR handshake (at least one core edge
  // lies between two system edges).
  protected function bit read_ready(wh_tb_axi_txn t);
    return t.beat > 0 || clk.core + 64'd1 >= t.ready_cycle;
  endfunction

  protected function void choose();
    wh_tb_axi_txn cand[$];
    wh_tb_axi_txn mid;
    arready_q = !rng.chance(cfg.bp_ar);
    awready_q = !rng.chance(cfg.bp_aw);
    wready_q = !rng.chance(cfg.bp_w);
    if (cfg.axi_w_first != 0) begin
      // AWREADY once the AW has waited n cycles; WREADY whether an address was taken or not
      awready_q = awready_q && aw_held >= cfg.axi_w_first;
    end else begin
      // Write data only for an address already accepted
      wready_q = wready_q && aw_wait.size() > 0;
    end
    // Injected extra beat or response, before the regular choice
    if (viol != null) inject();
    // Read data channel
    if (r_cur == null) begin
      mid = null;
      foreach (reads[i]) begin
        if (reads[i].beat > 0 && mid == null) mid = reads[i];
        if (read_ready(reads[i])) cand.push_back(reads[i]);
      end
      if (!cfg.mem_ooo) begin
        if (reads.size() > 0 && read_ready(reads[0])) r_cur = reads[0];
      end else if (cand.size() > 0) begin
        if (mid != null && !rng.chance(cfg.mem_interleave)) r_cur = mid;
        else r_cur = cand[rng.range(0, 64'(cand.size()-1))];
        if (mid != null && r_cur != mid) n_interleaved++;
      end
      if (r_cur != null && rng.chance(cfg.gap_r)) begin
        r_cur = null;
        n_r_withheld++;
      end
      if (r_cur != null) r_data_q = read_data(r_cur);
    end
    // Write response channel
    if (b_cur == null) begin
      cand.delete();
      foreach (writes[i]) if (clk.core + 64'd1 >= writes[i].ready_cycle) cand.push_back(writes[i]);
      if (!cfg.mem_ooo) begin
        if (writes.size() > 0 && clk.core + 64'd1 >= writes[0].ready_cycle) b_cur = writes[0];
      end else if (cand.size() > 0) begin
        b_cur = cand[rng.range(0, 64'(cand.size()-1))];
      end
      if (b_cur != null && rng.chance(cfg.gap_b)) begin
        b_cur = null;
        n_b_withheld++;
      end
    end
    // An injected early response is taken before its write's data can complete
    if (b_cur != null && b_cur.violation == wh_tb_axi_violation::C_B_EARLY) wready_q = 1'b0;
  endfunction

  // An ID of 0..7 with nothing outstanding on the read (or write) side, or -1
  protected function int free_id(bit is_write);
    bit used[8];
    int cand[$];
    foreach (used[i]) used[i] = 1'b0;
    if (is_write) begin
      foreach (aw_wait[i]) if (aw_wait[i].id < 8) used[aw_wait[i].id] = 1'b1;
      foreach (writes[i]) if (writes[i].id < 8) used[writes[i].id] = 1'b1;
    end else begin
      foreach (reads[i]) if (reads[i].id < 8) used[reads[i].id] = 1'b1;
    end
    foreach (used[i]) if (!used[i]) cand.push_back(i);
    if (cand.size() == 0) return -1;
    return cand[rng.range(0, 64'(cand.size()-1))];
  endfunction

  // The extra beat or response of wh_tb_axi_violation that is due, when its channel is
  // free: it is offered like a regular one and held until its handshake. The silent early
  // response, once armed, goes to the first line write waiting for its data, whichever
  // kind of the rotation is due.
  protected function void inject();
    bit [2:0] cause;
    int id;
    viol.advance(clk.core);
    if (b_cur == null && aw_wait.size() != 0 && viol.silent_ok(aw_wait[0])) begin
      offer_spurious(wh_tb_axi_violation::C_B_EARLY, int'(aw_wait[0].id));
      viol.silent_sent(aw_wait[0], clk.core);
    end
    cause = viol.due(clk.core);
    if (cause == 3'd0) return;
    if (cause == wh_tb_axi_violation::C_R_NO_TXN) begin
      if (r_cur != null) return;
      id = free_id(1'b0);
    end else begin
      if (b_cur != null) return;
      // An early response waits for a write whose address is taken and data is not
      if (cause == wh_tb_axi_violation::C_B_EARLY && aw_wait.size() == 0) return;
      if (cause == wh_tb_axi_violation::C_B_EARLY && !viol.early_ok(aw_wait[0])) return;
      if (cause == wh_tb_axi_violation::C_B_NO_TXN) id = free_id(1'b1);
      else id = int'(aw_wait[0].id);
    end
    if (id < 0) begin
      viol.skip();
      return;
    end
    offer_spurious(cause, id);
    if (cause == wh_tb_axi_violation::C_B_EARLY) viol.early_sent(aw_wait[0]);
    viol.injected(cause, 4'(id), clk.core);
  endfunction

  // Offers an injected beat (cause 2) or response (5, 6) of ID id with no transaction
  // behind it
  protected function void offer_spurious(bit [2:0] cause, int id);
    wh_tb_axi_txn t;
    t = new(cause != wh_tb_axi_violation::C_R_NO_TXN);
    t.id = 4'(id);
    t.len = 8'd0;
    t.spurious = 1'b1;
    t.violation = cause;
    t.resp = 2'b00;
    if (cause == wh_tb_axi_violation::C_R_NO_TXN) begin
      r_cur = t;
      r_data_q = {rng.next(), rng.next()};
    end else begin
      b_cur = t;
    end
  endfunction

  protected function void drive();
    vif.cb.arready <= arready_q;
    vif.cb.awready <= awready_q;
    vif.cb.wready <= wready_q;
    if (r_cur != null) begin
      vif.cb.rvalid <= 1'b1;
      vif.cb.rid <= r_cur.id;
      vif.cb.rdata <= r_data_q;
      vif.cb.rresp <= r_cur.resp;
      vif.cb.rlast <= r_cur.rlast_of(r_cur.beat);
    end else begin
      vif.cb.rvalid <= 1'b0;
      vif.cb.rid <= '0;
      vif.cb.rdata <= '0;
      vif.cb.rresp <= '0;
      vif.cb.rlast <= 1'b0;
    end
    if (b_cur != null) begin
      vif.cb.bvalid <= 1'b1;
      vif.cb.bid <= b_cur.id;
      vif.cb.bresp <= b_cur.resp;
    end else begin
      vif.cb.bvalid <= 1'b0;
      vif.cb.bid <= '0;
      vif.cb.bresp <= '0;
    end
  endfunction

  function void report();
    $display("tb: AXI: %0d reads (%0d beats, %0d with errors), %0d writes (%0d beats, %0d %s)",
             n_reads, n_read_beats, n_err_reads, n_writes, n_write_beats, n_err_writes,
             "with errors");
    $display(
        "tb: AXI: first-beat latency %0d..%0d core cycles, %0d completions out of order, %0d %s",
        n_reads > 0 ? lat_min : 0, lat_max, n_out_of_order, n_interleaved, "interleaved");
    $display("tb: AXI: stall cycles AR %0d AW %0d W %0d, withheld R %0d B %0d, %s R %0d B %0d",
             n_ar_stall, n_aw_stall, n_w_stall, n_r_withheld, n_b_withheld, "outstanding max",
             max_outstanding_reads, max_outstanding_writes);
    $display("tb: AXI: exclusive reads %0d, writes performed %0d, refused %0d, %s %0d (%s)",
             n_excl_reads, n_excl_ok, n_excl_lost, "written without exclusive support",
             n_excl_plain, excl_enabled ? "monitor on" : "no exclusive support");
    if (cfg.axi_w_first != 0) begin
      $display("tb: AXI: write data first: AWREADY after %0d cycles of AWVALID, %0d %s",
               cfg.axi_w_first, n_w_before_aw, "W bursts complete before their AW's handshake");
    end
  endfunction

  // Empty when the settings of the run were exercised: with +axi_w_first, at least one W
  // burst taken whole before its AW was accepted
  function string check();
    if (cfg.axi_w_first != 0 && n_w_before_aw == 0) begin
      return "+axi_w_first: no W burst was taken before its AW";
    end
    return "";
  endfunction
endclass
