/*
 * D bit and speculative stores (S-mode with Sv39, both configurations).
 * The M-mode part builds the page tables (a 1 GiB identity mapping of RAM, and two
 * 4 KiB pages at 0x4000_0000 and 0x4000_1000 with R, W and A set: the first with D
 * clear, the second with D set), enters S-mode with translation on and serves the
 * S-mode ecall that ends the test (a0: 0 passes, else the fail code).
 * S-mode: a loop stores to the page with D set while a branch, whose condition comes
 * from a divide chain, is not taken; in the last iteration the store's address is the
 * page with D clear and the branch is taken, so the store lies only on the
 * mispredicted path. The PTE read back must still have D clear: first with no
 * translation of the page cached, then again after a load from it (the DTLB holds
 * its entry with D clear). Then a store to the page that retires: its PTE must have
 * D set afterwards, and the stored value must read back.
 * Ends with PASS.
 */
#include "wh_test.h"
#include "wh_sv39.h"


#define CLEAN_VA 0x40000000
#define DIRTY_VA 0x40001000
#define CLEAN_PA 0x80300000
#define DIRTY_PA 0x80301000
#define ITER 32

/* One round of the mispredicted-store loop: training stores to DIRTY_VA, the last
 * iteration's store (to CLEAN_VA) on the wrong path only. Clobbers t0..t5, a1, s2. */
.macro SPEC_ROUND
  li s2, ITER
  li t5, 1
1:
  addi s2, s2, -1
  /* a1: DIRTY_VA, or CLEAN_VA in the last iteration (branch-free, known early) */
  seqz t2, s2
  neg t2, t2
  li t0, DIRTY_VA ^ CLEAN_VA
  and t0, t0, t2
  li a1, DIRTY_VA
  xor a1, a1, t0
  /* t3 != 0 only in the last iteration, late: through a divide chain */
  seqz t3, s2
  div t3, t3, t5
  div t3, t3, t5
  div t3, t3, t5
  bnez t3, 2f
  sd s2, 0(a1)
2:
  bnez s2, 1b
.endm

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0

  /* Root: [1] -> L1, [2] 1 GiB identity leaf for RAM (R W X A D). */
  la a0, pt_root
  la a1, pt_l1
  MK_PTE t0, a1, PTE_V
  sd t0, 8(a0)
  li a1, 0x80000000
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd t0, 16(a0)
  /* L1 [0] -> L0; L0 [0] clean page, [1] dirty page. */
  la a0, pt_l1
  la a1, pt_l0
  MK_PTE t0, a1, PTE_V
  sd t0, 0(a0)
  la a0, pt_l0
  li a1, CLEAN_PA
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_A
  sd t0, 0(a0)
  li a1, DIRTY_PA
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  sd t0, 8(a0)

  /* Enter S-mode with Sv39 on. */
  ENTER_S_SV39 pt_root, s_main

  M_EXIT_TRAP m_trap

/* ----------------------------------------------------------------------------
 * S-mode
 * ------------------------------------------------------------------------- */
  .balign 4
s_main:
  la s5, pt_l0              /* identity-mapped: the L0 table by its address */
  .set wh_case, 0x100

  /* Round 1: the clean page's translation is not cached. */
  SPEC_ROUND
  ld t0, 0(s5)
  andi t0, t0, PTE_D
  S_EXPECT t0, 0

  /* Round 2: after a load, the DTLB holds the clean page with D clear. */
  li a1, CLEAN_VA
  ld t0, 0(a1)
  S_EXPECT t0, 0
  SPEC_ROUND
  ld t0, 0(s5)
  andi t0, t0, PTE_D
  S_EXPECT t0, 0
  li a1, CLEAN_VA
  ld t0, 0(a1)
  S_EXPECT t0, 0

  /* Round 3: a store that retires sets D. */
  li a1, CLEAN_VA
  li t1, 0x5a5a1234
  sd t1, 8(a1)
  ld t2, 8(a1)
  S_EXPECT t2, 0x5a5a1234
  ld t0, 0(s5)
  andi t0, t0, PTE_D
  S_EXPECT t0, PTE_D
  /* The dirty page got the training stores (the last value stored is 1). */
  li a1, DIRTY_VA
  ld t0, 0(a1)
  S_EXPECT t0, 1

  li a0, 0
  li a7, SBI_EXIT
  ecall

  .bss
  .balign 4096
pt_root:
  .skip 4096
pt_l1:
  .skip 4096
pt_l0:
  .skip 4096
