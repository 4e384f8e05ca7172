// wh_tb_axi_if: the AXI4 port of wh_core as the bench sees it, on the system clock.
// cb is the slave side (the memory agent): inputs sampled just before the rising edge,
// outputs driven 1 ps after it. rst_n is the system reset as the bench drives it.
interface wh_tb_axi_if (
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

  clocking cb @(posedge clk);
    default input #1step output #1;
    input rst_n;
    input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awvalid;
    output awready;
    input wdata, wstrb, wlast, wvalid;
    output wready;
    output bid, bresp, bvalid;
    input bready;
    input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, arvalid;
    output arready;
    output rid, rdata, rresp, rlast, rvalid;
    input rready;
  endclocking
endinterface
