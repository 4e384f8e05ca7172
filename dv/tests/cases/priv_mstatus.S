/*
 * mstatus fields that control privilege, and the xRET instructions:
 *   - MPP is WARL: a write of 2 leaves the field unchanged;
 *   - sstatus is a view: of an mstatus with every writable bit set it shows
 *     SIE, SPIE, SPP, SUM, MXR and UXL only;
 *   - mret (to M): MIE = MPIE, MPIE = 1, MPP = U; mret to S clears MPRV;
 *     sret (to S): SIE = SPIE, SPIE = 1, SPP = U;
 *   - TSR: sret in S is illegal; TVM: satp access and sfence.vma in S are
 *     illegal; TW: wfi in S is illegal; without them all three work (wfi
 *     retires at once with a delegated interrupt pending in mip and enabled
 *     in mie but masked by sstatus.SIE = 0);
 *   - always illegal: wfi, sret and mret in U; mret in S.
 * Illegal instructions trap to M (cause 2, mtval 0 or the instruction bits)
 * and resume after the instruction in the mode that trapped. Translation off.
 */
#include "wh_test.h"

#define MSTATUS_SIE 0x2
#define MSTATUS_MIE 0x8
#define MSTATUS_SPIE 0x20
#define MSTATUS_MPIE 0x80
#define MSTATUS_SPP 0x100
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
#define MSTATUS_MPP_2 0x1000
#define MSTATUS_MPRV 0x20000
#define MSTATUS_SUM 0x40000
#define MSTATUS_MXR 0x80000
#define MSTATUS_TVM 0x100000
#define MSTATUS_TW 0x200000
#define MSTATUS_TSR 0x400000
#define MSTATUS_UXL 0x200000000
#define MIP_SSIP 0x2
#define SSTATUS_WRITABLE (MSTATUS_SIE | MSTATUS_SPIE | MSTATUS_SPP | MSTATUS_SUM | MSTATUS_MXR)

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

/* mstatus bits selected by mask (register t1 scratch) must equal val. */
.macro EXPECT_MSTATUS mask, val
  csrr t1, mstatus
  li t2, \mask
  and t1, t1, t2
  WH_EXPECT t1, \val
.endm

  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0

  # MPP WARL: 2 is not written.
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_2
  csrs mstatus, t0
  EXPECT_MSTATUS MSTATUS_MPP, 0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  li t0, MSTATUS_MPP_2
  csrs mstatus, t0
  EXPECT_MSTATUS MSTATUS_MPP, MSTATUS_MPP

  # sstatus view of an mstatus with every writable bit but MIE set.
  li t0, 0x007E19A2
  csrs mstatus, t0
  csrr t1, sstatus
  li t2, SSTATUS_WRITABLE | MSTATUS_UXL
  WH_EXPECT_REG t1, t2
  # An sstatus write changes only its own bits.
  csrw sstatus, zero
  EXPECT_MSTATUS 0x007E19AA, 0x007E19A2 & ~SSTATUS_WRITABLE
  li t0, 0x007E19AA
  csrc mstatus, t0

  # mret to M: MIE = MPIE (1), MPIE = 1, MPP = U.
  li t0, MSTATUS_MPP | MSTATUS_MPIE
  csrs mstatus, t0
  la t0, 1f
  csrw mepc, t0
  mret
1:
  EXPECT_MSTATUS MSTATUS_MPP | MSTATUS_MPIE | MSTATUS_MIE, MSTATUS_MPIE | MSTATUS_MIE
  csrci mstatus, MSTATUS_MIE
  # mret to S clears MPRV.
  li t0, MSTATUS_MPRV | MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_part
  csrw mepc, t0
  mret

s_part:
  la t0, m_part2
  la t1, m_next
  sd t0, 0(t1)
  # sret to S: SIE = SPIE (1), SPIE = 1, SPP = U.
  li t0, MSTATUS_SPP | MSTATUS_SPIE
  csrs sstatus, t0
  la t0, 1f
  csrw sepc, t0
  sret
1:
  csrr t1, sstatus
  andi t1, t1, MSTATUS_SPP | MSTATUS_SPIE | MSTATUS_SIE
  WH_EXPECT t1, MSTATUS_SPIE | MSTATUS_SIE
  csrci sstatus, MSTATUS_SIE
  # Without TVM, TW, TSR: satp, sfence.vma and wfi work in S.
  csrr a1, satp
  WH_EXPECT a1, 0
  sfence.vma
  EXPECT_ILLEGAL
  mret
  ILLEGAL_TAKEN
  ecall

m_part2:
  # MPRV was cleared by the mret to S.
  EXPECT_MSTATUS MSTATUS_MPRV, 0
  # An SSI delegated, pending and enabled in mie, masked by sstatus.SIE = 0:
  # not taken in S, and wfi in S retires at once.
  li t0, MIP_SSIP
  csrw mideleg, t0
  csrw mie, t0
  csrs mip, t0
  la t0, m_part3
  la t1, m_next
  sd t0, 0(t1)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_part2
  csrw mepc, t0
  mret

s_part2:
  wfi
  ecall

m_part3:
  csrci mip, MIP_SSIP
  csrw mie, zero
  csrw mideleg, zero
  # TVM, TW and TSR set: each one's instruction is illegal in S.
  li t0, MSTATUS_TVM | MSTATUS_TW | MSTATUS_TSR
  csrs mstatus, t0
  la t0, m_part4
  la t1, m_next
  sd t0, 0(t1)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_part3
  csrw mepc, t0
  mret

s_part3:
  li a1, 0x5a5a
  EXPECT_ILLEGAL
  csrr a1, satp
  ILLEGAL_TAKEN
  WH_EXPECT a1, 0x5a5a
  EXPECT_ILLEGAL
  csrw satp, zero
  ILLEGAL_TAKEN
  EXPECT_ILLEGAL
  sfence.vma
  ILLEGAL_TAKEN
  EXPECT_ILLEGAL
  wfi
  ILLEGAL_TAKEN
  la t0, 1f
  csrw sepc, t0
  EXPECT_ILLEGAL
  sret
  ILLEGAL_TAKEN
  # Back to M, which enters U-mode.
  ecall
1:
  WH_FAIL_HERE

m_part4:
  li t0, MSTATUS_TVM | MSTATUS_TW | MSTATUS_TSR
  csrc mstatus, t0
  la t0, m_done
  la t1, m_next
  sd t0, 0(t1)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, u_part
  csrw mepc, t0
  mret

u_part:
  EXPECT_ILLEGAL
  wfi
  ILLEGAL_TAKEN
  EXPECT_ILLEGAL
  sret
  ILLEGAL_TAKEN
  EXPECT_ILLEGAL
  mret
  ILLEGAL_TAKEN
  ecall

m_done:
  WH_PASS

/* M handler: expected illegal instructions (resumed after the instruction, in
 * the mode that trapped); ecalls from S or U continue in M at m_next. */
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
  ld t1, m_next
  jr t1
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
m_next:
  .dword 0
