// wh_ras: return address stack of the BPU.
//
// Function: ENTRIES return addresses in a circular array with a top pointer. push moves
//   the pointer up and writes the address there; pop moves it down; top is the entry at
//   the pointer. Overflow overwrites the oldest entry, underflow wraps. restore loads a
//   checkpointed pointer (a redirect), optionally followed by a write at that pointer
//   (the call that resolved the redirect). restore wins over push and pop.
// Latency: top is combinational from the registered pointer; updates take effect in the
//   next cycle.
// Handshakes: none.
// Reset: the pointer; the entries are not reset (a hint).
module wh_ras #(
  parameter int unsigned ENTRIES = 16,
  // Derived widths, not to be overridden
  localparam int unsigned PTR_BITS = $clog2(ENTRIES)
) (
  // Clock and synchronous reset
  input  logic                              clk,
  input  logic                              rst_n,
  // Prediction (BP1)
  output wh_core_pkg::vaddr_t               top,
  output wh_frontend_pkg::ras_ptr_t         ptr,
  input  logic                              push,
  input  wh_core_pkg::vaddr_t               push_addr,
  input  logic                              pop,
  // Repair
  input  logic                              restore,
  input  wh_frontend_pkg::ras_ptr_t         restore_ckpt_ptr,
  input  wh_core_pkg::vaddr_t               restore_ckpt_top,
  input  wh_frontend_pkg::ras_ptr_t         restore_ptr,
  input  logic                              restore_push,
  input  wh_core_pkg::vaddr_t               restore_addr
);

  import wh_core_pkg::*;
  import wh_frontend_pkg::*;

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (ENTRIES < 2 || ENTRIES > MAX_RAS_ENTRIES || ENTRIES != (32'd1 << PTR_BITS))
  begin : g_check_entries
    $fatal(1, "wh_ras: ENTRIES must be a power of two from 2 to 16");
  end

  vaddr_t stack_q[ENTRIES];
  logic [PTR_BITS-1:0] ptr_q;
  logic [PTR_BITS-1:0] ptr_d;
  logic write_en;
  logic [PTR_BITS-1:0] write_ptr;
  vaddr_t write_addr;

  assign top = stack_q[ptr_q];
  always_comb begin : p_ptr_out
    ptr = '0;
    ptr[PTR_BITS-1:0] = ptr_q;
  end

  always_comb begin : p_ptr
    ptr_d = ptr_q;
    if (restore) begin
      ptr_d = restore_ptr[PTR_BITS-1:0];
    end else if (push) begin
      ptr_d = ptr_q + 1'b1;
    end else if (pop) begin
      ptr_d = ptr_q - 1'b1;
    end
  end

  assign write_en = restore ? restore_push : push;
  assign write_ptr = ptr_d;
  assign write_addr = restore ? restore_addr : push_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else begin
      ptr_q <= ptr_d;
    end
  end

  // The push of a repaired call goes to the entry above the checkpointed one, so the two
  // writes of a restore never meet (ENTRIES >= 2); the push is written last
  always_ff @(posedge clk) begin
    if (restore) begin
      stack_q[restore_ckpt_ptr[PTR_BITS-1:0]] <= restore_ckpt_top;
    end
    if (write_en) begin
      stack_q[write_ptr] <= write_addr;
    end
  end

endmodule
