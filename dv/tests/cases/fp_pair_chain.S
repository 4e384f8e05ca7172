/*
 * FP pair add chain for the FP grouping measurement, beside the integer add chain in
 * the same program. FP region (the wh_perf marks): 256 iterations of a loop body of 32
 * dependent FP operations, FADD.D and FMUL.D alternating, each reading the previous
 * one's result in f12 (every FMUL.D is the tail of a candidate FP pair whose head is
 * the FADD.D before it), plus the loop counter and branch (an independent integer
 * chain). f12 ends at 256 * 16 = 4096.0 (adds of 1.0, multiplies by 1.0: exact).
 * Integer region (wh_perf_int: mcycle, minstret at its start and end): the add_chain
 * body, 256 x 32 dependent add/addi in a2, a2 = 16384.
 * wh_perf_chain and wh_perf_int_chain give each region's chain length; wh_perf_fp says
 * what the FP region guarantees to the bench (wh_tb_perf): FP instructions issued and
 * retired (bit 0), FP pairs formed (bit 1, grouping on), no FP pair (bit 2, grouping
 * off). crt0.S (WH_FP) selects the FP events on mhpmcounter8..10.
 * Built with WH_GROUPING_OFF (program fp_pair_chain_nogroup), it clears the grouping
 * enable (bit 0 of the custom CSR mwhctl) around both regions: that form runs on the
 * core only.
 */
#include "wh_test.h"
#include "wh_fp_test.h"

#define CHAIN_ITERATIONS 256

  .data
  .balign 8
  .globl wh_perf_chain
wh_perf_chain:
  .dword CHAIN_ITERATIONS * 32
  .globl wh_perf_int_chain
wh_perf_int_chain:
  .dword CHAIN_ITERATIONS * 32
  .globl wh_perf_fp
wh_perf_fp:
#ifdef WH_GROUPING_OFF
  .dword 5
#else
  .dword 3
#endif
  .globl wh_perf_int
wh_perf_int:
  .zero 32

  .text
  .globl main
main:
#ifdef WH_GROUPING_OFF
  csrci WH_CSR_MWHCTL, 1
#endif
  li t0, 0x3ff0000000000000
  fmv.d.x f13, t0
  fmv.d.x f14, t0
  fmv.d.x f12, zero
  li a1, CHAIN_ITERATIONS
  WH_PERF_MARK 0
  .balign 16
1:
  .rept 16
  fadd.d f12, f12, f13
  fmul.d f12, f12, f14
  .endr
  addi a1, a1, -1
  bnez a1, 1b
  WH_PERF_MARK 1

  # Integer add chain, measured into wh_perf_int
  li a1, CHAIN_ITERATIONS
  li a2, 0
  li a3, 1
  la t4, wh_perf_int
  csrr t5, mcycle
  csrr t6, minstret
  sd t5, 0(t4)
  sd t6, 8(t4)
  .balign 16
2:
  .rept 16
  add a2, a2, a3
  addi a2, a2, 3
  .endr
  addi a1, a1, -1
  bnez a1, 2b
  csrr t5, mcycle
  csrr t6, minstret
  la t4, wh_perf_int
  sd t5, 16(t4)
  sd t6, 24(t4)
#ifdef WH_GROUPING_OFF
  csrsi WH_CSR_MWHCTL, 1
#endif
  fmv.x.d t1, f12
  WH_EXPECT t1, 0x40b0000000000000
  WH_EXPECT a2, CHAIN_ITERATIONS * 64
  WH_PASS
