/*
 * Counter overflow and mode filtering (Sscofpmf; registers chapter, "Counters"
 * and "Counter overflow"):
 *   - OF, MINH, SINH, UINH and EVENT of mhpmevent read back; OF shows in
 *     scountovf (M-mode), a write of 0 clears it;
 *     mideleg bit 13 (LCOFI) is writable;
 *   - the local counter-overflow interrupt delegated to S: mhpmcounter3 counts
 *     retired instructions (event 2) outside M (MINH) from 2^64 - 20; S-mode
 *     runs 40 instructions with sstatus.SIE = 0, so the counter overflows, OF
 *     and sip.LCOFIP are set and nothing is taken; the write that sets SIE
 *     takes the interrupt (scause 0x8000_0000_0000_000D, sepc = the next
 *     instruction); the S handler reads scountovf (bit 3) and clears LCOFIP;
 *   - scountovf in S-mode hides bit 3 while mcounteren bit 3 is 0; in U-mode
 *     it is an illegal instruction;
 *   - mhpmcounter4 with MINH and SINH set counts only the U-mode
 *     instructions of a U-mode loop: exactly 1 + 2 x 50 = 101 (the ecall that
 *     ends the loop traps and does not retire; the mret that enters U-mode
 *     retires in M).
 * Translation is off. The interrupt is taken at the instruction after a CSR
 * write, which is the same point on every implementation; counter values are
 * not compared by the commit-log comparison.
 */
#include "wh_test.h"

#define MSTATUS_SIE 0x2
#define MSTATUS_MIE 0x8
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
/* mhpmcounter3's overflow flag in scountovf and its enable bit in mcounteren */
#define HPM3_OF WH_SCOUNTOVF_OF(3)
#define HPM3_EN WH_MCOUNTEREN_HPM(3)

  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  csrw mie, zero
  csrw mideleg, zero
  csrw medeleg, zero
  # Every counter enabled for S (this QEMU also applies mcounteren to scountovf
  # read in M-mode, which the architecture does not: M-mode reads of scountovf
  # are made with the bits enabled)
  li t0, WH_MCOUNTEREN_WRITE_MASK
  csrw mcounteren, t0

  # OF, MINH, SINH, UINH and EVENT read back; OF seen in scountovf. (Bits 57:8
  # read 0 on the core; the architecture leaves their width to the
  # implementation, so the program does not write them.)
  li t0, WH_MHPMEVENT_WRITE_MASK & ~0xAA
  csrw mhpmevent3, t0
  csrr t1, mhpmevent3
  WH_EXPECT t1, WH_MHPMEVENT_WRITE_MASK & ~0xAA
  csrr t1, scountovf
  andi t1, t1, HPM3_OF
  WH_EXPECT t1, HPM3_OF
  csrw mhpmevent3, zero
  csrr t1, mhpmevent3
  WH_EXPECT t1, 0
  csrr t1, scountovf
  andi t1, t1, HPM3_OF
  WH_EXPECT t1, 0

  # LCOFI delegated to S; S may read every counter.
  li t0, WH_MIP_LCOFIP
  csrs mideleg, t0
  csrr t1, mideleg
  and t1, t1, t0
  WH_EXPECT t1, WH_MIP_LCOFIP
  csrs mie, t0
  la t0, s_handler
  csrw stvec, t0
  li t0, MSTATUS_SIE
  csrc mstatus, t0

  # mhpmcounter3: retired instructions outside M, 20 before the overflow.
  li t0, WH_MHPMEVENT_MINH | WH_EVENT_INSNS_RETIRED
  csrw mhpmevent3, t0
  li t0, -20
  csrw mhpmcounter3, t0
  WH_ENTER MSTATUS_MPP_S, s_overflow

  # S-mode: 40 instructions with SIE = 0: the counter overflows, nothing taken.
s_overflow:
  .rept 40
  addi a5, a5, 1
  .endr
  # (this QEMU notices the overflow of a counter of retired instructions only
  # when the counter is read; the read changes nothing on the core)
  csrr s5, hpmcounter3
  csrr s2, sip
  li t0, WH_MIP_LCOFIP
  and s2, s2, t0
  csrsi sstatus, MSTATUS_SIE
s_lcofi_epc:
  csrci sstatus, MSTATUS_SIE
  ecall
  # M-mode again (the S ecall is not delegated).
m_after_overflow:
  WH_EXPECT s2, WH_MIP_LCOFIP
  ld t1, s_rec_n
  WH_EXPECT t1, 1
  ld t1, s_rec_cause
  li t2, WH_MCAUSE_INTERRUPT | WH_IRQ_LCOFI
  WH_EXPECT_REG t1, t2
  ld t1, s_rec_epc
  la t2, s_lcofi_epc
  WH_EXPECT_REG t1, t2
  ld t1, s_rec_ovf
  andi t1, t1, HPM3_OF
  WH_EXPECT t1, HPM3_OF
  # LCOFIP was cleared by the handler; OF stays set until M clears it.
  csrr t1, mip
  li t0, WH_MIP_LCOFIP
  and t1, t1, t0
  WH_EXPECT t1, 0
  csrr t1, mhpmevent3
  srli t1, t1, 63
  WH_EXPECT t1, 1
  csrr t1, scountovf
  andi t1, t1, HPM3_OF
  WH_EXPECT t1, HPM3_OF

  # scountovf in S with mcounteren bit 3 clear: bit 3 reads 0.
  li t0, HPM3_EN
  csrc mcounteren, t0
  WH_ENTER MSTATUS_MPP_S, s_masked
s_masked:
  csrr s3, scountovf
  ecall
m_after_masked:
  andi t1, s3, HPM3_OF
  WH_EXPECT t1, 0
  li t0, WH_MCOUNTEREN_WRITE_MASK
  csrw mcounteren, t0
  csrw mhpmevent3, zero

  # scountovf in U-mode: illegal.
  la t0, exp_pc
  la t1, u_scountovf
  sd t1, 0(t0)
  WH_ENTER 0, u_scountovf
u_scountovf:
  csrr s4, scountovf
  ecall
m_after_u_ill:
  ld t1, exp_pc
  WH_EXPECT t1, 0

  # mhpmcounter4 counts only U-mode instructions (MINH and SINH set).
  li t0, WH_MHPMEVENT_MINH | WH_MHPMEVENT_SINH | WH_EVENT_INSNS_RETIRED
  csrw mhpmevent4, t0
  csrw mhpmcounter4, zero
  WH_ENTER 0, u_loop
u_loop:
  li t3, 50
1:
  addi t3, t3, -1
  bnez t3, 1b
  ecall
m_after_u_loop:
  csrr t1, mhpmcounter4
  WH_EXPECT t1, 101
  csrw mhpmevent4, zero
  WH_PASS

/* M-mode handler: ecalls from S and U continue at the label after them; an
 * illegal instruction at exp_pc clears exp_pc and resumes after it. */
  .balign 4
m_handler:
  csrr t0, mcause
  li t1, 2
  beq t0, t1, m_illegal
  li t1, 9
  beq t0, t1, m_ecall_s
  li t1, 8
  beq t0, t1, m_ecall_u
  j wh_unexpected_trap
m_illegal:
  csrr t1, mepc
  ld t2, exp_pc
  bne t1, t2, wh_unexpected_trap
  la t2, exp_pc
  sd zero, 0(t2)
  addi t1, t1, 4
  csrw mepc, t1
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mret
m_ecall_s:
  csrr t1, mepc
  la t2, s_lcofi_epc
  addi t2, t2, 4
  la t3, m_after_overflow
  beq t1, t2, m_resume
  la t3, m_after_masked
  j m_resume
m_ecall_u:
  csrr t1, mepc
  la t2, u_loop
  la t3, m_after_u_loop
  bgeu t1, t2, m_resume
  la t3, m_after_u_ill
m_resume:
  csrw mepc, t3
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  mret

/* S-mode handler of the counter-overflow interrupt. */
  .balign 4
s_handler:
  csrr t0, scause
  la t1, s_rec_cause
  sd t0, 0(t1)
  csrr t0, sepc
  la t1, s_rec_epc
  sd t0, 0(t1)
  csrr t0, scountovf
  la t1, s_rec_ovf
  sd t0, 0(t1)
  ld t0, s_rec_n
  addi t0, t0, 1
  la t1, s_rec_n
  sd t0, 0(t1)
  li t0, WH_MIP_LCOFIP
  csrc sip, t0
  sret

  .data
  .balign 8
exp_pc:
  .dword 0
s_rec_n:
  .dword 0
s_rec_cause:
  .dword 0
s_rec_epc:
  .dword 0
s_rec_ovf:
  .dword 0
