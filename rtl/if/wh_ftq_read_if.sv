// wh_ftq_read_if: PC read ports of the fetch target queue, N ports.
//
// Combinational: for rd_idx[i] the FTQ returns the fetch block's start address
// (rd_block_pc) and the address predicted to follow the block (rd_next_pc: the predicted
// target of its taken transfer, or the sequential block). A reader forms an instruction
// PC as rd_block_pc + 2 * ftq_offset. The entry stays valid until its last instruction
// commits, so every in-flight instruction can read its own entry.
interface wh_ftq_read_if #(
  parameter int unsigned N = 1
);
  import wh_core_pkg::*;

  ftq_idx_t [N-1:0] rd_idx;
  vaddr_t [N-1:0] rd_block_pc;
  vaddr_t [N-1:0] rd_next_pc;

  modport reader(output rd_idx, input rd_block_pc, rd_next_pc);
  modport ftq(input rd_idx, output rd_block_pc, rd_next_pc);
endinterface
