/*
 * The performance-monitor driver (sw/wh_pmu.h, sw/wh_pmu.c) on the core, in M-mode:
 *   - wh_pmu_program writes the selectors of its set, zeroes and stops its counters and
 *     leaves the counters outside the set alone; wh_pmu_start and wh_pmu_stop set and
 *     clear the set's mcountinhibit bits, and stopped counters hold their values;
 *   - mode inhibits in M-mode: retired instructions with MINH count nothing, with SINH and
 *     UINH exactly as many as without inhibits (same event, same window);
 *   - wh_pmu_cpi_stack on the counts of a region (cycles, instructions, events 81 to 85,
 *     and event 80 beside them): each result is checked against its definition by
 *     multiplication (floor(1000 a / b) = q exactly when q b <= 1000 a < (q + 1) b), the
 *     per-mille classes add up to 996..1000, and the classes' sum is within the ROB
 *     size (at most 128 entries) of event 80, as the registers chapter's identity
 *     says for an interval whose ends see different ROB occupancies;
 *   - wh_pmu_bus_error_decode on mwhbuserr values built from the registers chapter's
 *     layout (expected fields typed from it), and wh_pmu_bus_error_take with no error
 *     recorded (mwhbuserr reads 0 and stays 0).
 * Bench only: the program computes on counter values, which differ between QEMU and the
 * core (programs.mk). The reference model checks every instruction of it, the driver's
 * arithmetic on the core's counter values included.
 */
#include "wh_test.h"

#define WORK_ELEMENTS 64
#define WORK_PASSES 4
/* Largest ROB of the shipped configurations (vision-host) */
#define ROB_ENTRIES_MAX 128
/* Indices of the events of set_region */
#define R_CYCLES 0
#define R_INSNS 1
#define R_CLASSES 2
#define R_SLOTS 7

static long work_data[WORK_ELEMENTS];
/* The work's results, stored so that the work is not optimized away */
static volatile long work_result;

/* The measured work: sums, a data-dependent branch and stores. */
static long work(void)
{
  long sum = 0;
  for (int r = 0; r < WORK_PASSES; r++) {
    __asm__ volatile("" ::: "memory");
    for (int i = 0; i < WORK_ELEMENTS; i++) {
      long v = work_data[i];
      if ((v ^ r) & 4) {
        sum += v;
      } else {
        sum -= v >> 1;
      }
      work_data[i] = v + sum;
    }
  }
  return sum;
}

/* floor(1000 a / b) == q, checked by multiplication (a and b far below 2^54 here). */
static int is_floor_milli(unsigned long q, unsigned long a, unsigned long b)
{
  return q * b <= a * 1000UL && a * 1000UL < (q + 1) * b;
}

static void check_bus_error_decode(void)
{
  struct wh_pmu_bus_error e;
  /* VALID, CAUSE 1 (refill for committed stores), LINE = address 0x8000_1240 */
  wh_pmu_bus_error_decode(0x80001245UL, &e);
  WH_CHECK(40, e.valid == 1 && e.overflow == 0 && e.cause == 1);
  WH_CHECK(41, e.channel == WH_PMU_AXI_CHANNEL_R && e.axi_id == -1);
  WH_CHECK(42, e.line_addr == 0x80001240UL && e.raw == 0x80001245UL);
  /* VALID, OVERFLOW, CAUSE 5 (write response, no write outstanding), ID 5 */
  wh_pmu_bus_error_decode(0x157UL, &e);
  WH_CHECK(43, e.valid == 1 && e.overflow == 1 && e.cause == 5);
  WH_CHECK(44, e.channel == WH_PMU_AXI_CHANNEL_B && e.axi_id == 5 && e.line_addr == 0);
  /* VALID, CAUSE 3 (RLAST early), ID 11 */
  wh_pmu_bus_error_decode(0x2CDUL, &e);
  WH_CHECK(45, e.valid == 1 && e.overflow == 0 && e.cause == 3);
  WH_CHECK(46, e.channel == WH_PMU_AXI_CHANNEL_R && e.axi_id == 11);
  /* VALID, CAUSE 6 (write response before the last data beat), ID 0 */
  wh_pmu_bus_error_decode(0x19UL, &e);
  WH_CHECK(47, e.valid == 1 && e.cause == 6 && e.channel == WH_PMU_AXI_CHANNEL_B);
  WH_CHECK(48, e.axi_id == 0);
  /* VALID, CAUSE 0 (write-back of a dirty line), LINE = address 0xFF_FFFF_FFC0 */
  wh_pmu_bus_error_decode(0xFFFFFFFFC1UL, &e);
  WH_CHECK(49, e.valid == 1 && e.cause == 0 && e.channel == WH_PMU_AXI_CHANNEL_B);
  WH_CHECK(50, e.axi_id == -1 && e.line_addr == 0xFFFFFFFFC0UL);
  wh_pmu_bus_error_decode(0, &e);
  WH_CHECK(51, e.valid == 0 && e.overflow == 0);
  /* No bus error in this program: the record is empty, and the take leaves it so. */
  WH_CHECK(52, wh_pmu_bus_error_take(&e) == 0 && e.raw == 0);
  WH_CHECK(53, WH_CSR_READ(WH_CSR_MWHBUSERR) == 0);
}

int main(void)
{
  static const struct wh_pmu_set set_region = {
      8,
      {WH_EVENT_CYCLES, WH_EVENT_INSNS_RETIRED, WH_EVENT_TOPDOWN_RETIRING,
       WH_EVENT_TOPDOWN_BAD_SPECULATION, WH_EVENT_TOPDOWN_FRONTEND_BOUND,
       WH_EVENT_TOPDOWN_MEMORY_BOUND, WH_EVENT_TOPDOWN_CORE_BOUND, WH_EVENT_TOPDOWN_SLOTS}};
  static const struct wh_pmu_set set_modes = {
      3,
      {WH_EVENT_INSNS_RETIRED, WH_EVENT_INSNS_RETIRED | WH_MHPMEVENT_MINH,
       WH_EVENT_INSNS_RETIRED | WH_MHPMEVENT_SINH | WH_MHPMEVENT_UINH}};
  unsigned long v[WH_PMU_COUNTERS];
  unsigned long again[WH_PMU_COUNTERS];
  struct wh_pmu_cpi_stack cpi;
  unsigned long mask = wh_pmu_mask(&set_region);

  for (int i = 0; i < WORK_ELEMENTS; i++) {
    work_data[i] = i * 37 - 1000;
  }

  /* Programmed: selectors written, counters zero and stopped. */
  WH_CHECK(1, mask == WH_MCOUNTINHIBIT_HPM_ALL);
  wh_pmu_program(&set_region);
  WH_CHECK(2, (WH_CSR_READ(WH_CSR_MCOUNTINHIBIT) & mask) == mask);
  WH_CHECK(3, WH_CSR_READ(WH_CSR_MHPMEVENT(3)) == WH_EVENT_CYCLES);
  WH_CHECK(4, WH_CSR_READ(WH_CSR_MHPMEVENT(10)) == WH_EVENT_TOPDOWN_SLOTS);
  wh_pmu_read(&set_region, v);
  for (int i = 0; i < WH_PMU_COUNTERS; i++) {
    WH_CHECK(5, v[i] == 0);
  }

  /* A region: started, the work, stopped; stopped counters hold their values. */
  wh_pmu_start(&set_region);
  WH_CHECK(6, (WH_CSR_READ(WH_CSR_MCOUNTINHIBIT) & mask) == 0);
  work_result = work();
  wh_pmu_stop(&set_region);
  wh_pmu_read(&set_region, v);
  wh_pmu_read(&set_region, again);
  for (int i = 0; i < WH_PMU_COUNTERS; i++) {
    WH_CHECK(7, v[i] == again[i]);
  }
  WH_CHECK(8, (WH_CSR_READ(WH_CSR_MCOUNTINHIBIT) & mask) == mask);
  WH_CHECK(9, v[R_CYCLES] > 0 && v[R_INSNS] > WORK_PASSES * WORK_ELEMENTS);

  /* CPI stack of the region, each result against its definition. */
  WH_CHECK(10, wh_pmu_cpi_stack(&v[R_CLASSES], v[R_CYCLES], v[R_INSNS], &cpi) == WH_PMU_CPI_OK);
  unsigned long classes = 0;
  unsigned long per_mille = 0;
  for (int c = 0; c < WH_TOPDOWN_CLASSES; c++) {
    classes += v[R_CLASSES + c];
    per_mille += cpi.per_mille[c];
  }
  WH_CHECK(11, cpi.slots == classes && classes > 0);
  for (int c = 0; c < WH_TOPDOWN_CLASSES; c++) {
    WH_CHECK(12 + c, is_floor_milli(cpi.per_mille[c], v[R_CLASSES + c], cpi.slots));
  }
  WH_CHECK(17, per_mille >= 1000 - (WH_TOPDOWN_CLASSES - 1) && per_mille <= 1000);
  WH_CHECK(18, is_floor_milli(cpi.cpi_milli, v[R_CYCLES], v[R_INSNS]));
  WH_CHECK(19, classes <= v[R_SLOTS] + ROB_ENTRIES_MAX && v[R_SLOTS] <= classes + ROB_ENTRIES_MAX);
  /* The retiring class counts retired instructions. */
  WH_CHECK(20, v[R_CLASSES + WH_TOPDOWN_RETIRING] > WORK_PASSES * WORK_ELEMENTS);
  /* Empty and out-of-range inputs */
  unsigned long zero[WH_TOPDOWN_CLASSES] = {0, 0, 0, 0, 0};
  WH_CHECK(21, wh_pmu_cpi_stack(zero, 10, 0, &cpi) == WH_PMU_CPI_EMPTY && cpi.slots == 0);
  WH_CHECK(22, cpi.cpi_milli == 0 && cpi.per_mille[0] == 0);
  WH_CHECK(23, wh_pmu_cpi_stack(zero, WH_PMU_EXACT_LIMIT + 1, 5, &cpi) == WH_PMU_CPI_RANGE);
  zero[4] = WH_PMU_EXACT_LIMIT;
  zero[3] = 1;
  WH_CHECK(24, wh_pmu_cpi_stack(zero, 10, 5, &cpi) == WH_PMU_CPI_RANGE);

  /* Mode inhibits, on counters 3 to 5; counters 6 to 10 keep the region's values. */
  wh_pmu_program(&set_modes);
  WH_CHECK(25, WH_CSR_READ(WH_CSR_MHPMEVENT(4)) == (WH_EVENT_INSNS_RETIRED | WH_MHPMEVENT_MINH));
  WH_CHECK(26, WH_CSR_READ(WH_CSR_MHPMEVENT(6)) == WH_EVENT_TOPDOWN_BAD_SPECULATION);
  WH_CHECK(27, WH_CSR_READ(WH_CSR_MHPMCOUNTER(10)) == v[R_SLOTS]);
  wh_pmu_start(&set_modes);
  work_result = work();
  wh_pmu_stop(&set_modes);
  WH_CHECK(28, WH_CSR_READ(WH_CSR_MHPMCOUNTER(6)) == v[3]);
  wh_pmu_read(&set_modes, again);
  WH_CHECK(29, again[0] > WORK_PASSES * WORK_ELEMENTS);
  WH_CHECK(30, again[1] == 0);
  WH_CHECK(31, again[2] == again[0]);
  WH_CHECK(32, (WH_CSR_READ(WH_CSR_MCOUNTINHIBIT) & WH_MCOUNTINHIBIT_HPM_ALL) ==
                   WH_MCOUNTINHIBIT_HPM_ALL);

  check_bus_error_decode();
  return 0;
}
