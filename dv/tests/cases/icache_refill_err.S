/*
 * An I-cache line whose refill failed answers only the fetch that waited on the failed
 * read (I-cache chapter, "Error line": a fault is reported only to the demand fetch that
 * needed the line, and any later fetch of the line misses and reads it again;
 * integration chapter, "Errors": a failed line is not allocated). M-mode, translation
 * off. The bench's AXI agent answers the first instruction read of icerr_func's line with
 * SLVERR on every beat (+axi_fetch_err_sym=icerr_func) and requires a read of the line
 * after it (+axi_fetch_err_reads_after=1).
 *
 * icerr_func (F) sits alone in its line, four untouched lines after the last code before
 * it, so that no next-line prefetch or sequential fetch reads the line before the first
 * call. run_plan makes two calls through two call sites (ICERR_CALL) and is run twice:
 *   - warm-up: both calls go to icerr_other (G). Every line of run_plan and G is fetched
 *     here, and the ecall before it brings in the trap handler's line, so none of the
 *     code that runs between the two calls of the second run misses then.
 *   - test: call 1 goes to F: an instruction access fault (mcause 1, mepc and mtval F's
 *     address); the handler records it and returns past the call (mepc = ra), a0 stays
 *     0. Call 2 goes to F again: F runs and returns 0x12345678, no new fault.
 * The refill start of any other line clears the error line as well, so the test can only
 * see an error line that answers later fetches if no other I-cache miss comes between
 * the failed refill and the second call: the program requires exactly one I-cache demand
 * miss (event 28, mhpmcounter3) between the counter reads before the two calls.
 * Wrong-path fetch between them stays in cached lines: each call site's target is
 * predicted from the warm-up (G), and the path after G's return runs into a counted loop
 * that the predictor keeps taking until the call resolves; the handler ends in a jump to
 * itself. Each call waits for its counter read (the target depends on it), so the refill
 * of F's line falls between the reads.
 * QEMU cannot inject bus errors: the program runs on the bench only (+no_qemu=1).
 * Ends with PASS.
 */
#include "wh_test.h"

#define F_VALUE 0x12345678
#define G_VALUE 7
#define SINK_ITERATIONS 64

/* Plan of one run (doublewords) */
#define PL_TARGET0 0
#define PL_TARGET1 8
#define PL_A0_0 16
#define PL_A0_1 24
#define PL_FAULTS0 32
#define PL_FAULTS1 40
#define PL_WINDOW 48     /* I-cache demand misses between the two counter reads, -1: any */
#define PL_MCAUSE 56     /* mcause, mepc and mtval of the recorded fault (0: none) */
#define PL_FAULT_PC 64

/* Results of one call (doublewords at s10 + 24 * k): a0 returned, mhpmcounter3 read
 * before the call, fetch faults taken after it */
#define RS_A0 0
#define RS_MISSES 8
#define RS_FAULTS 16

  .section .rodata
  .balign 8
warm_plan:
  .dword icerr_other, icerr_other, G_VALUE, G_VALUE, 0, 0, -1, 0, 0
test_plan:
  .dword icerr_func, icerr_func, 0, F_VALUE, 1, 1, 1, 1, icerr_func

  .bss
  .balign 8
icerr_results:
  .zero 48

/* Call k of a run: read the I-cache demand misses, call plan target k with a0 = 0 (the
 * target address depends on the counter read), store a0, the count and the faults so
 * far; then a counted loop, where fetch on the path after a mispredicted target's return
 * stays until the call resolves. */
.macro ICERR_CALL k
  csrr t1, mhpmcounter3
  ld a5, (8 * \k)(s9)
  and t2, t1, zero
  add a5, a5, t2
  li a0, 0
  jalr ra, 0(a5)
  sd a0, (24 * \k + RS_A0)(s10)
  sd t1, (24 * \k + RS_MISSES)(s10)
  sd s3, (24 * \k + RS_FAULTS)(s10)
  li t0, SINK_ITERATIONS
.Lsink\@:
  addi t0, t0, -1
  bnez t0, .Lsink\@
.endm

/* Fail unless the doubleword at off(res) equals the one at poff(s9). Uses t0, t1. */
.macro ICERR_EXPECT res, off, poff
  ld t0, \off(\res)
  ld t1, \poff(s9)
  WH_EXPECT_REG t0, t1
.endm

  .text
  .balign 64
  .globl main
main:
  la t0, icerr_handler
  csrw mtvec, t0
  li t0, WH_EVENT_ICACHE_DEMAND_MISSES
  csrw mhpmevent3, t0
  csrw mcountinhibit, zero
  /* The handler's line into the I-cache: an ecall, which it skips */
  ecall
  la s9, warm_plan
  call run_plan
  la s9, test_plan
  call run_plan
  WH_PASS

/* One run of the plan at s9. s3: fetch faults taken; s4, s5, s6: mcause, mepc, mtval of
 * the last one; s11: the return address (the calls write ra). */
run_plan:
  mv s11, ra
  li s3, 0
  li s4, 0
  li s5, 0
  li s6, 0
  la s10, icerr_results
  ICERR_CALL 0
  ICERR_CALL 1
  ICERR_EXPECT s10, RS_A0, PL_A0_0
  ICERR_EXPECT s10, RS_FAULTS, PL_FAULTS0
  ICERR_EXPECT s10, 24 + RS_A0, PL_A0_1
  ICERR_EXPECT s10, 24 + RS_FAULTS, PL_FAULTS1
  /* The window: exactly the failed refill of F's line between the two reads */
  ld t2, PL_WINDOW(s9)
  bltz t2, 1f
  ld t0, 24 + RS_MISSES(s10)
  ld t1, RS_MISSES(s10)
  sub t0, t0, t1
  WH_EXPECT_REG t0, t2
1:
  ld t0, PL_MCAUSE(s9)
  WH_EXPECT_REG s4, t0
  ld t0, PL_FAULT_PC(s9)
  WH_EXPECT_REG s5, t0
  WH_EXPECT_REG s6, t0
  mv ra, s11
  ret

/* G: the warm-up target. Fetch that runs on past its return stays in cached code. */
icerr_other:
  li a0, G_VALUE
  ret

/* Trap handler: an ecall is skipped; any other trap (the instruction access fault) is
 * counted and recorded (the checks compare mcause) and returns past the call (ra). After
 * the last mret, fetch stays in a jump to itself. Uses t3, t4, t5. */
  .balign 64
icerr_handler:
  csrr t3, mcause
  csrr t4, mepc
  li t5, 11
  bne t3, t5, 1f
  addi t4, t4, 4
  csrw mepc, t4
  mret
1:
  csrr t5, mtval
  addi s3, s3, 1
  mv s4, t3
  mv s5, t4
  mv s6, t5
  csrw mepc, ra
  mret
2:
  j 2b

/* F: alone in its line, four lines after the last code, so that neither a fetch that
 * runs on past the handler's last jump nor the next-line prefetch of what it reads
 * reaches F's line */
  .balign 64
  .skip 256
  .globl icerr_func
icerr_func:
  li a0, F_VALUE
  ret
  .balign 64
