/*
 * A PTE rewritten by another bus master between the page walk's read and the A/D
 * update (S-mode with Sv39, both configurations; the bench's AXI agent plays the other
 * master: +axi_rewrite_addr names the leaf PTE of 0x4000_0000, +axi_rewrite_value a
 * read-only copy of it, +axi_rewrite_read=2 the walk's read of its line, the first read
 * being the refill for the M-mode store that wrote the table).
 * M-mode builds the tables (a 1 GiB identity mapping of RAM; 0x4000_0000 -> a RAM page
 * with R, W, A set and D clear), evicts the tables' lines from the D-cache with loads of
 * lines of the same set, enters S-mode with translation on and serves the exit call.
 * S-mode stores to 0x4000_0000: its walk reads the leaf PTE from memory (AXI read 2),
 * the agent rewrites it, and the walk then sets D. A fence.i writes every dirty line
 * back. The agent fails the test if a write of the core leaves the PTE different from
 * the other master's value (A and D aside). On QEMU (no other master) the program only
 * checks that the store and its D bit are seen.
 * Ends with PASS.
 */
#include "wh_test.h"
#include "wh_sv39.h"


#define PAGE_VA 0x40000000
#define PAGE_PA 0x80300000
#define EVICT_BASE 0x80400000

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  la a0, pt_root
  la a1, pt_l1
  MK_PTE t0, a1, PTE_V
  sd t0, 8(a0)
  li a1, 0x80000000
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd t0, 16(a0)
  la a0, pt_l1
  la a1, pt_l0
  MK_PTE t0, a1, PTE_V
  sd t0, 0(a0)
  la a0, pt_l0
  li a1, PAGE_PA
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_A
  sd t0, 0(a0)

  /* Evict the tables' first lines: 32 loads of lines of their set, 4 KiB apart. */
  li a0, EVICT_BASE
  li a1, 4096
  li a2, 32
1:
  ld t0, 0(a0)
  add a0, a0, a1
  addi a2, a2, -1
  bnez a2, 1b
  fence

  ENTER_S_SV39 pt_root, s_main

  M_EXIT_TRAP m_trap

  .balign 4
s_main:
  .set wh_case, 0x100
  li a1, PAGE_VA
  li t1, 0x1234abcd
  sd t1, 0(a1)
  ld t2, 0(a1)
  S_EXPECT t2, 0x1234abcd
  la a2, pt_l0
  ld t0, 0(a2)
  andi t0, t0, PTE_D
  S_EXPECT t0, PTE_D
  /* Write every dirty line back (the page-table line among them). */
  fence.i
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
