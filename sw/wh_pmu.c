/*
 * wh_pmu.c: the performance-monitor and bus-error driver of wh_pmu.h (freestanding: no
 * C library, no helper of libgcc; the divisions are RV64M divu instructions).
 */
#include "wh_pmu.h"

/* The counter CSR numbers are instruction immediates, so a counter chosen at run time is
 * reached through a switch over the eight counters. */
#define WH_PMU_CASE_READ(n) \
  case (n) - WH_PMU_FIRST_COUNTER: \
    return WH_CSR_READ(WH_CSR_MHPMCOUNTER(n))
#define WH_PMU_CASE_WRITE(n) \
  case (n) - WH_PMU_FIRST_COUNTER: \
    WH_CSR_WRITE(WH_CSR_MHPMEVENT(n), selector); \
    WH_CSR_WRITE(WH_CSR_MHPMCOUNTER(n), 0); \
    break

static unsigned long wh_pmu_counter_read(unsigned int i)
{
  switch (i) {
    WH_PMU_CASE_READ(3);
    WH_PMU_CASE_READ(4);
    WH_PMU_CASE_READ(5);
    WH_PMU_CASE_READ(6);
    WH_PMU_CASE_READ(7);
    WH_PMU_CASE_READ(8);
    WH_PMU_CASE_READ(9);
    WH_PMU_CASE_READ(10);
    default:
      return 0;
  }
}

/* Writes the selector of counter i and zeroes the counter. */
static void wh_pmu_counter_setup(unsigned int i, unsigned long selector)
{
  switch (i) {
    WH_PMU_CASE_WRITE(3);
    WH_PMU_CASE_WRITE(4);
    WH_PMU_CASE_WRITE(5);
    WH_PMU_CASE_WRITE(6);
    WH_PMU_CASE_WRITE(7);
    WH_PMU_CASE_WRITE(8);
    WH_PMU_CASE_WRITE(9);
    WH_PMU_CASE_WRITE(10);
    default:
      break;
  }
}

static unsigned int wh_pmu_count(const struct wh_pmu_set *set)
{
  return set->count < WH_PMU_COUNTERS ? set->count : WH_PMU_COUNTERS;
}

unsigned long wh_pmu_mask(const struct wh_pmu_set *set)
{
  unsigned long mask = 0;
  for (unsigned int i = 0; i < wh_pmu_count(set); i++) {
    mask |= WH_MCOUNTINHIBIT_HPM(WH_PMU_FIRST_COUNTER + i);
  }
  return mask;
}

void wh_pmu_program(const struct wh_pmu_set *set)
{
  WH_CSR_SET(WH_CSR_MCOUNTINHIBIT, wh_pmu_mask(set));
  for (unsigned int i = 0; i < wh_pmu_count(set); i++) {
    wh_pmu_counter_setup(i, set->selector[i] & WH_MHPMEVENT_WRITE_MASK & ~WH_MHPMEVENT_OF);
  }
}

void wh_pmu_start(const struct wh_pmu_set *set)
{
  WH_CSR_CLEAR(WH_CSR_MCOUNTINHIBIT, wh_pmu_mask(set));
}

void wh_pmu_stop(const struct wh_pmu_set *set)
{
  WH_CSR_SET(WH_CSR_MCOUNTINHIBIT, wh_pmu_mask(set));
}

void wh_pmu_read(const struct wh_pmu_set *set, unsigned long *values)
{
  for (unsigned int i = 0; i < wh_pmu_count(set); i++) {
    values[i] = wh_pmu_counter_read(i);
  }
}

int wh_pmu_cpi_stack(const unsigned long classes[WH_TOPDOWN_CLASSES], unsigned long cycles,
                     unsigned long insns, struct wh_pmu_cpi_stack *out)
{
  unsigned long slots = 0;
  int result = WH_PMU_CPI_OK;
  out->slots = 0;
  out->cpi_milli = 0;
  for (int c = 0; c < WH_TOPDOWN_CLASSES; c++) {
    out->per_mille[c] = 0;
  }
  /* Each class at most WH_PMU_EXACT_LIMIT, and so is their sum, so that 1000 x any of
   * them is exact in 64 bits. */
  if (cycles > WH_PMU_EXACT_LIMIT) {
    return WH_PMU_CPI_RANGE;
  }
  for (int c = 0; c < WH_TOPDOWN_CLASSES; c++) {
    if (classes[c] > WH_PMU_EXACT_LIMIT - slots) {
      return WH_PMU_CPI_RANGE;
    }
    slots += classes[c];
  }
  out->slots = slots;
  if (slots == 0) {
    result = WH_PMU_CPI_EMPTY;
  } else {
    for (int c = 0; c < WH_TOPDOWN_CLASSES; c++) {
      out->per_mille[c] = classes[c] * 1000UL / slots;
    }
  }
  if (insns == 0) {
    result = WH_PMU_CPI_EMPTY;
  } else {
    out->cpi_milli = cycles * 1000UL / insns;
  }
  return result;
}

void wh_pmu_bus_error_decode(unsigned long value, struct wh_pmu_bus_error *e)
{
  unsigned int cause;
  cause = (unsigned int)((value & WH_MWHBUSERR_CAUSE_MASK) >> WH_MWHBUSERR_CAUSE_SHIFT);
  e->raw = value;
  e->valid = (value & WH_MWHBUSERR_VALID) != 0;
  e->overflow = (value & WH_MWHBUSERR_OVERFLOW) != 0;
  e->cause = cause;
  /* A write-back's error comes with its write response; a refill's, and every read
   * protocol violation, with read data. */
  if (cause == WH_MWHBUSERR_CAUSE_WRITEBACK || cause == WH_MWHBUSERR_CAUSE_WRITE_ID_UNKNOWN ||
      cause == WH_MWHBUSERR_CAUSE_BRESP_EARLY) {
    e->channel = WH_PMU_AXI_CHANNEL_B;
  } else {
    e->channel = WH_PMU_AXI_CHANNEL_R;
  }
  if (cause == WH_MWHBUSERR_CAUSE_WRITEBACK || cause == WH_MWHBUSERR_CAUSE_STORE_REFILL) {
    e->axi_id = -1;
    e->line_addr = value & WH_MWHBUSERR_LINE_MASK;
  } else {
    e->axi_id = (int)((value & WH_MWHBUSERR_AXI_ID_MASK) >> WH_MWHBUSERR_AXI_ID_SHIFT);
    e->line_addr = 0;
  }
}

unsigned int wh_pmu_bus_error_take(struct wh_pmu_bus_error *e)
{
  unsigned long value;
  __asm__ volatile("csrrw %0, %1, x0" : "=r"(value) : "i"(WH_CSR_MWHBUSERR) : "memory");
  wh_pmu_bus_error_decode(value, e);
  return e->valid;
}
