# Whistler-CPU `wh_core`

`wh_core` is a 4-wide out-of-order RV64IMAFDC (Zicsr, Zifencei) application core with
M/S/U privilege modes and Sv39, a 128-entry reorder buffer, 32 KiB non-blocking L1
caches, a 128-bit AXI4 master port and a macro-op scheduler that issues dependent
single-cycle pairs back to back through a two-stage wakeup/select loop. Target: ASAP7,
400 MHz core clock, 250 MHz AXI clock.

This repository holds one design, grown in place: the RTL (`rtl/`), its verification
environment (`dv/`), the specification (`doc/`, reStructuredText), synthesis settings
(`syn/`) and lint settings (`lint/`). What works is listed below; what does not is in the
known-issues list at the end.

## Block diagram

```
                 +-------------------- core_clk ---------------------------+  sys_clk
  boot_addr ---> | BPU -> FTQ -> IF0/IF1 (L1 I$, ITLB) -> IF2 align/ibuf    |
                 |                       |                  |              |
                 |                MPT <--+--------- ID decode, MOP detector  |
                 |                                          |              |
                 |            RN1/RN2 rename, MOP formation, checkpoints     |
                 |                                          |              |
                 |        DS dispatch ---> ROB (128) ---> CM commit, trap,   |
                 |            |       \--> LQ/SQ            CSR, PMU, trace -+--> trace
                 |            v                                            |
                 |   issue queue (48, pair = 1 entry), WK/SL, payload RAM    |
                 |     |P0 ALU0+WS |P1 ALU1+WS |P2 BRU |P3 MUL/DIV |P4 LD |P5 ST
                 |     +--- physical register file 128x64 + bypass ---+     |
                 |                                     LSU --> L1 D$ (8 MSHR, WBB)
                 |                   MMU: ITLB/DTLB, L2 TLB, walkers  |      |
                 |                   BIU: arbitration, AXI IDs <------+------+-- async
                 +---------------------------------------------------------+  bridge
                                                                                --> AXI4
```

## Features

- RV64IMAFDC with Zicsr and Zifencei; M, S and U modes with delegation, vectored and direct
  trap vectors, WFI, the four interrupt inputs and a bus-error interrupt; Sv39 with
  hardware A/D update; debug mode (execution-based: halt, resume, single step, dcsr/dpc).
- Front end: decoupled fetch target queue, 512-entry BTB with a 16-entry level-0 BTB
  (taken blocks without a bubble), 4K-entry global-history direction predictor (32-bit
  history), 16-entry return stack with a checkpointed top entry, exact history and
  return-stack recovery on kills and flushes, IF2 redirect of direct jumps, calls and
  returns that miss in the BTB, RVC alignment across 16-byte blocks.
- Decode with RVC expansion and illegal-instruction detection; macro-op detector over an
  8-instruction scope with the architecture's refusal rules, and the MOP pointer table.
- Rename with 128 integer and 96 FP physical registers, 16 checkpoints restored in one
  cycle, macro-op formation and dependence conversion; dispatch into ROB, issue queue and
  LSQ.
- Scheduler: 48-entry issue queue (a pair is one entry), two-stage wakeup/select,
  age-based select over 8 ports (6 integer, 2 FP), speculative wakeup of load consumers
  with squash and replay, deadlock breaker, last-arriving-operand feedback.
- Execute: two ALU lanes with waiting stations, branch unit, pipelined multiplier,
  radix-4 iterative divider with early termination, the two FP lanes, integer and FP
  register files and bypass networks.
- Load-store unit: 32/24-entry load/store queues, forwarding with partial-overlap wait,
  speculation past unknown store addresses with ordering-violation flush, store-set
  predictor indexed by PC (1,024-entry SSIT) whose predicted loads wait in the scheduler
  for their store's address, LR/SC and AMOs at the ROB head, uncached I/O accesses.
- L1 caches: 32 KiB 4-way I-cache with next-line prefetch; 32 KiB 8-way write-back
  D-cache with word-skewed banks, 8 MSHRs with secondary-miss merging, write-back buffer,
  AMO ALU, walker port.
- MMU: 32-entry ITLB and DTLB with ASIDs, 1024-entry L2 TLB in RAM, two page walkers
  through the D-cache, sfence.vma by address and ASID.
- 128-bit AXI4 master with 8 read and 8 write IDs, out-of-order completion, line refills
  critical beat first (WRAP) with early restart of the waiting load or fetch, AxPROT from
  the access's privilege, bus errors as access faults, protocol violations of the slave
  dropped and recorded in `mwhbuserr`, asynchronous bridge to the system clock.
- Observability: 8 programmable hpmcounters over the event list of the registers chapter
  (every event defined exactly there), with Sscofpmf overflow flags, mode inhibits
  (MINH, SINH, UINH), `scountovf` and the local counter-overflow interrupt (13, delegable
  to S); top-down accounting of the dispatch slots (retiring, bad speculation, front-end
  bound, memory bound, core bound; events 80 to 85, adding up to width x cycles); and
  misprediction-restart counters (restarts, their cycles and those over 14 cycles, split
  by whether the correct-path fetch hit in the I-cache and ITLB; events 88 to 93).
  Four Sdtrig `mcontrol6` triggers (`tselect`, `tdata1` to `tdata3`, `tinfo`) on
  execute, load and store addresses (equal, greater or equal, less than, NAPOT, chains
  of two) with breakpoint or debug-mode action; `dcsr.cause` 2 (trigger) and 5 (halt
  out of reset). Commit trace port; custom CSRs `mwhctl` (feature enables, including
  macro-op grouping) and `mwhbuserr`.

- F and D (chapter "F and D in the core"): a separate FP physical register file (96 x 64
  at vision-host, 48 at bringup-min) with its own map table, free list and committed map,
  checkpointed with the integer map in the same branch checkpoints; two FP issue ports in
  the one issue queue (P6: FMA pipe 0, compares, min/max, classify, sign injection,
  FP-to-integer moves and conversions; P7: FMA pipe 1, divide and square root,
  integer-to-FP moves and conversions) with result-slot reservation per port; FLW, FLD,
  FSW, FSD and the RVC forms through the load and store pipelines (FLW NaN-boxed, store
  forwarding as for integer accesses); fflags accrued at commit, `frm`, `fcsr`,
  `mstatus.FS` with Dirty tracking and SD, `misa` F and D; illegal instructions when FS is
  Off or the rounding mode is reserved. FP pairs: a dependent pair of FMA-pipe operations
  is one issue-queue entry with one destination tag, the tail waiting in a station in
  front of its FMA pipe and entering it with the head's result forwarded (the detector's
  refusal rules apply, plus a refusal when the pair's sources do not fit the entry's three
  source fields); events 94 to 98 count FP issue, FP pairs formed and refused, FP register
  stalls and F and D instructions retired.
- The FP execution units (`rtl/fpu`): a fully pipelined FMA pipe (binary32 and binary64,
  four stages, one operation a cycle, all five rounding modes, subnormals in hardware,
  tininess after rounding); divide and square root (four radix-2 SRT steps a cycle, 13 /
  20 cycles, early out for special operands); the non-arithmetic unit (2 cycles) and the
  conversion unit (2 cycles). Each is also checked alone against the host's IEEE
  arithmetic through DPI-C (`fpu_fma`, `fpu_fma_pairs`, `fpu_divsqrt`, `fpu_misc`,
  `fpu_cvt`) and synthesized alone (syn/README.rst; FPU chapter of doc/).

## Configurations

One top-level parameter, `CONFIG`, selects a record of `rtl/pkg/wh_cfg_pkg.sv`:

| field | vision-host (`CONFIG=0`) | bringup-min (`CONFIG=1`) |
|---|---|---|
| decode/rename/dispatch/commit width | 4 | 2 |
| physical registers, integer / FP | 128 / 96 | 48 / 48 |
| ROB | 128 | 24 |
| issue queue (a pair is one entry) | 48 | 8 |
| load / store queue | 32 / 24 | 4 / 4 |
| branch checkpoints | 16 | 4 |
| L1 I: size, ways | 32 KiB, 4 | 4 KiB, 2 |
| L1 D: size, ways, MSHRs | 32 KiB, 8, 8 | 4 KiB, 2, 2 |
| I/D TLB, L2 TLB, walkers | 32/32, 1024, 2 | 8/8, 32, 1 |
| BTB, direction predictor, RAS | 512, 4K, 16 | 64, 512, 8 |

## Test command

```
make ci
```

runs `lint` (Verilator `-Wall` and slang on each configuration, Verible's format check),
`test` (the program build with its QEMU check, then every test of `dv/tests.list`: unit
benches and top-level tests of both configurations, built once with line and branch
coverage), `elab` (Yosys, no latch, loop, undriven or multiply driven net), `coverage`
(line and branch coverage of `rtl/` from those runs, at least 90% each, and the test
plan's cover points), `formal` (SymbiYosys proofs of arbiters, FIFOs, credit counter, age
matrix and encoders, `dv/formal/README.rst`) and `mutants` (the 30 deliberate test bugs
of `dv/mutants/mutants.list`, each on a copy of the tree), and ends with a line
`N passed, N failed`. Tests listed in `dv/known_failures.list` run and are reported but
do not fail it. `.ci/run` installs the packages it needs (`gcc-riscv64-unknown-elf`,
`qemu-system-misc`, `python3`, `make`, `ccache`), checks the tools installed outside the
package manager, and runs the same command. It runs up to one job per processor (at most
8; `JOBS=2` for two). Run time: `.ci/run` on a clean clone of this tree on an 8-processor
machine took 52 min 35 s and `make test` alone 252 CPU-minutes, so on two processors it
would exceed the 120-minute limit (an estimate from the CPU time, not run there; known
issues, CI time). `dv/run_tests.sh` starts
the largest builds first (the two top-level benches), starts each test as soon as its
build has ended and the longest first (from the instructions of its programs or random
stream), and keeps each build's and run's wall, user and system seconds in its folder
(file `time`); `make mutants` builds a mutant's test as the test run builds it (with
coverage) from the tree's compiler cache, so that only the C++ the mutant changes is
compiled again (`make mutant-m17`: 10 CPU-seconds instead of 97 for a plain build with an
empty cache). Tried and not taken: the C++ of a build at `-O1` (no faster to compile than
Verilator's `-Os`) or `-O0` (the D-cache bench in 28 instead of 48 CPU-seconds, but its
run 6.5 times slower).

Outside `make ci`: `make regress SEEDS=N` (the random top-level test on N more seeds in
each configuration, from seed 1000; test plan, section Random streams), `make gl` (the
gate-level check of bringup-min's synthesized netlist in Icarus, `dv/gl`), `make
formal-faults`, `make synth` and `make pnr` (OpenROAD flow for ASAP7; `syn/README.rst`).
The chapter Verification environment, section Sign-off checks, describes coverage, cover
points, formal, mutants and the gate-level check.

The top-level bench (`dv/tb`) checks every retired instruction of the commit trace
against the transaction-level reference model (`dv/model`) and, for the directed
programs, against the commit log of an independent ISA simulator. **QEMU replaces Spike**
there: Spike is not served by the package registries these machines reach, and QEMU's
`virt` machine (`qemu-system-riscv64`, from Debian's `qemu-system-misc`) is the nearest
served one; `dv/tests/scripts` turns its execution log into the commit-log format. The
bench's memory map matches the `virt` machine's RAM base and test finisher, so one ELF
runs on both.

## Measured results

Vision-host, 100-cycle test memory, from the core's counters as read by the programs (the
bench prints them as `tb: PERF` lines). Each figure names the test of `make test` that
measured it (`make test TESTS=<test>`). A met target is a check: its test fails when the
figure misses it.

| target (requirements) | figure | test |
|---|---|---|
| dependent single-cycle adds, grouping on: at least 0.9 per cycle per chain | 0.978 (checked) | `top_vision_host_add_chain` |
| the same with grouping off (0.5 expected) | 0.499 (checked: at most 0.5) | `top_vision_host_add_chain_nogroup` |
| L1-hit load to its consumer: 3 cycles | 2.990 cycles per load, slope between a 1024- and a 512-load run (checked: 3 per load within 8 cycles over the 512 extra loads, since the two regions' boundaries differ by a few cycles); 3.06 with the region's setup | `top_vision_host_load_use` |
| streaming loads missing the L1: at least 4 bytes per cycle from AXI | 4.177 (checked; whole core; 4.26 for the D-cache, BIU and bridge alone before the timing fixes, 4.19 after) | `top_vision_host_stream` (`dcache_stream_vision_host`) |
| (no target) miss latency of an isolated load, S+3 request to data, critical beat first with early restart | 116.6 cycles (122.9 with the line installed before the replay) | `dcache_stream_vision_host` (D-cache, BIU and bridge) |
| mispredict: redirect the cycle after resolution, at most 14 cycles to correct-path issue (restarts whose correct-path fetch hits in the I-cache and ITLB) | from the restart counters (events 88 to 90) over the kernels' measured regions: 753 hit restarts, mean 9.84 (sort), 11.22 (crc32), 9.38 (linked list), 9.06 (matrix multiply) cycles; 2 over 14 (one in crc32, one in the linked list): not met. The bench's own measurement agrees with the counters in every top-level test | `top_vision_host_kernels_ipc` (`tb: PERF <kernel>: mispredict restart counters`) |
| integer kernels, geometric-mean IPC at least 1.5 | 1.548 (sort 1.797, crc32 0.924, linked list 1.484, matrix multiply 2.330; checked) | `top_vision_host_kernels_ipc` |
| store-set predictor: recurring store-to-load alias, fewer than 1 ordering violation per 1,000 iterations after warm-up (architecture decisions) | 0.977 at vision-host (4 in 4,096 iterations, 4,088 loads held): met, by a small margin; 0.488 at bringup-min (2; 4,111 held) | `top_vision_host_stset_alias`, `top_bringup_min_stset_alias` |
| 400 MHz core clock on ASAP7 | met after synthesis, before placement: worst setup slack +89.8 ps for the whole vision-host core with F and D (2,038,565 cells; worst path rename's checkpoint state into the scheduler's free count; the worst F and D path +158.8 ps, the FP convert unit's result valid into the issue queue's wakeup), on the tree before the scheduler's load-resolution change and the execute block splits (syn/README.rst, "Whole core with F and D"); +144.8 ps for the integer-only core. No layout of vision-host | `make synth` (`syn/README.rst`) |

These figures are from the `.ci/run` of this tree (its test runs are built with coverage,
which changes no cycle). The timing fixes of syn/README.rst (load resolution in S+5, the
D-cache sequencer's registered start) cost the kernels 1.552 to 1.548 and streaming 4.215
to 4.177 bytes a cycle; add chain and load to use are unchanged.

Before the front-end work of this release the kernels gave 1.436 (sort 1.695, crc32 0.925,
linked list 1.485, matrix multiply 1.824), with the same test.

F and D (no targets are stated): a chain of dependent FP operations that pair runs at
0.250 instructions a cycle with grouping on (4,100 FP pairs formed) and off
(`top_vision_host_fp_pair_chain`, `top_vision_host_fp_pair_chain_nogroup`; the integer
add chain of the same program 0.980 and 0.499), and the single-precision matrix multiply
from L1 at IPC 2.132 with FP pair rate 0.000 (0 FP pairs formed, 51,200 F and D
instructions retired in the region; `top_vision_host_fp_matmul`). The kernel's FMADD.S
accumulator chain has an FMA tail candidate at every step, but the detector refuses each
for its sources (decode chapter, pairing rule 7: an R4 head fills the issue-queue entry's
three source fields, and the tail's two loaded operands would need two more; 15,286
refusals over the run, event 96), so the kernel forms no FP pair by the specification;
FMA-class pairs that fit the entry form in `top_vision_host_fp_pair_corners`. These are
figures of a `make test` run of those tests on this tree, not of the `.ci/run` above.
Bringup-min: FP chain 0.250 both ways (4,084 FP pairs), matrix multiply IPC 1.029, pair
rate 0.000 (`top_bringup_min_fp_pair_chain`, `_nogroup`, `top_bringup_min_fp_matmul`).
The kernel figures of the `.ci/run` of the F and D tree are unchanged (geometric
mean 1.548, `top_vision_host_kernels_ipc`).

Bringup-min prints the same figures (no targets are stated for it): add chain 0.989 per
cycle (`top_bringup_min_add_chain`), 0.499 with grouping off
(`top_bringup_min_add_chain_nogroup`), load to use 3.10 cycles per load for the long run
with its setup (`top_bringup_min_load_use`; its slope, 2.75, is not a load-to-use figure:
the short run carries more setup than the long one there, not analysed), streaming 1.05
bytes a cycle (2 MSHRs; `top_bringup_min_stream`), kernels sort 1.190, crc32 0.888, linked
list 0.085 (its 8 KiB of nodes miss the 4 KiB D-cache), matrix multiply 1.259, geometric
mean 0.580 (`top_bringup_min_kernels_ipc`).

The divider's latency against operand width (accept to result, `execute_fu`): 4 cycles for a
1- or 2-bit dividend, 11 for 16 bits, 19 for 32, 27 for 48, 35 for 64 (divisor of one bit;
radix 4, early termination on the leading zeros).

## Known issues

- Crossing macro-op pairs: formation pairs a head whose tail lies after the tail of an
  earlier pair whose span holds that head (the detector's cycle heuristic does not refuse
  it). When the two tails read each other's heads, each pair waits on the other's MOP tag;
  both are split at the ROB head and the first split tail issues only once it is the
  oldest instruction (the scheduler's ROB-head request). Correct, but such a couple runs in
  commit order; refusing crossing pairs in formation is not done.
- Integer kernels: the geometric mean (1.548) meets the 1.5 target by 3 %. Measured
  losses left in the back end: the CRC loop (0.93) runs 10 to 11 cycles an iteration
  against its 9-cycle dependence chain, because a shift woken with the chain's pair is
  bound to the same ALU port and issued first (one cycle an iteration), and because a
  group split by a full issue queue (full for about 40 % of the cycles) dispatches a
  pending pair's head alone; the linked-list walk (1.48) takes 4 cycles a node instead of
  3 because the load of the node's value and the pointer load share the one load port and
  the older is selected first; the sort (1.78) saturates the branch resolution port, and
  about half of its loads replay on bank conflicts with the store drain.
- The scheduler's 400 MHz structure (broadcasts not qualified in their own cycle, a
  conservative free count) cost the CRC kernel 0.5 % on its own (44,544 against 44,304
  cycles, the same test on the RTL before and after that change); the cause has not been
  found.
- Misprediction restart: the restart counters (events 88 to 93) measure from resolution
  to the first issue of an instruction younger than the killed branch; the bench's
  independent measurement agrees with them in every top-level test. Most restarts take 9
  cycles, but two hit restarts of the kernels' measured regions (one in crc32, one in the
  linked list, of 753) are longer than the 14-cycle target, so the target is not met;
  their cause has not been analysed. The bench also reports apart the restarts that older
  instructions held up (every correct-path instruction waiting for an older result or the
  ROB head, or dispatch stalled on a full resource); the counters do not separate those.
  A restart counts as a miss restart when an
  I-cache demand miss or an ITLB miss is reported while it is open, which also counts a
  miss of a later correct-path block before the first issue (registers chapter,
  "Misprediction restarts").
- D-cache forward progress: a miss that finds every MSHR busy is replayed, and no MSHR is
  reserved for a miss that keeps losing the race for a freed one. In the core the load
  queue is finite and frees in order, so younger misses run out and a waiting load gets an
  MSHR; that bound is an argument, not a test. The D-cache bench's seeds that failed on
  it (`dcache_bringup_min_s21`, `_s25`) and on a PTE load killed 2,000 times
  (`dcache_bringup_min_s2`) pass since the bench no longer commits stores behind a pending
  LR, SC or AMO (the core never does: such an access is the ROB head and waits for the
  older stores to drain); the atomic, which the cache issues only with its store pipeline
  empty, had waited behind an endless stream of younger stores. 40 further bringup-min
  seeds run by hand passed (`+seed=<hex>` on the bench's binary).
- `top_*_misaligned` fails its QEMU comparison: QEMU performs misaligned loads and stores
  that the core (and the reference model) trap on, both allowed by the architecture; the
  reference-model comparison passes up to that point.
- Timing: the whole vision-host core with F and D meets 2.5 ns at the slow corner after
  synthesis (`make synth`, +89.8 ps, syn/README.rst "Whole core with F and D"; the
  integer-only core +144.8 ps, -713.2 ps before the timing fixes), before placement and
  without wires or buffer trees, so the margin is small; the vision-host core has not
  been laid out. That run is of the tree before the scheduler's load-resolution decode in
  allocation and select and the execute block splits, which were synthesized unit by unit
  only. The fixes (load resolution and the LSU's non-speculative wakeup from
  registers, resolution in S+5; the D-cache sequencer started from registers) cost the
  kernels 1.552 to 1.548 and streaming 4.215 to 4.177 bytes a cycle (syn/README.rst).
- Layout: bringup-min is 700,159 cells after synthesis (the flop-array tree), so its
  layout runs unit by unit (`make pnr`, syn/README.rst "Layout, unit by unit"): the bus
  interface (3,420 cells, `make pnr PNR_TOPS=wh_syn_biu`) passes: every net routed, no
  router DRC violation, worst setup slack +540.4 ps (WC) and +792.7 ps (BC), worst hold
  slack +102.9 ps and +51.1 ps at 400 MHz; the AXI bridge passed in the previous round.
  So does the PMU (10,193 cells, `make pnr PNR_TOPS=wh_syn_pmu`, its second run after
  the first was killed in detailed routing for lack of memory on the shared machine):
  setup +274.4 ps (WC) and +629.5 ps (BC), hold +100.0 ps and +49.6 ps. So does the CSR
  unit (11,531 cells, `make pnr PNR_TOPS=wh_syn_csr`): setup +58.2 ps (WC) and +556.7 ps
  (BC), hold +95.0 ps and +47.6 ps. The MMU (`make pnr PNR_TOPS=wh_syn_mmu JOBS=2`, on
  the integer-only tree) went through placement, clock tree synthesis and global routing
  (worst setup slack +408.8 ps at WC after global routing) and was stopped in its first
  detailed-routing iteration after 106 minutes (3,042 violations at 70 %) to leave the
  machine to a CI run: not passed; these units are unchanged by F and D except the CSR
  unit (fflags, frm, fcsr, FS), whose layout is of the tree before them.
  The D-cache, execute, front end, scheduler, rename, decode, LSU, ROB and I-cache have
  not been laid out (an hour to seven hours each on this machine unshared; they have no
  bringup-min wrapper); `make pnr` has not passed as one target.
- Not synthesized: the level-0 BTB and IF2 redirect logic.
- Non-coherent memory system: only the hardware A/D update of a PTE is atomic with
  respect to other bus masters (made at memory with an AXI exclusive pair after the D-cache
  gives the line up; integration chapter, "Exclusive accesses"). Everything else stays
  non-coherent: ordinary cached loads and stores, LR/SC and AMOs (atomic with respect to
  this core only), the PTE reads of page walks (a PTE that another master rewrites while
  its line is cached is not seen until the line leaves the cache), and instruction fetch.
  Cacheable data shared with another master needs software maintenance, and the core has
  no cache-maintenance instructions (`fence.i` writes dirty D-cache lines back but
  invalidates none), so shared buffers belong in the I/O region. No PMP.
- A/D update at memory: on an interconnect without an exclusive monitor (OKAY to the
  exclusive read) the update is an ordinary write after the compare, atomic only with
  respect to this core; after 16 exclusive writes in a row answered OKAY the walk ends in
  an access fault. The store drain waits for the two or three bus round trips of each A/D
  update, and loads that miss the PTE's line replay (as bank conflicts) until it ends.
  `top_bringup_min_mmu_pte_rewrite` does not reach the compare-and-set (its walk already
  reads the rewritten PTE from memory); only `top_vision_host_mmu_pte_rewrite` runs the
  path where the compare-and-set at memory finds another master's PTE. The lost-write
  error after 16 refusals in a row is not reached by any test. Only the top-level AXI
  agent has an exclusive monitor; the unit benches' memory
  (D-cache bench) answers OKAY, so there the fallback write is what runs.
- A store to a page whose D bit is clear waits until it is the ROB head before its walk
  sets D (stores proven free of older branches and exceptions earlier are not used); a
  walk whose A/D compare-and-set fails restarts from the root.
- `top_bringup_min_lrsc_evict` does not detect a missing LR line hold (with the hold cut
  to one cycle it still passes: the 4-entry load queue keeps too few misses in flight);
  `top_vision_host_lrsc_evict` and `dcache_resv_*` do.
- The reference model does not model the loss of a reservation by the eviction of its
  line: it takes an SC that the core reports failed as failed, so it cannot tell a
  reservation lost by eviction from one lost by a fault (an SC with destination x0 is not
  checked this way at all).
- MOP detector: a harmful mark (last-arriving-operand feedback) stays until the MPT entry
  is replaced, so one late operand refuses a pair for good: in the sort kernel 6 reports
  gave 17,639 refusals (`top_vision_host_sort`).
- Instruction fetch from the debug module page is uncached, one 16-byte block per bus
  round trip: debug-mode code runs slowly.
- `AxPROT` bit 0 of a D-cache refill for a committed store is the privilege in force when
  the store drains from the store queue, not the one it committed in: a store that drains
  after a trap or an xRET changed the privilege refills with the new one (the store drain
  interface carries no privilege). The top-level attribute check accepts that.
- A slave that drops the end of a burst whose `RLAST` was missing, or never answers a write
  whose early response was dropped, takes that AXI ID out of use for good (integration
  chapter, "Errors").
- Early restart serves LSU loads only: page walks, LR, SC and AMOs wait for the install of
  the line; the I-cache prefetch buffer answers no fetch before a demand claims it.
- Event 31 (D-cache secondary misses): `top_*_pmu_dcache_secondary` checks merges of loads
  within the critical beat and that their line-buffer answers are not counted; a load
  sent back in its MSHR's notification cycle, a merge again after an early restart that
  did not bring the load's doubleword, and page-walk reads are excluded or counted by
  the logic as the registers chapter defines, but no test reaches those cases.
- Debug triggers: the decode and LSU unit benches run with every trigger disabled; the
  trigger compares, chains and the cancelled access of a fired load or store trigger are
  checked only by the top-level programs (`triggers`, `triggers_chain`,
  `debug_triggers`) against the reference model.
- While a load waits for a free MSHR, the early-restart pulses of all MSHRs are held until
  the next install, so under MSHR-full pressure loads wait for the install.
- A write response that a slave sends before the write's last data beat is dropped as a
  protocol violation and nothing completes that write afterwards: the write-back buffer
  entry, and a miss to its line, then wait for good (a compliant slave never does this).
- CI time on two processors: `.ci/run` on a clean clone of this tree on the 8-processor
  machine took 52 min 35 s (lint 31 s, test 2,172 s, elab 99 s, coverage 18 s, formal
  290 s, mutants 542 s; 330 passed, 0 failed). The CPU time of `make test` alone (the time
  files of `dv/run_tests.sh`) was 252 minutes: builds 6,972 s (the vision-host top-level
  bench 1,158 s, bringup-min's 389 s, the other 71 builds 5,425 s, the largest the
  scheduler bench 616 s, the flop-array bench 477 s and the rename F and D bench 389 s),
  the 140 top-level runs 7,969 s, the 84 other runs 171 s. On two processors that is at
  least 126 minutes for `make test`, over the 120-minute limit (not run on such a
  machine), and far above the half-hour aim. The top-level builds now compile with half
  of JOBS processes each (`dv/run_tests.sh`), which took the test phase from 4,749 s
  (`JOBS=5`, one compile process a build) to 2,172 s here; Verilator concatenates a
  build's C++ into as many files as compile processes, and one of them holds most of the
  work (the vision-host build: 713 s wall for 1,158 s of CPU at four processes). Not yet
  done: compiling the unit benches whose runs are short without optimization, the
  compile cost of the largest unit benches, balanced output groups, and a faster
  top-level simulation.
  Simulation speed of the top-level bench, built as `make ci` builds it (`make test
  COVERAGE=1 TESTS=<test>`; core cycles from the `$finish` time of the run's Verilator
  summary line, per CPU second of that line; pairs of runs of the old and the new build,
  each pair side by side on the loaded build machine, where one run's CPU time varies by
  up to 20 %): `top_vision_host_random_s1` 1,974 and 1,795 before, 2,316 and 2,170 after
  (1.17 and 1.21 times); `top_vision_host_random_deep_s11` 1,981 and 1,914 before, 2,316
  and 2,227 after (1.17, 1.16); `top_bringup_min_random_s1` 4,356, 4,479 and 4,143 before,
  4,911, 5,093 and 4,680 after (1.13, 1.14, 1.13). Single `make test` runs made at
  different times did not show the difference for vision-host (2,478 and 2,577 before,
  2,427 and 2,442 after). The vision-host build took 1,770 CPU seconds before and 1,231
  after (1,289 and 1,061 s wall, four compile processes; also subject to the load). The
  change: seven false combinational loops that Verilator saw in the coverage build only
  (blocks that drive a register-file read address and take its data, the ALU lane's block
  around the ALU, the FMA's leading-one detector) made it evaluate their logic twice and
  run the largest combinational functions again in the same cycle; the blocks are split,
  with the same logic. About 85 % of the run time is the core's own evaluation, once per
  core cycle (Verilator evaluates every block at every edge), so the speed is set by the
  size of the core's logic with its coverage counters: the aim of three times the speed is
  not reached. Tried and not taken: `-O2` instead of Verilator's `-Os` for the generated
  C++ (bringup-min, beside the third pair: 4,428 cycles per CPU second against 4,680, and
  515 CPU seconds of C++ compile against about 424; not finished at vision-host).
  Verification chapter, section Simulation speed.
- The gate-level check (`make gl`) fails: the whole 700,159-cell netlist compiles in
  Icarus (7.1 GB peak) and runs from X, but at core cycle 30 `m_axi_arvalid` is high with
  an unknown AR ID, size, burst and address bits, before any instruction retires, so the
  program has not run on the netlist either. The first unknown is bit 0 of the I-cache
  miss unit's prefetch-probe line and set registers (no reset), loaded with the first miss;
  the probe's tag read, the prefetch state and the I-cache's memory request turn unknown
  two cycles later (`dv/gl/README.rst`). Those two registers are now reset (they feed
  the prefetch's compares with every demand). `make gl` on a netlist of that tree (before
  the timing fixes and the exclusive A/D update were merged; 79 s compile at 7.1 GB, 94 s
  run) leaves reset with the AXI outputs known and retires 34 instructions of `fencei`,
  then fails at core cycle 99 on an unknown `trace_valid`; that unknown has not been
  traced, so the check and the program both still fail. The program run in Verilator (2-state) was not
  tried on the whole netlist: it would need about 14 to 18 GB. `make gl` is outside `make ci`.
- Coverage figures count Verilator's line points (procedural blocks) and branch points;
  continuous assignments and conditional operators are not counted (`make coverage`:
  line 96.2 %, branch 98.9 % in the `.ci/run` of this tree, from 222 tests).
- Counter overflows are not predicted by the reference model: it accepts an overflow
  interrupt that the core takes and checks OF and LCOFIP one way (reference-model
  chapter).
- QEMU cannot run `sscofpmf` (QEMU 10 keeps `mie.LCOFIE` at 0 and hides a delegated
  LCOFIP from `sip`) nor `triggers` (it stops after returning to an instruction whose
  trigger was disabled); both are bench-only programs. `debug_triggers` runs on QEMU
  without the debug agent, so its bench test has no QEMU log comparison.
- `top_*_pmu_events` reads every event of the registers chapter through the hpmcounters
  (8 programmable counters, so 12 rounds of 8) and compares each with the bench's own
  figure (`wh_tb_event_ref`, from the commit trace and unit interfaces; rules in the test
  plan); both configurations pass. Before event 31 was corrected it failed there (184
  counted against a figure of 92 to 99 at vision-host, 295 against 96 to 112 at
  bringup-min). Weaknesses of the comparison: events 10 to 15, 17, 19, 24, 33, 35, 50,
  60 and 61 have no independent figure (decided inside a unit with nothing on an
  interface) and are read and printed only; 82 to 85 are compared only as their sum
  (against the slots less the retiring slots, within the ROB size); 16, 25 and 37 only
  as lower bounds, 51 and 56 to 59 only as upper bounds; within 5 cycles of a window's
  end or a privilege change a count may fall either way (the lo..hi range). Counts of 0
  in both configurations: 13, 14, 17 and 50 (no figure), 37, 51, 59 and 93 (compared);
  the workload does not reach those cases after its first round. S-mode and the SINH
  filter are not exercised, and no debug-mode entry happens in a window.
- Top-down accounting: the front-end-bound class also holds the slots that rename leaves
  empty while it waits for a pair's tail; the CPI stack printed for a kernel comes from
  counters read around the mcycle/minstret pair, so its slots exceed W x cycles of the
  region by the few hundred slots of those reads.
- F and D timing: the units that F and D changed meet 2.5 ns at the slow corner when
  synthesized alone, before placement (`make synth SYN_TOPS=...`; "Synthesis and
  timing", section "F and D units alone"): execute +276.7 ps (worst register path
  +510.0 ps: the FMA pipe's result valid through P6's result register and the integer
  bypass into the multiplier), the scheduler +37.3 ps (-385.1 ps before its
  load-resolution decode was repeated in allocation and select: `wakeup_i.ld_resolve` to
  the free count), the ROB +322.3 ps (the retire decision into `fflags_accrue`), the CSR
  unit +294.4 ps (fflags accrual +1,617.9 ps), rename +391.0 ps. The whole core with F and
  D (synthesized on the tree before the scheduler change) meets 2.5 ns at +89.8 ps; its
  worst F and D path is +158.8 ps (the FP convert unit's result valid into the issue
  queue's wakeup), so the cross-unit paths (ROB retire into the CSR unit's fflags, the FP
  result registers into the other units) meet there. It stays a known issue: the margins
  are thin (the scheduler alone +37.3 ps, set by unbuffered nets of fanout over 230) and
  nothing has been placed. The FMA pipe's own waiting
  station, tied off by execute, is still synthesized (5,297 cells a pipe).
- FP pairs: the FMA pipe's own waiting station takes a tail whose head result feeds one
  operand (`fma_tail_t.src`), but a tail may read the head in two or three operands
  (`fmul f2, f1, f1` after a head writing f1). Execute therefore holds FP tails in a
  station of its own in front of the pipe (`wh_execute_fp_ws`, same timing, the head's
  result forwarded into every linked operand) and ties the pipe's station off: two rings
  where one with a link mask would do. A dependent FP pair chain runs at the ungrouped
  rate (0.250 instructions a cycle both ways, `top_vision_host_fp_pair_chain` and
  `_nogroup`): the pair's one broadcast is timed for its tail's result, so FP pairs save
  issue-queue entries and broadcasts, not latency. No FP target is stated.
- F and D checks: the unit benches of decode, rename, the ROB and the CSR unit gained F
  and D checks written by the designers of those units. Decode, the CSR unit and the
  ROB's accrual also have independent ones (`decode_fp_*` against a field-by-field F and
  D decode reference of its own, `csr_fp_*` against an FP-state model of its own,
  `rob_fp_*` with an accrual monitor that takes the retiring entries from the ROB's own
  commit slots; `rob_fp_retire_*`, directed phases against a retirement reference of its
  own), and so has rename (`rename_fp_*`, directed phases against a reference of the FP
  map, free list, checkpoints and pairs). The scheduler's unit
  bench (`wh_issue`) checks the FP scheduling rules (P6 and P7, class-separated tags, FP
  pairs, result slots, the FP divider's handshakes) every cycle against its model of the
  scheduler chapter. Beyond these, the FP logic is checked independently at the top level
  (the reference model on every retired instruction, QEMU's log for the directed
  programs). The model's rounding arithmetic is the FP unit benches' DPI-C
  host-IEEE reference, so an error there would not show as a mismatch (the test
  programs' expected values come from a separate exact IEEE implementation of the test
  generator, and QEMU agrees). QEMU 10.0 leaves FS Clean after FEQ, FLT, FLE and FCVT to
  an integer, where the design sets it Dirty (allowed); only the model checks that rule.
- F and D tests: every directed FP program and every random FP seed passes in both
  configurations in the `.ci/run` of this tree (below, CI time); none is a known failure.
  `top_*_fp_matmul` and `top_*_pmu_fp_events` failed before on the bench's side: the event
  reference had computed event 98 from the trace but compared it as a unit-interface event
  (figure 0), and required every integer event of `pmu_fp_events`; the FP pair candidate
  probe (`cg_fp_pair`) had taken the nearest writer of any operand as the only possible
  head, so it missed the kernel's FMA candidates, and it let a tail be a head. It now
  follows the decode chapter's pairing rule, so `fp_pair_chain` (FADD.D, FMUL.D
  alternating: every pair is add/mul) no longer hits the head-mul and tail-add points,
  which `fp_pair_corners` requires instead. The matrix multiply forms no FP pairs by the
  decode chapter's source-field rule (its FMADD head uses three source fields; 15,286
  refusals, event 96); `fp_pair_corners` forms FMA/FMA, FMUL/FMA and FMA/FADD pairs.
- FP pair coverage: `cg_fp_pair` counts candidates without the refusal rules and claims a
  candidate's head and tail as if the pair were allowed, so its counts differ from the
  core's pairs (8,192 FMA candidates in `fp_matmul`, where the core refuses 15,286 heads);
  the formed pairs by class come from the ROB probe (`c_fp_pair_formed_<head>_<tail>`),
  which matches a tail with the youngest retired FMA-class pair head whose destination
  it reads, a bench heuristic. The integer candidate probe (`cg_pair`) still takes the
  nearest writer of any source as the only possible head, narrower than the pairing
  rule; not changed.
- Long random streams: `top_*_random_deep_s17` and `top_*_random_fp_s32` are slow runs,
  not hangs. In the `.ci/run` of this tree (coverage builds) they took 744 s and 586 s of
  CPU time (s17, vision-host and bringup-min) and 449 s and 326 s (fp_s32), above the
  runner's former 600 s wall-clock guard, which they had hit before; the guard is now
  1,500 s (`dv/run_tests.sh`; a hang or livelock ends earlier at the bench's cycle
  watchdog) and they pass. s17 retires 265,418 instructions with 3,645 traps in 2,071,337
  core cycles at vision-host. Its stream is not the one that passed before F and D: the F
  and D generator added a randomized weight (`w_fp`, 0 without `+rand_fp`), which changed
  what `randomize()` draws for every seed, so the integer seeds no longer replay their
  earlier streams (the earlier seed-17 stream retired 257,845 instructions in 1,311,302
  cycles; the new one has 7,923 uncached accesses against 1,922 and 2,128 interrupts
  against 1,352). Run as one image, the cores before and after F and D take the same
  1,761,094 core cycles; the F and D core simulates about a third slower per cycle. The
  generator's stream length varies from 25,696 to 265,418 instructions between seeds (its
  recursive function, depth up to 24, calls the others, and loops of up to 72 iterations
  call it). The watchdog now also fails a run that retires only in the trap handlers or
  the debug ROM for 20,000 cycles (a livelock the no-retirement check does not see; the
  handlers of a directed program are not declared to it, so a livelock there still ends at
  the wall-clock guard) and prints progress lines every 500,000 cycles (verification
  chapter, Trace monitor, scoreboard, watchdog).
- No release 1.0 tag: `make pnr` has not passed (only four units of bringup-min are laid
  out, above) and the gate-level check fails (above), both conditions of a release.
- The unit chapters list further items not built under "Not implemented".
- Random streams: the reference model keeps its own memory; a bench component acting as
  another bus master must write through `wh_tb_env::external_write` to be seen by it.
  Covergroup hits of the random streams are printed by each test, not recorded in a
  coverage database (`make test` builds without `--coverage-user`).
