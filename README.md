# Whistler-CPU `wh_core`

`wh_core` is a 4-wide out-of-order RV64IMAFDC (Zicsr, Zifencei) application core with
M/S/U privilege modes and Sv39, a 128-entry reorder buffer, 32 KiB non-blocking L1
caches, a 128-bit AXI4 master port and a macro-op scheduler that issues dependent
single-cycle pairs back to back through a two-stage wakeup/select loop. Target: ASAP7,
400 MHz core clock, 250 MHz AXI clock.

The repository holds one design: RTL (`rtl/`), verification (`dv/`), the specification
(`doc/`, reStructuredText), the software interface (`sw/`), synthesis and layout settings
(`syn/`) and lint settings (`lint/`). What is not met, not built or known to fail is in one
list, the specification's chapter **Known issues** (`doc/known_issues.rst`).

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
                 |   |P0 ALU0+WS |P1 ALU1+WS |P2 BRU |P3 MUL/DIV |P4 LD |P5 ST |
                 |   |P6 FMA0, FP misc, cvt |P7 FMA1, FP div/sqrt, cvt       |
                 |     +--- integer 128x64 and FP 96x64 files + bypass ---+  |
                 |                                     LSU --> L1 D$ (8 MSHR, WBB)
                 |                   MMU: ITLB/DTLB, L2 TLB, walkers  |      |
                 |                   BIU: arbitration, AXI IDs <------+------+-- async
                 +---------------------------------------------------------+  bridge
                                                                                --> AXI4
```

## Features

- RV64IMAFDC, Zicsr, Zifencei; M, S and U modes with delegation, WFI, the interrupt
  inputs and a bus-error interrupt; Sv39 with hardware A/D update; debug mode (halt,
  resume, single step, dcsr/dpc) and four Sdtrig `mcontrol6` triggers.
- Front end: decoupled fetch target queue, 512-entry BTB with a 16-entry level-0 BTB,
  4K-entry global-history direction predictor, 16-entry return stack with exact repair,
  IF2 redirect of direct jumps, RVC alignment across 16-byte blocks.
- Decode with RVC expansion and illegal-instruction detection; macro-op detector over an
  8-instruction scope with the MOP pointer table (trained, invalidated on `fence.i`).
- Rename: 128 integer and 96 FP physical registers, 16 checkpoints restored in one cycle,
  macro-op formation with dependence conversion (integer and FP pairs).
- Scheduler: 48-entry issue queue (a pair is one entry), two-stage wakeup/select, age-based
  select over 8 ports, speculative wakeup of load consumers with squash and replay,
  deadlock breaker, last-arriving-operand feedback.
- Execute: two ALU lanes with waiting stations, branch unit, pipelined multiplier, radix-4
  divider; FP: two pipelined FMA pipes (binary32/64, all rounding modes, subnormals in
  hardware), divide and square root, conversions and the non-arithmetic unit.
- LSU: 32/24-entry load/store queues, forwarding with partial-overlap wait, speculation past
  unknown store addresses with ordering-violation flush, store-set predictor, LR/SC and AMOs,
  uncached I/O accesses.
- L1 caches: 32 KiB 4-way I-cache with next-line prefetch; 32 KiB 8-way write-back D-cache,
  8 MSHRs with secondary-miss merging, write-back buffer, critical beat first with early
  restart. Arrays in the platform's RAM macros wherever a macro shape holds them at half
  their bits or better (common-cells chapter).
- MMU: 32-entry ITLB and DTLB with ASIDs, 1024-entry L2 TLB, two page walkers, sfence.vma
  by address and ASID.
- 128-bit AXI4 master, 8 read and 8 write IDs, out-of-order completion, bus errors as access
  faults; every protocol violation of the slave recorded in `mwhbuserr` and the access it hit
  completed (a timeout releases an ID the slave left waiting); asynchronous bridge.
- Observability: 8 hpmcounters over the registers chapter's events, Sscofpmf, top-down slot
  accounting (events 80 to 85), misprediction-restart counters; commit trace port; custom
  CSRs `mwhctl` (feature enables, macro-op grouping on/off) and `mwhbuserr`.
- Software interface (`sw/`): the register header `wh_core_regs.h` and a freestanding
  performance-monitor driver `wh_pmu.c` (events, CPI stack, bus-error decode), used by the
  test programs.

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

## Measured results

Vision-host, 100-cycle test memory, from the core's own counters as read by the programs
(the bench prints them as `tb: PERF` lines). Each figure names what measured it; `make
test TESTS=<test>` runs one test. A met target is a check: its test fails when the figure
misses it. The figures are from the runs of these tests in the `.ci/run` of this tree's final
commit before its last documentation changes (verification chapter, "What was run"), which
change no cycle for being built with coverage. The test
plan chapter gives every other measured figure (F and D, bringup-min, the divider).

| target (requirements) | figure | measured by |
|---|---|---|
| dependent single-cycle adds, grouping on: at least 0.9 per cycle per chain | 0.978 (checked) | `top_vision_host_add_chain` |
| the same with grouping off (0.5 expected) | 0.499 (checked: at most 0.5) | `top_vision_host_add_chain_nogroup` |
| L1-hit load to its consumer: 3 cycles | 2.990 cycles per load, slope between a 1024- and a 512-load run (checked) | `top_vision_host_load_use` |
| streaming loads missing the L1: at least 4 bytes per cycle from AXI | 4.177 (checked) | `top_vision_host_stream` |
| mispredict: redirect the cycle after resolution, at most 14 cycles to correct-path issue | 746 hit restarts over the kernels' measured regions, mean 9.00 (sort), 11.22 (crc32), 9.36 (linked list), 9.03 (matrix multiply) cycles; 2 over 14 (one in crc32, one in the linked list): not met | `top_vision_host_kernels_ipc` |
| integer kernels, geometric-mean IPC at least 1.5 | 1.555 (sort 1.779, crc32 0.924, linked list 1.483, matrix multiply 2.399) (checked) | `top_vision_host_kernels_ipc` |
| 400 MHz core clock on ASAP7 | +146.7 ps worst setup slack after synthesis, before placement, of the whole vision-host core on this tree's RTL (synthesis notes, "Whole core on this RTL"); not laid out | `make synth` |

The synthesis notes (`syn/README.rst`) give the unit figures, the layouts of bringup-min
units (`make pnr`) and the macro choice of every RAM wrapper instance. A unit's ports have
one arrival budget per boundary signal, so the unit-by-unit figures add up to one period
in the assembled core, and minimum delays for hold (synthesis notes, "Port budgets"); with
them the PMU, the CSR unit, the bus interface, the D-cache, the LSU and the AXI bridge pass
`make pnr` at bringup-min.

## Test command

```
make ci
```

runs `lint` (Verilator `-Wall` and slang on each configuration, Verible's format check),
`test` (the program build with its QEMU check, then every test of `dv/tests.list`: unit
benches and top-level tests of both configurations, built with line and branch coverage of
`rtl/`), `elab` (Yosys: no latch, loop, undriven or multiply driven net), `coverage` (line
and branch coverage of `rtl/`, at least 90 % each, and the test plan's cover points),
`formal` (SymbiYosys proofs of arbiters, FIFOs, credit counter, age matrix and encoders)
and `mutants` (the 30 deliberate test bugs of `dv/mutants/mutants.list`, each on a copy of
the tree), and ends with `N passed, N failed`. Tests listed in `dv/known_failures.list`
run and are reported but do not fail it. `.ci/run` installs the packages it needs
(`gcc-riscv64-unknown-elf`, `qemu-system-misc`, `python3`, `make`, `ccache`), checks the
tools installed outside the package manager, and runs `make ci` with one job per
processor (at most 8).

CI time: not within the 90-minute aim on two processors: `.ci/run` of commit 43c8a6f under
`taskset -c 0,1` with `JOBS=2` (its time-out raised so that it ran to its end) passed in
128 min, `make test` alone 100 min, as the known-issues chapter says under "CI time on two
processors over the 90-minute aim", with the figure of each target; what was done for it:
verification chapter, section "CI time".

Outside `make ci`: `make regress SEEDS=N` (more random seeds), `make gl` (gate-level check
of bringup-min's netlist in Icarus), `make formal-faults`, `make synth` and `make pnr`.
The verification chapter describes the bench, the sign-off checks and the CI time.

The top-level bench (`dv/tb`) checks every retired instruction of the commit trace against
the transaction-level reference model (`dv/model`) and, for the directed programs, against
the commit log of an independent ISA simulator. **QEMU replaces Spike** there: Spike is not
served by the package registries these machines reach, and QEMU's `virt` machine
(`qemu-system-riscv64`, Debian's `qemu-system-misc`) is the nearest served one;
`dv/tests/scripts` turns its execution log into the commit-log format, and the bench's
memory map matches the `virt` machine's RAM base and test finisher, so one ELF runs on
both.
