// wh_core: top level of the Whistler-CPU application core (RV64IMAC, Zicsr, Zifencei).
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
  // ---------------------------------------------------------------------------
  logic mtime_src_ready;
  logic mtime_dst_valid;
  logic [63:0] core_mtime;

  wh_sync_handshake #(
      .WIDTH      (64),
      .SYNC_STAGES(2)
  ) u_mtime_sync (
      .src_clk  (sys_clk),
      .src_rst_n(sys_rst_sync_n),
      .src_valid(1'b1),
      .src_ready(mtime_src_ready),
      .src_data (mtime),
      .dst_clk  (core_clk),
      .dst_rst_n(core_rst_sync_n),
      .dst_valid(mtime_dst_valid),
      .dst_data (core_mtime)
  );

  // ---------------------------------------------------------------------------
  // Units are instantiated below as each is integrated; until a unit that drives an
  // output group is present, that group is held idle.
  // ---------------------------------------------------------------------------

  // AXI4 master: no request
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b1;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b1;

  // Debug status
  assign debug_mode = 1'b0;
  assign debug_halted = 1'b0;

  // Commit trace: nothing retires
  assign trace_valid = '0;
  assign trace_retire_count = '0;
  assign trace_pc = '0;
  assign trace_insn = '0;
  assign trace_rd_valid = '0;
  assign trace_rd = '0;
  assign trace_rd_data = '0;
  assign trace_priv = 2'b11;
  assign trace_trap_valid = 1'b0;
  assign trace_trap_interrupt = 1'b0;
  assign trace_trap_debug = 1'b0;
  assign trace_trap_cause = '0;
  assign trace_trap_tval = '0;
  assign trace_trap_epc = '0;
  assign trace_trap_priv = 2'b11;

endmodule
