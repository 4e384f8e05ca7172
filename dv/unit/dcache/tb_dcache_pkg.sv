// tb_dcache_pkg: address map and reference functions of the D-cache unit bench.
//
// Physical map: a cacheable footprint of FP_PAGES pages of which only the first
// FP_LINES lines of each page are used, so that every used line maps to one of FP_LINES
// sets in both configurations and the sets overflow their ways (evictions, dirty
// write-backs); a page of lines whose reads fail (three error kinds, see tb_axi_mem_pkg);
// a page of lines that read correctly but whose write-backs fail; a page-table page for
// the walker port; an I/O window and the DECERR hole for uncached accesses; a streaming
// window of fresh lines. Virtual addresses keep the page offset and move the page, as a
// translation does. The AMO function is written from the A extension's definitions.
package tb_dcache_pkg;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  localparam paddr_t MEM_BASE = 40'h00_8000_0000;
  localparam int unsigned FP_PAGES = 16;
  localparam int unsigned FP_LINES = 8;
  localparam int unsigned HOT_PAGES = 3;
  localparam paddr_t RD_ERR_PAGE = 40'h00_8010_0000;
  localparam paddr_t WR_ERR_PAGE = 40'h00_8020_0000;
  localparam paddr_t PTE_PAGE = 40'h00_8030_0000;
  localparam int unsigned PTE_DWORDS = 64;
  localparam paddr_t STREAM_BASE = 40'h00_8100_0000;
  localparam paddr_t IO_BASE = 40'h00_1000_0000;
  localparam int unsigned IO_BYTES = 1024;
  localparam paddr_t IO_ERR_BASE = 40'h00_4000_0000;  // inside tb_axi_mem_pkg's DECERR hole

  typedef enum int unsigned {
    AREA_FOOTPRINT,
    AREA_RD_ERR,
    AREA_WR_ERR,
    AREA_PTE,
    AREA_STREAM,
    AREA_IO,
    AREA_IO_ERR,
    AREA_OTHER
  } area_e;

  function automatic area_e area_of(paddr_t pa);
    if (pa >= RD_ERR_PAGE && pa < RD_ERR_PAGE + 4096) return AREA_RD_ERR;
    if (pa >= WR_ERR_PAGE && pa < WR_ERR_PAGE + 4096) return AREA_WR_ERR;
    if (pa >= PTE_PAGE && pa < PTE_PAGE + 4096) return AREA_PTE;
    if (pa >= STREAM_BASE && pa < STREAM_BASE + 40'h10_0000) return AREA_STREAM;
    if (pa >= MEM_BASE && pa < MEM_BASE + paddr_t'(FP_PAGES * 4096)) return AREA_FOOTPRINT;
    if (pa >= IO_BASE && pa < IO_BASE + paddr_t'(IO_BYTES)) return AREA_IO;
    if (pa >= IO_ERR_BASE && pa < IO_ERR_BASE + 40'h1_0000) return AREA_IO_ERR;
    return AREA_OTHER;
  endfunction

  // Virtual address of a physical one: same page offset, another page
  function automatic vaddr_t va_of(paddr_t pa);
    logic [27:0] ppn;
    ppn = pa[39:12];
    return {24'h0, ppn ^ 28'h00A_5C3, pa[11:0]};
  endfunction

  // Byte mask of an access of 2**size bytes at pa, in the lanes of its doubleword
  function automatic logic [7:0] size_mask(paddr_t pa, int unsigned size);
    return 8'(((32'(1) << (1 << size)) - 1) << pa[2:0]);
  endfunction

  function automatic xlen_t merge64(xlen_t old, xlen_t data, logic [7:0] mask);
    xlen_t v;
    v = old;
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) v[i*8+:8] = data[i*8+:8];
    end
    return v;
  endfunction

  // New doubleword of an AMO (or SC) of size W or D at pa, from the old doubleword and the
  // operand in its lanes
  function automatic xlen_t amo_new(mem_op_e op, mem_size_e size, paddr_t pa, xlen_t old,
                                    xlen_t wdata);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    bit word;
    word = (size == MEM_SIZE_W);
    if (word) begin
      a = {{32{old[pa[2]*32+31]}}, old[pa[2]*32+:32]};
      b = {{32{wdata[pa[2]*32+31]}}, wdata[pa[2]*32+:32]};
    end else begin
      a = old;
      b = wdata;
    end
    case (op)
      MEM_SC, MEM_AMO_SWAP: r = b;
      MEM_AMO_ADD: r = a + b;
      MEM_AMO_XOR: r = a ^ b;
      MEM_AMO_AND: r = a & b;
      MEM_AMO_OR: r = a | b;
      MEM_AMO_MIN: r = ($signed(a) < $signed(b)) ? a : b;
      MEM_AMO_MAX: r = ($signed(a) > $signed(b)) ? a : b;
      MEM_AMO_MINU: r = (word ? (a[31:0] < b[31:0]) : (a < b)) ? a : b;
      MEM_AMO_MAXU: r = (word ? (a[31:0] > b[31:0]) : (a > b)) ? a : b;
      default: r = a;  // LR
    endcase
    if (word) return merge64(old, {r[31:0], r[31:0]}, size_mask(pa, 2));
    return r;
  endfunction

endpackage
