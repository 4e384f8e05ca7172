// wh_syn_csr: synthesis top for wh_csr alone (unit-by-unit flow), not part of the design.
//
// Function: wh_csr with the configuration record that CONFIG selects (as in wh_core); its
//   ports and interface ports passed through (the flow makes one port of each signal of
//   an interface port; the CSR unit's interfaces have no parameters). No logic.
// Latency and handshakes: those of wh_csr.
module wh_syn_csr
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
#(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG)
) (
  // Clock and synchronous reset
  input  logic                   clk,
  input  logic                   rst_n,
  // Ports of wh_csr, passed through
  input  xlen_t                  hart_id,
  input  xlen_t                  core_mtime,
  input  logic                   irq_m_ext,
  input  logic                   irq_s_ext,
  input  logic                   irq_m_timer,
  input  logic                   irq_m_soft,
  input  logic                   debug_req,
  input  logic                   bus_err_valid,
  input  logic                   bus_err_refill,
  input  line_addr_t             bus_err_line,
  input  logic                   proto_err_valid,
  input  buserr_cause_e          proto_err_cause,
  input  logic [AXI_ID_BITS-1:0] proto_err_id,
  input  logic                   proto_err_more,
  output logic                   debug_mode,
  output logic                   debug_halted,
  wh_trap_if.csr                 trap,
  wh_csr_access_if.csr           access,
  wh_csr_status_if.csr           status,
  wh_sfence_if.csr               sfence,
  wh_pmu_csr_if.csr              pmu
);

  wh_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .hart_id        (hart_id),
      .core_mtime     (core_mtime),
      .irq_m_ext      (irq_m_ext),
      .irq_s_ext      (irq_s_ext),
      .irq_m_timer    (irq_m_timer),
      .irq_m_soft     (irq_m_soft),
      .debug_req      (debug_req),
      .bus_err_valid  (bus_err_valid),
      .bus_err_refill (bus_err_refill),
      .bus_err_line   (bus_err_line),
      .proto_err_valid(proto_err_valid),
      .proto_err_cause(proto_err_cause),
      .proto_err_id   (proto_err_id),
      .proto_err_more (proto_err_more),
      .debug_mode     (debug_mode),
      .debug_halted   (debug_halted),
      .trap           (trap),
      .access         (access),
      .status         (status),
      .sfence         (sfence),
      .pmu            (pmu)
  );

endmodule
