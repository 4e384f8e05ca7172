/*
 * D-cache secondary misses (event 31) and primary misses (event 30), registers chapter,
 * event table: four independent loads of one line that is not in the D-cache, all of
 * them in the 16-byte beat that the first load's refill brings first. The first load
 * allocates the MSHR (event 30 counts 1); the three others reach the D-cache while the
 * refill is outstanding (the bench memory answers after 100 cycles) and merge into that
 * MSHR (event 31 counts 3). When the critical beat arrives the four loads are answered
 * from the MSHR's line buffer or from the installed line, which event 31 does not count.
 * The same for a second line with the loads at offsets 0 and 8. The loads' values are
 * checked too. The counts are read after the loads have retired (a counter read includes
 * the events of every older instruction), and no younger load executes before the reads
 * (GROUP). Translation is off (no page-walk reads). The counter values are the
 * core's, so the program runs on the bench only (see programs.mk).
 */
#include "wh_test.h"

#define EV_DC_MISS 30
#define EV_DC_SECONDARY 31

/* Four loads of line lbl at offsets o0..o3 into a1..a4; s2/s3 get the event 31 and
 * event 30 counts of the group. Event 31 counts the loads of the load pipeline also on
 * a path that is flushed later: a CSR instruction is serializing but the instructions
 * after it are fetched and may execute before the flush that follows its retirement.
 * The loads' address therefore depends on the second counter read through 16 dependent
 * additions, so that no load of the group reaches the D-cache before that read has
 * retired and its flush has removed the younger instructions. */
.macro GROUP lbl, o0, o1, o2, o3
  fence
  la t4, \lbl
  csrr s0, mhpmcounter3
  csrr s1, mhpmcounter4
  andi t5, s1, 0
  .rept 16
  add t5, t5, t5
  .endr
  add t4, t4, t5
  ld a1, \o0(t4)
  ld a2, \o1(t4)
  ld a3, \o2(t4)
  ld a4, \o3(t4)
  csrr s2, mhpmcounter3
  csrr s3, mhpmcounter4
  /* No later load may reach the D-cache before these reads: the branch (always taken,
   * not in the BTB) resolves only with s3, and the path fetched before it resolves is a
   * jump to itself. */
  bgez s3, .Lgo\@
.Lspin\@:
  j .Lspin\@
.Lgo\@:
  sub s2, s2, s0
  sub s3, s3, s1
.endm

  .text
  .globl main
main:
  li t0, EV_DC_SECONDARY
  csrw mhpmevent3, t0
  li t0, EV_DC_MISS
  csrw mhpmevent4, t0

  GROUP line_a, 0, 0, 0, 0
  WH_EXPECT s2, 3
  WH_EXPECT s3, 1
  li t0, 0x0123456789abcdef
  WH_EXPECT_REG a1, t0
  WH_EXPECT_REG a2, t0
  WH_EXPECT_REG a3, t0
  WH_EXPECT_REG a4, t0

  GROUP line_b, 0, 8, 0, 8
  WH_EXPECT s2, 3
  WH_EXPECT s3, 1
  li t0, 0x1111222233334444
  WH_EXPECT_REG a1, t0
  WH_EXPECT_REG a3, t0
  li t0, 0x5555666677778888
  WH_EXPECT_REG a2, t0
  WH_EXPECT_REG a4, t0
  WH_PASS

  .data
  .balign 64
line_a:
  .dword 0x0123456789abcdef, 1, 2, 3, 4, 5, 6, 7
line_b:
  .dword 0x1111222233334444, 0x5555666677778888, 2, 3, 4, 5, 6, 7
