// wh_flop_array: multi-port storage in flops, one register with a write enable per entry.
//
// Function: ENTRIES words of WIDTH bits, RD_PORTS combinational read ports selected one-hot
//   (rd_data[p] is the AND-OR of the entries set in rd_sel[p], zero when none is set) and
//   WR_PORTS write ports with a per-entry enable each (wr_en[k][e]: port k writes entry e,
//   a port may write several entries). When two ports write one entry in a cycle, the port
//   with the lower index wins; WR_EXCLUSIVE = 1 states that the user never does it (the
//   checker asserts it). No array is indexed by a signal, so no tool infers a memory.
// Latency: a write at the edge ending cycle w is read from cycle w+1 on; a read in the cycle
//   of a write gets the old word.
// Handshakes: none. The entries are datapath registers (not reset); rst_n is the reset of
//   the clk domain and only qualifies the bound checker.
module wh_flop_array #(
  parameter int unsigned ENTRIES = 32,
  parameter int unsigned WIDTH = 64,
  parameter int unsigned RD_PORTS = 2,
  parameter int unsigned WR_PORTS = 1,
  parameter bit WR_EXCLUSIVE = 1'b1
) (
  // Clock and the reset of its domain
  input  logic                               clk,
  input  logic                               rst_n,
  // Write ports
  input  logic [WR_PORTS-1:0][ENTRIES-1:0] wr_en,
  input  logic [WR_PORTS-1:0][  WIDTH-1:0] wr_data,
  // Read ports
  input  logic [RD_PORTS-1:0][ENTRIES-1:0] rd_sel,
  output logic [RD_PORTS-1:0][  WIDTH-1:0] rd_data
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_PORTS = 32;

  if (ENTRIES < 2) begin : g_check_entries
    $fatal(1, "wh_flop_array: ENTRIES must be at least 2");
  end
  if (WIDTH < 1) begin : g_check_width
    $fatal(1, "wh_flop_array: WIDTH must be at least 1");
  end
  if (RD_PORTS < 1 || RD_PORTS > MAX_PORTS) begin : g_check_rd_ports
    $fatal(1, "wh_flop_array: RD_PORTS must be between 1 and 32");
  end
  if (WR_PORTS < 1 || WR_PORTS > MAX_PORTS) begin : g_check_wr_ports
    $fatal(1, "wh_flop_array: WR_PORTS must be between 1 and 32");
  end

  // The reset and the user's promise of exclusive writes are read by the bound checker
  (* unused *) logic unused_chk_inputs;
  assign unused_chk_inputs = rst_n ^ WR_EXCLUSIVE;

  // ---------------------------------------------------------------------------
  // Entries: write priority, data select and register
  // ---------------------------------------------------------------------------
  logic [ENTRIES-1:0][WIDTH-1:0] entry_q;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic [WR_PORTS-1:0] port_hit;  // ports that write this entry
    logic [WR_PORTS-1:0] port_win;  // the lowest-numbered of them
    logic                write;
    logic [   WIDTH-1:0] data_d;
    logic [   WIDTH-1:0] data_q;

    // The priority acts on the enables only; the data path is one AND-OR over the ports
    always_comb begin : p_write_select
      for (int unsigned k = 0; k < WR_PORTS; k++) begin
        port_hit[k] = wr_en[k][e];
      end
      port_win = port_hit & ~(port_hit - 1'b1);
      write = |port_hit;
      data_d = '0;
      for (int unsigned k = 0; k < WR_PORTS; k++) begin
        data_d |= wr_data[k] & {WIDTH{port_win[k]}};
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        data_q <= data_d;
      end
    end

    assign entry_q[e] = data_q;
  end

  // ---------------------------------------------------------------------------
  // Reads: one-hot AND-OR per port
  // ---------------------------------------------------------------------------
  always_comb begin : p_read
    for (int unsigned p = 0; p < RD_PORTS; p++) begin
      rd_data[p] = '0;
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        rd_data[p] |= entry_q[e] & {WIDTH{rd_sel[p][e]}};
      end
    end
  end

endmodule
