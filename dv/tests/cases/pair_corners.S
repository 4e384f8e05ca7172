/*
 * Instruction sequences for the macro-op corner cases, written so that their
 * architectural result (and so the commit log) does not depend on timing.
 * Each sequence runs several times, so that the MOP pointer table has trained
 * the pair when it is checked.
 *   (a) A load that misses the L1 (a new line at every iteration of a
 *       64-byte-stride walk over 64 KiB written just before) whose consumer is
 *       a pair's head (addi -> slli): the speculatively woken head is replayed.
 *   (c) An ALU pair right after the write that makes a software interrupt
 *       (SSI, M-mode) pending and enabled, and right after the write of
 *       mstatus.MIE that enables a pending one. Here the interrupt is taken
 *       before the head on both the core and QEMU; an interrupt between head
 *       and tail needs the bench's interrupt agent.
 *   (d) Ordering violations: a store whose address waits for a divide, then a
 *       load of the same address (doubleword, then byte) that executes first.
 *   (e) Self-modifying code: the tail of a trained pair is rewritten into an
 *       independent instruction, then the head and tail into another pair,
 *       with fence.i before each run.
 * S-mode with Sv39 (1 GiB identity pages for the I/O region and RAM; 4 KiB
 * pages at 0x4000_0000: Q (two physical pages in turn), P, an A/D page with A
 * and D clear, and an unmapped page):
 *   (b) A page fault on a pair's tail: addi (head, the address) -> sd to the
 *       unmapped page; the handler skips the store; the head's result retires.
 *   (f) The ordering violation of (d) on the A/D page: the load's walk sets
 *       A while the store waits; A and D are set afterwards.
 *   (e) PTE change + sfence.vma (by address; every fourth time the whole TLB,
 *       so that the next fetch walks too) while a load of page P walks: the
 *       load after the fence sees Q's new physical page.
 */
#include "wh_test.h"

#define MIP_SSIP 0x2
#define MSTATUS_MIE 0x8
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
#define BIG_ARRAY 0x80100000
#define BIG_LINES 1024
#define USER_VA 0x40000000
#define VA_Q (USER_VA + 0x0000)
#define VA_P (USER_VA + 0x1000)
#define VA_AD (USER_VA + 0x2000)
#define VA_HOLE (USER_VA + 0x3000)
#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE_RWAD (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define PTE_KERNEL (PTE_V | PTE_R | PTE_W | PTE_X | PTE_G | PTE_A | PTE_D)
#define SATP_SV39 0x8000000000000000

/* PTE value in rd for the physical address in rs and flags (rd may be rs). */
.macro MK_PTE rd, rs, flags
  srli \rd, \rs, 12
  slli \rd, \rd, 10
  ori \rd, \rd, \flags
.endm

  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0

  # (a) Fill 64 KiB at a 64-byte stride (line i holds i), then walk it again:
  # twice the L1, so every load of the walk misses.
  li s0, BIG_ARRAY
  li s1, BIG_LINES
  li t0, 0
1:
  sd t0, 0(s0)
  addi s0, s0, 64
  addi t0, t0, 1
  bne t0, s1, 1b
  li s0, BIG_ARRAY
  li s1, BIG_ARRAY + 64 * BIG_LINES
  li s2, 0
a_loop:
  ld a1, 0(s0)
  addi a2, a1, 3
  slli a3, a2, 1
  add s2, s2, a3
  addi s0, s0, 64
  bne s0, s1, a_loop
  # sum of 2 * (i + 3) over i = 0..1023
  WH_EXPECT s2, 2 * (BIG_LINES * (BIG_LINES - 1) / 2 + 3 * BIG_LINES)

  # (c) SSI made pending right before an ALU pair, 8 times; then pending and
  # enabled by the mstatus.MIE write right before a pair with a branch tail.
  li t0, MIP_SSIP
  csrw mie, t0
  csrsi mstatus, MSTATUS_MIE
  li s3, 8
  li s4, 0
c_loop:
  la s5, c_head
  csrsi mip, MIP_SSIP
c_head:
  addi a1, s3, 1
  slli a2, a1, 2
  add s4, s4, a2
  addi s3, s3, -1
  bnez s3, c_loop
  # sum of 4 * (k + 1) over k = 1..8
  WH_EXPECT s4, 176
  ld t0, irq_count
  WH_EXPECT t0, 8
  li s3, 8
  li s4, 0
c_loop2:
  csrci mstatus, MSTATUS_MIE
  csrsi mip, MIP_SSIP
  la s5, c_head2
  csrsi mstatus, MSTATUS_MIE
c_head2:
  addi a1, s3, -5
  beqz a1, c_skip
  addi s4, s4, 1
c_skip:
  addi s3, s3, -1
  bnez s3, c_loop2
  WH_EXPECT s4, 7
  ld t0, irq_count
  WH_EXPECT t0, 16
  csrci mstatus, MSTATUS_MIE
  csrw mie, zero

  # (d) Store address from a divide; the younger load of the same address.
  la s0, order_buf
  li s3, 8
d_loop:
  li t0, 8000
  li t1, 10
  divu t2, t0, t1
  add t3, s0, t2
  sd s3, 0(t3)
  ld a1, 800(s0)
  WH_EXPECT_REG a1, s3
  addi t2, t2, 9
  add t3, s0, t2
  sb s3, 0(t3)
  lbu a2, 809(s0)
  WH_EXPECT_REG a2, s3
  addi s3, s3, -1
  bnez s3, d_loop

  # (e) Self-modifying code on a trained pair.
  li s3, 4
1:
  li a1, 10
  call smc_fn
  WH_EXPECT a0, 22
  addi s3, s3, -1
  bnez s3, 1b
  # Tail rewritten: xori a2, a1, 3 (independent of the head).
  la t0, smc_fn
  lw t1, smc_v1
  sw t1, 4(t0)
  fence.i
  li s3, 4
1:
  li a1, 10
  li a2, 0
  call smc_fn
  WH_EXPECT a0, 11
  WH_EXPECT a2, 9
  addi s3, s3, -1
  bnez s3, 1b
  # Head and tail rewritten: addi a0, a1, 7 -> slli a0, a0, 1.
  la t0, smc_fn
  lw t1, smc_v2
  sw t1, 0(t0)
  lw t1, smc_v2 + 4
  sw t1, 4(t0)
  fence.i
  li s3, 4
1:
  li a1, 10
  call smc_fn
  WH_EXPECT a0, 34
  addi s3, s3, -1
  bnez s3, 1b

  # Page tables for the S-mode part.
  la a0, pt_root
  li t1, 0
  MK_PTE t0, t1, PTE_V | PTE_R | PTE_W | PTE_G | PTE_A | PTE_D
  sd t0, 0(a0)
  li t1, 0x80000000
  MK_PTE t0, t1, PTE_KERNEL
  sd t0, 16(a0)
  la t1, pt_l1
  MK_PTE t0, t1, PTE_V
  sd t0, 8(a0)
  la a0, pt_l1
  la t1, pt_l0
  MK_PTE t0, t1, PTE_V
  sd t0, 0(a0)
  la a0, pt_l0
  la t1, page_q0
  MK_PTE t0, t1, PTE_RWAD
  sd t0, 0(a0)
  la t1, page_p
  MK_PTE t0, t1, PTE_RWAD
  sd t0, 8(a0)
  la t1, page_ad
  MK_PTE t0, t1, PTE_V | PTE_R | PTE_W
  sd t0, 16(a0)
  # Page contents: Q0 and Q1 are told apart by their first doubleword.
  la t0, page_q0
  li t1, 0xa0
  sd t1, 0(t0)
  la t0, page_q1
  li t1, 0xa1
  sd t1, 0(t0)
  la t0, page_p
  li t1, 0xb0
  sd t1, 0(t0)
  # Store page faults go to S.
  li t0, 1 << 15
  csrw medeleg, t0
  la t0, s_handler
  csrw stvec, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_part
  csrw mepc, t0
  mret

/* S-mode, translation on (the checks may end the test: I/O is mapped). */
s_part:
  la t0, pt_root
  srli t0, t0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  # (b) Store tail of a pair faults; the handler skips it.
  li s3, VA_HOLE - 8
  li s4, 4
1:
  addi a1, s3, 8
  sd s4, 0(a1)
  addi s4, s4, -1
  bnez s4, 1b
  li t0, VA_HOLE
  WH_EXPECT_REG a1, t0
  ld t0, skip_count
  WH_EXPECT t0, 4

  # (f): ordering violation on a page whose A and D bits are clear (its flush comes
  # after the walk's update; corner_flush_ad makes the two coincide).
  li s6, VA_AD
  li s7, 0x0ad0
  li t0, 8000
  li t1, 10
  divu t2, t0, t1
  add t3, s6, t2
  sd s7, 0(t3)
  ld a1, 800(s6)
  WH_EXPECT_REG a1, s7
  la t0, pt_l0
  ld t1, 16(t0)
  andi t1, t1, PTE_A | PTE_D
  WH_EXPECT t1, PTE_A | PTE_D

  # (e) PTE change and sfence.vma while P is walked; Q alternates between its
  # two physical pages.
  la s8, pt_l0
  la s9, page_q0
  MK_PTE s9, s9, PTE_RWAD
  la s10, page_q1
  MK_PTE s10, s10, PTE_RWAD
  li s0, VA_Q
  li s1, VA_P
  li s3, 8
e_loop:
  andi t0, s3, 1
  mv t1, s9
  li a3, 0xa0
  beqz t0, 2f
  mv t1, s10
  li a3, 0xa1
2:
  ld a2, 0(s1)
  sd t1, 0(s8)
  andi t0, s3, 3
  bnez t0, 3f
  sfence.vma
  j 4f
3:
  sfence.vma s0, zero
4:
  ld a1, 0(s0)
  ld a2, 0(s1)
  WH_EXPECT_REG a1, a3
  WH_EXPECT a2, 0xb0
  # P's entry is fenced too, so that the next load of P walks again.
  sfence.vma s1, zero
  addi s3, s3, -1
  bnez s3, e_loop

  csrw satp, zero
  sfence.vma
  WH_PASS

/* The routine rewritten by (e): head and tail of a pair, 4-byte encodings. */
  .balign 4
smc_fn:
  .option push
  .option norvc
  addi a0, a1, 1
  add a0, a0, a0
  ret
  .option pop

/* M handler: the software interrupts of (c); the epc must be the pair's head
 * (s5). Any other trap fails. */
  .balign 4
m_handler:
  csrr t0, mcause
  li t1, 0x8000000000000001
  bne t0, t1, m_bad
  csrr t0, mepc
  bne t0, s5, m_bad
  csrci mip, MIP_SSIP
  la t0, irq_count
  ld t1, 0(t0)
  addi t1, t1, 1
  sd t1, 0(t0)
  mret
m_bad:
  j wh_unexpected_trap

/* S handler: the store page fault of (b) at VA_HOLE, skipped (2 or 4 bytes). */
  .balign 4
s_handler:
  csrr t0, scause
  li t1, 15
  bne t0, t1, s_bad
  csrr t0, stval
  li t1, VA_HOLE
  bne t0, t1, s_bad
  la t0, skip_count
  ld t1, 0(t0)
  addi t1, t1, 1
  sd t1, 0(t0)
  csrr t0, sepc
  lhu t1, 0(t0)
  andi t1, t1, 3
  addi t0, t0, 2
  li t2, 3
  bne t1, t2, 1f
  addi t0, t0, 2
1:
  csrw sepc, t0
  sret
s_bad:
  csrr a0, scause
  andi a0, a0, 0xFF
  li t0, 0xE000
  or a0, a0, t0
  j wh_exit

  .section .rodata
  .balign 4
  .option push
  .option norvc
smc_v1:
  xori a2, a1, 3
smc_v2:
  addi a0, a1, 7
  slli a0, a0, 1
  .option pop

  .data
  .balign 16
irq_count:
  .dword 0
skip_count:
  .dword 0
  .balign 64
order_buf:
  .zero 1024

  .bss
  .balign 4096
pt_root:
  .zero 4096
pt_l1:
  .zero 4096
pt_l0:
  .zero 4096
page_q0:
  .zero 4096
page_q1:
  .zero 4096
page_p:
  .zero 4096
page_ad:
  .zero 4096
