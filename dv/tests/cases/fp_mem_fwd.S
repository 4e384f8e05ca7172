/*
 * FP loads and stores with store-to-load forwarding in both directions:
 * - integer stores to FP loads: SD to FLD, SW to FLW (NaN-boxed), two SWs to one FLD,
 *   SB and SH into an FLD or FLW (partial overlap), at several offsets;
 * - FP stores to integer loads: FSD to LD, LW, LWU, LH, LB at each offset, FSW to
 *   LW, LWU and to an LD that covers it partly;
 * - FP stores to FP loads: FSD to FLD, FSW to FLW, FSW into an FLD;
 * - a loop carrying a value through memory, alternately as a double (FLD, FADD.D,
 *   FSD) and as an integer (LD, SD), so that every load is forwarded from the store
 *   just before it; the result has a closed form (1.0 + iterations).
 */
#include "wh_test.h"
#include "wh_fp_test.h"

#define FWD_ITERATIONS 64

  .data
  .balign 64
buf:
  .rept 16
  .dword 0
  .endr

  .text
  .globl main
main:
  la s0, buf
  # Integer stores, FP loads
  li t0, 0x400921fb54442d18
  sd t0, 0(s0)
  fld f1, 0(s0)
  FP_CHECK_F f1, 0x400921fb54442d18, 0
  li t0, 0x40490fdb
  sw t0, 8(s0)
  flw f2, 8(s0)
  FP_CHECK_F f2, 0xffffffff40490fdb, 0
  li t0, 0x3ff00000
  sw zero, 16(s0)
  sw t0, 20(s0)
  fld f3, 16(s0)
  FP_CHECK_F f3, 0x3ff0000000000000, 0
  sd zero, 24(s0)
  li t0, 0x7f
  sb t0, 31(s0)
  li t0, 0xf0
  sb t0, 30(s0)
  fld f4, 24(s0)
  FP_CHECK_F f4, 0x7ff0000000000000, 0
  li t0, 0xc080
  sh t0, 10(s0)
  flw f5, 8(s0)
  FP_CHECK_F f5, 0xffffffffc0800fdb, 0
  li t0, 0x1111111111111111
  sd t0, 32(s0)
  li t0, 0x3f80
  sh t0, 38(s0)
  sh zero, 36(s0)
  fld f6, 32(s0)
  FP_CHECK_F f6, 0x3f80000011111111, 0
  flw f7, 36(s0)
  FP_CHECK_F f7, 0xffffffff3f800000, 0

  # FP stores, integer loads
  li t0, 0xc00921fb54442d18
  fmv.d.x f8, t0
  fsd f8, 40(s0)
  ld t1, 40(s0)
  WH_EXPECT t1, 0xc00921fb54442d18
  fsd f8, 48(s0)
  lw t1, 52(s0)
  WH_EXPECT t1, 0xffffffffc00921fb
  fsd f8, 56(s0)
  lwu t1, 56(s0)
  WH_EXPECT t1, 0x54442d18
  fsd f8, 64(s0)
  lh t1, 70(s0)
  WH_EXPECT t1, 0xffffffffffffc009
  fsd f8, 72(s0)
  lbu t1, 73(s0)
  WH_EXPECT t1, 0x2d
  lb t1, 79(s0)
  WH_EXPECT t1, 0xffffffffffffffc0
  li t0, 0xbfc00000
  fmv.w.x f9, t0
  fsw f9, 80(s0)
  lw t1, 80(s0)
  WH_EXPECT t1, 0xffffffffbfc00000
  fsw f9, 84(s0)
  lwu t1, 84(s0)
  WH_EXPECT t1, 0xbfc00000
  li t0, -1
  sd t0, 88(s0)
  fsw f9, 88(s0)
  ld t1, 88(s0)
  WH_EXPECT t1, 0xffffffffbfc00000
  sd zero, 96(s0)
  fsw f9, 100(s0)
  ld t1, 96(s0)
  WH_EXPECT t1, 0xbfc0000000000000

  # FP stores, FP loads
  fsd f1, 104(s0)
  fld f10, 104(s0)
  FP_CHECK_F f10, 0x400921fb54442d18, 0
  fsw f2, 112(s0)
  flw f11, 112(s0)
  FP_CHECK_F f11, 0xffffffff40490fdb, 0
  sd zero, 120(s0)
  fsw f9, 124(s0)
  fld f12, 120(s0)
  FP_CHECK_F f12, 0xbfc0000000000000, 0

  # A value carried through memory as a double and as an integer
  li t0, 0x3ff0000000000000
  sd t0, 0(s0)
  fmv.d.x f13, t0
  li s1, FWD_ITERATIONS
1:
  fld f14, 0(s0)
  fadd.d f14, f14, f13
  fsd f14, 0(s0)
  ld t1, 0(s0)
  sd t1, 8(s0)
  fld f15, 8(s0)
  fsd f15, 0(s0)
  addi s1, s1, -1
  bnez s1, 1b
  ld t1, 0(s0)
  WH_EXPECT t1, 0x4050400000000000
  fcvt.l.d t1, f15, rtz
  WH_EXPECT t1, FWD_ITERATIONS + 1
  WH_PASS
