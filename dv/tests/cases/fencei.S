/*
 * Zifencei with self-modifying code. Each routine is executed several times
 * first (so that the I-cache, the branch predictor and the MOP pointer table
 * hold its old form), then its instructions are overwritten by stores,
 * fence.i is executed and the routine is called again; it must run the new
 * instructions:
 *   - a 32-bit dependent pair in .text (addi; addi -> addi; slli);
 *   - a 16-bit parcel in .text (c.li a0, 3 -> c.li a0, 7);
 *   - a routine written into a .data buffer, run, rewritten and run again.
 * The replacement instructions are assembled into .rodata and copied.
 */
#include "wh_test.h"

  .section .rodata
  .balign 4
new_pair:
  .option push
  .option norvc
  addi a0, zero, 5
  slli a0, a0, 2
  .option pop
new_parcel:
  c.li a0, 7
  .balign 4
gen_v1:
  .option push
  .option norvc
  addi a0, a0, 5
  addi a0, a0, 5
  jalr zero, 0(ra)
  .option pop
gen_v2:
  .option push
  .option norvc
  addi a0, a0, -1
  jalr zero, 0(ra)
  nop
  .option pop

  .data
  .balign 64
gen_buf:
  .zero 64

  .text
  .globl main
main:
  c.mv s11, ra

  # 32-bit pair in .text.
  li s2, 8
1:
  call patch_pair
  WH_EXPECT a0, 2
  addi s2, s2, -1
  bnez s2, 1b
  la t0, patch_pair
  la t1, new_pair
  lw t2, 0(t1)
  sw t2, 0(t0)
  lw t2, 4(t1)
  sw t2, 4(t0)
  fence.i
  call patch_pair
  WH_EXPECT a0, 20

  # 16-bit parcel in .text.
  li s2, 8
2:
  call patch_parcel
  WH_EXPECT a0, 3
  addi s2, s2, -1
  bnez s2, 2b
  la t0, patch_parcel
  la t1, new_parcel
  lhu t2, 0(t1)
  sh t2, 0(t0)
  fence.i
  call patch_parcel
  WH_EXPECT a0, 7

  # Routine generated in .data, then replaced.
  la s3, gen_buf
  la s4, gen_v1
  lw t2, 0(s4)
  sw t2, 0(s3)
  lw t2, 4(s4)
  sw t2, 4(s3)
  lw t2, 8(s4)
  sw t2, 8(s3)
  fence.i
  li s2, 4
  li a0, 0
3:
  jalr ra, 0(s3)
  addi s2, s2, -1
  bnez s2, 3b
  WH_EXPECT a0, 40
  la s4, gen_v2
  lw t2, 0(s4)
  sw t2, 0(s3)
  lw t2, 4(s4)
  sw t2, 4(s3)
  lw t2, 8(s4)
  sw t2, 8(s3)
  fence.i
  jalr ra, 0(s3)
  WH_EXPECT a0, 39

  c.mv ra, s11
  WH_PASS

  .balign 4
patch_pair:
  .option push
  .option norvc
  addi a0, zero, 1
  addi a0, a0, 1
  jalr zero, 0(ra)
  .option pop

  .balign 4
patch_parcel:
  c.li a0, 3
  c.jr ra
