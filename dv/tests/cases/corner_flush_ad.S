/*
 * Ordering-violation flushes while a page walk updates the A bit (test plan,
 * corner case C-04). S-mode with Sv39, both configurations.
 * The M-mode part builds the page tables: a 1 GiB identity mapping of RAM
 * (A and D set), and from VA_BASE one 4 KiB page per step (NSTEPS leaf PTEs
 * in one level-0 table, R and W with A clear; D clear for the load steps and
 * set for the store steps), all mapped to one physical data page; it enters
 * S-mode with translation on and serves the S-mode ecall that ends the test
 * (a0: 0 passes, else the fail code). The table indices of VA_BASE put the
 * root, level-1 and leaf PTEs in different D-cache sets (and away from the
 * data page's first line), so that at bringup-min (2 ways) the root and
 * level-1 PTEs stay cached.
 * Each step is straight-line code at its own PCs:
 *   - the address of a store to the ordering buffer comes late: from a chain
 *     of NDIV unsigned divides by 1 (of DIV_TOP >> SH: about 35 cycles each
 *     for SH 0, fewer for a larger SH), in the cold steps behind one or two
 *     dependent loads of lines that the D-cache has never held (misses of
 *     about 120 cycles each, waiting in the load queue rather than in the
 *     issue queue);
 *   - a younger load of that doubleword executes first: an ordering violation,
 *     flushed when the load reaches commit, once the store's address is known;
 *   - a still younger access to the step's page (a load; in the store steps a
 *     store and a load) misses the DTLB; its walk reads the leaf PTE (a miss
 *     when the previous step's update gave its line up; for the first step of
 *     each later line a hit on the line the set-up left dirty) and sets A by
 *     the compare-and-set at memory (the line given up and written back if
 *     dirty, exclusive read, exclusive write). A walk sets D only for a store
 *     that is the oldest instruction (MMU chapter, "A and D bits"), when no
 *     younger load can be flushed, so the store steps' pages have D set
 *     already and their stores are never held for D;
 *   - the next step's operands depend on the value that load returns, so each
 *     step starts when the previous step's walk has ended, and the flush falls
 *     a fixed time after the step's walk started: the divides, plus the
 *     misses in the cold steps (at bringup-min less for the longer chains: its
 *     8-entry issue queue holds the waiting divides, so the page access is
 *     dispatched later).
 * The step list (plain, cold and two-miss steps, loads and stores, NDIV 0 to
 * 7) spreads the flushes over the leaf PTE read, the line's give-up and the
 * exclusive read and write of the update in both configurations, with a
 * few after it. The store-set predictor is trained by each violation and
 * indexed by a hash of the PC (LSU chapter, "Store-set predictor"): the steps
 * start at 256-byte boundaries of one 8 KiB block, with the store at offset
 * 0x7c and the load at 0x80, so that the SSIT indices of the steps' stores
 * and loads are all different (for the 64 and the 1,024 entries of the two
 * configurations) and no step's load is held for its store.
 * After the steps every leaf PTE must have A set and D as it was, the data
 * page the last value stored and the ordering buffer the last step's. The
 * results do not depend on timing. Ends with PASS.
 */
#include "wh_test.h"
#include "wh_sv39.h"

/* Root index 1, level-1 index 8, level-0 indices from 128 */
#define VA_ROOT_IDX 1
#define VA_L1_IDX 8
#define VA_L0_IDX 128
#define VA_BASE ((VA_ROOT_IDX << 30) | (VA_L1_IDX << 21) | (VA_L0_IDX << 12))
#define NSTEPS 32
#define DATA_VAL 0x5eedc04
#define DIV_TOP 0x7fffffffffffffff
#define PAGE 4096
#define LINE 64
#define STEP_SIZE 256
#define STEP_STORE_OFF 0x7c

/* S-mode check that registers a and b are equal. */
.macro S_EXPECT_REG a, b
  .set wh_case, wh_case + 1
  beq \a, \b, .Ls_eq\@
  li a0, wh_case
  li a7, SBI_EXIT
  ecall
.Ls_eq\@:
.endm

/* One step (4-byte encodings): NDIV divides by 1 of DIV_TOP >> SH (each 2 + (63 - (1 + SH)) / 2
 * + 1 cycles), behind COLD dependent cold-line loads; a store step (STORE) also stores
 * to its page. s0: ordering buffer; s1: DATA_VAL; s2: DIV_TOP; s4: 1; s3: value stored
 * (the step number + 1); s6: the step's page; s9: the step's cold lines; a2: the
 * previous step's page load (DATA_VAL). Clobbers t0..t5, a1, a2. */
.macro STEP ndiv, store, cold, sh
  .balign STEP_SIZE
  .set step_pre, 5 + 2 * \cold
  j .Lstep_body\@
  .skip STEP_STORE_OFF - 4 - 4 * (step_pre + \ndiv + 2)
.Lstep_body\@:
  /* t0 = 0 and t5 = DIV_TOP >> SH, late: from the previous step's page load */
  sub t0, a2, s1
  add t4, s2, t0
  add s6, s6, t0
  srli t5, t4, \sh
  .if \cold == 0
  mv t2, t5
  .else
  add t1, s9, t0
  ld t2, 0(t1)
  .if \cold == 2
  add t1, t1, t2
  ld t2, LINE(t1)
  .endif
  add t2, t2, t5
  .endif
  .rept \ndiv
  divu t2, t2, s4
  .endr
  /* t3: the ordering buffer's address, known when the divides are done */
  sub t3, t2, t5
  add t3, t3, s0
  sd s3, 0(t3)
  ld a1, 0(s0)
  .if \store
  sd s3, 8(s6)
  .endif
  ld a2, 0(s6)
  S_EXPECT_REG a1, s3
  S_EXPECT_REG a2, s1
  addi s3, s3, 1
  li t0, PAGE
  add s6, s6, t0
  .if \cold
  addi s9, s9, LINE * \cold
  .endif
  j .Lstep_end\@
  .balign STEP_SIZE
.Lstep_end\@:
  /* Bookkeeping: steps, cold lines, the last store step; a byte per step in
   * step_store (PTE_D for a store step) */
  .set nsteps, nsteps + 1
  .set ncold, ncold + \cold
  .if \store
  .set last_store, nsteps
  .endif
  .pushsection .rodata.c04_steps, "a"
  .byte \store * PTE_D
  .popsection
.endm

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0

  /* Root: [VA_ROOT_IDX] -> L1, [2] 1 GiB identity leaf for RAM (R W X A D). */
  la a0, pt_root
  la a1, pt_l1
  MK_PTE t0, a1, PTE_V
  sd t0, 8 * VA_ROOT_IDX(a0)
  li a1, 0x80000000
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D
  sd t0, 16(a0)
  /* L1 [VA_L1_IDX] -> L0; L0 [VA_L0_IDX ..]: NSTEPS times the data page, R W, A
   * clear, D set for the store steps (step_store). */
  la a0, pt_l1
  la a1, pt_l0
  MK_PTE t0, a1, PTE_V
  sd t0, 8 * VA_L1_IDX(a0)
  la a0, pt_l0 + 8 * VA_L0_IDX
  la a1, data_page
  MK_PTE t0, a1, PTE_V | PTE_R | PTE_W
  la a2, step_store
  li t1, NSTEPS
1:
  lbu t3, 0(a2)
  or t2, t0, t3
  sd t2, 0(a0)
  addi a0, a0, 8
  addi a2, a2, 1
  addi t1, t1, -1
  bnez t1, 1b
  la a0, data_page
  li t0, DATA_VAL
  sd t0, 0(a0)

  /* Enter S-mode with Sv39 on. */
  ENTER_S_SV39 pt_root, s_main

  M_EXIT_TRAP m_trap

/* ----------------------------------------------------------------------------
 * S-mode
 * ------------------------------------------------------------------------- */
  .balign 4
s_main:
  .set wh_case, 0x100
  la s0, order_buf
  li s1, DATA_VAL
  li s2, DIV_TOP
  li s3, 1
  li s4, 1
  li s6, VA_BASE
  la s9, cold_lines
  mv a2, s1
  /* The ordering buffer's line in the D-cache before the first step */
  ld t0, 0(s0)
  j steps

  /* The steps: one 8 KiB block */
  .option push
  .option norvc
  .balign STEP_SIZE * 32
steps:
  .set nsteps, 0
  .set ncold, 0
  .set last_store, 0
  .pushsection .rodata.c04_steps, "a"
step_store:
  .popsection
  /* Plain load steps, NDIV 1 to 7 */
  .irp ndiv, 1, 2, 3, 4, 5, 6, 7
  STEP \ndiv, 0, 0, 0
  .endr
  /* Plain store steps, NDIV 1 to 6 (the second with its leaf PTE's line cached) */
  .irp ndiv, 1, 1, 2, 3, 4, 5, 6
  STEP \ndiv, 1, 0, 0
  .endr
  /* Cold load steps, NDIV 1 to 6 (the third: shorter divides) */
  STEP 1, 0, 1, 0
  STEP 2, 0, 1, 0
  STEP 2, 0, 1, 12
  .irp ndiv, 3, 4, 5, 6
  STEP \ndiv, 0, 1, 0
  .endr
  /* Cold store steps */
  STEP 1, 1, 1, 0
  STEP 2, 1, 1, 0
  STEP 3, 1, 1, 0
  STEP 2, 1, 1, 6
  STEP 4, 1, 1, 0
  STEP 5, 1, 1, 0
  STEP 7, 1, 1, 0
  /* Two cold misses */
  STEP 0, 0, 2, 0
  STEP 1, 0, 2, 50
  STEP 1, 0, 2, 0
  STEP 2, 0, 2, 0
  .if nsteps != NSTEPS
  .error "corner_flush_ad: NSTEPS does not match the step list"
  .endif
  .option pop

  /* Every leaf PTE: A set; D as it was set up (step_store). */
  la a0, pt_l0 + 8 * VA_L0_IDX
  la a2, step_store
  li t1, NSTEPS
2:
  ld t0, 0(a0)
  andi t0, t0, PTE_A | PTE_D
  lbu t2, 0(a2)
  ori t2, t2, PTE_A
  S_EXPECT_REG t0, t2
  addi a0, a0, 8
  addi a2, a2, 1
  addi t1, t1, -1
  bnez t1, 2b
  /* The data page holds the last store step's value; the buffer the last step's. */
  la a0, data_page
  ld t0, 8(a0)
  S_EXPECT t0, last_store
  ld t0, 0(s0)
  S_EXPECT t0, NSTEPS

  li a0, 0
  li a7, SBI_EXIT
  ecall

  /* The cold steps' lines, zero; read by no other access. */
  .section .rodata
  .balign LINE
cold_lines:
  .zero LINE * ncold

  .data
  .balign 64
order_buf:
  .dword 0

  .bss
  .balign 4096
pt_root:
  .skip 4096
pt_l1:
  .skip 4096
pt_l0:
  .skip 4096
data_page:
  .skip 4096
