// wh_tb_axi_master_if: the master side of an AXI4 port like wh_core's, for the scripted
// master of the bench-only check of the memory agent (the core drives the other side
// in the top-level bench). mcb samples inputs just before the rising edge of the system
// clock and drives outputs 1 ps after it.
interface wh_tb_axi_master_if (
  input logic clk
);
  logic         rst_n;
  // Write address
  logic [3:0]   awid;
  logic [39:0]  awaddr;
  logic [7:0]   awlen;
  logic [2:0]   awsize;
  logic [1:0]   awburst;
  logic         awlock;
  logic [3:0]   awcache;
  logic [2:0]   awprot;
  logic [3:0]   awqos;
  logic         awvalid;
  logic         awready;
  // Write data
  logic [127:0] wdata;
  logic [15:0]  wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  // Write response
  logic [3:0]   bid;
  logic [1:0]   bresp;
  logic         bvalid;
  logic         bready;
  // Read address
  logic [3:0]   arid;
  logic [39:0]  araddr;
  logic [7:0]   arlen;
  logic [2:0]   arsize;
  logic [1:0]   arburst;
  logic         arlock;
  logic [3:0]   arcache;
  logic [2:0]   arprot;
  logic [3:0]   arqos;
  logic         arvalid;
  logic         arready;
  // Read data
  logic [3:0]   rid;
  logic [127:0] rdata;
  logic [1:0]   rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  clocking mcb @(posedge clk);
    default input #1step output #1;
    input rst_n;
    output awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awvalid;
    input awready;
    output wdata, wstrb, wlast, wvalid;
    input wready;
    input bid, bresp, bvalid;
    output bready;
    output arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arvalid;
    input arready;
    input rid, rdata, rresp, rlast, rvalid;
    output rready;
  endclocking
endinterface
