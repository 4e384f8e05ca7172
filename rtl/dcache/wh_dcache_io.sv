// wh_dcache_io: uncached accesses of the L1 data cache: I/O loads and stores of the head
// port, and the memory step of the page walkers' compare-and-set.
//
// Function: one access at a time. An I/O load is one single-beat bus read of its exact size
//   (id UNC_ID); the answer is the half of the 16-byte beat that holds the doubleword. An
//   I/O store is one single-beat bus write of its size with the strobes of its bytes; it
//   answers after the write response. A compare-and-set (from the auxiliary engine, whose
//   line is no longer in the cache) is an AXI exclusive read of the doubleword; if the value
//   differs from the compare value it answers that value; if it matches, an exclusive write
//   of the new value follows (a plain write when the read answered OKAY instead of EXOKAY:
//   no exclusive monitor at that address). An exclusive write answered OKAY wrote nothing
//   (another master intervened): the answer carries retry; after EXCL_LOST_MAX such answers
//   in a row, an error. SLVERR/DECERR answer with an error. Arrays and MSHRs are not used.
// Latency: request on the bus in the cycle after the capture; the response one cycle after
//   the read beat (no write) or the write response.
// Handshakes: head and cas valid/ready (ready in I_IDLE, the compare-and-set first); bus
//   requests held until taken.
module wh_dcache_io (
  input  logic                   clk,
  input  logic                   rst_n,
  // Head port, uncached accesses
  input  logic                   head_valid,
  output logic                   head_ready,
  input  wh_core_pkg::mem_op_e   head_op,
  input  wh_core_pkg::mem_size_e head_size,
  input  wh_core_pkg::paddr_t    head_paddr,
  input  logic [63:0]            head_wdata,
  output logic                   head_resp_valid,
  output logic [63:0]            head_resp_rdata,
  output logic                   head_resp_err,
  // Compare-and-set at memory (auxiliary engine, page walkers)
  input  logic                   cas_valid,
  output logic                   cas_ready,
  input  wh_core_pkg::paddr_t    cas_paddr,
  input  logic [63:0]            cas_cmp,
  input  logic [63:0]            cas_new,
  output logic                   cas_resp_valid,
  output logic [63:0]            cas_resp_rdata,  // the doubleword read
  output logic                   cas_resp_err,
  output logic                   cas_resp_retry,  // exclusive write failed: nothing written
  // The access under way is a page walker's (privileged bus accesses)
  output logic                   walk_op,
  // Bus read (single beat)
  output logic                   rd_valid,
  output wh_core_pkg::paddr_t    rd_addr,
  output logic [2:0]             rd_size,
  output logic                   rd_excl,
  input  logic                   rd_take,
  input  logic                   beat_valid,
  input  wh_core_pkg::bus_data_t beat_data,
  input  logic                   beat_err,
  input  logic                   beat_exokay,
  // Bus write (single beat; the data beat is sent by the write channel from these)
  output logic                   wr_valid,
  output wh_core_pkg::paddr_t    wr_addr,
  output logic [2:0]             wr_size,
  output logic                   wr_excl,
  output wh_core_pkg::bus_data_t wr_data,
  output wh_core_pkg::bus_strb_t wr_strb,
  input  logic                   wr_take,
  input  logic                   wr_resp_valid,
  input  logic                   wr_resp_err,
  input  logic                   wr_resp_exokay
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  localparam int unsigned LOST_BITS = $clog2(EXCL_LOST_MAX + 1);

  io_state_e state_q;
  logic cas_q;                // the access is a compare-and-set
  logic excl_q;               // its read answered EXOKAY: the write is exclusive
  paddr_t paddr_q;
  mem_size_e size_q;
  logic [63:0] wdata_q;
  logic [63:0] cmp_q;
  logic [63:0] rdata_q;
  logic err_q;
  logic retry_q;
  logic [LOST_BITS-1:0] lost_q;  // exclusive writes lost in a row
  logic [7:0] mask;
  logic [63:0] beat_dw;
  logic take_cas;
  logic take_head;
  logic lost_now;

  // The compare-and-set goes first: it holds the store drain closed while it waits
  assign take_cas = (state_q == I_IDLE) && cas_valid;
  assign take_head = (state_q == I_IDLE) && head_valid && !cas_valid;
  assign cas_ready = take_cas;
  assign head_ready = (state_q == I_IDLE) && !cas_valid;
  assign mask = size_mask(size_q, paddr_q[2:0]);
  assign beat_dw = paddr_q[3] ? beat_data[127:64] : beat_data[63:0];

  assign rd_valid = (state_q == I_RD_REQ);
  assign rd_addr = paddr_q;
  assign rd_size = {1'b0, size_q};
  assign rd_excl = cas_q;
  assign wr_valid = (state_q == I_WR_REQ);
  assign wr_addr = paddr_q;
  assign wr_size = {1'b0, size_q};
  assign wr_excl = cas_q && excl_q;
  assign wr_data = paddr_q[3] ? {wdata_q, 64'b0} : {64'b0, wdata_q};
  assign wr_strb = paddr_q[3] ? {mask, 8'b0} : {8'b0, mask};
  assign walk_op = cas_q && (state_q != I_IDLE);

  assign head_resp_valid = (state_q == I_RESP) && !cas_q;
  assign head_resp_rdata = rdata_q;
  assign head_resp_err = err_q;
  assign cas_resp_valid = (state_q == I_RESP) && cas_q;
  assign cas_resp_rdata = rdata_q;
  assign cas_resp_err = err_q;
  assign cas_resp_retry = retry_q;

  // An exclusive write answered OKAY (without an error) was not performed
  assign lost_now = (state_q == I_WR_WAIT) && wr_resp_valid && cas_q && excl_q && !wr_resp_err &&
      !wr_resp_exokay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= I_IDLE;
      cas_q <= 1'b0;
      err_q <= 1'b0;
      retry_q <= 1'b0;
      lost_q <= '0;
    end else begin
      case (state_q)
        I_IDLE: begin
          if (take_cas) begin
            cas_q <= 1'b1;
            state_q <= I_RD_REQ;
          end else if (take_head) begin
            cas_q <= 1'b0;
            state_q <= (head_op == MEM_STORE) ? I_WR_REQ : I_RD_REQ;
          end
          err_q <= 1'b0;
          retry_q <= 1'b0;
        end
        I_RD_REQ: if (rd_take) state_q <= I_RD_WAIT;
        I_RD_WAIT: begin
          if (beat_valid) begin
            err_q <= beat_err;
            // A compare-and-set writes only over the value the walk read
            state_q <= (cas_q && !beat_err && beat_dw == cmp_q) ? I_WR_REQ : I_RESP;
          end
        end
        I_WR_REQ: if (wr_take) state_q <= I_WR_WAIT;
        I_WR_WAIT: begin
          if (wr_resp_valid) begin
            err_q <= wr_resp_err || (lost_now && 32'(lost_q) == EXCL_LOST_MAX - 1);
            retry_q <= lost_now && 32'(lost_q) != EXCL_LOST_MAX - 1;
            state_q <= I_RESP;
          end
        end
        I_RESP: state_q <= I_IDLE;
        default: state_q <= I_IDLE;
      endcase
      // Consecutive lost exclusive writes; any other end of a compare-and-set write clears
      if (state_q == I_WR_WAIT && wr_resp_valid && cas_q) begin
        lost_q <= (lost_now && 32'(lost_q) != EXCL_LOST_MAX - 1) ? lost_q + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_cas) begin
      paddr_q <= cas_paddr;
      size_q <= MEM_SIZE_D;
      wdata_q <= cas_new;
      cmp_q <= cas_cmp;
    end else if (take_head) begin
      paddr_q <= head_paddr;
      size_q <= head_size;
      wdata_q <= head_wdata;
    end
    if (state_q == I_RD_WAIT && beat_valid) begin
      rdata_q <= beat_dw;
      excl_q <= beat_exokay;
    end else if (state_q == I_WR_WAIT && wr_resp_valid && !cas_q) begin
      rdata_q <= '0;
    end
  end

endmodule
