// tb_axi_mem_check: bench-only check of the AXI slave memory agent with a scripted
// master (no core). Checks, each with its own failure message:
// - latency: with no back-pressure, the first beat of a line read arrives 100 to 102
//   core cycles after its AR handshake (the latency counts core cycles; the system clock
//   grid adds at most two), and a 4-beat line reads the preloaded memory in address
//   order with RLAST on the fourth beat; a WRAP read from the third beat returns beats
//   2, 3, 0, 1 of its line;
// - out-of-order completion: eight line reads on IDs 0..7 with latency jitter, random
//   completion order and beat interleaving complete out of AR order, with interleaved
//   beats, and each returns its own data;
// - back-pressure: with ARREADY/AWREADY/WREADY low and R/B withheld at random (and the
//   master's RREADY/BREADY low at random), every channel stalls and all data is right;
// - writes: line writes and strobed single beats change exactly the written bytes;
// - errors: reads of an SLVERR region return SLVERR on every beat, a write to it
//   returns SLVERR and changes nothing, unmapped I/O returns DECERR;
// - devices: finisher, UART, CLINT mtimecmp and msip, scratch registers;
// - protocol checker: a reused read ID and a 2-beat burst are reported;
// - reset under traffic: reads outstanding at a system reset are dropped (no beat
//   arrives for them), and a read after the reset works.
module tb_axi_mem_check;
  import wh_tb_pkg::*;

  localparam longint unsigned TIMEOUT = 20000;

  logic core_clk;
  logic sys_clk;
  logic sys_rst_n;

  wh_tb_axi_if u_axi_if (.clk(sys_clk));
  wh_tb_axi_master_if u_mst_if (.clk(sys_clk));
  assign u_axi_if.rst_n = sys_rst_n;
  assign u_mst_if.rst_n = sys_rst_n;

  // Master to slave
  assign u_axi_if.awid = u_mst_if.awid;
  assign u_axi_if.awaddr = u_mst_if.awaddr;
  assign u_axi_if.awlen = u_mst_if.awlen;
  assign u_axi_if.awsize = u_mst_if.awsize;
  assign u_axi_if.awburst = u_mst_if.awburst;
  assign u_axi_if.awlock = u_mst_if.awlock;
  assign u_axi_if.awcache = u_mst_if.awcache;
  assign u_axi_if.awprot = u_mst_if.awprot;
  assign u_axi_if.awqos = u_mst_if.awqos;
  assign u_axi_if.awvalid = u_mst_if.awvalid;
  assign u_axi_if.wdata = u_mst_if.wdata;
  assign u_axi_if.wstrb = u_mst_if.wstrb;
  assign u_axi_if.wlast = u_mst_if.wlast;
  assign u_axi_if.wvalid = u_mst_if.wvalid;
  assign u_axi_if.bready = u_mst_if.bready;
  assign u_axi_if.arid = u_mst_if.arid;
  assign u_axi_if.araddr = u_mst_if.araddr;
  assign u_axi_if.arlen = u_mst_if.arlen;
  assign u_axi_if.arsize = u_mst_if.arsize;
  assign u_axi_if.arburst = u_mst_if.arburst;
  assign u_axi_if.arlock = u_mst_if.arlock;
  assign u_axi_if.arcache = u_mst_if.arcache;
  assign u_axi_if.arprot = u_mst_if.arprot;
  assign u_axi_if.arqos = u_mst_if.arqos;
  assign u_axi_if.arvalid = u_mst_if.arvalid;
  assign u_axi_if.rready = u_mst_if.rready;
  // Slave to master
  assign u_mst_if.awready = u_axi_if.awready;
  assign u_mst_if.wready = u_axi_if.wready;
  assign u_mst_if.bid = u_axi_if.bid;
  assign u_mst_if.bresp = u_axi_if.bresp;
  assign u_mst_if.bvalid = u_axi_if.bvalid;
  assign u_mst_if.arready = u_axi_if.arready;
  assign u_mst_if.rid = u_axi_if.rid;
  assign u_mst_if.rdata = u_axi_if.rdata;
  assign u_mst_if.rresp = u_axi_if.rresp;
  assign u_mst_if.rlast = u_axi_if.rlast;
  assign u_mst_if.rvalid = u_axi_if.rvalid;

  initial begin
    core_clk = 1'b0;
    forever #1250ps core_clk = ~core_clk;
  end

  initial begin
    sys_clk = 1'b0;
    #613ps;
    forever #2000ps sys_clk = ~sys_clk;
  end

  wh_tb_cfg         cfg;
  wh_tb_status      status;
  wh_tb_clock_count clk;
  wh_tb_mem         mem;
  wh_tb_mem         ref_mem;
  wh_tb_io          io;
  wh_tb_axi_slave   slave;
  wh_tb_axi_master  master;
  string            verdict = "";

  task automatic check(bit cond, string what);
    if (!cond && verdict == "") begin
      verdict = what;
      $display("tb: check failed: %s", what);
    end
  endtask

  task automatic count_core();
    forever begin
      @(posedge core_clk);
      clk.core++;
    end
  endtask

  task automatic run_slave();
    forever begin
      @(u_axi_if.cb);
      clk.sys++;
      slave.tick();
    end
  endtask

  function automatic bit [127:0] pattern(bit [63:0] a);
    return {a[31:0] ^ 32'hA5A5_0003, a[31:0] ^ 32'h5A5A_0002, a[31:0] ^ 32'h1234_0001, a[31:0]};
  endfunction

  function automatic bit [63:0] wrap_beat(bit [39:0] a, int unsigned k);
    return {24'd0, a[39:6], 6'd0} + 64'(2'(a[5:4] + 2'(k))) * 16;
  endfunction

  task automatic read_line_check(bit [3:0] id, bit [39:0] a, string what);
    bit ok;
    master.wait_read(id, TIMEOUT, ok);
    check(ok, {what, ": read did not complete"});
    if (!ok) return;
    check(master.rdata[int'(id)].size() == 4, {what, ": not 4 beats"});
    // Beats of the wrapping burst: from a's beat to the end of the line, then from its start
    for (int k = 0; k < 4 && k < master.rdata[int'(id)].size(); k++) begin
      check(master.rdata[int'(id)][k] == ref_mem.read_beat(wrap_beat(a, k)), $sformatf(
            "%s: beat %0d data 0x%032h, expected 0x%032h",
            what,
            k,
            master.rdata[int'(id)][k],
            ref_mem.read_beat(
                wrap_beat(a, k)
            )
            ));
      check(master.rresp[int'(id)][k] == 2'b00, $sformatf(
            "%s: beat %0d response %0d", what, k, master.rresp[int'(id)][k]));
    end
  endtask

  task automatic phase_latency();
    longint unsigned lat;
    cfg.mem_latency = 100;
    master.read(4'd0, 40'h80_0000_0040, 8'd3, 3'd4);
    read_line_check(4'd0, 40'h80_0000_0040, "latency read");
    master.read(4'd1, 40'h80_0000_00A0, 8'd3, 3'd4);
    read_line_check(4'd1, 40'h80_0000_00A0, "wrapping read from beat 2");
    lat = master.r_first_cycle[0] - master.ar_cycle[0];
    $display("tb: first beat %0d core cycles after the AR handshake (latency 100)", lat);
    check(lat >= 100 && lat <= 102, $sformatf("first-beat latency %0d, expected 100..102", lat));
  endtask

  task automatic phase_ooo();
    cfg.mem_ooo = 1'b1;
    cfg.mem_jitter = 60;
    cfg.mem_interleave = 40;
    master.forget_all();
    slave.clear_stats();
    for (int id = 0; id < 8; id++) master.read(4'(id), 40'h80_0000_1000 + 40'(64 * id), 8'd3, 3'd4);
    for (int id = 0; id < 8; id++) begin
      read_line_check(4'(id), 40'h80_0000_1000 + 40'(64 * id), $sformatf("read ID %0d", id));
    end
    check(slave.n_out_of_order > 0, "no read completed out of AR order");
    check(slave.n_interleaved > 0, "no read beats interleaved");
    check(slave.lat_min >= 100, $sformatf("a first beat %0d cycles after its AR", slave.lat_min));
    $display("tb: %0d of 8 reads out of order, %0d interleavings, order %p", slave.n_out_of_order,
             slave.n_interleaved, master.read_order);
  endtask

  task automatic phase_backpressure();
    bit [127:0] d[$];
    bit [15:0]  s[$];
    bit         ok;
    cfg.bp_ar = 50;
    cfg.bp_aw = 50;
    cfg.bp_w = 50;
    cfg.gap_r = 40;
    cfg.gap_b = 40;
    cfg.mem_latency = 20;
    master.rready_low_pct = 30;
    master.forget_all();
    slave.clear_stats();
    for (int round = 0; round < 8; round++) begin
      // Line write with all strobes, then a strobed single beat into it
      d.delete();
      s.delete();
      for (int k = 0; k < 4; k++) begin
        d.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
        s.push_back(16'hFFFF);
        ref_mem.write_beat(64'h80_0000_2000 + 64'(64 * round + 16 * k), d[k], 16'hFFFF);
      end
      master.write(4'(round), 40'h80_0000_2000 + 40'(64 * round), 8'd3, 3'd4, d, s);
      master.wait_write(4'(round), TIMEOUT, ok);
      check(ok && master.bresp[round] == 2'b00, $sformatf("line write %0d", round));
      d = '{{$urandom(), $urandom(), $urandom(), $urandom()}};
      s = '{16'h0F00};
      ref_mem.write_beat(64'h80_0000_2000 + 64'(64 * round + 16), d[0], 16'h0F00);
      master.write(4'(round), 40'h80_0000_2000 + 40'(64 * round + 24), 8'd0, 3'd2, d, s);
      master.wait_write(4'(round), TIMEOUT, ok);
      check(ok && master.bresp[round] == 2'b00, $sformatf("single write %0d", round));
    end
    for (int round = 0; round < 8; round++)
      master.read(4'(round), 40'h80_0000_2000 + 40'(64 * round), 8'd3, 3'd4);
    for (int round = 0; round < 8; round++) begin
      read_line_check(4'(round), 40'h80_0000_2000 + 40'(64 * round), $sformatf(
                      "read back %0d", round));
    end
    check(slave.n_ar_stall > 0 && slave.n_aw_stall > 0 && slave.n_w_stall > 0,
          "an address or write channel never stalled");
    check(slave.n_r_withheld > 0 && slave.n_b_withheld > 0, "R or B was never withheld");
    slave.report();
    cfg.bp_ar = 0;
    cfg.bp_aw = 0;
    cfg.bp_w = 0;
    cfg.gap_r = 0;
    cfg.gap_b = 0;
    master.rready_low_pct = 0;
  endtask

  task automatic phase_errors();
    bit [127:0] d[$];
    bit [15:0]  s[$];
    bit         ok;
    master.forget_all();
    master.read(4'd1, 40'h80_0000_3000, 8'd3, 3'd4);
    master.wait_read(4'd1, TIMEOUT, ok);
    check(ok && master.rresp[1].size() == 4, "error-region read did not complete with 4 beats");
    foreach (master.rresp[1][k])
      check(master.rresp[1][k] == 2'b10, $sformatf(
            "error-region read beat %0d response %0d", k, master.rresp[1][k]));
    d = '{128'h1, 128'h2, 128'h3, 128'h4};
    s = '{16'hFFFF, 16'hFFFF, 16'hFFFF, 16'hFFFF};
    master.write(4'd2, 40'h80_0000_3000, 8'd3, 3'd4, d, s);
    master.wait_write(4'd2, TIMEOUT, ok);
    check(ok && master.bresp[2] == 2'b10, "error-region write response is not SLVERR");
    check(mem.read_beat(64'h80_0000_3000) == ref_mem.read_beat(64'h80_0000_3000),
          "a failed write changed memory");
    master.read(4'd3, 40'h00_0400_0000, 8'd0, 3'd3);
    master.wait_read(4'd3, TIMEOUT, ok);
    check(ok && master.rresp[3][0] == 2'b11, "unmapped I/O read response is not DECERR");
  endtask

  task automatic phase_devices();
    bit [127:0] d[$];
    bit [15:0]  s[$];
    bit         ok;
    master.forget_all();
    d = '{128'h5555};
    s = '{16'h000F};
    master.write(4'd0, 40'h00_0010_0000, 8'd0, 3'd2, d, s);
    master.wait_write(4'd0, TIMEOUT, ok);
    check(ok && io.finisher_written && io.finisher_value == 32'h5555, "finisher write not seen");
    for (int i = 0; i < 3; i++) begin
      d = '{{120'd0, i == 2 ? 8'h0A : 8'h4F + 8'(i * 4)}};
      s = '{16'h0001};
      master.write(4'd1, 40'h00_1000_0000, 8'd0, 3'd0, d, s);
      master.wait_write(4'd1, TIMEOUT, ok);
    end
    check(io.uart_chars == 3, $sformatf("UART received %0d characters, expected 3", io.uart_chars));
    d = '{{64'd0, 64'h0000_0000_0000_1234}};
    s = '{16'h00FF};
    master.write(4'd2, 40'h00_0200_4000, 8'd0, 3'd3, d, s);
    master.wait_write(4'd2, TIMEOUT, ok);
    master.read(4'd2, 40'h00_0200_4000, 8'd0, 3'd3);
    master.wait_read(4'd2, TIMEOUT, ok);
    check(ok && master.rdata[2][0][63:0] == 64'h1234, "CLINT mtimecmp does not read back");
    d = '{128'h1};
    s = '{16'h000F};
    master.write(4'd3, 40'h00_0200_0000, 8'd0, 3'd2, d, s);
    master.wait_write(4'd3, TIMEOUT, ok);
    check(io.msip, "CLINT msip not set");
    d = '{{64'hDEAD_BEEF_0000_0000, 64'd0}};
    s = '{16'hF000};
    master.write(4'd4, 40'h00_2000_0008, 8'd0, 3'd3, d, s);
    master.wait_write(4'd4, TIMEOUT, ok);
    master.read(4'd4, 40'h00_2000_0008, 8'd0, 3'd3);
    master.wait_read(4'd4, TIMEOUT, ok);
    check(ok && master.rdata[4][0][127:96] == 32'hDEAD_BEEF, "scratch register does not read back");
  endtask

  task automatic phase_protocol();
    bit ok;
    master.forget_all();
    status.quiet = 1'b1;
    cfg.mem_latency = 200;
    master.read(4'd5, 40'h80_0000_0000, 8'd3, 3'd4);
    master.read(4'd5, 40'h80_0000_0040, 8'd3, 3'd4);
    check(status.failed && status.msg.substr(0, 12) == "AXI protocol:",
          "a reused read ID was not reported");
    $display("tb: reported: %s", status.msg);
    status.clear();
    status.quiet = 1'b1;
    master.read(4'd6, 40'h80_0000_0000, 8'd1, 3'd4);
    check(status.failed, "a 2-beat burst was not reported");
    $display("tb: reported: %s", status.msg);
    status.clear();
    cfg.mem_latency = 100;
  endtask

  task automatic phase_reset();
    bit ok;
    master.forget_all();
    for (int id = 0; id < 4; id++) master.read(4'(id), 40'h80_0000_1000 + 40'(64 * id), 8'd3, 3'd4);
    check(slave.outstanding() == 4, $sformatf(
          "%0d reads outstanding, expected 4", slave.outstanding()));
    #1733ps;
    sys_rst_n = 1'b0;
    repeat (10) @(posedge sys_clk);
    check(slave.outstanding() == 0, "reads still outstanding in reset");
    #911ps;
    sys_rst_n = 1'b1;
    repeat (300) @(posedge sys_clk);
    check(master.read_order.size() == 0 && master.n_beats_unexpected == 0,
          "a beat of a read from before the reset arrived");
    master.forget_all();
    master.read(4'd0, 40'h80_0000_0080, 8'd3, 3'd4);
    read_line_check(4'd0, 40'h80_0000_0080, "read after reset");
  endtask

  initial begin : test
    wh_tb_err_region region;
    cfg = new(0, 4);
    status = new();
    clk = new();
    mem = new();
    ref_mem = new();
    io = new(mem);
    for (bit [63:0] a = 64'h80_0000_0000; a < 64'h80_0000_4000; a += 16) begin
      mem.write_beat(a, pattern(a), 16'hFFFF);
      ref_mem.write_beat(a, pattern(a), 16'hFFFF);
    end
    slave = new(u_axi_if, cfg, mem, io, status, clk);
    master = new(u_mst_if, clk, 1);
    // The memory agent's own errors must be reported in every phase but the protocol one.
    region = new(64'h80_0000_3000, 64'h40, wh_tb_err_region::RESP_SLVERR);
    slave.add_region(region);
    sys_rst_n = 1'b0;
    fork
      count_core();
      run_slave();
      master.run();
    join_none
    master.idle();
    repeat (10) @(posedge sys_clk);
    sys_rst_n = 1'b1;
    repeat (5) @(posedge sys_clk);
    fork
      begin
        phase_latency();
        if (verdict == "" && !status.failed) phase_ooo();
        if (verdict == "" && !status.failed) phase_backpressure();
        if (verdict == "" && !status.failed) phase_errors();
        if (verdict == "" && !status.failed) phase_devices();
        if (verdict == "" && !status.failed) phase_protocol();
        repeat (600) @(posedge sys_clk);
        if (verdict == "" && !status.failed) phase_reset();
      end
      begin
        repeat (400000) @(posedge core_clk);
        check(1'b0, "watchdog: the check did not end within 400000 core cycles");
      end
    join_any
    if (verdict == "" && status.failed) verdict = status.msg;
    if (verdict != "") begin
      $display("TEST FAILED: %s", verdict);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end
endmodule
