// wh_ram_1r1w_macro: WIDTH x DEPTH one-read one-write RAM tiled from one ASAP7
// register-file macro.
//
// Function: wh_ram_macro_pkg::ram_1r1w_select chooses the macro; ROWS macros deep and
//   COLS macros wide cover the array. The high bits of each address select a row: only
//   the row of rd_addr is read-enabled and only the row of wr_addr is write-enabled. Both
//   macro clocks are clk. The write mask is tied all-ones, since the wrapper has none;
//   unused data bits of the last column are written as zeros.
// Latency: read data one cycle after a read, as for wh_ram_1r1w. The row of the last
//   read is registered to select the output, and a hold register keeps rd_data until the
//   next read whatever the macros drive in other cycles. A read of the address written
//   in the same cycle returns the macro's read-before-write result, as assumed by
//   wh_ram_1r1w.
// Handshakes: none. Elaborated only by wh_ram_1r1w under WH_ASAP7; the macros are black
//   boxes whose Liberty and LEF views the flow reads.
// Reset: none; the read tracking register is defined from the first clock on.
module wh_ram_1r1w_macro #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 128,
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

  import wh_ram_macro_pkg::*;

  localparam ram_1r1w_macro_e MACRO = ram_1r1w_select(WIDTH, DEPTH);
  localparam macro_shape_t SHAPE = ram_1r1w_shape(MACRO);
  localparam int unsigned MACRO_WIDTH = SHAPE.width;
  localparam int unsigned MACRO_DEPTH = SHAPE.depth;
  localparam int unsigned MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = tiles(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = tiles(WIDTH, MACRO_WIDTH);
  localparam int unsigned ROW_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned TILED_WIDTH = COLS * MACRO_WIDTH;
  // Addresses zero-extended to cover the row select and the macro address
  localparam int unsigned WIDE_ADDR_BITS = ROW_BITS + MACRO_ADDR_BITS;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
`ifndef WH_ASAP7
  $fatal(1, "wh_ram_1r1w_macro: only for WH_ASAP7 builds");
`endif
  if (DEPTH < 2) begin : g_check_depth
    $fatal(1, "wh_ram_1r1w_macro: DEPTH must be at least 2");
  end
  if (MACRO_DEPTH != 2 ** MACRO_ADDR_BITS) begin : g_check_macro_depth
    $fatal(1, "wh_ram_1r1w_macro: macro depth must be a power of two");
  end

  logic [WIDE_ADDR_BITS-1:0] rd_wide_addr;
  logic [WIDE_ADDR_BITS-1:0] wr_wide_addr;
  logic [ROW_BITS-1:0] rd_row;
  logic [ROW_BITS-1:0] wr_row;
  logic [MACRO_ADDR_BITS-1:0] rd_macro_addr;
  logic [MACRO_ADDR_BITS-1:0] wr_macro_addr;
  logic [TILED_WIDTH-1:0] tiled_wdata;
  logic [TILED_WIDTH-1:0] row_rdata[ROWS];
  // Output of the row of the last read; the bits above WIDTH are the zero padding of the
  // last column and are not used
  logic [TILED_WIDTH-1:0] rdata_with_unused_pad;
  logic read_q;  // a read was made in the previous cycle
  logic [ROW_BITS-1:0] read_row_q;
  logic [WIDTH-1:0] hold_q;

  assign rd_wide_addr  = {{(WIDE_ADDR_BITS - ADDR_BITS) {1'b0}}, rd_addr};
  assign wr_wide_addr  = {{(WIDE_ADDR_BITS - ADDR_BITS) {1'b0}}, wr_addr};
  assign rd_row        = rd_wide_addr[WIDE_ADDR_BITS-1:MACRO_ADDR_BITS];
  assign wr_row        = wr_wide_addr[WIDE_ADDR_BITS-1:MACRO_ADDR_BITS];
  assign rd_macro_addr = rd_wide_addr[MACRO_ADDR_BITS-1:0];
  assign wr_macro_addr = wr_wide_addr[MACRO_ADDR_BITS-1:0];
  assign tiled_wdata   = {{(TILED_WIDTH - WIDTH) {1'b0}}, wr_data};

  // ---------------------------------------------------------------------------
  // Macro tiles
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam logic [ROW_BITS-1:0] ROW_INDEX = ROW_BITS'(r);
    logic row_ren;
    logic row_wen;
    assign row_ren = rd_en && (rd_row == ROW_INDEX);
    assign row_wen = wr_en && (wr_row == ROW_INDEX);

    for (genvar c = 0; c < COLS; c++) begin : g_col
      logic [MACRO_WIDTH-1:0] tile_wdata;
      logic [MACRO_WIDTH-1:0] tile_rdata;
      assign tile_wdata = tiled_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
      assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

      case (MACRO)
        FAKEREGFILE_128X64: begin : g_fakeregfile_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        FAKEREGFILE_64X64: begin : g_fakeregfile_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        FAKEREGFILE_32X46: begin : g_fakeregfile_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (rd_macro_addr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_wen),
              .waddr_in (wr_macro_addr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
        default:
        begin : g_unknown_macro
          $fatal(1, "wh_ram_1r1w_macro: no instance for the selected macro");
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: row of the last read, then the hold register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    read_q <= rd_en;
    if (rd_en) begin
      read_row_q <= rd_row;
    end
  end

  assign rdata_with_unused_pad = row_rdata[read_row_q];

  always_ff @(posedge clk) begin
    if (read_q) begin
      hold_q <= rdata_with_unused_pad[WIDTH-1:0];
    end
  end

  assign rd_data = read_q ? rdata_with_unused_pad[WIDTH-1:0] : hold_q;


endmodule
