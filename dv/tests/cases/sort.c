/*
 * Integer kernel: insertion sort of 256 signed 32-bit integers (1 KiB of
 * data, L1-resident). Input from a fixed-seed linear congruential generator
 * (the Numerical Recipes constants), with negative and positive values.
 * Checks: the result is in non-decreasing order and is a permutation of the
 * input (equal element sum, sum of squares and xor). The sort is the measured
 * region between the two wh_perf marks.
 */
#include "wh_test.h"

#define SORT_N 256
#define LCG_SEED 12345u

static int data[SORT_N];
static unsigned int lcg_state;

static unsigned int lcg_next(void)
{
  lcg_state = lcg_state * 1664525u + 1013904223u;
  return lcg_state;
}

static void insertion_sort(int *v, int n)
{
  for (int i = 1; i < n; i++) {
    int key = v[i];
    int j = i - 1;
    while (j >= 0 && v[j] > key) {
      v[j + 1] = v[j];
      j--;
    }
    v[j + 1] = key;
  }
}

int main(void)
{
  wh_perf_counters_start();
  long sum_in = 0;
  long squares_in = 0;
  unsigned int xor_in = 0;
  lcg_state = LCG_SEED;
  for (int i = 0; i < SORT_N; i++) {
    int v = (int)(lcg_next() >> 8) - (1 << 23);
    data[i] = v;
    sum_in += v;
    squares_in += (long)v * v;
    xor_in ^= (unsigned int)v;
  }

  wh_perf_mark(0);
  insertion_sort(data, SORT_N);
  wh_perf_mark(1);

  long sum_out = 0;
  long squares_out = 0;
  unsigned int xor_out = 0;
  for (int i = 0; i < SORT_N; i++) {
    if (i > 0) {
      WH_CHECK(1, data[i - 1] <= data[i]);
    }
    sum_out += data[i];
    squares_out += (long)data[i] * data[i];
    xor_out ^= (unsigned int)data[i];
  }
  WH_CHECK(2, sum_out == sum_in);
  WH_CHECK(3, squares_out == squares_in);
  WH_CHECK(4, xor_out == xor_in);
  wh_perf_counters_stop();
  return 0;
}
