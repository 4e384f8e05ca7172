/*
 * Store-set predictor: a histogram update through an index array with repeated
 * indices, hist[idx[i]] += 1. Each index is used by STSET_RUN consecutive
 * iterations, so the load of hist[] in iteration i + 1 reads the doubleword
 * that the store of iteration i writes (a store-to-load alias through memory).
 * The store's address goes through a multiply by a value the compiler cannot
 * see is one, so it is known several cycles after the next iteration's load
 * address: without a prediction the load issues first and the store's address
 * write finds it (an ordering violation, a refetch flush). Once the predictor
 * has learnt the pair (a load PC and a store PC), the load waits for the
 * store's address and forwards its data.
 * Measured region: STSET_ITERS iterations after STSET_WARMUP iterations of
 * warm-up. mhpmcounter3 counts ordering violations (event 37) and
 * mhpmcounter4 loads held by the store-set predictor (event 25); their values
 * at the start and the end of the region and the iteration count are stored
 * raw into wh_stset (the bench prints the violations per 1,000 iterations and
 * fails at 1 or more). QEMU runs the same program; its counters do not count
 * these events, and the program does not read them back.
 * Checks: every bin equals the number of iterations that used it, computed
 * from the index pattern (an independent formula).
 */
#include "wh_test.h"

#define STSET_BINS 32
#define STSET_RUN 4
#define STSET_WARMUP 512
#define STSET_ITERS 4096
#define STSET_TOTAL (STSET_WARMUP + STSET_ITERS)
#define EV_ORDER_VIOLATION 37
#define EV_LOAD_WAIT_STORE 25

/* Raw counter values: violations and holds at the start (0, 1) and at the end
 * (2, 3) of the measured region, and the region's iteration count (4). */
volatile unsigned long wh_stset[5];

static unsigned char idx[STSET_TOTAL];
static unsigned long hist[STSET_BINS];

static inline unsigned long read_hpm3(void)
{
  unsigned long v;
  __asm__ volatile("csrr %0, mhpmcounter3" : "=r"(v));
  return v;
}

static inline unsigned long read_hpm4(void)
{
  unsigned long v;
  __asm__ volatile("csrr %0, mhpmcounter4" : "=r"(v));
  return v;
}

/* The loop: load, add, store through the late address. */
static void update(unsigned long first, unsigned long n, unsigned long one)
{
  for (unsigned long i = first; i < first + n; i++) {
    unsigned long k = idx[i];
    unsigned long v = hist[k];
    hist[k * one] = v + 1;
  }
}

int main(void)
{
  unsigned long one = 1;

  /* Index pattern: runs of STSET_RUN equal indices, the run's index stepping by
   * 7 modulo STSET_BINS */
  for (unsigned long i = 0; i < STSET_TOTAL; i++) {
    idx[i] = (unsigned char)(((i / STSET_RUN) * 7) % STSET_BINS);
  }
  for (unsigned long b = 0; b < STSET_BINS; b++) {
    hist[b] = 0;
  }
  /* The compiler must not fold the multiply by one */
  __asm__ volatile("" : "+r"(one));

  __asm__ volatile("csrw mhpmevent3, %0" : : "r"((unsigned long)EV_ORDER_VIOLATION));
  __asm__ volatile("csrw mhpmevent4, %0" : : "r"((unsigned long)EV_LOAD_WAIT_STORE));
  __asm__ volatile("csrw mcountinhibit, zero");

  update(0, STSET_WARMUP, one);
  __asm__ volatile("fence" ::: "memory");
  wh_stset[0] = read_hpm3();
  wh_stset[1] = read_hpm4();
  update(STSET_WARMUP, STSET_ITERS, one);
  __asm__ volatile("fence" ::: "memory");
  wh_stset[2] = read_hpm3();
  wh_stset[3] = read_hpm4();
  wh_stset[4] = STSET_ITERS;

  /* Expected bins: run r uses bin (7 r) mod STSET_BINS for STSET_RUN
   * iterations; STSET_TOTAL / STSET_RUN runs in all */
  for (unsigned long b = 0; b < STSET_BINS; b++) {
    unsigned long expect = 0;
    for (unsigned long r = 0; r < STSET_TOTAL / STSET_RUN; r++) {
      if ((r * 7) % STSET_BINS == b) {
        expect += STSET_RUN;
      }
    }
    WH_CHECK(1 + (long)b, hist[b] == expect);
  }
  return 0;
}
