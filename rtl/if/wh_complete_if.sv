// wh_complete_if: completion of executed instructions to the ROB (WB stage).
//
// Each source completes at most one instruction a cycle; a pair completes its head and
// its tail in consecutive cycles on the same lane. A completion carries the exception
// detected in execution (with tval); the ROB records it and raises it at commit.
// Completions of killed or squashed instructions are never sent.
interface wh_complete_if;
  import wh_core_pkg::*;

  complete_t alu0;        // lane 0: ALU, branch tails, CSR / SFENCE.VMA at the head
  complete_t alu1;        // lane 1: ALU, store-tail address (also in store_addr below)
  complete_t bru;
  complete_t mdu;
  complete_t load;
  complete_t store;       // store address and data both written into the store queue
  complete_t lsu_head;    // AMO, LR/SC and I/O accesses performed at the ROB head
  complete_t fp0;         // P6: FMA pipe 0 (a pair's head and tail in turn), FMISC, FCVT
  complete_t fp1;         // P7: FMA pipe 1, FMV.F.X, FCVT from integer
  complete_t fdiv;        // FP divide and square root

  modport exe(output alu0, alu1, bru, mdu, fp0, fp1, fdiv);
  modport lsu(output load, store, lsu_head);
  modport rob(input alu0, alu1, bru, mdu, load, store, lsu_head, fp0, fp1, fdiv);
endinterface
