// wh_ram_1p_chk: assertions for wh_ram_1p (bound, black-box: cell ports plus a reset of
// the clk domain, since the cell has none).
//
// Checks: the address of an access is below DEPTH, the controls are known, the write
//   data of a write is known, rdata changes only in the cycle after a read (a write or
//   an idle cycle leaves it unchanged), and a read of a word written since reset returns
//   the last word written there (a shadow copy of the array in the checker).
// Bind (rst_n is the reset of the clk domain, reached by its hierarchical name):
//   bind wh_ram_1p wh_ram_1p_chk #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_chk (
//       .clk(clk), .rst_n(<domain reset, e.g. tb_top.rst_n>), .req(req), .we(we),
//       .addr(addr), .wdata(wdata), .rdata(rdata));
module wh_ram_1p_chk #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  // Clock and the reset of its domain
  input logic                 clk,
  input logic                 rst_n,
  // Cell ports
  input logic                 req,
  input logic                 we,
  input logic [ADDR_BITS-1:0] addr,
  input logic [    WIDTH-1:0] wdata,
  input logic [    WIDTH-1:0] rdata
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic [WIDTH-1:0] shadow_q     [DEPTH];  // last word written to each address
  logic [DEPTH-1:0] written_q;  // addresses written since reset
  logic             in_range;
  logic             expect_q;  // rdata is to be compared in this cycle
  logic [WIDTH-1:0] expect_data_q;

  assign in_range = (32'(addr) < DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      expect_q  <= 1'b0;
    end else begin
      expect_q <= req && !we && in_range && written_q[addr];
      if (req && we && in_range) begin
        written_q[addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req && in_range) begin
      if (we) begin
        shadow_q[addr] <= wdata;
      end else begin
        expect_data_q <= shadow_q[addr];
      end
    end
  end

  a_addr_range :
  assert property (@(posedge clk) disable iff (!chk_en) req |-> 32'(addr) < DEPTH)
  else $error("wh_ram_1p_chk: address %0d not below DEPTH", addr);

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(
      req
  ) && (req -> !$isunknown(
      {we, addr}
  )))
  else $error("wh_ram_1p_chk: unknown access control");

  a_wdata_known :
  assert property (@(posedge clk) disable iff (!chk_en) req && we |-> !$isunknown(wdata))
  else $error("wh_ram_1p_chk: unknown write data");

  a_rdata_hold :
  assert property (@(posedge clk) disable iff (!chk_en) !(req && !we) |=> $stable(rdata))
  else $error("wh_ram_1p_chk: rdata changed without a read");

  a_read_data :
  assert property (@(posedge clk) disable iff (!chk_en) expect_q |-> rdata == expect_data_q)
  else $error("wh_ram_1p_chk: read data is not the last word written");

endmodule
