// tb_lsu_pkg: address map, expected-result functions and the memory model of the LSU bench.
//
// Virtual pages of the bench (4 KiB each from VA_BASE), their physical pages and purpose:
//   0 -> 0x80000000 cacheable; 1 -> 0x80000000 as well (two virtual pages on one physical
//   page); 2 -> 0x80001000 (the same page offsets on another physical page); 3 -> 0x10000000
//   I/O; 4 -> page fault; 5 -> 0x80002000 cacheable, every access a bus error (loads and
//   AMOs only); 6 -> 0x10001000 I/O, every access a bus error.
// Expected values are computed here from the specification (the load-store unit chapter
// and the reference model's LR/SC rules), never from the design.
package tb_lsu_pkg;

  import wh_isa_pkg::*;
  import wh_core_pkg::*;

  `include "tb_lsu_mem.svh"

  localparam longint unsigned VA_BASE = 64'h0000_0000_4000_0000;
  localparam int NUM_PAGES = 7;
  localparam int PAGE_IO = 3;
  localparam int PAGE_FAULT = 4;
  localparam int PAGE_ERR = 5;
  localparam int PAGE_IO_ERR = 6;

  typedef struct {
    bit fault;
    longint unsigned pa;
    bit io;
  } xlate_t;

  function automatic xlate_t translate(longint unsigned va);
    xlate_t r;
    int page;
    longint unsigned off;
    page = int'((va - VA_BASE) >> 12);
    off = va & 64'hFFF;
    r.fault = 1'b0;
    r.io = 1'b0;
    r.pa = 0;
    case (page)
      0, 1:        r.pa = 64'h8000_0000 + off;
      2:           r.pa = 64'h8000_1000 + off;
      PAGE_IO:     r.pa = 64'h1000_0000 + off;
      PAGE_ERR:    r.pa = 64'h8000_2000 + off;
      PAGE_IO_ERR: r.pa = 64'h1000_1000 + off;
      default:     r.fault = 1'b1;
    endcase
    r.io = !r.fault && (r.pa < 64'h8000_0000);
    return r;
  endfunction

  function automatic bit is_err_pa(longint unsigned pa);
    return (pa >= 64'h8000_2000 && pa < 64'h8000_3000) ||
        (pa >= 64'h1000_1000 && pa < 64'h1000_2000);
  endfunction

  function automatic int size_bytes(mem_size_e s);
    return 1 << int'(s);
  endfunction

  function automatic bit misaligned(longint unsigned va, mem_size_e s);
    return (va & longint'(unsigned'(size_bytes(s) - 1))) != 0;
  endfunction

  function automatic byte unsigned size_mask(longint unsigned va, mem_size_e s);
    return byte'(((1 << size_bytes(s)) - 1) << (va & 7));
  endfunction

  // Value of an access from the doubleword that holds it
  function automatic longint unsigned extract(longint unsigned dw, longint unsigned va,
                                              mem_size_e s, bit uns);
    longint unsigned v;
    int bits;
    bits = 8 * size_bytes(s);
    v = dw >> (8 * (va & 7));
    if (bits < 64) begin
      v &= (64'd1 << bits) - 1;
      if (!uns && v[bits-1]) v |= ~((64'd1 << bits) - 1);
    end
    return v;
  endfunction

  function automatic longint unsigned sext32(longint unsigned v);
    return {{32{v[31]}}, v[31:0]};
  endfunction

  // New memory value of an AMO (operands are the access-size values, sign-extended for W)
  function automatic longint unsigned amo_new(mem_op_e op, mem_size_e s, longint unsigned old,
                                              longint unsigned rs2);
    longint signed a;
    longint signed b;
    longint unsigned ua;
    longint unsigned ub;
    if (s == MEM_SIZE_W) begin
      a = longint'(sext32(old));
      b = longint'(sext32(rs2));
      ua = {32'd0, old[31:0]};
      ub = {32'd0, rs2[31:0]};
    end else begin
      a = longint'(old);
      b = longint'(rs2);
      ua = old;
      ub = rs2;
    end
    case (op)
      MEM_AMO_SWAP: return rs2;
      MEM_AMO_ADD:  return old + rs2;
      MEM_AMO_XOR:  return old ^ rs2;
      MEM_AMO_AND:  return old & rs2;
      MEM_AMO_OR:   return old | rs2;
      MEM_AMO_MIN:  return (a < b) ? old : rs2;
      MEM_AMO_MAX:  return (a > b) ? old : rs2;
      MEM_AMO_MINU: return (ua < ub) ? old : rs2;
      MEM_AMO_MAXU: return (ua > ub) ? old : rs2;
      default:      return old;
    endcase
  endfunction

  // Bench instruction kinds
  typedef enum int {
    K_NOP,
    K_BRANCH,
    K_LOAD,
    K_STORE,
    K_AMO,
    K_FENCE
  } kind_e;

endpackage
