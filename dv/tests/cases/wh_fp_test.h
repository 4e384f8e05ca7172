/*
 * Checks of the FP test programs (assembly only; include after wh_test.h). The
 * programs are built with -DWH_FP: crt0.S then writes f0..f31 and fcsr with zero and
 * sets mstatus.FS to Initial before main.
 * An operand is loaded as a 64-bit register value with fmv.d.x (a binary32 operand
 * is NaN-boxed by the value given, or deliberately not); a result is read back as
 * its 64 bits with fmv.x.d, so a binary32 result is checked NaN-boxed. fflags is
 * cleared before each operation and read after it. t0 loads, t1 takes the result,
 * t2 the flags; t6 and a0 are the scratch registers of WH_EXPECT.
 */
#ifndef WH_FP_TEST_H
#define WH_FP_TEST_H

#define WH_FS_MASK 0x6000
#define WH_FS_INITIAL 0x2000
#define WH_FS_CLEAN 0x4000
#define WH_FS_DIRTY 0x6000
#define WH_MSTATUS_SD (1 << 63)
#define WH_CSR_FFLAGS 0x001
#define WH_CSR_FRM 0x002
#define WH_CSR_FCSR 0x003

#ifdef __ASSEMBLER__

/* freg = the 64-bit value val. */
.macro FP_LOAD freg, val
  li t0, \val
  fmv.d.x \freg, t0
.endm

/* Fail unless FP register freg holds the 64 bits res and fflags is fl. */
.macro FP_CHECK_F freg, res, fl
  fmv.x.d t1, \freg
  csrr t2, fflags
  WH_EXPECT t1, \res
  WH_EXPECT t2, \fl
.endm

/* Fail unless integer register xreg is res and fflags is fl. */
.macro FP_CHECK_X xreg, res, fl
  csrr t2, fflags
  WH_EXPECT \xreg, \res
  WH_EXPECT t2, \fl
.endm

/* Set mstatus.FS to the field value fs (WH_FS_*). Uses t0. */
.macro FP_SET_FS fs
  li t0, WH_FS_MASK
  csrc mstatus, t0
  li t0, \fs
  csrs mstatus, t0
.endm

/* Fail unless mstatus.FS is fs and mstatus.SD is FS == Dirty. Uses t0, t1. */
.macro FP_EXPECT_FS fs
  csrr t1, mstatus
  li t0, WH_FS_MASK
  and t0, t1, t0
  WH_EXPECT t0, \fs
  srli t0, t1, 63
  .if \fs == WH_FS_DIRTY
  WH_EXPECT t0, 1
  .else
  WH_EXPECT t0, 0
  .endif
.endm

#endif /* __ASSEMBLER__ */
#endif /* WH_FP_TEST_H */
