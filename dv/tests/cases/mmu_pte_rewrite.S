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
 * and the agent rewrites it read-only before the walk's A/D compare-and-set. The
 * compare-and-set is made at memory (the D-cache gives the line up first), finds the
 * other master's value, writes nothing, and the walk starts again: it reads the
 * read-only PTE and the store takes a store page fault. The M-mode handler accepts that
 * fault at 0x4000_0000 only if the PTE then reads back valid with W and D clear (the
 * other master's PTE, not overwritten). The agent also fails the test if a write of the
 * core leaves the PTE different from the other master's value (A and D aside), and the
 * reference model, which sees the other master's write when it lands, checks that the
 * store faults. On QEMU (no other master) the store retires: the program checks that the
 * store and its D bit are seen and writes every dirty line back with a fence.i.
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

  /* M-mode handler: the exit call, or the store page fault of the rewritten PTE. */
  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, 1f
  li t1, SBI_EXIT
  bne a7, t1, 2f
  j wh_exit
1:
  li t1, 15
  bne t0, t1, 2f
  csrr t1, mtval
  li t2, PAGE_VA
  bne t1, t2, 2f
  la t1, pt_l0
  ld t1, 0(t1)
  andi t2, t1, PTE_W | PTE_D
  bnez t2, 2f
  andi t2, t1, PTE_V
  beqz t2, 2f
  li a0, 0
  j wh_exit
2:
  li a0, WH_TRAP_FAIL_BASE
  add a0, a0, t0
  j wh_exit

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
