// wh_sync_handshake: multi-bit value crossing between unrelated clocks, four-phase
// request/acknowledge.
//
// Function: on src_valid && src_ready the source captures src_data into a holding
//   register and raises req. req crosses through wh_sync_2ff; on its rising edge the
//   destination copies the holding register into dst_data, pulses dst_valid and raises
//   ack, which crosses back. The source lowers req on ack, the destination lowers ack on
//   the low req, and the source is ready again when it sees ack low. The holding register
//   does not change from capture until ack has returned low, so its bits are stable
//   whenever the destination samples them and need no synchronizer.
// Latency: capture to dst_valid SYNC_STAGES+1 to SYNC_STAGES+2 dst_clk cycles; a full
//   transfer (src_ready low) takes two round trips through the synchronizers.
// Handshakes: valid/ready at the source; src_ready is high when no transfer is in
//   flight. dst_valid is a one-cycle pulse; dst_data holds the last value delivered and
//   is undefined before the first delivery.
// Reset: src_rst_n and dst_rst_n reset req, ack and dst_valid; the data registers are
//   not reset. The integration asserts both resets together.
module wh_sync_handshake #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned SYNC_STAGES = 2
) (
  // Source side
  input  logic             src_clk,
  input  logic             src_rst_n,
  input  logic             src_valid,
  output logic             src_ready,
  input  logic [WIDTH-1:0] src_data,
  // Destination side
  input  logic             dst_clk,
  input  logic             dst_rst_n,
  output logic             dst_valid,
  output logic [WIDTH-1:0] dst_data
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (WIDTH < 1) begin : g_check_width
    $fatal(1, "wh_sync_handshake: WIDTH must be at least 1");
  end
  if (SYNC_STAGES < 2) begin : g_check_sync_stages
    $fatal(1, "wh_sync_handshake: SYNC_STAGES must be at least 2");
  end

  // Source domain
  logic             req_q;
  logic             req_d;
  logic             ack_src_sync;  // ack as seen by the source
  logic [WIDTH-1:0] hold_q;  // crosses unsynchronized: stable while req or ack is high
  logic             src_fire;
  // Destination domain
  logic             req_dst_sync;  // req as seen by the destination
  logic             ack_q;  // registered copy of req_dst_sync, returned to the source
  logic             req_rise;
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;

  // ---------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------
  // Ready only in the idle phase: req low and ack back low
  assign src_ready = !req_q && !ack_src_sync;
  assign src_fire  = src_valid && src_ready;

  always_comb begin : p_req
    req_d = req_q;
    if (src_fire) begin
      req_d = 1'b1;
    end else if (ack_src_sync) begin
      req_d = 1'b0;
    end
  end

  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= req_d;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_fire) begin
      hold_q <= src_data;
    end
  end

  wh_sync_2ff #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_ack (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (ack_q),
      .q    (ack_src_sync)
  );

  // ---------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------
  wh_sync_2ff #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_req (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (req_q),
      .q    (req_dst_sync)
  );

  assign req_rise = req_dst_sync && !ack_q;

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      ack_q       <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      ack_q       <= req_dst_sync;
      dst_valid_q <= req_rise;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (req_rise) begin
      dst_data_q <= hold_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
