// wh_flop_array_chk: assertions for wh_flop_array (bound, black-box: the cell's ports).
//
// Checks: the controls (wr_en, rd_sel) are known; each read select has at most one bit
//   set; with WR_EXCLUSIVE = 1, no entry is written by two ports in one cycle; the write
//   data of a writing port is known; a read of an entry written since reset returns the
//   last word written to it before this cycle (lowest-numbered port first when two ports
//   write it), a read with no select bit returns zero. The checker keeps a shadow copy.
// Bind: the bind statement at the end of this file binds the checker into every
//   wh_flop_array; a bench compiles this file and adds no bind of its own.
module wh_flop_array_chk #(
  parameter int unsigned ENTRIES = 32,
  parameter int unsigned WIDTH = 64,
  parameter int unsigned RD_PORTS = 2,
  parameter int unsigned WR_PORTS = 1,
  parameter bit WR_EXCLUSIVE = 1'b1
) (
  // Clock and the reset of its domain
  input logic                              clk,
  input logic                              rst_n,
  // Cell ports
  input logic [WR_PORTS-1:0][ENTRIES-1:0] wr_en,
  input logic [WR_PORTS-1:0][  WIDTH-1:0] wr_data,
  input logic [RD_PORTS-1:0][ENTRIES-1:0] rd_sel,
  input logic [RD_PORTS-1:0][  WIDTH-1:0] rd_data
);

  // Reset guard: the properties start at the first reset seen on the clock
  logic chk_en;

  wh_chk_reset_guard u_reset_guard (
      .clk   (clk),
      .rst_n (rst_n),
      .chk_en(chk_en)
  );

  logic [  WIDTH-1:0] shadow_q     [ENTRIES];  // last word written to each entry
  logic [ENTRIES-1:0] written_q;  // entries written since reset
  logic [ENTRIES-1:0] collide;  // entries written by more than one port this cycle
  logic [ENTRIES-1:0] any_write;
  logic [RD_PORTS-1:0] expect_valid;  // the selected entry was written since reset
  logic [RD_PORTS-1:0][WIDTH-1:0] expect_data;
  logic [WR_PORTS-1:0] wdata_unknown;

  always_comb begin : p_collide
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      collide[e]   = 1'b0;
      any_write[e] = 1'b0;
      for (int unsigned k = 0; k < WR_PORTS; k++) begin
        collide[e]   = collide[e] || (any_write[e] && wr_en[k][e]);
        any_write[e] = any_write[e] || wr_en[k][e];
      end
    end
    for (int unsigned k = 0; k < WR_PORTS; k++) begin
      wdata_unknown[k] = (wr_en[k] != '0) && $isunknown(wr_data[k]);
    end
  end

  always_comb begin : p_expect
    for (int unsigned p = 0; p < RD_PORTS; p++) begin
      expect_valid[p] = 1'b0;
      expect_data[p]  = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (rd_sel[p][e]) begin
          expect_valid[p] = written_q[e];
          expect_data[p]  = shadow_q[e];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      written_q <= written_q | any_write;
    end
  end

  // Ports from the highest index down: the last nonblocking update, the lowest port, wins
  always_ff @(posedge clk) begin
    for (int k = int'(WR_PORTS) - 1; k >= 0; k--) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (wr_en[k][e]) begin
          shadow_q[e] <= wr_data[k];
        end
      end
    end
  end

  a_ctrl_known :
  assert property (@(posedge clk) disable iff (!chk_en) !$isunknown({wr_en, rd_sel}))
  else $error("wh_flop_array_chk: unknown write enable or read select");

  a_wdata_known :
  assert property (@(posedge clk) disable iff (!chk_en) wdata_unknown == '0)
  else $error("wh_flop_array_chk: unknown write data on a writing port");

  if (WR_EXCLUSIVE) begin : g_exclusive
    a_wr_exclusive :
    assert property (@(posedge clk) disable iff (!chk_en) collide == '0)
    else $error("wh_flop_array_chk: entries %h written by two ports in one cycle", collide);
  end

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rd
    a_rd_onehot :
    assert property (@(posedge clk) disable iff (!chk_en) $onehot0(rd_sel[p]))
    else $error("wh_flop_array_chk: read port %0d selects more than one entry", p);

    a_rd_none :
    assert property (@(posedge clk) disable iff (!chk_en) rd_sel[p] == '0 |-> rd_data[p] == '0)
    else $error("wh_flop_array_chk: read port %0d without a select is not zero", p);

    a_rd_data :
    assert property (@(posedge clk) disable iff (!chk_en)
        expect_valid[p] |-> rd_data[p] == expect_data[p])
    else $error("wh_flop_array_chk: read port %0d does not return the last word written", p);
  end

endmodule

bind wh_flop_array wh_flop_array_chk #(
    .ENTRIES     (ENTRIES),
    .WIDTH       (WIDTH),
    .RD_PORTS    (RD_PORTS),
    .WR_PORTS    (WR_PORTS),
    .WR_EXCLUSIVE(WR_EXCLUSIVE)
) u_chk (.*);
