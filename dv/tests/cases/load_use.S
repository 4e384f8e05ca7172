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
 * loop (64 iterations of 16 loads), and to wh_perf_short around the same loop
 * run for 32 iterations; wh_perf_loads holds the two load counts. The bench
 * takes the slope between the two runs, (cycles of the long run - cycles of
 * the short run) / (1024 - 512) loads, so that the figure carries no setup
 * overhead (counter reads, loop entry and exit), and prints the long run's
 * cycles per load too (program load_use). Both runs start the same way: the
 * marks' stores drain (fence) before the walk, so that their D-cache writes
 * meet none of its loads. Each run has its own copy of the walk; their code
 * and their loop branches start cold alike.
 */
#include "wh_test.h"

#define RING_ENTRIES 64
#define WALK_ITERATIONS 64
#define SHORT_ITERATIONS 32
#define LOADS_PER_ITERATION 16

/* Stores mcycle and minstret at \base + \offset and \base + \offset + 8 */
.macro MARK base, offset
  csrr t5, mcycle
  csrr t6, minstret
  la t4, \base
  sd t5, \offset(t4)
  sd t6, (\offset + 8)(t4)
.endm

/* \iterations passes of LOADS_PER_ITERATION dependent loads through a0 */
.macro WALK iterations
  li a1, \iterations
  .balign 16
.Lwalk\@:
  .rept LOADS_PER_ITERATION
  ld a0, 0(a0)
  .endr
  addi a1, a1, -1
  bnez a1, .Lwalk\@
.endm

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
  /* Long run, marked in wh_perf. The mark's stores drain before the walk (fence), so
     that their D-cache writes meet none of its loads; the short run starts the same way. */
  MARK wh_perf, 0
  fence
  WALK WALK_ITERATIONS
  MARK wh_perf, 16
  /* 64 x 16 loads from ring[0] end at ring[(1024) % 64] = ring[0] */
  la t0, ring
  WH_EXPECT_REG a0, t0
  fence
  /* Short run, marked in wh_perf_short */
  MARK wh_perf_short, 0
  fence
  WALK SHORT_ITERATIONS
  MARK wh_perf_short, 16
  /* 32 x 16 loads from ring[0] end at ring[512 % 64] = ring[0] */
  la t0, ring
  WH_EXPECT_REG a0, t0
  WH_PASS

  .data
  .balign 8
  .globl wh_perf_short
wh_perf_short:
  .zero 32
  .globl wh_perf_loads
wh_perf_loads:
  .dword WALK_ITERATIONS * LOADS_PER_ITERATION
  .dword SHORT_ITERATIONS * LOADS_PER_ITERATION
  .balign 64
ring:
  .space RING_ENTRIES * 8
