/*
 * Zicsr: CSRRW, CSRRS, CSRRC, CSRRWI, CSRRSI, CSRRCI on mscratch, mtvec and
 * mepc (old value returned in rd, new value written); CSRRS/CSRRC with rs1 =
 * x0 and CSRRSI/CSRRCI with uimm = 0 only read; CSRRW with rd = x0 only
 * writes; rd equal to rs1. mtvec in direct and vectored mode (mode 2 and 3
 * are reserved and not written). mepc holds even values only here: bit 0 of
 * mepc always reads zero in the architecture, but the QEMU used for reference
 * logs keeps a written bit 0, so an odd write is not part of this program.
 * Reads of mhartid (0: the bench and QEMU run hart 0) and misa (RV64 with
 * A, C, D, F, I, M, S, U: 0x800000000014112d).
 */
#include "wh_test.h"

  .text
  .globl main
main:
  # mscratch: every form.
  li a1, 0x0123456789abcdef
  csrrw zero, mscratch, a1
  csrrs a3, mscratch, zero
  WH_EXPECT a3, 0x0123456789abcdef
  li a2, 0xf000000000000010
  csrrs a3, mscratch, a2
  WH_EXPECT a3, 0x0123456789abcdef
  csrr a3, mscratch
  WH_EXPECT a3, 0xf123456789abcdff
  li a2, 0x0100000000000f0f
  csrrc a3, mscratch, a2
  WH_EXPECT a3, 0xf123456789abcdff
  csrr a3, mscratch
  WH_EXPECT a3, 0xf023456789abc0f0
  li a2, -1
  csrrw a3, mscratch, a2
  WH_EXPECT a3, 0xf023456789abc0f0
  csrrwi a3, mscratch, 0x15
  WH_EXPECT a3, 0xffffffffffffffff
  csrrsi a3, mscratch, 0x0a
  WH_EXPECT a3, 0x15
  csrrci a3, mscratch, 0x11
  WH_EXPECT a3, 0x1f
  csrrsi a3, mscratch, 0
  WH_EXPECT a3, 0x0e
  csrrci a3, mscratch, 0
  WH_EXPECT a3, 0x0e
  csrrc a3, mscratch, zero
  WH_EXPECT a3, 0x0e
  csrrwi a3, mscratch, 0
  WH_EXPECT a3, 0x0e
  csrr a3, mscratch
  WH_EXPECT a3, 0
  # rd == rs1: the old value goes to rd, the new value is the old rs1.
  li a4, 0x5555
  csrw mscratch, a4
  li a4, 0xaaaa
  csrrw a4, mscratch, a4
  WH_EXPECT a4, 0x5555
  csrr a3, mscratch
  WH_EXPECT a3, 0xaaaa
  # A CSR read followed at once by a dependent ALU operation.
  csrr a3, mscratch
  addi a3, a3, 1
  WH_EXPECT a3, 0xaaab

  # mtvec: direct and vectored mode; the base is 128-byte aligned, so bit 6
  # (set and cleared below) is clear in it.
  csrr s2, mtvec
  la a1, csr_vec_base
  csrrw a3, mtvec, a1
  WH_EXPECT_REG a3, s2
  csrr a3, mtvec
  WH_EXPECT_REG a3, a1
  csrrsi a3, mtvec, 1
  WH_EXPECT_REG a3, a1
  csrr a3, mtvec
  ori a4, a1, 1
  WH_EXPECT_REG a3, a4
  csrrci a3, mtvec, 1
  WH_EXPECT_REG a3, a4
  csrr a3, mtvec
  WH_EXPECT_REG a3, a1
  li a2, 0x40
  csrrs zero, mtvec, a2
  csrr a3, mtvec
  addi a4, a1, 0x40
  WH_EXPECT_REG a3, a4
  csrrc zero, mtvec, a2
  csrr a3, mtvec
  WH_EXPECT_REG a3, a1
  csrw mtvec, s2
  csrr a3, mtvec
  WH_EXPECT_REG a3, s2

  # mepc: even values; with C, bit 1 is writable.
  li a1, 0x0000000080001236
  csrw mepc, a1
  csrr a3, mepc
  WH_EXPECT a3, 0x0000000080001236
  li a2, 0x8
  csrrs a3, mepc, a2
  WH_EXPECT a3, 0x0000000080001236
  csrr a3, mepc
  WH_EXPECT a3, 0x000000008000123e
  csrrci a3, mepc, 0x6
  WH_EXPECT a3, 0x000000008000123e
  csrr a3, mepc
  WH_EXPECT a3, 0x0000000080001238
  csrrwi a3, mepc, 0x1e
  WH_EXPECT a3, 0x0000000080001238
  csrr a3, mepc
  WH_EXPECT a3, 0x1e
  li a1, 0xfffffffffffffffe
  csrrw a3, mepc, a1
  WH_EXPECT a3, 0x1e
  csrr a3, mepc
  WH_EXPECT a3, 0xfffffffffffffffe

  # Read-only machine information registers.
  csrr a3, mhartid
  WH_EXPECT a3, 0
  csrrs a3, mhartid, zero
  WH_EXPECT a3, 0
  csrr a3, misa
  WH_EXPECT a3, 0x800000000014112d

  WH_PASS

  # Never entered: only its address is written to mtvec.
  .balign 128
csr_vec_base:
  WH_FAIL_HERE
