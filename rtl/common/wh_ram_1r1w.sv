// wh_ram_1r1w: one-read one-write synchronous RAM, technology wrapper.
//
// Function: DEPTH words of WIDTH bits with one read port and one write port, both used
//   every cycle if wanted. There is no write mask. A read of the address written in the
//   same cycle returns the old content. The content after reset is undefined.
// Latency: read data is registered: valid in the cycle after a read (rd_en) and held
//   until the next read; a cycle without a read leaves rd_data unchanged. A write is
//   visible to a read in the next cycle.
// Handshakes: none; both ports accept an access every cycle.
// Technology: with WH_ASAP7 defined and STORAGE = RAM_STORAGE_PLATFORM, the array is built
//   from the platform's register-file macros (wh_ram_1r1w_macro) wherever a macro shape
//   holds it at half its bits or better, and always above FLOP_ARRAY_MAX_BITS (the rule of
//   wh_ram_macro_pkg); otherwise, and for simulation without WH_ASAP7, it is the flop
//   model below. STORAGE = RAM_STORAGE_FLOPS keeps it in flops (at most
//   FLOP_ARRAY_MAX_BITS bits).
module wh_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  // Macros by the platform's rule, or flops
  parameter wh_ram_macro_pkg::ram_storage_e STORAGE = wh_ram_macro_pkg::RAM_STORAGE_PLATFORM,
  // Derived widths, not to be overridden
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  // Clock
  input  logic                 clk,
  // Read port
  input  logic                 rd_en,
  input  logic [ADDR_BITS-1:0] rd_addr,
  output logic [    WIDTH-1:0] rd_data,
  // Write port
  input  logic                 wr_en,
  input  logic [ADDR_BITS-1:0] wr_addr,
  input  logic [    WIDTH-1:0] wr_data
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 1) begin : g_check_width
    $fatal(1, "wh_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_check_depth
    $fatal(1, "wh_ram_1r1w: DEPTH must be at least 2");
  end
  if (STORAGE == wh_ram_macro_pkg::RAM_STORAGE_FLOPS && wh_ram_macro_pkg::above_flop_limit(
          WIDTH, DEPTH
      )) begin : g_check_flop_storage
    $fatal(1, "wh_ram_1r1w: a flop array is limited to FLOP_ARRAY_MAX_BITS bits");
  end

`ifdef WH_ASAP7
  localparam bit TECH_HAS_MACROS = 1'b1;
`else
  localparam bit TECH_HAS_MACROS = 1'b0;
`endif
  // Read by the benches to check the choice
  localparam bit USE_MACROS = TECH_HAS_MACROS &&
      STORAGE == wh_ram_macro_pkg::RAM_STORAGE_PLATFORM &&
      wh_ram_macro_pkg::ram_1r1w_uses_macros(
      WIDTH, DEPTH
  );

  if (USE_MACROS) begin : g_macro
    wh_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_array (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q    [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem_q[wr_addr] <= wr_data;
      end
    end

    // Nonblocking update: a read in the cycle of a write to the same address gets the
    // old word
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;
  end

endmodule
