/*
 * RV64I control transfer: the six conditional branches, each taken and not
 * taken, on operands where the signed and unsigned orders differ; backward
 * taken branches in counted loops; JAL forward and backward with its link
 * value; JALR with an odd target (bit 0 of the sum is cleared), with negative
 * offsets and with rd equal to rs1 (the target uses the old rs1).
 */
#include "wh_test.h"

/* The branch must be taken with a1 = v1, a2 = v2. */
.macro T_TAKEN inst, v1, v2
  li a1, \v1
  li a2, \v2
  \inst a1, a2, .Lt\@
  WH_FAIL_HERE
.Lt\@:
.endm

/* The branch must fall through with a1 = v1, a2 = v2. */
.macro T_NOT inst, v1, v2
  li a1, \v1
  li a2, \v2
  \inst a1, a2, .Lf\@
  j .Lok\@
.Lf\@:
  WH_FAIL_HERE
.Lok\@:
.endm

/* A backward branch closing a loop of n iterations; a3 counts them. */
.macro T_LOOP inst, start, step, limit, n
  li a1, \start
  li a2, \limit
  li a3, 0
.Ll\@:
  addi a3, a3, 1
  addi a1, a1, \step
  \inst a1, a2, .Ll\@
  WH_EXPECT a3, \n
.endm

  .text
  .globl main
main:
  T_TAKEN beq, 0, 0
  T_TAKEN beq, -1, -1
  T_NOT beq, 1, 0
  T_NOT beq, 0x100000000, 0
  T_TAKEN bne, 0x100000000, 0
  T_TAKEN bne, -1, 0x7fffffffffffffff
  T_NOT bne, 5, 5
  T_NOT bne, -(1 << 63), -(1 << 63)
  T_TAKEN blt, -1, 1
  T_TAKEN blt, -(1 << 63), 0x7fffffffffffffff
  T_NOT blt, 1, -1
  T_NOT blt, 7, 7
  T_TAKEN bge, 1, -1
  T_TAKEN bge, 7, 7
  T_TAKEN bge, 0x7fffffffffffffff, -(1 << 63)
  T_NOT bge, -1, 1
  T_TAKEN bltu, 1, -1
  T_TAKEN bltu, 0, 0x8000000000000000
  T_NOT bltu, -1, 1
  T_NOT bltu, 9, 9
  T_TAKEN bgeu, -1, 1
  T_TAKEN bgeu, 9, 9
  T_NOT bgeu, 1, -1
  T_NOT bgeu, 0x7fffffffffffffff, 0x8000000000000000

  T_LOOP bne, 0, 1, 10, 10
  T_LOOP blt, -5, 1, 3, 8
  T_LOOP bltu, 0, 3, 20, 7
  T_LOOP bge, 10, -2, 0, 6
  T_LOOP bgeu, 10, -1, 1, 10
  T_LOOP beq, 0, 0, 1, 1

  # JAL forward: the link is the address after the jal.
  jal a4, 1f
2:
  WH_FAIL_HERE
1:
  la a5, 2b
  WH_EXPECT_REG a4, a5
  # JAL backward.
  j 4f
3:
  la a5, 5f
  WH_EXPECT_REG ra, a5
  j 6f
4:
  jal ra, 3b
5:
  WH_FAIL_HERE
6:
  # jal x0 writes no register.
  li a4, 77
  j 7f
  WH_FAIL_HERE
7:
  WH_EXPECT a4, 77

  # JALR with an odd sum: bit 0 is cleared.
  la a1, 8f
  jalr a4, 1(a1)
9:
  WH_FAIL_HERE
  .balign 4
8:
  la a5, 9b
  WH_EXPECT_REG a4, a5
  # JALR with a negative offset.
  la a1, 10f
  addi a1, a1, 100
  jalr a4, -100(a1)
11:
  WH_FAIL_HERE
10:
  la a5, 11b
  WH_EXPECT_REG a4, a5
  # JALR with rd == rs1: the target comes from the old value.
  la a1, 12f
  jalr a1, 0(a1)
13:
  WH_FAIL_HERE
12:
  la a5, 13b
  WH_EXPECT_REG a1, a5
  # JALR odd base, even offset, to a 2-byte aligned target.
  la a1, 14f
  addi a1, a1, 1
  jalr a4, 2(a1)
  WH_FAIL_HERE
14:
  c.nop
  j 15f
  WH_FAIL_HERE
15:
  # Call and return through ra (a return-stack push and pop).
  li a4, 0
  call 16f
  WH_EXPECT a4, 5
  j 17f
16:
  li a4, 5
  ret
17:
  WH_PASS
