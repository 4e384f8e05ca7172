Test plan
=========

This chapter maps every feature, corner case, performance target and sign-off
check of the requirements to the test, cover point or check that exercises it,
and gives its state. The tests are written from this specification, not from
the RTL; expected values come from the transaction-level reference model or
from an independent implementation, never from the design.

**Last update.** The checks of this tree: ``make lint`` has 13 (Verilator and
slang on each of the two shipped configurations and on each of the four FP
execution units alone, and the Verible format check); ``make test`` the
program build with its QEMU check and the 256 tests of ``dv/tests.list``, none
of which is listed in ``dv/known_failures.list``; ``make elab`` 2 (one for each shipped
configuration); ``make coverage`` 60 (the line and the branch figure and the
58 cover points of ``dv/coverage/cover_points.list``); ``make formal`` 9 (the
8 proofs of ``dv/formal`` and the check of their assertion twins); ``make
mutants`` the 30 mutants of ``dv/mutants/mutants.list``, m21 waived with its
reason, so 29 checks. ``make ci`` runs these six targets; ``make
formal-faults`` (21 planted faults), ``make gl``, ``make synth`` and ``make
pnr`` are outside it. The last full run is ``.ci/run`` (``make ci``) on a
clean clone of commit 43c8a6f under ``taskset -c 0,1`` with ``JOBS=2``,
which ended with "370 passed, 0 failed" after 128 minutes: lint 13 passed, 0
failed; test 257 passed, 0 failed; elab 2 passed, 0 failed; coverage 60
passed, 0 failed (line 96.3 %, branch 98.9 %); formal 9 passed, 0 failed;
mutants 29 passed, 0 failed. The commits after 43c8a6f change only the
documentation (chapter Verification environment, section
What was run). The states below come from that run unless a row names
another. Measured figures come from the runs their rows name: the figures of
T-01 to T-05 are of that run (the tests of T-01, T-02, T-03 and T-05
passed, and each fails when its figure misses the target); the counts of the cover points in C-01 and C-03 and of
the coverage points in S-07 are of an earlier sign-off run (``make test
COVERAGE=1`` and ``dv/coverage/coverage.sh`` on the tree before the merge of
the D-cache, bus-interface and I-cache changes at ``f382771``; in the run of
43c8a6f every point of ``dv/coverage/cover_points.list`` was hit, and its
counts are not recorded here); the synthesis, layout and gate-level states
(S-11 to S-13) come from the runs those rows name. Other cover points that the
benches print are not recorded, so no other state here depends on a cover
point being hit. A state claims no more than those runs show. The states do
not update themselves: a row changes when its test lands or its result
changes, and the output of ``make test`` is the record of the last run.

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
     - The test or cover point exists in the repository. No passing run on
       the current design is recorded here.
   * - passing
     - The test passes (or the cover point is hit) in the last recorded run.
       For a target, the measured figure meets the requirement.
   * - failing
     - The test fails, or the measured figure misses the target. The row says
       why. A failing test is also in ``dv/known_failures.list`` with its
       reason. A performance test fails on a target the core has met (a
       regression); a target not yet met is only printed and is not in that
       list.
   * - waived
     - Not run, for the reason given in the row. A waived check counts as not
       met.

A check that cannot run (missing tool or file, unparsed line, crash, time-out)
is failing, never passing or skipped. When parts of a row stand differently,
the state names each part: for example, "passing (vision-host); test written
(bringup-min)".

Naming
------

* Tests are named as in ``dv/tests.list`` and run with
  ``dv/run_tests.sh <name>``. Every build uses ``--assert``, random initial
  values (``--x-assign unique --x-initial unique``,
  ``+verilator+rand+reset+2``) and a fixed ``+verilator+seed``.
* Unit benches: ``dv/unit/<unit>/tb_<name>.sv``. A unit tested in each
  configuration has two tests, ``<name>_vision_host`` and ``<name>_bringup_min``
  (for example ``decode_vision_host``, ``mmu_bringup_min``). The rows name the
  vision-host test for both. ``wh_issue``, ``rename``, ``lsu`` and ``lsu_order``
  run both configurations in one bench. In the State column, a unit test's
  ``<name>`` alone means both of its configurations, and a program's name means
  its ``top_*_<program>`` tests.
* Top-level tests: the core bench ``tb_wh_core`` (``dv/tb``) runs a directed
  program ``<program>`` of ``dv/tests/cases`` as
  ``top_vision_host_<program>`` and ``top_bringup_min_<program>``. It also runs
  random instruction streams on fixed seeds (``top_<config>_random_s1`` and
  ``top_<config>_random_s2``; ``top_<config>_random_axi_errors`` with AXI
  stress and errors; ``top_<config>_random_reset`` for reset under traffic;
  ``top_<config>_random_irq_debug`` with interrupts and halt requests;
  ``top_<config>_random_deep_s11`` to ``_s21`` with M-, S- and U-mode and the
  options in turn; see `Random streams`_) and the kernels' IPC
  (``top_vision_host_kernels_ipc``). The rows name the vision-host test for
  both configurations. ``make regress SEEDS=N`` runs further seeds outside
  ``make ci``.
* Bench-only checks of the environment, which run without the core:
  ``axi_mem_check``, ``sb_replay_model``, ``sb_replay_qemu``,
  ``sb_replay_corrupt``, ``sb_replay_random`` and ``model_lockstep``.
* Planned tests that do not exist yet are written ``top:<name>`` (a directed
  program), ``rand:<name>`` (a random stream) or ``tb_<name>`` (a unit
  bench). They appear only in rows whose state is "no test", or for the part of
  a row marked "no test".
* Cover points: the covergroups of ``wh_tb_coverage`` (``dv/tb``), sampled from
  the commit trace in every top-level test. These are ``cg_pair`` (candidate
  pairs by tail kind, distance 1 to 7, refusal condition, split retirement),
  ``cg_trap`` (exception, interrupt and debug causes, entered privilege),
  ``cg_irq_pair`` (an interrupt between a candidate head and its tail),
  ``cg_fault_pair`` (a load or store fault on a candidate tail whose head
  retired) and ``cg_retire`` (instructions retired per cycle); with the model's
  record of each instruction, ``wh_tb_cov_mem``'s ``cg_alias`` (store-to-load
  overlap by distance and kind), ``cg_atomic`` and ``cg_priv`` (privilege,
  translation, uncached accesses). Whether the core formed a pair, and
  replays, cannot be seen on the trace; ``wh_tb_cov_events`` samples the
  core's performance-event records for them (``cg_pairing``, ``cg_replay``,
  ``cg_order``, ``cg_mmu``). Hit counts of a run are in `Random streams`_. The unit benches count their own event classes and fail when a
  required class was never reached. Names of the form ``cov_<group>.<point>``
  are planned cover points.
* Assertions: bound checkers ``wh_<module>_chk`` in ``dv/assert``, which bind
  themselves into their unit. They run in the unit benches and in the
  top-level bench, from the first reset seen on their clock on
  (``wh_chk_reset_guard``), and a test passes only when none of them fired,
  whatever the error limit (verification chapter, section Bound checkers and
  the verdict).
* log-match: a directed program's commit trace is compared line by line with
  the commit log of the ISA simulator. The simulator is QEMU, which stands in
  for Spike because Spike is not packaged for the build machines
  (``dv/tests/cases/README.rst``). Every ``top_*_<program>`` test does this
  comparison, except the programs that run with ``+no_qemu=1`` (those run on the
  core only, ``PROG_BENCH_ONLY`` of ``dv/tests/cases/programs.mk``: for example
  ``add_chain_nogroup``, ``fp_pair_chain_nogroup`` and ``stset_off``, which use a
  CSR that QEMU does not have, and ``dcache_refill_err``, ``mmu_walk_err`` and
  ``icache_refill_err``, which need a bus error that QEMU cannot inject; and
  ``mmu_pte_rewrite``, whose other bus master QEMU does not have). FP destination writes are compared too (see `F and D in the core`_).

Common cells
------------

The cells with a formal proof (``make formal``: 8 passed; ``make
formal-faults``: 21 planted faults caught) are listed in ``dv/formal/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - CC-01
     - ``wh_fifo_sync``: FWFT timing, full/empty, flush, any depth
     - ``fifo_sync``, ``wh_fifo_sync_chk``, ``make formal``
       (``wh_fifo_sync.sby``, DEPTH 1 to 8)
     - passing
   * - CC-02
     - ``wh_fifo_async``: Gray pointers, throughput one beat per slow cycle,
       both clock ratios
     - ``fifo_async`` (both ratios of 2.5 ns / 4 ns; at least 1023 beats in
       1024 slower-clock cycles), ``wh_fifo_async_chk``, ``make formal``
       (``wh_fifo_async.sby``)
     - passing
   * - CC-03
     - ``wh_sync_2ff``: latency, reset value
     - ``sync_2ff``, ``wh_sync_2ff_chk``
     - passing
   * - CC-04
     - ``wh_reset_sync``: asynchronous assertion, synchronous release,
       ``test_en`` bypass
     - ``reset_sync``, ``wh_reset_sync_chk``
     - passing
   * - CC-05
     - ``wh_sync_handshake``: value never torn, ``src_ready``
     - ``sync_handshake``, ``sync_handshake_counter`` (free-running 64-bit
       source, as ``mtime`` crosses), ``wh_sync_handshake_chk``
     - passing
   * - CC-06
     - ``wh_clock_gate``: glitch-free enable, ``test_en``
     - ``clock_gate`` (behavioural model), ``wh_clock_gate_chk``
     - passing
   * - CC-07
     - ``wh_ram_1p``: registered read, hold, no write mask
     - ``ram_1p`` (simulation model), ``wh_ram_1p_chk``
     - passing
   * - CC-08
     - ``wh_ram_1r1w``: same-address read returns old data
     - ``ram_1r1w`` (simulation model), ``wh_ram_1r1w_chk``
     - passing
   * - CC-09
     - ``wh_arb_rr``: one-hot grant, fairness bound
     - ``arb_rr``, ``wh_arb_rr_chk``, ``make formal`` (``wh_arb_rr.sby``,
       ``a_fair``)
     - passing
   * - CC-10
     - ``wh_arb_fixed``: priority order
     - ``arb_fixed``, ``wh_arb_fixed_chk``, ``make formal``
       (``wh_arb_fixed.sby``)
     - passing
   * - CC-11
     - ``wh_age_matrix``: oldest requester per selector, same-cycle
       allocation order
     - ``age_matrix``, ``wh_age_matrix_chk``, ``make formal``
       (``wh_age_matrix.sby``)
     - passing
   * - CC-12
     - ``wh_prio_enc``, ``wh_prio_enc_multi``: lowest K set bits
     - ``prio_enc``, ``prio_enc_multi``, ``wh_prio_enc_chk``,
       ``wh_prio_enc_multi_chk``, ``make formal`` (``wh_prio_enc.sby``,
       ``wh_prio_enc_multi.sby``)
     - passing
   * - CC-13
     - ``wh_credit_counter``: underflow and overflow flagged
     - ``credit_counter``, ``wh_credit_counter_chk``, ``make formal``
       (``wh_credit_counter.sby``)
     - passing
   * - CC-14
     - ``wh_flop_array``: every read port returns the entry last written
       (old word in the cycle of a write), zero without a select; a port
       writes several entries; the lowest write port wins a collision;
       exclusive writes and one-hot selects asserted
     - ``flop_array`` (six shapes, two with colliding write ports),
       ``wh_flop_array_chk`` (also bound in the execute, scheduler and
       top-level benches)
     - passing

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
     - ``top_vision_host_rv64i_alu`` (OP, OP-IMM, OP-32, OP-IMM-32, shifts,
       LUI, AUIPC, ``x0`` destination, rd equal to a source),
       ``top_vision_host_rv64i_branch``, ``top_vision_host_rv64i_mem``,
       ``top_vision_host_random_s1`` and ``top_vision_host_random_s2`` (random register
       combinations, not exhaustive), ``execute_fu`` (every ALU operation),
       log-match
     - passing (both configurations)
   * - ISA-02
     - M: multiply, divide, remainder incl. divide by zero and overflow
     - ``top_vision_host_rv64m`` (all M instructions, division by zero,
       overflow, W forms, dependent chains), ``execute_fu`` (multiplier and
       divider on corner operands), log-match
     - passing (both configurations)
   * - ISA-03
     - A: LR/SC, all AMOs, aq/rl forms, SC failure
     - ``top_vision_host_rv64a`` (LR/SC success and failure, reservation
       cleared by any SC, SC to another line, all 18 AMOs, aq/rl on some),
       log-match
     - passing (both configurations)
   * - ISA-04
     - C: every RVC instruction and reserved encodings
     - ``decode_vision_host`` (every 16-bit parcel against the bench's
       decode table, which is compared with the reference model's RVC
       expander), ``top_vision_host_rvc`` (all 33 RV64C instructions,
       straddling 32-bit instructions)
     - passing (both configurations)
   * - ISA-05
     - Zicsr: CSRRW/S/C and immediate forms, read-only and x0 rules
     - ``top_vision_host_zicsr`` (all six forms on mscratch, mtvec, mepc;
       ``x0`` and ``uimm`` = 0 rules; mhartid, misa), ``csr`` (access table:
       privilege, read-only, debug-only CSRs, random accesses in every mode);
       ``cov_trap.csr_illegal`` is planned
     - passing (both configurations)
   * - ISA-06
     - Zifencei: ``fence.i`` after stores of code (self-modifying code)
     - ``top_vision_host_fencei`` (a 32-bit pair, a 16-bit parcel, code
       generated in .data), ``top_vision_host_pair_corners`` (rewrite of a
       trained pair)
     - passing (both configurations)
   * - ISA-07
     - M/S/U modes, xRET, MPRV, SUM, MXR, TVM, TW, TSR
     - ``top_vision_host_priv_mstatus`` (MPP WARL, sstatus view, xRET field
       updates, MPRV cleared, TSR, TVM, TW; wfi/sret/mret illegal in U),
       ``top_vision_host_smode_kernel`` (M/S/U, MPRV, SUM, MXR), ``csr``
       (xRETs, TVM and TSR rules against the register model)
     - passing (both configurations)
   * - ISA-08
     - Sv39 translation, three page sizes, permission and A/D rules
     - ``top_vision_host_smode_kernel`` (4 KiB, 2 MiB and 1 GiB pages,
       U/R/W/X rules, A/D set by hardware), ``mmu_vision_host`` (random
       tables with all three leaf sizes and permissions against the bench's
       Sv39 model)
     - passing (both configurations)
   * - ISA-09
     - Every CSR of the registers chapter: reset value, WARL legalization,
       write masks, access rules
     - ``csr`` (reset values, write masks and WARL rules of each register,
       access table, against a model of the registers chapter). At the top
       level, ``top:csr_reset`` and ``top:csr_warl`` are planned.
     - passing (``csr``); no test (top level)
   * - ISA-10
     - Exception causes and trap values (every code of the registers
       chapter), exception priority
     - ``top_vision_host_traps`` (ecall, ebreak, c.ebreak, five illegal
       instructions, misaligned LR/SC/AMO; direct and vectored mtvec),
       ``top_vision_host_smode_kernel`` (load, store and fetch page faults),
       ``top_vision_host_random_axi_errors`` (load access faults),
       ``rob_vision_host`` (exceptions with trap values), ``cg_trap``. No test
       puts two causes on one instruction, so exception priority has no
       directed test (planned: ``top:exc_all``).
     - passing (both configurations); no test (priority)
   * - ISA-11
     - Misaligned loads, stores and AMOs trap
     - ``top_vision_host_misaligned`` (plain misaligned loads and stores: 13
       loads, LH, LHU, LW, LWU and LD, and 5 stores, SH, SW and SD, inside a
       doubleword, across doublewords and across lines; each trap's cause,
       tval and epc against the reference model, the handler's mcause, mepc
       and mtval and the access's lack of effect by the program), run without
       the QEMU comparison (QEMU completes these accesses; PM-05),
       ``top_vision_host_traps`` (misaligned LR/SC/AMO), ``lsu`` (misaligned
       accesses against the LSU model)
     - passing (both configurations): ``top_*_misaligned``, ``traps``,
       ``lsu``. Trap counts of ``top_*_misaligned`` from ``make test
       TESTS="top_vision_host_misaligned top_bringup_min_misaligned
       mmu_vision_host_ad_exact"`` on an earlier tree: 18 traps, 13 of cause
       4 and 5 of cause 6, then the program's pass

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
     - ``bpu_vision_host`` (the BPU with the FTQ held full: after a refill or
       a release no FTQ write while the queue is full, one block predicted per
       released entry), ``frontend_vision_host`` (entries released at commit
       by the bench's back end; each slot's pc and predicted next pc read back
       from its entry through the commit and execute read ports),
       ``wh_frontend_ftq_chk`` (occupancy within the queue size, BP1 writes
       only with room, a release does not pass the tail)
     - passing (both configurations; ``.ci/run`` of commit 43c8a6f)
   * - FE-02
     - 512-entry BTB (64 in bringup-min): hit, miss, replacement, false hit
       corrected at IF2
     - ``bpu_vision_host`` (predictions against the model's tables; IF2
       fixes after the program changes under a trained BTB),
       ``frontend_vision_host`` (BTB-miss events required). BTB capacity is
       not measured (planned: ``top:bp_btb_capacity``).
     - passing (both configurations)
   * - FE-03
     - 4K-entry global-history direction predictor (512): training, history
       repair on mispredict and flush
     - ``bpu_vision_host`` (always, never, alternating, loop-of-four, random
       and history-correlated patterns; kills, flushes; low misprediction
       rates required for the simple patterns)
     - passing (both configurations)
   * - FE-04
     - 16-entry return stack (8) with checkpointed top: calls, returns,
       overflow, repair after mispredict
     - ``bpu_vision_host`` (calls, returns, at least 50 return predictions,
       repair after kills), ``frontend_vision_host``. Overflow is not counted
       (planned: ``top:bp_ras_depth``).
     - passing (both configurations); no test (overflow)
   * - FE-05
     - RVC alignment across 16-byte blocks: 32-bit instruction straddling a
       block and a page
     - ``aligner_vision_host`` (random RVC/32-bit streams, straddles),
       ``frontend_vision_host`` (at least 500 straddles, straddling into a
       faulting page), ``top_vision_host_rvc`` (a block, a 64-byte line, a
       4 KiB page), ``wh_frontend_align_chk``
     - passing (both configurations)
   * - FE-06
     - IF2 correction of a wrong prediction and IF2 redirect of direct jumps,
       calls and returns that miss in the BTB; the BTB learns them
     - ``aligner_vision_host`` (wrong predictions delivered as fall-through,
       jump and return redirect records against the bench's decoding,
       wrong-path blocks dropped), ``bpu_vision_host`` (IF2 fixes, jump and
       return redirects with their targets, return-stack updates and
       training), ``top_vision_host_rv64i_branch`` (111 mispredicts before,
       64 after). The redirect's fetch cost is not measured by a test.
     - passing (both configurations); no test (redirect cost)
   * - FE-08
     - Exact recovery: history and return stack from the flushed
       instruction's own FTQ entry; return-stack top entry repaired from the
       checkpoint on every restart
     - ``bpu_vision_host`` (flushes naming an entry on the commit read port,
       fallback to the oldest entry, top-entry repair on kills and IF2
       redirects against the model), ``frontend_vision_host`` (returns with
       a matching call: 21.6 % mispredicted, 28 % before)
     - passing (both configurations)
   * - FE-09
     - Level-0 BTB: a taken block without a bubble when it agrees with BP1
     - ``bpu_vision_host`` (block order and contents unchanged against the
       model), the kernels (``top_vision_host_kernels_ipc``). No unit test
       measures the bubble.
     - passing (both configurations); no test (bubble figure)
   * - FE-07
     - Branch prediction disabled (``mwhctl`` bit 4): fall-through, no
       training
     - ``bpu_vision_host`` (prediction disabled phase). At the top level,
       ``top:bp_disabled`` is planned.
     - passing (both configurations); no test (top level)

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
     - ``decode_vision_host``, ISA-04
     - passing (both configurations)
   * - DE-02
     - Illegal-instruction detection (reserved, F/D, privileged, CSR rules)
     - ``decode_vision_host`` (decode table, random 32-bit words),
       ``decode_fp_vision_host`` (F and D, DE-07), ``top_vision_host_traps``
       (five illegal instructions), ``csr`` (CSR access rules),
       ``wh_decode_chk``
     - passing (both configurations)
   * - DE-03
     - Detector: 8-instruction scope, one tail per head, nearest consumer
     - ``decode_mop_vision_host`` (detector against its cycle model on random
       programs; offsets 1 and 7 required), ``wh_decode_mop_detect_chk``,
       ``cg_pair`` (distance 1 to 7, from the trace)
     - passing (both configurations)
   * - DE-04
     - Refusal rules 1 to 7 (rule 7, FP sources: an FMA tail whose pair does
       not fit the issue-queue entry's three source fields), each counted by
       its event
     - ``decode_mop_vision_host`` (the detector's refusal reason against its
       cycle model, which has all seven rules; fails if one of rules 1 to 7
       never happened; the seven refusal event pulses checked every cycle)
     - passing (both configurations)
   * - DE-05
     - MPT lookup (IF0/IF1) and training; pointer per fetch block, ctrl bit
       across a taken direct transfer
     - ``decode_mop_vision_host`` (training write, MPT read data, a pair
       with ctrl = 1 required), ``mpt_vision_host`` (hits, evictions,
       same-cycle read of a written set), ``wh_decode_mop_train_chk``,
       ``wh_mpt_chk``
     - passing (both configurations)
   * - DE-06
     - MPT invalidated on ``fence.i``; detector cleared
     - ``mpt_vision_host`` (fence.i invalidations), ``decode_mop_vision_host``
       (flushes with fence.i), ``top_vision_host_pair_corners`` (trained pair
       rewritten, fence.i, run again), ``top_vision_host_fencei``
     - passing (both configurations)
   * - DE-07
     - F and D decode: every OP-FP funct5/fmt/rs2/rm, the R4 forms, FP loads and
       stores, C.FLD/C.FSD/C.FLDSP/C.FSDSP and the RV64 C.LD/C.SD/C.LDSP/C.SDSP in
       the RV32 C.FLW/C.FSW slots; reserved rm, DYN with a reserved frm, fmt H and Q,
       reserved rs2 and funct3; FS Off; register classes, format, rounding mode,
       ``fp_dirty`` and the issue port class
     - ``decode_fp_vision_host`` (against the bench's own field-by-field F and D
       reference, independent of ``decode_vision_host``'s table: the 32,768 OP-FP
       words with FS on and Off, DYN under each frm, every RVC FP slot parcel, random
       words around the FP opcodes; fails if an instruction, an illegal reason or a DYN
       resolution never occurred)
     - passing (both configurations)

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
     - ``rename`` (register-exhaustion phase; free list back to the committed
       state after every drain), ``wh_rename_chk``
     - passing (both configurations)
   * - RN-02
     - 16 branch checkpoints (4): allocation, exhaustion stall, up to
       ``decode_width`` / 2 per group
     - ``rename`` (checkpoint-exhaustion phase)
     - passing (both configurations)
   * - RN-03
     - Single-cycle checkpoint restore; committed-map restore on flush
     - ``rename`` (random kills and flushes, map checked after each drain),
       ``top_vision_host_random_s1`` and ``top_vision_host_random_s2``
     - passing (both configurations)
   * - RN-04
     - Dependence conversion: MOP tag for consumers of head and tail; ready
       sources need no tag
     - ``rename`` (wake tags, the MOP tag of a pair, ready bits against the
       model)
     - passing (both configurations)
   * - RN-05
     - Formation re-check of a stale or aliased pointer (never a wrong pair)
     - ``rename`` (groups with valid, stale and corrupted MOP pointers; the
       pairs must be those the formation rules choose)
     - passing (both configurations)
   * - RN-06
     - Pending pair across rename groups: completed, released (no tail,
       different tail, redirect), dispatch holds the head's group
     - ``rename`` (pending-pair protocol, tail checked across two groups),
       ``wh_issue`` (pending pairs and releases)
     - passing (both configurations)
   * - RN-07
     - F and D register classes: an FP map table, committed map and free list apart
       from the integer ones (96 FP registers, 48), FP and integer tags in separate name
       spaces, f0 renamed, x0 not; allocation in free-list order and release of the
       previous mapping at commit; mixed instructions (FCVT.S.W, FMV.W.X with an integer
       source; FEQ, FCVT.W.S, FMV.X.W with FP sources; FLW with an integer base; FSW with
       an integer base and FP data)
     - ``rename_fp_vision_host``, ``rename_fp_bringup_min`` (``tb_rename_fp``: directed
       phases against the bench's own program-order reference of both classes; every
       ROB, IQ and LSQ entry: physical registers with their class bits, stale register,
       wake tags and ready bits, FP ports, LSQ ``fp``), ``rename`` (random F and D
       phases)
     - passing (``make test`` of ``rename_fp_vision_host`` and
       ``rename_fp_bringup_min``); ``rename`` not re-run for this row
   * - RN-08
     - FP free list empty while integer registers remain, and the reverse: only the
       class that is short stalls, with its own event (``dispatch_stall_fp_preg`` or
       ``dispatch_stall_preg``), and the held instruction takes the register released
       by the next retirement
     - ``rename_fp_*`` (exhaustion phases of each class)
     - passing (``make test`` of ``rename_fp_vision_host`` and
       ``rename_fp_bringup_min``); ``rename`` not re-run for this row
   * - RN-09
     - Branch checkpoints holding the FP map and FP head with the integer ones, restored
       by a kill with the next group taken in the cycle after the kill and dispatched
       two cycles later; a checkpoint freed by a correct resolution reused; the
       committed maps of both classes restored by a flush that has a retirement in its
       own cycle
     - ``rename_fp_*`` (kill and flush phases: sources of the next group read the
       mappings at the branch or the committed ones in both classes; the first
       registers allocated after the kill are those the killed instructions took)
     - passing (``make test`` of ``rename_fp_vision_host`` and
       ``rename_fp_bringup_min``); ``rename`` not re-run for this row
   * - RN-10
     - FP pairs: one IQ entry with one destination tag (the head's FP register) on P6 or
       P7, both instructions with their own registers and ROB entries, consumers of
       the tail waiting on the MOP tag; the source-field rule (R4 head with no own tail
       operand; a tail reading the head as c with one other register named twice);
       refused pairs (R4 head with an own tail operand, FMADD tail with two other
       registers, FMISC tail, integer head with an FP tail, FP head with an integer
       reader of the same register number)
     - ``rename_fp_*`` (in-group pairs, and one pending FP pair across two groups with
       its completion's ``tail_src``, tail and link bits and a consumer of the tail on
       the MOP tag; ``fp_pairs_formed`` summed against the reference), ``rename``
       (random FP pairs, pending FP pairs)
     - passing (``make test`` of ``rename_fp_vision_host`` and
       ``rename_fp_bringup_min``; ``rename`` not re-run for this row). Not covered by
       ``rename_fp_*``: a pending FP pair with an R4
       head (the completion repeating the head's rs3), a released pending FP head, a
       kill or flush while a pending FP pair is in flight (``rename`` runs pending FP
       pairs at random but does not count them apart)

Scheduler
---------

``wh_issue`` compares every cycle of the scheduler, in both configurations,
with a cycle-exact model of the scheduler chapter. ``wh_issue_chk`` is bound.
Vision-host runs with ``MUL_LATENCY`` 3 and ``FMA_LATENCY`` 4, bringup-min with
``MUL_LATENCY`` 4 and ``FMA_LATENCY`` 3. After the integer phases the bench sends FP
traffic (IQ-09 to IQ-15): every FP class of the F and D integration chapter (FMA
with its R4 forms, sign injection and min/max, compares and FCLASS, FMV and FCVT
in both directions and between the formats, FDIV and FSQRT, FP loads and stores with
FP store data), FP pairs (R4 heads and tails, pending heads, releases), mixed
integer/FP dependences, and random FP phases with kills, flushes, load replays,
speculation off and dispatch back-pressure. Its model implements the chapter's
section "FP ports and FP pairs"; its scoreboard takes the FP latencies from the
integration chapter's "Timing" and checks the port of every FP operation against
that chapter's port table and that no two executing operations of an FP port take
its result register in the same cycle. The test fails if any FP kind, an FP pair,
an FP split, an R4 issue, an integer-to-FP or FP-to-integer consumer, an FP
consumer of an FP load, an FP operation squashed by a replay or removed by a kill,
a result-slot block, an FDIV hold, or a broadcast meeting a waiting source of the
other class with the same register number was not exercised (the counts are
printed at the end of the log).

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - IQ-01
     - 48-entry IQ (8), a pair is one entry; full stall
     - ``wh_issue`` (random phases with dispatch back-pressure)
     - passing
   * - IQ-02
     - Two-stage wakeup/select: ungrouped chain interval 2 cycles, no
       one-cycle path
     - ``wh_issue`` (directed ungrouped chain: one instruction every 2
       cycles), ``wh_issue_chk``
     - passing
   * - IQ-03
     - Age-based select over 6 ports; port bound at dispatch, P0/P1 balance
     - ``wh_issue`` (every cycle's grants against the model, P6 and P7
       included)
     - passing
   * - IQ-04
     - Port blocks: pair port busy next cycle, branch-tail and store-tail
       reservations, divider busy
     - ``wh_issue`` (random pairs, divides and multiplies phase, divider
       back-pressure), ``wh_issue_chk``
     - passing
   * - IQ-05
     - Speculative wakeup of load consumers assuming a hit
     - ``wh_issue`` (load to use with speculation on: consumer RF 3 cycles
       after the load's RF), T-02
     - passing
   * - IQ-06
     - Squash and replay of dependants on L1 miss, bank conflict, DTLB miss,
       forwarding failure (each cause), multi-level dependants
     - ``wh_issue`` (random loads with replays), ``execute_vision_host``
       (load replays and squashes), ``lsu`` (spec replays, MSHR, walk and
       forwarding waits required), ``top_vision_host_pair_corners`` (missing
       loads). Replays by cause at the top level are not counted (planned:
       ``top:replay_causes``).
     - passing (both configurations); no test (replays by cause at the top
       level)
   * - IQ-07
     - Entries freed only when their issue can no longer be replayed
     - ``wh_issue`` (exactly-once scoreboard), ``wh_issue_chk``
     - passing
   * - IQ-08
     - Load speculation disabled (``mwhctl`` bit 1): the consumer executes 6
       cycles after the load's AGU cycle (S+8)
     - ``wh_issue`` (the scheduler's part: with speculation off a consumer is
       granted in the cycle after ``lsu_wakeup``; the bench's LSU sends
       ``lsu_wakeup`` in S+4, a cycle before the core's LSU, so the distance
       it checks is 5 cycles from the load's RF to the consumer's RF; and a
       random phase with speculation off). The top-level A/B run
       (``top:perf_load_use`` with the bit clear) is planned.
     - passing (``wh_issue``, the scheduler's part); no test (top level, the
       6 cycles)
   * - IQ-09
     - FP ports: P6 (FMA pipe 0, FMISC but FMV.D.X/FMV.W.X, FCVT to integer and
       between the formats), P7 (FMA pipe 1, FDIV/FSQRT, FMV and FCVT from
       integer); FMA bound to either at dispatch; FP loads on P4, FP store
       data on P5
     - ``wh_issue`` (scoreboard port check of every issue; model compares
       P6/P7 issue registers, ``fp_is_pair``, ``fp_tail``, ``fp_tail_link``
       and the ``issued``, ``fp_issued`` and ``pair_split`` events)
     - passing
   * - IQ-10
     - Class-separated tags: an integer broadcast never wakes an FP source of
       the same number and the reverse (entries, dispatch, group dependences,
       pending tail, tag ready tables); ``div_wakeup`` integer and
       ``fdiv_wakeup`` FP whatever their class bit (driven at random),
       ``lsu_wakeup`` with the load's class
     - ``wh_issue`` (integer and FP tag numbers allocated from the same range;
       the run requires broadcasts that meet a waiting source of the other
       class with the same number)
     - passing
   * - IQ-11
     - FP wake timing: FMISC, FCVT, FMV t+1; FMA t + ``FMA_LATENCY`` - 1; FP
       load to use as an integer load; mixed integer/FP chains
     - ``wh_issue`` (directed: ALU, FMV.D.X, FMA, FLT chain issued at the
       intervals 2, 2, ``FMA_LATENCY``, 2; dependent FMA chain one every
       ``FMA_LATENCY`` cycles; FLD to FMA RF distance 3 with speculation on,
       5 off with the bench's ``lsu_wakeup``, see IQ-08; scoreboard: no
       operand read before the integration chapter's result time)
     - passing
   * - IQ-12
     - FP pairs: one entry and one tag, broadcast in t + 2 x ``FMA_LATENCY``
       - 1, R4 heads (source field 2), pending FP heads, tail removed by a
       kill, FP split by the deadlock breaker (tail after ``FMA_LATENCY`` - 1
       cycles of link wait), feedback on P6/P7
     - ``wh_issue`` (directed chain of FP pairs: one instruction every
       ``FMA_LATENCY`` cycles; directed FP split: each pair whose tail reads
       an FP I/O load split exactly once; random FP pairs)
     - passing
   * - IQ-13
     - Result-slot reservation of P6 and P7: one result per port and cycle,
       FMISC/FCVT against FMA and FP pair tails
     - ``wh_issue`` (directed "P6 result slots" phase and random FP phases;
       model: exact grants with the reservations; scoreboard: no result
       register conflict among executing operations), ``wh_issue_chk``
     - passing
   * - IQ-14
     - FDIV and FSQRT: granted only with ``fdiv_ready`` and not within two
       cycles of the previous one; woken by ``fdiv_wakeup``
     - ``wh_issue`` (directed FP divides and random FP phases; the bench's FP
       divider holds one operation and lowers ``fdiv_ready`` from the EX
       cycle after the divide's until its wakeup)
     - passing
   * - IQ-15
     - Flush, kill and load replay with FP entries and FP pairs in flight
     - ``wh_issue`` (random FP phases with mispredicts, flushes, load replays,
       speculation off and dispatch back-pressure)
     - passing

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
     - ``execute_vision_host`` (pairs complete head then tail on consecutive
       cycles, with the tail using the head's value; grouped chain),
       ``wh_execute_chk``
     - passing (both configurations)
   * - EX-02
     - Bypass of the last two result cycles; register-file read after write
     - ``execute_vision_host`` (issue at the earliest cycle, so every bypass
       path is used), ``top_vision_host_random_s1`` and ``top_vision_host_random_s2``
     - passing (both configurations)
   * - EX-03
     - Branch unit: all branch kinds, JAL/JALR link, resolution path shared
       with lane-0 tails
     - ``execute_fu`` (every branch kind with right and wrong predictions),
       ``execute_vision_host`` (mispredicts, kills, branch-tailed pairs),
       ``top_vision_host_rv64i_branch``
     - passing (both configurations)
   * - EX-04
     - Pipelined multiplier (4 stages): one multiply a cycle
     - ``execute_fu`` (a multiply a cycle; results timed), ``wh_issue``
       (3-stage vision-host and 4-stage bringup-min timing). The top-level
       throughput test ``top:perf_mul_throughput`` is planned.
     - passing (unit); no test (top level)
   * - EX-05
     - Iterative divider (radix 4, early termination): latency bound, abort
       on kill, busy back-pressure
     - ``execute_fu`` (each result and its cycle checked, kills, flushes;
       latency against operand width printed and checked against the step
       count: 35 cycles for 64 bits, 19 for 32), ``execute_vision_host``
       (div_ready), ``top_vision_host_rv64m``
     - passing (both configurations)

FP execution units
------------------

The FP execution units of ``rtl/fpu`` (the FMA pipe, the divide and square-root unit,
the non-arithmetic unit and the conversion unit) are tested alone by the benches of
``dv/unit/fpu``, one test per unit and mode, each on its fixed seed. The benches drive
the ports of the units as the FPU microarchitecture chapter fixes them (section Common
rules of the units) and check every result against an independent reference, never
against the design.

Reference (``dv/unit/fpu/tb_fpu_ref.c``, DPI-C). Floating-point results come from the
host's IEEE 754 arithmetic: ``fma``/``fmaf``, addition, subtraction, multiplication,
division, ``sqrt``/``sqrtf`` and the C conversions, under ``fesetround`` (RNE, RTZ, RDN,
RUP), with the five flags from ``feclearexcept``/``fetestexcept``. The operands are
``volatile`` and the file is compiled with ``-ffp-contract=off -frounding-math
-fno-fast-math`` and without ``-march`` options, so that nothing is contracted or folded
at compile time. The host (x86-64, SSE) detects tininess after rounding, as RISC-V
specifies; the reference's self-test checks this on products that round to the minimum
normal value of each format (binary32 ``18631 * 2^-100 * 1801 * 2^-51 = 2^-126 (1 -
2^-25)``: NX without UF in RNE, UF and NX in RTZ; and the binary64 counterpart). RMM has
no host mode: its result is the RNE result except when the exact result lies exactly
halfway between the RDN and RUP results, then the one of larger magnitude (with the RNE
flags, which are the same in those cases). The halfway test is exact: the midpoint has
at most 54 significant bits, and the products and sums needed are formed exactly in
binary128 (``__float128``; a sum through the exact two-sum). Conversions to integers in
RMM use C ``round``. What RISC-V adds to IEEE 754 is written in the reference from the
F and D chapters: canonical NaN results, NaN-boxing of binary32 operands and results, NV
for inf * 0 + qNaN in the fused operations, FMIN and FMAX of the F chapter's version 2.2,
the quiet FEQ and signalling FLT and FLE, FCLASS, the saturation values and flags of the
conversions to integers, sign-extended 32-bit integer results (FMV.X.W, FCVT.W and
FCVT.WU). Every FPU test first runs the reference's self-test, 167 vectors computed by
hand from IEEE 754-2008 and the F and D chapters; a mismatch fails the test.

Timing rules the benches check, from the FPU microarchitecture chapter's common rules:
an operation is removed by the kill or flush of any cycle from its request
cycle to the cycle before its result; the mask clears of those cycles are applied to its
tag; ``res_o`` is a register, so the kill and clear of the result cycle do not change it
(the receiver applies them). Every result is compared in its cycle (fixed-latency units)
or against the unit's ready/wake protocol (divider): data, the five flags, ``to_int``
and the tag with its mask; each result exactly once, none for a removed operation, none
after a reset edge. Each bench has a cycle watchdog, and the divider bench a limit of 300
cycles per operation. The units' bound checkers (``dv/assert``: ``wh_fpu_fma_chk``,
``wh_fpu_divsqrt_chk``, ``wh_fpu_misc_chk``, ``wh_fpu_cvt_chk`` and
``wh_fpu_misc_stage_chk`` on every stage cell) are bound in the benches and run with them.

Coverage: each bench counts bins of operation x format x rounding mode x flag raised,
and operation x format x operand position x operand class (zero, subnormal, normal,
infinity, quiet NaN, signalling NaN, binary32 not NaN-boxed). Only the bins that the F
and D chapters can produce are declared (no UF for an addition, no OF, UF or DZ for a
square root, no NX for a 32-bit integer converted to binary64, ...); the bins with their
counts and the holes are printed at the end of the run. The FMA and conversion benches
also count corner results: halfway cases (the RNE and RMM results differ), the minimum
normal value with and without UF, exact zeros from cancellation in RDN and in the other
modes. In the last run every declared bin was hit in every test (``fpu_fma``: 330, 234
and 62 bins; ``fpu_fma_pairs``, random only: 330, 234, 62 and 24 pair events;
``fpu_divsqrt``: 90, 39 and 5 protocol events; ``fpu_misc``: 32 and 234; ``fpu_cvt``: 225,
65 and 15). A hole would be listed by name at the end of the test's log.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - FP-01
     - FMA pipe arithmetic: FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB, FMUL in binary32
       and binary64, five rounding modes, five flags, subnormal inputs and outputs,
       tininess after rounding, NaN-boxing, canonical NaN
     - ``fpu_fma``: every triple of 11 special operands per operation, format and mode;
       overflow in each mode; results that round to the minimum normal with and
       without UF; exact and inexact halfway cases; exact cancellation (-0 in RDN, +0
       otherwise, the +0 product of FMUL in RDN); sticky-only addends; cancellation to
       a subnormal; 200,000 cycles of random operations (uniform bit patterns, specials,
       exponents at the edges of the range, short significands for halfway cases, the
       addend at or near the negated product)
     - passing
   * - FP-02
     - FMA pipe: one operation a cycle, latency ``FMA_LATENCY`` (4)
     - ``fpu_fma`` measures and checks the latency of one operation and of a pair
       (head in t + 4, tail in t + 8) and prints the directed phase's throughput
       (57,671 results in 57,682 cycles)
     - passing (latency 4, one a cycle)
   * - FP-03
     - FP pairs through the waiting station: the tail takes the head's result in
       operand a, b or c; port busy in the cycle the tail enters; pairs in consecutive
       cycles; a killed head kills its tail; ``ws_busy_o``
     - ``fpu_fma_pairs``: random pairs mixed with single operations, bursts of pairs
       in every free cycle (up to 3 tails waiting at once), kills of tails in the
       waiting station and in the pipe (also of a tail alone, whose mask has a younger
       bit than its head's), flushes, mask clears, resets; the tail's
       expected result is the reference applied to the head's expected result
     - passing
   * - FP-04
     - Divide and square root: correctly rounded in every mode and format, flags,
       early out for special operands and power-of-two divisors, one operation in
       flight, ``ready_o``, ``wake_o`` one cycle before the result, a kill frees the
       unit the next cycle
     - ``fpu_divsqrt``: every pair of 11 special operands per mode and format,
       structured quotients and roots (overflow, underflow, subnormals, the minimum
       normal boundary), 12,000 random operations, requests in the result cycle when
       ``ready_o`` allows, kills in flight and in the wake cycle, flushes, resets; each
       latency checked against the unit's stated figure
     - passing
   * - FP-05
     - Divider latency and throughput (FPU chapter, section Divide and square root: 13
       cycles for binary32, 20 for binary64, 6 for a power-of-two divisor, 3 for special
       operands, also the package's ``DIVSQRT_LATENCY_*``; ready in the result cycle)
     - ``fpu_divsqrt`` (``make test TESTS=fpu_divsqrt``) prints min/mean/max per
       operation, format and operand kind and fails on a latency other than the stated
       one; measured 13, 20, 6 and 3; a new request was taken in every result cycle
     - passing
   * - FP-06
     - Non-arithmetic operations: sign injection (also of non-boxed operands), FMIN and
       FMAX (2019 semantics), FEQ, FLT, FLE with their NV rules, FCLASS, FMV.X.W (sign
       extension), FMV.X.D, FMV.W.X (NaN-boxing), FMV.D.X; ``MISC_LATENCY`` (2)
     - ``fpu_misc``: every pair of 16 corner operands for every operation and format,
       150,000 cycles of random operations with kills, flushes, mask clears, resets;
       latency measured and checked
     - passing
   * - FP-07
     - Conversions: FCVT.S.D, FCVT.D.S, FP to W, WU, L, LU (saturation values, NV
       without NX, sign-extended 32-bit results) and W, WU, L, LU to FP, five modes;
       ``CVT_LATENCY`` (2)
     - ``fpu_cvt``: the integer range edges (2^31, 2^32, 2^63, 2^64, -2^31 - 1,
       -2^63 - 1, +-0.5, +-1.5, +-2.5, 2^31 - 0.5, 2^32 - 0.5, 2^31 - 1.5, -2^31 + 0.5,
       ...) as binary64 and as their binary32 neighbours below and above, in every mode
       and integer format; random values near each limit;
       integer edges (halfway cases of both formats) to both formats; binary64 values at
       the binary32 overflow and tininess boundaries; 150,000 cycles of random
       conversions with kills, flushes, mask clears, resets; latency measured and
       checked
     - passing
   * - FP-08
     - Every FPU test can fail
     - Deliberate test bugs in a copy of the reference (never in the product), one
       per test, each run against the unchanged bench and design: see the table below
     - passing (each test failed on its planted bug)

Deliberate test bugs, applied to a copy of ``tb_fpu_ref.c`` outside the repository and
run with the benches against the design (the reference's self-test still passed in each
case, so the failures come from the comparison with the design):

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Bug planted in the copy of the reference
     - Result
   * - ``fpu_fma``, ``fpu_fma_pairs``
     - binary64 FMADD in RMM rounded as RNE (halfway cases go to even)
     - failed: 7 and 7 mismatches (first in ``fpu_fma``: FMADD.D RMM
       3ff0000000000001 * 3ff0000000000001 - 1.0)
   * - ``fpu_divsqrt``
     - UF dropped from binary64 divisions
     - failed: 242 mismatches
   * - ``fpu_misc``
     - FMAX.S orders -0 and +0 as equal
     - failed: 1 mismatch (FMAX.S of -0 and +0 in the directed phase)
   * - ``fpu_cvt``
     - FCVT.WU.D in RTZ zero-extended instead of sign-extended
     - failed: 287 mismatches

Probes of the benches' strength, run outside the repository: 17 one-line faults in copies
of the RTL, each run against its unit's test. Caught (13): the lost bits of a denormalized
quotient left out of the divider's binary32 sticky bit, the divider ready in its ROUND
state (``fpu_divsqrt``); RDN rounding that ignores a sticky-only remainder in the shared
rounding cell (``fpu_cvt`` and ``fpu_divsqrt``); the sign of an exact zero sum in RDN, the
addend bits below the window left out of the binary32 and of the binary64 sticky bit
(``fpu_fma``); the forwarding of a head's result into operand c of its tail, a tail
killed in its issue cycle still written into the waiting station (``fpu_fma_pairs``, the
latter first by ``wh_fpu_fma_chk``); NV of FMIN and FMAX raised for a quiet NaN, FSGNJX
taking a's sign alone, mask bits not cleared in a stage cell (``fpu_misc``, the latter
first by ``wh_fpu_misc_stage_chk``); the overflow-on-increment tests of W and WU with one
integer bit left out (``fpu_cvt``; the W one only after the range-limit vectors of FP-07
were added, which the first version of the bench did not have). Not caught, and
equivalent by reasoning (4): the addend bits below the window in the FMA's tininess
decision (binary32 and binary64; near the minimum normal value every non-zero addend
lies inside the window); the remainder's sticky bit in the divider's binary64 tininess
decision (no quotient of two significands lies strictly between 1 - 2^-53 and 1, so the
all-ones pattern that the decision needs is exact); the kill test of a waiting-station
slot in its due cycle (the stage-1 cell drops a killed tail in the same cycle).

Seeds and lengths beyond ``make test``, run by hand on the built benches: seeds 2 to 21 and
22 to 41 of every test on two successive versions of the benches and units
(``+verilator+seed+N``; 200 runs, one failure: seed 38 of ``fpu_misc`` drew no
reset under traffic, which the bench requires; a reset in the middle of every random
phase now makes that impossible), seeds 42 to 51 of every test on the final version (50
runs, all passing), and one run of each test with ten times the random
phase (``+random_n``): 1.58 million FMA results, 1.60 million with 583,032 pairs, 190,829
divider results, 1.57 million conversions and 1.57 million non-arithmetic results, all
passing.

Limits of these benches, written down: ``ws_busy_o`` is not checked in the cycle a tail
leaves the waiting station, nor while a removed tail's slot would have been busy;
``wake_tag_o`` is compared on its destination and ROB index, not its mask; the FMA pipe's
latency is checked against ``FMA_LATENCY`` of the package (4, as the FPU chapter
states); each test runs one seed in
``make test`` (other seeds are run by hand with ``+verilator+seed+N``); the integration of
the units into the core is not tested here.

F and D in the core
-------------------

The top-level tests of the F and D extensions as the chapter "F and D in the core"
specifies them, in both configurations (``top_vision_host_<program>`` and
``top_bringup_min_<program>``). Every directed program runs on QEMU too (``make
programs-qemu-check``; ``fp_pair_chain_nogroup`` excepted, it writes ``mwhctl``), and the
bench compares the core's commit trace with QEMU's commit log record by record, FP
destination writes included, besides the reference model's check of every retired
instruction. The FP programs are built with ``-DWH_FP``: ``crt0.S`` sets mstatus.FS to
Initial, writes f0 to f31 and fcsr with zero (the FP registers are not reset) and sets
FS to Initial again before ``main``; the other programs leave FS Off. All programs are
built with ``-march=rv64imafdc_zicsr_zifencei -mabi=lp64``; the integer programs' QEMU
commit logs are unchanged by it in every compared field (checked against the logs of
the earlier flags: only counter reads differ, which are never compared), except
``zicsr``, whose misa now reads F and D.

What was run for the states below: ``make programs-qemu-check`` (every program passes on
QEMU, the integer programs' logs unchanged except ``zicsr``'s misa); the reference model's
standalone harness on every FP program, whose commit logs match QEMU's record by record
(FP destinations included; ``fp_pair_corners`` excepted, whose uncached load reads 0 in
that harness); and, on the tree merged with the F and D units, the vision-host bench for
every FP directed program, for
``top_vision_host_random_fp_s31`` to ``_s33``, ``fp_matmul``, ``pmu_fp_events`` and
``pmu_events``, and for ``rv64i_alu``, ``random_s1``, ``zicsr`` and ``add_chain`` (all four
passing). No bringup-min test was run on the merged tree.

Expected values. The programs ``fp_arith_s``, ``fp_arith_d``, ``fp_round``, ``fp_nan``
and ``fp_flags`` are generated by ``dv/tests/scripts/gen_fp_cases.py`` from case lists;
each case's expected register value (all 64 bits: a binary32 result NaN-boxed) and
fflags value come from ``dv/tests/scripts/fp_ieee.py``, an exact implementation of the F
and D chapters written for the tests (rational arithmetic rounded once in each mode,
tininess after rounding, canonical NaNs, NaN-boxing, the RISC-V min/max, compare,
classify and conversion rules), independent of the core, of the reference model and of
QEMU. Some cases also carry a closed form that the generator checks against that
implementation. Every generated program passes on QEMU, so two independent
implementations agree on every case. The hand-written programs check closed forms.

Commit-log format of an FP destination. An instruction that writes an FP register
carries ``f<rd> 0x<data>`` where an integer destination carries ``x<rd> 0x<data>``:
the register number right-aligned in two characters (``f 5``, ``f12``), as Spike's
``--log-commits`` writes it, and the register's 64 bits (a binary32 value NaN-boxed).
f0 is an ordinary register and is logged; x0 never is. The converter of QEMU's log
(``qemu_log_to_commits.py --fp``, QEMU with ``-d fpu``, used for the FP programs) takes
the data from the FP registers of QEMU's CPU dump; ``compare_commits.py`` compares class,
number and data. The bench's commit log takes the class from ``trace_rd_fp``
(``wh_commit_rec.rd_fp``); its reader of QEMU's log (``wh_tb_qemu_log``) must accept
``f<rd>`` records and compare the class as well as the number and data. fflags is not in
the record (the trace port does not carry it): flags are checked through the programs'
reads of fflags and fcsr, whose values are compared like every integer write.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - FPC-01
     - Every F and D instruction with checked results: arithmetic, the four fused
       multiply-add forms, divide and square root, sign injection, min/max, compares,
       FCLASS, FMV in both directions, every conversion, FLW/FSW/FLD/FSD
     - ``top_vision_host_fp_arith_s`` (F: 248 cases), ``top_vision_host_fp_arith_d``
       (D and the conversions between S and D: 265 cases): normal, subnormal, zero,
       infinite and NaN operands, overflow, underflow, division by zero, invalid; result
       and fflags of each case; registers rotate through f0 to f31; log-match
     - failing (vision-host, run on the merged F and D core: the model and QEMU comparisons matched, the bench's own event cross-check of loads and stores did not count FP loads and stores; the bench is fixed, not re-run); not run (bringup-min)
   * - FPC-02
     - Rounding modes RNE, RTZ, RDN, RUP, RMM, static and DYN (frm)
     - ``top_vision_host_fp_round``: 52 inputs, 520 cases (add, sub, mul, div, sqrt, fused
       multiply-add, conversions to and from integers and between the formats, both
       formats; ties and non-ties, positive and negative, overflow), each in all five
       modes static and again with DYN and frm holding the mode (frm read back); the
       generator rejects an input whose results do not differ between the modes
     - passing (vision-host, merged F and D core); not run (bringup-min)
   * - FPC-03
     - Flags NV, DZ, OF, UF, NX raised and accrued; fflags, frm, fcsr
     - ``top_vision_host_fp_flags``: each flag raised alone (OF and UF with NX), exact
       subnormal results without UF, quiet FEQ and signalling FLT; all five accrued one
       operation at a time with fflags read after each; flags of independent operations
       in flight read by one fflags read; every CSR form on fflags, frm and fcsr
       (fcsr = frm << 5 | fflags, upper bits zero), FSFLAGS, FRFLAGS, FSRM, FRRM,
       FSCSR, FRCSR; besides, every case of FPC-01 and FPC-02 checks fflags
     - passing (vision-host, merged F and D core); not run (bringup-min)
   * - FPC-04
     - NaN-boxing and canonical NaNs
     - ``top_vision_host_fp_nan``: binary32 operands not NaN-boxed (four patterns) in
       arithmetic, fused multiply-add, compares, FCLASS, sign injection, min/max,
       conversions and FSQRT; FMV.X.W and FSW of such values; binary64 operations on
       NaN-boxed binary32 values; NaN payloads (quiet and signalling, both signs) to the
       canonical NaN; FLW, FMV.W.X and binary32 results NaN-boxed
     - failing (vision-host, run on the merged F and D core: the model and QEMU comparisons matched, the bench's own event cross-check of loads and stores did not count FP loads and stores; the bench is fixed, not re-run); not run (bringup-min)
   * - FPC-05
     - FS Off: an FP instruction and an fcsr access trap as illegal; reserved rounding
       modes and encodings trap
     - ``top_vision_host_fp_fs_off``: 42 instructions with FS Off (every class, FP loads
       and stores, the four RVC FP forms, every fflags/frm/fcsr access) trap with cause
       2, write no register or memory and leave FS Off; FS Initial/Clean to Dirty and SD
       on an FP register write, an FP load and an fcsr write, not on an fcsr read;
       static rm 5 and 6 and DYN with frm 5, 6, 7 on five rounding operations (sign
       injection, min/max, compares and static modes run with frm 7); fmt 2 and 3,
       undefined FCVT integer formats, FMV.X.W/FCLASS with other funct3
     - failing (vision-host, run on the merged F and D core: the model and QEMU comparisons matched, the bench's own event cross-check of loads and stores did not count FP loads and stores; the bench is fixed, not re-run); not run (bringup-min)
   * - FPC-06
     - Context switch saving and restoring the FP state by mstatus.FS/SD
     - ``top_vision_host_fp_context``: an M-mode kernel switches two U-mode tasks on
       ecall with lazy FP save (only when SD reads 1) and lazy restore (FS Off for the
       next task, its first FP instruction traps, the kernel restores and returns to
       it); all 32 registers and fcsr of both tasks checked after each switch; the
       kernel's log of FS at each trap and its save and restore counts checked
     - failing (vision-host, run on the merged F and D core: the model and QEMU comparisons matched, the bench's own event cross-check of loads and stores did not count FP loads and stores; the bench is fixed, not re-run); not run (bringup-min)
   * - FPC-07
     - RVC FP loads and stores
     - ``top_vision_host_fp_rvc``: C.FLD and C.FSD (f8 to f15, offsets 0 to 248, three
       base registers), C.FLDSP and C.FSDSP (any register, offsets 0 to 504), against
       integer loads and stores; 32-bit FP instructions across a fetch block and a line
       between RVC FP forms
     - failing (vision-host, run on the merged F and D core: the model and QEMU comparisons matched, the bench's own event cross-check of loads and stores did not count FP loads and stores; the bench is fixed, not re-run); not run (bringup-min)
   * - FPC-08
     - FP loads and stores with forwarding from integer stores and back
     - ``top_vision_host_fp_mem_fwd``: SD/SW/SH/SB to FLD/FLW (full and partial
       overlap), FSD/FSW to LD/LW/LWU/LH/LB/LBU and to a wider integer load, FSD/FSW to
       FLD/FLW, and a loop carrying a value through memory as a double and as an
       integer (every load forwarded from the store before it), closed-form result
     - failing (vision-host, run on the merged F and D core: the model and QEMU comparisons matched, the bench's own event cross-check of loads and stores did not count FP loads and stores; the bench is fixed, not re-run); not run (bringup-min)
   * - FPC-09
     - FP kernel from L1: IPC and FP pair rate from the hpmcounters
     - ``top_vision_host_fp_matmul`` (16 x 16 binary32 matrix multiply, four times, an
       FMADD.S chain per element; exact closed-form results): prints the region's IPC,
       FP pairs formed (event 95), FP instructions issued (94), F and D instructions
       retired (98) and the FP pair rate (2 x pairs / FP retired). No target: the
       figures are printed; the test fails if events 94 or 98 read zero. Every FMADD.S
       of an element but the first is an FMA tail candidate of the one before (the
       accumulator, distance 6 across the loop's branch; points ``cg_fp_pair_head_fma``
       and ``cg_fp_pair_tail_fma``), and rule 7 of the decode chapter's pairing rule
       refuses each: an R4 head fills the entry's three source fields and the tail's
       two loaded operands need a fourth and a fifth. The kernel therefore forms no FP
       pair (event 96 counts the refusals); formed FMA-class pairs are FPC-14's part (c)
     - passing (``make test`` of ``top_vision_host_fp_matmul`` and ``top_bringup_min_fp_matmul``: region IPC 2.132 and 1.029, 0 FP pairs formed, 17,515 and 18,280 FP issued, 51,200 F and D retired, FP pair rate 0.000; over the whole run 15,286 and 15,330 FP pairs refused for their sources)
   * - FPC-10
     - FP pair add chain with grouping on and off, beside the integer add chain
     - ``top_vision_host_fp_pair_chain`` (256 x 32 dependent FADD.D/FMUL.D, every
       FMUL.D a candidate tail of the FADD.D before it) and
       ``top_vision_host_fp_pair_chain_nogroup`` (``mwhctl`` bit 0 clear): the FP
       chain's instructions per cycle, the integer add chain of the same program
       (``wh_perf_int``) and their ratio, and the FP counters. No target (the FMA latency
       of 4 sets both chains' rates by the specification's timing); the test fails if
       events 94 or 98 read zero, if event 95 reads zero with grouping on, or if it is
       not zero with grouping off
     - passing (``make test`` of ``top_vision_host_fp_pair_chain`` and ``_nogroup``: FP chain 0.250 per cycle with grouping on and off, 4,100 FP pairs formed with grouping on, 0 with it off; integer add chain of the same program 0.980 and 0.499; ``top_bringup_min_fp_pair_chain`` and ``_nogroup``: 0.250 both ways, 4,084 and 0 FP pairs, integer chain 0.990 and 0.499)
   * - FPC-11
     - Random streams with F and D instructions
     - ``top_vision_host_random_fp_s31`` to ``_s33`` (``+rand_fp=1``; plain, with traps
       (reserved rounding modes among them), with interrupts and AXI stress): FP
       arithmetic in both formats, static modes and DYN, fused multiply-adds, compares,
       moves, conversions, FP loads and stores with their RVC forms, FP CSR accesses,
       dependent FP chains; checked by the reference model on every record (no QEMU
       log)
     - passing (seeds 31 to 33 in both configurations, ``.ci/run``; seed 32 takes 449 s
       and 326 s of CPU time in the coverage builds, within the runner's 1,500 s guard)
   * - FPC-12
     - Cover points: FP pairs and flags
     - ``wh_tb_coverage`` ``cg_fp_pair`` (candidate FP pairs in the retired stream by
       head and tail operation class: add/sub, mul, fused multiply-add; points
       ``cg_fp_pair_head_<class>`` and ``cg_fp_pair_tail_<class>``; a candidate is a
       tail candidate of the decode chapter's pairing rule, a tail never a head, the
       refusal rules not applied) and ``cg_fp_flag``
       (each flag seen set by a read of fflags or fcsr: ``cg_fp_flag_<nv|dz|of|uf|nx>``);
       ``wh_tb_events``: FP pairs formed (``c_fp_pair_formed``, from the core's event
       record); ``wh_tb_probe_rob`` (bound into the ROB): FP pairs formed by head and
       tail class (``c_fp_pair_formed_<head>_<tail>``, from the retired entries' pair
       flags); ``wh_tb_cov_fp_probe`` (bound into each issue-queue entry): an FP pair
       split by the deadlock breaker (``c_fp_pair_split``) and a branch kill of an FP
       pair's tail alone while it waits in the queue (``c_fp_pair_tail_killed``; a tail
       killed in the FMA pipe's waiting station is not covered); each required by the
       FP tests that reach it (``+require_cover``, ``dv/coverage/cover_points.list``)
     - passing (``make test`` of the FP pair tests in both configurations: ``fp_pair_chain`` and ``_nogroup`` hit cg_fp_pair head add and tail mul, ``fp_pair_chain`` c_fp_pair_formed; ``fp_matmul`` cg_fp_pair head and tail fma, 8,192 candidates, all refused by rule 7; ``fp_pair_corners`` cg_fp_pair head and tail fma, head mul, tail add, c_fp_pair_formed_fma_fma 63 (vision-host) and 33 (bringup-min), _mul_fma 63 and 63, _fma_add 63 and 63, c_fp_pair_split, c_fp_pair_tail_killed; ``fp_flags`` the five flags, in both configurations). The candidate relation is the pairing rule's since this change: cg_fp_pair head mul and tail add, which ``fp_pair_chain`` had hit only because the probe let an FMUL.D that is a tail be a head, are required of ``fp_pair_corners``

   * - FPC-13
     - F and D performance events (94 FP issued, 95 FP pairs formed, 96 FP pairs
       refused for their sources, 97 FP register stalls, 98 F and D retired)
     - ``top_vision_host_pmu_fp_events`` (bench only; the rounds of ``pmu_events`` with an
       FP workload, U-only and M-only filters): 94, 95 and 98 against the bench's own
       figures (``wh_tb_event_ref``: P6/P7 grants, FP pair entries written at
       dispatch, F and D instructions on the trace); 96 and 97 printed, no independent
       figure. ``wh_tb_events`` prints the totals of the FP event records in every
       top-level test
     - passing (``make test`` of ``top_vision_host_pmu_fp_events`` and ``top_bringup_min_pmu_fp_events``: 94, 95 and 98 within their figures, 98 counted 325 of 325 in U-mode and 0 in M-mode; ``top_*_pmu_events`` pass). The reference had counted 98 as a unit-interface event while computing it from the trace, so its figure read 0; and it required every integer event of ``pmu_fp_events``, which programs a few integer events beside the F and D ones: a program that programs an F and D event is now required to program all of them, any other program every integer event

   * - FPC-14
     - FP pair corner cases: the deadlock breaker on an FP pair, a branch kill of an FP
       pair's tail but not its head, FP pairs with fused multiply-add heads and tails
     - ``top_vision_host_fp_pair_corners``: an FADD.D -> FMUL.D pair whose tail's other
       operand comes from an uncached load between head and tail (only at the ROB
       head, behind the head: the breaker must split the pair), 64 times; an FADD.D ->
       FMUL.D pair behind an FDIV.D with a data-dependent branch between head and tail
       (xorshift bits), 128 times; (c) FMA-class pairs that fit the entry's three
       source fields (rule 7): FMADD.D -> FMSUB.D reading the head in all three
       operands, FMUL.D -> FMADD.D with one other operand, FMADD.D -> FADD.D reading
       the head twice, 64 times each (points ``c_fp_pair_formed_fma_fma``,
       ``_mul_fma``, ``_fma_add``, ``cg_fp_pair_head_fma``, ``_tail_fma``,
       ``_head_mul``, ``_tail_add``); closed-form sums; log-match
     - passing (``make test`` of ``top_vision_host_fp_pair_corners`` and ``top_bringup_min_fp_pair_corners``, with part (c): vision-host 16 splits, 54 tail kills, 359 FP pairs formed; bringup-min 3 splits, 20 tail kills, 292 FP pairs formed; the cover points above hit in both)

   * - FPC-15
     - F and D decode in the decode unit (DE-07)
     - ``decode_fp_vision_host`` (see DE-07)
     - passing (both configurations)

   * - FPC-16
     - FP state of the CSR unit: fflags, frm, fcsr (frm << 5 | fflags, reserved bits),
       access illegal while FS is Off in U, S, M and debug mode, FS Dirty on every FP
       CSR write and on ``fp_dirty`` at commit, FS WARL values, SD, the sstatus view,
       misa F and D, flags ORed in at commit, the published ``fs`` and ``frm``
     - ``csr_fp_vision_host`` (directed cases and 40,000 random draws against the
       bench's own model, independent of ``csr``'s; fails if a case never occurred)
     - passing (both configurations)

   * - FPC-17
     - FP accrual at commit in the ROB: the flags and ``fp_dirty`` of the retiring
       instructions only
     - ``rob_fp_vision_host`` (``tb_rob`` with the monitor ``tb_rob_fp_accrue``: per-entry
       flags from the FP completion sources and ``fp_dirty`` from allocation, ORed over
       the commit slots every cycle; fails if no cycle accrued flags or ``fp_dirty``)
     - passing (both configurations)

Known limits. QEMU 10.0 leaves mstatus.FS Clean after an instruction that writes an
integer register and may raise flags (FEQ, FLT, FLE, FCVT to an integer) while the
specification sets FS to Dirty for them (``fp_dirty``); no program reads mstatus after
such an instruction while FS is Clean, so this difference is not exercised against
QEMU (the reference model checks it in the random streams). The FP figures of FPC-09
and FPC-10 have no target in the requirements; they are printed, never checked against
a threshold.

Load-store unit
---------------

``lsu`` runs random traffic in both configurations and checks it against a
program-order model of the LSU chapter. It fails if any case it requires was
never reached. ``lsu_order`` runs the directed memory-ordering scenarios in both
configurations. ``wh_lsu_chk`` is bound in both.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - LS-01
     - 32-entry LQ and 24-entry SQ (4/4): full stalls, wrap
     - ``lsu`` (LQ and SQ indices from the published tails, which wrap in
       the run). Full stalls are not counted.
     - passing
   * - LS-02
     - Store-to-load forwarding, all size and offset combinations
     - ``lsu`` (overlaps of every size; forwards required),
       ``top_vision_host_rv64i_mem`` (loads of just-stored data)
     - passing (both configurations)
   * - LS-03
     - Partial-overlap stall until the store drains
     - ``lsu`` (forward waits required), ``top_vision_host_rv64i_mem`` (partial
       overlap)
     - passing (both configurations)
   * - LS-04
     - Ordering-violation detection and flush from the offending load
     - ``lsu_order`` (scenarios A, D, E), ``lsu`` (violations and refetch
       flushes required), ``top_vision_host_pair_corners`` (ordering
       violations behind a divide)
     - passing (both configurations)
   * - LS-05
     - Store-set predictor: PC-indexed training on a violation, load held in
       the scheduler until its store's address, periodic clear, disable bit
     - ``lsu_order`` (scenarios B, C, F, G: hold sent to the scheduler and
       store address reported, enable bit, clear after 65,536 cycles, an
       untrained PC not held), ``lsu`` (store-set waits required),
       ``wh_issue`` (random store-set holds against the model),
       ``top_vision_host_stset_alias`` and ``top_bringup_min_stset_alias``
       (recurring store-to-load alias: fewer than 1 ordering violation per
       1,000 iterations after warm-up, from the hpmcounters),
       ``top_vision_host_stset_off`` and ``top_bringup_min_stset_off`` (trained
       loads fetched past a ``csrw mwhctl`` that clears STORE_SET_EN, the write
       delayed by 0 to 23 dependent adds so that it takes effect while they pass
       TR and WB: no load waits on the disabled predictor, ``a_stset_off``),
       ``top_vision_host_random_mwhctl_s2`` and
       ``top_bringup_min_random_mwhctl_s2`` (M-mode streams with
       ``+rand_mwhctl=1``: writes of mwhctl that toggle STORE_SET_EN in front
       of the ordering segments, ``a_stset_off``)
     - passing
   * - LS-06
     - LR/SC reservation: success, failure, loss by eviction and by trap
     - ``top_vision_host_rv64a`` (success, failure, cleared by any SC, SC to
       another line), ``lsu`` (SC success and failure), ``dcache_vision_host``
       (LR and SC on cacheable lines), ``dcache_resv_vision_host`` (line held
       for the 128-cycle window under eviction pressure; after it the SC fails
       exactly when the eviction notice came), ``top_vision_host_lrsc_evict``
       (constrained loops under eviction pressure succeed at the first SC;
       unconstrained sequences end). Loss by trap has no directed test.
     - passing (both configurations); no test (trap)
   * - LS-07
     - AMO execution at the ROB head (every AMO, both sizes)
     - ``top_vision_host_rv64a`` (all 18 AMOs), ``lsu``,
       ``dcache_vision_host`` (AMO ALU)
     - passing (both configurations)
   * - LS-08
     - I/O accesses at the ROB head, one at a time; uncached store waits for
       its response
     - ``lsu`` (uncached loads and stores at the head required),
       ``dcache_vision_host`` (uncached engine), ``top_vision_host_random_s1``
       (scratch I/O registers), every top-level program (UART, finisher)
     - passing (both configurations)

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
     - ``icache_vision_host`` (hits, misses, synonym pages on one physical
       page, random traffic), ``wh_icache_chk``. Capacity is not measured
       (planned: ``top:icache_capacity``).
     - passing (both configurations)
   * - IC-02
     - One refill outstanding plus next-line prefetch; prefetch buffer hit;
       disable bit
     - ``icache_vision_host`` (cold stream: the prefetcher must serve at least
       half of the lines; prefetch enable toggled in random traffic),
       ``frontend_vision_host`` (prefetch events required)
     - passing (both configurations)
   * - IC-03
     - Invalidation by ``fence.i``
     - ``icache_vision_host`` (fence.i advances the memory's epoch),
       ``frontend_vision_host`` (old code must not come back), ISA-06
     - passing (both configurations)
   * - IC-04
     - Uncached fetch from the I/O region
     - ``icache_vision_host`` (debug-module page: single-beat reads, nothing
       cached, bus errors). At the top level the debug ROM is fetched in
       ``top_vision_host_random_irq_debug``.
     - passing (``icache`` and ``random_irq_debug``: both configurations)

L1 data cache
-------------

``dcache_vision_host`` and ``dcache_bringup_min`` run the D-cache with the bus
interface, the asynchronous bridge and the bench's AXI4 slave memory against a
reference memory. Each fails if a required event class was never reached.
``wh_dcache_chk`` is bound. ``+seed=<hex>`` changes the stimulus seed (the bus
memory's stays): ``dcache_vision_host_s9``, ``_s13`` and ``dcache_bringup_min_s2``,
``_s21``, ``_s25`` run other seeds. Of 48 vision-host and 32 bringup-min seeds
tried by hand, every vision-host seed passed; at bringup-min 4 failed while the bench
kept committing stores behind a pending LR, SC or AMO (which the core never does: such
an access is the ROB head and waits for the older stores to drain). Since the bench
holds younger stores back until the atomic answers, ``_s2``, ``_s21``, ``_s25`` and 40
further bringup-min seeds run by hand pass. A load served early from a failing line's refill may return, per byte,
the bus memory's value or the latest store's (a store merged into an earlier
failed refill of the line is lost with it, as the D-cache chapter says).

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
     - ``dcache_vision_host`` (hits, misses, store drain over a footprint that
       overflows the sets), ``top_vision_host_random_s1`` and
       ``top_vision_host_random_axi_errors``
     - passing (both configurations)
   * - DC-02
     - 8 MSHRs (2) with secondary-miss merging of loads and committed stores
     - ``dcache_vision_host`` (secondary misses required)
     - passing (both configurations)
   * - DC-03
     - MSHR full refusal and retry
     - ``dcache_vision_host`` (MSHR-full replays required), ``lsu`` (MSHR waits
       required)
     - passing (both configurations)
   * - DC-04
     - Write-back buffer; miss to a line in it waits for its write response
     - ``dcache_vision_host`` (write-back-buffer hazards required)
     - passing (both configurations)
   * - DC-05
     - Bank conflict between a write and a load (replay)
     - ``dcache_vision_host`` (bank conflicts required)
     - passing (both configurations)
   * - DC-06
     - Store merge by read-modify-write (no write mask)
     - ``dcache_vision_host`` (drained stores with random masks),
       ``top_vision_host_rv64i_mem`` (stores merging into doublewords),
       log-match
     - passing (both configurations)
   * - DC-07
     - Clean of all dirty lines for ``fence.i``
     - ``dcache_vision_host`` (after each clean the bus memory must equal the
       reference), ``top_vision_host_random_s1`` (epilogue fence.i, then the
       memory is compared with the model's), ISA-06
     - passing (both configurations)

MMU
---

``mmu_vision_host`` and ``mmu_bringup_min`` run the MMU against the bench's
Sv39 model. Each fails if a required event class was never reached.
``wh_mmu_chk`` is bound.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - ID
     - Feature
     - Test / cover point
     - State
   * - MM-01
     - 32-entry fully associative ITLB and DTLB (8) with ASIDs and global bit
     - ``mmu_vision_host`` (four ASIDs, global mappings, L1 TLB capacity),
       ``top_vision_host_smode_kernel`` (two address spaces told apart by
       ASID without a fence; global kernel pages)
     - passing (both configurations)
   * - MM-02
     - 1024-entry L2 TLB (32), all page sizes
     - ``mmu_vision_host`` (directed L2 TLB capacity and hit latency; random
       traffic over 4 KiB, 2 MiB and 1 GiB leaves)
     - passing (both configurations)
   * - MM-03
     - Two concurrent Sv39 walks (one) through the D-cache; merge of a second
       miss to the same page
     - ``mmu_vision_host`` (concurrent walks required where there are two
       walkers; PTE responder with back-pressure and latency),
       ``dcache_vision_host`` (walker port). The merge of a second miss to the
       same page is not counted.
     - passing (both configurations)
   * - MM-04
     - Hardware A/D update: A speculative, D only at the ROB head;
       conditional update and restart on a changed PTE; atomic at memory with
       respect to other bus masters (AXI exclusive pair; a lost exclusive
       write restarts the walk; no exclusive support: ordinary write)
     - ``mmu_vision_host`` (every A/D update justified, A and D found set
       after the access), ``mmu_vision_host_ad_exact``,
       ``top_vision_host_smode_kernel`` (A after loads and fetches, D after
       stores only), ``top_vision_host_pair_corners`` (A/D set under an
       ordering violation), ``top_vision_host_mmu_dirty_spec``,
       ``top_vision_host_mmu_pte_rewrite``,
       ``top_vision_host_mmu_dirty_spec_excl_lost`` (half the exclusive
       writes refused), ``top_bringup_min_mmu_dirty_spec_no_excl`` (no
       exclusive support), ``mmu_vision_host`` (``resp_retry`` on 10 % of the
       matching compare-and-sets)
     - passing: ``mmu``, ``mmu_vision_host_ad_exact``, ``top_*_mmu_dirty_spec``
       (a store on a mispredicted path leaves D clear), ``top_*_mmu_pte_rewrite``
       (vision-host: the compare-and-set at memory finds the other master's
       PTE, the walk restarts and the store faults; bringup-min: the walk
       already reads the rewritten PTE, no compare-and-set),
       ``top_vision_host_mmu_dirty_spec_excl_lost`` (4 of 5 exclusive writes
       refused), ``top_bringup_min_mmu_dirty_spec_no_excl``,
       ``top_*_smode_kernel``, ``top_*_pair_corners``, both configurations
       where listed
   * - MM-05
     - ``sfence.vma`` with and without address and ASID; global entries kept
       by an ASID fence
     - ``mmu_vision_host`` (the four forms, fences racing walks, PTE changes
       during walks), ``top_vision_host_smode_kernel`` (the four forms after
       a PTE change, one run under another ASID)
     - passing (both configurations)
   * - MM-06
     - PTE checks: reserved bits, PPN beyond 40 bits, MPRV, SUM, MXR,
       non-canonical addresses
     - ``mmu_vision_host`` (reserved bits, W without R, pointer at level 0,
       misaligned superpage, PTE and leaf beyond 40 bits, non-canonical
       addresses, MPRV, SUM, MXR: each required),
       ``top_vision_host_smode_kernel`` (W without R, misaligned superpage,
       no leaf at level 0, MPRV, SUM, MXR)
     - passing (both configurations)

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
     - ``rob_vision_host`` (against the ROB chapter's cycle model; a full ROB
       required), ``wh_rob_chk``
     - passing (both configurations)
   * - RB-02
     - Up to 4 retirements a cycle (2); commit stops at exceptions and after
       serializing instructions
     - ``rob_vision_host`` (every commit slot checked each cycle),
       ``cg_retire``, log-match
     - passing (both configurations)
   * - RB-03
     - M/S/U CSRs and delegation (``medeleg``, ``mideleg``)
     - ``csr`` (delegation against the register model),
       ``top_vision_host_smode_kernel`` (exceptions),
       ``top_vision_host_interrupts`` (interrupts)
     - passing (both configurations)
   * - RB-04
     - Timer, software and external interrupt inputs; priority; vectored
       mode
     - ``top_vision_host_interrupts`` (software bits, CLINT software and
       timer, SSI before STI, vectored offsets), ``csr`` (interrupt selection
       and priority), ``rob_vision_host``. The external inputs come from the
       interrupt agent in ``top_vision_host_random_irq_debug``.
       ``cg_trap`` counts interrupt causes.
     - passing (both configurations; external inputs in
       ``random_irq_debug``)
   * - RB-05
     - WFI: wake on pending-and-enabled interrupt, TW, U-mode illegal
     - ``top_vision_host_interrupts`` (wake on CLINT levels, pending at once),
       ``top_vision_host_priv_mstatus`` (TW, U-mode illegal), ``csr`` (wfi
       wake-up)
     - passing (both configurations)
   * - RB-06
     - Interrupt deferred while the head performs an access with side effects
     - ``rob_vision_host`` (random I/O and head-only accesses with interrupts
       against the cycle model; the deferral is not counted). The top-level
       test ``top:irq_during_io`` is planned.
     - passing (``rob``); no test (top level)
   * - RB-07
     - Debug halt request, resume (``dret``), single step, ``ebreak`` into
       debug mode per ``dcsr``, exception in debug mode, halt at reset
     - ``rob_vision_host`` (halt requests, single step, ebreak to debug),
       ``csr`` (debug entry, ``dret``, debug-mode accesses),
       ``model_lockstep`` (halt and debug-ROM code on the model),
       ``top_vision_host_random_irq_debug`` (halt requests through the debug
       agent). Halt at reset (``dcsr.cause`` 5): ``rob_*`` (a halt before the
       first retirement) and ``top_<config>_debug_triggers`` (halt request
       held through reset by the debug agent). Single step at the top level:
       ``top_<config>_pmu_debug_count`` (PM-10). An exception in debug mode at
       the top level is planned (``top:debug_step``, ``top:debug_ebreak``).
     - passing (unit; ``random_irq_debug`` and ``top_*_debug_triggers``: both
       configurations); no test (the planned programs)
   * - RB-09
     - Triggers (Sdtrig ``mcontrol6``): registers and legalization; execute,
       load and store matches (equal, greater or equal, less than, NAPOT,
       chains of two); breakpoint exception in M and S handlers; debug-mode
       entry (cause 2) through the debug agent; a pair's head and tail;
       M-mode breakpoints only with MIE
     - ``csr`` (every access to the trigger registers against its model, and
       every cycle the configuration the units see), ``rob_*`` (execute
       triggers and load/store trigger codes at the head against the cycle
       model), ``top_<config>_triggers``, ``top_<config>_debug_triggers``,
       ``top_<config>_triggers_chain`` (chains of every pair of kinds:
       execute + execute, load + load, store + store, execute + load, load +
       execute, execute + store, execute + AMO, each with accesses or PCs that
       match one trigger only and must not fire)
     - passing (unit; ``top_*_triggers``, ``top_*_debug_triggers``,
       ``top_*_triggers_chain``: both configurations, with the reference
       model's triggers; ``model_trig``)
   * - RB-08
     - ``debug_mode`` and ``debug_halted`` timing
     - The debug agent fails a halt or resume that does not happen in time
       (``top_vision_host_random_irq_debug``). ``wh_core_chk`` is planned.
     - passing (debug agent in ``random_irq_debug``: both configurations);
       no test (``wh_core_chk``)
   * - RB-10
     - F and D at commit: each entry's flags ORed into ``fflags_accrue`` only in the
       cycle it retires (the retire prefix in program order, never for an instruction
       behind an incomplete one, removed by a branch kill, younger than a trapping
       instruction, or completed after an interrupt was taken); ``fp_dirty`` from the
       retiring entries' decode bit (FEQ and FMV.W.X set it, FSW, FMV.X.W and FCLASS
       do not)
     - ``rob_fp_retire_vision_host``, ``rob_fp_retire_bringup_min`` (``tb_rob_fp_retire``: directed phases
       against the bench's own reference of the retire prefix, checked every cycle),
       ``rob_*`` (random FP completions with flags), ``csr`` (the accrual into
       ``fflags`` and FS Dirty by commit and by a write of the FP CSRs)
     - passing (``make test`` of ``rob_fp_retire_vision_host`` and ``rob_fp_retire_bringup_min``);
       ``rob_*`` and ``csr`` not re-run for this row
   * - RB-11
     - Retirement of FP loads and stores (FLW with f0, FSW, C.FSD beside C.SD and SW),
       commit slots with ``rd_fp``, ``pdst``, ``stale_pdst``, load and store indices;
       FP pairs retiring as two instructions (``pairs_committed``), and an interrupt
       taken between an FP pair's head and tail (trap record with the tail's PC, flush);
       an FP load's page fault at the head (trap record, younger completed FP
       operations never retire); the trace of an FP destination (``rd_fp``, the FP
       file's 64 bits, f0 included) two cycles after commit; ``fp_committed`` and
       ``insn_committed`` one cycle after
     - ``rob_fp_retire_*``, ``rob_*``
     - passing (``make test`` of ``rob_fp_retire_vision_host`` and ``rob_fp_retire_bringup_min``;
       ``rob_*`` not re-run for this row). Not covered by ``rob_fp_retire_*``: an FP
       instruction taking an execute trigger at the head, single step over FP
       instructions, FS Dirty from a write of the FP CSRs (a CSR unit matter, in
       ``csr``)

Deliberate test bugs for the F and D unit benches (``rename_fp_*``, ``rob_fp_retire_*``), each a
one-line fault applied to a copy of the tree outside the repository and run against these
benches only (``make test`` in the copy): the FP accrual loop of ``wh_rob`` ORing the
whole window's flags when slot 0 retires (``retire[0]`` for ``retire[j]``): caught by
``rob_fp_retire_vision_host`` and ``rob_fp_retire_bringup_min`` (``fflags_accrue`` and ``fp_dirty``
differ from the reference); ``fp_dirty`` taken from ``rd_fp`` instead of the entry's
``fp_dirty``: caught by ``rob_fp_retire_vision_host`` (the FEQ phase); the FP committed map and
free list of ``wh_rename`` also fed by integer retirements: caught by
``rename_fp_vision_host`` (first by ``wh_rename_chk``'s FP free-list capacity
assertion); the FP map's kill input tied low: caught by ``rename_fp_vision_host`` and
``rename_fp_bringup_min`` (sources and destinations after the kill); the FP map's flush
input tied low: caught by ``rename_fp_vision_host``. A fault in the FTQ release index of
``wh_rob`` (the last retired slot's FTQ index taken from slot 0) is not caught by
``rob_fp_retire_*``, which do not check ``ftq_release``; it was not run against ``rob_*``. Nor
are mutant m24 (the trap cause of an early exception: ``rob_fp_retire_*`` dispatch none) and a
refetch event turned into a trap (``rob_fp_retire_*`` have no serializing instruction or ordering
violation); both are outside these benches' scope, and m24 is killed by its own test.

Bus interface
-------------

``biu`` (core clock), ``biu_async`` (through the asynchronous bridge,
400/250 MHz) and ``biu_async_reset`` (through the bridge, resets of both
domains under traffic) run the bus interface against the bench's AXI4 slave
memory; ``biu_viol`` and ``biu_viol_async`` add every protocol violation of
the slave, directed and at random (BI-10); ``biu_w_first`` and
``biu_async_w_first`` a slave that takes write data before the address
(BI-12). ``wh_axi_async_bridge_chk`` is bound into every bridge (the
``biu_async*`` tests, the D-cache bench and every top-level test).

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
     - ``biu`` (IDs below 8, never shared by two outstanding transactions;
       8 reads and 8 writes outstanding), the AXI agent's reused-ID check in
       every top-level test. The lowest-free-ID rule is not checked.
     - passing; no test (lowest free ID)
   * - BI-02
     - Out-of-order completion and interleaved read beats across IDs
     - ``biu``, ``biu_async`` (interleaved, out-of-order bursts),
       ``top_vision_host_random_axi_errors`` (out-of-order completion with beat
       interleaving), ``axi_mem_check`` (the agent's reorder mode)
     - passing (both configurations)
   * - BI-03
     - SLVERR/DECERR as access faults on fetch, load, page walk, uncached
       load, uncached store, LR/SC/AMO
     - ``icache_vision_host`` (fetch), ``dcache_vision_host`` (refill, head
       and walker errors), ``mmu_vision_host`` (PTE bus errors), ``lsu``
       (bus-error pages for loads, AMOs and I/O), ``biu``,
       ``top_vision_host_random_axi_errors`` (precise access faults on loads
       and uncached accesses),
       ``top_<config>_icache_refill_err`` (the AXI agent fails the first
       instruction read of a line: the fetch that waited on it takes the
       access fault; the next fetch of the line, with no other I-cache miss
       between, reads it again and runs). A failed line is not allocated (integration
       chapter, "Errors"); the AXI agent's transient read error fails one read
       of a line, tells the reference model the one access fault it causes, and
       requires a read of the line after it:

       - ``top_vision_host_dcache_refill_err``: M-mode, the first refill of a
         line answered SLVERR on every beat; the load faults (cause 5, mtval
         the address) and is skipped; about 3,000 cycles later another word of
         the line misses, is read again and loads the image's value.
       - ``top_vision_host_dcache_refill_err_rlast_early``: the same with
         RLAST on the second beat of the failing refill (``mwhbuserr`` cause 3).
       - ``top_vision_host_dcache_refill_err_rlast_none``: the same with no
         RLAST at all (cause 4).
       - ``top_vision_host_mmu_walk_err``: S-mode, Sv39, a walk whose PTE read
         is answered SLVERR faults the load (cause 5, mtval the virtual
         address); after ``sfence.vma`` the next walk reads the PTE line again
         and loads of two pages whose PTEs share it succeed.

       The top-level program ``top:bus_errors`` (fetch, uncached and LR/SC/AMO
       errors) is planned.
     - passing (both configurations; the D-cache and I-cache tests above from
       their own runs of ``make test TESTS=...``, not from the run of the last
       update); no test (``top:bus_errors``)
   * - BI-04
     - Imprecise errors: write-back and committed-store refill recorded in
       ``mwhbuserr``, interrupt 16, overflow, clear
     - ``dcache_vision_host`` (failing write-backs and refills reported on
       ``bus_err``), ``csr`` (the bus-error record),
       ``top_vision_host_buserr_clear`` (write-back errors at the top level,
       their record and its clearing: BI-11). The top-level program
       ``top:bus_errors_imprecise`` (committed-store refill, interrupt 16,
       overflow) is planned.
     - passing (unit; top level: write-back record and clear); no test (top
       level: refill, interrupt 16, overflow)
   * - BI-05
     - Asynchronous bridge to ``sys_clk``; read channel sustains one beat per
       system cycle
     - ``biu_async`` (read and write throughput measured: at least 0.9 beat
       per cycle of the slower clock), ``fifo_async`` (CC-02)
     - passing (at the bench's 0.9 threshold)
   * - BI-06
     - Bursts, sizes, strobes, AxCACHE, AxPROT, AxLOCK, AxQOS as in the
       integration chapter
     - ``biu`` (every AR and AW checked: address, length, size, WRAP for line
       reads, cache, protection from the requester's privilege, lock, QoS;
       strobes), the AXI agent's protocol checks and its attribute check
       (``wh_tb_axi_attr``: AxCACHE from the memory map, AxPROT against the
       reference model's fetch and data privilege, page-table lines from satp)
       in every top-level test
     - passing (both configurations; the privilege cases come from
       ``top_*_smode_kernel``; a copy of the bus interface with ``ARPROT``
       bit 0 always set fails ``top_vision_host_smode_kernel``, see the bus
       interface chapter)
   * - BI-08
     - AXI protocol violations of the slave (read data or write response for
       an ID with nothing outstanding, RLAST early or missing, a write
       response before the data): dropped, ``mwhbuserr`` cause, interrupt 16
     - ``biu``, ``biu_async``, ``biu_async_reset`` (every kind injected by the
       slave model; each report checked against the injections; broken bursts
       end with an error beat), ``top_vision_host_axi_violations``,
       ``top_bringup_min_axi_violations`` (the AXI agent injects every kind;
       the program takes the interrupt and its reads of ``mwhbuserr`` must name
       injected kinds and IDs, every kind at least once; the model checks every
       record)
     - passing (both configurations)
   * - BI-10
     - Every protocol violation of the slave leaves nothing in use (bus
       interface chapter, section "Protocol violations of the slave"): the
       report with the beat's or response's four ID bits, the hit access's
       completion, the ID's return (drain until ``RLAST`` or the violation
       timeout of 1,025 to 2,048 cycles; a write answered early completes with
       its late response or, at the timeout, as a bus error), traffic after it
     - ``biu_viol`` (core clock), ``biu_viol_async`` (through the bridge): one
       directed case per kind (R or B for an idle ID and for an ID outside the
       pool, RLAST early, RLAST missing with a fifth beat and with nothing
       after, B before the data with the write's own B later and as its only
       response), each injected with other transactions in flight, then the
       report check, the requesters' checks of every beat and response, and a
       pool check (8 reads and 8 writes outstanding at once, within the
       timeout of the violation); then every kind at random with errors and
       back-pressure. Every transaction ends within 64 cycles of the slave's
       last response to it; an ID left without ``RLAST`` is not reused before
       1,025 cycles; a write answered early only completes with
       ``wr_resp_err`` no sooner than 1,025 cycles after that response and
       within 2,048 (plus 300 cycles of crossings and B traffic).
       ``top_vision_host_axi_violations``, ``top_bringup_min_axi_violations``:
       the AXI agent also ends every second RLAST-missing read of a violation
       region after its fourth beat with nothing after, and answers a
       write-back early with its only response (armed by its turn, taken by the
       first write-back waiting for its data from then on); the program must
       end and both forms must be injected. Not checked: the exact release
       cycle (only the bounds above), ``proto_err_more`` timing, exclusive
       accesses (the unit bench makes none)
     - passing with the bus interface's rule for protocol violations
       (``biu_viol``, ``biu_viol_async``, ``biu``, ``biu_async``,
       ``biu_async_reset`` and ``top_bringup_min_axi_violations`` run on the
       RTL of that rule: early-only writes completed 1,061 to 2,019 and 1,046
       to 2,048 cycles after their response, IDs left without ``RLAST``
       reissued 1,089 to 2,049 and 1,047 to 2,048 cycles after); on the RTL
       before the rule ``biu_viol`` and ``biu_viol_async`` fail (a read ID kept
       for good). At the top level ``top_bringup_min_axi_violations`` (4 silent
       reads, 11 silent write-backs), ``top_vision_host_axi_violations`` (5 and
       1: its stream writes back only at its epilogue's ``fence.i``, whose
       first write-back takes the armed form) and
       ``top_vision_host_axi_violations_s7`` (4 and 10, at core cycles 13,454
       to 119,262 while the program runs) pass; seeds 8 and 9 of the same
       stream, which are not in ``dv/tests.list``, passed in both
       configurations (seed 9 at vision-host, like seed 6, writes back only at
       its epilogue).
   * - BI-09
     - Critical-beat-first line refills (WRAP) with early restart
     - ``biu`` (wrapping order checked per beat), ``icache_vision_host``
       (refill buffer answers, also on error lines before the failing beat),
       ``dcache_vision_host`` (line-buffer hits checked against the reference),
       ``dcache_stream_vision_host`` (miss latency printed, streaming target),
       ``axi_mem_check`` (the agent's WRAP read)
     - passing (both configurations); miss latency 122.9 to 116.6 cycles at
       vision-host (``dcache_stream_vision_host``)
   * - BI-07
     - Back-pressure on every channel (random ready)
     - ``biu``, ``dcache_vision_host``, ``axi_mem_check``,
       ``top_vision_host_random_axi_errors`` (back-pressure on every channel).
       The directed programs run without back-pressure.
     - passing (both configurations)
   * - BI-11
     - ``mwhbuserr`` after a failed write-back: VALID, CAUSE 0 and LINE; a
       write whose bit 0 is 0 clears the whole register, one whose bit 0 is 1
       changes nothing (registers chapter, ``mwhbuserr``)
     - ``top_vision_host_buserr_clear``, ``top_bringup_min_buserr_clear``
       (program ``buserr_clear``; the AXI agent answers the writes of a 4 KiB
       range with SLVERR and serves its reads): eight write-backs, one by
       eviction and seven by the clean of ``fence.i``, each record read whole;
       after ``csrw`` with ``x0`` and with ~1, ``csrrw`` with ``x0``,
       ``csrwi`` 0, ``csrrc`` and ``csrrci`` with bit 0 in the mask and
       ``csrrc`` with every bit, a later read is 0 in every bit and
       ``mip.MBEIP`` is 0; after ``csrwi`` 1, ``csrs``, ``csrsi`` and
       ``csrrc`` with every bit but bit 0, the record is unchanged. Not
       checked: an error in the cycle of the clearing write, ``OVERFLOW`` set
       by a second error, interrupt 16 (``mie.MBEIE`` stays 0)
     - passing (both configurations)
   * - BI-12
     - A W beat is presented only once its AW has been presented (``AWVALID``
       high, or already accepted), also when the slave takes W before AW,
       which AXI4 allows (integration chapter, "Bursts and sizes")
     - ``biu_async_w_first``, ``biu_w_first`` (line writes to a slave with
       WREADY high that holds each AW for 24 of its cycles: W bursts complete
       before their AW's handshake, through the bridge with the next write
       queued behind; the phase fails if that did not occur),
       ``top_vision_host_wb_stream_w_first``,
       ``top_bringup_min_wb_stream_w_first`` (program ``wb_stream``, a stream
       of write-backs, with ``+axi_w_first=32``: the AXI agent raises WREADY
       before AWREADY and holds each AW for 32 system cycles; every line read
       back and checked). The rule is checked exactly, counting AW handshakes
       against complete W bursts, by ``wh_axi_async_bridge_chk``
       (``a_w_after_aw``; ``a_w_not_held``: a beat whose AW has been presented
       is not held back), by the unit bench's AXI monitor and on every edge by
       the AXI agent in every top-level test
     - passing (both configurations)

Deliberate test faults of BI-10 (one-line changes applied by hand to a copy of
the bus interface, never to the product; each run against ``biu_viol``):

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Fault (``wh_biu``)
     - Old text and new text
     - Result
   * - The violation timeout never ends a drain (an ID left without
       ``RLAST`` is never returned)
     - ``rd_drain_end = viol_tick ? (rd_drain_q & rd_drain_aged_q) : '0``;
       ``rd_drain_end = '0``
     - caught: the pool check after the directed case "RLAST missing, no beat
       after" finds 7 reads outstanding at most
   * - A drain ends at the first timeout tick (0 to 1,024 cycles)
     - as above; ``rd_drain_end = viol_tick ? rd_drain_q : '0``
     - caught: ARID 0 reused 879 cycles after its burst ended without
       ``RLAST``
   * - A write completed by the timeout carries no error
     - ``wr_resp_err_q <= !axi.b_valid || axi.b_resp[1]``;
       ``wr_resp_err_q <= axi.b_valid && axi.b_resp[1]``
     - caught: a write answered early only completed without ``wr_resp_err``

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
     - ``top_vision_host_pmu_csr`` (inhibit, selectors, enables in S and U),
       ``csr`` (mhpmcounter3..10 with the event table, mcountinhibit,
       stopcount), ``wh_pmu_chk``
     - passing (both configurations)
   * - PM-02
     - At least 24 events: each event of the registers chapter's table
       counted on a program with a known count (pairs formed, pairs refused
       per reason, replays per cause, MSHR-full cycles, TLB walks, branch
       mispredicts, cache misses, write-backs, retired instructions, dispatch
       stalls per resource, ordering-violation flushes, ...)
     - The units' event pulses are checked against their models in
       ``decode_mop_vision_host``, ``rename``, ``execute_vision_host``,
       ``lsu``, ``lsu_order``, ``dcache_vision_host`` and ``rob_vision_host``;
       ``csr`` counts every event of the table (including 24, 31, 36, 50, 59
       and 80 to 85) with its model of the monitor. In every top-level test
       ``wh_tb_events`` checks events 2, 68, 69, 65 and 66 against the commit
       trace. ``top_<config>_pmu_dcache_secondary`` reads events 30 and 31
       for four loads of one missing line (1 and 3 from the event
       definitions). ``top_<config>_pmu_events`` reads every event through
       the counters against the bench's own figure (see `Event figures of
       the pmu_events tests`_).
     - passing (unit, trace check; ``top_*_pmu_events`` in both
       configurations: 76 comparisons each, none differs; the events without
       a figure are listed there)
   * - PM-06
     - Sscofpmf: OF, MINH, SINH, UINH of ``mhpmevent``, ``scountovf`` (S-mode
       mask, U-mode illegal), overflow sets OF and LCOFIP (once while OF is
       set), interrupt 13 delegated to S
     - ``csr`` (every cycle the OF bits and the counters against its model,
       overflows from counters written near all ones, mode filter by the
       registered privilege, LCOFIP timing, priority last);
       ``top_<config>_sscofpmf`` (S-mode handler takes the overflow of a
       counter preset 20 below, reads ``scountovf``; MINH and SINH count
       exactly the 101 U-mode instructions of a loop)
     - passing (``csr``; ``top_*_sscofpmf``: both configurations, with the
       reference model's Sscofpmf registers, which check OF and LCOFIP one way)
   * - PM-07
     - Top-down slots: retiring, bad speculation, front end, memory bound,
       core bound add up to W x cycles
     - Every top-level test (``wh_tb_events``): every cycle the monitor's
       classes summed since reset plus the ROB's occupancy equal W x cycles,
       and the retiring slots equal the commit trace's retire count;
       ``rob_*`` (``dispatched``, ``removed``, ``recovery``,
       ``head_mem_wait`` against the cycle model); ``csr`` (the classes from
       the records); ``top_vision_host_kernels_ipc`` prints the CPI stack of
       each kernel
     - passing (both configurations)
   * - PM-08
     - Misprediction restart counters (events 88 to 93)
     - Every top-level test: the monitor's restarts, total cycles and
       restarts over 14 agree with the bench's measurement
       (``wh_tb_events``); the figure of T-04 from the counters
     - passing (both configurations)
   * - PM-03
     - Counter write semantics (``minstret`` writer not counted)
     - ``top_vision_host_pmu_csr`` (written values held, exact instruction
       counting), ``csr`` (writer not counted), reference model, log-match
     - passing (both configurations)
   * - PM-04
     - Commit trace port: retire count, per-slot PC, instruction, rd and
       data, privilege, trap records, fixed latency
     - The trace monitor and scoreboard in every top-level test,
       ``rob_vision_host`` (trace record), ``sb_replay_model``,
       ``sb_replay_corrupt`` (planted corruptions reported), ``cg_retire``.
       The fixed latency is not checked.
     - passing; no test (latency)
   * - PM-05
     - Trace log matches the ISA simulator's commit log
     - log-match on every directed program with a QEMU log; ``sb_replay_qemu``
       and ``sb_replay_corrupt`` check the comparison
     - passing (every directed program with a QEMU log except ``misaligned``,
       in both configurations; ``sb_replay_qemu``, ``sb_replay_corrupt``);
       not compared: ``misaligned``, whose misaligned accesses QEMU completes
       and the core traps on (both allowed by the architecture); its tests run
       without the QEMU comparison (ISA-11)
   * - PM-11
     - Software interface: the register header and the performance-monitor
       driver of ``sw/`` (program, start, stop and read events with mode
       inhibits, CPI stack from events 80 to 85, ``mwhbuserr`` decode)
     - ``top_vision_host_sw_pmu``, ``top_bringup_min_sw_pmu`` (bench only: the
       CPI stack against its definition by multiplication, the top-down sum
       within the ROB size, M-mode inhibits exactly; ``mwhbuserr`` decode on
       constructed values only); every PMU, trigger and kernel program is built
       against the header and the kernels against the driver
     - passing (``make test`` of the sw/ branch, both configurations); no
       recorded bus error is decoded by a test
   * - PM-09
     - Counters written by CSR instructions (the Unprivileged ISA, "Zicsr",
       section "CSR Instructions"): ``minstret`` and ``mhpmcounter3..10`` of
       events 2 and 81 read back the value the instruction before wrote (zero
       and non-zero, by ``csrrw``, ``csrrs``, ``csrrc`` and ``csrrwi``) and
       then count only what retires after the writer; ``mhpmcounter3..10`` of
       event 67 (flushes at commit) the same, without the writer's flush (the
       values 0 to 7,000 written and read back with 0 to 7 ``addi`` between
       rounds); the writer is counted by the other counters
     - ``top_vision_host_pmu_counter_write``,
       ``top_bringup_min_pmu_counter_write`` (bench only: QEMU counts the
       writer); ``csr`` (the writer of a counter of event 2, 81 or 67 not
       counted by it; half of its ``mhpmevent`` writes select one of these)
     - passing (``top_*_pmu_counter_write``: both configurations; ``csr``)
   * - PM-10
     - Counting around debug mode with ``dcsr.stopcount`` = 1: ``minstret``
       and counters of events 2 and 81 count exactly the instructions retired
       outside debug mode, around halt requests (the debug ROM's code and its
       ``dret`` not counted) and single steps (every stepped instruction
       counted, also one whose step entry is taken in its commit cycle)
     - ``top_vision_host_pmu_debug_count``, ``top_bringup_min_pmu_debug_count``
       (three halt requests and eight single steps of the debug agent at the
       program's request; cover point ``cg_step_same_cycle`` required);
       ``csr`` (``stopcount`` applied to the event counts with the debug mode
       registered with them); the reference model (``minstret`` by the mode
       the instruction executed in)
     - passing (``top_*_pmu_debug_count``: both configurations); ``csr`` as
       in PM-09

Event figures of the pmu_events tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The program ``pmu_events`` programs ``mhpmcounter3..10`` with every event of the
registers chapter ("Event numbers") in twelve rounds of eight: nine rounds
without a mode filter over the whole table, two with MINH and SINH (U-mode
only) and one with SINH and UINH (M-mode only) over a selection, and the
top-down events 80 to 85 in one round each way. The workload of every round runs
in U-mode with Sv39 (4 KiB pages, TLBs and I-cache flushed before the round):
dependent add pairs, data-dependent branches, loads and stores that miss the
D-cache and evict dirty lines, two loads to one missing line, store-to-load
forwarding, stores whose address waits for a divide followed by a load of the
same address, uncached loads and stores, ecalls and illegal instructions taken
in M, and a supervisor software interrupt. The counter values go to the bench
through memory (``wh_pmu_ev``), as the other PMU programs do.

``wh_tb_event_ref`` computes its figure of each event from the commit trace and
from unit interfaces inside ``wh_core``, never from the units' event records or
the monitor. A round's window opens and closes at the trace records of the two
``mcountinhibit`` writes. The registers chapter lets a counter add an event one
or two cycles after it, and the write of ``mcountinhibit`` takes effect around
its writer's commit; the bench aligns an interface event of cycle e with the
trace record of commit cycle e and keeps two figures per round and privilege:
*lo*, the events at least 5 cycles inside the window whose privilege is the
same for 5 cycles either side, and *hi*, every event within 5 cycles of the
window, events of uncertain privilege counting for every filter. Retirement
events (2, 9, 65, 66, 68, 69, 81) are aligned exactly by the trace; only the two
window writes themselves fall between lo and hi. Exceptions and interrupts are
counted in the privilege they enter (the privilege changes at the end of the
trap stage and the monitor registers the privilege of the next cycle). The
rules:

* *bounded*: lo <= counted <= hi. Where nothing happens near a window's ends,
  lo = hi and the comparison is exact.
* *lower*: counted >= lo; the event also counts cases that no interface shows.
* *upper*: counted <= hi; the figure also holds cases the event does not count.
* *sum*: 82 + 83 + 84 + 85 of a round against figure(80) - figure(81); the
  difference is the change of the ROB's occupancy over the window, 0 to N
  (registers chapter, "Top-down slots"), so the bound is N either way.
* *none*: the bench has no independent figure; the counter is read and printed
  only.

A test fails on any *bounded*, *lower*, *upper* or *sum* mismatch, and prints
the table round / counter / event / filter / counted / lo / hi / rule / result.

.. list-table::
   :header-rows: 1
   :widths: 8 46 14 32

   * - Event
     - Bench figure (source)
     - Rule
     - Why the rule
   * - 0
     - 0
     - zero
     - the counter holds its value
   * - 1, 80
     - 1 (W) per cycle in the window
     - bounded
     - window ends: 5 cycles each (5 W slots)
   * - 2, 81
     - instructions retired (trace)
     - bounded
     - lo and hi differ by the two window writes
   * - 3
     - valid issue-port records, a pair on an ALU lane two, at most 7 a cycle
       (issue interface)
     - bounded
     - window ends
   * - 4
     - cycles in which the instruction buffer hands decode nothing (no valid
       slot or no ready; fetch interface)
     - bounded
     - window ends
   * - 8
     - pairs written into the IQ not pending, and pending tails completed (IQ
       allocation interface)
     - bounded
     - window ends
   * - 9
     - retired instructions whose ROB allocation had ``pair_tail`` (ROB
       allocation and commit interfaces, aligned with the trace)
     - bounded
     - exact: retirement
   * - 18
     - harmful-pointer reports (pair feedback interface)
     - bounded
     - window ends
   * - 20 to 23
     - load resolutions that replay, by cause (wakeup interface)
     - bounded
     - window ends
   * - 25
     - store-set holds sent to the scheduler (wakeup interface)
     - lower
     - loads that issued before their hold and wait in the LQ are not on an
       interface
   * - 28
     - lo: demand line reads of the I-cache on its bus port (id 0); hi adds
       every prefetch line read (id 1)
     - bounded
     - the I-cache chapter also counts a demand that claims a prefetched line,
       which makes no bus request: at most one per prefetch
   * - 29
     - prefetch line reads (id 1) of the I-cache's bus port
     - bounded
     - window ends
   * - 30
     - line reads of the D-cache's bus port (one per MSHR allocation)
     - bounded
     - window ends (a walk's or a store's miss is read on the bus too)
   * - 31
     - lo: load answers ``resp_miss`` of a load not killed in P4 for an MSHR
       already allocated (by a load's primary miss or seen at its bus read,
       free after the refill pulse that follows its last beat); hi adds the
       same answers to killed loads and every store drain that may merge
       (accepted while an MSHR holds its line or one of unknown line is busy,
       or followed within 32 cycles by the refill read of its line)
     - bounded
     - the store pipeline's merge decision is on no interface
   * - 32
     - line writes of the D-cache's bus port
     - bounded
     - window ends
   * - 34
     - lo: bank-conflict replay answers to loads not killed in P4 (D-cache
       load interface); hi adds those to killed loads
     - bounded
     - the D-cache chapter counts loads not killed
   * - 36
     - single (not line) reads and writes of the D-cache's bus port
     - bounded
     - window ends
   * - 37
     - the figure of 64
     - lower
     - a detection superseded by an older flush is on no interface
   * - 40, 41
     - miss responses of the ITLB and DTLB ports (TLB interfaces)
     - bounded
     - window ends
   * - 42, 43
     - walks: the first PTE read of a walker after its previous walk's last
       PTE (page-walk interface; no page-walk cache), told instruction or data
       by the VPN read from the PTE addresses against the pages recently
       requested on each TLB port; hi adds walks that match both or neither
     - bounded
     - window ends; attribution
   * - 48
     - valid branch resolutions (branch interface)
     - bounded
     - window ends
   * - 49
     - kills (branch interface)
     - bounded
     - window ends
   * - 51
     - resolutions that are taken and mispredicted (branch interface)
     - upper
     - whether a BTB entry predicted the transfer is not on the interface
   * - 64
     - refetch flushes (flush interface) that are not the flush after a
       retired serializing instruction (trace)
     - bounded
     - window ends
   * - 65, 66
     - trap records, exception or interrupt (trace), in the target privilege
     - bounded
     - exact: trace
   * - 67
     - flushes (flush interface)
     - bounded
     - window ends (the writes' own flushes)
   * - 68, 69
     - loads; stores, LR, SC and AMOs retired (trace)
     - bounded
     - exact: trace
   * - 82 to 85
     - their sum against figure(80) - figure(81)
     - sum
     - the classes themselves are decided from ROB and rename state that no
       interface carries
   * - 88 to 93
     - restarts measured from the kill, the IQ allocation and the issue
       records (registers chapter, "Misprediction restarts"); a miss restart
       when the I-cache fetch port answers a live request with a miss or the
       ITLB port misses during it; a miss within 2 cycles of either end of the
       restart puts it in hi of both classes
     - bounded
     - window ends; the monitor sees the misses as event records one or two
       cycles later than the ports show them
   * - 16
     - pending heads released without their tail (``pend_release``, IQ
       allocation interface)
     - lower
     - pointers not confirmed at formation are decided inside rename
   * - 56 to 59
     - cycles in which the free count of the ROB, the IQ, the LQ or the SQ
       (allocation interfaces) is below W, in that cycle or one of the two
       before
     - upper
     - rename dispatches a group only when these counts cover it (rename
       chapter, "Resource check"), so a stall on a resource needs its count
       below the group's need, at most W; the group's need and which resource
       is the first short one are not on an interface
   * - 10 to 15, 17, 19, 24, 33, 35, 50, 60, 61
     - none
     - none
     - decided inside a unit (detector rules, MPT staleness, deadlock breaker,
       RF-stage squash, MSHR occupancy, store-queue search, aligner
       corrections, free physical registers and checkpoints) with nothing on
       an interface to compute them from; read and printed only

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
     - ``decode_mop_vision_host`` (detector against the pairing model),
       ``rename`` (formation rules), ``cg_pair`` (tail kind, from the trace)
     - passing (both configurations)
   * - MO-02
     - Producer paired with one dependent consumer; no chains of three
     - ``decode_mop_vision_host`` (one tail per head), ``rename``
     - passing (both configurations)
   * - MO-03
     - One IQ entry, one destination tag; the head never broadcasts
     - ``wh_issue``, ``wh_issue_chk``, ``rename`` (one MOP tag for a pair)
     - passing
   * - MO-04
     - Payload sequences head and tail on consecutive cycles
     - ``execute_vision_host`` (head then tail on consecutive cycles),
       ``wh_issue``, EX-01
     - passing (both configurations)
   * - MO-05
     - ROB commits head and tail separately; precise exceptions and
       mispredictions
     - ``rob_vision_host`` (pair tails retiring after their heads,
       exceptions and kills), C-02. The top-level mispredicted-tail program
       ``top:pair_mispredict_tail`` is planned.
     - passing (``rob``; C-02 in both configurations); no test (mispredicted
       tail at the top level)
   * - MO-06
     - Deadlock breaker splits a pair waiting on commit order
     - ``wh_issue`` (directed: each pair with an I/O load between head and
       tail must be split exactly once, with speculation on and off)
     - passing
   * - MO-07
     - Branch kill of the tail only turns the entry single
     - ``wh_issue`` (random pairs and branches with many kills; tails removed
       by kills counted by the model)
     - passing
   * - MO-08
     - Last-arriving-operand feedback marks the pointer harmful
     - ``wh_issue`` (feedback reports), ``decode_mop_vision_host`` (harmful
       mark required), ``mpt_vision_host`` (harmful pointer read required)
     - passing (both configurations)
   * - MO-09
     - Grouping disabled through ``mwhctl`` bit 0 gives the A/B measurement
     - T-01 (``top_vision_host_add_chain``,
       ``top_vision_host_add_chain_nogroup``)
     - passing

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
     - ``make lint``; the ``top_vision_host_*`` tests
     - passing: ``make lint`` (Verilator and slang on vision-host), ``make
       elab`` and every ``top_vision_host_*`` test
   * - CF-02
     - bringup-min builds, passes lint and the top-level suite
     - ``make lint``; the ``top_bringup_min_*`` tests
     - passing: ``make lint`` (Verilator and slang on bringup-min), ``make
       elab`` and every ``top_bringup_min_*`` test
   * - CF-03
     - Elaboration checks reject invalid records and parameters
     - ``tb_cfg_check`` (planned: expects elaboration to stop on each bad
       record)
     - no test
   * - CF-04
     - Two clocks at 400 and 250 MHz; crossings only through common cells
     - ``tb_wh_core`` clocks (400 and 250 MHz, unrelated phase) in every
       top-level test, ``biu_async``, ``biu_async_reset``,
       ``dcache_vision_host`` (through the bridge); ``make elab`` review of
       cross-domain nets
     - passing (the two clocks; ``make elab``); test written (review of the
       cross-domain nets: no result recorded)
   * - CF-05
     - Reset sequence, both release orders, first fetch from ``boot_addr``
       in M-mode
     - Every top-level test: both resets asserted asynchronously, released
       in a random order, first record checked by the model at ``boot_addr``
       in M-mode. Which order each run used is not counted (planned:
       ``cov_reset.order``).
     - passing (first fetch); no test (both orders counted)
   * - CF-06
     - Reset under traffic (both resets asserted with AXI transactions
       outstanding)
     - ``top_vision_host_random_reset``, ``biu_async_reset``,
       ``dcache_vision_host`` and ``axi_mem_check`` (reset under traffic);
       the unit benches reset in the middle of traffic
     - passing (both configurations)
   * - CF-07
     - Random initial state: every flop and RAM randomized at start, with
       fixed seeds
     - Every test of ``dv/tests.list`` is built with ``--x-assign unique
       --x-initial unique`` and run with ``+verilator+rand+reset+2`` and a
       fixed ``+verilator+seed``
     - passing (every passing test above)
   * - CF-08
     - Memory map: I/O region uncached at the head, test finisher, UART,
       cacheable main memory
     - Every top-level program (finisher, UART), ``top_vision_host_random_s1``
       (scratch I/O registers), ``axi_mem_check`` (devices), LS-08
     - passing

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
     - ``top_vision_host_pair_corners`` (loads that miss the L1 feeding a
       pair's head), ``wh_issue`` (random pairs with load replays against the
       cycle model). Cover point ``c01_pair_head_replay`` (bench probe of the
       issue-queue entries), required by ``top_bringup_min_pair_corners``.
     - passing (both configurations): ``c01_pair_head_replay`` hit 1,023
       times in ``top_bringup_min_pair_corners`` and in
       ``top_vision_host_pair_corners`` (the earlier sign-off run of the last
       update)
   * - C-02
     - A page fault on a pair's tail after its head has completed
     - ``top_vision_host_pair_corners`` (S-mode, store tail to an unmapped
       page; the head's result retires); the S- and U-mode random streams
       (``cg_fault_pair``: store faults on a candidate tail after its head,
       `Random streams`_)
     - passing (both configurations)
   * - C-03
     - An interrupt taken between the retirement of a pair's head and its
       tail
     - ``top_vision_host_corner_irq_between_pair`` (directed sweep: the timer
       interrupt at every phase of a loop of pairs), which requires the cover
       points ``c03_irq_between_pair`` (bench probe of the ROB: interrupt
       taken after a formed pair's head retired and before its tail) and
       ``cg_irq_pair_alu_tail``; ``top_vision_host_random_irq_debug``
       (interrupt agent on a random stream)
     - passing (both configurations): ``c03_irq_between_pair`` hit 69 times
       (vision-host) and 21 times (bringup-min) in the sweep,
       ``cg_irq_pair_alu_tail`` 22 and 46 times (the earlier sign-off run of
       the last update)
   * - C-04
     - An ordering-violation flush while a page walk is updating A/D bits
     - ``top_vision_host_corner_flush_ad`` and
       ``top_bringup_min_corner_flush_ad`` (program ``corner_flush_ad``: steps
       of a store whose address waits for divides and D-cache misses, a
       younger load of its doubleword that executes first, and a still younger
       access to a page whose PTE has A clear, whose walk sets A), which
       require the cover points ``c04_flush_in_ad_update`` (bench probe
       ``wh_tb_probe_walk_ad``: an ordering-violation flush in a cycle in
       which a walker's A/D update is in flight, from the D-cache's taking of
       the read of the PTE that leads to the update to the response of its
       exclusive write) and ``c04_flush_in_ad_excl_read`` (the same flush while
       the update's exclusive read is at memory); the phase points
       ``c04_flush_in_ad_leaf_read``, ``c04_flush_in_ad_line`` and
       ``c04_flush_in_ad_excl_write`` are counted, not required.
       A D update cannot coincide with such a flush: D is set only for a store
       that is the oldest instruction, and while it is, no load reaches commit
       to be flushed. ``mmu_vision_host`` kills walks and changes PTEs during
       walks at the unit level. ``top_*_pair_corners`` has an ordering
       violation on a page with A and D clear, but its flush follows the end
       of the walk (the probe counts 0 there)
     - passing (both configurations): ``c04_flush_in_ad_update`` hit 26
       times (vision-host: 26 of the run's 31 ordering-violation flushes) and
       31 times (bringup-min: all 31), ``c04_flush_in_ad_excl_read`` 10 and 20
       times (``make test
       TESTS="top_vision_host_corner_flush_ad top_bringup_min_corner_flush_ad"``);
       by phase, leaf PTE read 8 and 8, line given up 3 and 2, exclusive
       write 5 and 1
   * - C-05
     - ``sfence.vma`` or ``fence.i`` racing outstanding walks and stale MOP
       pointers
     - ``top_vision_host_pair_corners`` (PTE change and sfence.vma while
       another page is walked; rewrite of a trained pair and fence.i),
       ``mmu_vision_host`` (fences racing walks), ``decode_mop_vision_host``
       (stale pointers required), ``mpt_vision_host``; the random streams
       (code rewritten and ``fence.i`` inside trained loops; PTE swaps with
       four ``sfence.vma`` forms and ``satp`` switches in S-mode)
     - passing (both configurations)
   * - C-06
     - Replay of a pair's tail operand in the waiting station; pair granted
       in S+3 or S+4 of a replaying load (issued when the replay comes in
       S+5), and in the replay cycle
     - Cover points of the bench probe of the issue-queue entries:
       ``c06_pair_tail_replay`` (an issued pair's tail operand replayed before
       it reaches the waiting station), required by ``top_bringup_min_pmu_csr``,
       and ``c06_pair_grant_s3`` (pair granted in S+3 or S+4, replayed in
       S+5),
       required by ``top_bringup_min_pair_corners`` and
       ``top_vision_host_pair_corners``; ``c06_pair_grant_s4`` (grant in the
       cycle of the replay, S+5) is required by
       ``top_vision_host_pair_corners``.
       ``wh_issue`` and ``execute_vision_host`` run random pairs with load
       replays.
     - passing in the ``make ci`` run of the integrated tree:
       ``c06_pair_tail_replay`` hit 5 times in ``top_bringup_min_pmu_csr``
       (``top_bringup_min_pair_corners``, which hit it once before the
       scheduler's 400 MHz restructuring and the ROB-head request, no longer
       does: 0), ``c06_pair_grant_s3`` 1,024 times (bringup-min) and 878 times
       (vision-host), ``c06_pair_grant_s4`` 98 times (vision-host)
   * - C-07
     - Pending pair whose tail group stalls at DS; pending head released by
       a kill
     - ``rename`` (pending-pair protocol under back-pressure and kills),
       ``wh_issue`` (pending pairs, releases)
     - passing
   * - C-08
     - Mispredicted branch tail of a pair; branch between head and tail
     - ``wh_issue`` (random pairs and branches, many kills),
       ``execute_vision_host`` (mispredicts with branch-tailed pairs),
       ``decode_mop_vision_host`` (ctrl bit across a taken transfer). The
       top-level program ``top:pair_mispredict_tail`` is planned.
     - passing (unit); no test (top level)
   * - C-09
     - Single step over a pair's head; debug entry between head and tail
     - ``rob_vision_host`` mixes single steps, halts and pairs at random but
       does not count this case. ``top:debug_step`` and
       ``cov_debug.step_pair`` are planned.
     - no test
   * - C-10
     - 32-bit instruction straddling a page whose second page faults
       (``tval`` = PC + 2)
     - ``frontend_vision_host`` (the fault is delivered for the second parcel,
       at least 3 times). The ``tval`` at the top level is planned
       (``top:vm_faults``).
     - passing (front end); no test (``tval`` at the top level)
   * - C-11
     - Walker PTE read and LQ re-execution preempting a newly issued load
     - ``lsu`` (loads bumped by re-execution, required at vision-host),
       ``dcache_vision_host`` (walker port beside the load pipeline)
     - passing
   * - C-12
     - Refill error on a line that has both waiting loads and committed
       stores
     - ``dcache_vision_host`` has refill errors, secondary misses and store
       drain, but does not count this mix. ``top:bus_errors_imprecise`` is
       planned.
     - no test
   * - C-13
     - Halt request during WFI; halt request held at reset
     - ``top:debug_halt`` and ``cov_debug.halt_in_wfi`` are planned
     - no test
   * - C-14
     - Branch kill and flush in the same cycle as a load resolution
     - ``execute_vision_host`` and ``wh_issue`` have random kills, flushes
       and load resolutions, but the coincidence is not counted (planned:
       ``cov_replay.with_kill``)
     - no test

Performance targets
-------------------

Measured at vision-host by the hpmcounters, with the bench memory's latency
set to 100 core cycles from the read-address handshake to the first data beat.
Each test reads the counters in the program and prints the figure against the
target. A met target is a check (the test fails when the figure misses it);
the restart bound is measured and reported only, so its state below comes from
the figure. The figures are the requirements', never adjusted
to results.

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
     - ``top_vision_host_add_chain`` (256 x 32 dependent adds; chain
       instructions, counted by the scoreboard, per cycle of the measured
       region): 0.978. ``top_vision_host_add_chain_nogroup`` (``mwhctl`` bit 0
       clear): 0.499. Both are checks: the first fails below 0.9, the second
       above 0.5.
     - passing
   * - T-02
     - An L1-hit load reaches its consumer in 3 cycles
     - ``top_vision_host_load_use`` (L1-resident pointer chase, a 1024-load
       and a 512-load run of the same walk code): the slope between the runs
       is 2.990 cycles per dependent load, checked against 3 with a margin
       of 8 cycles over the 512 extra loads (3.062 for the long run with its
       setup). ``wh_issue`` (the consumer reads its registers
       exactly 3 cycles after the load).
     - passing
   * - T-03
     - Streaming loads that miss the L1 sustain at least 4 bytes a cycle from
       AXI
     - ``top_vision_host_stream`` (the whole core, one load per new line over
       128 KiB, 100-cycle memory): 4.177 bytes a core cycle, checked (fails
       below 4); ``dcache_stream_vision_host`` (D-cache, bus interface and
       bridge alone): 4.26 bytes a core cycle
     - passing (both)
   * - T-04
     - A mispredicted branch restarts correct-path fetch the cycle after it
       resolves, with at most 14 cycles from resolution to correct-path issue
     - The restart counters (events 88 to 90, read by the kernels around
       their measured regions, ``top_vision_host_kernels_ipc``): 746 hit
       restarts, mean 9.00 to 11.22 cycles per kernel, 2 over 14 (one in
       crc32, one in the linked list). The
       bench's own measurement (``wh_tb_events``, resolution to the select
       of the first instruction dispatched after the kill) agrees with the
       counters in every top-level test. ``frontend_vision_host`` (kill to
       first decode slot: 4 cycles). No checker asserts the bound
       (``wh_core_timing_chk`` is planned).
     - failing: one hit restart of crc32's region and one of the linked
       list's take longer than 14 cycles; no test (the checker)
   * - T-05
     - Geometric-mean IPC of at least 1.5 on sort, CRC, linked-list walk and
       integer matrix multiply, L1-resident data
     - ``top_vision_host_kernels_ipc`` (all four in one run and their
       geometric mean: sort 1.779, crc32 0.924, linked list 1.483, matrix
       multiply 2.399; geometric mean 1.555, checked: the test fails below
       1.5); also each alone (``top_vision_host_sort`` and the others).
       ``top_bringup_min_kernels_ipc`` prints the bringup-min figures.
     - passing

Random streams
--------------

The random top-level tests run the generator of the chapter Verification
environment, section Random instruction streams (``wh_tb_rand_priv`` and its
parents) on fixed seeds, every instruction checked by the reference model,
with the data region, the call stack and the conflict area compared with the
model's memory at the end. Per configuration, ``make test`` runs 20 seeds:
``top_<config>_random_s1`` and ``_s2`` (seeds 1 and 2), ``_random_axi_errors``
(seed 3, AXI stress and errors, traps), ``_random_reset`` (seed 4, reset under
traffic), ``_random_irq_debug`` (seed 5, interrupts, halt requests, traps),
with the privilege drawn from the seed and 4000 slots;
``top_<config>_random_fp_s31`` to ``_s33`` (4000 slots with F and D: plain,
traps, interrupts with AXI stress); ``top_<config>_random_deep_s11`` to
``_s21`` (5000 slots, M-, S- and U-mode in turn, plain, traps, interrupts with
halt requests and traps, AXI stress in turn); and ``top_<config>_random_mwhctl_s2``
(seed 2, M-mode, 4000 slots, ``+rand_mwhctl=1``: writes of mwhctl that toggle
STORE_SET_EN in front of ordering segments). No commit log is written for the
deep tests. ``make regress SEEDS=N`` runs N further seeds in each
configuration (not in ``make ci``); a seed that fails is added to
``dv/tests.list`` with its reason in ``dv/known_failures.list``.

Cost of a stream. Each stream's dynamic cost is bounded by the generator
(chapter Verification environment, section Random instruction streams: an
estimate of the instructions run, with traps, uncached accesses and
``fence.i`` weighted, held under ``+rand_cost_per_slot`` = 8 per slot), and
the classes that cost many cycles for one check (divides, CSR accesses,
error-area loads, trapping instructions; uncached accesses and fences more
so) are drawn at a lower share of the mix. Every kind of the list above keeps
its seeds and switches. Before the bound a seed's stream retired 25,696 to
265,418 instructions, and in the last full ``make ci`` run before the change
(coverage builds) the 38 random streams took 8,750 CPU seconds, the longest
``top_vision_host_random_deep_s17`` 1,054 s and ``top_bringup_min_random_deep_s17``
769 s, the ``random_fp_s32`` tests 617 and 367 s, the ``random_fp_s33`` tests
459 and 362 s.

The figures below are of the plain (not coverage) simulations that ``make test
TESTS=top_<config>_random_s1`` builds, each run with the arguments of its line
in ``dv/tests.list`` as ``dv/run_tests.sh`` runs it, on the 8-processor build
machine while other jobs ran on it (load 17 to 32), as the run's user CPU
seconds. ``instructions before`` is what the reference model retired on the
stream of the generator before the bound (``tb_trace_replay`` with
``+replay_random=1``, the seed's switches; without the core, so the interrupts
arrive at other points, and the halt requests cannot be honoured there, so the
four tests with ``+rand_debug`` were replayed without it). The core's
cycles before the change were not measured per seed here; in the last full run
before it, ``top_vision_host_random_deep_s17`` retired 265,418 instructions with
3,645 traps in 2,071,337 core cycles (IPC 0.13). Instructions and cycles
are the scoreboard's closing line (for the reset test, of the second run).

.. list-table:: Random streams per seed (after the cost bound)
   :header-rows: 1

   * - test
     - instructions before (model)
     - instructions
     - traps
     - core cycles
     - IPC
     - CPU s
     - state
   * - ``top_vision_host_random_s1``
     - 54,475
     - 18,841
     - 0
     - 80,313
     - 0.23
     - 38
     - passes
   * - ``top_vision_host_random_s2``
     - 91,997
     - 17,783
     - 0
     - 70,349
     - 0.25
     - 22
     - passes
   * - ``top_vision_host_random_axi_errors``
     - 56,775
     - 17,263
     - 101
     - 180,909
     - 0.10
     - 82
     - passes
   * - ``top_vision_host_random_reset``
     - 84,376
     - 15,769
     - 0
     - 77,271
     - 0.20
     - 38
     - passes
   * - ``top_vision_host_random_irq_debug``
     - 68,360
     - 26,422
     - 917
     - 186,789
     - 0.14
     - 91
     - passes
   * - ``top_bringup_min_random_s1``
     - 54,475
     - 18,841
     - 0
     - 120,910
     - 0.16
     - 23
     - passes
   * - ``top_bringup_min_random_s2``
     - 91,997
     - 17,783
     - 0
     - 126,886
     - 0.14
     - 27
     - passes
   * - ``top_bringup_min_random_axi_errors``
     - 56,775
     - 17,263
     - 101
     - 268,496
     - 0.06
     - 54
     - passes
   * - ``top_bringup_min_random_reset``
     - 84,376
     - 15,765
     - 0
     - 124,782
     - 0.13
     - 29
     - passes
   * - ``top_bringup_min_random_irq_debug``
     - 68,360
     - 29,992
     - 1,274
     - 293,013
     - 0.10
     - 58
     - passes
   * - ``top_vision_host_random_fp_s31``
     - 40,329
     - 20,913
     - 0
     - 98,833
     - 0.21
     - 35
     - passes
   * - ``top_vision_host_random_fp_s32``
     - 220,929
     - 19,431
     - 205
     - 100,449
     - 0.19
     - 60
     - passes
   * - ``top_vision_host_random_fp_s33``
     - 111,557
     - 31,396
     - 870
     - 285,977
     - 0.11
     - 135
     - passes
   * - ``top_bringup_min_random_fp_s31``
     - 40,329
     - 20,913
     - 0
     - 147,701
     - 0.14
     - 26
     - passes
   * - ``top_bringup_min_random_fp_s32``
     - 220,929
     - 19,431
     - 205
     - 173,249
     - 0.11
     - 29
     - passes
   * - ``top_bringup_min_random_fp_s33``
     - 111,557
     - 42,376
     - 1,977
     - 682,574
     - 0.06
     - 133
     - passes
   * - ``top_vision_host_random_deep_s11``
     - 25,707
     - 16,827
     - 0
     - 120,497
     - 0.14
     - 44
     - passes
   * - ``top_vision_host_random_deep_s12``
     - 34,601
     - 24,043
     - 151
     - 105,648
     - 0.23
     - 35
     - passes
   * - ``top_vision_host_random_deep_s13``
     - 165,750
     - 29,753
     - 197
     - 116,943
     - 0.25
     - 55
     - passes
   * - ``top_vision_host_random_deep_s14``
     - 47,045
     - 21,566
     - 204
     - 158,141
     - 0.14
     - 66
     - passes
   * - ``top_vision_host_random_deep_s15``
     - 46,316
     - 22,391
     - 0
     - 95,121
     - 0.24
     - 38
     - passes
   * - ``top_vision_host_random_deep_s16``
     - 66,957
     - 27,523
     - 27
     - 96,723
     - 0.28
     - 36
     - passes
   * - ``top_vision_host_random_deep_s17``
     - 243,540
     - 29,862
     - 323
     - 170,025
     - 0.18
     - 113
     - passes
   * - ``top_vision_host_random_deep_s18``
     - 64,222
     - 21,089
     - 203
     - 149,954
     - 0.14
     - 53
     - passes
   * - ``top_vision_host_random_deep_s19``
     - 92,133
     - 21,955
     - 0
     - 109,289
     - 0.20
     - 41
     - passes
   * - ``top_vision_host_random_deep_s20``
     - 115,381
     - 30,730
     - 379
     - 154,614
     - 0.20
     - 68
     - passes
   * - ``top_vision_host_random_deep_s21``
     - 70,952
     - 22,106
     - 541
     - 150,968
     - 0.15
     - 58
     - passes
   * - ``top_vision_host_random_mwhctl_s2``
     - none (no stream before the bound)
     - 18,066
     - 0
     - 84,289
     - 0.21
     - 33
     - passes
   * - ``top_bringup_min_random_deep_s11``
     - 25,707
     - 16,827
     - 0
     - 159,414
     - 0.11
     - 39
     - passes
   * - ``top_bringup_min_random_deep_s12``
     - 34,601
     - 24,043
     - 151
     - 187,761
     - 0.13
     - 42
     - passes
   * - ``top_bringup_min_random_deep_s13``
     - 165,750
     - 30,359
     - 261
     - 195,549
     - 0.16
     - 43
     - passes
   * - ``top_bringup_min_random_deep_s14``
     - 47,045
     - 21,566
     - 204
     - 409,398
     - 0.05
     - 96
     - passes
   * - ``top_bringup_min_random_deep_s15``
     - 46,316
     - 22,391
     - 0
     - 153,246
     - 0.15
     - 36
     - passes
   * - ``top_bringup_min_random_deep_s16``
     - 66,957
     - 27,523
     - 27
     - 150,864
     - 0.18
     - 37
     - passes
   * - ``top_bringup_min_random_deep_s17``
     - 243,540
     - 32,824
     - 619
     - 453,817
     - 0.07
     - 107
     - passes
   * - ``top_bringup_min_random_deep_s18``
     - 64,222
     - 21,089
     - 203
     - 246,122
     - 0.09
     - 60
     - passes
   * - ``top_bringup_min_random_deep_s19``
     - 92,133
     - 21,942
     - 0
     - 148,837
     - 0.15
     - 34
     - passes
   * - ``top_bringup_min_random_deep_s20``
     - 115,381
     - 30,730
     - 379
     - 245,629
     - 0.13
     - 56
     - passes
   * - ``top_bringup_min_random_deep_s21``
     - 70,952
     - 22,956
     - 626
     - 206,635
     - 0.11
     - 47
     - passes
   * - ``top_bringup_min_random_mwhctl_s2``
     - none (no stream before the bound)
     - 18,066
     - 0
     - 125,934
     - 0.14
     - 26
     - passes

Totals (all 38 pass): vision-host 435,663 instructions, 2,508,813 core cycles, 1107 CPU s; bringup-min 454,614 instructions, 4,494,883 core cycles, 977 CPU s (2,084 CPU s together, against 8,750 for the 38 streams in coverage builds before; the plain and coverage builds differ, so the ratio is not exact).

The two ``random_mwhctl_s2`` streams came after the cost bound and after that run: their
rows are of a separate run (same kind of build, load about 20) and they are not in the
totals above.

The core's IPC on these streams stays low (0.05 to 0.2 at bringup-min): the
straight-line stream runs once, so most of its code lines miss in the
I-cache, the data region and the conflict area exceed bringup-min's 4 KiB
D-cache, and the interrupt tests take an interrupt every few hundred cycles
(each handler's acknowledge is an uncached store), so their instruction
counts include handlers. These are what the streams check (refills,
evictions, interrupts under traffic), not waste, and are left as they are.

Cover points of the random streams, with the hits summed over the 32 random
tests of a run before the cost bound and the F and D seeds (not measured again
since) (cycles for the core events, records otherwise):

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Bins
     - Hits (sum over the random tests)
   * - ``cg_pair`` (trace)
     - candidate pairs by tail kind and distance 1 to 7 (21 bins)
     - ALU: 1: 224353, 2: 27186, 3: 21895, 4: 37664, 5: 45760, 6: 15484, 7: 29186; store: 1: 192820, 2: 7067, 3: 9873, 4: 1166, 5: 964, 6: 805, 7: 1204; branch: 1: 111052, 2: 3092, 3: 2222, 4: 104475, 5: 1597, 6: 1138, 7: 667
   * - ``cg_pair`` refusal condition
     - none, serializing, store and later load, two taken transfers, indirect jump, cycle heuristic; by tail kind
     - ALU: none 296341, serializing 18540, store+load 27366, two taken 13821, indirect 45460, cycle 0; store: none 209182, serializing 0, store+load 279, two taken 0, indirect 0, cycle 4438; branch: none 222379, serializing 1327, store+load 276, two taken 98, indirect 163, cycle 0. The cycle heuristic is never hit for ALU and branch tails (a hole: the generator's second producer becomes the nearer head)
   * - ``cg_pair`` split
     - head and tail retired in different trace cycles
     - 708518
   * - ``cg_irq_pair`` (trace, M-mode)
     - interrupt between a candidate head and its tail, by kind and distance
     - ALU/1: 52; ALU/2: 10; ALU/3: 4; ALU/4: 6; ALU/5: 5; ALU/6: 7; ALU/7: 2; branch/1: 30; branch/2: 1; branch/5: 1; branch/6: 3; branch/7: 1; store/1: 34; store/2: 1; store/3: 7; store/4: 1; store/6: 2; store/7: 1
   * - ``cg_fault_pair`` (trace)
     - load or store fault on a candidate tail whose head retired (only store tails can fault; loads are not tails)
     - store/1: 1315; store/5: 1
   * - ``cg_trap`` (trace)
     - exception causes, interrupt codes, debug-entry causes
     - exception 12: 2589; exception 13: 983; exception 15: 1545; exception 2: 2054; exception 3: 1301; exception 4: 351; exception 5: 229; exception 7: 34; exception 9: 265; exception 8: 46; debug entry cause 3: 32; exception 11: 74; interrupt 11: 2573; interrupt 3: 2570; interrupt 7: 2571; interrupt 9: 2546; interrupt 1: 1690. Not hit: exceptions 1 (instruction access fault), 6 (store misaligned), interrupts 5 (STI: no source in the streams) and 16 (MBEI), debug causes 1 (ebreak) and 4 (single step)
   * - ``cg_alias`` (model record)
     - load overlapping one of the last 64 stores: distance 1, 2-4, 5-16, 17-64 by overlap exact, contained, partial; other virtual address
     - 1/exact: 680; 1/contained: 898; 1/partial: 1968; 2-4/exact: 9727; 2-4/contained: 2873; 2-4/partial: 2544; 5-16/exact: 24435; 5-16/contained: 1986; 5-16/partial: 1087; 17-64/exact: 38018; 17-64/contained: 119; 17-64/partial: 100; other virtual address: 2848
   * - ``cg_atomic`` (model record)
     - LR, SC succeeded, SC failed, AMO by width
     - lr.w: 2891; lr.d: 3489; sc ok.w: 2829; sc ok.d: 3444; sc failed.w: 1138; sc failed.d: 731; amo.w: 6924; amo.d: 6031
   * - ``cg_priv`` (model record)
     - retired instructions by privilege and translation; uncached accesses by privilege
     - U: 0; U/Sv39: 604234; S: 0; S/Sv39: 949089; M: 1465756; M/Sv39: 0; uncached U: 1750, S: 6995, M: 13546
   * - ``cg_pairing``, ``cg_replay``, ``cg_order``, ``cg_mmu`` (core event records, cycles)
     - pairs formed, two or more formed, split, harmful, pointer rejected, stale; replays by cause; ordering violations and flushes, forwards, store-set waits; ITLB and DTLB walks; mispredicts; pair tails committed
     - pair formed: 570822; two or more pairs formed: 48748; pair split: 375; pair harmful: 14629; pointer rejected: 184880; pointer stale: 5007; replay miss: 38150; replay bank conflict: 13766; replay DTLB miss: 15987; replay forward: 58017; ordering violation: 12385; ordering-violation flush: 7530; store forward: 39915; store-set wait: 39463; ITLB walk: 3165; DTLB walk: 8847; mispredict: 236485; pair tail committed: 239197
   * - corner coincidence (core event records)
     - replay in a cycle with pairs formed (C-01, approximated)
     - 13930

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
     - ``dv/tb`` (``wh_tb_pkg``); every ``top_*`` test
     - passing
   * - VE-02
     - AXI slave memory agent: latency, back-pressure, out-of-order
       completion, read-beat interleaving, error injection by address
     - ``dv/tb`` (``wh_tb_axi_slave``), ``axi_mem_check``
     - passing
   * - VE-03
     - Interrupt agent and debug agent (debug ROM model)
     - ``dv/tb`` (``wh_tb_irq_agent``, ``wh_tb_debug_agent``);
       ``sb_replay_random`` (interrupt agent, without the core),
       ``model_lockstep`` (debug-ROM code),
       ``top_vision_host_random_irq_debug`` (both agents with the core)
     - passing (without the core, and with the core in both
       configurations)
   * - VE-04
     - Constrained-random instruction-stream sequences on fixed seeds
     - ``dv/tb`` (``wh_tb_rand_stream``, ``wh_tb_rand_flow``,
       ``wh_tb_rand_memory``, ``wh_tb_rand_priv``, ``wh_tb_rand_vm``); the 19
       random tests of each configuration (`Random streams`_),
       ``sb_replay_random``; ``make regress``
     - passing with the cost bound: the 19 random tests of each configuration
       (`Random streams`_); ``sb_replay_random`` passing (its simulation run
       with the test's arguments)
   * - VE-05
     - Transaction-level RV64 reference model, written by someone other than
       the designers, checking every retired instruction from the trace port
     - ``dv/model``, scoreboard in ``dv/tb``; ``model_lockstep``,
       ``sb_replay_model``, ``sb_replay_corrupt``, every ``top_*`` test
     - passing
   * - VE-06
     - Covergroups over pairing, replay and trap cases (the ``cov_*`` points
       of this plan)
     - ``dv/tb`` (``wh_tb_coverage``: ``cg_pair``, ``cg_trap``,
       ``cg_irq_pair``, ``cg_retire``, exported as named points of
       ``wh_tb_cover_pkg``); replay and pair-formation points from the bench
       probes (C-01, C-03, C-06). ``make coverage`` checks the points of
       ``dv/coverage/cover_points.list``, each required by a named test.
     - passing: the points of ``dv/coverage/cover_points.list`` (``make
       coverage``); the other bins are printed and not required
   * - VE-07
     - Programs built with riscv64-unknown-elf GCC, also run on the ISA
       simulator; commit logs compared
     - ``dv/tests/cases`` (``make programs``, ``make programs-qemu-check``),
       ``dv/tests/scripts``; log-match (PM-05)
     - passing; not compared with the core's log: ``misaligned`` (PM-05)
   * - VE-08
     - Test inputs written by the project in ``dv/tests/cases``, files taken
       from elsewhere in ``dv/tests/fixtures``
     - Review. Every input is in ``dv/tests/cases``, and ``dv/tests/fixtures``
       does not exist.
     - no test (review not recorded)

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
     - passing (both configurations)
   * - S-02
     - slang on each shipped configuration
     - ``make lint``
     - passing (both configurations)
   * - S-03
     - Verible format check of every SystemVerilog file
     - ``make lint``
     - passing
   * - S-04
     - Self-checking unit and top-level tests, directed and random on fixed
       seeds, with back-pressure, errors, reset under traffic, random initial
       state and assertions on; throughput and latency measured in cycles
     - ``make test``
     - passing: the program build with its QEMU check, and every test of
       ``dv/tests.list`` in the ``.ci/run`` of commit 43c8a6f
       (``dv/known_failures.list`` lists none)
   * - S-05
     - Yosys reads the whole design: no unintended latch, combinational loop,
       undriven or multiply driven net
     - ``make elab``
     - passing (both configurations)
   * - S-06
     - CI of lint, test and elab within ten minutes on 2 cores
     - ``.ci/run``
     - passing (lint, test and elab, ``.ci/run`` of commit 43c8a6f); failing
       (time: in that run, under ``taskset -c 0,1`` with ``JOBS=2``, lint
       took 52 s, test 6,012 s and elab 171 s: chapter Verification
       environment, section CI time)
   * - S-07
     - Coverage: 90 % of RTL lines and branches, every exclusion with a
       reason, and the cover points of this plan
     - ``make coverage`` (chapter Verification environment, section
       Sign-off checks)
     - passing: in the ``.ci/run`` of commit 43c8a6f ``make coverage``
       passed 60 checks, 0 failed: line 96.3 %, branch 98.9 %, and the 58
       cover points of the list hit by their tests; the exclusions list
       names only whole files, each with its reason, and
       ``dv/coverage/plain_builds.list`` names no test. Verilator's line
       points are procedural blocks: continuous assignments and conditional
       operators are not counted. Point counts of the earlier sign-off run
       (``make test COVERAGE=1 JOBS=2``, then ``dv/coverage/coverage.sh``, on
       the tree before the merge of ``f382771``): line 96.8 % (1,601 of 1,654
       points), branch 98.4 % (1,992 of 2,024 points), no point excluded
   * - S-08
     - Formal: SymbiYosys proves small control blocks (``wh_arb_rr``,
       ``wh_fifo_sync``, ``wh_credit_counter``, the AXI ID pool); each
       property also written as concurrent SVA and run in Verilator
     - ``make formal`` (8 blocks proved, unbounded: the three cells named
       here, ``wh_arb_fixed``, ``wh_prio_enc``, ``wh_prio_enc_multi``,
       ``wh_age_matrix``, ``wh_fifo_async``), ``make formal-faults`` (21
       planted faults caught), ``dv/formal``; the same properties in the
       bound checkers of CC-01 to CC-13 (check ``formal-sva-twins``: every
       proved property has a checker assertion of the same name in a
       checker that a test builds). The AXI ID pool has no proof.
     - passing (common cells: ``make formal`` in the ``.ci/run`` of commit
       43c8a6f, 9 passed, 0 failed: the 8 proofs and ``formal-sva-twins``;
       ``make formal-faults``, outside ``make ci``, in the last run that
       ``dv/formal/README.rst`` gives: 21 passed, 0 failed); no test (AXI ID
       pool)
   * - S-09
     - Mutants: 30 one-line RTL faults on lines drawn once with ``shuf``
       across the units, half in control logic, one table (old text, new
       text, catching test), each run on a copy in the smallest configuration
       that has the line; survivors get a new test or an ``eqy``/``mcy``
       equivalence proof; at most two waived with a reason
     - ``make mutants`` (``dv/mutants/mutants.list``)
     - passing: in the ``.ci/run`` of commit 43c8a6f ``make mutants`` passed
       29 checks, 0 failed, m21 waived (the physical register looked up for
       x0, which no output uses; reason in the table). By kind, in the
       earlier run of the verification chapter (``make mutants JOBS=1``,
       25.8 minutes, with the moved mutants run again after the merges of
       ``f382771`` and ``cfffde5``): 28 killed by their tests, 1 proved
       equivalent by ``eqy`` (m14, an unreachable default branch), m21
       waived; no other survivor. Two mutants had no catching test at first
       and got new tests: m02 (no test built the ASAP7 macro tiling; now
       ``ram_1r1w_macro``) and m05 (survived ``bpu_bringup_min``, which now
       checks the taken-BTB-miss event against its model)
   * - S-10
     - CI with coverage, formal and mutants within half an hour once every
       unit runs at the top level
     - ``.ci/run``
     - failing (time): the ``.ci/run`` of commit 43c8a6f, all six targets,
       took 128 minutes under ``taskset -c 0,1`` with ``JOBS=2`` (its time-out
       raised to 9,000 s so that it ran to its end), above the half-hour aim
       and the 90-minute limit on two processors (S-06)
   * - S-11
     - Layout of bringup-min with the OpenROAD flow (whole, or unit by unit
       past 40,000 cells from one configuration and SDC): every net routed,
       no router DRC violation, no negative setup or hold slack at the slow
       and fast corners at 400 and 250 MHz with delays on all ports
     - ``make pnr`` (release only, outside per-landing CI)
     - failing (not complete; Known issues, section Release conditions):
       bringup-min ``wh_core`` had 741,080 cells after synthesis on the tree
       with the RAM macros (synthesis notes, section Storage in macros), so
       the layout runs unit by unit. passing: ``wh_syn_pmu``, ``wh_syn_csr``,
       ``wh_syn_biu``, ``wh_syn_dcache``, ``wh_syn_lsu`` and
       ``wh_axi_async_bridge`` (``make pnr PNR_TOPS=<unit> JOBS=2``, the
       D-cache ``JOBS=6``, with the port budgets on the trees of commits
       17cc5dd, 1802efb, 5ca72fb, 13e9441 and c7a4591, whose RTL of these
       units is that of this tree; synthesis notes, section Layout, unit by
       unit). Not laid out with the port budgets: the MMU, the ROB, rename and
       the scheduler. No bringup-min wrapper: execute, the front end, decode
       and the I-cache. ``make pnr`` with its default unit list has not run as
       one target
   * - S-12
     - bringup-min's synthesized netlist passes one top-level test and,
       started from X in Icarus, leaves reset with every control output known
     - ``make gl`` (``dv/gl``; outside ``make ci``)
     - failing (Known issues, section Release conditions): ``make gl``'s
       script, ``dv/gl/run_gl.sh <netlist> fencei 2000``, on the bringup-min
       netlist of the tree with the RAM macros (741,080 cells, 26 macros; a
       tree before commit 3e55b95, so not the RTL of this tree;
       ``dv/gl/README.rst``): the core leaves reset with every checked output
       known and retires 34 instructions of ``fencei``, the first 34 records
       of the RTL log, then the X check stops at core cycle 99 on an unknown
       ``trace_valid`` (the direction-counter RAM read before anything wrote
       it). The compile peaked at 7.9 GB. Not run on a netlist of this tree
   * - S-13
     - vision-host synthesized and timed; failing paths fixed in the RTL;
       every timing exception with a reason
     - ``make synth`` (``syn/README.rst``)
     - passing: ``make synth SYN_TOPS=wh_core JOBS=1`` on the RTL of this
       tree (that of 17cc5dd; synthesis notes, section Whole core on this
       RTL): 1,913,468 cells, worst setup slack +146.7 ps at the slow corner
       at 2.5 ns before placement, so no failing path; the crossing check
       found none of the 2,268 endpoints reached from the other clock outside
       the crossing cells; ``syn/wh_core.sdc`` names no timing exception
       without its reason
   * - S-14
     - A test that has passed keeps passing; a failing test stays in the
       suite and in the known-issues list with a reason
     - ``dv/known_failures.list``, review
     - passing in the ``.ci/run`` of commit 43c8a6f (``make test``: 257
       passed, 0 failed, no known failure): the two tests listed before
       (``top_vision_host_axi_violations`` and
       ``top_vision_host_random_xinit_s2``) pass and left the list. test
       written (review not recorded; no run compares the results with those
       of earlier runs)
   * - S-15
     - Coding standard: module prefix, one module per file, header of at
       most 20 lines, split past about 600 lines of logic, one port or
       statement per line within 100 columns, named connections, named widths
       and states, assertions in bound checkers
     - ``make lint`` (format, width) and review
     - passing (``make lint``); test written (review not recorded)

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
     - passing (the programs of ISA-01 to ISA-06 in both configurations)
   * - D-02
     - Load speculation and replay, the LSU ordering machinery and the MMU
       with privilege modes; a hand-written S-mode kernel that pages and
       takes traps boots
     - ``top_vision_host_smode_kernel``, IQ-05 to IQ-07, LS-01 to LS-08,
       MM-01 to MM-06
     - passing: ``top_*_smode_kernel`` (both configurations) and the rows
       named here, with the parts those rows give as no test (IQ-06: replays
       by cause at the top level; LS-06: loss of a reservation by a trap)
   * - D-03
     - Debug, counters and the asynchronous bridge complete; the cycle
       targets met (the first release)
     - RB-07, RB-08, PM-01 to PM-05, BI-05, T-01 to T-05
     - failing: T-04 missed (hit restarts over 14 cycles). passing: RB-07,
       RB-08, PM-01 to PM-04, PM-05 (``misaligned`` not compared), BI-05,
       T-01 to T-03 and T-05 (met, 3 % above its target: Known issues, section
       Targets), with the parts those rows give as no test
