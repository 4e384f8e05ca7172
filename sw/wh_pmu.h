/*
 * wh_pmu.h: a small freestanding driver for the performance monitor of wh_core (no C
 * library; registers chapter, "Counters", "Counter overflow", "Event numbers" and
 * "Top-down slots") and for the bus-error record mwhbuserr ("Custom registers").
 *   - A set of up to 8 events is programmed on mhpmcounter3.. (selector i on
 *     mhpmcounter(3 + i)), each with its mode inhibits; the set is started and stopped
 *     through mcountinhibit and read.
 *   - A top-down CPI stack is computed from the five slot classes (events 81 to 85) in
 *     integer arithmetic: each class in slots per 1,000 slots, and cycles per
 *     instruction in thousandths, both rounded down.
 *   - A bus-error record is read and cleared in one instruction and decoded (cause, AXI
 *     channel, AXI ID or line address).
 * Every function that touches a CSR needs M-mode (or debug mode); the arithmetic and the
 * decode run in any mode. Build: wh_pmu.c with -I sw (see sw/README.rst).
 */
#ifndef WH_PMU_H
#define WH_PMU_H

#include "wh_core_regs.h"

#ifndef __ASSEMBLER__

/* An event set: count counters from mhpmcounter3 on; selector[i] is the mhpmevent value
 * of mhpmcounter(3 + i): an event number (WH_EVENT_*) ORed with the mode inhibits
 * WH_MHPMEVENT_MINH, _SINH, _UINH. The OF bit of a selector is not written. */
struct wh_pmu_set {
  unsigned int count;
  unsigned long selector[WH_PMU_COUNTERS];
};

/* Top-down CPI stack of a region (see wh_pmu_cpi_stack). */
struct wh_pmu_cpi_stack {
  unsigned long slots;                          /* the five classes added up */
  unsigned long per_mille[WH_TOPDOWN_CLASSES];  /* class slots per 1,000 slots */
  unsigned long cpi_milli;                      /* 1,000 x cycles / instructions */
};

/* Results of wh_pmu_cpi_stack */
#define WH_PMU_CPI_OK 0
#define WH_PMU_CPI_EMPTY 1   /* no slot or no instruction counted: those fields are 0 */
#define WH_PMU_CPI_RANGE 2   /* a count above WH_PMU_EXACT_LIMIT: no field is computed */
/* Largest count for which 1,000 x count fits in 64 bits (the results are exact) */
#define WH_PMU_EXACT_LIMIT (0xFFFFFFFFFFFFFFFFUL / 1000UL)

/* AXI channel of a bus error: read data (R) or write response (B) */
#define WH_PMU_AXI_CHANNEL_R 0
#define WH_PMU_AXI_CHANNEL_B 1

/* A decoded mwhbuserr value. */
struct wh_pmu_bus_error {
  unsigned long raw;        /* the register value read */
  unsigned int valid;       /* VALID: an error is recorded (the fields below hold it) */
  unsigned int overflow;    /* OVERFLOW: a further error was not recorded */
  unsigned int cause;       /* CAUSE: WH_MWHBUSERR_CAUSE_* */
  unsigned int channel;     /* WH_PMU_AXI_CHANNEL_R or _B, from the cause */
  int axi_id;               /* causes 2 to 6: the response's AXI ID; causes 0 and 1: -1 */
  unsigned long line_addr;  /* causes 0 and 1: physical address of the line; else 0 */
};

/* Bits of mcountinhibit (and of scountovf) of the set's counters. Any mode. */
unsigned long wh_pmu_mask(const struct wh_pmu_set *set);

/* Stops the set's counters (sets their mcountinhibit bits), writes their selectors with
 * OF clear (which also re-arms the overflow interrupt) and zeroes them; they stay
 * stopped until wh_pmu_start. Counters outside the set are left alone. M-mode. */
void wh_pmu_program(const struct wh_pmu_set *set);

/* Starts the set's counters (clears their mcountinhibit bits). M-mode. */
void wh_pmu_start(const struct wh_pmu_set *set);

/* Stops the set's counters (sets their mcountinhibit bits). M-mode. */
void wh_pmu_stop(const struct wh_pmu_set *set);

/* Reads the set's counters into values[0 .. count - 1]. M-mode (S or U-mode would need
 * the hpmcounter aliases and the counter-enable bits). */
void wh_pmu_read(const struct wh_pmu_set *set, unsigned long *values);

/* Top-down CPI stack from the slot counts of a region: classes[c] is the count of event
 * WH_TOPDOWN_EVENT(c) (81 to 85: retiring, bad speculation, front-end bound, memory
 * bound, core bound), cycles and insns the region's cycles and retired instructions.
 * out->slots = the sum of the classes; out->per_mille[c] = floor(1000 x classes[c] /
 * slots); out->cpi_milli = floor(1000 x cycles / insns). Returns WH_PMU_CPI_OK,
 * WH_PMU_CPI_EMPTY (slots or insns 0: the fields that would divide by it are 0) or
 * WH_PMU_CPI_RANGE (a count above WH_PMU_EXACT_LIMIT). Integer only; any mode. */
int wh_pmu_cpi_stack(const unsigned long classes[WH_TOPDOWN_CLASSES], unsigned long cycles,
                     unsigned long insns, struct wh_pmu_cpi_stack *out);

/* Decodes an mwhbuserr value into e. Any mode (no CSR access). */
void wh_pmu_bus_error_decode(unsigned long value, struct wh_pmu_bus_error *e);

/* Reads mwhbuserr and clears it in the same instruction (csrrw with x0, so no error is
 * lost between the read and the clear; mip.MBEIP falls with VALID), then decodes the
 * value read into e. Returns e->valid. For the handler of the bus-error interrupt
 * (mcause WH_MCAUSE_INTERRUPT | WH_IRQ_MBEI), or to poll. M-mode. */
unsigned int wh_pmu_bus_error_take(struct wh_pmu_bus_error *e);

#endif /* __ASSEMBLER__ */
#endif /* WH_PMU_H */
