// wh_axi_if: AXI4 master channels (AW, W, B, AR, R) of the wh_core, 128-bit data,
// 4-bit IDs, 40-bit addresses. Used between the bus interface unit and the asynchronous
// bridge (core clock) and between the bridge and the top-level ports (system clock).
// Handshakes and ordering are those of the AXI4 protocol: a valid is held with a stable
// payload until its ready; read data of different IDs may return in any order.
// r_unknown, b_unknown and b_unsent are not AXI signals: on the core side of the bridge
// they mark a read beat that the system side received for an ID with no read outstanding
// at the port, a write response for an ID with no write outstanding there, or one before
// the write's last data beat had been transferred there (protocol violations of the
// slave); a slave and the system side of the bridge drive 0.
interface wh_axi_if;
  import wh_core_pkg::*;

  // Write address
  logic [AXI_ID_BITS-1:0] aw_id;
  logic [AXI_ADDR_BITS-1:0] aw_addr;
  logic [7:0] aw_len;
  logic [2:0] aw_size;
  logic [1:0] aw_burst;
  logic aw_lock;
  logic [3:0] aw_cache;
  logic [2:0] aw_prot;
  logic [3:0] aw_qos;
  logic aw_valid;
  logic aw_ready;
  // Write data
  bus_data_t w_data;
  bus_strb_t w_strb;
  logic w_last;
  logic w_valid;
  logic w_ready;
  // Write response
  logic [AXI_ID_BITS-1:0] b_id;
  logic [1:0] b_resp;
  logic b_unknown;
  logic b_unsent;
  logic b_valid;
  logic b_ready;
  // Read address
  logic [AXI_ID_BITS-1:0] ar_id;
  logic [AXI_ADDR_BITS-1:0] ar_addr;
  logic [7:0] ar_len;
  logic [2:0] ar_size;
  logic [1:0] ar_burst;
  logic ar_lock;
  logic [3:0] ar_cache;
  logic [2:0] ar_prot;
  logic [3:0] ar_qos;
  logic ar_valid;
  logic ar_ready;
  // Read data
  logic [AXI_ID_BITS-1:0] r_id;
  bus_data_t r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic r_unknown;
  logic r_valid;
  logic r_ready;

  modport master(
      output aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      output aw_valid,
      input aw_ready,
      output w_data, w_strb, w_last, w_valid,
      input w_ready,
      input b_id, b_resp, b_unknown, b_unsent, b_valid,
      output b_ready,
      output ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      output ar_valid,
      input ar_ready,
      input r_id, r_data, r_resp, r_last, r_unknown, r_valid,
      output r_ready
  );

  modport slave(
      input aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      input aw_valid,
      output aw_ready,
      input w_data, w_strb, w_last, w_valid,
      output w_ready,
      output b_id, b_resp, b_unknown, b_unsent, b_valid,
      input b_ready,
      input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      input ar_valid,
      output ar_ready,
      output r_id, r_data, r_resp, r_last, r_unknown, r_valid,
      input r_ready
  );
endinterface
