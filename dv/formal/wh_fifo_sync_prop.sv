// wh_fifo_sync_prop: formal properties of wh_fifo_sync (SymbiYosys, wh_fifo_sync.sby).
//
// Instantiates the cell with free inputs: the sender need not hold its push, so the
// properties hold for any sender. Reset is asserted in the first cycle and is free
// afterwards (reset under traffic). Each property is one clocked expression, the form the
// formal flow takes; values of the previous cycle are kept in registers of this wrapper
// instead of $past. The same property is a concurrent assertion of wh_fifo_sync_chk,
// under the same name:
//   a_pop_stable      a waiting pop keeps pop_valid and pop_data (no flush)
//   a_count_range     count never exceeds DEPTH
//   a_push_ready_full push_ready is low exactly when full (no push into a full FIFO)
//   a_pop_valid_empty pop_valid is high exactly when not empty (no pop from an empty one)
//   a_count_next      count follows the accepted pushes and pops (no flush)
//   a_flush_empty     empty after a flush
//   a_reset_empty     empty after reset
//   a_tracked_held    a tracked beat stays held until it is popped
//   a_data_order      a tracked beat reaches the head, with its data, once the beats held
//                     before it have been popped
// One beat is tracked, chosen by the free input track, so the proof covers every beat;
// the checker tracks every beat held with DEPTH trackers of the same kind.
module wh_fifo_sync_prop #(
  parameter int unsigned WIDTH = 2,
  parameter int unsigned DEPTH = 3,
  localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
  // Clock and synchronous reset
  input logic             clk,
  input logic             rst_n,
  // Free inputs of the cell
  input logic             flush,
  input logic             push_valid,
  input logic [WIDTH-1:0] push_data,
  input logic             pop_ready,
  // Track the beat pushed in this cycle
  input logic             track
);

  localparam logic [COUNT_BITS-1:0] FULL_COUNT = COUNT_BITS'(DEPTH);

  logic                  push_ready;
  logic                  pop_valid;
  logic [     WIDTH-1:0] pop_data;
  logic [COUNT_BITS-1:0] count;
  logic                  push_fire;  // handshake, as the checker counts it
  logic                  push_taken;  // beat stored: handshake without flush
  logic                  pop_fire;
  // The formal harness needs one initial value to put reset in the first cycle
  /* verilator lint_off PROCASSINIT */
  logic                  first_q = 1'b1;  // first cycle of the proof
  /* verilator lint_on PROCASSINIT */

  wh_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  m_reset_first :
  assume property (@(posedge clk) !first_q || !rst_n);

  assign push_fire  = push_valid && push_ready;
  assign push_taken = push_fire && !flush;
  assign pop_fire   = pop_valid && pop_ready;

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                  past_q;  // reset was released in the previous cycle
  logic                  rst_n_q;
  logic                  flush_q;
  logic                  pop_wait_q;  // a pop waited in the previous cycle
  logic [     WIDTH-1:0] pop_data_q;
  logic [COUNT_BITS+1:0] count_next_q;  // count - pop + push of the previous cycle

  always_ff @(posedge clk) begin
    past_q       <= rst_n;
    rst_n_q      <= rst_n;
    flush_q      <= flush;
    pop_wait_q   <= pop_valid && !pop_ready && !flush;
    pop_data_q   <= pop_data;
    count_next_q <= (COUNT_BITS + 2)'(count) + (COUNT_BITS + 2)'(push_fire) -
        (COUNT_BITS + 2)'(pop_fire);
  end

  a_pop_stable :
  assert property (@(posedge clk)
      !rst_n || !past_q || !pop_wait_q || (pop_valid && pop_data == pop_data_q));

  // count can hold values above DEPTH only when DEPTH is not 2**COUNT_BITS - 1
  if (DEPTH < 2 ** COUNT_BITS - 1) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) !rst_n || count <= FULL_COUNT);
  end

  a_push_ready_full :
  assert property (@(posedge clk) !rst_n || push_ready == (count != FULL_COUNT));

  a_pop_valid_empty :
  assert property (@(posedge clk) !rst_n || pop_valid == (count != '0));

  a_count_next :
  assert property (@(posedge clk)
      !rst_n || !past_q || flush_q || (COUNT_BITS + 2)'(count) == count_next_q);

  a_flush_empty :
  assert property (@(posedge clk) !rst_n || !past_q || !flush_q || count == '0);

  a_reset_empty :
  assert property (@(posedge clk) !rst_n || rst_n_q || count == '0);

  // ---------------------------------------------------------------------------
  // Tracked beat: the beats held before it, counted down by the pops
  // ---------------------------------------------------------------------------
  logic                  tracking_q;
  logic [     WIDTH-1:0] track_data_q;
  logic [COUNT_BITS-1:0] ahead_q;  // beats held before the tracked one

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop_fire && ahead_q == '0) begin
        tracking_q <= 1'b0;
      end
    end else if (push_taken && track) begin
      tracking_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tracking_q) begin
      if (pop_fire && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (push_taken && track) begin
      track_data_q <= push_data;
      ahead_q      <= count - COUNT_BITS'(pop_fire);
    end
  end

  a_tracked_held :
  assert property (@(posedge clk) !rst_n || !tracking_q || ahead_q < count);

  a_data_order :
  assert property (@(posedge clk)
      !rst_n || !tracking_q || ahead_q != '0 || (pop_valid && pop_data == track_data_q));

endmodule
