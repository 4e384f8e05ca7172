/*
 * The store-set predictor disabled by a write of mwhctl while trained loads are in
 * flight behind the write.
 * body: BODY_ITERS iterations of a store whose address is known only after two
 * dependent divides (a 63-bit quotient each, some 35 cycles apiece), followed by four
 * loads of the same doubleword through a ready base register. Without a prediction the
 * loads execute first and the store's address write finds them (ordering violations);
 * the violations train the predictor, and the loads then wait for the store and
 * forward its data (registers chapter, mwhctl STORE_SET_EN; LSU chapter, "Store-set
 * predictor").
 * After TRAIN_CALLS calls of body with every mwhctl bit at its reset value, each of
 * DELAYS variants d = 0 .. DELAYS - 1: mwhctl = reset value (STORE_SET_EN = 1), one call
 * of body (which trains the pairs again if the periodic clear has removed them), fence
 * (the window empties), a chain of d dependent adds, li x12, 0x1B (STORE_SET_EN = 0,
 * every other bit at its reset value), csrw mwhctl, x12 and a call of body right behind
 * it. The write waits at the ROB head for the chain, while the call's trained loads,
 * fetched past the write, are dispatched and executed; d moves the cycle in which the
 * write takes effect across the cycles in which those loads pass the LSU's TR and WB
 * stages. No load may then wait on the disabled predictor (the LSU checker's
 * a_stset_off). The write is serializing: the loads fetched past it are flushed and
 * run again with the predictor off.
 * Checks: every load returns the value of the store in front of it (the sum of all
 * loaded values against its closed form), the number of calls, and each chain's count.
 * Bench only: QEMU has no mwhctl.
 */
#include "wh_test.h"

#define BODY_ITERS 6
#define TRAIN_CALLS 3
#define DELAYS 24
#define LOADS 4
#define MWHCTL_STSET_OFF (WH_MWHCTL_RESET & ~WH_MWHCTL_STORE_SET_EN)
#define CALLS (TRAIN_CALLS + 2 * DELAYS)
/* Each call loads BODY_ITERS .. 1 LOADS times each */
#define SUM_PER_CALL (LOADS * BODY_ITERS * (BODY_ITERS + 1) / 2)

/* Variant d: a trained run, then the predictor disabled d adds after a fence */
.macro VARIANT d
  li x12, WH_MWHCTL_RESET
  csrw WH_CSR_MWHCTL, x12
  call body
  fence
  li s7, 0
  .rept \d
  addi s7, s7, 1
  .endr
  li x12, MWHCTL_STSET_OFF
  csrw WH_CSR_MWHCTL, x12
  call body
  WH_EXPECT s7, \d
.endm

  .text
  .globl main
main:
  mv s11, ra
  la s0, stset_buf
  li s4, 0
  li s5, 0
  li s1, TRAIN_CALLS
1:
  call body
  addi s1, s1, -1
  bnez s1, 1b
  .irp d, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  VARIANT \d
  .endr
  li x12, WH_MWHCTL_RESET
  csrw WH_CSR_MWHCTL, x12
  csrr t0, WH_CSR_MWHCTL
  WH_EXPECT t0, WH_MWHCTL_RESET
  WH_EXPECT s4, CALLS
  WH_EXPECT s5, CALLS * SUM_PER_CALL
  mv ra, s11
  li a0, 0
  ret

/* BODY_ITERS stores of the counter t0 to stset_buf through a late address, each
 * followed by LOADS loads of it whose values are added to s5; counts the call in s4.
 * Uses t0..t4, a1, a3, a4, a5. */
  .balign 64
body:
  li t0, BODY_ITERS
  li t1, 0x7FFFFFFFFFFFFFF8
  li t2, 1
2:
  divu t3, t1, t2
  divu t3, t3, t2
  sub t3, t3, t1
  add t4, s0, t3
  sd t0, 0(t4)
  ld a1, 0(s0)
  ld a3, 0(s0)
  ld a4, 0(s0)
  ld a5, 0(s0)
  add s5, s5, a1
  add s5, s5, a3
  add s5, s5, a4
  add s5, s5, a5
  addi t0, t0, -1
  bnez t0, 2b
  addi s4, s4, 1
  ret

  .data
  .balign 64
stset_buf:
  .dword 0
