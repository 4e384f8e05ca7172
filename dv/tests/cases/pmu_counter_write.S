/*
 * Counters written by CSR instructions. A counter that counts retired
 * instructions is modified as a side effect of instruction execution, so a CSR
 * instruction that writes it writes instead of incrementing it, and the value
 * written by one instruction is the value the next one reads (Unprivileged
 * ISA, chapter "CSR Instructions"); the registers chapter, "Counters": the
 * instruction that writes such a counter is not counted by it, and is counted
 * by every other counter of retirements. Counters: minstret, and
 * mhpmcounter3..10 selecting event 2 (instructions retired: 3, 5, 7, 9) or 81
 * (top-down retiring slots, one slot per retired instruction: 4, 6, 8, 10).
 * For each counter C:
 *   - li x5, 0; csrw C, x5; csrr x6, C: x6 = 0;
 *   - the same with a non-zero value V: V;
 *   - csrw C, x5 and three nops before the read: V + 3;
 *   - csrrw, csrrs and csrrc with a non-zero mask and csrrwi write C: the next
 *     read gives the value written (csrrs and csrrc modify the value they read,
 *     which is the last written one).
 * Then three counters written back to back read 2 each: each counts the two
 * writes or reads of other counters between its own write and its read.
 * The same for mhpmcounter3..10 selecting event 67 (flushes at commit): every
 * CSR instruction is serializing and flushed after it retires, and the writer's
 * flush is not counted by the counter it writes, so the next instruction reads
 * the value written (the three nops add nothing there); then for k = 0 to 7
 * the value 1000 k written and read back with k addi after each read; then
 * three counters written back to back read 2 each: each counts the flushes of
 * the two CSR instructions between its own write and its read.
 * No mcountinhibit bit is set and nothing runs in debug mode.
 */
#include "wh_test.h"

#define VALUE 0x123456789

/* The write cases of one counter (uses x5, x6, x7); step: what three nops add. */
.macro CHECK_WRITE csr, step=3
  li x5, 0
  csrw \csr, x5
  csrr x6, \csr
  WH_EXPECT x6, 0

  li x5, VALUE
  csrw \csr, x5
  csrr x6, \csr
  WH_EXPECT x6, VALUE

  csrw \csr, x5
  nop
  nop
  nop
  csrr x6, \csr
  WH_EXPECT x6, VALUE + \step

  li x5, 0x42
  csrrw x7, \csr, x5
  csrr x6, \csr
  WH_EXPECT x6, 0x42

  li x7, 0x1000
  csrw \csr, zero
  csrs \csr, x7
  csrr x6, \csr
  WH_EXPECT x6, 0x1000

  li x5, VALUE
  li x7, 1
  csrw \csr, x5
  csrc \csr, x7
  csrr x6, \csr
  WH_EXPECT x6, VALUE - 1

  csrwi \csr, 5
  csrr x6, \csr
  WH_EXPECT x6, 5
.endm

  .text
  .globl main
main:
  csrw mcountinhibit, zero
  li t0, WH_EVENT_INSNS_RETIRED
  csrw mhpmevent3, t0
  csrw mhpmevent5, t0
  csrw mhpmevent7, t0
  csrw mhpmevent9, t0
  li t0, WH_EVENT_TOPDOWN_RETIRING
  csrw mhpmevent4, t0
  csrw mhpmevent6, t0
  csrw mhpmevent8, t0
  csrw mhpmevent10, t0

  CHECK_WRITE minstret
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  CHECK_WRITE mhpmcounter\n
  .endr

  # The writer of one counter is counted by the others.
  csrw mhpmcounter3, zero
  csrw mhpmcounter4, zero
  csrw minstret, zero
  csrr a1, mhpmcounter3
  csrr a2, mhpmcounter4
  csrr a3, minstret
  WH_EXPECT a1, 2
  WH_EXPECT a2, 2
  WH_EXPECT a3, 2

  # Event 67: the writer's flush at commit is not counted by the counter it writes.
  li t0, WH_EVENT_COMMIT_FLUSHES
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  csrw mhpmevent\n, t0
  .endr
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  CHECK_WRITE mhpmcounter\n, 0
  .endr

  .irp k, 0, 1, 2, 3, 4, 5, 6, 7
  li x5, 1000 * \k
  csrw mhpmcounter3, x5
  csrr x6, mhpmcounter3
  WH_EXPECT x6, 1000 * \k
  .rept \k
  addi x7, x7, 1
  .endr
  .endr

  csrw mhpmcounter3, zero
  csrw mhpmcounter4, zero
  csrw mhpmcounter5, zero
  csrr a1, mhpmcounter3
  csrr a2, mhpmcounter4
  csrr a3, mhpmcounter5
  WH_EXPECT a1, 2
  WH_EXPECT a2, 2
  WH_EXPECT a3, 2
  WH_PASS
