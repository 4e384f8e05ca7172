/*
 * L1-hit load-to-use latency: a ring of 64 doublewords in one 512-byte block
 * (all L1-resident after the first pass), each holding the address of the
 * next, walked by a chain of dependent loads (ld a0, 0(a0)). Each load's
 * address is the previous load's data, so the loop runs at one load per
 * load-to-use latency plus the address generation: with the architecture's
 * timing (consumer EX 3 cycles after the load's AGU cycle), a dependent load
 * is selected 3 cycles after its producer, so the measured region takes about
 * 3 cycles per load. The loop counter and branch form an independent chain.
 * The first pass warms the cache and is outside the measured region.
 * mcycle and minstret are stored to wh_perf before and after the measured
 * loop; the bench prints cycles per load (program load_use).
 */
#include "wh_test.h"

#define RING_ENTRIES 64
#define WALK_ITERATIONS 64

  .text
  .globl main
main:
  /* Build the ring: ring[i] = &ring[(i + 1) % RING_ENTRIES] */
  la t0, ring
  li t1, RING_ENTRIES - 1
  mv t2, t0
1:
  addi t3, t2, 8
  sd t3, 0(t2)
  mv t2, t3
  addi t1, t1, -1
  bnez t1, 1b
  sd t0, 0(t2)
  /* Warm-up pass: every line of the ring into the L1 */
  mv a0, t0
  li t1, RING_ENTRIES
2:
  ld a0, 0(a0)
  addi t1, t1, -1
  bnez t1, 2b
  fence
  li a1, WALK_ITERATIONS
  WH_PERF_MARK 0
  .balign 16
3:
  .rept 16
  ld a0, 0(a0)
  .endr
  addi a1, a1, -1
  bnez a1, 3b
  WH_PERF_MARK 1
  /* 64 x 16 loads from ring[0] end at ring[(1024) % 64] = ring[0] */
  la t0, ring
  WH_EXPECT_REG a0, t0
  WH_PASS

  .data
  .balign 64
ring:
  .space RING_ENTRIES * 8
