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
 */
#ifndef WH_TEST_H
#define WH_TEST_H

#define WH_FINISHER_ADDR 0x00100000
#define WH_FINISHER_PASS 0x5555
#define WH_FINISHER_FAIL 0x3333
#define WH_UART_ADDR 0x10000000
#define WH_TRAP_FAIL_BASE 0xF000

/* Custom machine control CSR of the core (not present on QEMU). */
#define WH_CSR_MWHCTL 0x7C0

#ifndef __ASSEMBLER__

void wh_exit(long code) __attribute__((noreturn));

/* Raw counter values around a measured region: mcycle, minstret at the start
 * (slots 0, 1) and at the end (slots 2, 3). Stored without arithmetic so that
 * only the counter reads themselves differ between the core and QEMU. */
extern volatile unsigned long wh_perf[4];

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

static inline void wh_perf_mark(int slot)
{
  unsigned long cycles;
  unsigned long insns;
  __asm__ volatile("csrr %0, mcycle" : "=r"(cycles));
  __asm__ volatile("csrr %0, minstret" : "=r"(insns));
  wh_perf[2 * slot] = cycles;
  wh_perf[2 * slot + 1] = insns;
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

/* Pass: end the test with code 0. */
.macro WH_PASS
  li a0, 0
  j wh_exit
.endm

/* Store mcycle and minstret into wh_perf slot (0 = start, 1 = end). */
.macro WH_PERF_MARK slot
  csrr t5, mcycle
  csrr t6, minstret
  la t4, wh_perf
  sd t5, (16 * \slot)(t4)
  sd t6, (16 * \slot + 8)(t4)
.endm

#endif /* __ASSEMBLER__ */
#endif /* WH_TEST_H */
