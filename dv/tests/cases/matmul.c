/*
 * Integer kernel: 16x16 matrix multiply of 32-bit integers, C = A * B, done
 * twice (3 KiB of data, L1-resident). A[i][k] = (i - 7) + 2k and
 * B[k][j] = 3k + (1 - j), so every element has a closed form, which is the
 * check: with a = i - 7, b = 1 - j, S1 = sum k = 120, S2 = sum k^2 = 1240,
 * C[i][j] = 3 a S1 + 16 a b + 6 S2 + 2 b S1.
 */
#include "wh_test.h"

#define DIM 16
#define MATMUL_PASSES 2
#define SUM_K 120
#define SUM_K2 1240

static int mat_a[DIM][DIM];
static int mat_b[DIM][DIM];
static int mat_c[DIM][DIM];

static void matmul(void)
{
  for (int i = 0; i < DIM; i++) {
    for (int j = 0; j < DIM; j++) {
      int acc = 0;
      for (int k = 0; k < DIM; k++) {
        acc += mat_a[i][k] * mat_b[k][j];
      }
      mat_c[i][j] = acc;
    }
  }
}

int main(void)
{
  wh_perf_counters_start();
  for (int i = 0; i < DIM; i++) {
    for (int k = 0; k < DIM; k++) {
      mat_a[i][k] = (i - 7) + 2 * k;
      mat_b[i][k] = 3 * i + (1 - k);
    }
  }

  wh_perf_mark(0);
  for (int r = 0; r < MATMUL_PASSES; r++) {
    __asm__ volatile("" ::: "memory");
    matmul();
  }
  wh_perf_mark(1);

  for (int i = 0; i < DIM; i++) {
    for (int j = 0; j < DIM; j++) {
      int a = i - 7;
      int b = 1 - j;
      int expect = 3 * a * SUM_K + DIM * a * b + 6 * SUM_K2 + 2 * b * SUM_K;
      WH_CHECK(1 + i * DIM + j, mat_c[i][j] == expect);
    }
  }
  wh_perf_counters_stop();
  return 0;
}
