/*
 * Dependent single-cycle add chain for the grouping measurement: 256
 * iterations of a loop body of 32 instructions (add and addi alternating),
 * each reading the previous one's result in a2, plus the loop counter and
 * branch (an independent chain). Expected a2 = 256 * 16 * (1 + 3) = 16384.
 * mcycle and minstret are stored to wh_perf before and after the loop; the
 * IPC figure itself comes from the bench's counters.
 * Built with WH_GROUPING_OFF (program add_chain_nogroup), it clears the MOP
 * grouping enable (bit 0 of the custom CSR mwhctl) before the loop and sets it
 * again after: the A/B measurement. That form runs on the core only.
 */
#include "wh_test.h"

#define CHAIN_ITERATIONS 256

  .text
  .globl main
main:
#ifdef WH_GROUPING_OFF
  csrci WH_CSR_MWHCTL, 1
#endif
  li a1, CHAIN_ITERATIONS
  li a2, 0
  li a3, 1
  WH_PERF_MARK 0
  .balign 16
1:
  .rept 16
  add a2, a2, a3
  addi a2, a2, 3
  .endr
  addi a1, a1, -1
  bnez a1, 1b
  WH_PERF_MARK 1
#ifdef WH_GROUPING_OFF
  csrsi WH_CSR_MWHCTL, 1
#endif
  WH_EXPECT a2, CHAIN_ITERATIONS * 64
  WH_PASS
