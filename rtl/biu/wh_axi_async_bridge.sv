// wh_axi_async_bridge: AXI4 clock-domain crossing between the core clock (bus interface
// side) and the system clock (SoC side).
//
// Function: each of the five channels crosses through a wh_fifo_async of FIFO_ADDR_BITS
//   (8 entries: with two-stage synchronizers the round trip of the pointers is covered, so
//   each channel sustains one beat per cycle of the slower clock, in particular R at one
//   beat per sys_clk cycle). On the system side a W beat is presented only once the AW of
//   its transaction has been presented (accepted, or valid now): W never leads its
//   address, and W never waits for AWREADY, which the AXI4 dependency rules forbid.
//   The system side checks each write response against the port's AW and W handshakes
//   (wh_axi_wr_track) and marks one for an ID with no write outstanding with b_unknown,
//   one that came before the write's last data beat with b_unsent, on the core side; a
//   read beat for an ID with no read outstanding at the port gets r_unknown.
// Latency: SYNC_STAGES to SYNC_STAGES+1 destination-clock cycles per channel.
// Handshakes: AXI4 valid/ready on both sides; rready/bready on the system side are low
//   only while the R/B FIFO is full.
// Resets: each side is reset by its own synchronized reset; both resets are asserted
//   together by the integration (reset sequence in the integration chapter).
module wh_axi_async_bridge #(
  parameter int unsigned FIFO_ADDR_BITS = 3,
  parameter int unsigned SYNC_STAGES = 2
) (
  // Core side
  input logic       core_clk,
  input logic       core_rst_n,
  wh_axi_if.slave   core,
  // System side
  input logic       sys_clk,
  input logic       sys_rst_n,
  wh_axi_if.master  sys
);
  import wh_core_pkg::*;

  if (FIFO_ADDR_BITS < 3) begin : g_check_depth
    $fatal(1, "wh_axi_async_bridge: FIFO depth below 8 does not sustain one beat a cycle");
  end

  // ---------------------------------------------------------------------------
  // Channel payloads
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [AXI_ADDR_BITS-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } addr_beat_t;

  typedef struct packed {
    bus_data_t data;
    bus_strb_t strb;
    logic last;
  } w_beat_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [1:0] resp;
    logic unknown;
    logic unsent;
  } b_beat_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    bus_data_t data;
    logic [1:0] resp;
    logic last;
    logic unknown;
  } r_beat_t;

  addr_beat_t aw_core;
  addr_beat_t aw_sys;
  addr_beat_t ar_core;
  addr_beat_t ar_sys;
  w_beat_t w_core;
  w_beat_t w_sys;
  b_beat_t b_core;
  b_beat_t b_sys;
  r_beat_t r_core;
  r_beat_t r_sys;

  assign aw_core = '{
      id: core.aw_id,
      addr: core.aw_addr,
      len: core.aw_len,
      size: core.aw_size,
      burst: core.aw_burst,
      lock: core.aw_lock,
      cache: core.aw_cache,
      prot: core.aw_prot,
      qos: core.aw_qos
  };
  assign ar_core = '{
      id: core.ar_id,
      addr: core.ar_addr,
      len: core.ar_len,
      size: core.ar_size,
      burst: core.ar_burst,
      lock: core.ar_lock,
      cache: core.ar_cache,
      prot: core.ar_prot,
      qos: core.ar_qos
  };
  assign w_core = '{data: core.w_data, strb: core.w_strb, last: core.w_last};

  // ---------------------------------------------------------------------------
  // Core to system: AW, W, AR
  // ---------------------------------------------------------------------------
  logic w_sys_fifo_valid;
  logic w_sys_fifo_ready;

  wh_fifo_async #(
      .WIDTH      ($bits(addr_beat_t)),
      .ADDR_BITS  (FIFO_ADDR_BITS),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_aw_fifo (
      .wr_clk  (core_clk),
      .wr_rst_n(core_rst_n),
      .wr_valid(core.aw_valid),
      .wr_ready(core.aw_ready),
      .wr_data (aw_core),
      .rd_clk  (sys_clk),
      .rd_rst_n(sys_rst_n),
      .rd_valid(sys.aw_valid),
      .rd_ready(sys.aw_ready),
      .rd_data (aw_sys)
  );

  wh_fifo_async #(
      .WIDTH      ($bits(w_beat_t)),
      .ADDR_BITS  (FIFO_ADDR_BITS),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_w_fifo (
      .wr_clk  (core_clk),
      .wr_rst_n(core_rst_n),
      .wr_valid(core.w_valid),
      .wr_ready(core.w_ready),
      .wr_data (w_core),
      .rd_clk  (sys_clk),
      .rd_rst_n(sys_rst_n),
      .rd_valid(w_sys_fifo_valid),
      .rd_ready(w_sys_fifo_ready),
      .rd_data (w_sys)
  );

  wh_fifo_async #(
      .WIDTH      ($bits(addr_beat_t)),
      .ADDR_BITS  (FIFO_ADDR_BITS),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_ar_fifo (
      .wr_clk  (core_clk),
      .wr_rst_n(core_rst_n),
      .wr_valid(core.ar_valid),
      .wr_ready(core.ar_ready),
      .wr_data (ar_core),
      .rd_clk  (sys_clk),
      .rd_rst_n(sys_rst_n),
      .rd_valid(sys.ar_valid),
      .rd_ready(sys.ar_ready),
      .rd_data (ar_sys)
  );

  assign sys.aw_id = aw_sys.id;
  assign sys.aw_addr = aw_sys.addr;
  assign sys.aw_len = aw_sys.len;
  assign sys.aw_size = aw_sys.size;
  assign sys.aw_burst = aw_sys.burst;
  assign sys.aw_lock = aw_sys.lock;
  assign sys.aw_cache = aw_sys.cache;
  assign sys.aw_prot = aw_sys.prot;
  assign sys.aw_qos = aw_sys.qos;
  assign sys.ar_id = ar_sys.id;
  assign sys.ar_addr = ar_sys.addr;
  assign sys.ar_len = ar_sys.len;
  assign sys.ar_size = ar_sys.size;
  assign sys.ar_burst = ar_sys.burst;
  assign sys.ar_lock = ar_sys.lock;
  assign sys.ar_cache = ar_sys.cache;
  assign sys.ar_prot = ar_sys.prot;
  assign sys.ar_qos = ar_sys.qos;

  // ---------------------------------------------------------------------------
  // W after AW on the system side. W bursts are in AW order, so the burst at the W FIFO
  // head is the (n+1)-th, n the bursts completed, and it may be presented once its AW, the
  // (n+1)-th, has been presented: accepted, or now at the AW FIFO head. aw_ahead_q is the
  // AWs accepted minus the W bursts completed, a signed count: -1 when a slave has taken
  // the whole burst of the AW it has not yet accepted (AXI4 allows WREADY before AWREADY);
  // the next burst then waits for its own AW. The write ID pool bounds the count to 8;
  // 5 bits leave margin.
  // ---------------------------------------------------------------------------
  localparam int unsigned AW_AHEAD_BITS = 5;
  localparam logic signed [AW_AHEAD_BITS-1:0] AW_AHEAD_ONE = 1;

  logic signed [AW_AHEAD_BITS-1:0] aw_ahead_q;
  logic aw_accept;
  logic w_last_accept;
  logic w_address_presented;

  assign aw_accept = sys.aw_valid && sys.aw_ready;
  assign w_last_accept = sys.w_valid && sys.w_ready && w_sys.last;
  assign w_address_presented = (aw_ahead_q > 0) || ((aw_ahead_q == 0) && sys.aw_valid);
  assign sys.w_valid = w_sys_fifo_valid && w_address_presented;
  assign w_sys_fifo_ready = sys.w_ready && w_address_presented;
  assign sys.w_data = w_sys.data;
  assign sys.w_strb = w_sys.strb;
  assign sys.w_last = w_sys.last;

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      aw_ahead_q <= '0;
    end else if (aw_accept != w_last_accept) begin
      aw_ahead_q <= aw_accept ? aw_ahead_q + AW_AHEAD_ONE : aw_ahead_q - AW_AHEAD_ONE;
    end
  end

  // ---------------------------------------------------------------------------
  // System to core: B, R
  // ---------------------------------------------------------------------------
  // Write responses against the port's handshakes: at most 8 writes outstanding (the bus
  // interface's write ID pool)
  localparam int unsigned WRITES_MAX = 8;
  logic b_sys_known;
  logic b_sys_sent;

  wh_axi_wr_track #(
      .ID_BITS(AXI_ID_BITS),
      .DEPTH  (WRITES_MAX)
  ) u_wr_track (
      .clk        (sys_clk),
      .rst_n      (sys_rst_n),
      .aw_fire    (aw_accept),
      .aw_id      (sys.aw_id),
      .w_last_fire(w_last_accept),
      .b_fire     (sys.b_valid && sys.b_ready),
      .b_id       (sys.b_id),
      .b_known    (b_sys_known),
      .b_sent     (b_sys_sent),
      .b_ok       ()
  );

  assign b_sys = '{
          id: sys.b_id,
          resp: sys.b_resp,
          unknown: !b_sys_known,
          unsent: b_sys_known && !b_sys_sent
      };
  // Reads outstanding at the port, per ID: from the AR handshake to the beat with RLAST
  localparam int unsigned NUM_AXI_IDS = 1 << AXI_ID_BITS;
  logic [NUM_AXI_IDS-1:0] rd_out_q;
  logic r_sys_fire;

  assign r_sys_fire = sys.r_valid && sys.r_ready;

  always_ff @(posedge sys_clk) begin
    if (!sys_rst_n) begin
      rd_out_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_AXI_IDS; i++) begin
        if (sys.ar_valid && sys.ar_ready && sys.ar_id == AXI_ID_BITS'(i)) begin
          rd_out_q[i] <= 1'b1;
        end else if (r_sys_fire && sys.r_last && sys.r_id == AXI_ID_BITS'(i)) begin
          rd_out_q[i] <= 1'b0;
        end
      end
    end
  end

  assign r_sys = '{
          id: sys.r_id,
          data: sys.r_data,
          resp: sys.r_resp,
          last: sys.r_last,
          unknown: !rd_out_q[sys.r_id]
      };

  wh_fifo_async #(
      .WIDTH      ($bits(b_beat_t)),
      .ADDR_BITS  (FIFO_ADDR_BITS),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_b_fifo (
      .wr_clk  (sys_clk),
      .wr_rst_n(sys_rst_n),
      .wr_valid(sys.b_valid),
      .wr_ready(sys.b_ready),
      .wr_data (b_sys),
      .rd_clk  (core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(core.b_valid),
      .rd_ready(core.b_ready),
      .rd_data (b_core)
  );

  wh_fifo_async #(
      .WIDTH      ($bits(r_beat_t)),
      .ADDR_BITS  (FIFO_ADDR_BITS),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_r_fifo (
      .wr_clk  (sys_clk),
      .wr_rst_n(sys_rst_n),
      .wr_valid(sys.r_valid),
      .wr_ready(sys.r_ready),
      .wr_data (r_sys),
      .rd_clk  (core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(core.r_valid),
      .rd_ready(core.r_ready),
      .rd_data (r_core)
  );

  assign core.b_id = b_core.id;
  assign core.b_resp = b_core.resp;
  assign core.b_unknown = b_core.unknown;
  assign core.b_unsent = b_core.unsent;
  assign core.r_id = r_core.id;
  assign core.r_data = r_core.data;
  assign core.r_resp = r_core.resp;
  assign core.r_last = r_core.last;
  assign core.r_unknown = r_core.unknown;

endmodule
