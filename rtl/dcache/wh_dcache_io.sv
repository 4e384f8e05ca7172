// wh_dcache_io: uncached (I/O region) loads and stores of the head port.
//
// Function: one access at a time (head_i with req_io = 1). A load is one single-beat bus
//   read of its exact size at its address (id UNC_ID); the answer is the half of the
//   16-byte beat that holds the doubleword. A store is one single-beat bus write of its
//   size with the strobes of its bytes (id UNC_ID); it answers after the write response.
//   SLVERR/DECERR answer with resp_err. The arrays and MSHRs are not used.
// Latency: request on the bus in the cycle after the capture; the response one cycle after
//   the read beat or the write response.
// Handshakes: head req_valid/req_ready (ready in I_IDLE); bus requests held until taken.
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
  // Bus read (single beat)
  output logic                   rd_valid,
  output wh_core_pkg::paddr_t    rd_addr,
  output logic [2:0]             rd_size,
  input  logic                   rd_take,
  input  logic                   beat_valid,
  input  wh_core_pkg::bus_data_t beat_data,
  input  logic                   beat_err,
  // Bus write (single beat; the data beat is sent by the write channel from these)
  output logic                   wr_valid,
  output wh_core_pkg::paddr_t    wr_addr,
  output logic [2:0]             wr_size,
  output wh_core_pkg::bus_data_t wr_data,
  output wh_core_pkg::bus_strb_t wr_strb,
  input  logic                   wr_take,
  input  logic                   wr_resp_valid,
  input  logic                   wr_resp_err
);

  import wh_core_pkg::*;
  import wh_dcache_pkg::*;

  io_state_e state_q;
  paddr_t paddr_q;
  mem_size_e size_q;
  logic [63:0] wdata_q;
  logic [63:0] rdata_q;
  logic err_q;
  logic [7:0] mask;

  assign head_ready = (state_q == I_IDLE);
  assign mask = size_mask(size_q, paddr_q[2:0]);

  assign rd_valid = (state_q == I_RD_REQ);
  assign rd_addr = paddr_q;
  assign rd_size = {1'b0, size_q};
  assign wr_valid = (state_q == I_WR_REQ);
  assign wr_addr = paddr_q;
  assign wr_size = {1'b0, size_q};
  assign wr_data = paddr_q[3] ? {wdata_q, 64'b0} : {64'b0, wdata_q};
  assign wr_strb = paddr_q[3] ? {mask, 8'b0} : {8'b0, mask};

  assign head_resp_valid = (state_q == I_RESP);
  assign head_resp_rdata = rdata_q;
  assign head_resp_err = err_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= I_IDLE;
      err_q <= 1'b0;
    end else begin
      case (state_q)
        I_IDLE: begin
          if (head_valid) begin
            state_q <= (head_op == MEM_STORE) ? I_WR_REQ : I_RD_REQ;
            err_q <= 1'b0;
          end
        end
        I_RD_REQ: if (rd_take) state_q <= I_RD_WAIT;
        I_RD_WAIT: begin
          if (beat_valid) begin
            err_q <= beat_err;
            state_q <= I_RESP;
          end
        end
        I_WR_REQ: if (wr_take) state_q <= I_WR_WAIT;
        I_WR_WAIT: begin
          if (wr_resp_valid) begin
            err_q <= wr_resp_err;
            state_q <= I_RESP;
          end
        end
        I_RESP: state_q <= I_IDLE;
        default: state_q <= I_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == I_IDLE && head_valid) begin
      paddr_q <= head_paddr;
      size_q <= head_size;
      wdata_q <= head_wdata;
    end
    if (state_q == I_RD_WAIT && beat_valid) begin
      rdata_q <= paddr_q[3] ? beat_data[127:64] : beat_data[63:0];
    end else if (state_q == I_WR_WAIT && wr_resp_valid) begin
      rdata_q <= '0;
    end
  end

endmodule
