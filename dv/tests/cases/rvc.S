/*
 * RV64C: every compressed instruction of RV64IC (the FP forms are not in the
 * core's ISA), written with explicit c. mnemonics: c.addi4spn, c.lw, c.ld,
 * c.sw, c.sd, c.nop, c.addi, c.addiw, c.li, c.addi16sp, c.lui, c.srli, c.srai,
 * c.andi, c.sub, c.xor, c.or, c.and, c.subw, c.addw, c.j, c.beqz, c.bnez,
 * c.slli, c.lwsp, c.ldsp, c.swsp, c.sdsp, c.jr, c.jalr, c.mv, c.add and
 * c.ebreak (through a local trap handler that checks mcause, mepc and mtval),
 * with immediates at the ends of their ranges.
 * Then 32-bit instructions that straddle a 16-byte fetch block boundary (ALU
 * operations, a taken branch, a jal, a jump target), a 64-byte line boundary
 * and a 4 KiB page boundary, executed several times in loops.
 */
#include "wh_test.h"

  .data
  .balign 16
cbuf:
  .zero 1024

  .text
  .globl main
main:
  c.mv s11, sp
  la sp, cbuf
  la t0, rvc_trap
  csrw mtvec, t0

  # c.addi4spn: rd' = sp + 4 .. 1020.
  c.addi4spn a2, sp, 1020
  la t0, cbuf + 1020
  WH_EXPECT_REG a2, t0
  c.addi4spn a3, sp, 4
  la t0, cbuf + 4
  WH_EXPECT_REG a3, t0

  # c.li, c.addi, c.nop.
  c.li a4, -32
  WH_EXPECT a4, 0xffffffffffffffe0
  c.li a4, 31
  WH_EXPECT a4, 31
  c.addi a4, -32
  WH_EXPECT a4, 0xffffffffffffffff
  c.addi a4, 31
  WH_EXPECT a4, 30
  c.nop
  c.li t3, 0
  WH_EXPECT t3, 0

  # c.lui: nonzero 6-bit immediate in bits 17:12, sign-extended.
  c.lui a5, 0x1f
  WH_EXPECT a5, 0x1f000
  c.lui a5, 0xfffe0
  WH_EXPECT a5, 0xfffffffffffe0000
  c.lui t4, 1
  WH_EXPECT t4, 0x1000

  # c.addiw: 32-bit add, sign-extended; with 0 it is sext.w.
  li a5, 0x7fffffff
  c.addiw a5, 1
  WH_EXPECT a5, 0xffffffff80000000
  li a5, 0x123456789
  c.addiw a5, 0
  WH_EXPECT a5, 0x23456789
  li a5, 5
  c.addiw a5, -32
  WH_EXPECT a5, 0xffffffffffffffe5

  # c.addi16sp: sp += -512 .. 496 in steps of 16.
  c.addi16sp sp, -512
  la t0, cbuf - 512
  WH_EXPECT_REG sp, t0
  c.addi16sp sp, 496
  c.addi16sp sp, 16
  la t0, cbuf
  WH_EXPECT_REG sp, t0

  # Shifts by 1, 32 and 63.
  li a2, 1
  c.slli a2, 63
  WH_EXPECT a2, 0x8000000000000000
  c.srli a2, 63
  WH_EXPECT a2, 1
  c.slli a2, 32
  WH_EXPECT a2, 0x100000000
  li s1, 0x8000000100000000
  c.srai s1, 32
  WH_EXPECT s1, 0xffffffff80000001
  c.srai s1, 63
  WH_EXPECT s1, 0xffffffffffffffff
  c.srli s1, 1
  WH_EXPECT s1, 0x7fffffffffffffff
  li t5, 3
  c.slli t5, 1
  WH_EXPECT t5, 6

  # c.andi with -32, 0 and 31.
  li a3, 0x123456789abcdeff
  c.andi a3, -32
  WH_EXPECT a3, 0x123456789abcdee0
  c.andi a3, 31
  WH_EXPECT a3, 0
  li a3, -1
  c.andi a3, 0
  WH_EXPECT a3, 0

  # Register-register forms on x8..x15.
  li s0, 0x00000000ffffffff
  li s1, 0x0000000100000001
  c.mv a4, s0
  c.sub a4, s1
  WH_EXPECT a4, 0xfffffffffffffffe
  c.mv a4, s0
  c.xor a4, s1
  WH_EXPECT a4, 0x00000001fffffffe
  c.mv a4, s0
  c.or a4, s1
  WH_EXPECT a4, 0x00000001ffffffff
  c.mv a4, s0
  c.and a4, s1
  WH_EXPECT a4, 0x0000000000000001
  c.mv a4, s0
  c.addw a4, s1
  WH_EXPECT a4, 0
  c.mv a4, s0
  c.subw a4, s1
  WH_EXPECT a4, 0xfffffffffffffffe
  li a4, 0x7fffffff
  c.li a5, 1
  c.addw a4, a5
  WH_EXPECT a4, 0xffffffff80000000
  # c.mv and c.add on registers outside x8..x15.
  li t3, 0x1234
  c.mv t4, t3
  WH_EXPECT t4, 0x1234
  c.add t4, t3
  WH_EXPECT t4, 0x2468
  c.add t4, sp
  la t0, cbuf + 0x2468
  WH_EXPECT_REG t4, t0

  # c.sw / c.lw at offsets 0 and 124; c.sd / c.ld at 0 and 248.
  la a1, cbuf
  li a2, 0x80000000
  c.sw a2, 124(a1)
  c.lw a3, 124(a1)
  WH_EXPECT a3, 0xffffffff80000000
  li a2, 0x7ffffffe
  c.sw a2, 0(a1)
  c.lw a3, 0(a1)
  WH_EXPECT a3, 0x7ffffffe
  lwu a3, 124(a1)
  WH_EXPECT a3, 0x80000000
  li a2, 0x0123456789abcdef
  c.sd a2, 248(a1)
  c.ld a3, 248(a1)
  WH_EXPECT a3, 0x0123456789abcdef
  c.sd a2, 8(a1)
  lw a3, 12(a1)
  WH_EXPECT a3, 0x01234567
  # c.swsp / c.lwsp at 0 and 252; c.sdsp / c.ldsp at 0 and 504.
  li t3, 0xfedcba98
  c.swsp t3, 252(sp)
  c.lwsp t4, 252(sp)
  WH_EXPECT t4, 0xfffffffffedcba98
  c.swsp t3, 0(sp)
  c.lwsp t4, 0(sp)
  WH_EXPECT t4, 0xfffffffffedcba98
  li t3, 0x8877665544332211
  c.sdsp t3, 504(sp)
  c.ldsp t4, 504(sp)
  WH_EXPECT t4, 0x8877665544332211
  c.sdsp t3, 16(sp)
  ld t4, 16(a1)
  WH_EXPECT t4, 0x8877665544332211

  # c.j forward and backward.
  c.j 1f
  WH_FAIL_HERE
2:
  c.j 3f
1:
  c.j 2b
  WH_FAIL_HERE
3:
  # c.beqz and c.bnez, taken and not taken; a backward c.bnez loop.
  c.li a2, 0
  c.beqz a2, 4f
  WH_FAIL_HERE
4:
  c.li a2, 1
  c.bnez a2, 5f
  WH_FAIL_HERE
5:
  c.beqz a2, 6f
  c.li a2, 0
  c.bnez a2, 6f
  j 7f
6:
  WH_FAIL_HERE
7:
  c.li a2, 9
  c.li a3, 0
8:
  c.addi a3, 2
  c.addi a2, -1
  c.bnez a2, 8b
  WH_EXPECT a3, 18

  # c.jr and c.jalr (link = address of the next parcel, pc + 2).
  la t0, 9f
  c.jr t0
  WH_FAIL_HERE
9:
  la t0, 10f
  c.jalr t0
11:
  WH_FAIL_HERE
10:
  la t1, 11b
  WH_EXPECT_REG ra, t1

  # c.ebreak: mcause 3, mepc at the parcel, mtval zero or the pc.
  la s10, 12f
  li s9, 0
12:
  c.ebreak
  WH_EXPECT s9, 1

  c.mv sp, s11
  j straddle

  # ---- 32-bit instructions across 16-byte fetch block boundaries ----
  .balign 16
straddle:
  li s2, 3
  li a2, 0
  .balign 16
block_loop:
  c.nop
  .option push
  .option norvc
  addi a2, a2, 1
  addi a2, a2, 2
  addi a2, a2, 3
  addi a2, a2, 4
  addi a2, a2, 5
  addi a2, a2, 6
  addi a2, a2, 7
  .option pop
  addi s2, s2, -1
  bnez s2, block_loop
  WH_EXPECT a2, 84

  # A taken 32-bit branch and a 32-bit jal that straddle a block boundary,
  # and a jump to a straddling 32-bit target.
  li a3, 0
  j 13f
  .balign 16
13:
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  .option push
  .option norvc
  beq zero, zero, 14f
  .option pop
  WH_FAIL_HERE
  .balign 16
14:
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  c.nop
  .option push
  .option norvc
  jal t2, 15f
  .option pop
16:
  WH_FAIL_HERE
  .balign 16
  .option push
  .option norvc
  .word 0
  .word 0
  .word 0
  .option pop
  c.nop
15:
  .option push
  .option norvc
  addi a3, a3, 5
  .option pop
  la t0, 16b
  WH_EXPECT_REG t2, t0
  WH_EXPECT a3, 5

  # A 32-bit instruction across a 64-byte line boundary, executed twice.
  li s2, 2
  li a4, 0
  j 17f
  .balign 64
17:
  .rept 31
  c.nop
  .endr
  .option push
  .option norvc
  addi a4, a4, 11
  .option pop
  addi s2, s2, -1
  bnez s2, 17b
  WH_EXPECT a4, 22

  # A 32-bit instruction across a 4 KiB page boundary. The padding before
  # it is never executed.
  li a5, 0
  j page_entry
  .balign 4096
  .skip 4096 - 4, 0
page_entry:
  c.nop
  .option push
  .option norvc
  addi a5, a5, 13
  .option pop
  WH_EXPECT a5, 13

  WH_PASS

  # Trap handler for c.ebreak: checks, counts in s9, returns past the parcel.
  .balign 4
rvc_trap:
  csrr t0, mcause
  WH_EXPECT t0, 3
  csrr t0, mepc
  WH_EXPECT_REG t0, s10
  csrr t1, mtval
  beqz t1, 18f
  WH_EXPECT_REG t1, s10
18:
  addi t0, t0, 2
  csrw mepc, t0
  addi s9, s9, 1
  mret
