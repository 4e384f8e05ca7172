/*
 * RV64I loads and stores: LB, LBU, LH, LHU, LW, LWU, LD at every naturally
 * aligned offset of a 16-byte pattern whose bytes test sign and zero
 * extension; positive and negative offsets; SB, SH, SW, SD merging into
 * existing doublewords (only the addressed bytes change); loads of different
 * sizes that read data just stored (store-to-load forwarding, full and
 * partial overlap). All accesses are naturally aligned.
 */
#include "wh_test.h"

/* a3 = inst off(a1), compared with res. */
.macro T_LD inst, off, res
  \inst a3, \off(a1)
  WH_EXPECT a3, \res
.endm

  .data
  .balign 16
pattern:
  .dword 0x80017ffe010280ff
  .dword 0xf1e2d3c4b5a69788
scratch:
  .zero 32

  .text
  .globl main
main:
  la a1, pattern
  T_LD lb, 0, 0xffffffffffffffff
  T_LD lb, 1, 0xffffffffffffff80
  T_LD lb, 2, 0x2
  T_LD lb, 3, 0x1
  T_LD lb, 4, 0xfffffffffffffffe
  T_LD lb, 5, 0x7f
  T_LD lb, 6, 0x1
  T_LD lb, 7, 0xffffffffffffff80
  T_LD lb, 8, 0xffffffffffffff88
  T_LD lb, 9, 0xffffffffffffff97
  T_LD lb, 10, 0xffffffffffffffa6
  T_LD lb, 11, 0xffffffffffffffb5
  T_LD lb, 12, 0xffffffffffffffc4
  T_LD lb, 13, 0xffffffffffffffd3
  T_LD lb, 14, 0xffffffffffffffe2
  T_LD lb, 15, 0xfffffffffffffff1
  T_LD lbu, 0, 0xff
  T_LD lbu, 1, 0x80
  T_LD lbu, 2, 0x2
  T_LD lbu, 3, 0x1
  T_LD lbu, 4, 0xfe
  T_LD lbu, 5, 0x7f
  T_LD lbu, 6, 0x1
  T_LD lbu, 7, 0x80
  T_LD lbu, 8, 0x88
  T_LD lbu, 9, 0x97
  T_LD lbu, 10, 0xa6
  T_LD lbu, 11, 0xb5
  T_LD lbu, 12, 0xc4
  T_LD lbu, 13, 0xd3
  T_LD lbu, 14, 0xe2
  T_LD lbu, 15, 0xf1
  T_LD lh, 0, 0xffffffffffff80ff
  T_LD lh, 2, 0x102
  T_LD lh, 4, 0x7ffe
  T_LD lh, 6, 0xffffffffffff8001
  T_LD lh, 8, 0xffffffffffff9788
  T_LD lh, 10, 0xffffffffffffb5a6
  T_LD lh, 12, 0xffffffffffffd3c4
  T_LD lh, 14, 0xfffffffffffff1e2
  T_LD lhu, 0, 0x80ff
  T_LD lhu, 2, 0x102
  T_LD lhu, 4, 0x7ffe
  T_LD lhu, 6, 0x8001
  T_LD lhu, 8, 0x9788
  T_LD lhu, 10, 0xb5a6
  T_LD lhu, 12, 0xd3c4
  T_LD lhu, 14, 0xf1e2
  T_LD lw, 0, 0x10280ff
  T_LD lw, 4, 0xffffffff80017ffe
  T_LD lw, 8, 0xffffffffb5a69788
  T_LD lw, 12, 0xfffffffff1e2d3c4
  T_LD lwu, 0, 0x10280ff
  T_LD lwu, 4, 0x80017ffe
  T_LD lwu, 8, 0xb5a69788
  T_LD lwu, 12, 0xf1e2d3c4
  T_LD ld, 0, 0x80017ffe010280ff
  T_LD ld, 8, 0xf1e2d3c4b5a69788

  # Negative offsets from a base past the pattern.
  addi a1, a1, 16
  T_LD ld, -16, 0x80017ffe010280ff
  T_LD lw, -4, 0xfffffffff1e2d3c4
  T_LD lhu, -6, 0xb5a6
  T_LD lb, -11, 0x7f
  # Offsets at the ends of the 12-bit range.
  la a1, pattern + 8
  li t0, 2047
  sub a1, a1, t0
  T_LD ld, 2047, 0xf1e2d3c4b5a69788
  la a1, pattern
  li t0, 2048
  add a1, a1, t0
  T_LD lw, -2048, 0x10280ff

  # Stores merge into existing data.
  la a1, scratch
  li a2, 0x1111111111111111
  sd a2, 0(a1)
  sd a2, 8(a1)
  li a2, 0xffffffffffffffab
  sb a2, 3(a1)
  T_LD ld, 0, 0x11111111ab111111
  li a2, 0x123456789abccdef
  sh a2, 6(a1)
  T_LD ld, 0, 0xcdef1111ab111111
  sb zero, 0(a1)
  T_LD ld, 0, 0xcdef1111ab111100
  li a2, 0xdeadbeefcafef00d
  sw a2, 12(a1)
  T_LD ld, 8, 0xcafef00d11111111
  li a2, 0x8000
  sh a2, 8(a1)
  T_LD ld, 8, 0xcafef00d11118000
  addi a4, a1, 16
  li a2, 0x5a
  sb a2, -15(a4)
  T_LD ld, 0, 0xcdef1111ab115a00
  T_LD lw, 4, 0xffffffffcdef1111
  T_LD lhu, 2, 0xab11

  # Loads of data just stored: full and partial overlap with the store.
  sd zero, 24(a1)
  li a2, 0x89abcdef
  sw a2, 24(a1)
  T_LD lh, 26, 0xffffffffffff89ab
  T_LD lbu, 24, 0xef
  T_LD ld, 24, 0x0000000089abcdef
  T_LD lwu, 24, 0x89abcdef
  li a2, 0x0123456789abcdef
  sd a2, 16(a1)
  T_LD lw, 20, 0x01234567
  T_LD lb, 23, 0x01
  sb a2, 23(a1)
  T_LD ld, 16, 0xef23456789abcdef
  T_LD lbu, 23, 0xef

  WH_PASS
