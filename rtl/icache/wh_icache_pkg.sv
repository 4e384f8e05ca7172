// wh_icache_pkg: constants, states and geometry functions of the L1 instruction cache.
//
// The cache is virtually indexed and physically tagged, with 64-byte lines read as
// 16-byte fetch blocks from four word-skewed data banks (see the I-cache chapter of the
// microarchitecture document). No logic.
package wh_icache_pkg;

  import wh_core_pkg::*;

  // Data banks: one per fetch block of a line
  localparam int unsigned BANKS = LINE_BYTES / FETCH_BYTES;
  localparam int unsigned BANK_BITS = $clog2(BANKS);
  localparam int unsigned LINE_OFFSET_BITS = $clog2(LINE_BYTES);
  localparam int unsigned BLOCK_OFFSET_BITS = $clog2(FETCH_BYTES);
  // The untranslated page offset: index bits below it are physical bits
  localparam int unsigned PAGE_BITS = 12;
  // In-page line number bits (paddr[11:6] equals vaddr[11:6])
  localparam int unsigned PAGE_LINE_BITS = PAGE_BITS - LINE_OFFSET_BITS;

  // Bus ids of the two line buffers on wh_mem_if
  localparam int unsigned REFILL_ID = 0;
  localparam int unsigned PREFETCH_ID = 1;

  // Refill engine
  typedef enum logic [1:0] {
    RF_IDLE,
    RF_REQ,      // line read request waiting for rd_req_ready
    RF_DATA,     // collecting beats into the refill buffer
    RF_INSTALL   // writing the line into the arrays this cycle
  } refill_state_e;

  // Next-line prefetch engine
  typedef enum logic [2:0] {
    PF_IDLE,
    PF_PROBE,    // tag lookup of the candidate line pending or in flight
    PF_REQ,      // line read request waiting for rd_req_ready
    PF_DATA,     // collecting beats into the prefetch buffer
    PF_DONE      // buffer full (error flag kept) until claimed or replaced
  } prefetch_state_e;

  // Lowest physical address bit of the tag for a cache with 2**set_bits sets
  function automatic int unsigned tag_lsb(int unsigned set_bits);
    return (LINE_OFFSET_BITS + set_bits < PAGE_BITS) ? LINE_OFFSET_BITS + set_bits : PAGE_BITS;
  endfunction

endpackage
