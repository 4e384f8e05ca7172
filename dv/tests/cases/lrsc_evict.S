/*
 * LR/SC under eviction pressure (machine mode, both configurations).
 * A counter line and many other lines of the same D-cache set (4 KiB apart, the
 * same set in both configurations) compete for the set's ways:
 *   - constrained loops: LR, ADDI, SC, BNEZ (the architecture's constrained
 *     LR/SC loop) incrementing the counter, 24 times; before each LR, a load of
 *     the counter and a divide chain of 1 to 3 divides; after each SC, loads of
 *     16 fresh lines of the set, which issue during the divide chain, so that
 *     their refills install into the set around the LR and SC. Every SC must
 *     succeed at its first attempt: a retry
 *     adds instructions to the commit log, which then differs from the
 *     reference model's and QEMU's. The counter must end at 24;
 *   - unconstrained sequences: LR, 12 loads of fresh lines of the set and a
 *     divide chain, then an SC of the loaded value with x0 as destination (it
 *     may fail in the core; its memory effect is the same either way), 8
 *     times: the test checks that they do not hang and leave the counter as
 *     it was.
 * Ends with PASS.
 */
#include "wh_test.h"

#define COUNTER 0x80100000
#define CONF_BASE 0x80200000
#define WAY_STRIDE 4096

  .text
  .globl main
main:
  li s1, COUNTER
  sd zero, 0(s1)
  li s0, CONF_BASE
  li s2, 24
  li s3, 0
  li t5, 1
  li s4, WAY_STRIDE

c_outer:
  /* The counter line is present when the LR runs; the loads after the SC (below) are
   * issued while the divide chain runs, before the LR reaches the ROB head, and their
   * refills install into the counter's set while the LR/SC runs. The chain's length
   * (1 to 3 divides) moves the LR against those refills from iteration to iteration. */
  ld t0, 0(s1)
  mv t3, s2
  div t3, t3, t5
  andi t4, s2, 1
  bnez t4, 1f
  div t3, t3, t5
1:
  andi t4, s2, 2
  bnez t4, 2f
  div t3, t3, t5
2:
  j c_loop

  /* The loop in one 64-byte line, so that its fetch is one I-cache line. */
  .balign 64
c_loop:
  lr.d t0, (s1)
  addi t0, t0, 1
  sc.d t1, t0, (s1)
  bnez t1, c_loop
  /* Loads of 16 fresh lines of the set, independent of the SC. */
  .rept 16
  ld t2, 0(s0)
  add s0, s0, s4
  .endr
  addi s3, s3, 1
  addi s2, s2, -1
  bnez s2, c_outer

  ld t0, 0(s1)
  WH_EXPECT t0, 24
  WH_EXPECT s3, 24

  /* Unconstrained: loads between LR and SC; the SC rewrites the loaded value. */
  li s2, 8
u_outer:
  lr.d t0, (s1)
  .rept 12
  ld t2, 0(s0)
  add s0, s0, s4
  .endr
  mv t3, s2
  div t3, t3, t5
  div t3, t3, t5
  sc.d x0, t0, (s1)
  addi s2, s2, -1
  bnez s2, u_outer

  ld t0, 0(s1)
  WH_EXPECT t0, 24
  li a0, 0
  ret
