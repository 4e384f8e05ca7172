Test plan
=========

This chapter maps every feature, corner case, performance target and sign-off
check of the requirements to the test, cover point or check that exercises it,
and gives its state. The tests are written from this specification, not from
the RTL; expected values come from the transaction-level reference model or
from an independent implementation, never from the design.

**The states in the tables are as of this document's last update.** They are
not produced by a tool; a row's state changes when its test lands or its result
changes, and the test output of ``make test`` is the record of the last run.

States
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - no test
     - Nothing that exercises the row exists yet.
   * - test written
     - The test or cover point exists in the repository; a passing run on
       the current design is not recorded here.
   * - passing
     - The test passes (or the cover point is hit) in the last recorded run.
   * - failing
     - The test fails; the row is also in the known-issues list with its
       reason.
   * - waived
     - Not run, for the reason given in the row. A waived check counts as not
       met.

A check that cannot run (missing tool or file, unparsed line, crash, time-out)
is failing, never passing or skipped.

Naming
------

* Unit benches: ``tb_<name>`` in ``dv/unit/<unit>/``, registered in
  ``dv/tests.list``.
* Top-level tests: the core bench ``tb_core`` (``dv/tb``) runs a program
  ``<name>`` from ``dv/tests/cases`` (C or assembly, built with
  riscv64-unknown-elf GCC), written below as ``top:<name>``; random
  instruction streams as ``rand:<name>/<seed>``.
* Cover points: ``cov_<group>.<point>`` in the covergroups of ``dv/tb``.
* Assertions: bound checkers ``wh_<module>_chk`` in ``dv/assert``.
* Every top-level program is also run on the ISA simulator (QEMU, which
  stands in for Spike because Spike is not packaged for the build machines);
  its commit log must match the trace port's log line for line up to the first
  interrupt or device-dependent value (``log-match`` below).

Common cells
------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - CC-01
     - ``wh_fifo_sync``: FWFT timing, full/empty, flush, any depth
     - ``tb_fifo_sync``, ``wh_fifo_sync_chk``
     - test written
   * - CC-02
     - ``wh_fifo_async``: Gray pointers, throughput one beat per slow cycle,
       both clock ratios
     - ``tb_fifo_async``, ``wh_fifo_async_chk``
     - test written
   * - CC-03
     - ``wh_sync_2ff``: latency, reset value
     - ``tb_sync_2ff``, ``wh_sync_2ff_chk``
     - test written
   * - CC-04
     - ``wh_reset_sync``: asynchronous assertion, synchronous release,
       ``test_en`` bypass
     - ``tb_reset_sync``, ``wh_reset_sync_chk``
     - test written
   * - CC-05
     - ``wh_sync_handshake``: value never torn, ``src_ready``
     - ``tb_sync_handshake``, ``wh_sync_handshake_chk``
     - test written
   * - CC-06
     - ``wh_clock_gate``: glitch-free enable, ``test_en``
     - ``tb_clock_gate``, ``wh_clock_gate_chk``
     - test written
   * - CC-07
     - ``wh_ram_1p``: registered read, hold, no write mask
     - ``tb_ram_1p``, ``wh_ram_1p_chk``
     - test written
   * - CC-08
     - ``wh_ram_1r1w``: same-address read returns old data
     - ``tb_ram_1r1w``, ``wh_ram_1r1w_chk``
     - test written
   * - CC-09
     - ``wh_arb_rr``: one-hot grant, fairness bound
     - ``tb_arb_rr``, ``wh_arb_rr_chk``
     - test written
   * - CC-10
     - ``wh_arb_fixed``: priority order
     - ``tb_arb_fixed``, ``wh_arb_fixed_chk``
     - test written
   * - CC-11
     - ``wh_age_matrix``: oldest requester per selector, same-cycle
       allocation order
     - ``tb_age_matrix``, ``wh_age_matrix_chk``
     - test written
   * - CC-12
     - ``wh_prio_enc``, ``wh_prio_enc_multi``: lowest K set bits
     - ``tb_prio_enc``, ``tb_prio_enc_multi``, ``wh_prio_enc_chk``,
       ``wh_prio_enc_multi_chk``
     - test written
   * - CC-13
     - ``wh_credit_counter``: underflow and overflow flagged
     - ``tb_credit_counter``, ``wh_credit_counter_chk``
     - test written

ISA and privilege
-----------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - ISA-01
     - RV64I: every instruction, all register combinations, ``x0`` rules
     - ``top:isa_rv64i``, ``rand:alu_mix``, log-match
     - no test
   * - ISA-02
     - M: multiply, divide, remainder incl. divide by zero and overflow
     - ``top:isa_rv64m``, ``rand:mdu_mix``, log-match
     - no test
   * - ISA-03
     - A: LR/SC, all AMOs, aq/rl forms, SC failure
     - ``top:isa_rv64a``, log-match
     - no test
   * - ISA-04
     - C: every RVC instruction and reserved encodings
     - ``tb_decode`` (exhaustive 16-bit space against the model's RVC
       expander), ``top:isa_rvc``
     - no test
   * - ISA-05
     - Zicsr: CSRRW/S/C and immediate forms, read-only and x0 rules
     - ``top:csr_access``, ``cov_trap.csr_illegal``
     - no test
   * - ISA-06
     - Zifencei: ``fence.i`` after stores of code (self-modifying code)
     - ``top:fencei_smc``
     - no test
   * - ISA-07
     - M/S/U modes, xRET, MPRV, SUM, MXR, TVM, TW, TSR
     - ``top:priv_mstatus`` (xRET field updates, MPRV cleared, TSR, TVM, TW),
       ``top:smode_kernel`` (M/S/U, MPRV, SUM, MXR)
     - test written
   * - ISA-08
     - Sv39 translation, three page sizes, permission and A/D rules
     - ``top:smode_kernel`` (4 KiB, 2 MiB and 1 GiB pages, U/R/W/X rules,
       A/D set by hardware), ``cov_mmu.page_size``
     - test written
   * - ISA-09
     - Every CSR of the registers chapter: reset value, WARL legalization,
       write masks, access rules
     - ``top:csr_reset``, ``top:csr_warl``
     - no test
   * - ISA-10
     - Exception causes and trap values (every code of the registers
       chapter), exception priority
     - ``top:exc_all``, ``cov_trap.cause``
     - no test
   * - ISA-11
     - Misaligned loads, stores and AMOs trap
     - ``top:exc_misaligned``
     - no test

Front end and branch prediction
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - FE-01
     - Decoupled FTQ: BP runs ahead of fetch; FTQ full stalls BP; entry kept
       to commit
     - ``tb_bpu``, ``cov_fe.ftq_full``
     - no test
   * - FE-02
     - 512-entry BTB (64 in bringup-min): hit, miss, replacement, false hit
       corrected at IF2
     - ``tb_bpu``, ``top:bp_btb_capacity``
     - no test
   * - FE-03
     - 4K-entry global-history direction predictor (512): training, history
       repair on mispredict and flush
     - ``tb_bpu``, ``top:bp_patterns``
     - no test
   * - FE-04
     - 16-entry return stack (8) with checkpointed top: calls, returns,
       overflow, repair after mispredict
     - ``tb_bpu``, ``top:bp_ras_depth``
     - no test
   * - FE-05
     - RVC alignment across 16-byte blocks: 32-bit instruction straddling a
       block and a page
     - ``tb_aligner``, ``cov_fe.straddle``, ``cov_fe.straddle_page``
     - no test
   * - FE-06
     - IF2 direct-jump correction (3-cycle redirect)
     - ``tb_aligner``, ``cov_fe.if2_redirect``
     - no test
   * - FE-07
     - Branch prediction disabled (``mwhctl`` bit 4): fall-through, no
       training
     - ``top:bp_disabled``
     - no test

Decode and MOP detection
------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - DE-01
     - RVC expansion
     - ``tb_decode``, ISA-04
     - no test
   * - DE-02
     - Illegal-instruction detection (reserved, F/D, privileged, CSR rules)
     - ``tb_decode``, ``top:exc_illegal``
     - no test
   * - DE-03
     - Detector: 8-instruction scope, one tail per head, nearest consumer
     - ``tb_mop`` (detector and formation against a pairing model),
       ``cov_pair.distance`` (offset 1 to 7)
     - no test
   * - DE-04
     - Refusal rules 1 to 6, each counted by its event
     - ``tb_mop``, ``cov_pair.refuse_reason``
     - no test
   * - DE-05
     - MPT lookup (IF0/IF1) and training; pointer per fetch block, ctrl bit
       across a taken direct transfer
     - ``tb_mop``, ``cov_pair.ctrl_bit``
     - no test
   * - DE-06
     - MPT invalidated on ``fence.i``; detector cleared
     - ``top:pair_corners`` (trained pair rewritten, fence.i, run again),
       ``top:fencei``, ``cov_pair.fencei_invalidate``
     - test written

Rename and MOP formation
------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - RN-01
     - 128 physical registers (48), free list: allocation, release at commit,
       empty stall
     - ``tb_rename``, ``cov_rename.free_list_empty``
     - no test
   * - RN-02
     - 16 branch checkpoints (4): allocation, exhaustion stall, up to
       ``decode_width`` / 2 per group
     - ``tb_rename``, ``cov_rename.checkpoints_full``
     - no test
   * - RN-03
     - Single-cycle checkpoint restore; committed-map restore on flush
     - ``tb_rename``, ``rand:branchy/*``
     - no test
   * - RN-04
     - Dependence conversion: MOP tag for consumers of head and tail; ready
       sources need no tag
     - ``tb_rename``, ``tb_mop``
     - no test
   * - RN-05
     - Formation re-check of a stale or aliased pointer (never a wrong pair)
     - ``tb_mop``, ``cov_pair.pointer_rejected``
     - no test
   * - RN-06
     - Pending pair across rename groups: completed, released (no tail,
       different tail, redirect), dispatch holds the head's group
     - ``tb_mop``, ``tb_wh_issue``, ``cov_pair.pending_outcome``
     - no test

Scheduler
---------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - IQ-01
     - 48-entry IQ (8), a pair is one entry; full stall
     - ``tb_wh_issue``, ``cov_issue.iq_full``
     - no test
   * - IQ-02
     - Two-stage wakeup/select: ungrouped chain interval 2 cycles, no
       one-cycle path
     - ``tb_wh_issue``, ``wh_issue_chk``
     - no test
   * - IQ-03
     - Age-based select over 6 ports; port bound at dispatch, P0/P1 balance
     - ``tb_wh_issue``
     - no test
   * - IQ-04
     - Port blocks: pair port busy next cycle, branch-tail and store-tail
       reservations, divider busy
     - ``tb_wh_issue``, ``wh_issue_chk``
     - no test
   * - IQ-05
     - Speculative wakeup of load consumers assuming a hit
     - ``tb_wh_issue``, T-02
     - no test
   * - IQ-06
     - Squash and replay of dependants on L1 miss, bank conflict, DTLB miss,
       forwarding failure (each cause), multi-level dependants
     - ``tb_wh_issue``, ``top:replay_causes``, ``cov_replay.cause``,
       ``cov_replay.depth``
     - no test
   * - IQ-07
     - Entries freed only when their issue can no longer be replayed
     - ``tb_wh_issue``, ``wh_issue_chk``
     - no test
   * - IQ-08
     - Load speculation disabled (``mwhctl`` bit 1): load-to-use 5 cycles
     - ``tb_wh_issue``, ``top:perf_load_use`` (A/B)
     - no test

Execute and bypass
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - EX-01
     - Two ALU lanes, each with a waiting station: tail one cycle after head
       with local forwarding
     - ``top:pair_kinds``, ``cov_pair.lane``
     - no test
   * - EX-02
     - Bypass of the last two result cycles; register-file read after write
     - ``rand:alu_mix``, log-match
     - no test
   * - EX-03
     - Branch unit: all branch kinds, JAL/JALR link, resolution path shared
       with lane-0 tails
     - ``top:branch_kinds``, ``cov_branch.resolver``
     - no test
   * - EX-04
     - Pipelined multiplier (4 stages): one multiply a cycle
     - ``top:perf_mul_throughput``
     - no test
   * - EX-05
     - Iterative divider: latency bound, abort on kill, busy back-pressure
     - ``top:isa_rv64m``, ``cov_exe.div_killed``
     - no test

Load-store unit
---------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - LS-01
     - 32-entry LQ and 24-entry SQ (4/4): full stalls, wrap
     - ``tb_lsu``, ``cov_lsu.lq_full``, ``cov_lsu.sq_full``
     - no test
   * - LS-02
     - Store-to-load forwarding, all size and offset combinations
     - ``tb_lsu``, ``cov_lsu.forward_size``
     - no test
   * - LS-03
     - Partial-overlap stall until the store drains
     - ``tb_lsu``, ``cov_lsu.partial_overlap``
     - no test
   * - LS-04
     - Ordering-violation detection and flush from the offending load
     - ``tb_lsu``, ``top:order_violation``, ``cov_lsu.violation``
     - no test
   * - LS-05
     - Store-set predictor: training on a violation, load held, periodic
       clear, disable bit
     - ``tb_lsu``, ``top:store_sets``
     - no test
   * - LS-06
     - LR/SC reservation: success, failure, loss by eviction and by trap
     - ``top:isa_rv64a``, ``cov_lsu.sc_fail_reason``
     - no test
   * - LS-07
     - AMO execution at the ROB head (every AMO, both sizes)
     - ``top:isa_rv64a``
     - no test
   * - LS-08
     - I/O accesses at the ROB head, one at a time; uncached store waits for
       its response
     - ``top:io_access``, ``cov_lsu.io``
     - no test

L1 instruction cache
--------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - IC-01
     - 32 KiB 4-way (4 KiB 2-way): hit, miss, replacement, aliasing of the
       virtual index
     - ``tb_icache``, ``top:icache_capacity``
     - no test
   * - IC-02
     - One refill outstanding plus next-line prefetch; prefetch buffer hit;
       disable bit
     - ``tb_icache``, ``cov_ic.prefetch_hit``
     - no test
   * - IC-03
     - Invalidation by ``fence.i``
     - ``tb_icache``, ISA-06
     - no test
   * - IC-04
     - Uncached fetch from the I/O region
     - ``top:debug_halt`` (debug ROM), ``tb_icache``
     - no test

L1 data cache
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - DC-01
     - 32 KiB 8-way (4 KiB 2-way) write-back, write-allocate; word-skewed
       banks
     - ``tb_dcache``, ``rand:mem_mix/*``
     - no test
   * - DC-02
     - 8 MSHRs (2) with secondary-miss merging of loads and committed stores
     - ``tb_dcache``, ``cov_dc.secondary_merge``
     - no test
   * - DC-03
     - MSHR full refusal and retry
     - ``tb_dcache``, ``cov_dc.mshr_full``
     - no test
   * - DC-04
     - Write-back buffer; miss to a line in it waits for its write response
     - ``tb_dcache``, ``cov_dc.wbb_hazard``
     - no test
   * - DC-05
     - Bank conflict between a write and a load (replay)
     - ``tb_dcache``, ``cov_dc.bank_conflict``
     - no test
   * - DC-06
     - Store merge by read-modify-write (no write mask)
     - ``tb_dcache``, log-match
     - no test
   * - DC-07
     - Clean of all dirty lines for ``fence.i``
     - ``tb_dcache``, ISA-06
     - no test

MMU
---

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - MM-01
     - 32-entry fully associative ITLB and DTLB (8) with ASIDs and global bit
     - ``tb_mmu``, ``top:smode_kernel`` (two address spaces told apart by
       ASID without a fence; global kernel pages)
     - test written
   * - MM-02
     - 1024-entry L2 TLB (32), all page sizes
     - ``tb_mmu``, ``cov_mmu.l2_hit_size``
     - no test
   * - MM-03
     - Two concurrent Sv39 walks (one) through the D-cache; merge of a second
       miss to the same page
     - ``tb_mmu``, ``cov_mmu.walks_concurrent``
     - no test
   * - MM-04
     - Hardware A/D update: A speculative, D only at the ROB head;
       conditional update and restart on a changed PTE
     - ``tb_mmu``, ``top:smode_kernel`` (A after loads and fetches, D after
       stores only), ``top:pair_corners`` (A/D set under an ordering
       violation), ``cov_mmu.ad_mismatch``
     - test written
   * - MM-05
     - ``sfence.vma`` with and without address and ASID; global entries kept
       by an ASID fence
     - ``tb_mmu``, ``top:smode_kernel`` (the four forms after a PTE change,
       one run under another ASID; that global entries are kept is not
       observable by a program), ``cov_mmu.sfence_kind``
     - test written
   * - MM-06
     - PTE checks: reserved bits, PPN beyond 40 bits, MPRV, SUM, MXR,
       non-canonical addresses
     - ``top:smode_kernel`` (W without R, misaligned superpage, no leaf at
       level 0, MPRV, SUM, MXR; PPN beyond 40 bits and non-canonical
       addresses not yet)
     - test written

ROB, commit and trap
--------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - RB-01
     - 128-entry ROB (24): full stall, wrap
     - ``cov_rob.full``, ``rand:long_latency/*``
     - no test
   * - RB-02
     - Up to 4 retirements a cycle (2); commit stops at exceptions and after
       serializing instructions
     - ``cov_rob.retire_count``, log-match
     - no test
   * - RB-03
     - M/S/U CSRs and delegation (``medeleg``, ``mideleg``)
     - ``top:smode_kernel`` (exceptions), ``top:interrupts`` (interrupts)
     - test written
   * - RB-04
     - Timer, software and external interrupt inputs; priority; vectored
       mode
     - ``top:interrupts`` (software bits, CLINT software and timer,
       priority of SSI over STI, vectored offsets), interrupt agent (external
       inputs), ``cov_trap.irq_cause``
     - test written
   * - RB-05
     - WFI: wake on pending-and-enabled interrupt, TW, U-mode illegal
     - ``top:interrupts`` (wake on CLINT levels, pending at once),
       ``top:priv_mstatus`` (TW, U-mode illegal)
     - test written
   * - RB-06
     - Interrupt deferred while the head performs an access with side effects
     - ``top:irq_during_io``, ``cov_trap.irq_deferred``
     - no test
   * - RB-07
     - Debug halt request, resume (``dret``), single step, ``ebreak`` into
       debug mode per ``dcsr``, exception in debug mode, halt at reset
     - ``top:debug_halt``, ``top:debug_step``, ``top:debug_ebreak``, debug
       agent, ``cov_debug.cause``
     - no test
   * - RB-08
     - ``debug_mode`` and ``debug_halted`` timing
     - debug agent checks, ``wh_core_chk``
     - no test

Bus interface
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - BI-01
     - AXI4 master with 8 read and 8 write IDs from pools; lowest free ID;
       no ID reused while outstanding
     - ``tb_biu``, AXI agent checks, ``cov_bus.ids_in_use``
     - no test
   * - BI-02
     - Out-of-order completion and interleaved read beats across IDs
     - ``tb_biu``, AXI agent (reorder mode)
     - no test
   * - BI-03
     - SLVERR/DECERR as access faults on fetch, load, page walk, uncached
       load, uncached store, LR/SC/AMO
     - ``top:bus_errors``, AXI agent error injection, ``cov_bus.err_kind``
     - no test
   * - BI-04
     - Imprecise errors: write-back and committed-store refill recorded in
       ``mwhbuserr``, interrupt 16, overflow, clear
     - ``top:bus_errors_imprecise``
     - no test
   * - BI-05
     - Asynchronous bridge to ``sys_clk``; read channel sustains one beat per
       system cycle
     - ``tb_biu`` (throughput measured), CC-02
     - no test
   * - BI-06
     - Bursts, sizes, strobes, AxCACHE, AxPROT, AxLOCK, AxQOS as in the
       integration chapter
     - AXI agent checks, ``tb_biu``
     - no test
   * - BI-07
     - Back-pressure on every channel (random ready)
     - AXI agent (random ready), every top-level test
     - no test

Performance monitor and trace
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - PM-01
     - 8 programmable counters, event selectors, ``mcountinhibit``,
       ``mcounteren``, ``scounteren``, ``stopcount``
     - ``top:pmu_csr`` (inhibit, selectors, enables; ``stopcount`` needs
       the debug agent)
     - test written
   * - PM-02
     - At least 24 events: each event of the registers chapter's table
       counted on a program with a known count (pairs formed, pairs refused
       per reason, replays per cause, MSHR-full cycles, TLB walks, branch
       mispredicts, cache misses, write-backs, retired instructions, dispatch
       stalls per resource, ordering-violation flushes, ...)
     - ``top:pmu_events`` (one phase per event), ``cov_pmu.event``
     - no test
   * - PM-03
     - Counter write semantics (``minstret`` writer not counted)
     - ``top:pmu_csr`` (written values held, exact instruction counting),
       reference model (writer rule), log-match
     - test written
   * - PM-04
     - Commit trace port: retire count, per-slot PC, instruction, rd and
       data, privilege, trap records, fixed latency
     - scoreboard on every top-level test, ``cov_trace.retire_count``
     - no test
   * - PM-05
     - Trace log matches the ISA simulator's commit log
     - log-match on every directed program
     - no test

Macro-op scheme
---------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - MO-01
     - Candidates: ALU head; ALU, store (base link) and branch tails; no load
       tails
     - ``top:pair_kinds``, ``cov_pair.tail_kind``
     - no test
   * - MO-02
     - Producer paired with one dependent consumer; no chains of three
     - ``tb_mop``
     - no test
   * - MO-03
     - One IQ entry, one destination tag; the head never broadcasts
     - ``tb_wh_issue``, ``wh_issue_chk``
     - no test
   * - MO-04
     - Payload sequences head and tail on consecutive cycles
     - ``tb_wh_issue``, EX-01
     - no test
   * - MO-05
     - ROB commits head and tail separately; precise exceptions and
       mispredictions
     - C-02, C-03, ``top:pair_mispredict_tail``
     - no test
   * - MO-06
     - Deadlock breaker splits a pair waiting on commit order
     - ``tb_wh_issue``, ``top:pair_deadlock_io``, ``cov_pair.split``
     - no test
   * - MO-07
     - Branch kill of the tail only turns the entry single
     - ``tb_wh_issue``, ``cov_pair.tail_killed``
     - no test
   * - MO-08
     - Last-arriving-operand feedback marks the pointer harmful
     - ``tb_wh_issue``, ``tb_mop``, ``cov_pair.harmful``
     - no test
   * - MO-09
     - Grouping disabled through ``mwhctl`` bit 0 gives the A/B measurement
     - T-01
     - no test

Configurations, clocks, reset, memory map
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - CF-01
     - vision-host builds, passes lint and the top-level suite
     - ``make lint``, ``make test``
     - no test
   * - CF-02
     - bringup-min builds, passes lint and the top-level suite
     - ``make lint``, ``make test`` (both configurations)
     - no test
   * - CF-03
     - Elaboration checks reject invalid records and parameters
     - ``tb_cfg_check`` (expects elaboration to stop on each bad record)
     - no test
   * - CF-04
     - Two clocks at 400 and 250 MHz; crossings only through common cells
     - ``tb_core`` clocks, ``make elab`` review of cross-domain nets
     - no test
   * - CF-05
     - Reset sequence, both release orders, first fetch from ``boot_addr``
       in M-mode
     - ``top:reset_order``, ``cov_reset.order``
     - no test
   * - CF-06
     - Reset under traffic (both resets asserted with AXI transactions
       outstanding)
     - ``top:reset_under_traffic``
     - no test
   * - CF-07
     - Random initial state: every flop and RAM randomized at start, with
       fixed seeds
     - ``tb_core`` built with ``--x-assign unique --x-initial unique`` and
       run with ``+verilator+rand+reset+2`` and a fixed ``+verilator+seed``,
       every top-level test
     - no test
   * - CF-08
     - Memory map: I/O region uncached at the head, test finisher, UART,
       cacheable main memory
     - ``top:io_access``, every test (finisher)
     - no test

Corner cases
------------

The five corner cases named by the requirements (C-01 to C-05) and the ones
this specification adds.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Corner case
     - Test / cover point
     - State
   * - C-01
     - A load-hit speculation fails while the woken consumer is a pair's head
     - ``tb_wh_issue`` (directed), ``top:pair_corners`` (missing loads
       feeding a pair's head), ``cov_replay.pair_head``
     - test written
   * - C-02
     - A page fault on a pair's tail after its head has completed
     - ``top:pair_corners`` (S-mode, store tail to an unmapped page),
       ``cov_trap.tail_fault_head_retired``
     - test written
   * - C-03
     - An interrupt taken between the retirement of a pair's head and its
       tail
     - ``top:corner_irq_between_pair`` (interrupt agent sweeps the arrival
       cycle), ``cov_trap.irq_between_head_tail``
     - no test
   * - C-04
     - An ordering-violation flush while a page walk is updating A/D bits
     - ``top:pair_corners`` (store behind a divide and a younger load on a
       page with A and D clear), ``cov_mmu.ad_update_at_flush``
     - test written
   * - C-05
     - ``sfence.vma`` or ``fence.i`` racing outstanding walks and stale MOP
       pointers
     - ``top:pair_corners`` (PTE change and sfence.vma while another page
       is walked; rewrite of a trained pair and fence.i),
       ``cov_mmu.sfence_during_walk``, ``cov_pair.stale_pointer``
     - test written
   * - C-06
     - Replay of a pair's tail operand in the waiting station; pair granted
       in S+3 and in S+4 of a replaying load
     - ``tb_wh_issue``, ``cov_replay.shadow_position``
     - no test
   * - C-07
     - Pending pair whose tail group stalls at DS; pending head released by
       a kill
     - ``tb_wh_issue``, ``tb_mop``, ``cov_pair.pending_outcome``
     - no test
   * - C-08
     - Mispredicted branch tail of a pair; branch between head and tail
     - ``top:pair_mispredict_tail``, ``cov_pair.tail_killed``
     - no test
   * - C-09
     - Single step over a pair's head; debug entry between head and tail
     - ``top:debug_step``, ``cov_debug.step_pair``
     - no test
   * - C-10
     - 32-bit instruction straddling a page whose second page faults
       (``tval`` = PC + 2)
     - ``top:vm_faults``, ``cov_fe.straddle_page``
     - no test
   * - C-11
     - Walker PTE read and LQ re-execution preempting a newly issued load
     - ``tb_lsu``, ``cov_replay.slot_preempted``
     - no test
   * - C-12
     - Refill error on a line that has both waiting loads and committed
       stores
     - ``top:bus_errors_imprecise``, ``cov_bus.err_mixed_mshr``
     - no test
   * - C-13
     - Halt request during WFI; halt request held at reset
     - ``top:debug_halt``, ``cov_debug.halt_in_wfi``
     - no test
   * - C-14
     - Branch kill and flush in the same cycle as a load resolution
     - ``tb_wh_issue``, ``cov_replay.with_kill``
     - no test

Performance targets
-------------------

Measured at vision-host by the hpmcounters, with the bench memory's latency
set to 100 core cycles from the read-address handshake to the first data beat.
Each test reads the counters in the program and checks the figure itself;
the figures are the requirements', never adjusted to results.

.. list-table::
   :header-rows: 1
   :widths: 8 36 38 18

   * - ID
     - Target
     - Test and measurement
     - State
   * - T-01
     - A loop of dependent single-cycle adds sustains at least 0.9
       instructions a cycle per chain with grouping on, against 0.5 with it
       off
     - ``top:perf_alu_chain``: unrolled chain; chain instructions (loop
       overhead excluded) per cycle from events 2 and 1; run with ``mwhctl``
       bit 0 set (check >= 0.9) and clear (check <= 0.5, the two-cycle
       loop)
     - no test
   * - T-02
     - An L1-hit load reaches its consumer in 3 cycles
     - ``top:perf_load_use``: L1-resident pointer chase; cycles per load
       (AGU to the dependent load's AGU) <= 3
     - no test
   * - T-03
     - Streaming loads that miss the L1 sustain at least 4 bytes a cycle from
       AXI
     - ``top:perf_stream``: sequential loads over 1 MiB, bytes refilled
       (event 30 x 64) / cycles >= 4
     - no test
   * - T-04
     - A mispredicted branch restarts correct-path fetch the cycle after it
       resolves, with at most 14 cycles from resolution to correct-path issue
     - ``top:perf_mispredict``: data-dependent branches, cycles per
       mispredict from events 1 and 49; ``wh_core_timing_chk`` asserts the
       redirect in r+1 and the first correct-path grant by r+14 on every
       kill
     - no test
   * - T-05
     - Geometric-mean IPC of at least 1.5 on sort, CRC, linked-list walk and
       integer matrix multiply, L1-resident data
     - ``top:kernel_sort``, ``top:kernel_crc``, ``top:kernel_list``,
       ``top:kernel_matmul``; IPC from events 2 and 1; geometric mean
       checked by the test script
     - no test

Verification environment
------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 44 30 18

   * - ID
     - Requirement
     - Where
     - State
   * - VE-01
     - Layered class-based SystemVerilog environment in Verilator (no UVM
       library; plain classes, mailboxes, virtual interfaces)
     - ``dv/tb``
     - no test
   * - VE-02
     - AXI slave memory agent: latency, back-pressure, out-of-order
       completion, read-beat interleaving, error injection by address
     - ``dv/tb``
     - no test
   * - VE-03
     - Interrupt agent and debug agent (debug ROM model)
     - ``dv/tb``
     - no test
   * - VE-04
     - Constrained-random instruction-stream sequences on fixed seeds
     - ``dv/tb``, ``rand:*``
     - no test
   * - VE-05
     - Transaction-level RV64 reference model, written by someone other than
       the designers, checking every retired instruction from the trace port
     - ``dv/model``, scoreboard in ``dv/tb``
     - no test
   * - VE-06
     - Covergroups over pairing, replay and trap cases (the ``cov_*`` points
       of this plan)
     - ``dv/tb``
     - no test
   * - VE-07
     - Programs built with riscv64-unknown-elf GCC, also run on the ISA
       simulator; commit logs compared
     - ``dv/tests/cases``, ``dv/tests/scripts``
     - no test
   * - VE-08
     - Test inputs written by the project in ``dv/tests/cases``, files taken
       from elsewhere in ``dv/tests/fixtures``
     - review
     - no test

Sign-off checks
---------------

.. list-table::
   :header-rows: 1
   :widths: 8 44 30 18

   * - ID
     - Check
     - Target or tool
     - State
   * - S-01
     - Verilator ``-Wall`` lint on each shipped configuration, every waiver in
       ``lint/`` with a reason
     - ``make lint``
     - no test
   * - S-02
     - slang on each shipped configuration
     - ``make lint``
     - no test
   * - S-03
     - Verible format check of every SystemVerilog file
     - ``make lint``
     - no test
   * - S-04
     - Self-checking unit and top-level tests, directed and random on fixed
       seeds, with back-pressure, errors, reset under traffic, random initial
       state and assertions on; throughput and latency measured in cycles
     - ``make test``
     - no test
   * - S-05
     - Yosys reads the whole design: no unintended latch, combinational loop,
       undriven or multiply driven net
     - ``make elab``
     - no test
   * - S-06
     - CI of lint, test and elab within ten minutes on 2 cores
     - ``.ci/run``
     - no test
   * - S-07
     - Coverage: 90 % of RTL lines and branches, every exclusion with a
       reason, and the cover points of this plan
     - ``make coverage``
     - no test
   * - S-08
     - Formal: SymbiYosys proves small control blocks (``wh_arb_rr``,
       ``wh_fifo_sync``, ``wh_credit_counter``, the AXI ID pool); each
       property also written as concurrent SVA and run in Verilator
     - ``make formal``, ``dv/formal``
     - no test
   * - S-09
     - Mutants: 30 one-line RTL faults on lines drawn once with ``shuf``
       across the units, half in control logic, one table (old text, new
       text, catching test), each run on a copy in the smallest configuration
       that has the line; survivors get a new test or an ``eqy``/``mcy``
       equivalence proof; at most two waived with a reason
     - ``make mutants``
     - no test
   * - S-10
     - CI with coverage, formal and mutants within half an hour once every
       unit runs at the top level
     - ``.ci/run``
     - no test
   * - S-11
     - Layout of bringup-min with the OpenROAD flow (whole, or unit by unit
       past 40,000 cells from one configuration and SDC): every net routed,
       no router DRC violation, no negative setup or hold slack at the slow
       and fast corners at 400 and 250 MHz with delays on all ports
     - ``make pnr`` (release only, outside per-landing CI)
     - no test
   * - S-12
     - bringup-min's synthesized netlist passes one top-level test and,
       started from X in Icarus, leaves reset with every control output known
     - ``make pnr`` gate-level step
     - no test
   * - S-13
     - vision-host synthesized and timed; failing paths fixed in the RTL;
       every timing exception with a reason
     - ``make synth``
     - no test
   * - S-14
     - A test that has passed keeps passing; a failing test stays in the
       suite and in the known-issues list with a reason
     - ``dv/known_failures.list``, review
     - no test
   * - S-15
     - Coding standard: module prefix, one module per file, header of at
       most 20 lines, split past about 600 lines of logic, one port or
       statement per line within 100 columns, named connections, named widths
       and states, assertions in bound checkers
     - ``make lint`` (format, width) and review
     - no test

Delivery order
--------------

The requirements build the core in three deliveries; each is proved by the
rows below.

.. list-table::
   :header-rows: 1
   :widths: 8 52 22 18

   * - ID
     - Proof of the delivery
     - Tests
     - State
   * - D-01
     - End to end: the top level retires programs through rename, the
       macro-op scheduler, the ROB, the L1s and AXI, proved by matched commit
       logs
     - ISA-01 to ISA-06, log-match
     - no test
   * - D-02
     - Load speculation and replay, the LSU ordering machinery and the MMU
       with privilege modes; a hand-written S-mode kernel that pages and
       takes traps boots
     - ``top:smode_kernel``, IQ-05 to IQ-07, LS-01 to LS-08, MM-01 to MM-06
     - no test
   * - D-03
     - Debug, counters and the asynchronous bridge complete; the cycle
       targets met (the first release)
     - RB-07, RB-08, PM-01 to PM-05, BI-05, T-01 to T-05
     - no test
