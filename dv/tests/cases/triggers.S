/*
 * Debug triggers taken as breakpoint exceptions (registers chapter, "Triggers"):
 *   - the trigger registers: tinfo, tselect (a value that names no trigger is
 *     ignored), the reset value of tdata1 (type 15), its legalization (action
 *     1 and dmode need debug mode, match values above 3, other types, chain on
 *     trigger 1), tdata3 reads 0;
 *   - an execute trigger on a U-mode instruction, taken in the M-mode handler
 *     (mcause 3, mtval and mepc the instruction's PC); the handler disables
 *     the trigger and the instruction then executes once;
 *   - the same delegated to S (medeleg bit 3): the S handler skips it;
 *   - a load watchpoint over a 16-byte NAPOT range in S-mode, taken in M
 *     (mtval the load's address); loads outside the range and a store inside
 *     it do not fire;
 *   - a store watchpoint over [buf + 32, buf + 48) made of two chained
 *     triggers (greater or equal, less than) in U-mode, delegated to S: stores
 *     just outside do not fire, a load inside does not, the store inside
 *     traps without writing memory;
 *   - an M-mode execute trigger fires only while mstatus.MIE = 1;
 *   - an execute trigger on the tail of a macro-op pair (a first call of the loop
 *     trains the pair, and at least 8 of the 16 passes of a second call retire a pair,
 *     event 9: the front end may fetch all passes of one call before the detector's
 *     training reaches the MOP pointer table): the head has retired, the tail has not;
 *     and on the head: neither has.
 * Translation is off. QEMU cannot run this program (see programs.mk).
 */
#include "wh_test.h"

/* 32-bit instructions only: the S-mode handler skips a breakpoint's instruction by 4
 * bytes. */
  .option norvc

#define MSTATUS_MIE 0x8
#define MSTATUS_MPP 0x1800
#define MSTATUS_MPP_S 0x0800

/* Trigger n: tdata2 = address of label (plus off), tdata1 = an mcontrol6 with the fields
 * ctl. */
.macro ARM n, ctl, label, off
  li t0, \n
  csrw tselect, t0
  la t0, \label
  addi t0, t0, \off
  csrw tdata2, t0
  li t0, WH_TDATA1_TYPE_MCONTROL6 | \ctl
  csrw tdata1, t0
.endm

.macro DISARM n
  li t0, \n
  csrw tselect, t0
  csrw tdata1, zero
.endm

/* The last breakpoint record (M or S) was cause 3 with tval = address of
 * tlabel + toff and epc = address of elabel. */
.macro CHECK_BREAK rec, tlabel, toff, elabel
  la t2, \rec
  ld t1, 0(t2)
  WH_EXPECT t1, 3
  ld t1, 8(t2)
  la t3, \tlabel
  addi t3, t3, \toff
  WH_EXPECT_REG t1, t3
  ld t1, 16(t2)
  la t3, \elabel
  WH_EXPECT_REG t1, t3
  sd zero, 0(t2)
.endm

  .text
  .globl main
main:
  la t0, m_handler
  csrw mtvec, t0
  la t0, s_handler
  csrw stvec, t0
  csrw medeleg, zero
  csrw mie, zero

  # Trigger registers.
  csrr t1, tinfo
  WH_EXPECT t1, WH_TINFO_VALUE
  li t0, WH_TRIGGERS - 1
  csrw tselect, t0
  li t0, WH_TRIGGERS
  csrw tselect, t0
  csrr t1, tselect
  WH_EXPECT t1, WH_TRIGGERS - 1
  .irp n, 0, 1, 2, 3
  li t0, \n
  csrw tselect, t0
  csrr t1, tdata1
  WH_EXPECT t1, WH_TDATA1_TYPE_DISABLED
  csrr t1, tdata2
  WH_EXPECT t1, 0
  .endr
  csrw tselect, zero
  li t0, WH_TDATA1_TYPE_MCONTROL6 | WH_TDATA1_DMODE | WH_MCONTROL6_ACTION_DEBUG_MODE | \
    WH_MCONTROL6_M | WH_MCONTROL6_EXECUTE
  csrw tdata1, t0
  csrr t1, tdata1
  WH_EXPECT t1, WH_TDATA1_TYPE_MCONTROL6 | WH_MCONTROL6_M | WH_MCONTROL6_EXECUTE
  li t0, WH_TDATA1_TYPE_MCONTROL6 | WH_MCONTROL6_MATCH(5) | WH_MCONTROL6_CHAIN | \
    WH_MCONTROL6_S | WH_MCONTROL6_LOAD
  csrw tdata1, t0
  csrr t1, tdata1
  WH_EXPECT t1, WH_TDATA1_TYPE_MCONTROL6 | WH_MCONTROL6_CHAIN | WH_MCONTROL6_S | WH_MCONTROL6_LOAD
  li t0, WH_TDATA1_TYPE(3) | WH_MCONTROL6_M | WH_MCONTROL6_EXECUTE
  csrw tdata1, t0
  csrr t1, tdata1
  WH_EXPECT t1, WH_TDATA1_TYPE_DISABLED
  li t0, 1
  csrw tselect, t0
  li t0, WH_TDATA1_TYPE_MCONTROL6 | WH_MCONTROL6_CHAIN | WH_MCONTROL6_U | WH_MCONTROL6_STORE
  csrw tdata1, t0
  csrr t1, tdata1
  WH_EXPECT t1, WH_TDATA1_TYPE_MCONTROL6 | WH_MCONTROL6_U | WH_MCONTROL6_STORE
  li t0, -1
  csrw tdata3, t0
  csrr t1, tdata3
  WH_EXPECT t1, 0
  DISARM 0
  DISARM 1

  # Execute trigger in U-mode, taken in M.
  li s1, 0
  ARM 0, WH_MCONTROL6_U | WH_MCONTROL6_EXECUTE, u1_tgt, 0
  WH_ENTER 0, u1_start
u1_start:
  addi s1, s1, 10
u1_tgt:
  addi s1, s1, 1
u1_ecall:
  ecall
m_after_u1:
  CHECK_BREAK m_rec, u1_tgt, 0, u1_tgt
  WH_EXPECT s1, 11
  ld t1, m_rec_mpp
  WH_EXPECT t1, 0

  # The same delegated to S; the S handler skips the instruction.
  li t0, 1 << 3
  csrw medeleg, t0
  li s1, 0
  ARM 0, WH_MCONTROL6_U | WH_MCONTROL6_EXECUTE, u2_tgt, 0
  WH_ENTER 0, u2_start
u2_start:
  addi s1, s1, 10
u2_tgt:
  addi s1, s1, 1
u2_ecall:
  ecall
m_after_u2:
  CHECK_BREAK s_rec, u2_tgt, 0, u2_tgt
  WH_EXPECT s1, 10
  DISARM 0
  csrw medeleg, zero

  # Load watchpoint over buf + 16 .. buf + 31 (NAPOT), S-mode, taken in M.
  ARM 0, WH_MCONTROL6_MATCH_NAPOT | WH_MCONTROL6_S | WH_MCONTROL6_LOAD, buf, 16 + 7
  li a3, 0
  WH_ENTER MSTATUS_MPP_S, s3_start
s3_start:
  la t4, buf
  ld a1, 0(t4)
  ld a2, 8(t4)
  sd a1, 16(t4)
  ld a4, 32(t4)
s3_load:
  ld a3, 24(t4)
s3_ecall:
  ecall
m_after_s3:
  CHECK_BREAK m_rec, buf, 24, s3_load
  WH_EXPECT a3, 0x3333
  ld t1, m_rec_mpp
  WH_EXPECT t1, 1

  # Store watchpoint over [buf + 32, buf + 48): two chained triggers, U-mode,
  # delegated to S.
  li t0, 1 << 3
  csrw medeleg, t0
  ARM 0, WH_MCONTROL6_MATCH_GE | WH_MCONTROL6_CHAIN | WH_MCONTROL6_U | WH_MCONTROL6_STORE, buf, 32
  ARM 1, WH_MCONTROL6_MATCH_LT | WH_MCONTROL6_U | WH_MCONTROL6_STORE, buf, 48
  WH_ENTER 0, u4_start
u4_start:
  la t4, buf
  li a5, 0x9999
  sd a5, 24(t4)
  sd a5, 48(t4)
  ld a6, 40(t4)
u4_store:
  sd a5, 40(t4)
u4_ecall:
  ecall
m_after_u4:
  CHECK_BREAK s_rec, buf, 40, u4_store
  la t4, buf
  ld t1, 40(t4)
  WH_EXPECT t1, 0x5555
  ld t1, 48(t4)
  WH_EXPECT t1, 0x9999
  ld t1, 24(t4)
  WH_EXPECT t1, 0x9999
  WH_EXPECT a6, 0x5555
  DISARM 0
  DISARM 1
  csrw medeleg, zero

  # An M-mode execute trigger fires only with mstatus.MIE = 1.
  li s1, 0
  csrci mstatus, MSTATUS_MIE
  ARM 0, WH_MCONTROL6_M | WH_MCONTROL6_EXECUTE, m5_tgt, 0
  li s2, 0
m5_loop:
m5_tgt:
  addi s1, s1, 1
  bnez s2, m5_done
  li s2, 1
  ld t1, m_rec
  WH_EXPECT t1, 0
  csrsi mstatus, MSTATUS_MIE
  j m5_loop
m5_done:
  csrci mstatus, MSTATUS_MIE
  CHECK_BREAK m_rec, m5_tgt, 0, m5_tgt
  WH_EXPECT s1, 2

  # Macro-op pair (addi a0 -> add a1, a0, a2): a first call of the loop trains the
  # pair, a second one counts its pairs, then a breakpoint on its tail, then on its
  # head.
  li a0, 0
  li a2, 100
  li t3, 16
  call pair_loop
  li a0, 0
  li t3, 16
  li t0, WH_EVENT_PAIRS_RETIRED
  csrw mhpmevent3, t0
  csrr s5, mhpmcounter3
  call pair_loop
  csrr s6, mhpmcounter3
  WH_EXPECT a0, 16
  WH_EXPECT a1, 116
  # The loop's pair formed: at least 8 pairs retired (event 9) in its 16 passes
  sub s6, s6, s5
  li t0, 8
  bgeu s6, t0, 1f
  WH_FAIL_HERE
1:
  csrsi mstatus, MSTATUS_MIE
  ARM 0, WH_MCONTROL6_M | WH_MCONTROL6_EXECUTE, pair_tail, 0
  la t0, pair_probe
  sd zero, 0(t0)
  li t3, 1
  call pair_loop
  csrci mstatus, MSTATUS_MIE
  CHECK_BREAK m_rec, pair_tail, 0, pair_tail
  # At the trap the head had retired (a0 = 17), the tail had not (a1 = 116).
  ld t1, pair_probe
  WH_EXPECT t1, 17 * 1000 + 116
  WH_EXPECT a1, 117
  csrsi mstatus, MSTATUS_MIE
  ARM 0, WH_MCONTROL6_M | WH_MCONTROL6_EXECUTE, pair_head, 0
  li t3, 1
  call pair_loop
  csrci mstatus, MSTATUS_MIE
  CHECK_BREAK m_rec, pair_head, 0, pair_head
  ld t1, pair_probe
  WH_EXPECT t1, 17 * 1000 + 117
  WH_EXPECT a0, 18
  WH_EXPECT a1, 118
  WH_PASS

/* a0 += 1, a1 = a0 + a2, t3 times. */
  .balign 16
pair_loop:
pair_head:
  addi a0, a0, 1
pair_tail:
  add a1, a0, a2
  addi t3, t3, -1
  bnez t3, pair_loop
  ret

/* M-mode handler: a breakpoint is recorded (cause, tval, epc, MPP) and every
 * trigger disarmed, and the instruction is executed again; a pair probe
 * (a0 x 1000 + a1) is stored; an ecall from S or U continues at the label
 * that follows it. */
  .balign 4
m_handler:
  csrr t0, mcause
  li t1, 3
  beq t0, t1, m_break
  li t1, 8
  beq t0, t1, m_ecall
  li t1, 9
  beq t0, t1, m_ecall
  j wh_unexpected_trap
m_break:
  la t2, m_rec
  sd t0, 0(t2)
  csrr t1, mtval
  sd t1, 8(t2)
  csrr t1, mepc
  sd t1, 16(t2)
  csrr t1, mstatus
  srli t1, t1, 11
  andi t1, t1, 3
  sd t1, 24(t2)
  li t1, 1000
  mul t1, a0, t1
  add t1, t1, a1
  la t2, pair_probe
  sd t1, 0(t2)
  .irp n, 0, 1, 2, 3
  li t1, \n
  csrw tselect, t1
  csrw tdata1, zero
  .endr
  mret
m_ecall:
  csrr t1, mepc
  .irp site, u1, u2, s3, u4
  la t2, \site\()_ecall
  la t3, m_after_\site
  beq t1, t2, 1f
  .endr
  j wh_unexpected_trap
1:
  csrw mepc, t3
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  mret

/* S-mode handler of delegated breakpoints: record, skip the instruction (4
 * bytes, the program has no compressed instruction); the triggers stay armed (S
 * cannot write them). */
  .balign 4
s_handler:
  la t2, s_rec
  csrr t1, scause
  sd t1, 0(t2)
  csrr t1, stval
  sd t1, 8(t2)
  csrr t1, sepc
  sd t1, 16(t2)
  addi t1, t1, 4
  csrw sepc, t1
  sret

  .data
  .balign 8
m_rec:
  .dword 0, 0, 0
m_rec_mpp:
  .dword 0
s_rec:
  .dword 0, 0, 0
pair_probe:
  .dword 0
  .balign 64
buf:
  .dword 0x1111, 0x2222, 0x0, 0x3333, 0x4444, 0x5555, 0x6666, 0x7777
