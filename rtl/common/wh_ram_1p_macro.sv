// wh_ram_1p_macro: WIDTH x DEPTH one-port RAM tiled from one ASAP7 one-port macro.
//
// Function: wh_ram_macro_pkg::ram_1p_select chooses the macro; ROWS macros deep and COLS
//   macros wide cover the array. The high address bits select a row, whose macros alone
//   are enabled; the columns share the address and split wdata. Unused data bits of the
//   last column are written as zeros. The macros have no write mask.
// Latency: read data one cycle after a read, as for wh_ram_1p. The row of the last read
//   is registered to select the output, and the output is copied into a hold register
//   the cycle after each read: rdata shows the macro output only in that cycle and the
//   held copy otherwise, so rdata holds until the next read whatever the macros drive
//   during writes and idle cycles.
// Handshakes: none. Elaborated only by wh_ram_1p under WH_ASAP7; the macros are black
//   boxes whose Liberty and LEF views the flow reads.
// Reset: none; the read tracking register is defined from the first clock on.
module wh_ram_1p_macro #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 512,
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

  import wh_ram_macro_pkg::*;

  localparam ram_1p_macro_e MACRO = ram_1p_select(WIDTH, DEPTH);
  localparam macro_shape_t SHAPE = ram_1p_shape(MACRO);
  localparam int unsigned MACRO_WIDTH = SHAPE.width;
  localparam int unsigned MACRO_DEPTH = SHAPE.depth;
  localparam int unsigned MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = tiles(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = tiles(WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILED_WIDTH = COLS * MACRO_WIDTH;
  // Address zero-extended to cover the row select and the macro address
  localparam int unsigned WIDE_ADDR_BITS = ROW_BITS + MACRO_ADDR_BITS;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
`ifndef WH_ASAP7
  $fatal(1, "wh_ram_1p_macro: only for WH_ASAP7 builds");
`endif
  if (DEPTH < 2) begin : g_check_depth
    $fatal(1, "wh_ram_1p_macro: DEPTH must be at least 2");
  end
  if (MACRO_DEPTH != 2 ** MACRO_ADDR_BITS) begin : g_check_macro_depth
    $fatal(1, "wh_ram_1p_macro: macro depth must be a power of two");
  end

  logic [WIDE_ADDR_BITS-1:0] wide_addr;
  logic [ROW_BITS-1:0] row;
  logic [MACRO_ADDR_BITS-1:0] macro_addr;
  logic [TILED_WIDTH-1:0] tiled_wdata;
  logic [TILED_WIDTH-1:0] row_rdata[ROWS];
  // Output of the row of the last read; the bits above WIDTH are the zero padding of the
  // last column and are not used
  logic [TILED_WIDTH-1:0] rdata_with_unused_pad;
  logic read_q;  // a read was made in the previous cycle
  logic [ROW_BITS-1:0] read_row_q;
  logic [WIDTH-1:0] hold_q;

  assign wide_addr   = {{(WIDE_ADDR_BITS - ADDR_BITS) {1'b0}}, addr};
  assign row         = wide_addr[WIDE_ADDR_BITS-1:MACRO_ADDR_BITS];
  assign macro_addr  = wide_addr[MACRO_ADDR_BITS-1:0];
  assign tiled_wdata = {{(TILED_WIDTH - WIDTH) {1'b0}}, wdata};

  // ---------------------------------------------------------------------------
  // Macro tiles
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam logic [ROW_BITS-1:0] ROW_INDEX = ROW_BITS'(r);
    logic row_ce;
    assign row_ce = req && (row == ROW_INDEX);

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] tile_wdata;
      logic [MACRO_WIDTH-1:0] tile_rdata;
      assign tile_wdata = tiled_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

      case (MACRO)
        FAKERAM7_256X256: begin : g_fakeram7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_64X256: begin : g_fakeram7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_2048X39: begin : g_fakeram7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_256X32: begin : g_fakeram7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_256X34: begin : g_fakeram7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_128X64: begin : g_fakeram7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_64X21: begin : g_fakeram7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_64X25: begin : g_fakeram7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM7_64X28: begin : g_fakeram7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_256X128: begin : g_fakeram_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_256X64: begin : g_fakeram_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_512X8: begin : g_fakeram_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_32X46: begin : g_fakeram_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_64X20: begin : g_fakeram_64x20
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        FAKERAM_64X22: begin : g_fakeram_64x22
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
        default:
        begin : g_unknown_macro
          $fatal(1, "wh_ram_1p_macro: no instance for the selected macro");
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: row of the last read, then the hold register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    read_q <= req && !we;
    if (req && !we) begin
      read_row_q <= row;
    end
  end

  assign rdata_with_unused_pad = row_rdata[read_row_q];

  always_ff @(posedge clk) begin
    if (read_q) begin
      hold_q <= rdata_with_unused_pad[WIDTH-1:0];
    end
  end

  assign rdata = read_q ? rdata_with_unused_pad[WIDTH-1:0] : hold_q;


endmodule
