/*
 * Chains of two debug triggers of every combination of kinds that mcontrol6 allows
 * (registers chapter, "Triggers", firing: trigger i + 1 fires only when both i and
 * i + 1 match the same instruction, for load and store matches the same access), taken
 * as breakpoint exceptions in M-mode (mstatus.MIE = 1, no interrupt enabled):
 *   - execute + execute (triggers 0, 1: PC >= a label and PC < the next instruction):
 *     the instruction before the label matches trigger 1 only and does not fire;
 *   - load + load (0, 1: address >= buf + 8 and < buf + 16): loads at buf and
 *     buf + 16 and a store at buf + 8 do not fire, the load at buf + 8 does;
 *   - store + store (2, 3: equal buf + 24, NAPOT buf .. buf + 63): a store at buf + 32
 *     does not fire, the one at buf + 24 does and has not written memory at the trap;
 *   - execute + load (0, 1): one load instruction run twice, first at an address that
 *     trigger 1 does not match, then at one it matches; a load at another PC to that
 *     address does not fire;
 *   - load + execute (0, 1, the reverse order): as above;
 *   - execute + store (2, 3), with a store at another PC to the matched address
 *     that writes, and the matched store that has not written at the trap;
 *   - execute + AMO (0 execute, 1 store): amoadd.d at the matched PC and address.
 * A fired chain traps with mcause 3, mepc the instruction's PC and mtval the address of
 * the match that completed it: the PC for execute + execute, else the access's virtual
 * address. The M-mode handler records the trap and the doubleword at the probe address,
 * disarms every trigger and returns to the instruction, which then executes. Expected
 * values come from the registers chapter. Translation is off. QEMU cannot run this
 * program (see programs.mk).
 */
#include "wh_test.h"

  .option norvc

#define MSTATUS_MIE 0x8

/* Trigger n: tdata2 = address of label plus off, tdata1 = ctl (M-mode matching). */
.macro ARM n, ctl, label, off
  li t0, \n
  csrw tselect, t0
  la t0, \label
  addi t0, t0, \off
  csrw tdata2, t0
  li t0, \ctl | WH_TDATA1_TYPE_MCONTROL6 | WH_MCONTROL6_M
  csrw tdata1, t0
.endm

/* The doubleword that the handler reads at a trap. */
.macro PROBE label, off
  la t0, \label
  addi t0, t0, \off
  la t1, probe_addr
  sd t0, 0(t1)
.endm

/* No breakpoint has been taken since the last check. */
.macro CHECK_NONE
  ld t1, m_rec
  WH_EXPECT t1, 0
.endm

/* Exactly one breakpoint since the last check, with mtval = tlabel + toff and mepc =
 * elabel. */
.macro CHECK_BREAK tlabel, toff, elabel
  la t2, m_rec
  ld t1, 0(t2)
  WH_EXPECT t1, 3
  ld t1, 8(t2)
  la t3, \tlabel
  addi t3, t3, \toff
  WH_EXPECT_REG t1, t3
  ld t1, 16(t2)
  la t3, \elabel
  WH_EXPECT_REG t1, t3
  ld t1, m_count
  WH_EXPECT t1, 1
  sd zero, 0(t2)
  la t2, m_count
  sd zero, 0(t2)
.endm

  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  csrw medeleg, zero
  csrw mie, zero
  csrsi mstatus, MSTATUS_MIE
  la t4, buf

  # Execute + execute: PC >= x1_tgt (chained) and PC < x1_tgt + 4.
  li s1, 0
  ARM 0, WH_MCONTROL6_EXECUTE | WH_MCONTROL6_MATCH_GE | WH_MCONTROL6_CHAIN, x1_tgt, 0
  ARM 1, WH_MCONTROL6_EXECUTE | WH_MCONTROL6_MATCH_LT, x1_tgt, 4
  addi s1, s1, 10
x1_tgt:
  addi s1, s1, 1
  CHECK_BREAK x1_tgt, 0, x1_tgt
  WH_EXPECT s1, 11

  # Load + load: buf + 8 <= address < buf + 16.
  ARM 0, WH_MCONTROL6_LOAD | WH_MCONTROL6_MATCH_GE | WH_MCONTROL6_CHAIN, buf, 8
  ARM 1, WH_MCONTROL6_LOAD | WH_MCONTROL6_MATCH_LT, buf, 16
  ld a1, 0(t4)
  ld a2, 16(t4)
  li a3, 0x77
  sd a3, 8(t4)
  CHECK_NONE
l2_load:
  ld a4, 8(t4)
  CHECK_BREAK buf, 8, l2_load
  WH_EXPECT a4, 0x77
  WH_EXPECT a1, 0x1111
  WH_EXPECT a2, 0x3333

  # Store + store on the second pair: address = buf + 24, NAPOT buf .. buf + 63.
  ARM 2, WH_MCONTROL6_STORE | WH_MCONTROL6_CHAIN, buf, 24
  ARM 3, WH_MCONTROL6_STORE | WH_MCONTROL6_MATCH_NAPOT, buf, 31
  PROBE buf, 24
  li a3, 0x99
  sd a3, 32(t4)
  ld a5, 24(t4)
  CHECK_NONE
s3_store:
  sd a3, 24(t4)
  CHECK_BREAK buf, 24, s3_store
  ld t1, m_probe
  WH_EXPECT t1, 0x4444
  ld t1, 24(t4)
  WH_EXPECT t1, 0x99
  ld t1, 32(t4)
  WH_EXPECT t1, 0x99
  WH_EXPECT a5, 0x4444

  # Execute + load: the load at x4_load (PC, chained) to buf + 40 (load); the first
  # pass reads buf + 0.
  ARM 0, WH_MCONTROL6_EXECUTE | WH_MCONTROL6_CHAIN, x4_load, 0
  ARM 1, WH_MCONTROL6_LOAD, buf, 40
  ld a1, 40(t4)
  mv t5, t4
  li s2, 2
x4_loop:
x4_load:
  ld a6, 0(t5)
  addi t5, t5, 40
  addi s2, s2, -1
  bnez s2, x4_loop
  CHECK_BREAK buf, 40, x4_load
  WH_EXPECT a1, 0x6666
  WH_EXPECT a6, 0x6666

  # Load + execute (the load match on the chained trigger): the same structure with the
  # load at x5_load and address buf + 48.
  ARM 0, WH_MCONTROL6_LOAD | WH_MCONTROL6_CHAIN, buf, 48
  ARM 1, WH_MCONTROL6_EXECUTE, x5_load, 0
  ld a1, 48(t4)
  mv t5, t4
  li s2, 2
x5_loop:
x5_load:
  ld a6, 0(t5)
  addi t5, t5, 48
  addi s2, s2, -1
  bnez s2, x5_loop
  CHECK_BREAK buf, 48, x5_load
  WH_EXPECT a1, 0x7777
  WH_EXPECT a6, 0x7777

  # Execute + store on the second pair: the store at x6_store to buf + 56; a store to
  # buf + 56 at another PC writes, a store at x6_store to buf + 8 does not fire.
  ARM 2, WH_MCONTROL6_EXECUTE | WH_MCONTROL6_CHAIN, x6_store, 0
  ARM 3, WH_MCONTROL6_STORE, buf, 56
  PROBE buf, 56
  li a3, 0x5a
  sd a3, 56(t4)
  li a3, 0xa5
  addi t5, t4, 8
  li s2, 2
x6_loop:
x6_store:
  sd a3, 0(t5)
  addi t5, t5, 48
  addi s2, s2, -1
  bnez s2, x6_loop
  CHECK_BREAK buf, 56, x6_store
  ld t1, m_probe
  WH_EXPECT t1, 0x5a
  ld t1, 56(t4)
  WH_EXPECT t1, 0xa5
  ld t1, 8(t4)
  WH_EXPECT t1, 0xa5

  # Execute + AMO: amoadd.d at x7_amo (PC, chained) to buf + 16 (store match).
  ARM 0, WH_MCONTROL6_EXECUTE | WH_MCONTROL6_CHAIN, x7_amo, 0
  ARM 1, WH_MCONTROL6_STORE, buf, 16
  PROBE buf, 16
  addi t5, t4, 16
  li a3, 5
x7_amo:
  amoadd.d a7, a3, (t5)
  CHECK_BREAK buf, 16, x7_amo
  ld t1, m_probe
  WH_EXPECT t1, 0x3333
  WH_EXPECT a7, 0x3333
  ld t1, 16(t4)
  WH_EXPECT t1, 0x3338

  csrci mstatus, MSTATUS_MIE
  WH_PASS

/* M-mode handler: a breakpoint is recorded (cause, tval, epc, the doubleword at
 * probe_addr) and counted, every trigger is disarmed, and the instruction is executed
 * again. */
  .balign 4
m_handler:
  csrr t0, mcause
  li t1, 3
  beq t0, t1, m_break
  j wh_unexpected_trap
m_break:
  la t2, m_rec
  sd t0, 0(t2)
  csrr t1, mtval
  sd t1, 8(t2)
  csrr t1, mepc
  sd t1, 16(t2)
  ld t1, probe_addr
  ld t1, 0(t1)
  sd t1, 24(t2)
  ld t1, m_count
  addi t1, t1, 1
  sd t1, m_count, t0
  .irp n, 0, 1, 2, 3
  li t1, \n
  csrw tselect, t1
  csrw tdata1, zero
  .endr
  mret

  .data
  .balign 8
m_rec:
  .dword 0, 0, 0
m_probe:
  .dword 0
m_count:
  .dword 0
probe_addr:
  .dword buf
  .balign 64
buf:
  .dword 0x1111, 0x2222, 0x3333, 0x4444, 0x5555, 0x6666, 0x7777, 0x8888
