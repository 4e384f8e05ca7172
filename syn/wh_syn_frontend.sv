// wh_syn_frontend: synthesis top for wh_frontend alone (unit-by-unit flow), not part of
// the design.
//
// Function: wh_frontend with each interface port brought out as the signals of that
//   interface. The flow makes one port of each signal of an interface port, but builds
//   the interface with its default parameters; the front end's FTQ read ports for
//   execute (N = 3), commit and rename (N = 4 in vision-host) are not the default one, so
//   those three interfaces are instantiated here and their signals are flat ports. No
//   logic.
// Latency and handshakes: those of wh_frontend.
module wh_syn_frontend (
  // Clock and synchronous reset
  input  logic                             clk,
  input  logic                             rst_n,
  // Reset pc
  input  wh_core_pkg::vaddr_t              boot_addr,
  // Interfaces of wh_frontend, passed through
  wh_icache_if.fetch                       icache_o,
  wh_mpt_if.frontend                       mpt_o,
  wh_fetch_if.frontend                     fetch_o,
  wh_ftq_read_if.ftq                       ftq_dec_rd,
  wh_branch_if.sink                        branch_i,
  wh_flush_if.sink                         flush_i,
  wh_commit_if.sink                        commit_i,
  wh_csr_status_if.sink                    csr_i,
  wh_perf_if.frontend_src                  perf_o,
  // FTQ PC reads of execute (N = 3)
  input  wh_core_pkg::ftq_idx_t [2:0] ftq_exe_rd_idx,
  output wh_core_pkg::vaddr_t   [2:0] ftq_exe_rd_block_pc,
  output wh_core_pkg::vaddr_t   [2:0] ftq_exe_rd_next_pc,
  // FTQ PC reads of commit, one per commit slot
  input  wh_core_pkg::ftq_idx_t [3:0] ftq_cm_rd_idx,
  output wh_core_pkg::vaddr_t   [3:0] ftq_cm_rd_block_pc,
  output wh_core_pkg::vaddr_t   [3:0] ftq_cm_rd_next_pc,
  // FTQ PC reads of rename, one per rename slot
  input  wh_core_pkg::ftq_idx_t [3:0] ftq_rn_rd_idx,
  output wh_core_pkg::vaddr_t   [3:0] ftq_rn_rd_block_pc,
  output wh_core_pkg::vaddr_t   [3:0] ftq_rn_rd_next_pc
);

  wh_ftq_read_if #(.N(3)) ftq_exe_rd ();
  wh_ftq_read_if #(.N(4)) ftq_cm_rd ();
  wh_ftq_read_if #(.N(4)) ftq_rn_rd ();

  assign ftq_exe_rd.rd_idx = ftq_exe_rd_idx;
  assign ftq_exe_rd_block_pc = ftq_exe_rd.rd_block_pc;
  assign ftq_exe_rd_next_pc = ftq_exe_rd.rd_next_pc;
  assign ftq_cm_rd.rd_idx = ftq_cm_rd_idx;
  assign ftq_cm_rd_block_pc = ftq_cm_rd.rd_block_pc;
  assign ftq_cm_rd_next_pc = ftq_cm_rd.rd_next_pc;
  assign ftq_rn_rd.rd_idx = ftq_rn_rd_idx;
  assign ftq_rn_rd_block_pc = ftq_rn_rd.rd_block_pc;
  assign ftq_rn_rd_next_pc = ftq_rn_rd.rd_next_pc;

  wh_frontend u_frontend (
      .clk       (clk),
      .rst_n     (rst_n),
      .boot_addr (boot_addr),
      .icache_o  (icache_o),
      .mpt_o     (mpt_o),
      .fetch_o   (fetch_o),
      .ftq_exe_rd(ftq_exe_rd),
      .ftq_cm_rd (ftq_cm_rd),
      .ftq_dec_rd(ftq_dec_rd),
      .ftq_rn_rd (ftq_rn_rd),
      .branch_i  (branch_i),
      .flush_i   (flush_i),
      .commit_i  (commit_i),
      .csr_i     (csr_i),
      .perf_o    (perf_o)
  );

endmodule
