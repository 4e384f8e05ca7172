/*
 * A D-cache line whose refill failed is not allocated, and a later access of it misses,
 * refills and returns its data (integration chapter, "Errors": a failed line is not
 * allocated, and protocol violations of the slave corrupt no state). M-mode, translation
 * off. The bench's AXI agent answers the first data read of line err_line with SLVERR on
 * every beat (+axi_read_err_sym=err_line), and requires a read of the line after it
 * (+axi_read_err_reads_after=1).
 *   1. ld of err_line + 8, the program's first access of the line: a load access fault
 *      (mcause 5, mtval the address, mepc the load); the handler skips the load, whose
 *      destination keeps its old value.
 *   2. About 3,000 cycles of other work: a counted loop without memory accesses (longer
 *      than the 2,048 cycles of the bus interface's violation timeout).
 *   3. ld of err_line + 32: no fault, the value of the image; then err_line + 8 (now in
 *      the D-cache) returns its value too.
 *   4. mwhbuserr: 0 (a refill error of a load is precise, not recorded), or, built with
 *      WH_BUSERR_CAUSE (the agent also breaks the failing read's RLAST), VALID and that
 *      cause, 3 for RLAST early (dcache_refill_err_rlast_early, +axi_read_err_rlast=early)
 *      or 4 for no RLAST at all (dcache_refill_err_rlast_none, +axi_read_err_rlast=none);
 *      then it is cleared.
 * QEMU cannot inject bus errors: the programs run on the bench only (+no_qemu=1).
 * The trap handler uses no memory, so no access in the program but the loads above
 * touches err_line's line or allocates an MSHR between them. Ends with PASS.
 */
#include "wh_test.h"

#define LOOP_ITERATIONS 3000
#define SENTINEL 0x5a5a
#define WORD1 0xd00d0001c0de0008
#define WORD4 0xd00d0004c0de0020

  .option norvc
  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  li s10, 0
  la t1, err_line
  li t2, SENTINEL
  /* 1: the first access of the line, answered with an error */
fault_load:
  ld t2, 8(t1)
  WH_EXPECT s10, 1
  WH_EXPECT t2, SENTINEL
  /* 2: other work */
  li t0, LOOP_ITERATIONS
1:
  addi t0, t0, -1
  bnez t0, 1b
  /* 3: the same line again: a miss and a refill */
  ld t3, 32(t1)
  WH_EXPECT t3, WORD4
  ld t3, 8(t1)
  WH_EXPECT t3, WORD1
  WH_EXPECT s10, 1
  /* 4: the bus-error record */
  csrr t0, WH_CSR_MWHBUSERR
#ifdef WH_BUSERR_CAUSE
  andi t0, t0, WH_MWHBUSERR_VALID | WH_MWHBUSERR_OVERFLOW | WH_MWHBUSERR_CAUSE_MASK
  WH_EXPECT t0, WH_MWHBUSERR_VALID | (WH_BUSERR_CAUSE << WH_MWHBUSERR_CAUSE_SHIFT)
  csrw WH_CSR_MWHBUSERR, zero
#else
  WH_EXPECT t0, 0
#endif
  WH_PASS

  /* The load access fault of step 1, once; any other trap fails with 0xF000 + mcause. */
  .balign 4
m_trap:
  csrr t5, mcause
  li t6, 5
  bne t5, t6, 2f
  csrr t5, mepc
  la t6, fault_load
  bne t5, t6, 2f
  csrr t5, mtval
  addi t6, t1, 8
  bne t5, t6, 2f
  bnez s10, 2f
  addi s10, s10, 1
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret
2:
  j wh_unexpected_trap

  /* The line of the transient error, alone in its 64 bytes */
  .data
  .balign 64
  .globl err_line
err_line:
  .dword 0xd00d0000c0de0000
  .dword WORD1
  .dword 0xd00d0002c0de0010
  .dword 0xd00d0003c0de0018
  .dword WORD4
  .dword 0xd00d0005c0de0028
  .dword 0xd00d0006c0de0030
  .dword 0xd00d0007c0de0038
