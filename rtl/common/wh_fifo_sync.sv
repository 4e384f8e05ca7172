// wh_fifo_sync: synchronous first-word-fall-through FIFO of any depth.
//
// Function: DEPTH entries of WIDTH bits in a flop array with wrapping read and write
//   pointers (DEPTH need not be a power of two). The head entry is presented on pop_data
//   while pop_valid is high.
// Latency: a beat pushed in cycle t is visible at the pop side in cycle t+1.
// Handshakes: valid/ready on both sides. push_ready is high when the FIFO is not full and
//   does not depend on pop_ready: a full FIFO does not accept a push in the cycle it is
//   popped. pop_valid is high when the FIFO is not empty. count gives the entries held.
// flush empties the FIFO in one cycle; a push in the same cycle is dropped, and a pop in
//   the same cycle takes the head beat that was presented.
// Reset: pointers and count are reset; the storage array is not.
module wh_fifo_sync #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  // Derived widths, not to be overridden
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
  // Clock and synchronous reset
  input  logic                  clk,
  input  logic                  rst_n,
  // Clear all entries
  input  logic                  flush,
  // Push side
  input  logic                  push_valid,
  output logic                  push_ready,
  input  logic [     WIDTH-1:0] push_data,
  // Pop side
  output logic                  pop_valid,
  input  logic                  pop_ready,
  output logic [     WIDTH-1:0] pop_data,
  // Occupancy
  output logic [COUNT_BITS-1:0] count
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 1) begin : g_check_width
    $fatal(1, "wh_fifo_sync: WIDTH must be at least 1");
  end
  if (DEPTH < 1) begin : g_check_depth
    $fatal(1, "wh_fifo_sync: DEPTH must be at least 1");
  end

  localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_BITS-1:0] LAST_PTR = PTR_BITS'(DEPTH - 1);
  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  logic [   WIDTH-1:0] mem_q     [DEPTH];
  logic [PTR_BITS-1:0] wr_ptr_q;
  logic [PTR_BITS-1:0] wr_ptr_d;
  logic [PTR_BITS-1:0] rd_ptr_q;
  logic [PTR_BITS-1:0] rd_ptr_d;
  logic [COUNT_BITS-1:0] count_q;
  logic [COUNT_BITS-1:0] count_d;
  logic push_fire;
  logic pop_fire;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  assign push_ready = (count_q != FULL_COUNT);
  assign pop_valid  = (count_q != '0);
  assign push_fire  = push_valid && push_ready && !flush;
  assign pop_fire   = pop_valid && pop_ready;
  assign pop_data   = mem_q[rd_ptr_q];
  assign count      = count_q;

  // ---------------------------------------------------------------------------
  // Next-state logic: pointers wrap at DEPTH-1 without a modulo
  // ---------------------------------------------------------------------------
  always_comb begin : p_wr_ptr
    wr_ptr_d = wr_ptr_q;
    if (flush) begin
      wr_ptr_d = '0;
    end else if (push_fire) begin
      wr_ptr_d = (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_comb begin : p_rd_ptr
    rd_ptr_d = rd_ptr_q;
    if (flush) begin
      rd_ptr_d = '0;
    end else if (pop_fire) begin
      rd_ptr_d = (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_comb begin : p_count
    count_d = count_q;
    if (flush) begin
      count_d = '0;
    end else if (push_fire && !pop_fire) begin
      count_d = count_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage: written only on an accepted push, never reset
  always_ff @(posedge clk) begin
    if (push_fire) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

endmodule
