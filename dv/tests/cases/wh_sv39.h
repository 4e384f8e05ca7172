/*
 * Assembly helpers of the S-mode directed programs with Sv39 (mmu_dirty_spec,
 * mmu_pte_rewrite): PTE bits, a PTE from a physical address, the entry into S-mode with
 * translation on, and the M-mode trap handler whose S-mode exit call ends the test.
 * Include after wh_test.h.
 */
#ifndef WH_SV39_H
#define WH_SV39_H

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_A 0x40
#define PTE_D 0x80
#define SATP_SV39 0x8000000000000000
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
/* a7 of the S-mode ecall that ends the test with the code in a0 */
#define SBI_EXIT 1

/* PTE value in rd for the physical address in rs and flags (rd may be rs). */
.macro MK_PTE rd, rs, flags
  srli \rd, \rs, 12
  slli \rd, \rd, 10
  ori \rd, \rd, \flags
.endm

/* S-mode check: a mismatch ends the test through the monitor with the case number. */
.macro S_EXPECT reg, val
  .set wh_case, wh_case + 1
  li t6, \val
  beq \reg, t6, .Ls_ok\@
  li a0, wh_case
  li a7, SBI_EXIT
  ecall
.Ls_ok\@:
.endm

/* From M-mode: satp = Sv39 with the root table at label root, sfence.vma, mret to
 * label entry in S-mode. */
.macro ENTER_S_SV39 root, entry
  la t0, \root
  srli t0, t0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, \entry
  csrw mepc, t0
  mret
.endm

/* M-mode trap handler at label name: the S-mode exit call ends the test with a0,
 * anything else fails it with 0xF000 + mcause. */
.macro M_EXIT_TRAP name
  .balign 4
\name:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, 1f
  li t1, SBI_EXIT
  bne a7, t1, 1f
  j wh_exit
1:
  li a0, WH_TRAP_FAIL_BASE
  add a0, a0, t0
  j wh_exit
.endm

#endif
