/*
 * Clearing mwhbuserr after a failed write-back (registers chapter, "Custom registers",
 * mwhbuserr: "a write whose bit 0 is 0 clears the whole register", for example
 * csrw mwhbuserr, x0 or csrrc with bit 0 set in the mask; "a write whose bit 0 is 1
 * changes nothing").
 * The bench answers every write to the 4 KiB at ERR_BASE with SLVERR and serves its
 * reads without error (+err_region0=80100000:1000:slverr_write), so a store there
 * completes into the D-cache and the write-back of its dirty line fails. Each round
 * dirties one more line of that range, has it written back, waits until mwhbuserr
 * reads VALID and checks the whole record: VALID, OVERFLOW 0, CAUSE 0 (write-back),
 * LINE the line's address bits 39:6, every other bit 0. Then a form of CSR write is
 * applied, and mwhbuserr must read 0 in every bit (a clearing form; mip.MBEIP is then 0
 * too), or the same record (a form whose written bit 0 is 1), later, with no new
 * error. Forms: csrw with x0 and with ~1 (bit 0 clear, every other bit set), csrrw with
 * x0 returning the record, csrwi 0, csrrc and csrrci with bit 0 set in the mask (with the
 * record returned), csrrc with every bit set; csrwi 1, csrs and csrsi, and csrrc with
 * every bit but bit 0 in the mask, none of which clears.
 * The first round's line leaves the D-cache by eviction: loads of 16 other lines of its
 * set (4 KiB apart, so of the same set at 2 and at 8 ways); the others by the clean of
 * fence.i. The failed lines are never read again: memory keeps their old bytes.
 * mie.MBEIE stays 0, so the record raises no interrupt. QEMU has no mwhbuserr and
 * cannot answer a write with an error: the program runs on the bench only.
 */
#include "wh_test.h"

#define ERR_BASE 0x80100000
#define SET_STRIDE 4096
#define EVICT_LINES 16
#define POLL_MAX 200000
#define PATTERN 0x5a5a0000c3c3

/* Store to line k of the error range (its dirty copy is in the D-cache after the
 * fence). Uses t1, t2. */
.macro DIRTY k
  li t1, ERR_BASE + 64 * \k
  li t2, PATTERN + \k
  sd t2, 8(t1)
  fence rw, rw
.endm

/* reg = the record of a failed write-back of line k of the error range: VALID, CAUSE 0,
 * LINE the line's address bits 39:6 */
.macro RECORD_OF reg, k
  li \reg, ((ERR_BASE + 64 * \k) & WH_MWHBUSERR_LINE_MASK) | WH_MWHBUSERR_VALID | (WH_MWHBUSERR_CAUSE_WRITEBACK << WH_MWHBUSERR_CAUSE_SHIFT)
.endm

/* Wait until mwhbuserr reads VALID (fail after POLL_MAX reads); s1 = the value read,
 * which must be the record of a failed write-back of line k. Uses t0, s2, s4. */
.macro WAIT_RECORD k
  li s2, POLL_MAX
.Lpoll\@:
  csrr s1, WH_CSR_MWHBUSERR
  andi t0, s1, WH_MWHBUSERR_VALID
  bnez t0, .Lseen\@
  addi s2, s2, -1
  bnez s2, .Lpoll\@
  WH_FAIL_HERE
.Lseen\@:
  RECORD_OF s4, \k
  WH_EXPECT_REG s1, s4
.endm

/* Line k dirtied and written back by the clean of fence.i, then its record. */
.macro RECORD_BY_FENCEI k
  DIRTY \k
  fence.i
  WAIT_RECORD \k
.endm

/* mwhbuserr reads 0 in every bit, and so does mip.MBEIP. Uses t0, t3. */
.macro EXPECT_CLEAR
  csrr t3, WH_CSR_MWHBUSERR
  WH_EXPECT t3, 0
  csrr t3, WH_CSR_MIP
  li t0, WH_MIP_MBEIP
  and t3, t3, t0
  WH_EXPECT t3, 0
.endm

/* mwhbuserr still reads the record of line k. Uses t3, s4. */
.macro EXPECT_KEPT k
  csrr t3, WH_CSR_MWHBUSERR
  RECORD_OF s4, \k
  WH_EXPECT_REG t3, s4
.endm

/* A few independent instructions between the write and the read, so that the read is
 * later than the write and does not follow it at once. */
.macro LATER
  .rept 8
  addi t4, t4, 1
  .endr
.endm

  .text
  .globl main
main:
  /* Nothing recorded at the start */
  EXPECT_CLEAR

  /* Round 1: eviction; csrw mwhbuserr, x0 */
  DIRTY 1
  li t1, ERR_BASE + 64 * 1
  li t5, EVICT_LINES
  li t6, SET_STRIDE
1:
  add t1, t1, t6
  ld t2, 0(t1)
  addi t5, t5, -1
  bnez t5, 1b
  WAIT_RECORD 1
  csrw WH_CSR_MWHBUSERR, x0
  LATER
  EXPECT_CLEAR

  /* Round 2: csrrw with x0 returns the record and clears it */
  RECORD_BY_FENCEI 2
  csrrw s3, WH_CSR_MWHBUSERR, x0
  WH_EXPECT_REG s3, s1
  LATER
  EXPECT_CLEAR

  /* Round 3: csrrc with bit 0 in the mask returns the record and clears it */
  RECORD_BY_FENCEI 3
  li t1, 1
  csrrc s3, WH_CSR_MWHBUSERR, t1
  WH_EXPECT_REG s3, s1
  LATER
  EXPECT_CLEAR

  /* Round 4: csrrci with bit 0 in the mask */
  RECORD_BY_FENCEI 4
  csrrci s3, WH_CSR_MWHBUSERR, 1
  WH_EXPECT_REG s3, s1
  LATER
  EXPECT_CLEAR

  /* Round 5: csrwi 0 */
  RECORD_BY_FENCEI 5
  csrwi WH_CSR_MWHBUSERR, 0
  LATER
  EXPECT_CLEAR

  /* Round 6: csrw with bit 0 clear and every other bit set */
  RECORD_BY_FENCEI 6
  li t1, -2
  csrw WH_CSR_MWHBUSERR, t1
  LATER
  EXPECT_CLEAR

  /* Round 7: csrrc with every bit in the mask */
  RECORD_BY_FENCEI 7
  li t1, -1
  csrc WH_CSR_MWHBUSERR, t1
  LATER
  EXPECT_CLEAR

  /* Round 8: writes whose bit 0 is 1 change nothing; then csrw x0 clears */
  RECORD_BY_FENCEI 8
  csrwi WH_CSR_MWHBUSERR, 1
  LATER
  EXPECT_KEPT 8
  li t1, 1
  csrs WH_CSR_MWHBUSERR, t1
  LATER
  EXPECT_KEPT 8
  csrsi WH_CSR_MWHBUSERR, 0x1e
  LATER
  EXPECT_KEPT 8
  li t1, -2
  csrrc s3, WH_CSR_MWHBUSERR, t1
  WH_EXPECT_REG s3, s1
  LATER
  EXPECT_KEPT 8
  csrw WH_CSR_MWHBUSERR, x0
  LATER
  EXPECT_CLEAR
  WH_PASS
