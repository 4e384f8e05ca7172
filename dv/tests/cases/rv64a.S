/*
 * RV64A: LR/SC success and failure, every AMO in .W and .D form.
 * LR/SC: a store-conditional after a matching load-reserved succeeds (rd = 0)
 * and writes; one with no reservation fails (rd = 1) and does not write; any
 * SC, successful or not, clears the reservation; an SC to another cache line
 * than the reservation fails. LR.W sign-extends. A retry loop of LR/SC
 * increments a counter. AMOs return the old value (sign-extended for .W),
 * write the combined value, and a .W AMO on the upper word of a doubleword
 * leaves the lower word unchanged. Ordering bits (aq, rl) appear on some.
 * Expected values follow the instruction definitions of the RISC-V
 * unprivileged specification (computed with an independent model of them).
 */
#include "wh_test.h"

/* .W AMO on the word at a1 (upper half of a doubleword). */
.macro T_AMOW inst, init, src, rd_res, mem_res
  li t0, \init
  sw t0, 0(a1)
  li a2, \src
  \inst a3, a2, (a1)
  WH_EXPECT a3, \rd_res
  lwu a4, 0(a1)
  WH_EXPECT a4, \mem_res
.endm

/* .D AMO on the doubleword at a5. */
.macro T_AMOD inst, init, src, rd_res, mem_res
  li t0, \init
  sd t0, 0(a5)
  li a2, \src
  \inst a3, a2, (a5)
  WH_EXPECT a3, \rd_res
  ld a4, 0(a5)
  WH_EXPECT a4, \mem_res
.endm

  .data
  .balign 64
line_a:
  .dword 0x5a5a5a5a5a5a5a5a
  .dword 0
  .zero 48
line_b:
  .dword 0x1111111111111111
  .zero 56
counter:
  .dword 0

  .text
  .globl main
main:
  la a1, line_a
  la a5, line_b

  # LR.W / SC.W success, sign extension of LR.W.
  li t0, 0x80000000
  sw t0, 8(a1)
  addi a6, a1, 8
  lr.w a3, (a6)
  WH_EXPECT a3, 0xffffffff80000000
  li a2, 0x1234
  sc.w a4, a2, (a6)
  WH_EXPECT a4, 0
  lw a3, 8(a1)
  WH_EXPECT a3, 0x1234
  # SC.W with the reservation already used fails and does not write.
  li a2, 0x5678
  sc.w a4, a2, (a6)
  WH_EXPECT a4, 1
  lw a3, 8(a1)
  WH_EXPECT a3, 0x1234

  # LR.D / SC.D success.
  lr.d.aq a3, (a5)
  WH_EXPECT a3, 0x1111111111111111
  li a2, 0x2222222222222222
  sc.d.rl a4, a2, (a5)
  WH_EXPECT a4, 0
  ld a3, 0(a5)
  WH_EXPECT a3, 0x2222222222222222
  # SC.D after the successful SC fails.
  li a2, 0x3333333333333333
  sc.d a4, a2, (a5)
  WH_EXPECT a4, 1
  ld a3, 0(a5)
  WH_EXPECT a3, 0x2222222222222222

  # Reservation on line_a, SC to line_b fails; the failed SC also clears the
  # reservation, so the next SC to line_a fails.
  lr.d a3, (a1)
  WH_EXPECT a3, 0x5a5a5a5a5a5a5a5a
  li a2, 0x4444
  sc.d a4, a2, (a5)
  WH_EXPECT a4, 1
  ld a3, 0(a5)
  WH_EXPECT a3, 0x2222222222222222
  sc.d a4, a2, (a1)
  WH_EXPECT a4, 1
  ld a3, 0(a1)
  WH_EXPECT a3, 0x5a5a5a5a5a5a5a5a

  # LR/SC retry loop: ten atomic increments.
  la a6, counter
  li a7, 10
1:
  lr.d.aqrl t0, (a6)
  addi t0, t0, 3
  sc.d.aqrl t1, t0, (a6)
  bnez t1, 1b
  addi a7, a7, -1
  bnez a7, 1b
  ld a3, 0(a6)
  WH_EXPECT a3, 30

  # AMOs. The .W forms work on the upper word of line_a's first doubleword.
  addi a1, a1, 4
  T_AMOW amoswap.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0x7ffffff5
  T_AMOW amoadd.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0xfffffff8
  T_AMOW amoadd.w, 0xffffffff, 0x1, 0xffffffffffffffff, 0x0
  T_AMOW amoxor.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0xfffffff6
  T_AMOW amoand.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0x1
  T_AMOW amoor.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0xfffffff7
  T_AMOW amomin.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0x80000003
  T_AMOW amomax.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0x7ffffff5
  T_AMOW amominu.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0x7ffffff5
  T_AMOW amomaxu.w, 0x80000003, 0x123456787ffffff5, 0xffffffff80000003, 0x80000003
  T_AMOD amoswap.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0x7ffffffffffffff5
  T_AMOD amoadd.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0xfffffffffffffff8
  T_AMOD amoadd.d, 0xffffffff, 0x1, 0x00000000ffffffff, 0x100000000
  T_AMOD amoxor.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0xfffffffffffffff6
  T_AMOD amoand.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0x1
  T_AMOD amoor.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0xfffffffffffffff7
  T_AMOD amomin.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0x8000000000000003
  T_AMOD amomax.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0x7ffffffffffffff5
  T_AMOD amominu.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0x7ffffffffffffff5
  T_AMOD amomaxu.d, 0x8000000000000003, 0x7ffffffffffffff5, 0x8000000000000003, 0x8000000000000003
  T_AMOW amomin.w, 0x5, 0xfffffffd, 0x5, 0xfffffffd
  T_AMOW amomax.w, 0x5, 0xfffffffd, 0x5, 0x5
  T_AMOW amominu.w, 0x5, 0xfffffffd, 0x5, 0x5
  T_AMOW amomaxu.w, 0x5, 0xfffffffd, 0x5, 0xfffffffd
  T_AMOD amomin.d, 0x5, 0xfffffffffffffffd, 0x5, 0xfffffffffffffffd
  T_AMOD amomax.d, 0x5, 0xfffffffffffffffd, 0x5, 0x5
  T_AMOD amominu.d, 0x5, 0xfffffffffffffffd, 0x5, 0x5
  T_AMOD amomaxu.d, 0x5, 0xfffffffffffffffd, 0x5, 0xfffffffffffffffd
  T_AMOW amoadd.w.aq, 0x10, 0x20, 0x10, 0x30
  T_AMOD amoswap.d.aqrl, 0x10, 0x20, 0x10, 0x20
  # The lower word next to the .W AMOs is unchanged.
  lwu a3, -4(a1)
  WH_EXPECT a3, 0x5a5a5a5a
  # AMO with rd = x0 still writes memory.
  li t0, 7
  sd t0, 0(a5)
  li a2, 5
  amoadd.d x0, a2, (a5)
  ld a3, 0(a5)
  WH_EXPECT a3, 12

  WH_PASS
