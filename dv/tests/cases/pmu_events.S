/*
 * Every event of the registers chapter read once or more through the programmable
 * counters, for the bench's comparison with its own figures (wh_tb_event_ref). Rounds
 * of eight events (table pmu_rounds: the mhpmevent3..10 values, event number and
 * mode-inhibit bits); each round:
 *   - in M-mode with every counter inhibited: writes the eight selectors and zeroes
 *     mhpmcounter3..10, flushes the TLBs (sfence.vma) and the I-cache (fence.i);
 *   - opens the window with `csrw mcountinhibit, zero` (the only write of that form),
 *     then mret enters the workload in U-mode with Sv39 translation (4 KiB pages);
 *   - the workload: dependent add pairs, data-dependent branches (xorshift), loads and
 *     stores that miss the D-cache (lines 4 KiB apart, so that they share cache sets
 *     in both configurations and evict dirty lines), two loads to one missing line,
 *     store-to-load forwarding, stores whose address waits for a divide followed by a
 *     load of the same address (ordering violations), uncached loads and stores (the
 *     bench's scratch registers), ecalls and illegal instructions handled in M, and
 *     a supervisor software interrupt that M raises on an ecall and takes in U;
 *   - an ecall (a7 = 1) returns to M, which closes the window with
 *     `csrs mcountinhibit, t0` (the only csrs of it) and stores each selector and
 *     counter value into wh_pmu_ev: word 0 the number of rounds, then for round r and
 *     counter j (3..10) words 1 + 16r + 2(j-3) (selector) and the next (value).
 * The program checks nothing about the values: the bench does. Bench only: QEMU does
 * not keep the mode-inhibit bits of mhpmevent (Sscofpmf) as the registers chapter does,
 * and its counter values are not the core's.
 */
#include "wh_test.h"
#include "wh_sv39.h"

#define N_ROUNDS 12
/* Mode filters of a selector: count in U-mode only, in M-mode only */
#define U_ONLY (WH_MHPMEVENT_MINH | WH_MHPMEVENT_SINH)
#define M_ONLY (WH_MHPMEVENT_SINH | WH_MHPMEVENT_UINH)
#define PTE_U 0x10
#define MIP_SSIP 0x2
/* Lines of the miss sweep: MISS_LINES lines 4 KiB apart, in MISS_SETS sets */
#define MISS_LINES 24
#define MISS_SETS 4
/* ecall services of the M-mode handler (a7) */
#define SVC_EXIT 1
#define SVC_NOP 2
#define SVC_RAISE_SSI 3

  .text
  .globl main
main:
  la t0, m_trap
  csrw mtvec, t0
  li t0, WH_MCOUNTINHIBIT_HPM_ALL
  csrw mcountinhibit, t0
  csrw mcounteren, zero
  csrw scounteren, zero
  # Supervisor software interrupt enabled in mie, not delegated (taken in M from U).
  csrw mideleg, zero
  csrw medeleg, zero
  li t0, MIP_SSIP
  csrw mie, t0

  # Page tables: root[0] a 1 GiB leaf over the I/O region (scratch registers), root[2]
  # -> l1, l1[0] -> l0, l0[i] the 4 KiB page 0x8000_0000 + 4096 i (the program's 256 KiB),
  # every leaf user-accessible with A and D set (no A/D update during a walk).
  la a0, pt_root
  li a1, PTE_V | PTE_R | PTE_W | PTE_A | PTE_D | PTE_U
  sd a1, 0(a0)
  la a2, pt_l1
  MK_PTE a3, a2, PTE_V
  sd a3, 16(a0)
  la a4, pt_l0
  MK_PTE a3, a4, PTE_V
  sd a3, 0(a2)
  li a5, 0x80000000
  li a6, 64
1:
  MK_PTE a3, a5, PTE_V | PTE_R | PTE_W | PTE_X | PTE_A | PTE_D | PTE_U
  sd a3, 0(a4)
  addi a4, a4, 8
  li a7, 4096
  add a5, a5, a7
  addi a6, a6, -1
  bnez a6, 1b
  la t0, pt_root
  srli t0, t0, 12
  li t1, SATP_SV39
  or t0, t0, t1
  csrw satp, t0
  sfence.vma

  la t0, round_idx
  sd zero, 0(t0)

round_start:
  la t0, round_idx
  ld a0, 0(t0)
  la a1, pmu_rounds
  slli a2, a0, 6
  add a1, a1, a2
  # Selectors of this round, counters zeroed (all inhibited since the last round)
  ld a3, 0(a1)
  csrw mhpmevent3, a3
  ld a3, 8(a1)
  csrw mhpmevent4, a3
  ld a3, 16(a1)
  csrw mhpmevent5, a3
  ld a3, 24(a1)
  csrw mhpmevent6, a3
  ld a3, 32(a1)
  csrw mhpmevent7, a3
  ld a3, 40(a1)
  csrw mhpmevent8, a3
  ld a3, 48(a1)
  csrw mhpmevent9, a3
  ld a3, 56(a1)
  csrw mhpmevent10, a3
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  csrw mhpmcounter\n, zero
  .endr
  sfence.vma
  fence
  fence.i
  # Enter the workload in U-mode
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, u_work
  csrw mepc, t0
  csrw mcountinhibit, zero
  mret

round_end:
  li t0, WH_MCOUNTINHIBIT_HPM_ALL
  csrs mcountinhibit, t0
  la t0, round_idx
  ld a0, 0(t0)
  la a1, pmu_rounds
  slli a2, a0, 6
  add a1, a1, a2
  la a3, wh_pmu_ev
  slli a2, a0, 7
  add a3, a3, a2
  addi a3, a3, 8
  .irp n, 3, 4, 5, 6, 7, 8, 9, 10
  csrr a4, mhpmevent\n
  sd a4, (16 * (\n - 3))(a3)
  csrr a4, mhpmcounter\n
  sd a4, (16 * (\n - 3) + 8)(a3)
  .endr
  addi a0, a0, 1
  sd a0, 0(t0)
  li a1, N_ROUNDS
  blt a0, a1, round_start
  la a3, wh_pmu_ev
  sd a0, 0(a3)
  csrw satp, zero
  sfence.vma
  WH_PASS

/* M-mode trap handler (direct mode); uses t0 and t1 only, which the workload leaves
 * alone. Interrupt: the supervisor software interrupt, cleared. ecall from U: service
 * a7. Illegal instruction: skipped. Anything else fails the test. */
  .balign 4
m_trap:
  csrr t0, mcause
  bltz t0, m_irq
  li t1, 2
  beq t0, t1, m_skip
  li t1, 8
  bne t0, t1, m_fail
  li t1, SVC_EXIT
  beq a7, t1, round_end
  li t1, SVC_RAISE_SSI
  bne a7, t1, m_skip
  li t1, MIP_SSIP
  csrs mip, t1
m_skip:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
m_irq:
  li t1, MIP_SSIP
  csrc mip, t1
  mret
m_fail:
  li a0, WH_TRAP_FAIL_BASE
  add a0, a0, t0
  j wh_exit

/* The workload, in U-mode; leaves t0 and t1 to the handler. */
  .balign 64
u_work:
  # Dependent add pairs (macro-op candidates)
  li s2, 0
  li s3, 0
  li s4, 64
1:
  addi s2, s2, 1
  add s3, s3, s2
  addi s2, s2, 3
  add s3, s3, s2
  addi s4, s4, -1
  bnez s4, 1b

  # Data-dependent branches
  li s5, 0x2545F491
  li s4, 128
2:
  slli s6, s5, 13
  xor s5, s5, s6
  srli s6, s5, 7
  xor s5, s5, s6
  slli s6, s5, 17
  xor s5, s5, s6
  andi s6, s5, 1
  beqz s6, 3f
  addi s3, s3, 1
3:
  andi s6, s5, 6
  bnez s6, 4f
  addi s3, s3, 5
4:
  addi s4, s4, -1
  bnez s4, 2b

  # Misses: loads and stores to lines 4 KiB apart, two loads to one line
  la s7, miss_buf
  li s8, MISS_SETS
5:
  mv s9, s7
  li s4, MISS_LINES
6:
  ld s10, 0(s9)
  ld s11, 32(s9)
  sd s4, 8(s9)
  li a0, 4096
  add s9, s9, a0
  addi s4, s4, -1
  bnez s4, 6b
  addi s7, s7, 64
  addi s8, s8, -1
  bnez s8, 5b

  # Store-to-load forwarding
  la s7, fwd_buf
  li s4, 8
7:
  sd s4, 0(s7)
  ld s10, 0(s7)
  add s3, s3, s10
  addi s4, s4, -1
  bnez s4, 7b

  # Stores whose address waits for a divide, then a load of that address
  la s7, order_buf
  li a1, 21
  li a2, 7
  .rept 4
  div a3, a1, a2
  addi a3, a3, -3
  add a4, s7, a3
  sd a2, 0(a4)
  ld a5, 0(s7)
  add s3, s3, a5
  addi s7, s7, 64
  .endr

  # Uncached loads and stores (scratch registers of the I/O region)
  li s7, 0x20000000
  li s4, 8
8:
  sd s4, 0(s7)
  ld s10, 8(s7)
  addi s7, s7, 16
  addi s4, s4, -1
  bnez s4, 8b

  # Traps: ecalls served in M, illegal counter reads (mcounteren = 0), and the
  # supervisor software interrupt raised by M and taken at the return to U
  li a7, SVC_NOP
  ecall
  ecall
  csrr s10, hpmcounter3
  csrr s10, cycle
  li a7, SVC_RAISE_SSI
  ecall
  nop
  ecall
  nop
  li a7, SVC_EXIT
  ecall
  j m_fail

  .section .rodata
  .balign 8
/* mhpmevent3..10 of each round */
pmu_rounds:
  /* round 0 */
  .dword WH_EVENT_NONE, WH_EVENT_CYCLES, WH_EVENT_INSNS_RETIRED, WH_EVENT_INSNS_ISSUED
  .dword WH_EVENT_FETCH_BUBBLES, WH_EVENT_PAIRS_FORMED, WH_EVENT_PAIRS_RETIRED
  .dword WH_EVENT_PAIR_REFUSED_CYCLE
  /* round 1 */
  .dword WH_EVENT_PAIR_REFUSED_STORE_LOAD, WH_EVENT_PAIR_REFUSED_SERIALIZING
  .dword WH_EVENT_PAIR_REFUSED_INDIRECT_JUMP, WH_EVENT_PAIR_REFUSED_TAKEN_TRANSFERS
  .dword WH_EVENT_PAIR_REFUSED_HARMFUL, WH_EVENT_MOP_POINTERS_UNCONFIRMED
  .dword WH_EVENT_PAIRS_SPLIT_DEADLOCK, WH_EVENT_LAST_ARRIVING_REPORTS
  /* round 2 */
  .dword WH_EVENT_MOP_POINTERS_STALE, WH_EVENT_REPLAYS_L1_MISS, WH_EVENT_REPLAYS_BANK_CONFLICT
  .dword WH_EVENT_REPLAYS_DTLB_MISS, WH_EVENT_REPLAYS_FORWARD_FAILURE
  .dword WH_EVENT_REPLAY_SQUASHED_ISSUES, WH_EVENT_STORE_SET_LOAD_HOLDS
  .dword WH_EVENT_ICACHE_DEMAND_MISSES
  /* round 3 */
  .dword WH_EVENT_ICACHE_PREFETCHES, WH_EVENT_DCACHE_PRIMARY_MISSES
  .dword WH_EVENT_DCACHE_SECONDARY_MISSES, WH_EVENT_DCACHE_WRITEBACKS, WH_EVENT_MSHR_FULL_CYCLES
  .dword WH_EVENT_DCACHE_BANK_CONFLICTS, WH_EVENT_STORE_LOAD_FORWARDS, WH_EVENT_UNCACHED_ACCESSES
  /* round 4 */
  .dword WH_EVENT_ORDERING_VIOLATIONS, WH_EVENT_ITLB_MISSES, WH_EVENT_DTLB_MISSES
  .dword WH_EVENT_PAGE_WALKS_FETCH, WH_EVENT_PAGE_WALKS_DATA, WH_EVENT_BRANCHES_RESOLVED
  .dword WH_EVENT_BRANCH_MISPREDICTS, WH_EVENT_IF2_REDIRECTS
  /* round 5 */
  .dword WH_EVENT_TAKEN_NOT_PREDICTED, WH_EVENT_STALL_ROB_FULL, WH_EVENT_STALL_IQ_FULL
  .dword WH_EVENT_STALL_LQ_FULL, WH_EVENT_STALL_SQ_FULL, WH_EVENT_STALL_NO_PHYS_REG
  .dword WH_EVENT_STALL_NO_CHECKPOINT, WH_EVENT_ORDERING_FLUSHES
  /* round 6 */
  .dword WH_EVENT_EXCEPTIONS, WH_EVENT_INTERRUPTS, WH_EVENT_COMMIT_FLUSHES, WH_EVENT_LOADS_RETIRED
  .dword WH_EVENT_STORES_RETIRED, WH_EVENT_RESTARTS_HIT, WH_EVENT_RESTART_CYCLES_HIT
  .dword WH_EVENT_RESTARTS_HIT_OVER_14
  /* round 7 */
  .dword WH_EVENT_TOPDOWN_SLOTS, WH_EVENT_TOPDOWN_RETIRING, WH_EVENT_TOPDOWN_BAD_SPECULATION
  .dword WH_EVENT_TOPDOWN_FRONTEND_BOUND, WH_EVENT_TOPDOWN_MEMORY_BOUND
  .dword WH_EVENT_TOPDOWN_CORE_BOUND, WH_EVENT_RESTARTS_MISS, WH_EVENT_RESTART_CYCLES_MISS
  /* round 8 */
  .dword WH_EVENT_RESTARTS_MISS_OVER_14, U_ONLY | WH_EVENT_DCACHE_SECONDARY_MISSES
  .dword U_ONLY | WH_EVENT_INSNS_RETIRED, U_ONLY | WH_EVENT_CYCLES
  .dword U_ONLY | WH_EVENT_DCACHE_PRIMARY_MISSES, U_ONLY | WH_EVENT_DTLB_MISSES
  .dword M_ONLY | WH_EVENT_LOADS_RETIRED, M_ONLY | WH_EVENT_EXCEPTIONS
  /* round 9 */
  .dword U_ONLY | WH_EVENT_INSNS_ISSUED, U_ONLY | WH_EVENT_FETCH_BUBBLES
  .dword U_ONLY | WH_EVENT_BRANCHES_RESOLVED, U_ONLY | WH_EVENT_BRANCH_MISPREDICTS
  .dword U_ONLY | WH_EVENT_STORES_RETIRED, U_ONLY | WH_EVENT_PAIRS_RETIRED
  .dword U_ONLY | WH_EVENT_PAIRS_FORMED, U_ONLY | WH_EVENT_REPLAYS_L1_MISS
  /* round 10 */
  .dword M_ONLY | WH_EVENT_CYCLES, M_ONLY | WH_EVENT_INSNS_RETIRED, M_ONLY | WH_EVENT_INSNS_ISSUED
  .dword M_ONLY | WH_EVENT_FETCH_BUBBLES, M_ONLY | WH_EVENT_COMMIT_FLUSHES
  .dword M_ONLY | WH_EVENT_INTERRUPTS, M_ONLY | WH_EVENT_STORES_RETIRED
  .dword M_ONLY | WH_EVENT_UNCACHED_ACCESSES
  /* round 11 */
  .dword U_ONLY | WH_EVENT_TOPDOWN_SLOTS, U_ONLY | WH_EVENT_TOPDOWN_RETIRING
  .dword U_ONLY | WH_EVENT_TOPDOWN_BAD_SPECULATION, U_ONLY | WH_EVENT_TOPDOWN_FRONTEND_BOUND
  .dword U_ONLY | WH_EVENT_TOPDOWN_MEMORY_BOUND, U_ONLY | WH_EVENT_TOPDOWN_CORE_BOUND
  .dword U_ONLY | WH_EVENT_INSNS_RETIRED, U_ONLY | WH_EVENT_RESTARTS_HIT

  .data
  .balign 8
round_idx:
  .dword 0
  .globl wh_pmu_ev
wh_pmu_ev:
  .dword 0
  .fill 16 * N_ROUNDS, 8, 0

  .bss
  .balign 4096
pt_root:
  .skip 4096
pt_l1:
  .skip 4096
pt_l0:
  .skip 4096
miss_buf:
  .skip 4096 * MISS_LINES
fwd_buf:
  .skip 64
order_buf:
  .skip 256
