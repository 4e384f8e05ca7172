/*
 * Context switch of the FP state guided by mstatus.FS and mstatus.SD: an M-mode
 * kernel switches two U-mode tasks on ecall (cause 8) with lazy FP save and restore.
 * - Switch: if SD reads 1 (FS Dirty), f0..f31 and fcsr are saved to the task that
 *   owns the registers; FS is then set Off for the next task.
 * - The next task's first FP instruction traps as illegal (FS Off, cause 2): the
 *   kernel sets FS to Initial, restores that task's state if the registers hold
 *   another task's (else nothing), sets FS Clean and returns to the same instruction.
 * Task A writes all 32 registers and fcsr (FS Dirty: saved at its switch); task B
 * only reads its registers (FMV.X.D, FSD: FS stays Clean, so B is not saved in its
 * first round), then writes one (saved in its second round); A's last round only
 * reads (FMV.X.D and fcsr reads). After each switch back
 * the task checks every register and fcsr it owns. The kernel logs mstatus.FS at every
 * trap; main checks the log and the save and restore counts at the end.
 * Integer registers: task A uses s2..s5, task B s6..s9, the kernel t0..t5 (not saved).
 */
#include "wh_test.h"
#include "wh_fp_test.h"

#define TCB_PC 0
#define TCB_FCSR 8
#define TCB_F 16
#define TCB_SIZE (16 + 32 * 8)

  .data
  .balign 8
tcb_a:
  .zero TCB_SIZE
tcb_b:
  .dword 0
  .dword 0x45                  # frm 2 (RDN), flags OF and NX
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, \
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  .dword 0x4090000000000000 + (\n << 40)
  .endr
cur_task:
  .dword 0
fp_owner:
  .dword 0
n_saves:
  .dword 0
n_restores:
  .dword 0
n_log:
  .dword 0
fs_log:
  .zero 8 * 32
b_copy:
  .dword 0

  .text
  .globl main
main:
  la t0, kernel_trap
  csrw mtvec, t0
  la t0, tcb_a
  la t1, task_a
  sd t1, TCB_PC(t0)
  la t1, tcb_b
  la t2, task_b
  sd t2, TCB_PC(t1)
  # Task A runs first; no task owns the FP registers; FS Off.
  la t1, cur_task
  sd t0, 0(t1)
  FP_SET_FS 0
  WH_ENTER 0, task_a

  # Back from the tasks (ecall with a7 = 1): check the kernel's log and counts.
kernel_done:
  la t0, tcb_a
  csrw mscratch, t0
  ld t1, n_saves
  WH_EXPECT t1, 3
  ld t1, n_restores
  WH_EXPECT t1, 5
  ld t1, n_log
  WH_EXPECT t1, 10
  la s0, fs_log
  # FS at each trap: A's first FP use (Off), A's switch (Dirty), B's first use (Off),
  # B's switch (Clean), A's use after it (Off), A's switch (Dirty), B's use (Off),
  # B's switch (Dirty), A's use (Off), A's exit call (Clean: A only read).
  .irp fs, 0, WH_FS_DIRTY, 0, WH_FS_CLEAN, 0, WH_FS_DIRTY, 0, WH_FS_DIRTY, 0, WH_FS_CLEAN
  ld t1, 0(s0)
  WH_EXPECT t1, \fs
  addi s0, s0, 8
  .endr
  # B's saved state: f7 rewritten in its second round, the rest as restored
  la s0, tcb_b
  ld t1, TCB_FCSR(s0)
  WH_EXPECT t1, 0x45
  ld t1, TCB_F + 7 * 8(s0)
  WH_EXPECT t1, 0x40b0000000000000
  ld t1, TCB_F + 31 * 8(s0)
  WH_EXPECT t1, 0x4090000000000000 + (31 << 40)
  ld t1, b_copy
  WH_EXPECT t1, 0x4090000000000000 + (9 << 40)
  WH_PASS

  # ---------------------------------------------------------------------------
  # Task A (U mode): writes f0..f31 with 100 + n and fcsr, switches, checks.
  # ---------------------------------------------------------------------------
task_a:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, \
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  li s2, 100 + \n
  fcvt.d.l f\n, s2
  .endr
  li s2, 0x83                  # frm 4 (RMM), flags UF and NX
  fscsr s2
  li a7, 0
  ecall
  # Second round: every register and fcsr as A left them
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, \
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fcvt.l.d s3, f\n, rtz
  WH_EXPECT s3, 100 + \n
  .endr
  frcsr s3
  WH_EXPECT s3, 0x83
  # Write one register (Dirty: A is saved again) and switch
  fadd.d f31, f31, f31
  li a7, 0
  ecall
  # Third round: f31 = 262.0, the rest unchanged; only moves to integer registers
  # and CSR reads, which leave FS Clean
  fmv.x.d s3, f31
  WH_EXPECT s3, 0x4070600000000000
  fmv.x.d s3, f0
  WH_EXPECT s3, 0x4059000000000000
  frcsr s3
  WH_EXPECT s3, 0x83
  li a7, 1
  ecall

  # ---------------------------------------------------------------------------
  # Task B (U mode): reads its restored registers, switches, then writes one.
  # ---------------------------------------------------------------------------
task_b:
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, \
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fmv.x.d s6, f\n
  WH_EXPECT s6, 0x4090000000000000 + (\n << 40)
  .endr
  la s7, b_copy
  fsd f9, 0(s7)
  li a7, 0
  ecall
  # Second round: registers restored again (A ran in between)
  fmv.x.d s6, f3
  WH_EXPECT s6, 0x4090000000000000 + (3 << 40)
  frcsr s6
  WH_EXPECT s6, 0x45
  li s6, 2
  fcvt.d.l f7, s6
  fmul.d f7, f7, f7
  fmul.d f7, f7, f7
  fmv.x.d s6, f7
  WH_EXPECT s6, 0x4030000000000000
  fadd.d f7, f7, f7
  fadd.d f7, f7, f7
  fadd.d f7, f7, f7
  fmv.x.d s6, f7
  WH_EXPECT s6, 0x4060000000000000
  fmul.d f7, f7, f7
  fmv.x.d s6, f7
  WH_EXPECT s6, 0x40d0000000000000
  # 16384 / 4 = 4096 (0x40b0...)
  li s6, 4
  fcvt.d.l f8, s6
  fdiv.d f7, f7, f8
  fmv.x.d s6, f8
  li a7, 0
  ecall
  WH_FAIL_HERE

  # ---------------------------------------------------------------------------
  # Kernel (M mode)
  # ---------------------------------------------------------------------------
  .balign 4
kernel_trap:
  # Log FS
  csrr t0, mstatus
  li t1, WH_FS_MASK
  and t0, t0, t1
  la t1, n_log
  ld t2, 0(t1)
  la t3, fs_log
  slli t4, t2, 3
  add t3, t3, t4
  sd t0, 0(t3)
  addi t2, t2, 1
  sd t2, 0(t1)
  csrr t0, mcause
  li t1, 8
  beq t0, t1, k_ecall
  li t1, 2
  beq t0, t1, k_fp_trap
  j wh_unexpected_trap

k_ecall:
  li t1, 1
  beq a7, t1, k_exit
  ld t2, cur_task
  csrr t0, mepc
  addi t0, t0, 4
  sd t0, TCB_PC(t2)
  # Lazy save: only when the registers were written since the last restore
  csrr t0, mstatus
  bgez t0, 1f
  ld t3, fp_owner
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, \
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fsd f\n, TCB_F + 8 * \n(t3)
  .endr
  frcsr t0
  sd t0, TCB_FCSR(t3)
  la t1, n_saves
  ld t0, 0(t1)
  addi t0, t0, 1
  sd t0, 0(t1)
1:
  # Next task, FS Off for it
  la t3, tcb_a
  la t4, tcb_b
  bne t2, t3, 2f
  mv t3, t4
2:
  la t1, cur_task
  sd t3, 0(t1)
  FP_SET_FS 0
  ld t0, TCB_PC(t3)
  csrw mepc, t0
  mret

k_fp_trap:
  # An FP instruction with FS Off; anything else illegal is a failure
  csrr t0, mstatus
  li t1, WH_FS_MASK
  and t0, t0, t1
  bnez t0, wh_unexpected_trap
  FP_SET_FS WH_FS_INITIAL
  ld t2, cur_task
  ld t3, fp_owner
  beq t2, t3, 3f
  .irp n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, \
    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fld f\n, TCB_F + 8 * \n(t2)
  .endr
  ld t0, TCB_FCSR(t2)
  fscsr t0
  la t1, fp_owner
  sd t2, 0(t1)
  la t1, n_restores
  ld t0, 0(t1)
  addi t0, t0, 1
  sd t0, 0(t1)
3:
  FP_SET_FS WH_FS_CLEAN
  mret

k_exit:
  la t0, kernel_done
  csrw mepc, t0
  li t0, 0x1800
  csrs mstatus, t0
  mret
