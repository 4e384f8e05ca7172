// wh_syn_biu: synthesis top for wh_biu alone (unit-by-unit flow), not part of the design.
//
// Function: wh_biu with the configuration record that CONFIG selects (as in wh_core) and
//   each interface port brought out as the signals of that interface. The flow makes one
//   port of each signal of an interface port, but builds the interface with its default
//   parameters; the two request interfaces have the ID widths wh_core gives them (one bit
//   for the I-cache, four for the D-cache), not the default, so they are instantiated here
//   and their signals are flat ports. The AXI interface has its default parameters and is
//   passed through. No logic.
// Latency and handshakes: those of wh_biu.
module wh_syn_biu #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG),
  localparam int unsigned ICACHE_ID_BITS = 1,
  localparam int unsigned DCACHE_ID_BITS = 4
) (
  // Clock, synchronous reset, system side out of reset
  input logic clk,
  input logic rst_n,
  input logic sys_ready,
  // I-cache requests (wh_mem_if, biu side; ID_BITS = ICACHE_ID_BITS)
  input  logic icache_rd_req_valid,
  output logic icache_rd_req_ready,
  input  wh_core_pkg::paddr_t icache_rd_req_addr,
  input  logic icache_rd_req_line,
  input  logic [2:0] icache_rd_req_size,
  input  logic [ICACHE_ID_BITS-1:0] icache_rd_req_id,
  input  logic icache_rd_req_priv,
  output logic icache_rd_resp_valid,
  output logic [ICACHE_ID_BITS-1:0] icache_rd_resp_id,
  output wh_core_pkg::bus_data_t icache_rd_resp_data,
  output logic icache_rd_resp_last,
  output logic icache_rd_resp_err,
  input  logic icache_wr_req_valid,
  output logic icache_wr_req_ready,
  input  wh_core_pkg::paddr_t icache_wr_req_addr,
  input  logic icache_wr_req_line,
  input  logic [2:0] icache_wr_req_size,
  input  logic [ICACHE_ID_BITS-1:0] icache_wr_req_id,
  input  logic icache_wr_req_priv,
  input  logic icache_wr_data_valid,
  output logic icache_wr_data_ready,
  input  wh_core_pkg::bus_data_t icache_wr_data,
  input  wh_core_pkg::bus_strb_t icache_wr_strb,
  input  logic icache_wr_data_last,
  output logic icache_wr_resp_valid,
  output logic [ICACHE_ID_BITS-1:0] icache_wr_resp_id,
  output logic icache_wr_resp_err,
  // D-cache requests (wh_mem_if, biu side; ID_BITS = DCACHE_ID_BITS)
  input  logic dcache_rd_req_valid,
  output logic dcache_rd_req_ready,
  input  wh_core_pkg::paddr_t dcache_rd_req_addr,
  input  logic dcache_rd_req_line,
  input  logic [2:0] dcache_rd_req_size,
  input  logic [DCACHE_ID_BITS-1:0] dcache_rd_req_id,
  input  logic dcache_rd_req_priv,
  output logic dcache_rd_resp_valid,
  output logic [DCACHE_ID_BITS-1:0] dcache_rd_resp_id,
  output wh_core_pkg::bus_data_t dcache_rd_resp_data,
  output logic dcache_rd_resp_last,
  output logic dcache_rd_resp_err,
  input  logic dcache_wr_req_valid,
  output logic dcache_wr_req_ready,
  input  wh_core_pkg::paddr_t dcache_wr_req_addr,
  input  logic dcache_wr_req_line,
  input  logic [2:0] dcache_wr_req_size,
  input  logic [DCACHE_ID_BITS-1:0] dcache_wr_req_id,
  input  logic dcache_wr_req_priv,
  input  logic dcache_wr_data_valid,
  output logic dcache_wr_data_ready,
  input  wh_core_pkg::bus_data_t dcache_wr_data,
  input  wh_core_pkg::bus_strb_t dcache_wr_strb,
  input  logic dcache_wr_data_last,
  output logic dcache_wr_resp_valid,
  output logic [DCACHE_ID_BITS-1:0] dcache_wr_resp_id,
  output logic dcache_wr_resp_err,
  // AXI4 master (core side of the asynchronous bridge), passed through
  wh_axi_if.master axi,
  // Protocol errors of the AXI responses
  output logic proto_err_valid,
  output wh_core_pkg::buserr_cause_e proto_err_cause,
  output logic [wh_core_pkg::AXI_ID_BITS-1:0] proto_err_id,
  output logic proto_err_more
);

  wh_mem_if #(.ID_BITS(ICACHE_ID_BITS)) icache ();
  wh_mem_if #(.ID_BITS(DCACHE_ID_BITS)) dcache ();

  assign icache.rd_req_valid = icache_rd_req_valid;
  assign icache_rd_req_ready = icache.rd_req_ready;
  assign icache.rd_req_addr = icache_rd_req_addr;
  assign icache.rd_req_line = icache_rd_req_line;
  assign icache.rd_req_size = icache_rd_req_size;
  assign icache.rd_req_id = icache_rd_req_id;
  assign icache.rd_req_priv = icache_rd_req_priv;
  assign icache_rd_resp_valid = icache.rd_resp_valid;
  assign icache_rd_resp_id = icache.rd_resp_id;
  assign icache_rd_resp_data = icache.rd_resp_data;
  assign icache_rd_resp_last = icache.rd_resp_last;
  assign icache_rd_resp_err = icache.rd_resp_err;
  assign icache.wr_req_valid = icache_wr_req_valid;
  assign icache_wr_req_ready = icache.wr_req_ready;
  assign icache.wr_req_addr = icache_wr_req_addr;
  assign icache.wr_req_line = icache_wr_req_line;
  assign icache.wr_req_size = icache_wr_req_size;
  assign icache.wr_req_id = icache_wr_req_id;
  assign icache.wr_req_priv = icache_wr_req_priv;
  assign icache.wr_data_valid = icache_wr_data_valid;
  assign icache_wr_data_ready = icache.wr_data_ready;
  assign icache.wr_data = icache_wr_data;
  assign icache.wr_strb = icache_wr_strb;
  assign icache.wr_data_last = icache_wr_data_last;
  assign icache_wr_resp_valid = icache.wr_resp_valid;
  assign icache_wr_resp_id = icache.wr_resp_id;
  assign icache_wr_resp_err = icache.wr_resp_err;

  assign dcache.rd_req_valid = dcache_rd_req_valid;
  assign dcache_rd_req_ready = dcache.rd_req_ready;
  assign dcache.rd_req_addr = dcache_rd_req_addr;
  assign dcache.rd_req_line = dcache_rd_req_line;
  assign dcache.rd_req_size = dcache_rd_req_size;
  assign dcache.rd_req_id = dcache_rd_req_id;
  assign dcache.rd_req_priv = dcache_rd_req_priv;
  assign dcache_rd_resp_valid = dcache.rd_resp_valid;
  assign dcache_rd_resp_id = dcache.rd_resp_id;
  assign dcache_rd_resp_data = dcache.rd_resp_data;
  assign dcache_rd_resp_last = dcache.rd_resp_last;
  assign dcache_rd_resp_err = dcache.rd_resp_err;
  assign dcache.wr_req_valid = dcache_wr_req_valid;
  assign dcache_wr_req_ready = dcache.wr_req_ready;
  assign dcache.wr_req_addr = dcache_wr_req_addr;
  assign dcache.wr_req_line = dcache_wr_req_line;
  assign dcache.wr_req_size = dcache_wr_req_size;
  assign dcache.wr_req_id = dcache_wr_req_id;
  assign dcache.wr_req_priv = dcache_wr_req_priv;
  assign dcache.wr_data_valid = dcache_wr_data_valid;
  assign dcache_wr_data_ready = dcache.wr_data_ready;
  assign dcache.wr_data = dcache_wr_data;
  assign dcache.wr_strb = dcache_wr_strb;
  assign dcache.wr_data_last = dcache_wr_data_last;
  assign dcache_wr_resp_valid = dcache.wr_resp_valid;
  assign dcache_wr_resp_id = dcache.wr_resp_id;
  assign dcache_wr_resp_err = dcache.wr_resp_err;
  wh_biu #(
      .CFG(CFG)
  ) u_biu (
      .clk            (clk),
      .rst_n          (rst_n),
      .sys_ready      (sys_ready),
      .icache         (icache),
      .dcache         (dcache),
      .axi            (axi),
      .proto_err_valid(proto_err_valid),
      .proto_err_cause(proto_err_cause),
      .proto_err_id   (proto_err_id),
      .proto_err_more (proto_err_more)
  );

endmodule
