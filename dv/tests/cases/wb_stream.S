/*
 * A stream of write-backs: one store into each of 2,048 new 64-byte lines (128 KiB at
 * WB_BASE, four times the vision-host L1 D-cache), so that once the D-cache is full every
 * store's line allocation evicts a dirty line and the write-backs follow each other with
 * several queued at the bus; then every line is read back (the lines that were evicted
 * come from memory through their write-back) and checked against the value its store
 * wrote, computed again by the program. The doubleword within a line changes with the
 * line (index bits 2:0), so each write-back carries its data in another beat.
 * The bench runs it with a slave that takes write data before the write address
 * (+axi_w_first): every AW is held waiting while its W burst is taken, with the next
 * write-back queued behind it.
 */
#include "wh_test.h"

#define WB_BASE 0x80200000
#define WB_LINES 2048
#define WB_MUL 0x9e3779b97f4a7c15

/* reg = the value stored for line index idx: idx * WB_MUL + idx. Uses t5. */
.macro VALUE reg, idx
  li t5, WB_MUL
  mul \reg, \idx, t5
  add \reg, \reg, \idx
.endm

/* addr = WB_BASE + 64 * idx + 8 * (idx & 7). Uses t5. */
.macro ADDR addr, idx
  li \addr, WB_BASE
  slli t5, \idx, 6
  add \addr, \addr, t5
  andi t5, \idx, 7
  slli t5, t5, 3
  add \addr, \addr, t5
.endm

  .text
  .globl main
main:
  /* Stores, line after line */
  li s0, 0
  li s1, WB_LINES
1:
  ADDR a1, s0
  VALUE a2, s0
  sd a2, 0(a1)
  addi s0, s0, 1
  bne s0, s1, 1b
  fence rw, rw

  /* Loads of every line, checked */
  li s0, 0
  li s2, 0
2:
  ADDR a1, s0
  VALUE a2, s0
  ld a3, 0(a1)
  beq a2, a3, 3f
  addi s2, s2, 1
3:
  addi s0, s0, 1
  bne s0, s1, 2b
  /* No line read back a value other than its own */
  WH_EXPECT s2, 0
  WH_PASS
