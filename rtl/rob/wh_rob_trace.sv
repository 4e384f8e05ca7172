// wh_rob_trace: commit trace port stage.
//
// Function: takes the retired slots of commit cycle c (registered by wh_rob at the end of
//   c) and, in c+1, reads each retired destination back from the physical register file
//   of its class (wh_prf_read_if, integer or FP file, addressed and selected from those
//   registers), forms each pc from the FTQ block base and the parcel offset (no adder),
//   adds the trap record of the event taken in c (its trap stage is c+1) and registers
//   the whole record. rd_fp marks a slot whose rd is an FP register (with rd_valid only).
// Latency: the record of commit cycle c is on wh_trace_if in c+2; every output is a
//   register; a cycle without retirement or trap drives valid 0, count 0, trap_valid 0.
// Handshakes: none.
module wh_rob_trace
  import wh_isa_pkg::*;
  import wh_core_pkg::*;
  import wh_rob_pkg::*;
#(
  parameter int unsigned W = 4
) (
  input  logic                    clk,
  input  logic                    rst_n,
  // Retired slots of commit cycle c, registered (valid in c+1)
  input  logic        [W-1:0]     cm_valid,
  input  logic        [    2:0]   cm_count,
  input  logic        [W-1:0][63:4] cm_block_pc,
  input  ftq_offset_t [W-1:0]     cm_offset,
  input  insn_t       [W-1:0]     cm_insn,
  input  areg_t       [W-1:0]     cm_rd,
  input  logic        [W-1:0]     cm_rd_valid,
  input  logic        [W-1:0]     cm_rd_fp,
  input  preg_t       [W-1:0]     cm_pdst,
  input  priv_e                   cm_priv,
  // Trap record of the event taken in c (its trap stage is c+1)
  input  trace_trap_t             trap,
  // Register-file read-back
  output preg_t       [W-1:0]     rf_preg,
  output logic        [W-1:0]     rf_fp,
  input  xlen_t       [W-1:0]     rf_data,
  // Trace port
  output logic        [W-1:0]     tr_valid,
  output logic        [    2:0]   tr_retire_count,
  output vaddr_t      [W-1:0]     tr_pc,
  output insn_t       [W-1:0]     tr_insn,
  output logic        [W-1:0]     tr_rd_valid,
  output logic        [W-1:0]     tr_rd_fp,
  output areg_t       [W-1:0]     tr_rd,
  output xlen_t       [W-1:0]     tr_rd_data,
  output priv_e                   tr_priv,
  output trace_trap_t             tr_trap
);

  assign rf_preg = cm_pdst;
  assign rf_fp = cm_rd_fp;

  // Control fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tr_valid <= '0;
      tr_retire_count <= '0;
      tr_rd_valid <= '0;
      tr_rd_fp <= '0;
      tr_priv <= PRIV_M;
      tr_trap <= '0;
    end else begin
      tr_valid <= cm_valid;
      tr_retire_count <= cm_count;
      tr_rd_valid <= cm_valid & cm_rd_valid;
      tr_rd_fp <= cm_valid & cm_rd_valid & cm_rd_fp;
      tr_priv <= cm_priv;
      tr_trap <= trap;
    end
  end

  // Datapath fields, not reset: zero in slots that did not retire (cm_valid is reset), so
  // the port is defined from the first cycle of reset on
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < W; j++) begin
      tr_pc[j] <= cm_valid[j] ? {cm_block_pc[j], cm_offset[j], 1'b0} : '0;
      tr_insn[j] <= cm_valid[j] ? cm_insn[j] : '0;
      tr_rd[j] <= cm_valid[j] ? cm_rd[j] : '0;
      tr_rd_data[j] <= (cm_valid[j] && cm_rd_valid[j]) ? rf_data[j] : '0;
    end
  end

endmodule
