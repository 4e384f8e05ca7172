/*
 * Illegal-instruction traps of the F and D extensions (cause 2, mtval 0 or the
 * instruction bits; the handler returns past the instruction):
 * - with mstatus.FS Off: an instruction of every class (arithmetic, fused
 *   multiply-add, divide and square root, sign injection, min/max, compare,
 *   classify, both moves, conversions), FLW, FSW, FLD, FSD, C.FLD, C.FSD, C.FLDSP,
 *   C.FSDSP, and every access to fflags, frm and fcsr; none of them writes its
 *   destination or memory, and FS stays Off;
 * - with FS Initial, Clean or Dirty the same instructions run; an FP register write
 *   and a write of fcsr set FS to Dirty and mstatus.SD; a read of fcsr does not;
 * - reserved rounding modes: static rm 5 and 6, and DYN while frm holds 5, 6 or 7,
 *   on operations that round (FADD, FSQRT, FMADD, FCVT.S.D, FCVT.W.S); sign
 *   injection, min/max and compares, which have no rm field, run with frm 7;
 * - reserved encodings: fmt 2 (half precision, not implemented) and 3 (quad), FCVT
 *   with an integer-format field it does not define, FMV.X.W and FCLASS with
 *   another funct3.
 */
#include "wh_test.h"
#include "wh_fp_test.h"

/* Run the instruction at label lbl expecting one illegal-instruction trap. */
.macro T_ILL lbl
  la s2, \lbl
  lw s6, trap_count
  jal zero, \lbl
.endm

/* After the trapping instruction: exactly one more trap must have occurred. */
.macro T_DONE
  lw t0, trap_count
  addi s6, s6, 1
  WH_EXPECT_REG t0, s6
.endm

/* The instruction word w, expecting one illegal-instruction trap. */
.macro T_ILL_WORD w
  T_ILL .Lt_word\@
.Lt_word\@:
  .word \w
  T_DONE
.endm

/* After an instruction that must not trap. */
.macro T_NONE
  lw t0, trap_count
  WH_EXPECT_REG t0, s6
.endm

/* fadd.s f1, f2, f3 with the rounding-mode field rm. */
#define FADD_S_RM(rm) ((3 << 20) | (2 << 15) | ((rm) << 12) | (1 << 7) | 0x53)
/* fsqrt.d f1, f2 with rm. */
#define FSQRT_D_RM(rm) ((0x2d << 25) | (2 << 15) | ((rm) << 12) | (1 << 7) | 0x53)
/* fmadd.s f1, f2, f3, f4 with rm. */
#define FMADD_S_RM(rm) ((4 << 27) | (3 << 20) | (2 << 15) | ((rm) << 12) | (1 << 7) | 0x43)
/* fcvt.s.d f1, f2 with rm. */
#define FCVT_S_D_RM(rm) ((0x20 << 25) | (1 << 20) | (2 << 15) | ((rm) << 12) | (1 << 7) | 0x53)
/* fcvt.w.s a1, f2 with rm. */
#define FCVT_W_S_RM(rm) ((0x60 << 25) | (2 << 15) | ((rm) << 12) | (11 << 7) | 0x53)
/* fadd with fmt (bits 26:25) 2 or 3, rm RNE. */
#define FADD_FMT(fmt) (((fmt) << 25) | (3 << 20) | (2 << 15) | (1 << 7) | 0x53)
/* fcvt.s.<rs2> f1, a2 (funct7 0x68) and fcvt.<rs2>.s a1, f2 (0x60): rs2 4 undefined. */
#define FCVT_S_X_RS2(rs2) ((0x68 << 25) | ((rs2) << 20) | (12 << 15) | (1 << 7) | 0x53)
#define FCVT_X_S_RS2(rs2) ((0x60 << 25) | ((rs2) << 20) | (2 << 15) | (11 << 7) | 0x53)
/* fmv.x.w / fclass.s a1, f2 (funct7 0x70) with funct3 f3. */
#define FMV_X_W_F3(f3) ((0x70 << 25) | (2 << 15) | ((f3) << 12) | (11 << 7) | 0x53)

  .data
  .balign 16
trap_count:
  .word 0
  .word 0
  .balign 16
fp_buf:
  .dword 0x1111111111111111
  .dword 0x2222222222222222
  .dword 0x3ff0000000000000
  .dword 0x4000000000000000

  .text
  .globl main
main:
  la t0, trap_handler
  csrw mtvec, t0
  la s0, fp_buf
  la a0, fp_buf
  li a1, 0x5a5a5a5a5a5a5a5a
  li a2, 7
  fld f2, 16(s0)
  fld f3, 24(s0)
  fmv.d f8, f3

  # FS Off: every F and D instruction and every FP CSR access is illegal.
  FP_SET_FS 0
  FP_EXPECT_FS 0
  lw s6, trap_count
  .irp insn, fadd.s, fsub.d, fmul.s, fdiv.d, fsqrt.s, fmadd.d, fnmsub.s, fsgnj.d, \
    fsgnjx.s, fmin.d, fmax.s, fclass.d, feq.s, flt.d, fle.s, fmv.x.w, fmv.x.d, \
    fmv.w.x, fmv.d.x, fcvt.w.s, fcvt.lu.d, fcvt.s.w, fcvt.d.l, fcvt.s.d, fcvt.d.s, \
    flw, fsw, fld, fsd, c.fld, c.fsd, c.fldsp, c.fsdsp, \
    frflags, fsflags, frrm, fsrm, frcsr, fscsr, csrrwi_fcsr, csrrsi_frm, csrrc_fflags
  T_ILL t_off_\insn
t_off_\insn:
  .ifc \insn, fadd.s
  fadd.s f1, f2, f3
  .endif
  .ifc \insn, fsub.d
  fsub.d f1, f2, f3
  .endif
  .ifc \insn, fmul.s
  fmul.s f1, f2, f3
  .endif
  .ifc \insn, fdiv.d
  fdiv.d f1, f2, f3
  .endif
  .ifc \insn, fsqrt.s
  fsqrt.s f1, f2
  .endif
  .ifc \insn, fmadd.d
  fmadd.d f1, f2, f3, f2
  .endif
  .ifc \insn, fnmsub.s
  fnmsub.s f1, f2, f3, f2
  .endif
  .ifc \insn, fsgnj.d
  fsgnj.d f1, f2, f3
  .endif
  .ifc \insn, fsgnjx.s
  fsgnjx.s f1, f2, f3
  .endif
  .ifc \insn, fmin.d
  fmin.d f1, f2, f3
  .endif
  .ifc \insn, fmax.s
  fmax.s f1, f2, f3
  .endif
  .ifc \insn, fclass.d
  fclass.d a1, f2
  .endif
  .ifc \insn, feq.s
  feq.s a1, f2, f3
  .endif
  .ifc \insn, flt.d
  flt.d a1, f2, f3
  .endif
  .ifc \insn, fle.s
  fle.s a1, f2, f3
  .endif
  .ifc \insn, fmv.x.w
  fmv.x.w a1, f2
  .endif
  .ifc \insn, fmv.x.d
  fmv.x.d a1, f2
  .endif
  .ifc \insn, fmv.w.x
  fmv.w.x f1, a2
  .endif
  .ifc \insn, fmv.d.x
  fmv.d.x f1, a2
  .endif
  .ifc \insn, fcvt.w.s
  fcvt.w.s a1, f2
  .endif
  .ifc \insn, fcvt.lu.d
  fcvt.lu.d a1, f2
  .endif
  .ifc \insn, fcvt.s.w
  fcvt.s.w f1, a2
  .endif
  .ifc \insn, fcvt.d.l
  fcvt.d.l f1, a2
  .endif
  .ifc \insn, fcvt.s.d
  fcvt.s.d f1, f2
  .endif
  .ifc \insn, fcvt.d.s
  fcvt.d.s f1, f2
  .endif
  .ifc \insn, flw
  flw f1, 0(s0)
  .endif
  .ifc \insn, fsw
  fsw f2, 0(s0)
  .endif
  .ifc \insn, fld
  fld f1, 0(s0)
  .endif
  .ifc \insn, fsd
  fsd f2, 8(s0)
  .endif
  .ifc \insn, c.fld
  c.fld f9, 0(a0)
  .endif
  .ifc \insn, c.fsd
  c.fsd f8, 8(a0)
  .endif
  .ifc \insn, c.fldsp
  c.fldsp f1, 0(sp)
  .endif
  .ifc \insn, c.fsdsp
  c.fsdsp f2, 0(sp)
  .endif
  .ifc \insn, frflags
  frflags a1
  .endif
  .ifc \insn, fsflags
  fsflags a1, a2
  .endif
  .ifc \insn, frrm
  frrm a1
  .endif
  .ifc \insn, fsrm
  fsrm a1, a2
  .endif
  .ifc \insn, frcsr
  frcsr a1
  .endif
  .ifc \insn, fscsr
  fscsr a1, a2
  .endif
  .ifc \insn, csrrwi_fcsr
  csrrwi a1, fcsr, 3
  .endif
  .ifc \insn, csrrsi_frm
  csrrsi a1, frm, 1
  .endif
  .ifc \insn, csrrc_fflags
  csrrc a1, fflags, a2
  .endif
  T_DONE
  WH_EXPECT a1, 0x5a5a5a5a5a5a5a5a
  .endr
  FP_EXPECT_FS 0
  ld t1, 0(s0)
  WH_EXPECT t1, 0x1111111111111111
  ld t1, 8(s0)
  WH_EXPECT t1, 0x2222222222222222
  lw t0, trap_count
  WH_EXPECT t0, 42

  # FS Initial: FP instructions run; a read of fcsr leaves FS Initial.
  FP_SET_FS WH_FS_INITIAL
  FP_EXPECT_FS WH_FS_INITIAL
  frcsr a1
  T_NONE
  WH_EXPECT a1, 0
  FP_EXPECT_FS WH_FS_INITIAL
  fadd.d f1, f2, f3
  T_NONE
  FP_EXPECT_FS WH_FS_DIRTY
  fmv.x.d a1, f1
  WH_EXPECT a1, 0x4008000000000000
  # FS Clean: a register write, a load and a write of fcsr make it Dirty.
  FP_SET_FS WH_FS_CLEAN
  FP_EXPECT_FS WH_FS_CLEAN
  frflags a1
  FP_EXPECT_FS WH_FS_CLEAN
  fmul.s f4, f2, f3
  FP_EXPECT_FS WH_FS_DIRTY
  FP_SET_FS WH_FS_CLEAN
  fld f5, 16(s0)
  FP_EXPECT_FS WH_FS_DIRTY
  FP_SET_FS WH_FS_CLEAN
  fsflags a1, zero
  FP_EXPECT_FS WH_FS_DIRTY
  FP_SET_FS WH_FS_CLEAN
  fmv.w.x f6, a2
  FP_EXPECT_FS WH_FS_DIRTY
  FP_SET_FS WH_FS_CLEAN
  fcvt.d.l f7, a2
  FP_EXPECT_FS WH_FS_DIRTY
  # FS Dirty stays Dirty.
  fsqrt.d f7, f7
  FP_EXPECT_FS WH_FS_DIRTY
  T_NONE

  # Reserved static rounding modes 5 and 6.
  .irp rm, 5, 6
  T_ILL t_rm_add\rm
t_rm_add\rm:
  .word FADD_S_RM(\rm)
  T_DONE
  T_ILL t_rm_sqrt\rm
t_rm_sqrt\rm:
  .word FSQRT_D_RM(\rm)
  T_DONE
  T_ILL t_rm_fma\rm
t_rm_fma\rm:
  .word FMADD_S_RM(\rm)
  T_DONE
  T_ILL t_rm_cvt\rm
t_rm_cvt\rm:
  .word FCVT_S_D_RM(\rm)
  T_DONE
  T_ILL t_rm_cvtw\rm
t_rm_cvtw\rm:
  .word FCVT_W_S_RM(\rm)
  T_DONE
  .endr
  # Valid static modes still run.
  .word FADD_S_RM(4)
  .word FCVT_W_S_RM(1)
  T_NONE

  # DYN with frm 5, 6, 7: the rounding operations trap; those without rm run.
  .irp frmv, 5, 6, 7
  csrwi frm, \frmv
  csrr t1, frm
  WH_EXPECT t1, \frmv
  T_ILL t_dyn_add\frmv
t_dyn_add\frmv:
  fadd.s f1, f2, f3, dyn
  T_DONE
  T_ILL t_dyn_sqrt\frmv
t_dyn_sqrt\frmv:
  fsqrt.d f1, f2, dyn
  T_DONE
  T_ILL t_dyn_fma\frmv
t_dyn_fma\frmv:
  fmadd.s f1, f2, f3, f4, dyn
  T_DONE
  T_ILL t_dyn_cvt\frmv
t_dyn_cvt\frmv:
  fcvt.s.d f1, f2, dyn
  T_DONE
  T_ILL t_dyn_cvtw\frmv
t_dyn_cvtw\frmv:
  fcvt.w.s a1, f2, dyn
  T_DONE
  fsgnj.d f9, f2, f3
  fmin.s f10, f2, f3
  feq.d a3, f2, f2
  fmv.x.d a4, f2
  fadd.d f11, f2, f3, rne
  T_NONE
  WH_EXPECT a3, 1
  .endr
  csrwi frm, 0
  fadd.s f1, f2, f3, dyn
  T_NONE

  # Reserved encodings: fmt 2 and 3, undefined FCVT integer formats, FMV.X.W and
  # FCLASS with another funct3.
  .irp w, FADD_FMT(2), FADD_FMT(3), FCVT_S_X_RS2(4), FCVT_S_X_RS2(31), \
    FCVT_X_S_RS2(4), FCVT_X_S_RS2(8), FMV_X_W_F3(2), FMV_X_W_F3(7)
  T_ILL_WORD \w
  .endr

  lw t0, trap_count
  WH_EXPECT t0, 42 + 10 + 15 + 8
  WH_PASS

  # Checks mcause 2, mepc (s2), mtval 0 or the instruction bits (the low 16 bits for
  # an RVC instruction), counts the trap and returns past the instruction.
  .balign 4
trap_handler:
  csrr t0, mcause
  WH_EXPECT t0, 2
  csrr t1, mepc
  WH_EXPECT_REG t1, s2
  csrr t2, mtval
  lhu t4, 0(t1)
  andi t5, t4, 3
  li t3, 3
  bne t5, t3, 1f
  lhu t3, 2(t1)
  slli t3, t3, 16
  or t4, t4, t3
1:
  beqz t2, 2f
  WH_EXPECT_REG t2, t4
2:
  la t3, trap_count
  lw t4, 0(t3)
  addi t4, t4, 1
  sw t4, 0(t3)
  lhu t4, 0(t1)
  andi t4, t4, 3
  addi t1, t1, 2
  li t3, 3
  bne t4, t3, 3f
  addi t1, t1, 2
3:
  csrw mepc, t1
  mret
