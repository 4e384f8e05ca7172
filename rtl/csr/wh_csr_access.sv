// wh_csr_access: CSR instruction and SFENCE.VMA pipeline of the trap and CSR unit.
//
// Function: lane 0 sends a request in its EX cycle t; it is registered at the end of t. In
//   t+1 the registered address is checked (implemented, privilege of address bits 9:8,
//   write to a read-only address, debug CSR outside debug mode, satp with TVM in S-mode,
//   counter enables, fflags / frm / fcsr with mstatus.FS Off), the old value is read
//   (wh_csr_file, the performance monitor, or time), the new value is formed (csrrw /
//   csrrs / csrrc) and the response is given: old value, or illegal with no state change. A legal write is applied at the end of t+1.
//   SFENCE.VMA is illegal in U-mode and in S-mode with TVM; a legal one pulses
//   sfence.valid in t+1 and is answered in the first cycle from t+2 on with busy low.
// Latency: response combinational in t+1 from registers (SFENCE.VMA: t+2 or later).
// Handshakes: one request at a time (the instruction is the oldest and serializing).
module wh_csr_access
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
(
  input  logic       clk,
  input  logic       rst_n,
  // Request from lane 0 (wh_csr_access_if)
  input  logic       req_valid,
  input  csr_op_e    req_op,
  input  csr_addr_t  req_addr,
  input  xlen_t      req_wdata,
  input  logic       req_write,
  input  logic       sfence_vaddr_valid,
  input  logic       sfence_asid_valid,
  input  xlen_t      sfence_asid,
  output logic       resp_valid,
  output xlen_t      resp_rdata,
  output logic       resp_illegal,
  // Register file of the unit
  output csr_addr_t  rd_addr,
  input  logic       rd_hit,
  input  xlen_t      rd_value,
  input  xlen_t      rd_rmw,
  output logic       wr_en,
  output csr_addr_t  wr_addr,
  output xlen_t      wr_data,
  // Privilege state
  input  priv_e      priv,
  input  logic       debug_mode,
  input  logic       tvm,
  input  fs_e        fs,
  input  logic [10:0] mcounteren,
  input  logic [10:0] scounteren,
  // time
  input  xlen_t      core_mtime,
  // Performance monitor (wh_pmu_csr_if)
  output csr_addr_t  pmu_rd_addr,
  input  xlen_t      pmu_rd_data,
  output logic       pmu_wr_valid,
  output csr_addr_t  pmu_wr_addr,
  output xlen_t      pmu_wr_data,
  output logic       pmu_addr,        // the request addresses a counter of the monitor
  // SFENCE.VMA to the MMU (wh_sfence_if)
  output logic       sfence_valid,
  output logic       sfence_out_vaddr_valid,
  output vaddr_t     sfence_vaddr,
  output logic       sfence_out_asid_valid,
  output asid_t      sfence_out_asid,
  input  logic       sfence_busy
);

  localparam csr_addr_t CSR_MHPMCOUNTER31 = 12'hB1F;
  localparam csr_addr_t CSR_HPMCOUNTER31 = 12'hC1F;
  localparam csr_addr_t CSR_MHPMEVENT31 = 12'h33F;
  localparam csr_addr_t CSR_DEBUG_LAST = 12'h7B3;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  logic req_q;
  csr_op_e op_q;
  csr_addr_t addr_q;
  xlen_t wdata_q;
  logic write_q;
  logic sf_vaddr_valid_q;
  logic sf_asid_valid_q;
  asid_t sf_asid_q;
  logic sf_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= req_valid;
    end
  end

  // Datapath registers
  // Only the ASID bits of rs2 are used by SFENCE.VMA
  (* unused *) logic [XLEN-1:ASID_BITS] unused_asid_high;
  assign unused_asid_high = sfence_asid[XLEN-1:ASID_BITS];

  always_ff @(posedge clk) begin
    if (req_valid) begin
      op_q <= req_op;
      addr_q <= req_addr;
      wdata_q <= req_wdata;
      write_q <= req_write;
      sf_vaddr_valid_q <= sfence_vaddr_valid;
      sf_asid_valid_q <= sfence_asid_valid;
      sf_asid_q <= sfence_asid[ASID_BITS-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Access check (t+1)
  // ---------------------------------------------------------------------------
  logic is_sfence;
  logic is_time;
  logic is_user_counter;
  logic is_pmu;
  logic exists;
  logic priv_low;
  logic ro_write;
  logic debug_only;
  logic satp_trapped;
  logic counter_denied;
  logic fp_off;
  logic illegal;
  logic sfence_illegal;
  logic [4:0] cnt_idx;
  logic m_en;
  logic s_en;

  assign is_sfence = op_q == CSR_OP_SFENCE_VMA;
  assign is_time = addr_q == CSR_TIME;
  assign is_user_counter = addr_q >= CSR_CYCLE && addr_q <= CSR_HPMCOUNTER31;
  // Counters, their user aliases, mcountinhibit and the event selectors (0xB01 and 0xC01
  // are not counters of the monitor; 0x321 and 0x322 do not exist)
  assign is_pmu = (addr_q >= CSR_MCYCLE && addr_q <= CSR_MHPMCOUNTER31 &&
      addr_q != 12'hB01) || (is_user_counter && !is_time) ||
      addr_q == CSR_MCOUNTINHIBIT || (addr_q >= CSR_MHPMEVENT3 && addr_q <= CSR_MHPMEVENT31) ||
      addr_q == CSR_SCOUNTOVF;
  assign exists = rd_hit || is_pmu || is_time;
  // Privilege levels compare numerically (U 0, S 1, M 3); debug mode runs at M
  assign priv_low = {1'b0, priv} < {1'b0, addr_q[9:8]};
  assign ro_write = write_q && addr_q[11:10] == 2'b11;
  assign debug_only = addr_q >= CSR_DCSR && addr_q <= CSR_DEBUG_LAST && !debug_mode;
  assign satp_trapped = addr_q == CSR_SATP && priv == PRIV_S && tvm;

  // Counter enables: bits 11 to 31 of mcounteren and scounteren are 0
  assign cnt_idx = addr_q[4:0];
  assign m_en = (cnt_idx < 5'd11) && mcounteren[cnt_idx[3:0]];
  assign s_en = (cnt_idx < 5'd11) && scounteren[cnt_idx[3:0]];
  assign counter_denied = is_user_counter &&
      ((priv == PRIV_S && !m_en) || (priv == PRIV_U && !(m_en && s_en)));

  // The FP CSRs are state of the F and D extensions: inaccessible while FS is Off
  assign fp_off = addr_q inside {CSR_FFLAGS, CSR_FRM, CSR_FCSR} && fs == FS_OFF;

  assign illegal = !exists || priv_low || ro_write || debug_only || satp_trapped ||
      counter_denied || fp_off;
  assign sfence_illegal = priv == PRIV_U || (priv == PRIV_S && tvm);

  // ---------------------------------------------------------------------------
  // Old and new value
  // ---------------------------------------------------------------------------
  xlen_t old_value;
  xlen_t old_rmw;
  xlen_t new_value;

  assign rd_addr = addr_q;
  assign pmu_rd_addr = addr_q;
  assign pmu_addr = is_pmu;

  // scountovf read in S-mode shows only the counters that mcounteren gives to S (debug
  // mode sees every bit, whatever the privilege an xRET in debug mode left)
  xlen_t ovf_mask;

  always_comb begin
    ovf_mask = '1;
    if (addr_q == CSR_SCOUNTOVF && priv == PRIV_S && !debug_mode) begin
      ovf_mask = {53'd0, mcounteren};
    end
  end

  always_comb begin
    if (is_pmu) begin
      old_value = pmu_rd_data & ovf_mask;
      old_rmw = pmu_rd_data & ovf_mask;
    end else if (is_time) begin
      old_value = core_mtime;
      old_rmw = core_mtime;
    end else begin
      old_value = rd_value;
      old_rmw = rd_rmw;
    end
    if (op_q == CSR_OP_RS) begin
      new_value = old_rmw | wdata_q;
    end else if (op_q == CSR_OP_RC) begin
      new_value = old_rmw & ~wdata_q;
    end else begin
      new_value = wdata_q;
    end
  end

  logic write_ok;
  assign write_ok = req_q && !is_sfence && !illegal && write_q;

  assign wr_en = write_ok && !is_pmu;
  assign wr_addr = addr_q;
  assign wr_data = new_value;
  assign pmu_wr_valid = write_ok && is_pmu;
  assign pmu_wr_addr = addr_q;
  assign pmu_wr_data = new_value;

  // ---------------------------------------------------------------------------
  // SFENCE.VMA and the response
  // ---------------------------------------------------------------------------
  assign sfence_valid = req_q && is_sfence && !sfence_illegal;
  assign sfence_out_vaddr_valid = sf_vaddr_valid_q;
  assign sfence_vaddr = wdata_q;
  assign sfence_out_asid_valid = sf_asid_valid_q;
  assign sfence_out_asid = sf_asid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sf_wait_q <= 1'b0;
    end else if (sfence_valid) begin
      sf_wait_q <= 1'b1;
    end else if (!sfence_busy) begin
      sf_wait_q <= 1'b0;
    end
  end

  always_comb begin
    resp_valid = 1'b0;
    resp_illegal = 1'b0;
    resp_rdata = '0;
    if (sf_wait_q) begin
      resp_valid = !sfence_busy;
    end else if (req_q && is_sfence) begin
      resp_valid = sfence_illegal;
      resp_illegal = sfence_illegal;
    end else if (req_q) begin
      resp_valid = 1'b1;
      resp_illegal = illegal;
      resp_rdata = illegal ? '0 : old_value;
    end
  end

endmodule
