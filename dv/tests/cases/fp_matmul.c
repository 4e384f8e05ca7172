/*
 * FP kernel: 16x16 single-precision matrix multiply, C = A * B, done four times
 * (3 KiB of data, L1-resident), the inner product as a dependent chain of fused
 * multiply-adds (FMADD.S, which GCC forms from a * b + acc). A[i][k] = (i - 7) + 2k and
 * B[k][j] = 3k + (1 - j) are small integers, so every product and partial sum is an
 * integer below 2^24 and exact in binary32 in any order: C[i][j] has the closed form of
 * the integer kernel (matmul.c), 3 a S1 + 16 a b + 6 S2 + 2 b S1 with a = i - 7,
 * b = 1 - j, S1 = 120, S2 = 1240, which is the check (converted with FCVT.W.S, and
 * compared bit for bit against FCVT.S.W of the closed form).
 * The measured region is the four multiplies (wh_perf marks); crt0.S (WH_FP) selects
 * the FP events on mhpmcounter8..10, and wh_perf_fp tells the bench that the region
 * issues and retires FP instructions (FP pairs are not guaranteed: the compiler
 * chooses the code). With GCC's code (an FMADD.S on the accumulator after two FLW) every
 * FMADD.S is an FMA tail candidate of the one before, and the detector refuses each by
 * the decode chapter's rule 7 (the R4 head takes the entry's three source fields, the
 * tail's two loaded operands would need two more), so the kernel forms no FP pair.
 */
#include "wh_test.h"

#define DIM 16
#define MATMUL_PASSES 4
#define SUM_K 120
#define SUM_K2 1240

volatile unsigned long wh_perf_fp = 1;

static float mat_a[DIM][DIM];
static float mat_b[DIM][DIM];
static float mat_c[DIM][DIM];

static void fmatmul(void)
{
  for (int i = 0; i < DIM; i++) {
    for (int j = 0; j < DIM; j++) {
      float acc = 0.0f;
      for (int k = 0; k < DIM; k++) {
        acc = mat_a[i][k] * mat_b[k][j] + acc;
      }
      mat_c[i][j] = acc;
    }
  }
}

static unsigned int float_bits(float f)
{
  unsigned int u;
  __builtin_memcpy(&u, &f, sizeof(u));
  return u;
}

int main(void)
{
  wh_perf_counters_start();
  for (int i = 0; i < DIM; i++) {
    for (int k = 0; k < DIM; k++) {
      mat_a[i][k] = (float)((i - 7) + 2 * k);
      mat_b[i][k] = (float)(3 * i + (1 - k));
    }
  }

  wh_perf_mark(0);
  for (int r = 0; r < MATMUL_PASSES; r++) {
    __asm__ volatile("" ::: "memory");
    fmatmul();
  }
  wh_perf_mark(1);

  for (int i = 0; i < DIM; i++) {
    for (int j = 0; j < DIM; j++) {
      int a = i - 7;
      int b = 1 - j;
      int expect = 3 * a * SUM_K + DIM * a * b + 6 * SUM_K2 + 2 * b * SUM_K;
      WH_CHECK(1 + i * DIM + j, (int)mat_c[i][j] == expect);
      WH_CHECK(0x1000 + i * DIM + j, float_bits(mat_c[i][j]) == float_bits((float)expect));
    }
  }
  wh_perf_counters_stop();
  return 0;
}
