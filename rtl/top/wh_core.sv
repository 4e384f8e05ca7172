// wh_core: top level of the Whistler-CPU application core (RV64IMAFDC, Zicsr, Zifencei).
//
// Function: flat ports for SoC integration; instantiates the units and joins them
//   through the interfaces of rtl/if. The configuration record is selected by CONFIG
//   (wh_cfg_pkg::CFG_VISION_HOST or CFG_BRINGUP_MIN) and checked at elaboration.
// Clocks: core_clk for all units; sys_clk for the AXI4 port and the system side of the
//   asynchronous bridge and of the mtime crossing.
// Resets: core_rst_n and sys_rst_n are asserted asynchronously by the SoC and released
//   synchronously by wh_reset_sync in their domains; all logic uses synchronous reset.
// Crossings: interrupt levels and debug_req through wh_sync_2ff, mtime through
//   wh_sync_handshake, AXI channels through the bus interface's asynchronous bridge.
// Latency and handshakes: AXI4 per the protocol; the commit trace is valid every
//   core_clk cycle (see the integration chapter).
module wh_core #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  parameter logic [63:0] DM_HALT_ADDR = 64'h0000_0000_0000_0800,
  parameter logic [63:0] DM_EXCEPTION_ADDR = 64'h0000_0000_0000_0808,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG),
  localparam int unsigned COMMIT_W = CFG.decode_width
) (
  // Clocks and resets (resets active low, asserted asynchronously)
  input  logic                                          core_clk,
  input  logic                                          core_rst_n,
  input  logic                                          sys_clk,
  input  logic                                          sys_rst_n,
  // AXI4 master, write address channel (sys_clk)
  output logic [wh_core_pkg::AXI_ID_BITS-1:0]           m_axi_awid,
  output logic [wh_core_pkg::AXI_ADDR_BITS-1:0]         m_axi_awaddr,
  output logic [7:0]                                    m_axi_awlen,
  output logic [2:0]                                    m_axi_awsize,
  output logic [1:0]                                    m_axi_awburst,
  output logic                                          m_axi_awlock,
  output logic [3:0]                                    m_axi_awcache,
  output logic [2:0]                                    m_axi_awprot,
  output logic [3:0]                                    m_axi_awqos,
  output logic                                          m_axi_awvalid,
  input  logic                                          m_axi_awready,
  // AXI4 master, write data channel
  output logic [wh_core_pkg::BUS_DATA_BITS-1:0]         m_axi_wdata,
  output logic [wh_core_pkg::BUS_STRB_BITS-1:0]         m_axi_wstrb,
  output logic                                          m_axi_wlast,
  output logic                                          m_axi_wvalid,
  input  logic                                          m_axi_wready,
  // AXI4 master, write response channel
  input  logic [wh_core_pkg::AXI_ID_BITS-1:0]           m_axi_bid,
  input  logic [1:0]                                    m_axi_bresp,
  input  logic                                          m_axi_bvalid,
  output logic                                          m_axi_bready,
  // AXI4 master, read address channel
  output logic [wh_core_pkg::AXI_ID_BITS-1:0]           m_axi_arid,
  output logic [wh_core_pkg::AXI_ADDR_BITS-1:0]         m_axi_araddr,
  output logic [7:0]                                    m_axi_arlen,
  output logic [2:0]                                    m_axi_arsize,
  output logic [1:0]                                    m_axi_arburst,
  output logic                                          m_axi_arlock,
  output logic [3:0]                                    m_axi_arcache,
  output logic [2:0]                                    m_axi_arprot,
  output logic [3:0]                                    m_axi_arqos,
  output logic                                          m_axi_arvalid,
  input  logic                                          m_axi_arready,
  // AXI4 master, read data channel
  input  logic [wh_core_pkg::AXI_ID_BITS-1:0]           m_axi_rid,
  input  logic [wh_core_pkg::BUS_DATA_BITS-1:0]         m_axi_rdata,
  input  logic [1:0]                                    m_axi_rresp,
  input  logic                                          m_axi_rlast,
  input  logic                                          m_axi_rvalid,
  output logic                                          m_axi_rready,
  // Interrupts: levels, asynchronous to core_clk
  input  logic                                          irq_m_ext,
  input  logic                                          irq_s_ext,
  input  logic                                          irq_m_timer,
  input  logic                                          irq_m_soft,
  // Machine timer value (sys_clk)
  input  logic [63:0]                                   mtime,
  // Static configuration inputs, stable while core_rst_n is released
  input  logic [63:0]                                   boot_addr,
  input  logic [63:0]                                   hart_id,
  // Debug: halt request (asynchronous level) and status
  input  logic                                          debug_req,
  output logic                                          debug_mode,
  output logic                                          debug_halted,
  // Commit trace (core_clk)
  output logic [COMMIT_W-1:0]                           trace_valid,
  output logic [2:0]                                    trace_retire_count,
  output logic [COMMIT_W-1:0][63:0]                     trace_pc,
  output logic [COMMIT_W-1:0][31:0]                     trace_insn,
  output logic [COMMIT_W-1:0]                           trace_rd_valid,
  output logic [COMMIT_W-1:0]                           trace_rd_fp,
  output logic [COMMIT_W-1:0][4:0]                      trace_rd,
  output logic [COMMIT_W-1:0][63:0]                     trace_rd_data,
  output logic [1:0]                                    trace_priv,
  output logic                                          trace_trap_valid,
  output logic                                          trace_trap_interrupt,
  output logic                                          trace_trap_debug,
  output logic [63:0]                                   trace_trap_cause,
  output logic [63:0]                                   trace_trap_tval,
  output logic [63:0]                                   trace_trap_epc,
  output logic [1:0]                                    trace_trap_priv,
  // Scan mode: clock gates open, reset synchronizers bypassed
  input  logic                                          test_en
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (CONFIG != wh_cfg_pkg::CFG_VISION_HOST && CONFIG != wh_cfg_pkg::CFG_BRINGUP_MIN)
  begin : g_check_config
    $fatal(1, "wh_core: CONFIG selects no shipped configuration record");
  end
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_core: configuration record violates rule %0d", wh_cfg_pkg::cfg_check(CFG));
  end
  if (DM_HALT_ADDR[1:0] != 2'b00 || DM_EXCEPTION_ADDR[1:0] != 2'b00) begin : g_check_dm
    $fatal(1, "wh_core: debug ROM addresses must be 4-byte aligned");
  end

  // ---------------------------------------------------------------------------
  // Resets: asynchronous assertion, synchronous release per domain
  // ---------------------------------------------------------------------------
  logic core_rst_sync_n;
  logic sys_rst_sync_n;

  wh_reset_sync #(
      .STAGES(2)
  ) u_core_reset_sync (
      .clk        (core_clk),
      .rst_async_n(core_rst_n),
      .test_en    (test_en),
      .rst_sync_n (core_rst_sync_n)
  );

  wh_reset_sync #(
      .STAGES(2)
  ) u_sys_reset_sync (
      .clk        (sys_clk),
      .rst_async_n(sys_rst_n),
      .test_en    (test_en),
      .rst_sync_n (sys_rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Interrupt and debug-request levels into the core clock
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_ASYNC_LEVELS = 5;

  logic [NUM_ASYNC_LEVELS-1:0] async_levels;
  logic [NUM_ASYNC_LEVELS-1:0] core_levels;
  logic core_irq_m_ext;
  logic core_irq_s_ext;
  logic core_irq_m_timer;
  logic core_irq_m_soft;
  logic core_debug_req;

  assign async_levels = {debug_req, irq_m_soft, irq_m_timer, irq_s_ext, irq_m_ext};

  wh_sync_2ff #(
      .WIDTH      (NUM_ASYNC_LEVELS),
      .STAGES     (2),
      .RESET_VALUE('0)
  ) u_level_sync (
      .clk  (core_clk),
      .rst_n(core_rst_sync_n),
      .d    (async_levels),
      .q    (core_levels)
  );

  assign core_irq_m_ext = core_levels[0];
  assign core_irq_s_ext = core_levels[1];
  assign core_irq_m_timer = core_levels[2];
  assign core_irq_m_soft = core_levels[3];
  assign core_debug_req = core_levels[4];

  // ---------------------------------------------------------------------------
  // mtime from the system clock: sampled whenever the handshake is idle, so the core's
  // copy lags the SoC's value by the handshake round trip (a few cycles of each clock).
  // The source offers a new sample as soon as the previous one is taken and the
  // destination holds the last sample, so neither handshake status is needed.
  // ---------------------------------------------------------------------------
  logic [63:0] core_mtime;

  wh_sync_handshake #(
      .WIDTH      (64),
      .SYNC_STAGES(2)
  ) u_mtime_sync (
      .src_clk  (sys_clk),
      .src_rst_n(sys_rst_sync_n),
      .src_valid(1'b1),
      .src_ready(),
      .src_data (mtime),
      .dst_clk  (core_clk),
      .dst_rst_n(core_rst_sync_n),
      .dst_valid(),
      .dst_data (core_mtime)
  );

  // ---------------------------------------------------------------------------
  // System reset state seen from the core clock: the bus interface holds its requests
  // until the system side of the bridge is out of reset.
  // ---------------------------------------------------------------------------
  logic sys_ready;

  wh_sync_2ff #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_sys_ready_sync (
      .clk  (core_clk),
      .rst_n(core_rst_sync_n),
      .d    (sys_rst_sync_n),
      .q    (sys_ready)
  );

  // ---------------------------------------------------------------------------
  // Interfaces between the units
  // ---------------------------------------------------------------------------
  localparam int unsigned W = CFG.decode_width;

  // Front end, I-cache, decode
  wh_icache_if icache_fetch ();
  wh_mpt_if mpt ();
  wh_fetch_if #(.WIDTH(W)) fetch ();
  wh_ftq_read_if #(.N(3)) ftq_exe ();
  wh_ftq_read_if #(.N(W)) ftq_commit ();
  wh_ftq_read_if #(.N(1)) ftq_decode ();
  wh_ftq_read_if #(.N(W)) ftq_rename ();
  wh_mop_feedback_if mop_feedback ();
  wh_decode_if #(.WIDTH(W)) decode ();
  // Rename and dispatch
  wh_rob_alloc_if #(.WIDTH(W)) rob_alloc ();
  wh_iq_alloc_if #(.WIDTH(W)) iq_alloc ();
  wh_lsq_alloc_if #(.WIDTH(W)) lsq_alloc ();
  // Scheduler, execute, load-store unit
  wh_issue_if issue ();
  wh_wakeup_if wakeup ();
  wh_complete_if complete ();
  wh_branch_if branch ();
  wh_lsu_issue_if lsu_issue ();
  wh_prf_read_if #(.N(W)) prf_read ();
  // Commit, flush, trap, CSR
  wh_commit_if #(.WIDTH(W)) commit ();
  wh_flush_if flush ();
  wh_trap_if trap ();
  wh_csr_access_if csr_access ();
  wh_csr_status_if csr_status ();
  wh_sfence_if sfence ();
  wh_pmu_csr_if pmu_csr ();
  wh_perf_if perf ();
  wh_trace_if #(.WIDTH(W)) trace ();
  // Memory system
  wh_tlb_if itlb ();
  wh_tlb_if dtlb ();
  wh_ptw_if ptw ();
  wh_dcache_ld_if dcache_ld ();
  wh_dcache_st_if dcache_st ();
  wh_dcache_head_if dcache_head ();
  wh_mem_if #(.ID_BITS(1)) icache_mem ();
  wh_mem_if #(.ID_BITS(4)) dcache_mem ();
  wh_axi_if core_axi ();
  wh_axi_if sys_axi ();

  logic bus_err_valid;
  logic bus_err_refill;
  wh_core_pkg::line_addr_t bus_err_line;
  logic proto_err_valid;
  wh_core_pkg::buserr_cause_e proto_err_cause;
  logic [wh_core_pkg::AXI_ID_BITS-1:0] proto_err_id;
  logic proto_err_more;

  // ---------------------------------------------------------------------------
  // Front end: branch prediction, FTQ, fetch, alignment (BP .. IF2)
  // ---------------------------------------------------------------------------
  wh_frontend #(
      .CFG(CFG)
  ) u_frontend (
      .clk       (core_clk),
      .rst_n     (core_rst_sync_n),
      .boot_addr (boot_addr),
      .icache_o  (icache_fetch),
      .mpt_o     (mpt),
      .fetch_o   (fetch),
      .ftq_exe_rd(ftq_exe),
      .ftq_cm_rd (ftq_commit),
      .ftq_dec_rd(ftq_decode),
      .ftq_rn_rd (ftq_rename),
      .branch_i  (branch),
      .flush_i   (flush),
      .commit_i  (commit),
      .csr_i     (csr_status),
      .perf_o    (perf)
  );

  // L1 instruction cache (IF0, IF1)
  wh_icache #(
      .CFG(CFG)
  ) u_icache (
      .clk    (core_clk),
      .rst_n  (core_rst_sync_n),
      .fetch_i(icache_fetch),
      .tlb_o  (itlb),
      .mem_o  (icache_mem),
      .flush_i(flush),
      .csr_i  (csr_status)
  );

  // ---------------------------------------------------------------------------
  // Decode, MOP detection and MOP pointer table (ID)
  // ---------------------------------------------------------------------------
  wh_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk         (core_clk),
      .rst_n       (core_rst_sync_n),
      .fetch_i     (fetch),
      .decode_o    (decode),
      .mpt_i       (mpt),
      .feedback_i  (mop_feedback),
      .ftq_o       (ftq_decode),
      .flush_i     (flush),
      .branch_i    (branch),
      .csr_status_i(csr_status),
      .perf_o      (perf)
  );

  // ---------------------------------------------------------------------------
  // Rename, MOP formation and dispatch (RN1, RN2, DS)
  // ---------------------------------------------------------------------------
  wh_rename #(
      .CFG(CFG)
  ) u_rename (
      .clk         (core_clk),
      .rst_n       (core_rst_sync_n),
      .decode_i    (decode),
      .rob_o       (rob_alloc),
      .iq_o        (iq_alloc),
      .lsq_o       (lsq_alloc),
      .ftq_o       (ftq_rename),
      .branch_i    (branch),
      .flush_i     (flush),
      .commit_i    (commit),
      .csr_status_i(csr_status),
      .perf_o      (perf)
  );

  // ---------------------------------------------------------------------------
  // Scheduler: issue queue, wakeup, select, payload RAM, replay (WK, SL)
  // ---------------------------------------------------------------------------
  wh_issue #(
      .CFG        (CFG),
      .MUL_LATENCY(wh_execute_pkg::MUL_LATENCY),
      .FMA_LATENCY(wh_fpu_pkg::FMA_LATENCY)
  ) u_issue (
      .clk         (core_clk),
      .rst_n       (core_rst_sync_n),
      .alloc_i     (iq_alloc),
      .issue_o     (issue),
      .wakeup_i    (wakeup),
      .branch_i    (branch),
      .flush_i     (flush),
      .commit_i    (commit),
      .feedback_o  (mop_feedback),
      .perf_o      (perf),
      .csr_status_i(csr_status)
  );

  // ---------------------------------------------------------------------------
  // Execute: register file, bypass, ALU lanes, branch unit, multiplier, divider (RF .. WB)
  // ---------------------------------------------------------------------------
  wh_execute #(
      .CFG(CFG)
  ) u_execute (
      .clk       (core_clk),
      .rst_n     (core_rst_sync_n),
      .issue_i   (issue),
      .wakeup_o  (wakeup),
      .complete_o(complete),
      .branch_o  (branch),
      .flush_i   (flush),
      .commit_i  (commit),
      .lsu_o     (lsu_issue),
      .csr_o     (csr_access),
      .ftq_i     (ftq_exe),
      .prf_o     (prf_read),
      .perf_o    (perf)
  );

  // ---------------------------------------------------------------------------
  // Load-store unit: load and store queues, forwarding, ordering, LR/SC and AMOs
  // ---------------------------------------------------------------------------
  wh_lsu #(
      .CFG(CFG)
  ) u_lsu (
      .clk          (core_clk),
      .rst_n        (core_rst_sync_n),
      .alloc_i      (lsq_alloc),
      .issue_i      (lsu_issue),
      .dtlb_o       (dtlb),
      .dcache_ld_o  (dcache_ld),
      .dcache_st_o  (dcache_st),
      .dcache_head_o(dcache_head),
      .wakeup_o     (wakeup),
      .complete_o   (complete),
      .commit_i     (commit),
      .branch_i     (branch),
      .flush_i      (flush),
      .csr_status_i (csr_status),
      .perf_o       (perf)
  );

  // L1 data cache
  wh_dcache #(
      .CFG(CFG)
  ) u_dcache (
      .clk           (core_clk),
      .rst_n         (core_rst_sync_n),
      .ld_i          (dcache_ld),
      .st_i          (dcache_st),
      .head_i        (dcache_head),
      .ptw_i         (ptw),
      .flush_i       (flush),
      .mem_o         (dcache_mem),
      .csr_i         (csr_status),
      .perf_o        (perf),
      .bus_err_valid (bus_err_valid),
      .bus_err_refill(bus_err_refill),
      .bus_err_line  (bus_err_line)
  );

  // MMU: ITLB, DTLB, L2 TLB, page walkers
  wh_mmu #(
      .CFG(CFG)
  ) u_mmu (
      .clk   (core_clk),
      .rst_n (core_rst_sync_n),
      .itlb  (itlb),
      .dtlb  (dtlb),
      .ptw   (ptw),
      .sfence(sfence),
      .status(csr_status),
      .perf  (perf)
  );

  // ---------------------------------------------------------------------------
  // ROB and commit (CM); trap and CSR unit; performance monitor
  // ---------------------------------------------------------------------------
  wh_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk     (core_clk),
      .rst_n   (core_rst_sync_n),
      .alloc   (rob_alloc),
      .complete(complete),
      .commit  (commit),
      .branch  (branch),
      .flush   (flush),
      .ftq     (ftq_commit),
      .trap    (trap),
      .trace   (trace),
      .prf     (prf_read),
      .perf    (perf)
  );

  wh_csr #(
      .CFG              (CFG),
      .DM_HALT_ADDR     (DM_HALT_ADDR),
      .DM_EXCEPTION_ADDR(DM_EXCEPTION_ADDR)
  ) u_csr (
      .clk           (core_clk),
      .rst_n         (core_rst_sync_n),
      .hart_id       (hart_id),
      .core_mtime    (core_mtime),
      .irq_m_ext     (core_irq_m_ext),
      .irq_s_ext     (core_irq_s_ext),
      .irq_m_timer   (core_irq_m_timer),
      .irq_m_soft    (core_irq_m_soft),
      .debug_req     (core_debug_req),
      .bus_err_valid (bus_err_valid),
      .bus_err_refill(bus_err_refill),
      .bus_err_line  (bus_err_line),
      .proto_err_valid(proto_err_valid),
      .proto_err_cause(proto_err_cause),
      .proto_err_id  (proto_err_id),
      .proto_err_more(proto_err_more),
      .debug_mode    (debug_mode),
      .debug_halted  (debug_halted),
      .trap          (trap),
      .access        (csr_access),
      .status        (csr_status),
      .sfence        (sfence),
      .pmu           (pmu_csr)
  );

  wh_pmu #(
      .CFG(CFG)
  ) u_pmu (
      .clk  (core_clk),
      .rst_n(core_rst_sync_n),
      .perf  (perf),
      .csr   (pmu_csr),
      .branch(branch),
      .issue (issue),
      .commit(commit),
      .flush (flush)
  );

  // ---------------------------------------------------------------------------
  // Bus interface and the asynchronous bridge to the system clock
  // ---------------------------------------------------------------------------
  wh_biu #(
      .CFG(CFG)
  ) u_biu (
      .clk      (core_clk),
      .rst_n    (core_rst_sync_n),
      .sys_ready(sys_ready),
      .icache   (icache_mem),
      .dcache   (dcache_mem),
      .axi      (core_axi),
      .proto_err_valid(proto_err_valid),
      .proto_err_cause(proto_err_cause),
      .proto_err_id   (proto_err_id),
      .proto_err_more (proto_err_more)
  );

  wh_axi_async_bridge u_axi_bridge (
      .core_clk  (core_clk),
      .core_rst_n(core_rst_sync_n),
      .core      (core_axi),
      .sys_clk   (sys_clk),
      .sys_rst_n (sys_rst_sync_n),
      .sys       (sys_axi)
  );

  // ---------------------------------------------------------------------------
  // Flat AXI4 master ports (sys_clk)
  // ---------------------------------------------------------------------------
  assign m_axi_awid = sys_axi.aw_id;
  assign m_axi_awaddr = sys_axi.aw_addr;
  assign m_axi_awlen = sys_axi.aw_len;
  assign m_axi_awsize = sys_axi.aw_size;
  assign m_axi_awburst = sys_axi.aw_burst;
  assign m_axi_awlock = sys_axi.aw_lock;
  assign m_axi_awcache = sys_axi.aw_cache;
  assign m_axi_awprot = sys_axi.aw_prot;
  assign m_axi_awqos = sys_axi.aw_qos;
  assign m_axi_awvalid = sys_axi.aw_valid;
  assign sys_axi.aw_ready = m_axi_awready;
  assign m_axi_wdata = sys_axi.w_data;
  assign m_axi_wstrb = sys_axi.w_strb;
  assign m_axi_wlast = sys_axi.w_last;
  assign m_axi_wvalid = sys_axi.w_valid;
  assign sys_axi.w_ready = m_axi_wready;
  assign sys_axi.b_id = m_axi_bid;
  assign sys_axi.b_resp = m_axi_bresp;
  // Not AXI signals: the bridge makes them on its core side; nothing drives them at the ports
  assign sys_axi.b_unknown = 1'b0;
  assign sys_axi.r_unknown = 1'b0;
  assign sys_axi.b_unsent = 1'b0;
  assign sys_axi.b_valid = m_axi_bvalid;
  assign m_axi_bready = sys_axi.b_ready;
  assign m_axi_arid = sys_axi.ar_id;
  assign m_axi_araddr = sys_axi.ar_addr;
  assign m_axi_arlen = sys_axi.ar_len;
  assign m_axi_arsize = sys_axi.ar_size;
  assign m_axi_arburst = sys_axi.ar_burst;
  assign m_axi_arlock = sys_axi.ar_lock;
  assign m_axi_arcache = sys_axi.ar_cache;
  assign m_axi_arprot = sys_axi.ar_prot;
  assign m_axi_arqos = sys_axi.ar_qos;
  assign m_axi_arvalid = sys_axi.ar_valid;
  assign sys_axi.ar_ready = m_axi_arready;
  assign sys_axi.r_id = m_axi_rid;
  assign sys_axi.r_data = m_axi_rdata;
  assign sys_axi.r_resp = m_axi_rresp;
  assign sys_axi.r_last = m_axi_rlast;
  assign sys_axi.r_valid = m_axi_rvalid;
  assign m_axi_rready = sys_axi.r_ready;

  // ---------------------------------------------------------------------------
  // Flat commit trace ports (core_clk)
  // ---------------------------------------------------------------------------
  assign trace_valid = trace.valid;
  assign trace_retire_count = trace.retire_count;
  assign trace_pc = trace.pc;
  assign trace_insn = trace.insn;
  assign trace_rd_valid = trace.rd_valid;
  assign trace_rd_fp = trace.rd_fp;
  assign trace_rd = trace.rd;
  assign trace_rd_data = trace.rd_data;
  assign trace_priv = trace.priv;
  assign trace_trap_valid = trace.trap_valid;
  assign trace_trap_interrupt = trace.trap_interrupt;
  assign trace_trap_debug = trace.trap_debug;
  assign trace_trap_cause = trace.trap_cause;
  assign trace_trap_tval = trace.trap_tval;
  assign trace_trap_epc = trace.trap_epc;
  assign trace_trap_priv = trace.trap_priv;

endmodule
