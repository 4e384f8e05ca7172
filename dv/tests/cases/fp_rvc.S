/*
 * RVC FP loads and stores: C.FLD and C.FSD (f8..f15 through x8..x15, every offset
 * bit: 0, 8, 16, ..., 248) and C.FLDSP and C.FSDSP (any f register, sp-relative,
 * offsets 0..504), checked against integer loads and stores of the same
 * doublewords; C.FSD of a NaN-boxed binary32 value; 32-bit FP instructions on odd
 * halfword boundaries between them, across a 16-byte fetch block and a 64-byte line.
 */
#include "wh_test.h"
#include "wh_fp_test.h"

  .data
  .balign 64
rvc_buf:
  .rept 64
  .dword 0
  .endr

  .text
  .globl main
main:
  la s0, rvc_buf
  # Integer stores of a pattern, C.FLD of every offset step, checked by FMV.X.D
  li s1, 0x0102030405060708
  .irp off, 0, 8, 16, 32, 64, 128, 248
  addi t0, s1, \off
  sd t0, \off(s0)
  .endr
  .irp off, 0, 8, 16, 32, 64, 128, 248
  c.fld f9, \off(s0)
  fmv.x.d t1, f9
  addi t0, s1, \off
  WH_EXPECT_REG t1, t0
  .endr
  # C.FSD from each of f8..f15 through several base registers, read by LD
  .irp f, 8, 9, 10, 11, 12, 13, 14, 15
  li t0, 0x4000000000000000 + \f
  fmv.d.x f\f, t0
  .endr
  mv a5, s0
  mv a4, s0
  c.fsd f8, 0(s0)
  c.fsd f9, 8(a5)
  c.fsd f10, 16(a4)
  c.fsd f11, 24(s0)
  c.fsd f12, 120(a5)
  c.fsd f13, 128(a4)
  c.fsd f14, 240(s0)
  c.fsd f15, 248(a5)
  ld t1, 0(s0)
  WH_EXPECT t1, 0x4000000000000008
  ld t1, 8(s0)
  WH_EXPECT t1, 0x4000000000000009
  ld t1, 16(s0)
  WH_EXPECT t1, 0x400000000000000a
  ld t1, 24(s0)
  WH_EXPECT t1, 0x400000000000000b
  ld t1, 120(s0)
  WH_EXPECT t1, 0x400000000000000c
  ld t1, 128(s0)
  WH_EXPECT t1, 0x400000000000000d
  ld t1, 240(s0)
  WH_EXPECT t1, 0x400000000000000e
  ld t1, 248(s0)
  WH_EXPECT t1, 0x400000000000000f
  # A NaN-boxed binary32 value is stored as its 64 bits; C.FLD reloads it
  li t0, 0x3fc00000
  fmv.w.x f12, t0
  c.fsd f12, 32(s0)
  ld t1, 32(s0)
  WH_EXPECT t1, 0xffffffff3fc00000
  c.fld f13, 32(s0)
  fadd.s f14, f13, f13
  fmv.x.w t1, f14
  WH_EXPECT t1, 0x40400000

  # C.FSDSP and C.FLDSP: sp points into the buffer for the test
  mv s2, sp
  mv sp, s0
  .irp f, 0, 1, 7, 16, 23, 31
  li t0, 0x3ff0000000000000 + (\f << 32)
  fmv.d.x f\f, t0
  .endr
  c.fsdsp f0, 0(sp)
  c.fsdsp f1, 8(sp)
  c.fsdsp f7, 56(sp)
  c.fsdsp f16, 136(sp)
  c.fsdsp f23, 256(sp)
  c.fsdsp f31, 504(sp)
  mv sp, s2
  ld t1, 0(s0)
  WH_EXPECT t1, 0x3ff0000000000000
  ld t1, 8(s0)
  WH_EXPECT t1, 0x3ff0000100000000
  ld t1, 56(s0)
  WH_EXPECT t1, 0x3ff0000700000000
  ld t1, 136(s0)
  WH_EXPECT t1, 0x3ff0001000000000
  ld t1, 256(s0)
  WH_EXPECT t1, 0x3ff0001700000000
  ld t1, 504(s0)
  WH_EXPECT t1, 0x3ff0001f00000000
  li t0, 0x1122334455667788
  sd t0, 264(s0)
  sd t0, 496(s0)
  mv sp, s0
  c.fldsp f2, 264(sp)
  c.fldsp f30, 496(sp)
  c.fldsp f17, 504(sp)
  c.fldsp f18, 0(sp)
  mv sp, s2
  fmv.x.d t1, f2
  WH_EXPECT t1, 0x1122334455667788
  fmv.x.d t1, f30
  WH_EXPECT t1, 0x1122334455667788
  fmv.x.d t1, f17
  WH_EXPECT t1, 0x3ff0001f00000000
  fmv.x.d t1, f18
  WH_EXPECT t1, 0x3ff0000000000000

  # 32-bit FP instructions at odd halfwords across a fetch block and a line
  li t0, 0x4008000000000000
  fmv.d.x f3, t0
  mv a3, s0
  j 1f
  .balign 64
  .skip 60
1:
  c.nop
  fadd.d f4, f3, f3
  c.fsd f11, 0(a3)
  fmul.d f5, f4, f3
  c.fld f10, 0(a3)
  fsd f5, 8(a3)
  c.nop
  fld f6, 8(a3)
  fmv.x.d t1, f6
  WH_EXPECT t1, 0x4032000000000000
  fmv.x.d t1, f10
  WH_EXPECT t1, 0x400000000000000b
  WH_PASS
