/*
 * Misaligned loads and stores (LH, LHU, LW, LWU, LD, SH, SW, SD at odd and
 * unaligned offsets, inside a doubleword, across doublewords and across
 * 64-byte lines). The architecture lets each such access either complete or
 * raise an address-misaligned exception (cause 4 for loads, 6 for stores),
 * so this program accepts both per access. With a trap the handler checks
 * mcause, mepc and mtval (the address) and skips the instruction, and the
 * program checks that the access had no effect: a load left its destination
 * unchanged, a store left both doublewords it touches at zero. Without a trap
 * it checks the data. The QEMU used for reference completes them all; a core
 * that traps instead produces a commit log that differs from QEMU's, so the
 * core's tests of this program check it against the reference model only.
 */
#include "wh_test.h"

/* Destination value before each misaligned load; no expected result equals it. */
#define MIS_MARK 0x5a5a5a5a5a5a5a5a

/* Misaligned load from buf + off; checks the value, or after a trap that
 * the destination still holds the marker written before the load. */
.macro T_MLD inst, off, res
  addi a1, s1, \off
  li s3, 4
  la s2, .Lacc\@
  li s9, 0
  li a3, MIS_MARK
.Lacc\@:
  \inst a3, 0(a1)
  bnez s9, .Ltrap\@
  WH_EXPECT a3, \res
  j .Ldone\@
.Ltrap\@:
  WH_EXPECT a3, MIS_MARK
.Ldone\@:
.endm

/* Misaligned store of val at buf2 + off; checks the two doublewords it
 * touches (at lo and lo + 8), which are zero before it and still zero after
 * a trap. */
.macro T_MST inst, off, val, lo, dw0, dw1
  sd zero, \lo(s5)
  sd zero, (\lo + 8)(s5)
  li a2, \val
  addi a1, s5, \off
  li s3, 6
  la s2, .Lacc\@
  li s9, 0
.Lacc\@:
  \inst a2, 0(a1)
  ld a3, \lo(s5)
  ld a4, (\lo + 8)(s5)
  bnez s9, .Ltrap\@
  WH_EXPECT a3, \dw0
  WH_EXPECT a4, \dw1
  j .Ldone\@
.Ltrap\@:
  WH_EXPECT a3, 0
  WH_EXPECT a4, 0
.Ldone\@:
.endm

  .data
  .balign 64
buf:
  .zero 128
buf2:
  .zero 192

  .text
  .globl main
main:
  la t0, mis_handler
  csrw mtvec, t0
  # buf[i] = 0x81 + 7 * i (mod 256).
  la s1, buf
  li t0, 0
  li t1, 0x81
1:
  add t2, s1, t0
  sb t1, 0(t2)
  addi t1, t1, 7
  addi t0, t0, 1
  li t3, 128
  bltu t0, t3, 1b

  T_MLD lh, 1, 0xffffffffffff8f88
  T_MLD lhu, 3, 0x0000000000009d96
  T_MLD lh, 63, 0x000000000000413a
  T_MLD lw, 1, 0xffffffff9d968f88
  T_MLD lw, 2, 0xffffffffa49d968f
  T_MLD lw, 3, 0xffffffffaba49d96
  T_MLD lwu, 6, 0x00000000c0b9b2ab
  T_MLD lw, 62, 0x0000000048413a33
  T_MLD ld, 1, 0xb9b2aba49d968f88
  T_MLD ld, 4, 0xcec7c0b9b2aba49d
  T_MLD ld, 7, 0xe3dcd5cec7c0b9b2
  T_MLD ld, 60, 0x564f48413a332c25
  T_MLD ld, 63, 0x6b645d564f48413a

  la s5, buf2
  T_MST sh, 65, 0xbeef, 64, 0x0000000000beef00, 0x0000000000000000
  T_MST sw, 70, 0x01234567, 64, 0x4567000000000000, 0x0000000000000123
  T_MST sw, 61, 0xcafef00d, 56, 0xfef00d0000000000, 0x00000000000000ca
  T_MST sd, 77, 0x1122334455667788, 72, 0x6677880000000000, 0x0000001122334455
  T_MST sd, 127, 0x99aabbccddeeff11, 120, 0x1100000000000000, 0x0099aabbccddeeff
  WH_PASS

  # Address-misaligned trap: cause s3, mepc s2, mtval the address in a1.
  .balign 4
mis_handler:
  csrr t0, mcause
  WH_EXPECT_REG t0, s3
  csrr t0, mepc
  WH_EXPECT_REG t0, s2
  csrr t0, mtval
  WH_EXPECT_REG t0, a1
  li s9, 1
  # Return past the instruction: 2 bytes if compressed, else 4.
  csrr t0, mepc
  lhu t1, 0(t0)
  andi t1, t1, 3
  addi t0, t0, 2
  li t2, 3
  bne t1, t2, 2f
  addi t0, t0, 2
2:
  csrw mepc, t0
  mret
