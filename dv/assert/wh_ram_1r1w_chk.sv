// wh_ram_1r1w_chk: assertions for wh_ram_1r1w (bound, black-box: cell ports plus a reset
// of the clk domain, since the cell has none).
//
// Checks: read and write addresses below DEPTH, the controls are known, the write data of
//   a write is known, rd_data changes only in the cycle after a read, and a read of a
//   word written since reset returns the last word written before that cycle (a read in
//   the cycle of a write to the same address gets the old word); the checker keeps a
//   shadow copy of the array.
// Bind (rst_n is the reset of the clk domain, reached by its hierarchical name):
//   bind wh_ram_1r1w wh_ram_1r1w_chk #(.WIDTH(WIDTH), .DEPTH(DEPTH)) u_chk (
//       .clk(clk), .rst_n(<domain reset, e.g. tb_top.rst_n>), .rd_en(rd_en),
//       .rd_addr(rd_addr), .rd_data(rd_data), .wr_en(wr_en), .wr_addr(wr_addr),
//       .wr_data(wr_data));
module wh_ram_1r1w_chk #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  // Clock and the reset of its domain
  input logic                 clk,
  input logic                 rst_n,
  // Cell ports
  input logic                 rd_en,
  input logic [ADDR_BITS-1:0] rd_addr,
  input logic [    WIDTH-1:0] rd_data,
  input logic                 wr_en,
  input logic [ADDR_BITS-1:0] wr_addr,
  input logic [    WIDTH-1:0] wr_data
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
  logic             rd_in_range;
  logic             wr_in_range;
  logic             expect_q;  // rd_data is to be compared in this cycle
  logic [WIDTH-1:0] expect_data_q;

  assign rd_in_range = (32'(rd_addr) < DEPTH);
  assign wr_in_range = (32'(wr_addr) < DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      expect_q  <= 1'b0;
    end else begin
      expect_q <= rd_en && rd_in_range && written_q[rd_addr];
      if (wr_en && wr_in_range) begin
        written_q[wr_addr] <= 1'b1;
      end
    end
  end

  // Nonblocking updates: a read in the cycle of a write takes the old shadow word
  always_ff @(posedge clk) begin
    if (wr_en && wr_in_range) begin
      shadow_q[wr_addr] <= wr_data;
    end
    if (rd_en && rd_in_range) begin
      expect_data_q <= shadow_q[rd_addr];
    end
  end

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!chk_en) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("wh_ram_1r1w_chk: read address %0d not below DEPTH", rd_addr);

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!chk_en) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("wh_ram_1r1w_chk: write address %0d not below DEPTH", wr_addr);

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown(
      {rd_en, wr_en}
  ) && (rd_en -> !$isunknown(
      rd_addr
  )) && (wr_en -> !$isunknown(
      wr_addr
  )))
  else $error("wh_ram_1r1w_chk: unknown access control");

  a_wdata_known :
  assert property (@(posedge clk) disable iff (!chk_en) wr_en |-> !$isunknown(wr_data))
  else $error("wh_ram_1r1w_chk: unknown write data");

  a_rd_data_hold :
  assert property (@(posedge clk) disable iff (!chk_en) !rd_en |=> $stable(rd_data))
  else $error("wh_ram_1r1w_chk: rd_data changed without a read");

  a_read_data :
  assert property (@(posedge clk) disable iff (!chk_en) expect_q |-> rd_data == expect_data_q)
  else $error("wh_ram_1r1w_chk: read data is not the last word written");

endmodule
