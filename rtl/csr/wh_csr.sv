// wh_csr: trap and CSR unit of the wh_core (M, S and U privilege, debug mode).
//
// Function: holds the machine, supervisor, debug and custom CSRs (wh_csr_file); executes
//   CSR instructions and SFENCE.VMA for lane 0 (wh_csr_access); selects the interrupt to
//   take (wh_csr_irq); applies trap entry with delegation, mret / sret / dret and debug
//   entry for the ROB and returns the redirect target (wh_csr_trap); accrues the FP flags
//   and the FS dirty mark of retiring instructions; publishes privilege, translation, FP
//   and feature state (wh_csr_status_if) and the debug status outputs. The counters are in
//   wh_pmu, reached through wh_pmu_csr_if.
// Latency: CSR access answered in the cycle after the request (SFENCE.VMA when the MMU is
//   no longer busy); trap events answered combinationally in the ROB's trap stage, state
//   written at the end of it; irq_pending, irq_cause and wfi_wakeup registered.
// Handshakes: see wh_csr_access_if, wh_trap_if, wh_sfence_if. debug_halted rises after a
//   debug entry once the flush is done and the store queue has drained.
module wh_csr
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_csr_pkg::*;
#(
  parameter wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::VISION_HOST,
  parameter logic [63:0] DM_HALT_ADDR = 64'h0000_0000_0000_0800,
  parameter logic [63:0] DM_EXCEPTION_ADDR = 64'h0000_0000_0000_0808
) (
  input  logic             clk,
  input  logic             rst_n,
  // Static inputs
  input  xlen_t            hart_id,
  // Time (mtime synchronized into the core clock)
  input  xlen_t            core_mtime,
  // Interrupt levels and halt request (synchronized at the top)
  input  logic             irq_m_ext,
  input  logic             irq_s_ext,
  input  logic             irq_m_timer,
  input  logic             irq_m_soft,
  input  logic             debug_req,
  // Imprecise bus error (pulse): 1 = refill for committed stores, 0 = write-back
  input  logic             bus_err_valid,
  input  logic             bus_err_refill,
  input  line_addr_t       bus_err_line,
  // AXI protocol violation of the slave (pulse), from the bus interface unit
  input  logic             proto_err_valid,
  input  buserr_cause_e    proto_err_cause,
  input  logic [AXI_ID_BITS-1:0] proto_err_id,
  input  logic             proto_err_more,
  // Debug status
  output logic             debug_mode,
  output logic             debug_halted,
  // ROB
  wh_trap_if.csr           trap,
  // Lane 0
  wh_csr_access_if.csr     access,
  // State to every unit
  wh_csr_status_if.csr     status,
  // MMU
  wh_sfence_if.csr         sfence,
  // Performance monitor
  wh_pmu_csr_if.csr        pmu
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  if (wh_cfg_pkg::cfg_check(CFG) != wh_cfg_pkg::CFG_OK) begin : g_check_cfg
    $fatal(1, "wh_csr: configuration record rejected by cfg_check");
  end
  if (DM_HALT_ADDR[1:0] != 2'b00 || DM_EXCEPTION_ADDR[1:0] != 2'b00) begin : g_check_dm
    $fatal(1, "wh_csr: DM_HALT_ADDR and DM_EXCEPTION_ADDR must be 4-byte aligned");
  end

  csr_state_t state;
  xlen_t mip;
  trap_upd_t upd;
  // Each submodule takes the fields it needs; the scratch, epc and tval fields are read
  // only through the CSR read port
  (* unused *) logic unused_state;
  assign unused_state = ^state;

  // ---------------------------------------------------------------------------
  // CSR instruction pipeline
  // ---------------------------------------------------------------------------
  csr_addr_t rd_addr;
  logic rd_hit;
  xlen_t rd_value;
  xlen_t rd_rmw;
  logic file_rd_hit;
  xlen_t file_rd_value;
  xlen_t file_rd_rmw;
  logic wr_en;
  csr_addr_t wr_addr;
  xlen_t wr_data;
  (* unused *) logic unused_pmu_addr;

  wh_csr_access u_access (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_valid             (access.req_valid),
      .req_op                (access.req_op),
      .req_addr              (access.req_addr),
      .req_wdata             (access.req_wdata),
      .req_write             (access.req_write),
      .sfence_vaddr_valid    (access.sfence_vaddr_valid),
      .sfence_asid_valid     (access.sfence_asid_valid),
      .sfence_asid           (access.sfence_asid),
      .resp_valid            (access.resp_valid),
      .resp_rdata            (access.resp_rdata),
      .resp_illegal          (access.resp_illegal),
      .rd_addr               (rd_addr),
      .rd_hit                (rd_hit),
      .rd_value              (rd_value),
      .rd_rmw                (rd_rmw),
      .wr_en                 (wr_en),
      .wr_addr               (wr_addr),
      .wr_data               (wr_data),
      .priv                  (state.priv),
      .debug_mode            (state.debug_mode),
      .tvm                   (state.tvm),
      .fs                    (state.fs),
      .mcounteren            (state.mcounteren),
      .scounteren            (state.scounteren),
      .core_mtime            (core_mtime),
      .pmu_rd_addr           (pmu.rd_addr),
      .pmu_rd_data           (pmu.rd_data),
      .pmu_wr_valid          (pmu.wr_valid),
      .pmu_wr_addr           (pmu.wr_addr),
      .pmu_wr_data           (pmu.wr_data),
      .pmu_addr              (unused_pmu_addr),
      .sfence_valid          (sfence.valid),
      .sfence_out_vaddr_valid(sfence.vaddr_valid),
      .sfence_vaddr          (sfence.vaddr),
      .sfence_out_asid_valid (sfence.asid_valid),
      .sfence_out_asid       (sfence.asid),
      .sfence_busy           (sfence.busy)
  );

  // rd_hit of the monitor is used by the checker only (the access check decodes the
  // counter addresses itself)
  (* unused *) logic unused_pmu_rd_hit;
  assign unused_pmu_rd_hit = pmu.rd_hit;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  wh_csr_file u_file (
      .clk           (clk),
      .rst_n         (rst_n),
      .hart_id       (hart_id),
      .irq_m_ext     (irq_m_ext),
      .irq_s_ext     (irq_s_ext),
      .irq_m_timer   (irq_m_timer),
      .irq_m_soft    (irq_m_soft),
      .bus_err_valid (bus_err_valid),
      .bus_err_refill(bus_err_refill),
      .bus_err_line  (bus_err_line),
      .lcof_set      (pmu.ovf_irq),
      .fflags_accrue (trap.fflags_accrue),
      .fp_dirty      (trap.fp_dirty),
      .proto_err_valid(proto_err_valid),
      .proto_err_cause(proto_err_cause),
      .proto_err_id  (proto_err_id),
      .proto_err_more(proto_err_more),
      .rd_addr       (rd_addr),
      .rd_hit        (file_rd_hit),
      .rd_value      (file_rd_value),
      .rd_rmw        (file_rd_rmw),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .upd           (upd),
      .state         (state),
      .mip           (mip)
  );

  // ---------------------------------------------------------------------------
  // Debug triggers
  // ---------------------------------------------------------------------------
  logic trig_rd_hit;
  xlen_t trig_rd_value;

  wh_csr_trig u_trig (
      .clk        (clk),
      .rst_n      (rst_n),
      .priv       (state.priv),
      .debug_mode (state.debug_mode),
      .mstatus_mie(state.mie),
      .rd_addr    (rd_addr),
      .rd_hit     (trig_rd_hit),
      .rd_value   (trig_rd_value),
      .wr_en      (wr_en),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .trig       (status.trig)
  );

  // The trigger registers have no read side effect and no separate read-modify value
  assign rd_hit = file_rd_hit || trig_rd_hit;
  assign rd_value = trig_rd_hit ? trig_rd_value : file_rd_value;
  assign rd_rmw = trig_rd_hit ? trig_rd_value : file_rd_rmw;

  // ---------------------------------------------------------------------------
  // Trap entry, xRET, debug entry
  // ---------------------------------------------------------------------------
  wh_csr_trap #(
      .DM_HALT_ADDR     (DM_HALT_ADDR),
      .DM_EXCEPTION_ADDR(DM_EXCEPTION_ADDR)
  ) u_trap (
      .trap_valid    (trap.trap_valid),
      .trap_interrupt(trap.trap_interrupt),
      .trap_cause    (trap.trap_cause),
      .trap_tval     (trap.trap_tval),
      .trap_epc      (trap.trap_epc),
      .xret_valid    (trap.xret_valid),
      .xret_op       (trap.xret_op),
      .debug_entry   (trap.debug_entry),
      .debug_cause   (trap.debug_cause),
      .debug_pc      (trap.debug_pc),
      .priv          (state.priv),
      .debug_mode    (state.debug_mode),
      .medeleg       (state.medeleg),
      .mideleg       (state.mideleg),
      .mtvec_base    (state.mtvec_base),
      .mtvec_vectored(state.mtvec_vectored),
      .stvec_base    (state.stvec_base),
      .stvec_vectored(state.stvec_vectored),
      .mepc          (state.mepc),
      .sepc          (state.sepc),
      .dpc           (state.dpc),
      .mpp           (state.mpp),
      .spp           (state.spp),
      .dcsr_prv      (state.dcsr_prv),
      .target_pc     (trap.target_pc),
      .target_priv   (trap.target_priv),
      .upd           (upd)
  );

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  wh_csr_irq u_irq (
      .clk        (clk),
      .rst_n      (rst_n),
      .priv       (state.priv),
      .debug_mode (state.debug_mode),
      .dcsr_step  (state.dcsr_step),
      .mstatus_mie(state.mie),
      .mstatus_sie(state.sie),
      .mie        (state.mie_r),
      .mideleg    (state.mideleg),
      .mip        (mip),
      .debug_req  (debug_req),
      .irq_pending(trap.irq_pending),
      .irq_cause  (trap.irq_cause),
      .wfi_wakeup (trap.wfi_wakeup)
  );

  // ---------------------------------------------------------------------------
  // State to the ROB and the other units
  // ---------------------------------------------------------------------------
  logic ebreak_debug;

  always_comb begin
    ebreak_debug = state.debug_mode;
    if (state.priv == PRIV_M) ebreak_debug = ebreak_debug || state.dcsr_ebreakm;
    if (state.priv == PRIV_S) ebreak_debug = ebreak_debug || state.dcsr_ebreaks;
    if (state.priv == PRIV_U) ebreak_debug = ebreak_debug || state.dcsr_ebreaku;
  end

  assign trap.debug_req = debug_req && !state.debug_mode;
  assign trap.debug_step = state.dcsr_step && !state.debug_mode;
  assign trap.priv = state.priv;
  assign trap.debug_mode = state.debug_mode;
  assign trap.tsr = state.tsr;
  assign trap.tw = state.tw;
  assign trap.ebreak_debug = ebreak_debug;

  // wfi_wait and retire_count are not needed here (the monitor counts retirements)
  (* unused *) logic unused_trap_inputs;
  assign unused_trap_inputs = ^{trap.wfi_wait, trap.retire_count};

  assign status.priv = state.priv;
  assign status.ld_st_priv = state.mprv ? state.mpp : state.priv;
  assign status.sum = state.sum_perm;
  assign status.mxr = state.mxr;
  assign status.satp = '{
      mode: state.satp_sv39 ? SATP_MODE_SV39 : SATP_MODE_BARE,
      asid: state.satp_asid,
      ppn: {16'd0, state.satp_ppn}
  };
  assign status.mwhctl = state.mwhctl;
  assign status.fs = state.fs;
  assign status.frm = state.frm;

  assign pmu.stop_count = state.debug_mode && state.dcsr_stopcount;
  // The mode-inhibit bits of the counters treat debug mode as M
  assign pmu.count_priv = state.debug_mode ? PRIV_M : state.priv;

  // ---------------------------------------------------------------------------
  // Debug status: halted once the entry's flush is done and the store queue is empty
  // ---------------------------------------------------------------------------
  logic entry_wait_q;
  logic halted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_wait_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      entry_wait_q <= upd.dbg_enter;
      if (upd.dret) begin
        halted_q <= 1'b0;
      end else if (state.debug_mode && !entry_wait_q && !upd.dbg_enter && trap.sq_empty) begin
        halted_q <= 1'b1;
      end
    end
  end

  assign debug_mode = state.debug_mode;
  assign debug_halted = halted_q;

endmodule
