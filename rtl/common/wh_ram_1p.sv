// wh_ram_1p: one-port synchronous RAM, technology wrapper.
//
// Function: DEPTH words of WIDTH bits, one access a cycle: a read or a write of a whole
//   word when req is high (we selects the write). There is no write mask: a partial write
//   is a read-modify-write by the user. The content after reset is undefined.
// Latency: read data is registered: valid in the cycle after a read and held until the
//   next read; a write or an idle cycle leaves rdata unchanged.
// Handshakes: none; the RAM accepts an access every cycle.
// Technology: with WH_ASAP7 defined and STORAGE = RAM_STORAGE_PLATFORM, the array is built
//   from the platform's one-port RAM macros (wh_ram_1p_macro) wherever a macro shape holds
//   it at half its bits or better, and always above FLOP_ARRAY_MAX_BITS (the rule of
//   wh_ram_macro_pkg); otherwise, and for simulation without WH_ASAP7, it is the flop
//   model below. STORAGE = RAM_STORAGE_FLOPS keeps it in flops (at most
//   FLOP_ARRAY_MAX_BITS bits).
module wh_ram_1p #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  // Macros by the platform's rule, or flops
  parameter wh_ram_macro_pkg::ram_storage_e STORAGE = wh_ram_macro_pkg::RAM_STORAGE_PLATFORM,
  // Derived widths, not to be overridden
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  // Clock
  input  logic                 clk,
  // Access port
  input  logic                 req,
  input  logic                 we,
  input  logic [ADDR_BITS-1:0] addr,
  input  logic [    WIDTH-1:0] wdata,
  output logic [    WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 1) begin : g_check_width
    $fatal(1, "wh_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_check_depth
    $fatal(1, "wh_ram_1p: DEPTH must be at least 2");
  end
  if (STORAGE == wh_ram_macro_pkg::RAM_STORAGE_FLOPS && wh_ram_macro_pkg::above_flop_limit(
          WIDTH, DEPTH
      )) begin : g_check_flop_storage
    $fatal(1, "wh_ram_1p: a flop array is limited to FLOP_ARRAY_MAX_BITS bits");
  end

`ifdef WH_ASAP7
  localparam bit TECH_HAS_MACROS = 1'b1;
`else
  localparam bit TECH_HAS_MACROS = 1'b0;
`endif
  // Read by the benches to check the choice
  localparam bit USE_MACROS = TECH_HAS_MACROS &&
      STORAGE == wh_ram_macro_pkg::RAM_STORAGE_PLATFORM &&
      wh_ram_macro_pkg::ram_1p_uses_macros(
      WIDTH, DEPTH
  );

  if (USE_MACROS) begin : g_macro
    wh_ram_1p_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_array (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q  [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem_q[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (req && !we) begin
        rdata_q <= mem_q[addr];
      end
    end

    assign rdata = rdata_q;
  end

endmodule
