/*
 * Freestanding support for the directed test programs, shared by C and
 * assembly sources. The addresses are the core's memory map, which matches the
 * QEMU virt machine so that one ELF runs on the bench and on QEMU:
 *   - test finisher: 32-bit write of 0x5555 passes, (code << 16) | 0x3333 fails;
 *   - UART: 16550-compatible transmit holding register at offset 0.
 * The UART is written without polling the line-status register, so that the
 * instruction stream never depends on the timing of the UART model.
 * wh_exit (crt0.S) prints PASS or FAIL and writes the finisher; fail codes are
 * case numbers (1..0xEFFF) or 0xF000 + mcause for an unexpected trap.
 * The core's CSR numbers, event numbers and fields come from the register header
 * sw/wh_core_regs.h (-I sw), and the C programs' counter setup from the driver
 * sw/wh_pmu.h (wh_pmu.c, linked into the programs that call it: PROG_PMU_NAMES).
 */
#ifndef WH_TEST_H
#define WH_TEST_H

#define WH_FINISHER_ADDR 0x00100000
#define WH_FINISHER_PASS 0x5555
#define WH_FINISHER_FAIL 0x3333
#define WH_UART_ADDR 0x10000000
#define WH_TRAP_FAIL_BASE 0xF000

#include "wh_core_regs.h"

#ifndef __ASSEMBLER__

#include "wh_pmu.h"

void wh_exit(long code) __attribute__((noreturn));

/* Raw counter values around a measured region: mcycle, minstret at the start
 * (words 0, 1) and at the end (words 2, 3); mhpmcounter3..10 at the start
 * (words 4..11) and at the end (words 12..19), read outside the mcycle and
 * minstret pair (before it at the start, after it at the end). Stored without
 * arithmetic so that only the counter reads themselves differ between the core
 * and QEMU. */
#define WH_PERF_WORDS 20
extern volatile unsigned long wh_perf[WH_PERF_WORDS];

static inline void wh_putc(char c)
{
  *(volatile unsigned char *)WH_UART_ADDR = (unsigned char)c;
}

static inline void wh_puts(const char *s)
{
  while (*s) {
    wh_putc(*s++);
  }
}

#define WH_READ_HPM(n, base) \
  do { \
    unsigned long v_; \
    __asm__ volatile("csrr %0, mhpmcounter" #n : "=r"(v_)); \
    wh_perf[(base) + (n) - 3] = v_; \
  } while (0)

static inline void wh_perf_hpm(int base)
{
  WH_READ_HPM(3, base);
  WH_READ_HPM(4, base);
  WH_READ_HPM(5, base);
  WH_READ_HPM(6, base);
  WH_READ_HPM(7, base);
  WH_READ_HPM(8, base);
  WH_READ_HPM(9, base);
  WH_READ_HPM(10, base);
}

static inline void wh_perf_mark(int slot)
{
  unsigned long cycles;
  unsigned long insns;
  if (slot == 0) {
    wh_perf_hpm(4);
  }
  __asm__ volatile("csrr %0, mcycle" : "=r"(cycles));
  __asm__ volatile("csrr %0, minstret" : "=r"(insns));
  wh_perf[2 * slot] = cycles;
  wh_perf[2 * slot + 1] = insns;
  if (slot != 0) {
    wh_perf_hpm(12);
  }
}

/* Events of a measured region on mhpmcounter3..10, as crt0.S selects them: the five
 * top-down slot classes (81..85), then the misprediction restarts whose correct-path fetch
 * hit, their cycles and those over 14 cycles (88..90); a program built with WH_FP counts
 * FP pairs formed (95), FP instructions issued (94) and F and D instructions retired
 * (98) instead of 88..90. wh_perf_counters_start() programs them with the driver (every
 * counter zeroed, no mode inhibited) and starts them, before the region's first mark;
 * wh_perf_counters_stop() stops them after its last mark. Neither reads a counter. */
static inline void wh_perf_counters_set(struct wh_pmu_set *set)
{
  set->count = WH_PMU_COUNTERS;
  for (int c = 0; c < WH_TOPDOWN_CLASSES; c++) {
    set->selector[c] = WH_TOPDOWN_EVENT(c);
  }
#ifdef WH_FP
  set->selector[5] = WH_EVENT_FP_PAIRS_FORMED;
  set->selector[6] = WH_EVENT_FP_ISSUED;
  set->selector[7] = WH_EVENT_FP_INSNS_RETIRED;
#else
  set->selector[5] = WH_EVENT_RESTARTS_HIT;
  set->selector[6] = WH_EVENT_RESTART_CYCLES_HIT;
  set->selector[7] = WH_EVENT_RESTARTS_HIT_OVER_14;
#endif
}

static inline void wh_perf_counters_start(void)
{
  struct wh_pmu_set set;
  wh_perf_counters_set(&set);
  wh_pmu_program(&set);
  wh_pmu_start(&set);
}

static inline void wh_perf_counters_stop(void)
{
  struct wh_pmu_set set;
  wh_perf_counters_set(&set);
  wh_pmu_stop(&set);
}

#define WH_CHECK(code, cond) \
  do { \
    if (!(cond)) { \
      wh_exit(code); \
    } \
  } while (0)

#else /* __ASSEMBLER__ */

/* Assembly checks. Every check takes the next case number; a failing check
 * ends the test with that number. t6 and a0 are scratch for the checks. */
.set wh_case, 0

/* Fail unless register reg equals the constant val. */
.macro WH_EXPECT reg, val
  .set wh_case, wh_case + 1
  li t6, \val
  beq \reg, t6, .Lwh_ok\@
  li a0, wh_case
  j wh_exit
.Lwh_ok\@:
.endm

/* Fail unless registers a and b are equal. */
.macro WH_EXPECT_REG a, b
  .set wh_case, wh_case + 1
  beq \a, \b, .Lwh_ok\@
  li a0, wh_case
  j wh_exit
.Lwh_ok\@:
.endm

/* Unconditional failure with the next case number (for paths never taken). */
.macro WH_FAIL_HERE
  .set wh_case, wh_case + 1
  li a0, wh_case
  j wh_exit
.endm

/* Enter the mode whose mstatus.MPP value is mpp (0 U, 0x800 S, 0x1800 M) at label,
 * with mret. Uses t0. */
.macro WH_ENTER mpp, label
  li t0, 0x1800
  csrc mstatus, t0
  li t0, \mpp
  csrs mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

/* Pass: end the test with code 0. */
.macro WH_PASS
  li a0, 0
  j wh_exit
.endm

/* Store mhpmcounter3..10 into wh_perf words base..base+7. */
.macro WH_PERF_HPM base
  la t4, wh_perf
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  csrr t5, mhpmcounter\n
  sd t5, (8 * (\base + \n - 3))(t4)
  .endr
.endm

/* Store mcycle and minstret into wh_perf slot (0 = start, 1 = end), and the
 * programmable counters outside that pair. */
.macro WH_PERF_MARK slot
  .if \slot == 0
  WH_PERF_HPM 4
  .endif
  csrr t5, mcycle
  csrr t6, minstret
  la t4, wh_perf
  sd t5, (16 * \slot)(t4)
  sd t6, (16 * \slot + 8)(t4)
  .if \slot != 0
  WH_PERF_HPM 12
  .endif
.endm

#endif /* __ASSEMBLER__ */
#endif /* WH_TEST_H */
