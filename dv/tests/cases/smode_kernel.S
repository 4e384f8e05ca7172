/*
 * A hand-written S-mode kernel that pages and takes traps.
 * M-mode monitor: builds Sv39 page tables, delegates the U ecall and the three
 * page faults (medeleg) and the supervisor interrupts (mideleg), enters S-mode
 * with mret and serves the kernel's ecalls (cause 9): fail, increment, done.
 * Page tables (two roots sharing the kernel's tables):
 *   - 4 KiB pages: identity map of the 256 KiB program (kernel RWX, global), a
 *     user text page (RX, U), a user data page (RW, U, A and D clear);
 *   - 2 MiB superpage: 0x8020_0000 -> 0x8000_0000 (kernel alias, RW);
 *   - 1 GiB superpage: 0xC000_0000 -> 0x8000_0000 (kernel alias, RW), and in
 *     the second address space (ASID 2) 0x4000_0000 -> 0x8000_0000 (U, R);
 *   - in the first address space (ASID 1), 0x4000_0000.. is mapped on demand.
 * S-mode kernel: turns on paging (satp, sfence.vma), checks the aliases, runs a
 * U-mode task that takes a load, a store and a fetch page fault on unmapped
 * pages and a store fault on a read-only page, which the kernel handles by
 * mapping or upgrading the page and returning to the faulting instruction;
 * the task ecalls to the kernel (add, done). The kernel then checks the A and
 * D bits that the hardware set (A after any access, D after a store only),
 * SUM, MXR, the S-mode fetch fault on a U page, invalid PTEs (misaligned
 * superpage, W without R, no leaf at level 0), address spaces told apart by
 * ASID without a fence, and sfence.vma by address and ASID, by ASID, by
 * address and in whole after changing a PTE. Back in M-mode: MPRV with MPP S
 * (translated load) and MPP U (page fault on a kernel page). Ends with PASS.
 * Traps: t0..t5 are clobbered by every handler; checks use t6 and a0. Fail
 * codes: case numbers; 0xE000 + scause for an unexpected S trap.
 */
#include "wh_test.h"

#define RAM_BASE 0x80000000
#define USER_VA 0x40000000
#define ALIAS_2M 0x80200000
#define ALIAS_1G 0xC0000000
#define BAD_SUPER_VA 0x80400000
#define W_ONLY_VA 0x80064000
#define NO_LEAF_VA 0x80065000
#define XONLY_VA 0x40004000

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_U 0x10
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_KERNEL (PTE_V | PTE_R | PTE_W | PTE_X | PTE_G | PTE_A | PTE_D)

#define SATP_SV39 0x8000000000000000
#define SATP_ASID1 0x0000100000000000
#define SATP_ASID2 0x0000200000000000

#define MSTATUS_SIE 0x2
#define MSTATUS_SPP 0x100
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
#define MSTATUS_MPRV 0x20000
#define MSTATUS_SUM 0x40000
#define MSTATUS_MXR 0x80000

/* Kernel calls to the monitor (a7) and user calls to the kernel (a7). */
#define SBI_FAIL 1
#define SBI_INC 2
#define SBI_DONE 3
#define SYS_FAIL 1
#define SYS_ADD 2
#define SYS_DONE 3

#define POOL0_PAT 0x1111000011110000
#define POOL3_PAT 0x3333000033330000
#define UDATA_PAT 0x0123456789abcdef
#define ALIAS_PAT 0x5a5a00005a5a0000
#define LAZY_RESULT 0x5a5

/* PTE value in rd for the physical address in rs and flags (rd may be rs). */
.macro MK_PTE rd, rs, flags
  srli \rd, \rs, 12
  slli \rd, \rd, 10
  ori \rd, \rd, \flags
.endm

/* Address of the entry of virtual address va (register) at level lvl (0..2) in the
 * table at tbl (register), into rd. Clobbers rd only. */
.macro PTE_ADDR rd, tbl, va, lvl
  srli \rd, \va, (12 + 9 * \lvl)
  andi \rd, \rd, 511
  slli \rd, \rd, 3
  add \rd, \rd, \tbl
.endm

/* S/U-mode check: on a mismatch the kernel ends the test through the monitor. */
.macro K_EXPECT reg, val
  .set wh_case, wh_case + 1
  li t6, \val
  beq \reg, t6, .Lk_ok\@
  li a0, wh_case
  j k_fail
.Lk_ok\@:
.endm

.macro K_EXPECT_REG a, b
  .set wh_case, wh_case + 1
  beq \a, \b, .Lk_ok\@
  li a0, wh_case
  j k_fail
.Lk_ok\@:
.endm

/* U-mode check: a failure is reported by an ecall to the kernel. */
.macro U_EXPECT_REG a, b
  .set wh_case, wh_case + 1
  beq \a, \b, .Lu_ok\@
  li a0, wh_case
  li a7, SYS_FAIL
  ecall
.Lu_ok\@:
.endm

.macro U_EXPECT reg, val
  li t6, \val
  U_EXPECT_REG \reg, t6
.endm

/* The next instruction must trap with cause and tval (register, not t0/t1);
 * the handler (S or M) checks both and resumes at label resume. */
.macro EXPECT_FAULT cause, tvalreg, resume
  la t0, exp_cause
  li t1, \cause
  sd t1, 0(t0)
  sd \tvalreg, 8(t0)
  la t1, \resume
  sd t1, 16(t0)
.endm

/* After the resume label: the expected trap must have been taken. */
.macro FAULT_TAKEN_K
  .set wh_case, wh_case + 1
  ld t0, exp_cause
  beqz t0, .Lk_ok\@
  li a0, wh_case
  j k_fail
.Lk_ok\@:
.endm

.macro FAULT_TAKEN_M
  .set wh_case, wh_case + 1
  ld t0, exp_cause
  beqz t0, .Lm_ok\@
  li a0, wh_case
  j wh_exit
.Lm_ok\@:
.endm

/* ----------------------------------------------------------------------------
 * M-mode monitor
 * ------------------------------------------------------------------------- */
  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0

  # Kernel L0 table: identity map of the 64 pages of the program.
  la a0, pt_l0k
  li a1, RAM_BASE
  li a2, 64
  li a3, 4096
1:
  MK_PTE t0, a1, PTE_KERNEL
  sd t0, 0(a0)
  addi a0, a0, 8
  add a1, a1, a3
  addi a2, a2, -1
  bnez a2, 1b
  la a0, pt_l0k
  # User text: R X U, A preset (not a subject of the A/D checks).
  la a1, user_task
  PTE_ADDR a2, a0, a1, 0
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A
  sd t0, 0(a2)
  # User data: R W U with A and D clear: the hardware sets them.
  la a1, u_data
  PTE_ADDR a2, a0, a1, 0
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_U
  sd t0, 0(a2)
  # Invalid leaves: W without R, and a pointer at level 0.
  li a1, W_ONLY_VA
  PTE_ADDR a2, a0, a1, 0
  MK_PTE t0, a1, PTE_V | PTE_W | PTE_A | PTE_D
  sd t0, 0(a2)
  li a1, NO_LEAF_VA
  PTE_ADDR a2, a0, a1, 0
  MK_PTE t0, a0, PTE_V
  sd t0, 0(a2)

  # Kernel L1 table: [0] -> L0, [1] 2 MiB alias, [2] misaligned 2 MiB leaf.
  la a0, pt_l1k
  la a1, pt_l0k
  MK_PTE t0, a1, PTE_V
  sd t0, 0(a0)
  li a1, RAM_BASE
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_G | PTE_A | PTE_D
  sd t0, 8(a0)
  li a1, RAM_BASE + 0x1000
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_G | PTE_A
  sd t0, 16(a0)

  # User region of ASID 1: L1 [0] -> L0 (empty but for the X-only kernel page).
  la a0, pt_l1u
  la a1, pt_l0u
  MK_PTE t0, a1, PTE_V
  sd t0, 0(a0)
  la a0, pt_l0u
  li a1, XONLY_VA
  PTE_ADDR a2, a0, a1, 0
  la a1, lazy_code
  MK_PTE t0, a1, PTE_V | PTE_X | PTE_G | PTE_A
  sd t0, 0(a2)

  # Roots. Both: [2] -> kernel L1, [3] 1 GiB kernel alias.
  # ASID 1: [1] -> user region. ASID 2: [1] 1 GiB U read-only page.
  la a0, pt_root1
  la a4, pt_root2
  la a1, pt_l1k
  MK_PTE t0, a1, PTE_V
  sd t0, 16(a0)
  sd t0, 16(a4)
  li a1, RAM_BASE
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_G | PTE_A | PTE_D
  sd t0, 24(a0)
  sd t0, 24(a4)
  la a1, pt_l1u
  MK_PTE t0, a1, PTE_V
  sd t0, 8(a0)
  li a1, RAM_BASE
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_U | PTE_A
  sd t0, 8(a4)

  # Pool pages for the demand mappings hold known patterns.
  la a0, pool0
  li t0, POOL0_PAT
  sd t0, 0(a0)
  la a0, pool3
  li t0, POOL3_PAT
  sd t0, 0(a0)

  # Delegation: U ecall and the page faults; SSI, STI, SEI.
  li t0, (1 << 8) | (1 << 12) | (1 << 13) | (1 << 15)
  csrw medeleg, t0
  csrr t1, medeleg
  WH_EXPECT_REG t1, t0
  li t0, 0x222
  csrw mideleg, t0
  csrr t1, mideleg
  WH_EXPECT t1, 0x222

  # Enter the kernel in S-mode, translation off.
  csrw satp, zero
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, kernel_entry
  csrw mepc, t0
  mret

/* After SBI_DONE: MPRV checks in M-mode with the kernel's satp still set. */
m_after_kernel:
  csrr t0, satp
  li t1, SATP_SV39 | SATP_ASID1
  la t2, pt_root1
  srli t2, t2, 12
  or t1, t1, t2
  WH_EXPECT_REG t0, t1
  # MPRV with MPP = S: the load is translated (1 GiB alias).
  la s0, alias_word
  ld s1, 0(s0)
  li t0, ALIAS_1G - RAM_BASE
  add s2, s0, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  ld s3, 0(s2)
  WH_EXPECT_REG s3, s1
  # MPRV with MPP = U: a kernel page gives a load page fault, taken in M (mtval is
  # the virtual address). The trap sets MPP = M, so the handler runs untranslated.
  # (The expectation is stored first: with MPP = U even that store would fault.)
  EXPECT_FAULT 13, s2, m_mprv_u_done
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  ld s3, 0(s2)
m_mprv_u_done:
  # mret back to M leaves MPRV set and MPP = U: clear MPRV before any access.
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  FAULT_TAKEN_M
  csrw satp, zero
  WH_PASS

/* M trap handler: kernel ecalls and the expected faults of M-mode checks. */
  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, m_trap_fault
  # Ecall from S: MPP must be S.
  csrr t2, mstatus
  srli t2, t2, 11
  andi t2, t2, 3
  li t1, 1
  bne t2, t1, m_trap_bad
  li t1, SBI_FAIL
  bne a7, t1, 1f
  j wh_exit
1:
  li t1, SBI_DONE
  beq a7, t1, m_after_kernel
  li t1, SBI_INC
  bne a7, t1, m_trap_bad
  addi a0, a0, 1
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
m_trap_fault:
  la t2, exp_cause
  ld t3, 0(t2)
  bne t0, t3, m_trap_bad
  csrr t4, mtval
  ld t5, 8(t2)
  bne t4, t5, m_trap_bad
  ld t5, 16(t2)
  csrw mepc, t5
  sd zero, 0(t2)
  mret
m_trap_bad:
  j wh_unexpected_trap

/* ----------------------------------------------------------------------------
 * S-mode kernel
 * ------------------------------------------------------------------------- */
kernel_entry:
  la t0, s_trap
  csrw stvec, t0
  # Paging on: Sv39, ASID 1. The kernel's own code is identity mapped.
  la t0, pt_root1
  srli t0, t0, 12
  li t1, SATP_SV39 | SATP_ASID1
  or s11, t0, t1
  la t0, pt_root2
  srli t0, t0, 12
  li t1, SATP_SV39 | SATP_ASID2
  or s10, t0, t1
  csrw satp, s11
  sfence.vma
  csrr t0, satp
  K_EXPECT_REG t0, s11

  # Superpage aliases: write through the identity map, read through 2 MiB and
  # 1 GiB aliases; write through the 1 GiB alias, read through the others.
  la s0, alias_word
  li t0, ALIAS_2M - RAM_BASE
  add s1, s0, t0
  li t0, ALIAS_1G - RAM_BASE
  add s2, s0, t0
  li a1, ALIAS_PAT
  sd a1, 0(s0)
  ld a2, 0(s1)
  K_EXPECT_REG a2, a1
  ld a2, 0(s2)
  K_EXPECT_REG a2, a1
  not a1, a1
  sd a1, 0(s2)
  ld a2, 0(s0)
  K_EXPECT_REG a2, a1
  ld a2, 0(s1)
  K_EXPECT_REG a2, a1

  # The U-mode task, entered with sret (SPP = U).
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  la t0, user_task
  csrw sepc, t0
  sret

/* The task ended (SYS_DONE, a0 = its check value). */
kernel_after_user:
  K_EXPECT a0, 0x600d
  # Demand faults, in order: load (page 0), store (page 1), fetch (page 2), store
  # to the read-only page 0. Each log entry is cause | page << 8.
  la s0, fault_log
  lw t0, 0(s0)
  K_EXPECT t0, 4
  lw t0, 4(s0)
  K_EXPECT t0, 13
  lw t0, 8(s0)
  K_EXPECT t0, 15 | (1 << 8)
  lw t0, 12(s0)
  K_EXPECT t0, 12 | (2 << 8)
  lw t0, 16(s0)
  K_EXPECT t0, 15

  # A and D set by the hardware: user data page loaded only (A, not D); page 0
  # loaded then stored after the upgrade (A, D, W); page 1 stored (A, D);
  # page 2 fetched only (A, not D).
  la a0, pt_l0k
  la a1, u_data
  PTE_ADDR a2, a0, a1, 0
  ld t0, 0(a2)
  andi t0, t0, PTE_A | PTE_D
  K_EXPECT t0, PTE_A
  la a0, pt_l0u
  ld t0, 0(a0)
  andi t0, t0, PTE_A | PTE_D | PTE_W
  K_EXPECT t0, PTE_A | PTE_D | PTE_W
  ld t0, 8(a0)
  andi t0, t0, PTE_A | PTE_D
  K_EXPECT t0, PTE_A | PTE_D
  ld t0, 16(a0)
  andi t0, t0, PTE_A | PTE_D
  K_EXPECT t0, PTE_A
  # What the task stored reached the physical pages.
  la a0, pool1
  ld t0, 8(a0)
  K_EXPECT t0, 0x1234567
  la a0, pool0
  ld t0, 16(a0)
  K_EXPECT t0, 0x7654321

  # SUM: an S-mode load or store to a U page faults unless SUM = 1.
  la s0, u_data
  EXPECT_FAULT 13, s0, k_sum_load_done
  ld a1, 0(s0)
k_sum_load_done:
  FAULT_TAKEN_K
  EXPECT_FAULT 15, s0, k_sum_store_done
  sd zero, 0(s0)
k_sum_store_done:
  FAULT_TAKEN_K
  li t0, MSTATUS_SUM
  csrs sstatus, t0
  ld a1, 0(s0)
  K_EXPECT a1, UDATA_PAT
  # S-mode never executes from a U page, even with SUM = 1.
  la s1, user_task
  EXPECT_FAULT 12, s1, k_sum_fetch_done
  jalr ra, 0(s1)
k_sum_fetch_done:
  FAULT_TAKEN_K
  li t0, MSTATUS_SUM
  csrc sstatus, t0

  # MXR: a load from an execute-only page faults unless MXR = 1.
  li s0, XONLY_VA
  EXPECT_FAULT 13, s0, k_mxr_done
  ld a1, 0(s0)
k_mxr_done:
  FAULT_TAKEN_K
  li t0, MSTATUS_MXR
  csrs sstatus, t0
  ld a1, 0(s0)
  la t0, lazy_code
  ld a2, 0(t0)
  K_EXPECT_REG a1, a2
  li t0, MSTATUS_MXR
  csrc sstatus, t0

  # Invalid PTEs: misaligned 2 MiB superpage, W without R, no leaf at level 0.
  li s0, BAD_SUPER_VA
  EXPECT_FAULT 13, s0, k_bad_super_done
  ld a1, 0(s0)
k_bad_super_done:
  FAULT_TAKEN_K
  li s0, W_ONLY_VA
  EXPECT_FAULT 13, s0, k_w_only_load_done
  ld a1, 0(s0)
k_w_only_load_done:
  FAULT_TAKEN_K
  EXPECT_FAULT 15, s0, k_w_only_store_done
  sd a1, 0(s0)
k_w_only_store_done:
  FAULT_TAKEN_K
  li s0, NO_LEAF_VA
  EXPECT_FAULT 13, s0, k_no_leaf_done
  ld a1, 0(s0)
k_no_leaf_done:
  FAULT_TAKEN_K

  # Address spaces: USER_VA is page 0 (pool0) under ASID 1 and the start of RAM
  # (1 GiB U page) under ASID 2. Switching satp needs no fence.
  li t0, MSTATUS_SUM
  csrs sstatus, t0
  li s0, USER_VA
  li t0, RAM_BASE
  ld s1, 0(t0)
  li s2, POOL0_PAT
  li s3, POOL3_PAT
  li s4, 1
  la s5, pt_l0u
  ld a1, 0(s0)
  K_EXPECT_REG a1, s2
  csrw satp, s10
  ld a1, 0(s0)
  K_EXPECT_REG a1, s1
  csrw satp, s11
  ld a1, 0(s0)
  K_EXPECT_REG a1, s2

  # sfence.vma by address and ASID 1, run under ASID 2 after changing ASID 1's
  # PTE (page 0 -> pool3); ASID 2 keeps its mapping.
  csrw satp, s10
  la t0, pool3
  MK_PTE t0, t0, PTE_V | PTE_R | PTE_U | PTE_A
  sd t0, 0(s5)
  sfence.vma s0, s4
  ld a1, 0(s0)
  K_EXPECT_REG a1, s1
  csrw satp, s11
  ld a1, 0(s0)
  K_EXPECT_REG a1, s3
  # sfence.vma by ASID (page 0 -> pool0).
  la t0, pool0
  MK_PTE t0, t0, PTE_V | PTE_R | PTE_U | PTE_A
  sd t0, 0(s5)
  sfence.vma zero, s4
  ld a1, 0(s0)
  K_EXPECT_REG a1, s2
  # sfence.vma by address (page 0 -> pool3).
  la t0, pool3
  MK_PTE t0, t0, PTE_V | PTE_R | PTE_U | PTE_A
  sd t0, 0(s5)
  sfence.vma s0, zero
  ld a1, 0(s0)
  K_EXPECT_REG a1, s3
  # Whole sfence.vma (page 0 -> pool0).
  la t0, pool0
  MK_PTE t0, t0, PTE_V | PTE_R | PTE_U | PTE_A
  sd t0, 0(s5)
  sfence.vma
  ld a1, 0(s0)
  K_EXPECT_REG a1, s2
  li t0, MSTATUS_SUM
  csrc sstatus, t0

  # Ecall to the monitor that returns (cause 9, mepc + 4).
  li a0, 41
  li a7, SBI_INC
  ecall
  K_EXPECT a0, 42
  li a7, SBI_DONE
  ecall
  li a0, 0xE0FF
  j k_fail

/* Failure from S-mode: a0 = code, reported by the monitor. */
k_fail:
  li a7, SBI_FAIL
  ecall

/* S trap handler: user ecalls, expected faults, demand paging. */
  .balign 4
s_trap:
  csrr t0, scause
  bltz t0, s_trap_bad
  li t1, 8
  beq t0, t1, s_syscall
  la t2, exp_cause
  ld t3, 0(t2)
  beqz t3, s_demand
  # An expected fault of the kernel itself: from S (SPP = 1), cause and tval.
  bne t0, t3, s_trap_bad
  csrr t4, stval
  ld t5, 8(t2)
  bne t4, t5, s_trap_bad
  csrr t4, sstatus
  andi t4, t4, MSTATUS_SPP
  beqz t4, s_trap_bad
  ld t5, 16(t2)
  csrw sepc, t5
  sd zero, 0(t2)
  sret

  # Page faults of the task in USER_VA pages 0..2: map the page, or give page 0
  # write permission, then fence that address and return to the instruction.
s_demand:
  csrr t4, stval
  li t5, USER_VA
  sub t3, t4, t5
  srli t3, t3, 12
  li t5, 3
  bgeu t3, t5, s_trap_bad
  csrr t5, sstatus
  andi t5, t5, MSTATUS_SPP
  bnez t5, s_trap_bad
  # Log cause | page << 8.
  la t2, fault_log
  lw t5, 0(t2)
  addi t5, t5, 1
  li t1, 7
  bgeu t5, t1, s_trap_bad
  sw t5, 0(t2)
  slli t5, t5, 2
  add t5, t5, t2
  slli t1, t3, 8
  or t1, t1, t0
  sw t1, 0(t5)
  # t2 = PTE address in the user L0 table.
  la t2, pt_l0u
  slli t5, t3, 3
  add t2, t2, t5
  ld t5, 0(t2)
  bnez t5, s_demand_upgrade
  li t1, 13
  beq t0, t1, s_map_load
  li t1, 15
  beq t0, t1, s_map_store
  li t1, 12
  beq t0, t1, s_map_fetch
  j s_trap_bad
s_map_load:
  li t1, 0
  bne t3, t1, s_trap_bad
  la t5, pool0
  MK_PTE t5, t5, PTE_V | PTE_R | PTE_U
  j s_demand_set
s_map_store:
  li t1, 1
  bne t3, t1, s_trap_bad
  la t5, pool1
  MK_PTE t5, t5, PTE_V | PTE_R | PTE_W | PTE_U
  j s_demand_set
s_map_fetch:
  li t1, 2
  bne t3, t1, s_trap_bad
  la t5, lazy_code
  MK_PTE t5, t5, PTE_V | PTE_R | PTE_X | PTE_U
  j s_demand_set
s_demand_upgrade:
  # A store to the mapped read-only page 0.
  li t1, 15
  bne t0, t1, s_trap_bad
  bnez t3, s_trap_bad
  ori t5, t5, PTE_W
s_demand_set:
  sd t5, 0(t2)
  sfence.vma t4, zero
  sret

  # Ecalls from U (SPP = 0): a7 = SYS_ADD returns a0 + a1; SYS_DONE and
  # SYS_FAIL do not return to the task.
s_syscall:
  csrr t4, sstatus
  andi t4, t4, MSTATUS_SPP
  bnez t4, s_trap_bad
  li t1, SYS_DONE
  beq a7, t1, kernel_after_user
  li t1, SYS_FAIL
  beq a7, t1, k_fail
  li t1, SYS_ADD
  bne a7, t1, s_trap_bad
  add a0, a0, a1
  csrr t4, sepc
  addi t4, t4, 4
  csrw sepc, t4
  sret

s_trap_bad:
  andi a0, t0, 0xFF
  li t1, 0xE000
  or a0, a0, t1
  j k_fail

/* ----------------------------------------------------------------------------
 * U-mode task (its own page: R X U)
 * ------------------------------------------------------------------------- */
  .section .text.user, "ax", @progbits
  .balign 4096
user_task:
  # The user data page: the load sets A.
  la s0, u_data
  ld s1, 0(s0)
  U_EXPECT s1, UDATA_PAT
  # Load from an unmapped page: the kernel maps pool0.
  li s2, USER_VA
  ld s3, 0(s2)
  U_EXPECT s3, POOL0_PAT
  # Store to an unmapped page: the kernel maps pool1 writable.
  li s4, USER_VA + 0x1000
  li s5, 0x1234567
  sd s5, 8(s4)
  ld s6, 8(s4)
  U_EXPECT_REG s6, s5
  # Fetch from an unmapped page: the kernel maps the lazy code page.
  li s7, USER_VA + 0x2000
  jalr ra, 0(s7)
  U_EXPECT a0, LAZY_RESULT
  # Store to the read-only page 0: the kernel grants write permission.
  li s5, 0x7654321
  sd s5, 16(s2)
  ld s6, 16(s2)
  U_EXPECT_REG s6, s5
  # System call.
  li a0, 40
  li a1, 2
  li a7, SYS_ADD
  ecall
  U_EXPECT a0, 42
  li a0, 0x600d
  li a7, SYS_DONE
  ecall
1:
  j 1b
  .balign 4096

/* Code reached through the demand-mapped page 2 (and the X-only kernel page). */
  .section .text.lazy, "ax", @progbits
  .balign 4096
lazy_code:
  .option push
  .option norvc
  li a0, LAZY_RESULT
  ret
  .option pop
  .balign 4096

  .section .data.user, "aw", @progbits
  .balign 4096
u_data:
  .dword UDATA_PAT
  .balign 4096

  .data
  .balign 16
/* Expected trap: cause (0: none), tval, resume address. */
exp_cause:
  .dword 0
  .dword 0
  .dword 0
/* Demand faults of the task: count, then cause | page << 8 each. */
fault_log:
  .word 0
  .zero 28
alias_word:
  .dword 0

  .bss
  .balign 4096
pt_root1:
  .zero 4096
pt_root2:
  .zero 4096
pt_l1k:
  .zero 4096
pt_l0k:
  .zero 4096
pt_l1u:
  .zero 4096
pt_l0u:
  .zero 4096
pool0:
  .zero 4096
pool1:
  .zero 4096
pool3:
  .zero 4096
