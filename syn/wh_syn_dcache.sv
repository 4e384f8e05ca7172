// wh_syn_dcache: synthesis top for wh_dcache alone (unit-by-unit flow), not part of the
// design.
//
// Function: wh_dcache with the configuration record that CONFIG selects (as in wh_core)
//   and each interface port brought out as the signals of that interface. The flow makes
//   one port of each signal of an interface port, but builds the interface with its
//   default parameters; the D-cache's bus interface has 4 id bits (MSHR indices and the
//   uncached id) in both configurations, not the default 3, so it is instantiated here
//   and its signals are flat ports. No logic.
// Latency and handshakes: those of wh_dcache.
module wh_syn_dcache #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG)
) (
  // Clock and synchronous reset
  input  logic                    clk,
  input  logic                    rst_n,
  // Interfaces of wh_dcache, passed through
  wh_dcache_ld_if.dcache          ld,
  wh_dcache_st_if.dcache          st,
  wh_dcache_head_if.dcache        head,
  wh_ptw_if.dcache                ptw,
  wh_flush_if.dcache              flush,
  wh_csr_status_if.sink           csr,
  wh_perf_if.dcache_src           perf,
  // Bus interface (wh_mem_if with ID_BITS = 4): read request and response
  output logic                    mem_rd_req_valid,
  input  logic                    mem_rd_req_ready,
  output wh_core_pkg::paddr_t     mem_rd_req_addr,
  output logic                    mem_rd_req_line,
  output logic              [2:0] mem_rd_req_size,
  output logic              [3:0] mem_rd_req_id,
  output logic                    mem_rd_req_priv,
  input  logic                    mem_rd_resp_valid,
  input  logic              [3:0] mem_rd_resp_id,
  input  wh_core_pkg::bus_data_t  mem_rd_resp_data,
  input  logic                    mem_rd_resp_last,
  input  logic                    mem_rd_resp_err,
  // Write request, data and response
  output logic                    mem_wr_req_valid,
  input  logic                    mem_wr_req_ready,
  output wh_core_pkg::paddr_t     mem_wr_req_addr,
  output logic                    mem_wr_req_line,
  output logic              [2:0] mem_wr_req_size,
  output logic              [3:0] mem_wr_req_id,
  output logic                    mem_wr_req_priv,
  output logic                    mem_wr_data_valid,
  input  logic                    mem_wr_data_ready,
  output wh_core_pkg::bus_data_t  mem_wr_data,
  output wh_core_pkg::bus_strb_t  mem_wr_strb,
  output logic                    mem_wr_data_last,
  input  logic                    mem_wr_resp_valid,
  input  logic              [3:0] mem_wr_resp_id,
  input  logic                    mem_wr_resp_err,
  // Imprecise bus errors
  output logic                    bus_err_valid,
  output logic                    bus_err_refill,
  output wh_core_pkg::line_addr_t bus_err_line
);

  wh_mem_if #(.ID_BITS(4)) mem ();

  assign mem_rd_req_valid = mem.rd_req_valid;
  assign mem.rd_req_ready = mem_rd_req_ready;
  assign mem_rd_req_addr = mem.rd_req_addr;
  assign mem_rd_req_line = mem.rd_req_line;
  assign mem_rd_req_size = mem.rd_req_size;
  assign mem_rd_req_id = mem.rd_req_id;
  assign mem_rd_req_priv = mem.rd_req_priv;
  assign mem.rd_resp_valid = mem_rd_resp_valid;
  assign mem.rd_resp_id = mem_rd_resp_id;
  assign mem.rd_resp_data = mem_rd_resp_data;
  assign mem.rd_resp_last = mem_rd_resp_last;
  assign mem.rd_resp_err = mem_rd_resp_err;
  assign mem_wr_req_valid = mem.wr_req_valid;
  assign mem.wr_req_ready = mem_wr_req_ready;
  assign mem_wr_req_addr = mem.wr_req_addr;
  assign mem_wr_req_line = mem.wr_req_line;
  assign mem_wr_req_size = mem.wr_req_size;
  assign mem_wr_req_id = mem.wr_req_id;
  assign mem_wr_req_priv = mem.wr_req_priv;
  assign mem_wr_data_valid = mem.wr_data_valid;
  assign mem.wr_data_ready = mem_wr_data_ready;
  assign mem_wr_data = mem.wr_data;
  assign mem_wr_strb = mem.wr_strb;
  assign mem_wr_data_last = mem.wr_data_last;
  assign mem.wr_resp_valid = mem_wr_resp_valid;
  assign mem.wr_resp_id = mem_wr_resp_id;
  assign mem.wr_resp_err = mem_wr_resp_err;

  wh_dcache #(
      .CFG(CFG)
  ) u_dcache (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_i          (ld),
      .st_i          (st),
      .head_i        (head),
      .ptw_i         (ptw),
      .flush_i       (flush),
      .mem_o         (mem),
      .csr_i         (csr),
      .perf_o        (perf),
      .bus_err_valid (bus_err_valid),
      .bus_err_refill(bus_err_refill),
      .bus_err_line  (bus_err_line)
  );

endmodule
