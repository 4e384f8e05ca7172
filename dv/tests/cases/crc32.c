/*
 * Integer kernel: table-driven CRC-32 (reflected, polynomial 0xEDB88320,
 * initial value and final xor all ones) over a 1 KiB buffer, four times.
 * Data: 1 KiB buffer + 1 KiB table, L1-resident.
 * Checks: the CRC of "123456789" is the standard check value 0xCBF43926;
 * every table-driven CRC of the buffer equals a bit-serial CRC of it (an
 * independent implementation, run before the measured region).
 */
#include "wh_test.h"

#define CRC_BUF_BYTES 1024
#define CRC_PASSES 4
#define CRC_POLY 0xEDB88320u
#define CRC_CHECK_VALUE 0xCBF43926u
#define LCG_SEED 2024u

static unsigned int table[256];
static unsigned char buf[CRC_BUF_BYTES];
static unsigned int result[CRC_PASSES];
static unsigned int lcg_state;

static unsigned int lcg_next(void)
{
  lcg_state = lcg_state * 1664525u + 1013904223u;
  return lcg_state;
}

static unsigned int crc_bitwise(const unsigned char *p, unsigned long n)
{
  unsigned int c = 0xFFFFFFFFu;
  while (n--) {
    c ^= *p++;
    for (int k = 0; k < 8; k++) {
      c = (c >> 1) ^ (CRC_POLY & (0u - (c & 1u)));
    }
  }
  return ~c;
}

static unsigned int crc_table(const unsigned char *p, unsigned long n)
{
  unsigned int c = 0xFFFFFFFFu;
  while (n--) {
    c = table[(c ^ *p++) & 0xFFu] ^ (c >> 8);
  }
  return ~c;
}

int main(void)
{
  static const unsigned char check_msg[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  wh_perf_counters_start();
  for (unsigned int i = 0; i < 256; i++) {
    unsigned int c = i;
    for (int k = 0; k < 8; k++) {
      c = (c >> 1) ^ (CRC_POLY & (0u - (c & 1u)));
    }
    table[i] = c;
  }
  lcg_state = LCG_SEED;
  for (int i = 0; i < CRC_BUF_BYTES; i++) {
    buf[i] = (unsigned char)(lcg_next() >> 24);
  }
  WH_CHECK(1, crc_table(check_msg, sizeof(check_msg)) == CRC_CHECK_VALUE);
  WH_CHECK(2, crc_bitwise(check_msg, sizeof(check_msg)) == CRC_CHECK_VALUE);
  unsigned int reference = crc_bitwise(buf, CRC_BUF_BYTES);

  wh_perf_mark(0);
  for (int r = 0; r < CRC_PASSES; r++) {
    /* Keeps the compiler from merging the identical calls. */
    __asm__ volatile("" ::: "memory");
    result[r] = crc_table(buf, CRC_BUF_BYTES);
  }
  wh_perf_mark(1);

  for (int r = 0; r < CRC_PASSES; r++) {
    WH_CHECK(3 + r, result[r] == reference);
  }
  wh_perf_counters_stop();
  return 0;
}
