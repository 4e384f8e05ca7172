// wh_syn_rob: synthesis top for wh_rob alone (unit-by-unit flow), not part of the design.
//
// Function: wh_rob with the configuration record that CONFIG selects (as in wh_core) and
//   each interface port brought out as the signals of that interface. The flow makes one
//   port of each signal of an interface port, but builds the interface with its default
//   parameters; the ROB's allocation, commit, trace, register-file read and FTQ read
//   interfaces have one slot or port per commit lane (W = decode_width: 4 in vision-host,
//   2 in bringup-min), so they are instantiated here and their signals are flat ports.
//   The other interfaces have no parameters and are passed through. No logic.
// Latency and handshakes: those of wh_rob.
module wh_syn_rob #(
  parameter int unsigned CONFIG = wh_cfg_pkg::CFG_VISION_HOST,
  localparam wh_cfg_pkg::cfg_t CFG = wh_cfg_pkg::cfg_select(CONFIG),
  localparam int unsigned W = CFG.decode_width
) (
  // Clock and synchronous reset
  input  logic                                      clk,
  input  logic                                      rst_n,
  // Interfaces of wh_rob without parameters, passed through
  wh_complete_if.rob                                complete,
  wh_branch_if.sink                                 branch,
  wh_flush_if.rob                                   flush,
  wh_trap_if.rob                                    trap,
  wh_perf_if.rob_src                                perf,
  // Dispatch (wh_rob_alloc_if, rob side), one slot per lane
  input  logic                  [W-1:0]             alloc_valid,
  input  wh_core_pkg::rob_entry_t [W-1:0]           alloc_entry,
  output wh_core_pkg::rob_ptr_t                     alloc_tail,
  output logic [wh_core_pkg::ROB_IDX_BITS:0]        alloc_free_count,
  // Retirement (wh_commit_if, rob side), one slot per lane
  output wh_core_pkg::commit_slot_t [W-1:0]         commit_slot,
  output logic                                      commit_ftq_release,
  output wh_core_pkg::ftq_idx_t                     commit_ftq_release_idx,
  output wh_core_pkg::rob_ptr_t                     commit_head,
  output logic                                      commit_head_valid,
  input  logic                                      commit_sq_empty,
  // FTQ PC reads (wh_ftq_read_if, reader side), one per commit slot; the ROB reads the
  // block address only, so the interface's next address is left out
  output wh_core_pkg::ftq_idx_t [W-1:0]             ftq_rd_idx,
  input  wh_core_pkg::vaddr_t   [W-1:0]             ftq_rd_block_pc,
  // Commit trace (wh_trace_if, rob side), one slot per lane
  output logic                  [W-1:0]             trace_valid,
  output logic                  [2:0]               trace_retire_count,
  output wh_core_pkg::vaddr_t   [W-1:0]             trace_pc,
  output wh_isa_pkg::insn_t     [W-1:0]             trace_insn,
  output logic                  [W-1:0]             trace_rd_valid,
  output logic                  [W-1:0]             trace_rd_fp,
  output wh_isa_pkg::areg_t     [W-1:0]             trace_rd,
  output wh_isa_pkg::xlen_t     [W-1:0]             trace_rd_data,
  output wh_isa_pkg::priv_e                         trace_priv,
  output logic                                      trace_trap_valid,
  output logic                                      trace_trap_interrupt,
  output logic                                      trace_trap_debug,
  output wh_isa_pkg::xlen_t                         trace_trap_cause,
  output wh_isa_pkg::xlen_t                         trace_trap_tval,
  output wh_core_pkg::vaddr_t                       trace_trap_epc,
  output wh_isa_pkg::priv_e                         trace_trap_priv,
  // Register-file read-back for the trace (wh_prf_read_if, reader side), one per lane
  output wh_core_pkg::preg_t    [W-1:0]             prf_rd_preg,
  output logic                  [W-1:0]             prf_rd_fp,
  input  wh_isa_pkg::xlen_t     [W-1:0]             prf_rd_data
);

  wh_rob_alloc_if #(.WIDTH(W)) alloc ();
  wh_commit_if #(.WIDTH(W)) commit ();
  wh_ftq_read_if #(.N(W)) ftq ();
  wh_trace_if #(.WIDTH(W)) trace ();
  wh_prf_read_if #(.N(W)) prf ();

  assign alloc.valid = alloc_valid;
  assign alloc.entry = alloc_entry;
  assign alloc_tail = alloc.tail;
  assign alloc_free_count = alloc.free_count;

  assign commit_slot = commit.slot;
  assign commit_ftq_release = commit.ftq_release;
  assign commit_ftq_release_idx = commit.ftq_release_idx;
  assign commit_head = commit.head;
  assign commit_head_valid = commit.head_valid;
  assign commit.sq_empty = commit_sq_empty;

  assign ftq_rd_idx = ftq.rd_idx;
  assign ftq.rd_block_pc = ftq_rd_block_pc;

  assign trace_valid = trace.valid;
  assign trace_retire_count = trace.retire_count;
  assign trace_pc = trace.pc;
  assign trace_insn = trace.insn;
  assign trace_rd_valid = trace.rd_valid;
  assign trace_rd_fp = trace.rd_fp;
  assign trace_rd = trace.rd;
  assign trace_rd_data = trace.rd_data;
  assign trace_priv = trace.priv;
  assign trace_trap_valid = trace.trap_valid;
  assign trace_trap_interrupt = trace.trap_interrupt;
  assign trace_trap_debug = trace.trap_debug;
  assign trace_trap_cause = trace.trap_cause;
  assign trace_trap_tval = trace.trap_tval;
  assign trace_trap_epc = trace.trap_epc;
  assign trace_trap_priv = trace.trap_priv;

  assign prf_rd_preg = prf.rd_preg;
  assign prf_rd_fp = prf.rd_fp;
  assign prf.rd_data = prf_rd_data;

  wh_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc),
      .complete(complete),
      .commit  (commit),
      .branch  (branch),
      .flush   (flush),
      .ftq     (ftq),
      .trap    (trap),
      .trace   (trace),
      .prf     (prf),
      .perf    (perf)
  );

endmodule
