// wh_dcache_head_if: accesses the LSU performs only at the ROB head.
//
// AMOs, LR, SC (after the LSU's reservation check; a failing SC is not sent) on cacheable
// lines, and uncached loads and stores to the I/O region (io set: a single AXI beat with
// byte strobes, no allocation). One request at a time: req_valid && req_ready, then
// resp_valid with resp_rdata (the old value for AMOs, the loaded value) or resp_err for
// SLVERR/DECERR. An uncached store responds after its AXI write response. An SC answers
// resp_rdata 0 when it wrote, 1 when it failed in the cache (its line was evicted since the
// LR). evict_valid pulses with the line address evict_line whenever a valid line leaves the
// cache (replaced by a refill); the LSU clears a reservation on that line. After an LR hit
// the cache keeps its line for a bounded window (D-cache chapter, "Reservation").
interface wh_dcache_head_if;
  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  logic req_valid;
  logic req_ready;
  mem_op_e req_op;
  mem_size_e req_size;
  paddr_t req_paddr;
  xlen_t req_wdata;
  logic req_io;
  logic resp_valid;
  xlen_t resp_rdata;
  logic resp_err;
  logic evict_valid;
  line_addr_t evict_line;

  modport lsu(
      output req_valid, req_op, req_size, req_paddr, req_wdata, req_io,
      input req_ready, resp_valid, resp_rdata, resp_err, evict_valid, evict_line
  );
  modport dcache(
      input req_valid, req_op, req_size, req_paddr, req_wdata, req_io,
      output req_ready, resp_valid, resp_rdata, resp_err, evict_valid, evict_line
  );
endinterface
