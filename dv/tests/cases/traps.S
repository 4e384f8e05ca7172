/*
 * Synchronous traps taken in M mode, with mepc, mcause and mtval checked in
 * the handler and the return made past the trapping instruction (2 or 4
 * bytes by its encoding):
 *   ecall (cause 11, mtval 0); ebreak and c.ebreak (cause 3, mtval 0 or the
 *   pc); illegal instructions (cause 2, mtval 0 or the instruction bits): the
 *   16-bit parcel 0x0000, a custom-0 opcode, an FP load (no F extension), a
 *   write to the read-only mhartid, a read of the unimplemented CSR 0x7FF;
 *   misaligned LR.W (cause 4) and SC.W, AMOADD.W, AMOSWAP.D (cause 6), with
 *   mtval the address and memory unchanged.
 * mtvec in direct mode, then in vectored mode: synchronous exceptions still
 * enter at the base (the vector offsets apply to interrupts only).
 * mstatus.MPP reads M after each trap. Plain misaligned loads and stores are
 * in the program misaligned, since the architecture allows them to complete.
 */
#include "wh_test.h"

/* Run the instruction at label lbl expecting one trap with cause and tval. */
.macro T_TRAP lbl, cause, tval
  la s2, \lbl
  li s3, \cause
  li s4, \tval
  lw s6, trap_count
  jal zero, \lbl
.endm

/* After the trapping instruction: exactly one more trap must have occurred. */
.macro T_TRAP_DONE
  lw t0, trap_count
  addi s6, s6, 1
  WH_EXPECT_REG t0, s6
.endm

  .data
  .balign 16
trap_count:
  .word 0
  .word 0
  .balign 64
amo_buf:
  .dword 0x0123456789abcdef
  .dword 0xfedcba9876543210

  .text
  .globl main
main:
  la t0, trap_handler
  csrw mtvec, t0

  T_TRAP t_ecall, 11, 0
t_ecall:
  ecall
  T_TRAP_DONE

  T_TRAP t_ebreak, 3, 0
t_ebreak:
  ebreak
  T_TRAP_DONE

  T_TRAP t_cebreak, 3, 0
t_cebreak:
  c.ebreak
  T_TRAP_DONE

  T_TRAP t_ill16, 2, 0
t_ill16:
  .half 0x0000
  T_TRAP_DONE

  T_TRAP t_custom0, 2, 0x0000000b
t_custom0:
  .word 0x0000000b
  T_TRAP_DONE

  T_TRAP t_flw, 2, 0x0000a007
t_flw:
  .word 0x0000a007
  T_TRAP_DONE

  T_TRAP t_ro_csr, 2, 0xf1459073
t_ro_csr:
  csrw mhartid, a1
  T_TRAP_DONE

  T_TRAP t_no_csr, 2, 0x7ff02673
t_no_csr:
  csrr a2, 0x7ff
  T_TRAP_DONE

  # Misaligned LR/SC/AMO: always a trap (no misaligned atomics in RV64A).
  la s5, amo_buf
  addi a1, s5, 2
  T_TRAP t_lr, 4, 0
t_lr:
  lr.w a2, (a1)
  T_TRAP_DONE
  T_TRAP t_sc, 6, 0
t_sc:
  sc.w a2, a1, (a1)
  T_TRAP_DONE
  T_TRAP t_amow, 6, 0
t_amow:
  amoadd.w a2, a1, (a1)
  T_TRAP_DONE
  addi a1, s5, 4
  T_TRAP t_amod, 6, 0
t_amod:
  amoswap.d a2, a1, (a1)
  T_TRAP_DONE
  ld a3, 0(s5)
  WH_EXPECT a3, 0x0123456789abcdef
  ld a3, 8(s5)
  WH_EXPECT a3, 0xfedcba9876543210

  # Vectored mode: exceptions enter at the base.
  la t0, trap_vectors
  ori t0, t0, 1
  csrw mtvec, t0
  T_TRAP t_vec_ecall, 11, 0
t_vec_ecall:
  ecall
  T_TRAP_DONE
  T_TRAP t_vec_ill, 2, 0
t_vec_ill:
  .half 0x0000
  T_TRAP_DONE
  la t0, trap_handler
  csrw mtvec, t0

  lw t0, trap_count
  WH_EXPECT t0, 14
  WH_PASS

  # Vector table: entry 0 (exceptions) goes to the handler; every other entry
  # (interrupts) must not be used by this program.
  .balign 256
trap_vectors:
  j trap_handler
  .rept 15
  j wh_unexpected_trap
  .endr

  # Checks mcause (s3), mepc (s2), mtval (s4; for misaligned accesses the
  # address in a1, for ebreak 0 or the pc, for illegal instructions 0 or the
  # instruction bits) and MPP = M, counts the trap and returns past the
  # instruction.
  .balign 4
trap_handler:
  csrr t0, mcause
  WH_EXPECT_REG t0, s3
  csrr t1, mepc
  WH_EXPECT_REG t1, s2
  csrr t2, mtval
  li t3, 4
  bltu s3, t3, 1f
  li t3, 8
  bgeu s3, t3, 2f
  WH_EXPECT_REG t2, a1
  j 3f
1:
  # ebreak (3): 0 or the pc; illegal instruction (2): 0 or the bits.
  beqz t2, 3f
  li t3, 3
  bne s3, t3, 2f
  WH_EXPECT_REG t2, s2
  j 3f
2:
  WH_EXPECT_REG t2, s4
3:
  csrr t3, mstatus
  srli t3, t3, 11
  andi t3, t3, 3
  WH_EXPECT t3, 3
  la t3, trap_count
  lw t4, 0(t3)
  addi t4, t4, 1
  sw t4, 0(t3)
  lhu t4, 0(t1)
  andi t4, t4, 3
  addi t1, t1, 2
  li t3, 3
  bne t4, t3, 4f
  addi t1, t1, 2
4:
  csrw mepc, t1
  mret
