/*
 * Counting around debug mode with dcsr.stopcount = 1, its reset value
 * (registers chapter, "Counters": a counter does not count in debug mode while
 * dcsr.stopcount = 1, and a retirement is counted in the mode its instruction
 * executed in; the debug specification, dcsr.stopcount). minstret,
 * mhpmcounter3 and mhpmcounter5 (event 2, instructions retired) and
 * mhpmcounter4 (event 81, top-down retiring slots) must count exactly the
 * instructions retired outside debug mode: none of the debug ROM's code, its
 * dret included, and every single-stepped instruction, which executes outside
 * debug mode.
 * Bench only: the requests go to the bench's debug agent (wh_tb_io, 0x7B0 and
 * 0x7B8), which halts the core and runs the debug ROM.
 *   1. Three halt requests during a counted loop of addi: each is taken at an
 *      instruction boundary, the ROM runs and dret resumes the loop.
 *   2. One halt request followed by STEPS single steps (the ROM sets dcsr.step
 *      in the halt and clears it in the last step entry) during a loop of addi
 *      and a CSR read: the CSR read is serializing, so its step entry is taken
 *      in its own commit cycle (the bench requires that case as a cover point).
 * Each part reads the counters, asks for the halts, runs the loop, reads the
 * agent's count of the halts resumed or of the steps made (an I/O load, made
 * when it is the oldest instruction, so after every debug entry of the part)
 * and reads the counters again. Between a counter's two reads the program
 * retires 6 + (instructions of the loop) instructions outside debug mode,
 * whatever the instructions at which the entries are taken: a halt or step
 * entry is taken between two instructions and each instruction retires once.
 */
#include "wh_test.h"

#define DBG_HALTS 0x7B0
#define DBG_STEPS 0x7B8
#define ITERS 4000
#define STEP_ITERS 1000
#define STEPS 8

/* Counters read into s3..s6, the request of n to the agent word req, a loop of iters
 * iterations of three instructions (four with ser = 1: a CSR read added), the agent word
 * read into t3, the counters read into s8..s11; each counter must then have advanced
 * by 6 + (instructions of the loop) (uses t1, t2, t4, t5, s2, s7). */
.macro MEASURE req, n, iters, ser
  li t1, \n
  li t2, \req
  li s2, \iters
  csrr s3, minstret
  csrr s4, mhpmcounter3
  csrr s5, mhpmcounter4
  csrr s6, mhpmcounter5
  sw t1, 0(t2)
1:
  addi s7, s7, 1
  .if \ser
  csrr t5, mhartid
  .endif
  addi s2, s2, -1
  bnez s2, 1b
  lw t3, 0(t2)
  csrr s8, minstret
  csrr s9, mhpmcounter3
  csrr s10, mhpmcounter4
  csrr s11, mhpmcounter5
  .set retired, 6 + (3 + \ser) * \iters
  sub t4, s8, s3
  WH_EXPECT t4, retired
  sub t4, s9, s4
  WH_EXPECT t4, retired
  sub t4, s10, s5
  WH_EXPECT t4, retired
  sub t4, s11, s6
  WH_EXPECT t4, retired
.endm

  .text
  .globl main
main:
  csrw mcountinhibit, zero
  li t0, WH_EVENT_INSNS_RETIRED
  csrw mhpmevent3, t0
  csrw mhpmevent5, t0
  li t0, WH_EVENT_TOPDOWN_RETIRING
  csrw mhpmevent4, t0
  li s7, 0

  # 1. Three halt requests.
  MEASURE DBG_HALTS, 3, ITERS, 0
  WH_EXPECT t3, 3

  # 2. A halt request and STEPS single steps.
  MEASURE DBG_STEPS, STEPS, STEP_ITERS, 1
  WH_EXPECT t3, STEPS
  li t2, DBG_HALTS
  lw t3, 0(t2)
  WH_EXPECT t3, 4

  li t0, ITERS + STEP_ITERS
  WH_EXPECT_REG s7, t0
  WH_PASS
