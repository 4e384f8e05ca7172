// tb_wh_core: top-level bench of wh_core. CONFIG selects the configuration (0
// vision-host, 1 bringup-min). Clocks: core_clk 400 MHz (2.5 ns), sys_clk 250 MHz
// (4 ns) with an unrelated phase (an offset drawn from the seed that is not a multiple
// of 500 ps, so no edges of the two clocks coincide). boot_addr 0x8000_0000, hart_id 0,
// test_en 0. The test class is chosen by +test= (see wh_tb_cfg for every plusarg); the
// test prints one final line, TEST PASSED or TEST FAILED: <reason>, and ends with
// $finish or $fatal; TEST PASSED only when no assertion failed and no $error was
// reported in the run (wh_tb_verdict_pkg), whatever the error limit.
module tb_wh_core #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST
);
  import wh_tb_pkg::*;

  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG);
  localparam int unsigned W = CFG.decode_width;
  localparam int unsigned CORE_HALF_PS = 1250;
  localparam int unsigned SYS_HALF_PS = 2000;

  logic core_clk;
  logic sys_clk;

  wh_tb_reset_if u_reset_if (
      .core_clk(core_clk),
      .sys_clk (sys_clk)
  );
  wh_tb_axi_if u_axi_if (.clk(sys_clk));
  wh_tb_trace_if u_trace_if (.clk(core_clk));
  wh_tb_irq_if u_irq_if (.clk(core_clk));
  wh_tb_debug_if u_debug_if (.clk(core_clk));
  wh_tb_mtime_if u_mtime_if (.clk(sys_clk));

  // Trace outputs of the core, widened to the interface's four slots below.
  logic [W-1:0]       trace_valid;
  logic [2:0]         trace_retire_count;
  logic [W-1:0][63:0] trace_pc;
  logic [W-1:0][31:0] trace_insn;
  logic [W-1:0]       trace_rd_valid;
  logic [W-1:0]       trace_rd_fp;
  logic [W-1:0][4:0]  trace_rd;
  logic [W-1:0][63:0] trace_rd_data;

  // ---------------------------------------------------------------------------
  // Clocks
  // ---------------------------------------------------------------------------
  initial begin
    core_clk = 1'b0;
    forever #(CORE_HALF_PS * 1ps) core_clk = ~core_clk;
  end

  initial begin : sys_clock
    int unsigned phase_ps;
    sys_clk = 1'b0;
    phase_ps = 100 + 500 * $urandom_range(6, 0) + $urandom_range(498, 1);
    #(phase_ps * 1ps);
    forever #(SYS_HALF_PS * 1ps) sys_clk = ~sys_clk;
  end

  // ---------------------------------------------------------------------------
  // Core under test
  // ---------------------------------------------------------------------------
  assign u_axi_if.rst_n = u_reset_if.sys_rst_n;
  assign u_trace_if.rst_n = u_reset_if.core_rst_n;

  wh_core #(
      .CONFIG(CONFIG)
  ) u_dut (
      .core_clk            (core_clk),
      .core_rst_n          (u_reset_if.core_rst_n),
      .sys_clk             (sys_clk),
      .sys_rst_n           (u_reset_if.sys_rst_n),
      .m_axi_awid          (u_axi_if.awid),
      .m_axi_awaddr        (u_axi_if.awaddr),
      .m_axi_awlen         (u_axi_if.awlen),
      .m_axi_awsize        (u_axi_if.awsize),
      .m_axi_awburst       (u_axi_if.awburst),
      .m_axi_awlock        (u_axi_if.awlock),
      .m_axi_awcache       (u_axi_if.awcache),
      .m_axi_awprot        (u_axi_if.awprot),
      .m_axi_awqos         (u_axi_if.awqos),
      .m_axi_awvalid       (u_axi_if.awvalid),
      .m_axi_awready       (u_axi_if.awready),
      .m_axi_wdata         (u_axi_if.wdata),
      .m_axi_wstrb         (u_axi_if.wstrb),
      .m_axi_wlast         (u_axi_if.wlast),
      .m_axi_wvalid        (u_axi_if.wvalid),
      .m_axi_wready        (u_axi_if.wready),
      .m_axi_bid           (u_axi_if.bid),
      .m_axi_bresp         (u_axi_if.bresp),
      .m_axi_bvalid        (u_axi_if.bvalid),
      .m_axi_bready        (u_axi_if.bready),
      .m_axi_arid          (u_axi_if.arid),
      .m_axi_araddr        (u_axi_if.araddr),
      .m_axi_arlen         (u_axi_if.arlen),
      .m_axi_arsize        (u_axi_if.arsize),
      .m_axi_arburst       (u_axi_if.arburst),
      .m_axi_arlock        (u_axi_if.arlock),
      .m_axi_arcache       (u_axi_if.arcache),
      .m_axi_arprot        (u_axi_if.arprot),
      .m_axi_arqos         (u_axi_if.arqos),
      .m_axi_arvalid       (u_axi_if.arvalid),
      .m_axi_arready       (u_axi_if.arready),
      .m_axi_rid           (u_axi_if.rid),
      .m_axi_rdata         (u_axi_if.rdata),
      .m_axi_rresp         (u_axi_if.rresp),
      .m_axi_rlast         (u_axi_if.rlast),
      .m_axi_rvalid        (u_axi_if.rvalid),
      .m_axi_rready        (u_axi_if.rready),
      .irq_m_ext           (u_irq_if.irq_m_ext),
      .irq_s_ext           (u_irq_if.irq_s_ext),
      .irq_m_timer         (u_irq_if.irq_m_timer),
      .irq_m_soft          (u_irq_if.irq_m_soft),
      .mtime               (u_mtime_if.mtime),
      .boot_addr           (wh_tb_env::BOOT_ADDR),
      .hart_id             (64'd0),
      .debug_req           (u_debug_if.debug_req),
      .debug_mode          (u_debug_if.debug_mode),
      .debug_halted        (u_debug_if.debug_halted),
      .trace_valid         (trace_valid),
      .trace_retire_count  (trace_retire_count),
      .trace_pc            (trace_pc),
      .trace_insn          (trace_insn),
      .trace_rd_valid      (trace_rd_valid),
      .trace_rd_fp         (trace_rd_fp),
      .trace_rd            (trace_rd),
      .trace_rd_data       (trace_rd_data),
      .trace_priv          (u_trace_if.priv),
      .trace_trap_valid    (u_trace_if.trap_valid),
      .trace_trap_interrupt(u_trace_if.trap_interrupt),
      .trace_trap_debug    (u_trace_if.trap_debug),
      .trace_trap_cause    (u_trace_if.trap_cause),
      .trace_trap_tval     (u_trace_if.trap_tval),
      .trace_trap_epc      (u_trace_if.trap_epc),
      .trace_trap_priv     (u_trace_if.trap_priv),
      .test_en             (1'b0)
  );

  assign u_trace_if.retire_count = trace_retire_count;
  for (genvar s = 0; s < 4; s++) begin : g_slot
    if (s < W) begin : g_used
      assign u_trace_if.valid[s] = trace_valid[s];
      assign u_trace_if.pc[s] = trace_pc[s];
      assign u_trace_if.insn[s] = trace_insn[s];
      assign u_trace_if.rd_valid[s] = trace_rd_valid[s];
      assign u_trace_if.rd_fp[s] = trace_rd_fp[s];
      assign u_trace_if.rd[s] = trace_rd[s];
      assign u_trace_if.rd_data[s] = trace_rd_data[s];
    end else begin : g_unused
      assign u_trace_if.valid[s] = 1'b0;
      assign u_trace_if.pc[s] = '0;
      assign u_trace_if.insn[s] = '0;
      assign u_trace_if.rd_valid[s] = 1'b0;
      assign u_trace_if.rd_fp[s] = 1'b0;
      assign u_trace_if.rd[s] = '0;
      assign u_trace_if.rd_data[s] = '0;
    end
  end

  // Totals of the core's performance events, printed with the test's report
  wh_tb_events #(
      .W(W)
  ) u_events (
      .clk     (core_clk),
      .rst_n   (u_trace_if.rst_n),
      .frontend(u_dut.perf.frontend),
      .decode  (u_dut.perf.decode),
      .rename  (u_dut.perf.rename),
      .issue   (u_dut.perf.issue),
      .execute (u_dut.perf.execute),
      .lsu     (u_dut.perf.lsu),
      .dcache  (u_dut.perf.dcache),
      .mmu     (u_dut.perf.mmu),
      .rob      (u_dut.perf.rob),
      .kill     (u_dut.branch.kill),
      .fetch_miss(u_dut.icache_fetch.resp_miss && !u_dut.icache_fetch.req_kill),
      .iq_valid (u_dut.iq_alloc.valid),
      .iq_entry (u_dut.iq_alloc.entry),
      .rob_valid(u_dut.rob_alloc.valid),
      .rob_entry(u_dut.rob_alloc.entry),
      .iss_valid(u_dut.issue.valid),
      .iss_uop  (u_dut.issue.uop),
      .flush    (u_dut.flush.valid),
      .pmu_rst_n(u_dut.core_rst_sync_n),
      .td       (u_dut.u_pmu.td),
      .rs       (u_dut.u_pmu.rs),
      .rob_count(u_dut.u_rob.count_q),
      .trace_retire_count(trace_retire_count),
      .trace_valid(u_trace_if.valid),
      .trace_insn(u_trace_if.insn),
      .trace_trap_valid(u_trace_if.trap_valid),
      .trace_trap_interrupt(u_trace_if.trap_interrupt),
      .trace_trap_debug(u_trace_if.trap_debug)
  );


  // Independent figures of every performance event for the counter rounds of a program
  wh_tb_event_ref #(
      .W    (W),
      .NROB (CFG.rob_entries),
      .NMSHR(CFG.dcache_mshrs)
  ) u_event_ref (
      .clk               (core_clk),
      .rst_n             (u_trace_if.rst_n),
      .tr_valid          (u_trace_if.valid),
      .tr_insn           (u_trace_if.insn),
      .tr_pc             (u_trace_if.pc),
      .tr_priv           (u_trace_if.priv),
      .tr_trap_valid     (u_trace_if.trap_valid),
      .tr_trap_interrupt (u_trace_if.trap_interrupt),
      .tr_trap_debug     (u_trace_if.trap_debug),
      .tr_trap_priv      (u_trace_if.trap_priv),
      .fetch_valid       (u_dut.fetch.valid),
      .fetch_ready       (u_dut.fetch.ready),
      .iq_valid          (u_dut.iq_alloc.valid),
      .iq_entry          (u_dut.iq_alloc.entry),
      .iq_pend_tail_valid(u_dut.iq_alloc.pend_tail_valid),
      .iq_pend_release   (u_dut.iq_alloc.pend_release),
      .iq_free           (u_dut.iq_alloc.free_count),
      .rob_free          (u_dut.rob_alloc.free_count),
      .lq_free           (u_dut.lsq_alloc.lq_free_count),
      .sq_free           (u_dut.lsq_alloc.sq_free_count),
      .rob_valid         (u_dut.rob_alloc.valid),
      .rob_entry         (u_dut.rob_alloc.entry),
      .rob_tail          (u_dut.rob_alloc.tail),
      .commit_slot       (u_dut.commit.slot),
      .iss_valid         (u_dut.issue.valid),
      .iss_uop           (u_dut.issue.uop),
      .iss_is_pair       (u_dut.issue.is_pair),
      .iss_fp_is_pair    (u_dut.issue.fp_is_pair),
      .mop_feedback_valid(u_dut.mop_feedback.valid),
      .ld_resolve        (u_dut.wakeup.ld_resolve),
      .stset_hold        (u_dut.wakeup.stset_hold),
      .br_resolve        (u_dut.branch.resolve),
      .br_kill           (u_dut.branch.kill),
      .flush_valid       (u_dut.flush.valid),
      .flush_kind        (u_dut.flush.kind),
      .flush_pc          (u_dut.flush.pc),
      .ic_resp_miss      (u_dut.icache_fetch.resp_miss),
      .ic_req_kill       (u_dut.icache_fetch.req_kill),
      .itlb_req_valid    (u_dut.itlb.req_valid),
      .itlb_req_vaddr    (u_dut.itlb.req_vaddr),
      .itlb_resp_valid   (u_dut.itlb.resp_valid),
      .itlb_resp_miss    (u_dut.itlb.resp_miss),
      .dtlb_req_valid    (u_dut.dtlb.req_valid),
      .dtlb_req_vaddr    (u_dut.dtlb.req_vaddr),
      .dtlb_resp_valid   (u_dut.dtlb.resp_valid),
      .dtlb_resp_miss    (u_dut.dtlb.resp_miss),
      .ptw_req_valid     (u_dut.ptw.req_valid),
      .ptw_req_ready     (u_dut.ptw.req_ready),
      .ptw_req_paddr     (u_dut.ptw.req_paddr),
      .ptw_req_cas       (u_dut.ptw.req_cas),
      .ptw_req_walker    (u_dut.ptw.req_walker),
      .ptw_resp_valid    (u_dut.ptw.resp_valid),
      .ptw_resp_walker   (u_dut.ptw.resp_walker),
      .ptw_resp_data     (u_dut.ptw.resp_data),
      .ptw_resp_err      (u_dut.ptw.resp_err),
      .dl_s4_paddr       (u_dut.dcache_ld.s4_paddr),
      .dl_s4_kill        (u_dut.dcache_ld.s4_kill),
      .dl_resp_valid     (u_dut.dcache_ld.resp_valid),
      .dl_resp_miss      (u_dut.dcache_ld.resp_miss),
      .dl_resp_mshr      (u_dut.dcache_ld.resp_mshr),
      .dl_resp_replay    (u_dut.dcache_ld.resp_replay),
      .dl_resp_cause     (u_dut.dcache_ld.resp_cause),
      .dl_refill_valid   (u_dut.dcache_ld.refill_valid),
      .dl_refill_mshr    (u_dut.dcache_ld.refill_mshr),
      .ds_req_valid      (u_dut.dcache_st.req_valid),
      .ds_req_ready      (u_dut.dcache_st.req_ready),
      .ds_req_paddr      (u_dut.dcache_st.req_paddr),
      .im_rd_valid       (u_dut.icache_mem.rd_req_valid),
      .im_rd_ready       (u_dut.icache_mem.rd_req_ready),
      .im_rd_line        (u_dut.icache_mem.rd_req_line),
      .im_rd_id          (u_dut.icache_mem.rd_req_id),
      .dm_rd_valid       (u_dut.dcache_mem.rd_req_valid),
      .dm_rd_ready       (u_dut.dcache_mem.rd_req_ready),
      .dm_rd_line        (u_dut.dcache_mem.rd_req_line),
      .dm_rd_id          (u_dut.dcache_mem.rd_req_id),
      .dm_rd_addr        (u_dut.dcache_mem.rd_req_addr),
      .dm_rresp_valid    (u_dut.dcache_mem.rd_resp_valid),
      .dm_rresp_last     (u_dut.dcache_mem.rd_resp_last),
      .dm_rresp_id       (u_dut.dcache_mem.rd_resp_id),
      .dm_wr_valid       (u_dut.dcache_mem.wr_req_valid),
      .dm_wr_ready       (u_dut.dcache_mem.wr_req_ready),
      .dm_wr_line        (u_dut.dcache_mem.wr_req_line)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin : test
    wh_tb_cfg       cfg;
    wh_tb_env       env;
    wh_tb_test_base t;
    string          missed;    // first point of +require_cover that was not hit
    cfg = new(CONFIG, W);
    cfg.parse();
    cfg.print();
    env = new(u_axi_if, u_trace_if, u_irq_if, u_debug_if, u_reset_if, u_mtime_if, cfg);
    env.start();
    case (cfg.test_name)
      "program": begin
        wh_tb_test_program tp;
        tp = new(env);
        t = tp;
      end
      "kernels": begin
        wh_tb_test_kernels tk;
        tk = new(env);
        t = tk;
      end
      "random": begin
        wh_tb_test_random tr;
        tr = new(env);
        t = tr;
      end
      "reset": begin
        wh_tb_test_reset tz;
        tz = new(env);
        t = tz;
      end
      default: begin
        t = null;
        cfg.errors.push_back(
            $sformatf("+test=%s names no test (program, kernels, random, reset)", cfg.test_name));
      end
    endcase
    if (cfg.errors.size() > 0) env.status.fail(cfg.errors[0]);
    else t.run();
    env.report();
    u_events.report();
    // The AXI agent's transient fetch error: it happened, and the line was read again
    if (!env.status.failed && env.slave.fetch_err != null && env.slave.fetch_err.check() != "")
      env.status.fail(env.slave.fetch_err.check());
    // The AXI agent's transient read error: it happened, and the line was read again
    if (!env.status.failed && env.slave.read_err != null && env.slave.read_err.check() != "")
      env.status.fail(env.slave.read_err.check());
    // The AXI agent's settings of the run were exercised
    if (!env.status.failed && env.slave.check() != "") env.status.fail(env.slave.check());
    // Top-down identity and the restart counters against the bench's measurement
    if (!env.status.failed && u_events.check() != "") env.status.fail(u_events.check());
    // Counter rounds of the program against the bench's figures of each event
    if (!env.status.failed) begin : event_figures
      string ev_err;
      ev_err = u_event_ref.check(env.model, cfg.elf);
      if (ev_err != "") env.status.fail({"performance events: ", ev_err});
    end
    wh_tb_cover_pkg::report();
    missed = wh_tb_cover_pkg::missing(cfg.require_cover);
    if (!env.status.failed && missed != "") env.status.fail({"cover point not hit: ", missed});
    if (env.status.failed) begin
      $display("TEST FAILED: %s", env.status.msg);
      $fatal(1);
    end
    wh_tb_verdict_pkg::test_passed();
    $finish;
  end
endmodule
