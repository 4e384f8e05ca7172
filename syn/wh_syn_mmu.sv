// wh_syn_mmu: synthesis top for wh_mmu alone (unit-by-unit flow), not part of the design.
//
// Function: wh_mmu with the configuration record that CONFIG selects (as in wh_core): the
//   TLB sizes and walkers of that record. Its interface ports are passed through (the
//   flow makes one port of each signal of an interface port; the MMU's interfaces have no
//   parameters). No logic.
// Latency and handshakes: those of wh_mmu.
module wh_syn_mmu #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG)
) (
  // Clock and synchronous reset
  input logic           clk,
  input logic           rst_n,
  // Interfaces of wh_mmu, passed through
  wh_tlb_if.mmu         itlb,
  wh_tlb_if.mmu         dtlb,
  wh_ptw_if.walker      ptw,
  wh_sfence_if.mmu      sfence,
  wh_csr_status_if.sink status,
  wh_perf_if.mmu_src    perf
);

  wh_mmu #(
      .CFG(CFG)
  ) u_mmu (
      .clk   (clk),
      .rst_n (rst_n),
      .itlb  (itlb),
      .dtlb  (dtlb),
      .ptw   (ptw),
      .sfence(sfence),
      .status(status),
      .perf  (perf)
  );

endmodule
