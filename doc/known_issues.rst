Known issues
============

The one list of what is not met, not built or known to fail: each item is one
line and its reason. A figure names the make target that measured it; the
chapters named give the detail. A release has every feature and no data
corruption or hang in this list.

Release conditions
------------------

* **No release 1.0 tag.** Reason: the layout of every bringup-min unit
  (``make pnr``) and the gate-level check (``make gl``) have not passed on the
  delivered RTL, that of this tree (below); a release condition counts only
  what passed on it.
* **Layout of bringup-min not complete** (``make pnr``). Reason: bringup-min
  is past 40,000 cells, so it is laid out unit by unit; with the current port
  budgets the PMU, the CSR unit, the bus interface, the D-cache, the LSU and
  the AXI bridge passed on the delivered RTL ("Synthesis and timing", section
  "Layout, unit by unit"; the D-cache with +48.5 ps worst setup slack at WC,
  peak 16.9 GB in detailed routing); the MMU, ROB, rename and scheduler have
  not been laid out with them, and execute, front end, decode
  and I-cache have no bringup-min wrapper. Rename (52,641 cells after
  synthesis) and the scheduler (70,044) need more memory in detailed routing
  than the 23 GB build machine leaves beside other work (about 18 GB for
  60,000 cells).
* **The gate-level check fails** (``make gl``). Reason: on the bringup-min
  netlist of the RAM-macro tree (741,080 cells; a tree before commit 3e55b95,
  the bus interface's violation change, so it predates the delivered RTL) the
  run from X retires the first 34 instructions of ``fencei`` and stops on an
  unknown ``trace_valid``:
  the branch predictor's training decision reads a direction counter of the
  never-initialised counter RAM (``wh_bht``); with those counters forced, it
  stops at cycle 227 where a BTB way's unwritten position field, hidden in
  the RTL by the way's valid bit, reaches the taken position through the gates.
  Both need a change in ``rtl/frontend`` (a reset valid per counter row, or a
  default written after reset; the way's entry masked by its valid bit) and a
  new netlist (``dv/gl/README.rst``).
Targets
-------

* **Misprediction restart over 14 cycles.** Reason: two hit restarts of the
  kernels' measured regions (one in crc32, one in the linked list, of 746)
  take longer; their cause has not been analysed, and the restart counters do
  not yet separate restarts held up by older work
  (``top_vision_host_kernels_ipc``).
* **Integer kernels at 1.555, 4 % above the 1.5 target.** Reason: losses left
  in the back end (the CRC loop's ALU port binding, the linked list's shared
  load port, the sort's branch port and bank conflicts; integration chapter
  figures from ``top_vision_host_kernels_ipc``).
* **CI time on two processors over the 90-minute aim.** Reason: ``.ci/run``
  of commit 43c8a6f under ``taskset -c 0,1`` with ``JOBS=2`` (and
  ``CI_TIMEOUT=9000``, so that it ran to its end) passed, 370 passed and 0
  failed, in 128 min (``make test`` 6,012 s: builds 5,194 CPU-seconds, of which
  the two top-level builds 1,154, top-level runs 5,880, unit runs 631;
  ``make mutants`` 826 s, ``make formal`` 591 s, ``make elab`` 171 s,
  ``make lint`` 52 s, ``make coverage`` 35 s); its own 110-minute time-out
  would have ended it in ``make formal``. The vision-host core's synthesis ran
  on the other processors meanwhile. "Verification environment", section
  "CI time".

Design
------

* **No directed scheduler test for a pair head whose tail is killed after a
  speculative grant and whose issue is then replayed.** Reason: the case is
  reached only by ``top_vision_host_random_xinit_s2`` (the random stream of
  seed 4 with the random initial values of simulator seed 2), which deadlocked
  before the scheduler's entry kept its issue's load set in RF and EX; the
  scheduler bench ``wh_issue`` has no such sequence.
* **Crossing macro-op pairs are formed.** Reason: the detector's cycle
  heuristic does not refuse them; such a couple is split at the ROB head and
  runs in commit order (correct, slow).
* **A harmful mark in the MOP pointer table never decays.** Reason: one late
  operand refuses a pair until the entry is replaced (sort: 17,639 refusals
  from 6 reports, ``top_vision_host_sort``).
* **Two FP tail stations.** Reason: the FMA pipe's own waiting station takes a
  tail linked to one operand; execute holds FP tails in a station of its own
  (``wh_execute_fp_ws``) and ties the pipe's off, which is still synthesized
  (5,297 cells a pipe).
* **FP pairs save entries, not latency.** Reason: the pair's broadcast is timed
  for its tail; a dependent FP pair chain runs at 0.250 a cycle both ways
  (``top_vision_host_fp_pair_chain``); no FP target is stated.
* **Non-coherent memory system.** Reason: only the hardware A/D update is
  atomic with respect to other masters; cached data shared with another master
  belongs in the I/O region (no cache-maintenance instructions, no PMP).
* **A/D update without an exclusive monitor is atomic only to this core.**
  Reason: an OKAY answer to the exclusive read turns the update into an ordinary
  write; after 16 refusals in a row the walk ends in an access fault (no test
  reaches that case).
* **A store to a page with D clear waits for the ROB head before its walk.**
  Reason: stores proven free of older branches and exceptions earlier are not
  used; a walk whose compare-and-set fails restarts from the root.
* **An access of a failed D-cache line within 16 cycles of the failure gets
  its error.** Reason: the MSHR's error record answers every lookup of its
  line during its hold (``ERR_HOLD_CYCLES``), as for an access merged into the
  failed refill; it does not tell the woken accesses from new ones (D-cache
  chapter, "Errors").
* **D-cache forward progress rests on an argument.** Reason: no MSHR is
  reserved for a miss that keeps losing the race for a freed one; the finite,
  in-order load queue bounds it in the core (not a test).
* **Early restart serves LSU loads only.** Reason: page walks, LR, SC and AMOs
  wait for the line's install; the I-cache prefetch buffer answers no fetch
  before a demand claims it; under MSHR-full pressure the early-restart pulses
  are held until the next install.
* **A late response after its ID was reused is taken for the new access.**
  Reason: AXI gives no way to tell it apart once the bus interface's violation
  timeout has released the ID (bus interface chapter, "Protocol violations of
  the slave"); a single read then returns wrong data.
* **No response timeout for legal requests.** Reason: a slave that never
  answers a legal request holds that ID; only violations are timed out.
* **The bridge's write tracker may overflow after a write completes by
  timeout.** Reason: a slave that holds WREADY low for about 1,000 cycles
  while it accepts new write addresses could give the system side more than
  its 8 tracked writes (found by reasoning, no test).
* **AxPROT bit 0 of a store's refill is the privilege at drain time.** Reason:
  the store drain interface carries no privilege.
* **Debug-mode fetch is uncached, one block per bus round trip.** Reason: the
  debug module page is I/O; debug code runs slowly.
* **Not synthesized: the level-0 BTB and IF2 redirect logic alone.** Reason:
  synthesized only inside the whole core.
* **The load hit's S+4 path keeps about 100 ps of its period before
  placement** (``make synth SYN_TOPS="wh_syn_dcache wh_syn_lsu" JOBS=2`` at
  vision-host on the RTL of commit f81c3a9, which for both units is that of
  this tree, timed with the port budgets of commit 5ca72fb, those of this
  tree: worst setup slack LSU +15.4 ps, D-cache +56.7 ps; "Synthesis and
  timing", section "Units with the port budgets"). Reason: the DTLB response,
  the D-cache's tag compare and replay decision and the LSU's load-queue
  update are one cycle; it has not been laid out at vision-host.
* **The front end alone misses 400 MHz at its FTQ read ports by -430.8 ps**
  (``make synth SYN_TOPS=wh_syn_frontend JOBS=1``, RTL of 5947dfb, SDC of
  1447d00, before placement). Reason: the FTQ's read multiplexer takes 1,431 ps
  from index to data, against the 1,000 ps that the entries ``ftq_*.rd_idx``
  and ``ftq_*.rd_block_pc`` leave it; moving them needs the readers' sides
  (the ROB, execute, rename) timed with the budgets, which they have not been
  ("Synthesis and timing", section "Units with the port budgets").
* **Port budgets of decode, rename, execute and the ROB not measured, and the
  scheduler's incomplete** (``make synth``). Reason: these units have not been
  synthesized with the current constraints; their entries come from the RTL
  and earlier runs ("Synthesis and timing", section "Port budgets"); the
  scheduler alone misses by -77.7 ps at ``wakeup.div_wakeup``, which has the
  default 0.5 though execute drives it from a register (``make synth
  SYN_TOPS=wh_syn_issue``).
* **The redirect-to-ITLB path keeps 10 to 48 ps a segment** (``make synth
  SYN_TOPS="wh_icache wh_syn_mmu wh_syn_frontend"``: the redirect into
  ``icache_fetch.req_vaddr`` +48.1 ps, the I-cache's wires into
  ``itlb.req_vaddr`` +10.3 ps, the MMU's lookup +24.7 ps, before placement).
  Reason: the ROB's flush, the front end's redirect multiplexer and the ITLB's
  lookup and checks are one cycle.
* **Timing margins are thin.** Reason: the scheduler alone has +37.3 ps of
  worst setup slack after synthesis, before placement, set by unbuffered nets
  of fanout over 230 (``make synth SYN_TOPS=wh_issue`` on the tree of commit
  6e16363, whose scheduler RTL is that of this tree, with the 30 % port delays
  that the port budgets have since replaced; "Synthesis and timing", section
  "F and D units alone"); it has not been measured with the port budgets.
* The unit chapters list further items under "Not implemented".

Verification
------------

* **The top-level AXI-violation tests check the reports by kind, not each
  injection.** Reason: ``mwhbuserr`` keeps its first error until the handler
  clears it (``OVERFLOW`` for the others), so the test requires each kind
  reported at least once and every report to name an injected kind and
  ID; the record of a write-back answered early only is not told apart from
  the other kind-6 records and may be lost to ``OVERFLOW``. In ``biu``,
  ``biu_async`` and ``biu_async_reset`` every injection was reported (bus
  interface chapter, section "Tests").

* **``top_vision_host_axi_violations`` (seed 6) answers one write-back early
  only, in its final ``fence.i``.** Reason: the flat random stream keeps at
  most 4 cacheable lines a set in the 8-way vision-host D-cache, so without
  fences in its mix (seeds 6 and 9) nothing is evicted and every line write
  comes from the last ``fence.i``; ``top_vision_host_axi_violations_s7`` has
  them while the program runs.

* **The commit log of ``misaligned`` is not compared with QEMU's**
  (``top_*_misaligned`` run with ``+no_qemu=1``). Reason: QEMU performs the
  misaligned loads and stores that the core and the reference model trap on
  (both allowed by the architecture); the model and the program check the traps.
* **Counter overflows are checked one way.** Reason: the reference model
  accepts an overflow interrupt the core takes and does not predict it.
* **Some events have no independent figure in ``pmu_events``.** Reason: events
  10 to 15, 17, 19, 24, 33, 35, 50, 60 and 61 are decided inside a unit with
  nothing on an interface; 82 to 85 are compared as a sum; 16, 25, 37, 51 and
  56 to 59 only as bounds; 13, 14, 17, 37, 50, 51, 59 and 93 count 0; S-mode
  windows and SINH are not exercised.
* **Top-down front-end-bound slots include rename's wait for a pair's tail.**
  Reason: the class definition of the registers chapter. A kernel's printed CPI
  stack exceeds W x cycles of its region by the slots of the counter reads
  around the mcycle/minstret pair.
* **The scheduler's 400 MHz structure cost the CRC kernel 0.5 %.** Reason: not
  found (broadcasts not qualified in their own cycle, a conservative free
  count; 44,544 against 44,304 cycles, ``top_vision_host_kernels_ipc``).
* **Most F and D unit checks of decode, rename, the ROB and the CSR unit are
  the designers' own.** Reason: independent F and D benches exist beside them
  (``decode_fp_*``, ``rename_fp_*``, ``rob_fp_*``, ``csr_fp_*``) and the top
  level checks every FP result against the reference model and QEMU.
* **QEMU cannot run ``sscofpmf`` nor ``triggers``.** Reason: QEMU 10 keeps
  ``mie.LCOFIE`` at 0 and stops after returning to an instruction whose
  trigger was disabled; both are bench-only programs.
* **The FP reference arithmetic is the FP unit benches' host-IEEE DPI-C.**
  Reason: an error there would not show as a mismatch; the programs' expected
  values come from a separate exact IEEE implementation and QEMU agrees.
* **FP pair candidate probes are bench heuristics.** Reason: ``cg_fp_pair``
  counts candidates without the refusal rules; ``cg_pair`` takes the nearest
  writer of any source as the only possible head.
* **Load-to-use with load speculation off is not measured on the core.**
  Reason: ``wh_issue``'s stand-in LSU sends ``lsu_wakeup`` in S+4, a cycle
  before the core's LSU, so it checks 5 cycles from RF to RF where the core
  takes 6; the top-level run with ``mwhctl`` bit 1 clear is planned (test
  plan IQ-08).
* **``top_bringup_min_lrsc_evict`` does not detect a missing LR line hold.**
  Reason: its 4-entry load queue keeps too few misses in flight; the
  vision-host test and ``dcache_resv_*`` do.
* **The reference model does not model a reservation lost by eviction.**
  Reason: it takes an SC the core reports failed as failed.
* **Some event 31 cases are not reached.** Reason: a load sent back in its
  MSHR's notification cycle, a merge after an early restart without the
  load's doubleword, and page-walk reads have no test.
* **Debug triggers are checked only at the top level.** Reason: the decode and
  LSU unit benches run with every trigger disabled.
* **Random-stream covergroup hits are printed, not recorded.** Reason:
  ``make test`` builds without ``--coverage-user``.
* **Coverage counts line and branch points of procedural blocks only.**
  Reason: Verilator counts no continuous assignment or conditional operator.
* **A livelock in a directed program's handlers ends at the wall-clock
  guard.** Reason: those handlers are not declared to the watchdog's livelock
  check.
* **``frontend_bringup_min`` and ``bpu_bringup_min`` miss an event-class
  minimum with another simulator seed.** Reason: their stimulus comes from
  fixed seeds, but the design's random initial state follows
  ``+verilator+seed`` and changes the run; with ``+verilator+seed+2``
  ``frontend_bringup_min`` takes 1 fetch fault on a second parcel (minimum 3),
  with ``+verilator+seed+3`` ``bpu_bringup_min`` has 84 cycles with two
  resolutions (minimum 100); no checker fired in either run.
* **The checkers of the scheduler payload's flop arrays start at the bench's
  first reset.** Reason: ``wh_issue_payload`` ties the arrays' ``rst_n`` high,
  so their reset guard sees no reset of its own; ``tb_wh_core`` and
  ``tb_wh_issue`` declare their first reset released to the guards
  (``wh_chk_pkg``), and a bench that holds such a cell without declaring it
  fails at the guard's final check.
