// wh_ram_1p: one-port synchronous RAM, technology wrapper.
//
// Function: DEPTH words of WIDTH bits, one access a cycle: a read or a write of a whole
//   word when req is high (we selects the write). There is no write mask: a partial write
//   is a read-modify-write by the user. The content after reset is undefined.
// Latency: read data is registered: valid in the cycle after a read and held until the
//   next read; a write or an idle cycle leaves rdata unchanged.
// Handshakes: none; the RAM accepts an access every cycle.
// Technology: with WH_ASAP7 defined, an array of more than FLOP_ARRAY_MAX_BITS bits is
//   built from the platform's one-port RAM macros (wh_ram_1p_macro); otherwise, and for
//   simulation, the array is the flop model below.
module wh_ram_1p #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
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

`ifdef WH_ASAP7
  localparam bit TECH_HAS_MACROS = 1'b1;
`else
  localparam bit TECH_HAS_MACROS = 1'b0;
`endif
  localparam bit USE_MACROS = TECH_HAS_MACROS && wh_ram_macro_pkg::needs_macros(WIDTH, DEPTH);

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
