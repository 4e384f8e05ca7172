/*
 * Interrupt sweep over macro-op pairs (test plan, corner case C-03: an
 * interrupt taken between the retirement of a pair's head and its tail).
 * The main loop is straight-line code of dependent single-cycle pairs at
 * distances 1 to 3 (a head writes a register, its tail reads it), with a
 * store tail and a branch tail among them. The machine timer interrupt of the
 * CLINT interrupts it again and again: each handler entry moves mtimecmp to
 * mtime + SWEEP_BASE + d, where d runs through 0..(SWEEP_STEPS - 1) and
 * starts again, so the interrupts fall on every phase of the loop body (mtime
 * counts system clock cycles, 1.6 core cycles each, and the timer level
 * crosses into the core clock through synchronizers). SWEEP_BASE covers the
 * rest of the handler (an uncached store to the CLINT and mret), so that the
 * next interrupt is not already pending when the handler returns. After SWEEP_IRQS interrupts the timer is
 * switched off and the program checks the loop's sums against a second
 * computation of them that has no pairs (two chains computed the same way).
 * Every interrupt is a machine timer interrupt in M-mode at an epc inside the
 * loop; any other trap fails the test.
 * Not for QEMU: the interrupts depend on the core's timing (the bench runs it
 * with +no_qemu=1; the reference model checks every instruction and trap).
 */
#include "wh_test.h"

#define CLINT_MTIMECMP 0x02004000
#define CLINT_MTIME 0x0200BFF8
#define MIE_MTIE 0x80
#define MSTATUS_MIE 0x8
#define MCAUSE_MTI 0x8000000000000007
#define SWEEP_BASE 100
#define SWEEP_STEPS 29
#define SWEEP_IRQS 120

  .data
  .balign 8
sweep_d:
  .dword 0
sweep_n:
  .dword 0
store_slot:
  .dword 0

  .text
  .balign 4
  .globl main
main:
  .option push
  .option norvc
  addi sp, sp, -16
  sd ra, 0(sp)
  la t0, irq_handler
  csrw mtvec, t0
  li t0, MIE_MTIE
  csrw mie, t0
  /* First interrupt soon after the start */
  li t0, CLINT_MTIME
  ld t1, 0(t0)
  addi t1, t1, 40
  li t0, CLINT_MTIMECMP
  sd t1, 0(t0)
  csrsi mstatus, MSTATUS_MIE
  /* s2: iterations; s3, s4: sums of the pairs; s5: store-tail base */
  li s2, 0
  li s3, 0
  li s4, 0
  la s5, store_slot
loop:
  /* distance 1: head addi a0, tail add reading a0 */
  addi a0, s2, 3
  add s3, s3, a0
  /* distance 2: head slli a1, one independent instruction, tail xor */
  slli a1, s2, 2
  addi a2, s2, 1
  xor s4, s4, a1
  /* distance 1: head add, tail sub */
  add a3, a2, a0
  sub s3, s3, a3
  /* store tail: head addi of the address base, store through it */
  addi a4, s5, 0
  sd a3, 0(a4)
  /* distance 3 */
  ori a5, s2, 5
  addi a6, s2, 7
  andi a7, s2, 12
  add s4, s4, a5
  add s4, s4, a6
  add s3, s3, a7
  /* branch tail: head addi, conditional branch reading it (never taken) */
  addi t3, s2, 1
  beq t3, zero, fail_branch
  addi s2, s2, 1
  ld t4, sweep_n
  li t5, SWEEP_IRQS
  bltu t4, t5, loop
  .option pop

  /* Timer off, interrupts off */
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero
  li t0, CLINT_MTIMECMP
  li t1, -1
  sd t1, 0(t0)

  /* The same sums for s2 iterations, one instruction at a time with no pair:
   * each value goes through t2 and is combined two instructions later. */
  li t0, 0
  li s6, 0
  li s7, 0
check:
  bgeu t0, s2, check_done
  addi t2, t0, 3
  nop
  nop
  add s6, s6, t2
  addi t1, t0, 1
  add t1, t1, t2
  nop
  sub s6, s6, t1
  slli t2, t0, 2
  nop
  xor s7, s7, t2
  ori t2, t0, 5
  nop
  add s7, s7, t2
  addi t2, t0, 7
  nop
  add s7, s7, t2
  andi t2, t0, 12
  nop
  add s6, s6, t2
  addi t0, t0, 1
  j check
check_done:
  WH_EXPECT_REG s3, s6
  WH_EXPECT_REG s4, s7
  ld t1, sweep_n
  li t2, SWEEP_IRQS
  bltu t1, t2, fail_count
  li a0, 0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

fail_branch:
  li a0, 0x100
  j wh_exit
fail_count:
  li a0, 0x101
  j wh_exit

/* Machine timer handler: counts, moves mtimecmp to mtime + SWEEP_BASE + d (d
 * sweeps 0..SWEEP_STEPS-1) and returns. Saves the registers it uses. */
  .balign 4
irq_handler:
  csrw mscratch, t0
  csrr t0, mcause
  addi sp, sp, -24
  sd t1, 0(sp)
  sd t2, 8(sp)
  li t1, MCAUSE_MTI
  bne t0, t1, irq_unexpected
  la t0, sweep_n
  ld t1, 0(t0)
  addi t1, t1, 1
  sd t1, 0(t0)
  la t0, sweep_d
  ld t1, 0(t0)
  addi t1, t1, 1
  li t2, SWEEP_STEPS
  bltu t1, t2, 1f
  li t1, 0
1:
  sd t1, 0(t0)
  li t0, CLINT_MTIME
  ld t2, 0(t0)
  add t2, t2, t1
  addi t2, t2, SWEEP_BASE
  li t0, CLINT_MTIMECMP
  sd t2, 0(t0)
  ld t1, 0(sp)
  ld t2, 8(sp)
  addi sp, sp, 24
  csrr t0, mscratch
  mret
irq_unexpected:
  csrr a0, mcause
  li t1, WH_TRAP_FAIL_BASE
  add a0, a0, t1
  j wh_exit
