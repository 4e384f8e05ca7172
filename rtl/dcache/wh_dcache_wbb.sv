// wh_dcache_wbb: write-back buffer and write channel of the L1 data cache.
//
// Function: NWB entries, each a dirty line (line address, set, way, 64 bytes) captured by
//   the sequencer in R2. Write requests (line, id = entry) are presented for the lowest
//   entry waiting, after the uncached store of the head port (single beat, id UNC_ID).
//   Every accepted request pushes its source into an order FIFO; the data channel sends
//   the beats of the FIFO head (4 beats of a line, or the uncached beat), so data follows
//   the request order and never leads its request. A write response frees its entry (an
//   error pulses wb_err_valid with the line) or answers the uncached store.
// Latency: a capture in t presents its request in t+1.
// Handshakes: wh_mem_if write request and data valid/ready; responses without ready.
module wh_dcache_wbb #(
  parameter int unsigned NWB = 4,
  parameter int unsigned SETS = 64,
  parameter int unsigned ID_BITS = 4,
  localparam int unsigned SET_BITS = $clog2(SETS),
  localparam int unsigned WAY_BITS = wh_dcache_pkg::BANK_BITS,
  localparam int unsigned SRC_BITS = $clog2(NWB + 1)
) (
  input  logic                       clk,
  input  logic                       rst_n,
  // Capture (sequencer R2)
  input  logic                       cap_valid,
  input  wh_core_pkg::line_addr_t    cap_line,
  input  logic [SET_BITS-1:0]        cap_set,
  input  logic [WAY_BITS-1:0]        cap_way,
  input  wh_dcache_pkg::bank_words_t cap_data,
  // Entries, for hazard checks
  output logic                       free_avail,
  output logic                       empty,
  output logic [NWB-1:0]             entry_valid,
  output wh_core_pkg::line_addr_t    entry_line[NWB],
  output logic [SET_BITS-1:0]        entry_set[NWB],
  output logic [WAY_BITS-1:0]        entry_way[NWB],
  output logic [NWB-1:0]             free_now,
  // Uncached store
  input  logic                       io_wr_valid,
  input  wh_core_pkg::paddr_t        io_wr_addr,
  input  logic [2:0]                 io_wr_size,
  input  wh_core_pkg::bus_data_t     io_wr_data,
  input  wh_core_pkg::bus_strb_t     io_wr_strb,
  output logic                       io_wr_take,
  output logic                       io_resp_valid,
  output logic                       io_resp_err,
  // Write channel of the bus port
  output logic                       wr_req_valid,
  input  logic                       wr_req_ready,
  output wh_core_pkg::paddr_t        wr_req_addr,
  output logic                       wr_req_line,
  output logic [2:0]                 wr_req_size,
  output logic [ID_BITS-1:0]         wr_req_id,
  output logic                       wr_data_valid,
  input  logic                       wr_data_ready,
  output wh_core_pkg::bus_data_t     wr_data,
  output wh_core_pkg::bus_strb_t     wr_strb,
  output logic                       wr_data_last,
  input  logic                       wr_resp_valid,
  input  logic [ID_BITS-1:0]         wr_resp_id,
  input  logic                       wr_resp_err,
  // Write-back error
  output logic                       wb_err_valid,
  output wh_core_pkg::line_addr_t    wb_err_line
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  localparam int unsigned ENTRY_BITS = (NWB > 1) ? $clog2(NWB) : 1;

  wbb_state_e state_q[NWB];
  line_addr_t line_q[NWB];
  logic [SET_BITS-1:0] set_q[NWB];
  logic [WAY_BITS-1:0] way_q[NWB];
  bank_words_t data_q[NWB];

  logic cap_found;
  logic [ENTRY_BITS-1:0] cap_idx;
  logic aw_found;
  logic [ENTRY_BITS-1:0] aw_idx;
  logic aw_io;
  logic aw_take;
  logic [ENTRY_BITS-1:0] aw_sel;
  logic aw_hold_q;
  logic aw_hold_io_q;
  logic [ENTRY_BITS-1:0] aw_hold_idx_q;
  logic order_push_ready;
  logic order_pop_valid;
  logic order_pop_ready;
  logic [SRC_BITS-1:0] order_head;
  logic head_io;
  logic [1:0] beat_q;
  bank_words_t head_line;
  logic resp_entry;

  // ---------------------------------------------------------------------------
  // Entry choice: lowest free (capture), lowest waiting (write request)
  // ---------------------------------------------------------------------------
  always_comb begin : p_pick
    cap_found = 1'b0;
    cap_idx = '0;
    aw_found = 1'b0;
    aw_idx = '0;
    for (int e = NWB - 1; e >= 0; e--) begin
      if (state_q[e] == W_FREE) begin
        cap_found = 1'b1;
        cap_idx = ENTRY_BITS'(e);
      end
      if (state_q[e] == W_AW) begin
        aw_found = 1'b1;
        aw_idx = ENTRY_BITS'(e);
      end
    end
  end

  assign free_avail = cap_found;

  always_comb begin : p_view
    empty = 1'b1;
    for (int unsigned e = 0; e < NWB; e++) begin
      entry_valid[e] = (state_q[e] != W_FREE);
      entry_line[e] = line_q[e];
      entry_set[e] = set_q[e];
      entry_way[e] = way_q[e];
      if (state_q[e] != W_FREE) empty = 1'b0;
      free_now[e] = wr_resp_valid && resp_entry && (wr_resp_id == ID_BITS'(e)) &&
          (state_q[e] == W_BUSY);
    end
  end

  // ---------------------------------------------------------------------------
  // Write requests: the uncached store first
  // ---------------------------------------------------------------------------
  // A request shown and not taken is shown again (valid/ready rule)
  assign aw_io = aw_hold_q ? aw_hold_io_q : io_wr_valid;
  assign aw_sel = aw_hold_q ? aw_hold_idx_q : aw_idx;
  assign wr_req_valid = (aw_io ? io_wr_valid : aw_found || aw_hold_q) && order_push_ready;
  assign wr_req_addr = aw_io ? io_wr_addr : {line_q[aw_sel], 6'b0};
  assign wr_req_line = !aw_io;
  assign wr_req_size = aw_io ? io_wr_size : SIZE_BEAT;
  assign wr_req_id = aw_io ? ID_BITS'(UNC_ID) : ID_BITS'(aw_sel);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_hold_q <= 1'b0;
      aw_hold_io_q <= 1'b0;
    end else begin
      aw_hold_q <= wr_req_valid && !wr_req_ready;
      aw_hold_io_q <= aw_io;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_req_valid) begin
      aw_hold_idx_q <= aw_sel;
    end
  end
  assign aw_take = wr_req_valid && wr_req_ready;
  assign io_wr_take = aw_take && aw_io;

  wh_fifo_sync #(
      .WIDTH(SRC_BITS),
      .DEPTH(NWB + 1)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_take),
      .push_ready(order_push_ready),
      .push_data (aw_io ? SRC_BITS'(NWB) : SRC_BITS'(aw_sel)),
      .pop_valid (order_pop_valid),
      .pop_ready (order_pop_ready),
      .pop_data  (order_head),
      .count     ()
  );

  // ---------------------------------------------------------------------------
  // Write data: beats of the oldest accepted request
  // ---------------------------------------------------------------------------
  assign head_io = (32'(order_head) == NWB);
  assign head_line = data_q[ENTRY_BITS'(order_head)];
  assign wr_data_valid = order_pop_valid;
  assign wr_data = head_io ? io_wr_data : {head_line[2*beat_q+1], head_line[2*beat_q]};
  assign wr_strb = head_io ? io_wr_strb : '1;
  assign wr_data_last = head_io || (beat_q == 2'd3);
  assign order_pop_ready = wr_data_ready && wr_data_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (wr_data_valid && wr_data_ready) begin
      beat_q <= wr_data_last ? 2'd0 : beat_q + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  assign resp_entry = (32'(wr_resp_id) < NWB);
  assign io_resp_valid = wr_resp_valid && (wr_resp_id == ID_BITS'(UNC_ID));
  assign io_resp_err = wr_resp_err;
  assign wb_err_valid = wr_resp_valid && resp_entry && wr_resp_err;
  assign wb_err_line = line_q[ENTRY_BITS'(wr_resp_id)];

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  for (genvar ge = 0; ge < NWB; ge++) begin : g_entry
    localparam logic [ENTRY_BITS-1:0] E = ENTRY_BITS'(unsigned'(ge));
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state_q[ge] <= W_FREE;
      end else begin
        case (state_q[ge])
          W_FREE: if (cap_valid && cap_idx == E) state_q[ge] <= W_AW;
          W_AW: if (aw_take && !aw_io && aw_sel == E) state_q[ge] <= W_BUSY;
          W_BUSY: if (free_now[ge]) state_q[ge] <= W_FREE;
          default: state_q[ge] <= W_FREE;
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (cap_valid && cap_idx == E && state_q[ge] == W_FREE) begin
        line_q[ge] <= cap_line;
        set_q[ge] <= cap_set;
        way_q[ge] <= cap_way;
        data_q[ge] <= cap_data;
      end
    end
  end

endmodule
