/*
 * Interrupts that software can raise identically on the core and on the ISA
 * simulator, so that every interrupt is taken at the same instruction:
 *   - M-mode, direct mtvec: supervisor software interrupt (mip.SSIP set by
 *     software, not delegated) taken right after the enabling write; pending
 *     with mstatus.MIE = 0 it is not taken, and WFI retires at once;
 *   - vectored mtvec: SSI and STI (software bits of mip) pending together,
 *     taken in priority order SSI, STI, then SEI alone, each at BASE + 4 x
 *     code. (SEI is not made pending with SSI: the privileged architecture
 *     takes SEI first, this QEMU, without the interrupt-priority extension,
 *     takes the lowest code first. The orders SSI before STI, MSI before STI
 *     and MTI before SEI are the same in both.)
 *   - delegation (mideleg): SSI taken in S-mode with stvec direct, then
 *     vectored; pending with sstatus.SIE = 0 it is not taken in S (WFI retires
 *     at once) but is taken at the first instruction of U-mode after sret;
 *   - a non-delegated interrupt (STI) pending while M runs with MIE = 0 is
 *     taken in M as soon as mret enters S-mode;
 *   - the CLINT at the memory map's address (both have it): machine software
 *     interrupt (msip) in direct mode and machine timer interrupt (mtimecmp =
 *     0) in vectored mode. The program waits in WFI with MIE = 0 until the
 *     level is pending (the core's CLINT path takes cycles, QEMU's none), then
 *     sets MIE: the interrupt is taken right after that write on both.
 * Each handler records (code, epc) and clears the source; the program checks
 * the records: order, cause and the exact epc. Address translation is off.
 * mtimecmp is set to all ones first (QEMU resets it to 0, which makes the
 * timer interrupt pending; the bench's CLINT resets it to all ones). After the
 * CLINT levels are cleared the program reads no mip bit (their fall takes a
 * few cycles on the core).
 */
#include "wh_test.h"

#define MIP_SSIP 0x002
#define MIP_MSIP 0x008
#define MIP_STIP 0x020
#define MIP_MTIP 0x080
#define MIP_SEIP 0x200
#define MSTATUS_MIE 0x8
#define MSTATUS_SIE 0x2
#define MSTATUS_SPP 0x100
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800
#define CLINT_MSIP 0x02000000
#define CLINT_MTIMECMP 0x02004000
#define INT_BIT 0x8000000000000000

/* Record idx (0-based) must be interrupt code with epc = address of label. */
.macro CHECK_IRQ idx, code, label
  la t0, irq_n
  ld t1, (16 * \idx + 8)(t0)
  WH_EXPECT t1, \code
  ld t1, (16 * \idx + 16)(t0)
  la t2, \label
  WH_EXPECT_REG t1, t2
.endm

/* Exactly n interrupts recorded so far. */
.macro CHECK_COUNT n
  ld t1, irq_n
  WH_EXPECT t1, \n
.endm

  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  csrw mideleg, zero
  csrw mie, zero
  # QEMU's CLINT resets mtimecmp to 0 (timer pending), the bench's to all ones.
  li t0, CLINT_MTIMECMP
  li t1, -1
  sd t1, 0(t0)

  # SSI in M-mode, direct vector: taken right after the write that sets it.
  li s0, MIP_SSIP
  csrs mie, s0
  csrsi mstatus, MSTATUS_MIE
  csrs mip, s0
m_ssi_1:
  CHECK_COUNT 1
  CHECK_IRQ 0, 1, m_ssi_1

  # Pending with MIE = 0: not taken; WFI retires at once; taken when MIE is set.
  csrci mstatus, MSTATUS_MIE
  csrs mip, s0
  csrr t3, mip
  WH_EXPECT t3, MIP_SSIP
  wfi
  CHECK_COUNT 1
  csrsi mstatus, MSTATUS_MIE
m_ssi_2:
  CHECK_COUNT 2
  CHECK_IRQ 1, 1, m_ssi_2

  # Vectored mtvec, three pending: SEI, then SSI, then STI.
  csrci mstatus, MSTATUS_MIE
  la t0, m_vectors
  ori t0, t0, 1
  csrw mtvec, t0
  csrr t1, mtvec
  WH_EXPECT_REG t1, t0
  li s1, MIP_SSIP | MIP_STIP | MIP_SEIP
  csrs mie, s1
  li s1, MIP_SSIP | MIP_STIP
  csrs mip, s1
  csrr t3, mip
  WH_EXPECT t3, MIP_SSIP | MIP_STIP
  csrsi mstatus, MSTATUS_MIE
m_prio:
  csrci mstatus, MSTATUS_MIE
  CHECK_COUNT 4
  CHECK_IRQ 2, 1, m_prio
  CHECK_IRQ 3, 5, m_prio
  li s1, MIP_SEIP
  csrs mip, s1
  csrr t3, mip
  WH_EXPECT t3, MIP_SEIP
  csrsi mstatus, MSTATUS_MIE
m_sei:
  csrci mstatus, MSTATUS_MIE
  CHECK_COUNT 5
  CHECK_IRQ 4, 9, m_sei
  csrr t3, mip
  WH_EXPECT t3, 0
  la t0, m_handler
  csrw mtvec, t0

  # Delegation of the supervisor interrupts; S-mode from here.
  li t0, MIP_SSIP | MIP_STIP | MIP_SEIP
  csrw mideleg, t0
  csrr t1, mideleg
  WH_EXPECT_REG t1, t0
  # The U-mode ecall goes to S.
  li t0, 1 << 8
  csrw medeleg, t0
  csrw mie, s0
  la t0, s_handler
  csrw stvec, t0
  la t0, s_after_u
  la t1, s_ecall_next
  sd t0, 0(t1)
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_part
  csrw mepc, t0
  mret

/* S-mode (translation off, so the checks may end the test directly). */
s_part:
  csrr t3, sie
  WH_EXPECT t3, MIP_SSIP
  csrsi sstatus, MSTATUS_SIE
  csrsi sip, MIP_SSIP
s_ssi_1:
  CHECK_COUNT 6
  CHECK_IRQ 5, 1, s_ssi_1
  # Vectored stvec: SSI enters at BASE + 4.
  la t0, s_vectors
  ori t0, t0, 1
  csrw stvec, t0
  csrsi sip, MIP_SSIP
s_ssi_2:
  CHECK_COUNT 7
  CHECK_IRQ 6, 1, s_ssi_2
  la t0, s_handler
  csrw stvec, t0
  # SIE = 0: not taken in S, WFI retires at once; taken on entry to U.
  csrci sstatus, MSTATUS_SIE
  csrsi sip, MIP_SSIP
  csrr t3, sip
  WH_EXPECT t3, MIP_SSIP
  wfi
  CHECK_COUNT 7
  li t0, MSTATUS_SPP
  csrc sstatus, t0
  la t0, u_part
  csrw sepc, t0
  sret

u_part:
  # The interrupt was taken before this instruction; the ecall returns to S.
  ecall

s_after_u:
  CHECK_COUNT 8
  CHECK_IRQ 7, 1, u_part
  # Back to M for the next part (ecall from S, not delegated).
  la t0, m_part3
  la t1, m_ecall_next
  sd t0, 0(t1)
  ecall

/* M-mode: STI not delegated, pending, taken as soon as mret enters S. */
m_part3:
  li t0, MIP_SSIP | MIP_SEIP
  csrw mideleg, t0
  li t0, MIP_STIP
  csrw mie, t0
  csrs mip, t0
  la t0, m_part4
  la t1, m_ecall_next
  sd t0, 0(t1)
  la t0, s_part2
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  mret

s_part2:
  ecall

/* M-mode: the CLINT's software and timer interrupts. */
m_part4:
  CHECK_COUNT 9
  CHECK_IRQ 8, 5, s_part2
  csrw mideleg, zero
  csrw mie, zero
  csrci mstatus, MSTATUS_MIE
  csrr t3, mip
  WH_EXPECT t3, 0

  # Machine software interrupt, direct mode.
  li t0, MIP_MSIP
  csrw mie, t0
  li t1, CLINT_MSIP
  li t2, 1
  sw t2, 0(t1)
  wfi
  csrsi mstatus, MSTATUS_MIE
m_msi:
  csrci mstatus, MSTATUS_MIE
  CHECK_COUNT 10
  CHECK_IRQ 9, 3, m_msi

  # Machine timer interrupt, vectored mode (BASE + 28).
  la t0, m_vectors
  ori t0, t0, 1
  csrw mtvec, t0
  li t0, MIP_MTIP
  csrw mie, t0
  li t1, CLINT_MTIMECMP
  sd zero, 0(t1)
  wfi
  csrsi mstatus, MSTATUS_MIE
m_mti:
  csrci mstatus, MSTATUS_MIE
  CHECK_COUNT 11
  CHECK_IRQ 10, 7, m_mti
  la t0, m_handler
  csrw mtvec, t0
  WH_PASS

/* Record (code, epc) in the next slot of irq_log. In: t1 = code, t2 = epc. */
.macro RECORD
  la t3, irq_n
  ld t4, 0(t3)
  slli t5, t4, 4
  add t5, t5, t3
  sd t1, 8(t5)
  sd t2, 16(t5)
  addi t4, t4, 1
  sd t4, 0(t3)
.endm

/* M handler: interrupts (recorded, source cleared) and ecalls from S. */
  .balign 4
m_handler:
  csrr t0, mcause
  bgez t0, m_exception
  slli t1, t0, 1
  srli t1, t1, 1
  csrr t2, mepc
  RECORD
  li t3, 1
  beq t1, t3, m_clr_ssi
  li t3, 5
  beq t1, t3, m_clr_sti
  li t3, 9
  beq t1, t3, m_clr_sei
  li t3, 3
  beq t1, t3, m_clr_msi
  li t3, 7
  beq t1, t3, m_clr_mti
  j wh_unexpected_trap
m_clr_ssi:
  csrci mip, MIP_SSIP
  mret
m_clr_sti:
  li t3, MIP_STIP
  csrc mip, t3
  mret
m_clr_sei:
  li t3, MIP_SEIP
  csrc mip, t3
  mret
m_clr_msi:
  # The level falls some cycles after the store: disable it first.
  csrci mie, MIP_MSIP
  li t3, CLINT_MSIP
  sw zero, 0(t3)
  mret
m_clr_mti:
  li t3, MIP_MTIP
  csrc mie, t3
  li t3, CLINT_MTIMECMP
  li t4, -1
  sd t4, 0(t3)
  mret
m_exception:
  li t1, 9
  bne t0, t1, 1f
  ld t1, m_ecall_next
  jr t1
1:
  j wh_unexpected_trap

/* Vectored mtvec: entry k checks that mcause is interrupt k. The entries are
 * 4-byte jumps (no RVC), one per vector. */
  .balign 64
m_vectors:
  .option push
  .option norvc
  j m_handler
  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
  j m_vec_\k
  .endr
  .option pop
  .irp k, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
m_vec_\k:
  li t6, \k
  j m_vec
  .endr
m_vec:
  csrr t0, mcause
  li t1, INT_BIT
  or t6, t6, t1
  beq t0, t6, m_handler
  j wh_unexpected_trap

/* S handler: interrupts (recorded, sip.SSIP cleared) and ecalls from U. */
  .balign 4
s_handler:
  csrr t0, scause
  bgez t0, s_exception
  slli t1, t0, 1
  srli t1, t1, 1
  csrr t2, sepc
  RECORD
  li t3, 1
  bne t1, t3, 1f
  csrci sip, MIP_SSIP
  sret
1:
  j s_bad
s_exception:
  li t1, 8
  bne t0, t1, 1b
  ld t1, s_ecall_next
  jr t1

  .balign 64
s_vectors:
  .option push
  .option norvc
  j s_handler
  j s_vec_1
  .rept 10
  j s_bad
  .endr
  .option pop
s_vec_1:
  csrr t0, scause
  li t1, INT_BIT | 1
  beq t0, t1, s_handler
  j s_bad

/* Unexpected trap into S: fail with 0xE000 + scause (translation is off). */
s_bad:
  csrr a0, scause
  andi a0, a0, 0xFF
  li t0, 0xE000
  or a0, a0, t0
  j wh_exit

  .data
  .balign 16
m_ecall_next:
  .dword 0
s_ecall_next:
  .dword 0
/* Count, then (code, epc) pairs. */
irq_n:
  .dword 0
irq_log:
  .zero 16 * 16
