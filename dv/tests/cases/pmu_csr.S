/*
 * Counter CSRs through reads and writes whose results do not depend on timing:
 *   - mcountinhibit: the write mask 0x7FD (CY, IR, HPM3..HPM10) reads back;
 *   - mhpmevent3..10: event selectors (bits 7:0) read back;
 *   - with every counter inhibited, mcycle, minstret and mhpmcounter3..10 hold
 *     the written value, also after other instructions;
 *   - minstret counting: two reads around three instructions differ by
 *     exactly 4 (the three and the first read); the read right after a write
 *     of N gives N (the architecture: the write replaces the writer's
 *     increment) or N + 1 (this QEMU counts the writer), so the writer rule
 *     itself is left to the reference model, which checks every counter read
 *     of the core; with IR inhibited it stays N;
 *   - mcounteren and scounteren (write mask 0x7FF): in S-mode a counter read
 *     is legal only with its mcounteren bit; in U-mode only with both bits;
 *     hpmcounter11 is illegal in S even with mcounteren = 0x7FF (bit 11 reads
 *     0); an illegal read traps to M (cause 2, mtval 0 or the instruction
 *     bits) and leaves rd unchanged.
 * S and U run with translation off. Counter read values are not compared by
 * the commit-log comparison; this program checks only those that are defined
 * by the architecture independently of timing.
 */
#include "wh_test.h"

#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800

/* The next instruction (4 bytes) must trap to M with an illegal instruction. */
.macro EXPECT_ILLEGAL
  la t0, exp_pc
  la t1, .Lill\@
  sd t1, 0(t0)
.Lill\@:
.endm

/* The last EXPECT_ILLEGAL must have trapped. */
.macro ILLEGAL_TAKEN
  ld t0, exp_pc
  WH_EXPECT t0, 0
.endm

/* A counter read that must be legal: rd is written (was a known junk value). */
.macro READ_LEGAL csr
  li a1, 0x5a5a
  csrr a1, \csr
  li t0, 0x5a5a
  bne a1, t0, .Lok\@
  csrr a1, \csr
  bne a1, t0, .Lok\@
  WH_FAIL_HERE
.Lok\@:
.endm

/* A counter read that must trap; rd keeps its value. */
.macro READ_ILLEGAL csr
  li a1, 0x5a5a
  EXPECT_ILLEGAL
  csrr a1, \csr
  ILLEGAL_TAKEN
  WH_EXPECT a1, 0x5a5a
.endm

  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0

  # mcountinhibit write mask.
  li t0, WH_MCOUNTINHIBIT_WRITE_MASK
  csrw mcountinhibit, t0
  csrr t1, mcountinhibit
  WH_EXPECT t1, WH_MCOUNTINHIBIT_WRITE_MASK

  # Event selectors.
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  li t0, 0x40 + \n
  csrw mhpmevent\n, t0
  .endr
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  csrr t1, mhpmevent\n
  WH_EXPECT t1, 0x40 + \n
  .endr
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  csrw mhpmevent\n, zero
  .endr

  # Inhibited counters hold written values.
  li t0, 0x123456789
  csrw mcycle, t0
  li t0, 0x23456789a
  csrw minstret, t0
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  li t0, 0x1000 * \n + 0x77
  csrw mhpmcounter\n, t0
  .endr
  nop
  nop
  csrr t1, mcycle
  WH_EXPECT t1, 0x123456789
  csrr t1, minstret
  WH_EXPECT t1, 0x23456789a
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  csrr t1, mhpmcounter\n
  WH_EXPECT t1, 0x1000 * \n + 0x77
  .endr
  # The user-level aliases read the same counters.
  csrr t1, cycle
  WH_EXPECT t1, 0x123456789
  csrr t1, instret
  WH_EXPECT t1, 0x23456789a
  csrr t1, hpmcounter5
  WH_EXPECT t1, 0x5077

  # minstret counts retired instructions exactly; IR inhibited it holds.
  # The read right after the write gives 1000 in the architecture (the write
  # replaces the writer's own increment); this QEMU counts the writer (1001).
  # Only the difference is checked here (any value computed from the first read
  # would differ between the two commit logs); the reference model checks the
  # core's value of every counter read.
  csrw mcountinhibit, zero
  li t0, 1000
  csrw minstret, t0
  csrr t1, minstret
  addi t2, zero, 1
  addi t2, t2, 1
  addi t2, t2, 1
  csrr t3, minstret
  sub t4, t3, t1
  WH_EXPECT t4, 4
  li t0, WH_MCOUNTINHIBIT_IR
  csrw mcountinhibit, t0
  li t0, 2000
  csrw minstret, t0
  nop
  nop
  csrr t1, minstret
  WH_EXPECT t1, 2000
  csrw mcountinhibit, zero

  # Counter-enable write masks.
  li t0, WH_MCOUNTEREN_WRITE_MASK
  csrw mcounteren, t0
  csrr t1, mcounteren
  WH_EXPECT t1, WH_MCOUNTEREN_WRITE_MASK
  csrw scounteren, t0
  csrr t1, scounteren
  WH_EXPECT t1, WH_MCOUNTEREN_WRITE_MASK

  # S-mode with mcounteren = 0: every counter read is illegal.
  csrw mcounteren, zero
  csrw scounteren, zero
  la t0, s_part
  j enter_s

s_part:
  READ_ILLEGAL cycle
  READ_ILLEGAL time
  READ_ILLEGAL instret
  READ_ILLEGAL hpmcounter3
  READ_ILLEGAL hpmcounter10
  la t0, m_part2
  j to_m

m_part2:
  # S-mode with mcounteren = 0x7FF: all legal but hpmcounter11.
  li t0, WH_MCOUNTEREN_WRITE_MASK
  csrw mcounteren, t0
  la t0, s_part2
  j enter_s

s_part2:
  READ_LEGAL cycle
  READ_LEGAL time
  READ_LEGAL instret
  READ_LEGAL hpmcounter3
  READ_LEGAL hpmcounter10
  READ_ILLEGAL hpmcounter11
  # U-mode with scounteren = 0: illegal; then CY and IR enabled.
  csrw scounteren, zero
  la t0, u_part
  csrw sepc, t0
  li t0, 0x100
  csrc sstatus, t0
  sret

u_part:
  READ_ILLEGAL cycle
  READ_ILLEGAL instret
  la t0, s_part3
  j to_s

s_part3:
  li t0, WH_MCOUNTEREN_CY | WH_MCOUNTEREN_IR
  csrw scounteren, t0
  csrr t1, scounteren
  WH_EXPECT t1, WH_MCOUNTEREN_CY | WH_MCOUNTEREN_IR
  la t0, u_part2
  csrw sepc, t0
  li t0, 0x100
  csrc sstatus, t0
  sret

u_part2:
  READ_LEGAL cycle
  READ_LEGAL instret
  READ_ILLEGAL time
  READ_ILLEGAL hpmcounter3
  la t0, m_part3
  j to_m

m_part3:
  # mcounteren gates U-mode as well: IR off in mcounteren, on in scounteren.
  li t0, WH_MCOUNTEREN_WRITE_MASK & ~WH_MCOUNTEREN_IR
  csrw mcounteren, t0
  li t0, WH_MCOUNTEREN_WRITE_MASK
  csrw scounteren, t0
  la t0, u_part3
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mret

u_part3:
  READ_LEGAL cycle
  READ_ILLEGAL instret
  la t0, m_done
  j to_m

m_done:
  csrw mcounteren, zero
  csrw scounteren, zero
  WH_PASS

/* Enter S-mode at t0. */
enter_s:
  csrw mepc, t0
  li t1, MSTATUS_MPP
  csrc mstatus, t1
  li t1, MSTATUS_MPP_S
  csrs mstatus, t1
  mret

/* From S or U: continue in M at t0 (ecall with a7 = 1). */
to_m:
  li a7, 1
  ecall
/* From U: continue in S at t0 (ecall with a7 = 2, the monitor returns to S). */
to_s:
  li a7, 2
  ecall

/* M handler: the expected illegal instructions (mtval 0 or the bits), resumed
 * after the instruction in the mode that trapped; ecalls from S and U. */
  .balign 4
m_handler:
  csrr t1, mcause
  li t2, 2
  beq t1, t2, m_illegal
  li t2, 8
  beq t1, t2, m_ecall
  li t2, 9
  beq t1, t2, m_ecall
  j wh_unexpected_trap
m_ecall:
  li t2, 1
  beq a7, t2, m_ecall_to_m
  # To S at t0.
  csrw mepc, t0
  li t1, MSTATUS_MPP
  csrc mstatus, t1
  li t1, MSTATUS_MPP_S
  csrs mstatus, t1
  mret
m_ecall_to_m:
  jr t0
m_illegal:
  la t2, exp_pc
  ld t3, 0(t2)
  csrr t4, mepc
  bne t3, t4, m_bad
  csrr t5, mtval
  beqz t5, 1f
  # The instruction is only 2-byte aligned: two halfword loads.
  lhu t3, 0(t4)
  lhu t6, 2(t4)
  slli t6, t6, 16
  or t3, t3, t6
  bne t5, t3, m_bad
1:
  sd zero, 0(t2)
  addi t4, t4, 4
  csrw mepc, t4
  mret
m_bad:
  li a0, 0xE002
  j wh_exit

  .data
  .balign 8
exp_pc:
  .dword 0
