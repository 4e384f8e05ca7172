// wh_axi_wr_track: per-ID state of the AXI4 writes seen at one master port, to check the
// write responses of the slave.
//
// Function: an AW handshake marks its ID outstanding and queues the ID (W bursts follow AW
//   order); the handshake of a burst's last W beat marks the ID at the queue head as sent.
//   W may lead its AW at the port (AXI4 allows it): a burst completed before its AW is
//   counted and marks the next AW's ID as sent at once.
//   For the ID on b_id (the response on the B channel, or a write the master looks up),
//   b_known says that an AW of b_id is outstanding and b_sent that its last data beat has
//   been transferred; b_fire with both is the write's completion (the ID is freed), whether
//   by a response or by the master's own completion of a write the slave answered early.
//   A response without both is a protocol violation and changes nothing.
// Latency: state changes are visible in the cycle after the handshake.
// Handshakes: none (observer of the port's handshakes).
module wh_axi_wr_track #(
  parameter int unsigned ID_BITS = 4,
  // Writes whose data is not complete, at most (the master's write ID pool)
  parameter int unsigned DEPTH = 8
) (
  input  logic               clk,
  input  logic               rst_n,
  // Handshakes of the port
  input  logic               aw_fire,
  input  logic [ID_BITS-1:0] aw_id,
  input  logic               w_last_fire,
  input  logic               b_fire,
  input  logic [ID_BITS-1:0] b_id,
  // Check of the response on the B channel this cycle
  output logic               b_known,
  output logic               b_sent,
  output logic               b_ok
);

  localparam int unsigned NUM_IDS = 1 << ID_BITS;

  if (ID_BITS < 1 || ID_BITS > 8) begin : g_check_id_bits
    $fatal(1, "wh_axi_wr_track: ID_BITS must be 1 to 8");
  end
  if (DEPTH < 1) begin : g_check_depth
    $fatal(1, "wh_axi_wr_track: DEPTH must be at least 1");
  end

  logic [NUM_IDS-1:0] out_q;   // AW handshake done, no response yet
  logic [NUM_IDS-1:0] sent_q;  // last W beat transferred
  localparam int unsigned AHEAD_BITS = $clog2(DEPTH + 1);

  logic q_valid;
  logic [ID_BITS-1:0] q_head;
  logic q_push;
  logic q_pop;
  logic w_ahead_now;   // a burst completes with no AW waiting for data
  logic aw_sent_now;   // this AW's data has been transferred already (or now)
  logic [AHEAD_BITS-1:0] w_ahead_q;  // bursts completed before their AW

  assign w_ahead_now = w_last_fire && !q_valid;
  assign aw_sent_now = (w_ahead_q != '0) || w_ahead_now;
  assign q_push = aw_fire && !aw_sent_now;
  assign q_pop = w_last_fire && q_valid;

  // A write's data never leads its AW on the master's side, so the queue holds the IDs of
  // the writes still sending data, at most DEPTH of them
  wh_fifo_sync #(
      .WIDTH(ID_BITS),
      .DEPTH(DEPTH)
  ) u_id_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(q_push),
      .push_ready(),
      .push_data (aw_id),
      .pop_valid (q_valid),
      .pop_ready (q_pop),
      .pop_data  (q_head),
      .count     ()
  );

  assign b_known = out_q[b_id];
  assign b_sent = sent_q[b_id];
  assign b_ok = b_known && b_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_ahead_q <= '0;
    end else begin
      w_ahead_q <= w_ahead_q + AHEAD_BITS'(w_ahead_now) - AHEAD_BITS'(aw_fire && aw_sent_now);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_q <= '0;
      sent_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IDS; i++) begin
        if (b_fire && b_ok && b_id == ID_BITS'(i)) begin
          out_q[i] <= 1'b0;
          sent_q[i] <= 1'b0;
        end
        if (aw_fire && aw_id == ID_BITS'(i)) begin
          out_q[i] <= 1'b1;
          sent_q[i] <= aw_sent_now;
        end
        if (q_pop && q_head == ID_BITS'(i)) begin
          sent_q[i] <= 1'b1;
        end
      end
    end
  end

endmodule
