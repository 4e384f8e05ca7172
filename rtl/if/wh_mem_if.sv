// wh_mem_if: a cache's request port to the bus interface unit (core clock).
//
// Read: a request (rd_req_*) is taken on rd_req_valid && rd_req_ready. A line request (rd_req_line
// = 1) returns LINE_BEATS beats of BUS_DATA_BITS critical beat first: the beat holding rd_req_addr
// (bits 5:4) comes first, then the following ones, wrapping at the end of the line (an AXI WRAP
// burst). A single request returns one beat holding the aligned 16 bytes that contain the address.
// Beats return on rd_resp_valid with the requester's rd_resp_id; the requester always accepts them
// (no ready: it reserved a line buffer before asking). Responses of different ids may interleave
// and come out of order. rd_resp_err is set on a beat that got SLVERR or DECERR and on every later
// beat of the request; a request whose burst broke the AXI protocol (RLAST early or missing) ends
// with a beat that has rd_resp_last and rd_resp_err set, possibly before LINE_BEATS beats.
// Write: the request (wr_req_*) carries the whole line or one beat: wr_req_line = 1 sends
// LINE_BEATS beats on wr_data_* in address order from the line address, wr_req_line = 0 one beat
// with byte strobes. wr_req and its data are independent handshakes; data never leads its request.
// The response (wr_resp_valid, id, err) comes when the bus returned its write response. rd_req_size
// / wr_req_size give the AXI size of a single-beat request (log2 of the bytes; an uncached access
// uses its exact size so that devices see the access as issued); a line request uses the full bus
// width. rd_req_priv / wr_req_priv: the access is privileged (AxPROT bit 0): the effective
// privilege of the access that caused it is S or M, or it is a page-table walk or a write-back.
// rd_req_excl / wr_req_excl (single requests only): an AXI4 exclusive access (AxLOCK); the BIU
// gives an exclusive write the AXI id of the requester's last exclusive read. rd_resp_exokay /
// wr_resp_exokay: the slave answered EXOKAY (an exclusive access that its monitor served).
// ID_BITS bounds the requester's outstanding transactions; the BIU maps ids to AXI ids.
interface wh_mem_if #(
  parameter int unsigned ID_BITS = 3
);
  import wh_core_pkg::*;

  // Read request and response
  logic rd_req_valid;
  logic rd_req_ready;
  paddr_t rd_req_addr;
  logic rd_req_line;
  logic [2:0] rd_req_size;
  logic [ID_BITS-1:0] rd_req_id;
  logic rd_req_priv;
  logic rd_req_excl;
  logic rd_resp_valid;
  logic [ID_BITS-1:0] rd_resp_id;
  bus_data_t rd_resp_data;
  logic rd_resp_last;
  logic rd_resp_err;
  logic rd_resp_exokay;
  // Write request, data and response
  logic wr_req_valid;
  logic wr_req_ready;
  paddr_t wr_req_addr;
  logic wr_req_line;
  logic [2:0] wr_req_size;
  logic [ID_BITS-1:0] wr_req_id;
  logic wr_req_priv;
  logic wr_req_excl;
  logic wr_data_valid;
  logic wr_data_ready;
  bus_data_t wr_data;
  bus_strb_t wr_strb;
  logic wr_data_last;
  logic wr_resp_valid;
  logic [ID_BITS-1:0] wr_resp_id;
  logic wr_resp_err;
  logic wr_resp_exokay;

  modport requester(
      output rd_req_valid, rd_req_addr, rd_req_line, rd_req_size, rd_req_id, rd_req_priv,
      output rd_req_excl,
      input rd_req_ready,
      input rd_resp_valid, rd_resp_id, rd_resp_data, rd_resp_last, rd_resp_err, rd_resp_exokay,
      output wr_req_valid, wr_req_addr, wr_req_line, wr_req_size, wr_req_id, wr_req_priv,
      output wr_req_excl,
      input wr_req_ready,
      output wr_data_valid, wr_data, wr_strb, wr_data_last,
      input wr_data_ready,
      input wr_resp_valid, wr_resp_id, wr_resp_err, wr_resp_exokay
  );

  modport biu(
      input rd_req_valid, rd_req_addr, rd_req_line, rd_req_size, rd_req_id, rd_req_priv,
      input rd_req_excl,
      output rd_req_ready,
      output rd_resp_valid, rd_resp_id, rd_resp_data, rd_resp_last, rd_resp_err, rd_resp_exokay,
      input wr_req_valid, wr_req_addr, wr_req_line, wr_req_size, wr_req_id, wr_req_priv,
      input wr_req_excl,
      output wr_req_ready,
      input wr_data_valid, wr_data, wr_strb, wr_data_last,
      output wr_data_ready,
      output wr_resp_valid, wr_resp_id, wr_resp_err, wr_resp_exokay
  );
endinterface
