/*
 * Streaming loads that miss the L1: one doubleword load per 64-byte line over
 * 128 KiB that the program has never touched (four times the L1), so every
 * load misses and the refills stream from AXI. The loads are independent (all
 * write t0 and read only the address register), so the D-cache's MSHRs are
 * the limit. mcycle and minstret are stored to wh_perf around the loop; the
 * bench prints the bytes a cycle brought by the refills (64 per load) against
 * the requirement's 4 bytes a cycle (program stream). Unwritten memory reads
 * as zero in the bench and on QEMU, so t0 ends as 0.
 */
#include "wh_test.h"

#define STREAM_BASE 0x80200000
#define STREAM_LINES 2048

  .text
  .globl main
main:
  li a0, STREAM_BASE
  li a1, STREAM_LINES / 16
  li t0, 1
  WH_PERF_MARK 0
  .balign 16
1:
  ld t0, 0(a0)
  ld t0, 64(a0)
  ld t0, 128(a0)
  ld t0, 192(a0)
  ld t0, 256(a0)
  ld t0, 320(a0)
  ld t0, 384(a0)
  ld t0, 448(a0)
  ld t0, 512(a0)
  ld t0, 576(a0)
  ld t0, 640(a0)
  ld t0, 704(a0)
  ld t0, 768(a0)
  ld t0, 832(a0)
  ld t0, 896(a0)
  ld t0, 960(a0)
  addi a0, a0, 1024
  addi a1, a1, -1
  bnez a1, 1b
  WH_PERF_MARK 1
  WH_EXPECT t0, 0
  WH_PASS
