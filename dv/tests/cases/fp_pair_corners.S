/*
 * FP pair corner cases, written so that the architectural result (and so the commit
 * log) does not depend on timing; each sequence loops, so that the MOP pointer table
 * has trained the pair.
 *   (a) Deadlock breaker: an FP pair FADD.D (head) -> FMUL.D (tail) whose tail's other
 *       operand comes from an FCVT.D.L of an uncached load (the UART's line-status
 *       register, 0x60 on the bench and on QEMU) that lies between head and tail: the
 *       load runs only at the ROB head, behind the head, so the pair waits until the
 *       deadlock breaker splits it.
 *   (b) Tail killed: an FP pair FADD.D -> FMUL.D with a data-dependent conditional
 *       branch between them (xorshift bits, taken about half the time); the head waits
 *       for an FDIV.D, so that the branch resolves while the pair is in the issue
 *       queue, and a mispredicted branch kills the tail but not the head.
 *   (c) FP pairs of fused multiply-adds that fit the issue-queue entry's three source
 *       fields (decode chapter, "Pairing rule", rule 7; F and D chapter, "FP pairs"):
 *       an FMADD.D head (three sources) with an FMSUB.D tail whose three operands are
 *       all the head's result; an FMUL.D head with an FMADD.D tail whose one other
 *       operand takes the third field; an FMADD.D head with an FADD.D tail that reads
 *       the head twice. Each result goes to an integer sum through FCVT.L.D (not an FMA
 *       operation, so the sum forms no FP pair of its own), 64 times.
 * The sums have closed forms: (a) 64 x (1 + 2) x 96; (b) 9 for each iteration whose
 * branch falls through, counted in an integer register; (c) 64 x (6 + 4 + 6).
 */
#include "wh_test.h"
#include "wh_fp_test.h"

  .text
  .globl main
main:
  # (a) head f1 = f2 + f3 = 3.0, tail f4 = f1 * f5 with f5 = 96.0 from the uncached load
  li t0, 0x3ff0000000000000
  fmv.d.x f2, t0
  li t0, 0x4000000000000000
  fmv.d.x f3, t0
  fmv.d.x f6, zero
  li s0, WH_UART_ADDR
  li s1, 64
  .balign 16
1:
  fadd.d f1, f2, f3
  lbu t0, 5(s0)
  fcvt.d.l f5, t0
  fmul.d f4, f1, f5
  fadd.d f6, f6, f4
  addi s1, s1, -1
  bnez s1, 1b
  fcvt.l.d t1, f6, rtz
  WH_EXPECT t1, 64 * 3 * 96

  # (b) f1 = 6 / 3 + 1 = 3.0, the tail f4 = f1 * f1 = 9.0 on the fall-through path
  li t0, 6
  fcvt.d.l f7, t0
  li t0, 3
  fcvt.d.l f8, t0
  li t0, 1
  fcvt.d.l f3, t0
  fmv.d.x f9, zero
  li s5, 0x2545F491
  li s6, 0
  li s1, 128
  .balign 16
2:
  slli t2, s5, 13
  xor s5, s5, t2
  srli t2, s5, 7
  xor s5, s5, t2
  slli t2, s5, 17
  xor s5, s5, t2
  andi t1, s5, 1
  fdiv.d f2, f7, f8
  fadd.d f1, f2, f3
  bnez t1, 3f
  fmul.d f4, f1, f1
  fadd.d f9, f9, f4
  addi s6, s6, 1
3:
  addi s1, s1, -1
  bnez s1, 2b
  fcvt.l.d t1, f9, rtz
  li t2, 9
  mul t2, t2, s6
  WH_EXPECT_REG t1, t2

  # (c) f11 = 1.0, f12 = 2.0, f13 = 1.0
  li t0, 0x3ff0000000000000
  fmv.d.x f11, t0
  li t0, 0x4000000000000000
  fmv.d.x f12, t0
  li t0, 0x3ff0000000000000
  fmv.d.x f13, t0
  li s6, 0
  li s1, 64
  .balign 16
4:
  # FMADD.D -> FMSUB.D: f10 = 1 x 2 + 1 = 3, f14 = 3 x 3 - 3 = 6
  fmadd.d f10, f11, f12, f13
  fmsub.d f14, f10, f10, f10
  fcvt.l.d t1, f14, rtz
  add s6, s6, t1
  # FMUL.D -> FMADD.D: f15 = 1 x 2 = 2, f16 = 2 x 1 + 2 = 4
  fmul.d f15, f11, f12
  fmadd.d f16, f15, f13, f15
  fcvt.l.d t1, f16, rtz
  add s6, s6, t1
  # FMADD.D -> FADD.D: f17 = 1 x 2 + 1 = 3, f18 = 3 + 3 = 6
  fmadd.d f17, f11, f12, f13
  fadd.d f18, f17, f17
  fcvt.l.d t1, f18, rtz
  add s6, s6, t1
  addi s1, s1, -1
  bnez s1, 4b
  WH_EXPECT s6, 64 * (6 + 4 + 6)
  WH_PASS
