/*
 * A page walk whose PTE read fails faults, and after sfence.vma the next walk through that
 * PTE line reads it again and succeeds (architecture chapter, "Errors": a page-walk PTE
 * read error is the access fault of the access that needed the walk; integration
 * chapter, "Errors": a failed line is not allocated). S-mode with Sv39, both
 * configurations.
 * M-mode builds the tables at fixed physical addresses outside the image (so that no
 * start-up store touches them): the root maps RAM by a 1 GiB identity leaf and 0x4000_0000
 * through PT_L1 to PT_L0, whose entries 0 and 1 (one 64-byte line, PTE_LINE) map the two
 * data pages of the image, R, W, A and D set (no A/D update). It evicts the tables' lines
 * from the D-cache with loads of lines of their set and enters S-mode.
 * The bench's AXI agent answers the second data read of PTE_LINE with SLVERR on every
 * beat (+axi_read_err_addr, +axi_read_err_read=2: the first is the refill for the M-mode
 * store that wrote the PTEs) and requires a read of the line after it
 * (+axi_read_err_reads_after=1).
 *   1. S-mode ld of PAGE_VA + 8: its walk reads PTE_LINE (read 2) and takes the error: a
 *      load access fault (mcause 5, mtval the virtual address, mepc the load), taken in
 *      M-mode, which skips the load (its destination keeps its old value).
 *   2. A counted loop of about 3,000 cycles, then sfence.vma.
 *   3. ld of PAGE_VA + 0x1000 + 16 (the second page, its PTE in the same line): the walk
 *      reads PTE_LINE again (read 3) and the load returns the image's value; then ld of
 *      PAGE_VA + 32 (the first page) returns its value too.
 * QEMU cannot inject bus errors: the program runs on the bench only (+no_qemu=1).
 * The M-mode handler uses no memory. Ends with PASS through the S-mode exit call.
 */
#include "wh_test.h"
#include "wh_sv39.h"

#define PT_ROOT 0x80200000
#define PT_L1 0x80201000
#define PT_L0 0x80202000
#define PTE_LINE PT_L0
#define PAGE_VA 0x40000000
#define EVICT_BASE 0x80400000
#define LOOP_ITERATIONS 3000
#define SENTINEL 0x5a5a
#define PAGE0_WORD1 0xbead0000f00d0008
#define PAGE0_WORD4 0xbead0000f00d0020
#define PAGE1_WORD2 0xbead0001f00d0010

  .option norvc
  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  li s10, 0
  li a0, PT_ROOT
  li a1, PT_L1
  MK_PTE t0, a1, PTE_V
  sd t0, 8(a0)
  li a1, 0x80000000
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd t0, 16(a0)
  li a0, PT_L1
  li a1, PT_L0
  MK_PTE t0, a1, PTE_V
  sd t0, 0(a0)
  /* PTE_LINE: the two data pages */
  li a0, PT_L0
  la a1, data_page0
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  sd t0, 0(a0)
  la a1, data_page1
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D
  sd t0, 8(a0)

  /* Evict the tables' lines: 32 loads of lines of their set, 4 KiB apart. */
  li a0, EVICT_BASE
  li a1, 4096
  li a2, 32
1:
  ld t0, 0(a0)
  add a0, a0, a1
  addi a2, a2, -1
  bnez a2, 1b
  fence

  /* Sv39 with the root at PT_ROOT (ENTER_S_SV39 with a fixed address), S-mode at s_main */
  li t0, PT_ROOT >> 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPP_S
  csrs mstatus, t0
  la t0, s_main
  csrw mepc, t0
  mret

  /* M-mode handler: the load access fault of step 1 (once) is skipped; the S-mode exit
   * call ends the test; anything else fails with 0xF000 + mcause. */
  .balign 4
m_trap:
  csrr t5, mcause
  li t6, 9
  bne t5, t6, 2f
  li t6, SBI_EXIT
  bne a7, t6, 3f
  j wh_exit
2:
  li t6, 5
  bne t5, t6, 3f
  csrr t5, mepc
  la t6, fault_load
  bne t5, t6, 3f
  csrr t5, mtval
  li t6, PAGE_VA + 8
  bne t5, t6, 3f
  bnez s10, 3f
  addi s10, s10, 1
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret
3:
  j wh_unexpected_trap

  .balign 4
s_main:
  .set wh_case, 0x100
  li a1, PAGE_VA
  li t2, SENTINEL
  /* 1: the walk's PTE read fails */
fault_load:
  ld t2, 8(a1)
  S_EXPECT s10, 1
  S_EXPECT t2, SENTINEL
  /* 2: other work, then the fence */
  li t0, LOOP_ITERATIONS
4:
  addi t0, t0, -1
  bnez t0, 4b
  sfence.vma
  /* 3: walks through the same PTE line */
  li a2, PAGE_VA + 0x1000
  ld t3, 16(a2)
  S_EXPECT t3, PAGE1_WORD2
  ld t3, 32(a1)
  S_EXPECT t3, PAGE0_WORD4
  ld t3, 8(a1)
  S_EXPECT t3, PAGE0_WORD1
  S_EXPECT s10, 1
  li a0, 0
  li a7, SBI_EXIT
  ecall

  /* The two data pages, in the image */
  .data
  .balign 4096
data_page0:
  .dword 0xbead0000f00d0000
  .dword PAGE0_WORD1
  .dword 0xbead0000f00d0010
  .dword 0xbead0000f00d0018
  .dword PAGE0_WORD4
  .balign 4096
data_page1:
  .dword 0xbead0001f00d0000
  .dword 0xbead0001f00d0008
  .dword PAGE1_WORD2
  .balign 4096
