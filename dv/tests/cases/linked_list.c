/*
 * Integer kernel: linked-list walk. 512 nodes of 16 bytes (8 KiB, plus a
 * 1 KiB order array; L1-resident) are linked in a fixed-seed random order
 * (Fisher-Yates shuffle with a linear congruential generator); node i holds
 * the value i. The measured region walks the list 8 times, summing values.
 * Checks per walk: 512 nodes reached before the null link, and the sum is
 * 511 * 512 / 2 (each value exactly once); a walk longer than 512 fails.
 */
#include "wh_test.h"

#define LIST_NODES 512
#define LIST_PASSES 8
#define LCG_SEED 777u

struct node {
  struct node *next;
  long value;
};

static struct node nodes[LIST_NODES];
static unsigned short order[LIST_NODES];
static long pass_sum[LIST_PASSES];
static long pass_count[LIST_PASSES];
static unsigned int lcg_state;

static unsigned int lcg_next(void)
{
  lcg_state = lcg_state * 1664525u + 1013904223u;
  return lcg_state;
}

int main(void)
{
  wh_perf_counters_start();
  lcg_state = LCG_SEED;
  for (int i = 0; i < LIST_NODES; i++) {
    order[i] = (unsigned short)i;
    nodes[i].value = i;
  }
  for (int i = LIST_NODES - 1; i > 0; i--) {
    unsigned int j = (lcg_next() >> 8) % (unsigned int)(i + 1);
    unsigned short t = order[i];
    order[i] = order[j];
    order[j] = t;
  }
  for (int k = 0; k < LIST_NODES - 1; k++) {
    nodes[order[k]].next = &nodes[order[k + 1]];
  }
  nodes[order[LIST_NODES - 1]].next = 0;
  struct node *head = &nodes[order[0]];

  wh_perf_mark(0);
  for (int r = 0; r < LIST_PASSES; r++) {
    __asm__ volatile("" ::: "memory");
    long sum = 0;
    long count = 0;
    for (struct node *p = head; p != 0 && count <= LIST_NODES; p = p->next) {
      sum += p->value;
      count++;
    }
    pass_sum[r] = sum;
    pass_count[r] = count;
  }
  wh_perf_mark(1);

  for (int r = 0; r < LIST_PASSES; r++) {
    WH_CHECK(1 + 2 * r, pass_count[r] == LIST_NODES);
    WH_CHECK(2 + 2 * r, pass_sum[r] == (long)LIST_NODES * (LIST_NODES - 1) / 2);
  }
  wh_perf_counters_stop();
  return 0;
}
