// wh_ibuf: instruction buffer between the aligner (IF2) and decode (ID).
//
// Function: ENTRIES fetch slots in a circular buffer. The aligner writes up to eight
//   instructions a cycle at the tail, in program order; decode sees the oldest WIDTH on
//   wh_fetch_if (slot i valid when more than i are held) and takes all valid slots when
//   ready is high. A flush or kill empties the buffer in its cycle and holds every valid
//   low in that cycle.
// Latency: an instruction written in cycle c is offered to decode in c+1.
// Handshakes: the aligner writes only what free_o allows; decode's ready does not depend
//   on valid (wh_fetch_if).
module wh_ibuf #(
  parameter int unsigned ENTRIES = 16,
  parameter int unsigned WIDTH = 4
) (
  // Clock and synchronous reset
  input  logic                          clk,
  input  logic                          rst_n,
  // Flush or kill of this cycle
  input  logic                          flush_i,
  // Aligner write
  input  logic               [     3:0] wr_count_i,
  input  wh_core_pkg::fetch_slot_t      wr_slot_i  [wh_core_pkg::FETCH_PARCELS],
  output logic               [     4:0] free_o,
  // Decode
  wh_fetch_if.frontend                  fetch_o
);

  import wh_core_pkg::*;

  localparam int unsigned IDX_BITS = $clog2(ENTRIES);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (ENTRIES < FETCH_PARCELS || ENTRIES > 16 || ENTRIES != (32'd1 << IDX_BITS))
  begin : g_check_entries
    $fatal(1, "wh_ibuf: ENTRIES must be 8 or 16");
  end
  if (WIDTH < 1 || WIDTH > ENTRIES) begin : g_check_width
    $fatal(1, "wh_ibuf: WIDTH must be from 1 to ENTRIES");
  end

  fetch_slot_t mem_q[ENTRIES];
  logic [IDX_BITS-1:0] head_q;
  logic [IDX_BITS-1:0] tail_q;
  // Occupancy, always 5 bits (up to 16 entries)
  logic [4:0] count_q;
  logic [4:0] pop_count;
  logic [4:0] count_d;
  logic [4:0] wr_count;
  logic do_write;

  assign wr_count = {1'b0, wr_count_i};
  assign free_o = 5'(ENTRIES) - count_q;
  assign do_write = !flush_i && wr_count_i != '0;

  // ---------------------------------------------------------------------------
  // Decode side
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < WIDTH; i++) begin : g_out
    assign fetch_o.valid[i] = !flush_i && (count_q > 5'(unsigned'(i)));
    assign fetch_o.slot[i] = mem_q[head_q+IDX_BITS'(unsigned'(i))];
  end

  always_comb begin : p_pop
    pop_count = '0;
    if (fetch_o.ready && !flush_i) begin
      pop_count = (count_q > 5'(WIDTH)) ? 5'(WIDTH) : count_q;
    end
  end

  always_comb begin : p_count
    count_d = count_q - pop_count;
    if (flush_i) begin
      count_d = '0;
    end else if (do_write) begin
      count_d = count_d + wr_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      count_q <= count_d;
      if (flush_i) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        head_q <= head_q + IDX_BITS'(pop_count);
        tail_q <= tail_q + (do_write ? IDX_BITS'(wr_count) : '0);
      end
    end
  end

  // Storage: entry tail + j takes write slot j for j below the write count
  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      logic [IDX_BITS-1:0] j;
      j = IDX_BITS'(e) - tail_q;
      if (do_write && int'(j) < int'(wr_count_i)) begin
        mem_q[e] <= wr_slot_i[j[$clog2(FETCH_PARCELS)-1:0]];
      end
    end
  end

endmodule
