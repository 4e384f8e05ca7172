// wh_tb_axi_master: scripted AXI4 master for the bench-only check of the memory agent
// (tb_axi_mem_check): issues reads and writes through the master clocking block and
// collects R beats and B responses per ID in background threads, with the core clock
// cycle of every address handshake and first data beat. RREADY and BREADY are low with
// a chance of rready_low_pct percent a cycle.
class wh_tb_axi_master;
  virtual wh_tb_axi_master_if vif;
  wh_tb_clock_count    clk;
  wh_tb_rng            rng;
  int unsigned         rready_low_pct;
  // Per ID: beats received, responses, completion, cycles
  bit [127:0]          rdata[int][$];
  bit [1:0]            rresp[int][$];
  bit                  rlast_seen[int];
  longint unsigned     ar_cycle[int];
  longint unsigned     r_first_cycle[int];
  bit [1:0]            bresp[int];
  bit                  bdone[int];
  int                  read_order[$];    // IDs in the order their last beat arrived
  int unsigned         n_beats_unexpected;
  protected bit        rready_q;
  protected bit        bready_q;

  function new(virtual wh_tb_axi_master_if vif_arg, wh_tb_clock_count clk_arg, int unsigned seed);
    vif = vif_arg;
    clk = clk_arg;
    rng = new(64'(seed), 64'hA5A);
    rready_low_pct = 0;
    n_beats_unexpected = 0;
  endfunction

  function void forget_all();
    rdata.delete();
    rresp.delete();
    rlast_seen.delete();
    ar_cycle.delete();
    r_first_cycle.delete();
    bresp.delete();
    bdone.delete();
    read_order.delete();
    n_beats_unexpected = 0;
  endfunction

  task idle();
    @(vif.mcb);
    vif.mcb.arvalid <= 1'b0;
    vif.mcb.awvalid <= 1'b0;
    vif.mcb.wvalid <= 1'b0;
    vif.mcb.rready <= 1'b0;
    vif.mcb.bready <= 1'b0;
  endtask

  task run();
    forever begin
      @(vif.mcb);
      if (vif.mcb.rvalid && rready_q) take_r();
      if (vif.mcb.bvalid && bready_q) take_b();
      rready_q = !rng.chance(rready_low_pct);
      bready_q = !rng.chance(rready_low_pct);
      vif.mcb.rready <= rready_q;
      vif.mcb.bready <= bready_q;
    end
  endtask

  protected function void take_r();
    int id;
    id = int'(vif.mcb.rid);
    if (!ar_cycle.exists(id) || rlast_seen[int'(id)]) begin
      n_beats_unexpected++;
      return;
    end
    if (rdata[int'(id)].size() == 0) r_first_cycle[int'(id)] = clk.core;
    rdata[int'(id)].push_back(vif.mcb.rdata);
    rresp[int'(id)].push_back(vif.mcb.rresp);
    if (vif.mcb.rlast) begin
      rlast_seen[int'(id)] = 1'b1;
      read_order.push_back(id);
    end
  endfunction

  protected function void take_b();
    int id;
    id = int'(vif.mcb.bid);
    if (!bdone.exists(id) || bdone[int'(id)]) begin
      n_beats_unexpected++;
      return;
    end
    bresp[int'(id)] = vif.mcb.bresp;
    bdone[int'(id)] = 1'b1;
  endfunction

  // Address handshake of a read; returns after it.
  task read(bit [3:0] id, bit [39:0] addr, bit [7:0] len, bit [2:0] size);
    @(vif.mcb);
    rdata[int'(id)] = {};
    rresp[int'(id)] = {};
    rlast_seen[int'(id)] = 1'b0;
    vif.mcb.arid <= id;
    vif.mcb.araddr <= addr;
    vif.mcb.arlen <= len;
    vif.mcb.arsize <= size;
    // A line read wraps from its first beat, as the core issues it
    vif.mcb.arburst <= len == 3 ? 2'b10 : 2'b01;
    vif.mcb.arlock <= 1'b0;
    vif.mcb.arcache <= len == 0 ? 4'b0000 : 4'b1111;
    vif.mcb.arprot <= 3'b001;
    vif.mcb.arqos <= 4'd0;
    vif.mcb.arvalid <= 1'b1;
    do @(vif.mcb); while (!vif.mcb.arready);
    ar_cycle[int'(id)] = clk.core;
    vif.mcb.arvalid <= 1'b0;
  endtask

  // A write: AW handshake, then the W beats in order.
  task write(bit [3:0] id, bit [39:0] addr, bit [7:0] len, bit [2:0] size, bit [127:0] data[$],
             bit [15:0] strb[$]);
    @(vif.mcb);
    bdone[int'(id)] = 1'b0;
    vif.mcb.awid <= id;
    vif.mcb.awaddr <= addr;
    vif.mcb.awlen <= len;
    vif.mcb.awsize <= size;
    vif.mcb.awburst <= 2'b01;
    vif.mcb.awlock <= 1'b0;
    vif.mcb.awcache <= len == 0 ? 4'b0000 : 4'b1111;
    vif.mcb.awprot <= 3'b001;
    vif.mcb.awqos <= 4'd0;
    vif.mcb.awvalid <= 1'b1;
    do @(vif.mcb); while (!vif.mcb.awready);
    vif.mcb.awvalid <= 1'b0;
    for (int k = 0; k <= int'(len); k++) begin
      vif.mcb.wdata <= data[k];
      vif.mcb.wstrb <= strb[k];
      vif.mcb.wlast <= k == int'(len);
      vif.mcb.wvalid <= 1'b1;
      do @(vif.mcb); while (!vif.mcb.wready);
    end
    vif.mcb.wvalid <= 1'b0;
    vif.mcb.wlast <= 1'b0;
  endtask

  // Waits until the read on id has its last beat (or timeout core cycles pass).
  task wait_read(bit [3:0] id, longint unsigned timeout, output bit ok);
    longint unsigned t0;
    t0 = clk.core;
    while (!rlast_seen[int'(id)] && clk.core - t0 < timeout) @(vif.mcb);
    ok = rlast_seen[int'(id)];
  endtask

  task wait_write(bit [3:0] id, longint unsigned timeout, output bit ok);
    longint unsigned t0;
    t0 = clk.core;
    while (!bdone[int'(id)] && clk.core - t0 < timeout) @(vif.mcb);
    ok = bdone[int'(id)];
  endtask
endclass
