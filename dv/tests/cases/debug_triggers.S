/*
 * Debug-mode entries from triggers, with the bench's debug agent
 * (+debug_script, wh_tb_test_program): the agent holds a halt request through
 * reset (dcsr.cause 5, dpc = the boot address) and, in debug mode, sets trigger
 * 0 with dmode and the debug-mode action on dbg_exec_tgt (execute); the entry
 * at that instruction (cause 2) moves it to a load of dbg_data, whose entry
 * moves it to a store to dbg_data + 8, whose entry disarms it. Each entry is
 * taken before its instruction executes; the instruction then executes once
 * after dret, which the program checks. Without the agent (on QEMU) no trigger
 * is set and the program runs straight through with the same results.
 */
#include "wh_test.h"

  .text
  .globl main
main:
  li s1, 0
  la a0, dbg_data
  addi s1, s1, 1
  .globl dbg_exec_tgt
dbg_exec_tgt:
  addi s1, s1, 1
  nop
  .globl dbg_load
dbg_load:
  ld a1, 0(a0)
  .globl dbg_store
dbg_store:
  sd a1, 8(a0)
  WH_EXPECT s1, 2
  li t0, 0x1234
  WH_EXPECT_REG a1, t0
  ld t1, 8(a0)
  WH_EXPECT_REG t1, t0
  WH_PASS

  .data
  .balign 16
  .globl dbg_data
dbg_data:
  .dword 0x1234, 0
