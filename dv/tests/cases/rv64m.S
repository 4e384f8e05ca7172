/*
 * RV64M: MUL, MULH, MULHSU, MULHU, MULW, DIV, DIVU, REM, REMU and the W forms
 * of division, with signs, the most negative values, division by zero
 * (quotient all ones, remainder the dividend) and signed overflow (quotient
 * the dividend, remainder zero); W forms ignore the upper 32 source bits and
 * sign-extend the 32-bit result. Also back-to-back independent multiplies and
 * dependent multiply and divide chains.
 * Expected values follow the instruction definitions of the RISC-V
 * unprivileged specification (computed with an independent model of them).
 */
#include "wh_test.h"

/* rd = inst(rs1, rs2) into a3, compared with res. */
.macro T_RR inst, res, v1, v2
  li a1, \v1
  li a2, \v2
  \inst a3, a1, a2
  WH_EXPECT a3, \res
.endm

  .text
  .globl main
main:
  # mul
  T_RR mul, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR mul, 0x0000000000000015, 0x0000000000000003, 0x0000000000000007
  T_RR mul, 0xffffffffffffffeb, 0xfffffffffffffffd, 0x0000000000000007
  T_RR mul, 0x0000000000000015, 0xfffffffffffffffd, 0xfffffffffffffff9
  T_RR mul, 0x0000000000000001, 0x7fffffffffffffff, 0x7fffffffffffffff
  T_RR mul, 0x0000000000000000, 0x8000000000000000, 0x8000000000000000
  T_RR mul, 0x8000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR mul, 0x0000000000000001, 0xffffffffffffffff, 0xffffffffffffffff
  T_RR mul, 0x2236d88fe5618cf0, 0x123456789abcdef0, 0x0fedcba987654321
  T_RR mul, 0x8000000000000001, 0x7fffffffffffffff, 0xffffffffffffffff
  T_RR mul, 0xfffffffe00000001, 0x00000000ffffffff, 0x00000000ffffffff
  T_RR mul, 0x4000000000000000, 0x0000000080000000, 0x0000000080000000
  # mulh
  T_RR mulh, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR mulh, 0x0000000000000000, 0x0000000000000003, 0x0000000000000007
  T_RR mulh, 0xffffffffffffffff, 0xfffffffffffffffd, 0x0000000000000007
  T_RR mulh, 0x0000000000000000, 0xfffffffffffffffd, 0xfffffffffffffff9
  T_RR mulh, 0x3fffffffffffffff, 0x7fffffffffffffff, 0x7fffffffffffffff
  T_RR mulh, 0x4000000000000000, 0x8000000000000000, 0x8000000000000000
  T_RR mulh, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR mulh, 0x0000000000000000, 0xffffffffffffffff, 0xffffffffffffffff
  T_RR mulh, 0x0121fa00ad77d742, 0x123456789abcdef0, 0x0fedcba987654321
  T_RR mulh, 0xffffffffffffffff, 0x7fffffffffffffff, 0xffffffffffffffff
  T_RR mulh, 0x0000000000000000, 0x00000000ffffffff, 0x00000000ffffffff
  T_RR mulh, 0x0000000000000000, 0x0000000080000000, 0x0000000080000000
  # mulhsu
  T_RR mulhsu, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR mulhsu, 0x0000000000000000, 0x0000000000000003, 0x0000000000000007
  T_RR mulhsu, 0xffffffffffffffff, 0xfffffffffffffffd, 0x0000000000000007
  T_RR mulhsu, 0xfffffffffffffffd, 0xfffffffffffffffd, 0xfffffffffffffff9
  T_RR mulhsu, 0x3fffffffffffffff, 0x7fffffffffffffff, 0x7fffffffffffffff
  T_RR mulhsu, 0xc000000000000000, 0x8000000000000000, 0x8000000000000000
  T_RR mulhsu, 0x8000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR mulhsu, 0xffffffffffffffff, 0xffffffffffffffff, 0xffffffffffffffff
  T_RR mulhsu, 0x0121fa00ad77d742, 0x123456789abcdef0, 0x0fedcba987654321
  T_RR mulhsu, 0x7ffffffffffffffe, 0x7fffffffffffffff, 0xffffffffffffffff
  T_RR mulhsu, 0x0000000000000000, 0x00000000ffffffff, 0x00000000ffffffff
  T_RR mulhsu, 0x0000000000000000, 0x0000000080000000, 0x0000000080000000
  # mulhu
  T_RR mulhu, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR mulhu, 0x0000000000000000, 0x0000000000000003, 0x0000000000000007
  T_RR mulhu, 0x0000000000000006, 0xfffffffffffffffd, 0x0000000000000007
  T_RR mulhu, 0xfffffffffffffff6, 0xfffffffffffffffd, 0xfffffffffffffff9
  T_RR mulhu, 0x3fffffffffffffff, 0x7fffffffffffffff, 0x7fffffffffffffff
  T_RR mulhu, 0x4000000000000000, 0x8000000000000000, 0x8000000000000000
  T_RR mulhu, 0x7fffffffffffffff, 0x8000000000000000, 0xffffffffffffffff
  T_RR mulhu, 0xfffffffffffffffe, 0xffffffffffffffff, 0xffffffffffffffff
  T_RR mulhu, 0x0121fa00ad77d742, 0x123456789abcdef0, 0x0fedcba987654321
  T_RR mulhu, 0x7ffffffffffffffe, 0x7fffffffffffffff, 0xffffffffffffffff
  T_RR mulhu, 0x0000000000000000, 0x00000000ffffffff, 0x00000000ffffffff
  T_RR mulhu, 0x0000000000000000, 0x0000000080000000, 0x0000000080000000
  # mulw
  T_RR mulw, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR mulw, 0x0000000000000015, 0x0000000000000003, 0x0000000000000007
  T_RR mulw, 0xffffffffffffffeb, 0xfffffffffffffffd, 0x0000000000000007
  T_RR mulw, 0x0000000000000015, 0xfffffffffffffffd, 0xfffffffffffffff9
  T_RR mulw, 0x0000000000000001, 0x7fffffffffffffff, 0x7fffffffffffffff
  T_RR mulw, 0x0000000000000000, 0x8000000000000000, 0x8000000000000000
  T_RR mulw, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR mulw, 0x0000000000000001, 0xffffffffffffffff, 0xffffffffffffffff
  T_RR mulw, 0xffffffffe5618cf0, 0x123456789abcdef0, 0x0fedcba987654321
  T_RR mulw, 0x0000000000000001, 0x7fffffffffffffff, 0xffffffffffffffff
  T_RR mulw, 0x0000000000000001, 0x00000000ffffffff, 0x00000000ffffffff
  T_RR mulw, 0x0000000000000000, 0x0000000080000000, 0x0000000080000000
  # div
  T_RR div, 0x0000000000000003, 0x0000000000000014, 0x0000000000000006
  T_RR div, 0xfffffffffffffffd, 0xffffffffffffffec, 0x0000000000000006
  T_RR div, 0xfffffffffffffffd, 0x0000000000000014, 0xfffffffffffffffa
  T_RR div, 0x0000000000000003, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR div, 0xffffffffffffffff, 0x0000000000000007, 0x0000000000000000
  T_RR div, 0xffffffffffffffff, 0xfffffffffffffff9, 0x0000000000000000
  T_RR div, 0xffffffffffffffff, 0x0000000000000000, 0x0000000000000000
  T_RR div, 0x8000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR div, 0x8000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR div, 0x3fffffffffffffff, 0x7fffffffffffffff, 0x0000000000000002
  T_RR div, 0x0000000000000000, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR div, 0x0000001000000790, 0x123456789abcdef0, 0x0000000001234567
  T_RR div, 0x8000000080000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR div, 0x0000000000000000, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR div, 0x0000000000000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR div, 0x0000000000000000, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR div, 0x0000000000000000, 0x0000000000000005, 0x0000000100000000
  # divu
  T_RR divu, 0x0000000000000003, 0x0000000000000014, 0x0000000000000006
  T_RR divu, 0x2aaaaaaaaaaaaaa7, 0xffffffffffffffec, 0x0000000000000006
  T_RR divu, 0x0000000000000000, 0x0000000000000014, 0xfffffffffffffffa
  T_RR divu, 0x0000000000000000, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR divu, 0xffffffffffffffff, 0x0000000000000007, 0x0000000000000000
  T_RR divu, 0xffffffffffffffff, 0xfffffffffffffff9, 0x0000000000000000
  T_RR divu, 0xffffffffffffffff, 0x0000000000000000, 0x0000000000000000
  T_RR divu, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR divu, 0x8000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR divu, 0x3fffffffffffffff, 0x7fffffffffffffff, 0x0000000000000002
  T_RR divu, 0x0000000000000002, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR divu, 0x0000001000000790, 0x123456789abcdef0, 0x0000000001234567
  T_RR divu, 0x0000000000000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR divu, 0x0000000000000000, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR divu, 0x0000000000000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR divu, 0x0000000000000000, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR divu, 0x0000000000000000, 0x0000000000000005, 0x0000000100000000
  # rem
  T_RR rem, 0x0000000000000002, 0x0000000000000014, 0x0000000000000006
  T_RR rem, 0xfffffffffffffffe, 0xffffffffffffffec, 0x0000000000000006
  T_RR rem, 0x0000000000000002, 0x0000000000000014, 0xfffffffffffffffa
  T_RR rem, 0xfffffffffffffffe, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR rem, 0x0000000000000007, 0x0000000000000007, 0x0000000000000000
  T_RR rem, 0xfffffffffffffff9, 0xfffffffffffffff9, 0x0000000000000000
  T_RR rem, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR rem, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR rem, 0x0000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR rem, 0x0000000000000001, 0x7fffffffffffffff, 0x0000000000000002
  T_RR rem, 0xffffffffffffffff, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR rem, 0x0000000000000400, 0x123456789abcdef0, 0x0000000001234567
  T_RR rem, 0x0000000000000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR rem, 0x00000000fffffffe, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR rem, 0x0000000180000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR rem, 0x12345678fffffff9, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR rem, 0x0000000000000005, 0x0000000000000005, 0x0000000100000000
  # remu
  T_RR remu, 0x0000000000000002, 0x0000000000000014, 0x0000000000000006
  T_RR remu, 0x0000000000000002, 0xffffffffffffffec, 0x0000000000000006
  T_RR remu, 0x0000000000000014, 0x0000000000000014, 0xfffffffffffffffa
  T_RR remu, 0xffffffffffffffec, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR remu, 0x0000000000000007, 0x0000000000000007, 0x0000000000000000
  T_RR remu, 0xfffffffffffffff9, 0xfffffffffffffff9, 0x0000000000000000
  T_RR remu, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR remu, 0x8000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR remu, 0x0000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR remu, 0x0000000000000001, 0x7fffffffffffffff, 0x0000000000000002
  T_RR remu, 0x0000000000000001, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR remu, 0x0000000000000400, 0x123456789abcdef0, 0x0000000001234567
  T_RR remu, 0x7fffffff80000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR remu, 0x00000000fffffffe, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR remu, 0x0000000180000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR remu, 0x12345678fffffff9, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR remu, 0x0000000000000005, 0x0000000000000005, 0x0000000100000000
  # divw
  T_RR divw, 0x0000000000000003, 0x0000000000000014, 0x0000000000000006
  T_RR divw, 0xfffffffffffffffd, 0xffffffffffffffec, 0x0000000000000006
  T_RR divw, 0xfffffffffffffffd, 0x0000000000000014, 0xfffffffffffffffa
  T_RR divw, 0x0000000000000003, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR divw, 0xffffffffffffffff, 0x0000000000000007, 0x0000000000000000
  T_RR divw, 0xffffffffffffffff, 0xfffffffffffffff9, 0x0000000000000000
  T_RR divw, 0xffffffffffffffff, 0x0000000000000000, 0x0000000000000000
  T_RR divw, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR divw, 0x0000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR divw, 0x0000000000000000, 0x7fffffffffffffff, 0x0000000000000002
  T_RR divw, 0x0000000000000001, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR divw, 0xffffffffffffffa7, 0x123456789abcdef0, 0x0000000001234567
  T_RR divw, 0xffffffff80000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR divw, 0x0000000000000002, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR divw, 0xffffffff80000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR divw, 0xfffffffffffffffd, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR divw, 0xffffffffffffffff, 0x0000000000000005, 0x0000000100000000
  # divuw
  T_RR divuw, 0x0000000000000003, 0x0000000000000014, 0x0000000000000006
  T_RR divuw, 0x000000002aaaaaa7, 0xffffffffffffffec, 0x0000000000000006
  T_RR divuw, 0x0000000000000000, 0x0000000000000014, 0xfffffffffffffffa
  T_RR divuw, 0x0000000000000000, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR divuw, 0xffffffffffffffff, 0x0000000000000007, 0x0000000000000000
  T_RR divuw, 0xffffffffffffffff, 0xfffffffffffffff9, 0x0000000000000000
  T_RR divuw, 0xffffffffffffffff, 0x0000000000000000, 0x0000000000000000
  T_RR divuw, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR divuw, 0x0000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR divuw, 0x000000007fffffff, 0x7fffffffffffffff, 0x0000000000000002
  T_RR divuw, 0x0000000000000001, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR divuw, 0x0000000000000088, 0x123456789abcdef0, 0x0000000001234567
  T_RR divuw, 0x0000000000000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR divuw, 0x0000000000000000, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR divuw, 0x0000000000000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR divuw, 0x000000007ffffffc, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR divuw, 0xffffffffffffffff, 0x0000000000000005, 0x0000000100000000
  # remw
  T_RR remw, 0x0000000000000002, 0x0000000000000014, 0x0000000000000006
  T_RR remw, 0xfffffffffffffffe, 0xffffffffffffffec, 0x0000000000000006
  T_RR remw, 0x0000000000000002, 0x0000000000000014, 0xfffffffffffffffa
  T_RR remw, 0xfffffffffffffffe, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR remw, 0x0000000000000007, 0x0000000000000007, 0x0000000000000000
  T_RR remw, 0xfffffffffffffff9, 0xfffffffffffffff9, 0x0000000000000000
  T_RR remw, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR remw, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR remw, 0x0000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR remw, 0xffffffffffffffff, 0x7fffffffffffffff, 0x0000000000000002
  T_RR remw, 0x0000000000000000, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR remw, 0xffffffffffffffbf, 0x123456789abcdef0, 0x0000000001234567
  T_RR remw, 0x0000000000000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR remw, 0x0000000000000000, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR remw, 0x0000000000000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR remw, 0xffffffffffffffff, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR remw, 0x0000000000000005, 0x0000000000000005, 0x0000000100000000
  # remuw
  T_RR remuw, 0x0000000000000002, 0x0000000000000014, 0x0000000000000006
  T_RR remuw, 0x0000000000000002, 0xffffffffffffffec, 0x0000000000000006
  T_RR remuw, 0x0000000000000014, 0x0000000000000014, 0xfffffffffffffffa
  T_RR remuw, 0xffffffffffffffec, 0xffffffffffffffec, 0xfffffffffffffffa
  T_RR remuw, 0x0000000000000007, 0x0000000000000007, 0x0000000000000000
  T_RR remuw, 0xfffffffffffffff9, 0xfffffffffffffff9, 0x0000000000000000
  T_RR remuw, 0x0000000000000000, 0x0000000000000000, 0x0000000000000000
  T_RR remuw, 0x0000000000000000, 0x8000000000000000, 0xffffffffffffffff
  T_RR remuw, 0x0000000000000000, 0x8000000000000000, 0x0000000000000001
  T_RR remuw, 0x0000000000000001, 0x7fffffffffffffff, 0x0000000000000002
  T_RR remuw, 0x0000000000000000, 0xffffffffffffffff, 0x7fffffffffffffff
  T_RR remuw, 0x0000000000000038, 0x123456789abcdef0, 0x0000000001234567
  T_RR remuw, 0xffffffff80000000, 0x7fffffff80000000, 0xffffffffffffffff
  T_RR remuw, 0xfffffffffffffffe, 0x00000000fffffffe, 0x00000000ffffffff
  T_RR remuw, 0xffffffff80000000, 0x0000000180000000, 0x00000002ffffffff
  T_RR remuw, 0x0000000000000001, 0x12345678fffffff9, 0x9abcdef000000002
  T_RR remuw, 0x0000000000000005, 0x0000000000000005, 0x0000000100000000

  # Eight independent multiplies issued back to back.
  li s2, 0x9e3779b97f4a7c15
  li s3, 0x3c6ef372fe94f82a
  li s4, 0xdaa66d2c7ddf743f
  li s5, 0x78dde6e5fd29f054
  li s6, 0x1715609f7c746c69
  li s7, 0xb54cda58fbbee87e
  li s8, 0x538454127b096493
  li s9, 0xf1bbcdcbfa53e0a8
  li a4, 0x632be59bd9b4e020
  li a5, 0xc657cb37b369c039
  li a6, 0x2983b0d38d1ea052
  li a7, 0x8caf966f66d3806b
  li t0, 0xefdb7c0b40886084
  li t1, 0x530761a71a3d409d
  li t2, 0xb6334742f3f220b6
  li t3, 0x195f2cdecda700cf
  mul a4, s2, a4
  mul a5, s3, a5
  mul a6, s4, a6
  mul a7, s5, a7
  mul t0, s6, t0
  mul t1, s7, t1
  mul t2, s8, t2
  mul t3, s9, t3
  WH_EXPECT a4, 0xce6413d521a5e2a0
  WH_EXPECT a5, 0x9287a72f9084c15a
  WH_EXPECT a6, 0x4c6aba0f4c9c9c2e
  WH_EXPECT a7, 0xfc0d4c7455ed731c
  WH_EXPECT t0, 0xa16f5e5eac774624
  WH_EXPECT t1, 0x3c90efce503a1546
  WH_EXPECT t2, 0xcd7200c34135e082
  WH_EXPECT t3, 0x5412913d7f6aa7d8

  # Dependent multiply chain: p = p * (v | 1) over the eight values above.
  li a3, 1
  ori t0, s2, 1
  mul a3, a3, t0
  ori t0, s3, 1
  mul a3, a3, t0
  ori t0, s4, 1
  mul a3, a3, t0
  ori t0, s5, 1
  mul a3, a3, t0
  ori t0, s6, 1
  mul a3, a3, t0
  ori t0, s7, 1
  mul a3, a3, t0
  ori t0, s8, 1
  mul a3, a3, t0
  ori t0, s9, 1
  mul a3, a3, t0
  WH_EXPECT a3, 0x63a4a6bdbf09c939

  # Dependent divide chain.
  li a3, -1
  li t0, 3
  divu a3, a3, t0
  li t0, 5
  divu a3, a3, t0
  li t0, 1000003
  rem a3, a3, t0
  WH_EXPECT a3, 0x87eaa

  WH_PASS
