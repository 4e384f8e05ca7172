Verification environment
========================

The top-level verification environment of ``wh_core`` is a class-based
SystemVerilog bench in ``dv/tb``, run by Verilator: plain classes, mailboxes
and virtual interfaces, one class or test per file, no imitation of a
methodology library (no factory, phases or configuration database). It checks
the core from its commit trace port alone, against the transaction-level
reference model of ``dv/model`` (chapter Reference model) and, for the
directed programs, against the commit log of an independent ISA simulator
(QEMU, see the README of ``dv/tests/cases``).

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``tb_wh_core.sv``, ``tb_wh_core.f``
     - Top module ``tb_wh_core #(CONFIG)``: clocks, the core, the interfaces,
       the choice of test by ``+test=``.
   * - ``wh_tb_pkg.sv``
     - Package ``wh_tb_pkg``; includes every class below.
   * - ``wh_tb_axi_if.sv``, ``wh_tb_trace_if.sv``, ``wh_tb_irq_if.sv``,
       ``wh_tb_debug_if.sv``, ``wh_tb_reset_if.sv``, ``wh_tb_mtime_if.sv``
     - The core's ports as the bench sees them, with clocking blocks (inputs
       sampled just before the rising edge, outputs driven 1 ps after it).
   * - ``wh_tb_axi_master_if.sv``
     - Master side of an AXI port, for the memory agent's own check.
   * - ``wh_tb_cfg.sv``, ``wh_tb_status.sv``, ``wh_tb_rng.sv``,
       ``wh_tb_clock_count.sv``
     - Settings from plusargs; the test verdict (first failure wins);
       per-component random sequences (splitmix64, seeded from ``+seed``);
       clock edge counters.
   * - ``wh_tb_verdict_pkg.sv``, ``wh_tb_verdict.cpp``, ``wh_tb_common.f``
     - The passing verdict of every bench, top level and unit benches (no
       failed assertion and no ``$error`` in the run, `Bound checkers and the
       verdict`_), its DPI-C error count, and the file list that every
       bench's file list names first (the verdict and the checkers' reset
       guard ``dv/assert/wh_chk_reset_guard.sv`` with ``wh_chk_pkg.sv``).
   * - ``wh_tb_mem.sv``, ``wh_tb_io.sv``, ``wh_tb_err_region.sv``,
       ``wh_tb_axi_txn.sv``, ``wh_tb_axi_slave.sv``, ``wh_tb_axi_attr.sv``,
       ``wh_tb_axi_violation.sv``, ``wh_tb_axi_rewrite.sv``,
       ``wh_tb_axi_read_error.sv``
     - Sparse memory with its own loader of ``objcopy -O verilog`` images;
       the I/O devices; error regions; the AXI slave memory agent and its
       hooks: attribute checks, protocol violations on purpose, another
       master's PTE write, a transient read error of one line (`Memory
       agent`_).
   * - ``wh_tb_irq_agent.sv``, ``wh_tb_debug_agent.sv``,
       ``wh_tb_mtime_agent.sv``
     - Interrupt, debug and timer agents.
   * - ``wh_tb_trace_cycle.sv``, ``wh_tb_trace_monitor.sv``
     - One core cycle of the trace; the monitor that makes one per cycle.
   * - ``wh_tb_scoreboard.sv``, ``wh_tb_qemu_log.sv``, ``wh_tb_coverage.sv``,
       ``wh_tb_cov_mem.sv``, ``wh_tb_cov_fp.sv``, ``wh_tb_cov_events.sv``,
       ``wh_tb_insn_info.sv``, ``wh_tb_watchdog.sv``
     - Scoreboard (reference model, QEMU log, commit log); the commit-log
       reader and comparator; covergroups and the instruction properties
       they need; the cycle watchdog.
   * - ``wh_tb_elf.sv``, ``wh_tb_perf.sv``
     - ELF symbol lookup (``wh_perf``); the IPC measurements and targets.
   * - ``wh_tb_rv_asm.sv``, ``wh_tb_rand_cfg.sv``, ``wh_tb_rand_code.sv``,
       ``wh_tb_rand_region.sv``, ``wh_tb_rand_stream.sv``,
       ``wh_tb_rand_flow.sv``, ``wh_tb_rand_memory.sv``, ``wh_tb_rand_vm.sv``,
       ``wh_tb_rand_priv.sv``
     - RV64IMAC encoders; randomized agent settings; the constrained-random
       instruction-stream generator (code buffer, nesting regions, the
       generator classes, Sv39 page tables).
   * - ``wh_tb_env.sv``
     - Builds and connects the components; reset and run sequences.
   * - ``wh_tb_test_base.sv``, ``wh_tb_test_program.sv``,
       ``wh_tb_test_kernels.sv``, ``wh_tb_test_random.sv``,
       ``wh_tb_test_reset.sv``
     - The tests.
   * - ``tb_axi_mem_check.sv``, ``tb_trace_replay.sv``,
       ``wh_tb_axi_master.sv``, ``wh_tb_trace_replay.sv`` (and their ``.f``)
     - Checks of the environment itself, without the core (see
       `Checks of the environment`_).

The unit test of the reference model, ``dv/unit/model/tb_model_lockstep.sv``,
also uses the encoders of ``wh_tb_rv_asm.sv``.

Bench
-----

``tb_wh_core`` instantiates ``wh_core`` with ``CONFIG`` (0 vision-host, 1
bringup-min; the trace interface has four slots, and the two unused slots of
bringup-min are tied to zero). ``core_clk`` runs at 400 MHz (2.5 ns) from time
0; ``sys_clk`` at 250 MHz (4 ns) starts after a phase drawn from the
simulator's seed that is not a multiple of 500 ps, so no edges of the two
clocks coincide and their relation is not a fixed one. ``boot_addr`` is
0x8000_0000, ``hart_id`` 0, ``test_en`` 0.

Resets follow the Integration chapter, section Reset sequence: both are
asserted together at an instant between clock edges, held for 10 ``sys_clk``
cycles, and released in a random order, the second 0 to 5 ``sys_clk`` cycles
after the first. Every run of a test starts with this sequence. The runner
gives ``+verilator+rand+reset+2`` and a fixed ``+verilator+seed`` and the
bench is built with ``--x-assign unique --x-initial unique``, so every flop and
memory of the core starts from a random value; nothing in the bench relies on
an initial value.

Threads: one thread per clock domain calls each agent once per edge (the
monitor, interrupt agent, debug agent and watchdog on ``core_clk``; the timer
and memory agents on ``sys_clk``), the scoreboard consumes the monitor's
mailbox, and the test runs in its own thread. Fewer threads keep Verilator's
scheduling cost low; with no core, the bench checks about 18,000 core cycles a
second (measured with the replay check below on one core of the build
machine).

Simulation speed
~~~~~~~~~~~~~~~~

The figures are of the bench as ``make ci`` builds it (``make test COVERAGE=1
TESTS=<test>``: ``--timing --assert --x-assign unique --x-initial unique``,
line coverage, random initial values). A run's speed is its simulated core
cycles (the ``$finish`` time of the run's Verilator summary line over 2.5 ns)
per CPU second of that line; a build's cost is the user and system seconds of
its ``time`` file. The build machine was shared and loaded (load average 15 to
20 on 8 processors), and there one run's CPU time varied by up to 20 % from
run to run, so each comparison below is of the two builds' simulations run
side by side (started together or within a minute) on the same test.

.. list-table:: Core cycles per CPU second (pairs of side-by-side runs)
   :header-rows: 1

   * - test (``make test COVERAGE=1``)
     - before
     - after
     - after / before
   * - ``top_vision_host_random_s1``
     - 1,974; 1,795
     - 2,316; 2,170
     - 1.17; 1.21
   * - ``top_vision_host_random_deep_s11``
     - 1,981; 1,914
     - 2,316; 2,227
     - 1.17; 1.16
   * - ``top_bringup_min_random_s1`` (three pairs)
     - 4,356; 4,479; 4,143
     - 4,911; 5,093; 4,680
     - 1.13; 1.14; 1.13

Single runs of the two builds by ``make test`` at different times show how
much the load moves the figure: vision-host 2,478 and 2,577 cycles per CPU
second before, 2,427 and 2,442 after (no gain seen); bringup-min 4,336 before,
5,515 after.

Builds (``time`` file of the build, four compile processes): vision-host
1,289 s wall and 1,770 CPU seconds before, 1,061 s and 1,231 CPU seconds
after; bringup-min 379 s and 424 CPU seconds before (with the compiler cache
on, which may have held some of its objects), 769 s and 467 CPU seconds after
(cache off). The machine's load makes these differences uncertain too.

Where the time goes (``perf`` on ``top_vision_host_random_s1`` before the
change, and probes that counted the calls of the evaluation functions over
14,305 core cycles): about 85 % in the core's evaluation functions and the
wide-word helpers they call, each function run about once per core cycle
(1.0 to 1.13 times). Verilator evaluates every block of a clock
domain at each of its edges, whatever the block's activity, so the speed is set
by the size of the core's logic and its coverage counters (84,812 counter
increments in 832,000 lines of generated evaluation code). The largest single
cost is the two register files' read ports (one-hot AND-OR over the entries for
each of 16 read ports, ``wh_flop_array``): 7 % for the integer file alone. The
bench's classes with the simulation runtime take about 8 %, and the
scheduler's trigger evaluation about 4 % (3.9 time slots, 5.8 NBA passes and 9
active-region passes per core cycle, from the two core edges, 1.25 system
edges and the clocking blocks' output skew of 1 ps).

A profile after the random streams' cost bound (``perf record`` at 200 Hz,
5,433 samples, of ``top_bringup_min_random_s1`` in the plain simulation that
``make test TESTS=top_bringup_min_random_s1`` builds): 62 % in the top's
evaluation functions (the core with the bench's modules, which the profile does
not separate), 5 % in the wide-word helpers, 7 % in the classes of the bench and
the reference model (the environment's two clock loops 1.4 %, ``wait_end``
0.4 %, the trace monitor, scoreboard and watchdog 0.1 to 0.2 % each), 5 % in the
top's scheduling functions, and 22 % in the simulation runtime and the C
library, most of it the coroutines of the timed processes (shared-pointer
counts, resumes and awaits, ``malloc`` and ``free``). No bench class was
changed after it; the event reference (``wh_tb_event_ref``), whose per-cycle
work serves only programs with counter rounds, was not measured apart. A
vision-host profile was not taken.

What was changed: in the coverage build Verilator reported seven
combinational loops (UNOPTFLAT) that are not loops of the hardware: blocks that
both drive a register file's read address and take its data (branch unit,
multiply/divide unit, load and store ports), the ALU lane's block that both
drives the ALU and takes its result, and the FMA's leading-one detector, whose
level arrays are one variable each. Verilator then evaluated that logic in two
regions and ran the largest combinational functions again whenever a loop
signal changed (1.09 to 1.13 times per core cycle). The blocks are split (the
same assignments) and the detector's arrays are split per level for Verilator
(``split_var``); no loop is reported, and the generated evaluation code is
717,600 lines. The tree before the change, verilated without coverage,
reported none of these loops: only the coverage build, the one that ``make ci``
runs, had them.

Looked at and found not to cost: clock gates (``wh_clock_gate`` has no
instance in ``wh_core``, so no logic runs on a gated clock), derived clocks
(the bench has only the two clocks), ``--x-assign unique`` (Verilator draws each
X value once, at construction, not at each evaluation), the once-run code
(Verilator already compiles it without optimization). Tried and not taken: the
C++ of the evaluation at ``-O2`` instead of Verilator's ``-Os``, on bringup-min
(the third pair above run beside an ``-O2`` build of the same code: 4,428
cycles per CPU second against 4,680, and 515 CPU seconds of C++ compile
against about 424, the ``-Os`` build's 467 less Verilator's own 43); at
vision-host its compile was stopped unfinished on the loaded machine.
Not measured: ``--unroll-count`` above the 128-entry loops, and the speed of a
build without coverage. The aim of three times the speed is not reached.

Memory agent
~~~~~~~~~~~~

``wh_tb_axi_slave`` is an AXI4 slave on ``sys_clk`` serving the cacheable
region from the sparse memory and the I/O region from the devices.

* **Latency** is counted in core clock cycles, as the requirements state it:
  the first R beat of a read is transferred no earlier than ``+mem_latency``
  (default 100) core cycles after the edge of its AR handshake. The beat can
  only be transferred on a ``sys_clk`` edge, so the figure is reached or
  exceeded by up to two core cycles; the memory agent's own check measures 100
  for 100. ``+mem_jitter=N`` adds 0..N cycles per transaction. A write's B
  response follows its last W beat after ``+mem_write_latency`` (default 20).
  Further beats of a burst follow one per ``sys_clk`` cycle. A WRAP burst
  returns its beats in the AXI4 wrapping order (from its start address to the
  end of its aligned block, then from the block's start).
* **Back-pressure** on every channel: ``+bp_ar``, ``+bp_aw``, ``+bp_w`` give
  the chance (percent) that ARREADY, AWREADY or WREADY is low in a cycle;
  ``+gap_r`` and ``+gap_b`` the chance that an R beat or B response that could
  be offered is not. An offered beat keeps its payload until its handshake.
  WREADY is raised only for a write whose AW has been accepted, unless
  ``+axi_w_first=<n>``: then WREADY does not wait for an AW (AXI4 lets a slave
  raise WREADY before AWREADY) and AWREADY rises only after AWVALID has been
  high for n system cycles, so that a W burst is taken whole while its AW
  waits; beats taken ahead of their AW are attached to the AWs in order. A run
  with it fails if no W burst was taken before its AW.
* **Completion order**: in AR order by default; with ``+mem_ooo=1`` any ready
  transaction (random among them), with ``+mem_interleave`` the chance of
  switching to another ID between beats of a burst.
* **Errors**: ``+err_region<k>=<base>:<size>:<slverr|decerr>`` (k = 0..7) or
  regions added by a test. A read that touches a region gets the error on
  every beat; a write gets it in B and changes nothing. Every I/O address
  outside the devices below answers DECERR. All these ranges are also
  declared to the reference model as access-fault regions, so the model
  expects the access faults the core must raise. A region of writes only
  (``<slverr|decerr>_write``) answers only writes with the error and serves
  its reads: loads and stores there complete (it is no access-fault region of
  the model), and the write-back of a dirty line of it fails, which the core
  reports in ``mwhbuserr``.
* **Transient fetch error** (``wh_tb_axi_fetch_error``, ``+axi_fetch_err_*``):
  the n-th instruction read (``ARPROT`` bit 2 set: I-cache refills, next-line
  prefetches and uncached fetches) that covers one 64-byte line, named by address
  or by a symbol of the program's ELF, gets SLVERR or DECERR on every beat; every
  other read of the line is served normally, and data reads are not counted.
  When that read's address is accepted, the reference model gets a one-time
  access fault on the line (``add_access_fault_once()``): its next access there
  faults, which is the fetch the read was made for as long as the program makes
  no other access of the line between them and no prefetch or wrong-path fetch
  makes the failing read. At the end of the test the failing read must have
  happened and at least ``+axi_fetch_err_reads_after`` instruction reads of the
  line must have followed it.
* **Protocol checks** against the Integration chapter, section AXI4 usage
  (each fails the test): a read or write ID reused while outstanding, a line
  read that is not WRAP or another burst that is not INCR, a 4-beat burst that
  is not a line of 16-byte beats in cacheable memory (a write at the line
  address, a read at a beat address), a single beat not aligned to its size, a
  length other than 1 or 4 beats, a burst crossing 4 KiB, AxQOS set, an
  exclusive access (AxLOCK) that is not one aligned 8-byte beat, an exclusive
  write without an exclusive read of its ID and address before it, a wrong
  WLAST, a W beat with no AW accepted before it (without ``+axi_w_first``),
  and on every edge a W beat presented before its own AW (Integration
  chapter, "Bursts and sizes"): W bursts are in AW order, so the beat on the
  channel belongs to the burst after those complete, whose AW must have been
  accepted (more AW handshakes than complete bursts) or be valid now.
* **Exclusive monitor** (AXI4 specification, "Exclusive accesses"): an
  exclusive read sets its ID's monitor on its bytes when its data is read and
  answers EXOKAY; an exclusive write answers EXOKAY and writes only if its ID's
  monitor still covers the same bytes, else OKAY without writing; every write
  to monitored bytes (the core's write-backs, another master's write through
  ``wh_tb_env::external_write``) clears the monitors it overlaps.
  ``+axi_excl=0`` removes exclusive support (OKAY to both, the exclusive write
  then writes, as at a slave that ignores AxLOCK); ``+axi_excl_fail=<percent>``
  refuses that share of the exclusive writes whose monitor holds.
* **Attributes** (``wh_tb_axi_attr``): every AR and AW against the access that
  caused it, from the memory map and the reference model's state, not from
  the RTL: ``AxCACHE`` 1111 for lines of cacheable memory and 0000 for single
  beats of the I/O region, ``AxPROT`` bit 1 clear, write-backs privileged
  data, uncached stores and loads with the model's effective data privilege
  (MPRV), uncached fetches only from the debug module page, instruction lines
  with the fetch privilege, data lines with the data privilege or, for a
  privileged line of a page-table page (walked from ``satp`` in the reference
  model's memory, which holds the stores that wrote the tables), a walk;
  exclusive accesses, and the ordinary write after an exclusive read answered
  OKAY, only as uncached (0000), privileged 8-byte data beats to a page that
  held page tables under the current ``satp`` or an earlier one of the run (a
  walk under way when ``satp`` changed may still update A or D). The model's privilege after the last retired record is the context of the instructions in flight; the context before the last change
  is also accepted for 400 core cycles after it (an access made before a
  change and transferred after it); the summary line counts those.
* **Protocol violations on purpose** (``wh_tb_axi_violation``,
  ``+axi_violations=1``): an extra R beat or B response for an ID with nothing
  outstanding, an extra B before a write's data (WREADY held low until it is
  taken), in turn every 2,500 core cycles, and RLAST early or missing on the
  line reads of violation regions that the random test declares (with SLVERR,
  and as access-fault regions to the model). Two forms leave the transaction
  to the bus interface's violation timeout: every second read with RLAST
  missing ends after its fourth beat, and a write-back gets an early B as its
  only response. The early-only B has a turn of its own that arms it: the
  first write-back waiting for its data from then on takes it, in that turn
  or later, so that a stream whose write-backs all come at one time (a
  fence.i) gets it too. The random test's trap handler reads and clears
  ``mwhbuserr``; every kind and both silent forms must have been injected,
  every kind reported, and every report must name an injected kind and ID.
* **Transient read error** (``wh_tb_axi_read_error``, ``+axi_read_err_*``): the
  n-th data read (``ARPROT`` bit 2 clear, so that an I-cache prefetch cannot take
  it) that covers one 64-byte line, named by address or by a symbol of the
  program's ELF, gets SLVERR or DECERR on every beat, and if asked its RLAST
  early, late or on no beat (``mwhbuserr`` causes 3 and 4); every other access of
  the line is served normally. When that read's address is accepted, the
  reference model gets a one-time access fault on the line: its next access
  there faults, which is the access the read was made for as long as the program
  makes no other access of the line between them. At the end of the test the
  failing read must have happened and at least ``+axi_read_err_reads_after``
  data reads of the line must have followed it.
* **Reset**: all transactions are dropped while ``sys_rst_n`` is low; ready
  and valid outputs are low.

Devices (``wh_tb_io``; QEMU ``virt`` addresses where QEMU has the device):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Address
     - Device
   * - 0x0000_0700..0x0000_07FF
     - Debug agent: resume flag at 0x7F0 (reads 1 when the agent resumes),
       the ROM's command and its operands; for programs, a 32-bit write of n
       to 0x7B0 asks for n halt requests, to 0x7B8 for a halt request and n
       single steps; 0x7B0 reads the halt requests resumed, 0x7B8 the steps
       made.
   * - 0x0000_0800..0x0000_08FF
     - Debug ROM, memory-backed, written by the environment.
   * - 0x0010_0000
     - Test finisher: 32-bit write of 0x5555 passes, ``(code << 16) | 0x3333``
       fails.
   * - 0x0200_0000
     - CLINT: ``msip`` (+0x0) drives ``irq_m_soft``, ``mtimecmp`` (+0x4000)
       drives ``irq_m_timer`` while ``mtime >= mtimecmp``, ``mtime``
       (+0xBFF8).
   * - 0x0300_0000
     - Interrupt acknowledge (bench only): a write clears the interrupt
       agent's levels given as ``mip`` bits; a read returns them.
   * - 0x1000_0000
     - UART: transmit register at +0 (printed as ``tb: UART:`` lines), line
       status at +5 reads 0x60.
   * - 0x2000_0000..0x2000_0FFF
     - Scratch registers (bench only), memory-backed, for I/O accesses of the
       random streams.

Device reads have no side effect (the core may fetch from the I/O region
speculatively).

Interrupt, debug and timer agents
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``wh_tb_irq_agent`` drives the four interrupt levels on ``core_clk``. Each
  is the OR of the agent's schedule and, for the software and timer
  interrupts, the CLINT. Like an interrupt source, the agent holds a level
  until software clears it at the acknowledge device. Schedules: raise given
  levels at given cycles, or raise each enabled line again a random 1..N
  cycles after it was acknowledged.
* ``wh_tb_debug_agent`` sends halt requests as the Integration chapter,
  section Debug, states: raise ``debug_req``, wait for ``debug_halted``,
  release it, set the resume flag a few cycles later; the ROM at
  ``DM_HALT_ADDR`` saves s0 in ``dscratch0``, polls the flag, restores s0 and
  executes ``dret``; an exception in debug mode (``DM_EXCEPTION_ADDR``) goes
  back to polling. Given a command, the ROM first reports ``dcsr`` and
  ``dpc`` and then writes a trigger (``tselect``, ``tdata2``, ``tdata1``) or,
  for a dcsr command, clears and sets given ``dcsr`` bits. The ROM is written
  into the memory agent and into the reference model. A halt request not
  honoured, or a resume not made, within 20,000 core cycles fails the test.
  Besides the random schedules and the scripted entries of
  ``debug_triggers``, a program may ask for halt requests, or for a halt
  request followed by single steps (the ROM sets ``dcsr.step`` and clears it
  in the last step entry, each entry's cause checked), and read how many were
  made (``pmu_debug_count``).
* ``wh_tb_mtime_agent`` counts ``sys_clk`` cycles from time 0 on ``mtime``
  (not reset with the core); the CLINT reads the same value.

Trace monitor, scoreboard, watchdog
-----------------------------------

``wh_tb_trace_monitor`` samples the trace port every core cycle and puts one
``wh_tb_trace_cycle`` into the scoreboard's mailbox: the retired slots as
``wh_commit_rec`` records in program order, the trap as a ``wh_trap_rec``, the
interrupt levels at the core's pins and the bench's ``mtime``. It checks the
port's rules of the Integration chapter, section Commit trace port:
``trace_retire_count`` at most the slot count, ``trace_valid`` set for exactly
slots 0 to count-1, and no record from the second edge after the core reset
is asserted until it is released.

``wh_tb_scoreboard`` gives the model ``set_irq`` once per core cycle (the
model keeps the last 8 calls as the synchronizers' slack) and ``set_time``,
then ``step_check`` for each slot and ``take_trap`` for the trap record, and
fails on the first mismatch of pc, instruction, privilege, destination flag
and register, write data, trap cause, tval, epc or entered privilege, with the
core's and the model's records in the message. With ``+qemu_log=<file>`` it
compares the same stream record by record with the log, with the rules of
``compare_commits.py``: record kind, privilege, pc, instruction, destination
and data, trap cause, epc and tval; fields written as ``?`` and the data of
counter-CSR reads (CSR 0xB00..0xB1F, 0xC00..0xC1F) are not compared; the
format has no entered privilege, which the model checks. ``+commit_log=<file>``
writes the core's log in the same format. The run ends when the model has
executed the finisher store: the program's pass value passes; a fail code
fails with the code; the finisher device must hold the pass value (the store
is uncached and retires after its response); and the QEMU log must end there
too.

``wh_tb_watchdog`` fails the test when no instruction retires and no trap is
taken for ``+stall_cycles`` (default 20,000) core cycles (a hang); when, for
the same number of cycles, instructions retire only in the handler ranges that
the scoreboard is given (the debug ROM; in the random tests also the machine
and supervisor trap handlers, 0x8000_0040 to 0x8000_01FF), which is a livelock
such as an interrupt or exception storm or a repeated debug entry that the
first check does not see because the handlers retire; or when a run exceeds
``+max_cycles`` (default 20,000,000). Every 500,000 core cycles of a run it
prints the instructions retired, the traps and the last retired pc, and
flushes the output, so that a run stopped by the test runner's wall-clock
limit shows in its log whether the core was still making progress. At the
simulation speed of the top-level bench (a few thousand core cycles a second)
``+max_cycles`` is beyond the runner's 1,500 s limit: a livelock inside the
program's own code (a loop that the model runs the same way) still ends at
that limit, with the progress lines in the log. The livelock check was run
once against a deliberate test bug applied to a copy of the bench (the
interrupt agent keeps the machine external interrupt raised after the handler
has acknowledged it, an interrupt storm that the model follows, so no record
mismatches): ``+test=random +seed=17`` with the options of
``top_vision_host_random_deep_s17`` failed with the livelock message at core
cycle 24,497, where the first check alone would have let it run into the
runner's limit.

Bound checkers and the verdict
------------------------------

The bound checkers of ``dv/assert`` (``wh_<module>_chk``; each file binds its
checker into every instance of its module, or the unit bench binds it, as the
checker's header says) report every failure with ``$error`` in the fail action
of a concurrent assertion. The top-level bench compiles the units' checkers and
the flop array's (the list in ``tb_wh_core.f``), a unit bench those of its unit
and cells.

Reset guard: every checker disables its properties with ``disable iff
(!chk_en)``, where ``chk_en`` comes from a ``wh_chk_reset_guard`` on the
checker's clock and reset (the checkers of the asynchronous FIFO and the
handshake synchronizer have one guard per clock domain).
``chk_en`` is low until the first rising clock edge at which the reset is low,
and equals the reset from that edge on. Before the first reset the unit's
flops, its synchronized reset (which can start released) and the checker's own
flops hold random values (random initial state), states that the design never
reaches from reset; after the first reset each property is disabled exactly
while the reset is low, as by the reset alone. A cell whose reset port the RTL
ties high (the scheduler payload's flop arrays, ``wh_issue_payload``) has no
reset for its guard to see: its guard opens when the bench declares its first
reset released (``wh_chk_pkg::bench_reset_released()``, called by
``wh_tb_env`` and ``tb_wh_issue``). A guard that saw neither ends the run with
``$fatal`` in its final block, so a checker that checked nothing fails its
test. In ``wh_reset_sync_chk`` the guard, on the
cell's asynchronous reset input, disables the release properties; its
assertion and bypass properties are checks of the reset itself and are not
guarded.

Verdict: every bench whose own checks found no failure ends with
``wh_tb_verdict_pkg::test_passed()``, which prints ``TEST PASSED`` only when
the Verilator runtime has counted no failed assertion and no ``$error`` report
in the run (the context's error count, read by the DPI-C function of
``wh_tb_verdict.cpp``); otherwise it prints ``TEST FAILED: <n> failed
assertions or $error reports`` and ends with ``$fatal``. Under the default
error limit of 1 the first report stops the run with a non-zero exit status;
with ``+verilator+error+limit+N`` the run goes on past the first N-1 reports
(to see more of them), and the test still fails. The runner also fails a run
whose log holds a ``%Error`` or ``%Fatal`` line. The gate-level bench
(``dv/gl``, run by Icarus) has no checkers and keeps its own verdict.

What was run (Verilator 5.052, ``dv/run_tests.sh`` and the same simulations
with added plusargs): the 88 tests of ``dv/tests.list`` outside the top level
pass with the runner's seed. The 80 of them with checkers were also run with
``+verilator+seed+2`` and ``+verilator+seed+3`` (and
``+verilator+error+limit+1000``, so that every report shows): no checker
fired in the 160 runs; ``frontend_bringup_min`` (seed 2) and
``bpu_bringup_min`` (seed 3) failed their own event-class minimum (Known
issues). At the top level ``rv64i_alu``, ``traps``, ``priv_mstatus``,
``random_s1``, ``random_reset`` and ``random_irq_debug`` of both configurations
pass with the runner's seed and with seeds 2 and 3 and no checker fired,
except that ``top_vision_host_random_reset`` hangs with seed 2 (Known issues).
The other top-level tests were not run with the guard and this verdict. With a
deliberate test bug applied to a copy of the tree (``wh_dcache_chk``
``a_clean_done`` altered to fail at every clean) and
``+verilator+error+limit+100``, ``dcache_vision_host`` (15 reports) and
``top_vision_host_fencei`` (8 reports) end in ``TEST FAILED`` with exit status
1; on the real tree both pass with and without the raised limit.

Coverage
--------

``wh_tb_coverage`` samples covergroups from the trace alone:

* ``cg_pair``: candidate pairs of the macro-op scheme in the retired stream:
  a tail (single-cycle ALU instruction, store through its address base,
  conditional branch) whose nearest older producer within the 8-instruction
  scope is a head (single-cycle ALU instruction with a destination) not
  already taken by an earlier tail; by tail kind, distance 1..7, the refusal
  condition between them (serializing instruction, a store and a later load,
  more than one taken control transfer, an indirect jump, the cycle
  heuristic), and whether head and tail retired in different trace cycles.
* ``cg_trap``: exception causes, interrupt codes, debug-entry causes, the
  entered privilege.
* ``cg_irq_pair``: an interrupt taken after a candidate head whose tail is
  still to come (read from the model's memory at the interrupt's epc onward,
  straight-line code, machine mode only): the interrupt between head and
  tail, by kind and distance.
* ``cg_fault_pair``: a load or store fault (misaligned, access, page) on a
  candidate tail whose head has retired (the faulting instruction read from
  the model's memory at the epc; code is identity-mapped in every stream).
* ``cg_retire``: instructions retired per cycle.

``wh_tb_cov_fp`` samples the same records for F and D: ``cg_fp_pair`` (candidate FP
pairs: an FMA-class tail, FADD, FSUB, FMUL or a fused multiply-add, that is a consumer
of an FMA-class head within the scope in the sense of the decode chapter's pairing rule,
the head being the nearest older writer of one of the tail's operands while its other
operands may have nearer writers; the head not yet paired and not itself a tail, the
oldest of several; the refusal rules are not applied, so a candidate may be one the core
refuses; by head and tail class, distance and mixed formats) and ``cg_fp_flag`` (each of
NV, DZ, OF, UF and NX seen set by a retired read of fflags or fcsr). ``wh_tb_events``
adds the point ``c_fp_pair_formed`` from the core's FP-pair event record and prints the
totals of the FP event records. ``wh_tb_probe_rob`` counts the FP pairs that the core
formed by head and tail class (``c_fp_pair_formed_<head>_<tail>``, classes add, mul and
fma, from the ROB entries' pair flags and the retired instruction words: a retired
FMA-class pair tail is matched with the youngest retired, unmatched FMA-class pair head
whose destination it reads). ``wh_tb_cov_fp_probe``, bound into every issue-queue entry,
counts ``c_fp_pair_split`` (the deadlock breaker splits an FP pair) and
``c_fp_pair_tail_killed`` (a branch kill removes an FP pair's tail but not its head
while the pair waits in the queue); a tail killed after the pair has issued (in the FMA
pipe's waiting station) is not covered.

``wh_tb_cov_mem`` samples the model's record of each retired instruction (its
physical address and size, which the trace does not carry): ``cg_alias`` (a
load overlapping one of the last 64 stores, by retired distance and overlap,
and whether the two used different virtual addresses), ``cg_atomic`` (LR, SC
that succeeded or failed, AMO, by width) and ``cg_priv`` (retired
instructions by privilege and translation, uncached accesses).

The trace does not show whether the core formed a pair (each instruction of a
pair is its own slot), refusals by last-arriving-operand feedback or by MOP
pointer state, replays, MSHR and TLB events. ``wh_tb_cov_events``, fed every
cycle by ``wh_tb_events`` with the core's performance-event records (those the
performance monitor counts), covers them: ``cg_pairing`` (pairs formed, two or
more in a cycle, split, harmful, pointers rejected or stale, pair tails
committed), ``cg_replay`` (replays by cause, a replay in a cycle with pairs
formed), ``cg_order`` (ordering violations and their flushes, forwards,
store-set waits) and ``cg_mmu`` (ITLB and DTLB walks, mispredicts); a record
wider than one bit (pairs formed, pointers rejected, pair tails committed,
loads held by the store-set predictor) is sampled as "not zero". Whether an
ordering-violation flush falls into a walk's A/D update is counted by the
probe ``wh_tb_probe_walk_ad`` (`Cover points`_).
``wh_tb_event_ref`` computes, without those records and without the
monitor, the bench's own figure of every event of the registers chapter from
the commit trace and from unit interfaces inside ``wh_core`` (fetch, IQ and
ROB allocation, issue, branch, wakeup, TLB, page-walk and D-cache ports, and
the caches' bus requests), per counter round of the ``pmu_events`` program and
per privilege; after the run it compares each counter value that the program
stored with its figure under the event's rule and prints the table (test plan,
"Event figures of the pmu_events tests"). ``+ev_debug=<event>`` prints every
count of one event that enters a round's window.
Verilator's ``get_coverage()`` returns 0, so the class also counts its own
hits; every test prints them (``tb: coverage:`` lines). The coverage data
file is written only by a build with ``--coverage-user``, which
``make test`` does not use.

Random instruction streams
--------------------------

``wh_tb_rand_cfg`` (agent settings) and the stream generator are randomized
once each per test, after the test seeds the thread from ``+seed``;
``post_randomize`` fills the stream with ``$urandom``, since Verilator's
``randomize()`` is slow and mishandles array sizes. The generator is a chain of
classes, one a file, each adding to its parent: ``wh_tb_rand_stream`` (single
instructions, the handlers, prologue, epilogue and image), ``wh_tb_rand_flow``
(control flow), ``wh_tb_rand_memory`` (dependences and memory) and
``wh_tb_rand_priv`` (privilege and translation, with the page tables of
``wh_tb_rand_vm``). Code goes into a buffer with labels and fix-ups
(``wh_tb_rand_code``), so that backward branches, forward skips, calls, jump
tables and constant pools are resolved when the image is laid out; an offset
that its encoding cannot hold fails the test (the generator never truncates).
``write_image`` writes the program directly into the memory agent and the
environment copies the image into the model.

The stream is a main region of ``+rand_insns`` slots (default 4000). A slot is
one instruction or, with a randomized chance (15 to 35 %, 30 to 60 % inside a
loop body), a segment; a segment takes one slot of its region, so a forward
branch lands at the start of a slot and never inside a loop (which would skip
its counter's initialisation). Conditional branches reach 1 to 12 slots ahead
and no segment is generated before their target, so they stay within their
encoding's reach; ``jal`` and ``auipc`` + ``jalr`` may skip over segments.

Cost bound. The generator estimates the dynamic cost of the main region while
it generates it: an instruction counts once per run (the product of the trip
counts of its enclosing loops), a call the cost of its callee (the functions
and the recursive function are generated first, between the prologue and the
stream, the later ones first, so that each call's cost is known where it is
made), a trapping instruction, a fault segment or a software interrupt 20
more (its handler), an uncached access 50 and a ``fence.i`` 300 (each costs
many cycles for one instruction). A loop, a call, a recursion depth or a
``fence.i`` is generated only where it fits the bound, ``+rand_cost_per_slot``
(default 8) times the slots of the main region, spent in step with those
slots (an eighth of it at once at most), with 2 reserved for each remaining
slot of an open loop body; otherwise the loop runs fewer times (at least
twice), the recursion is shallower, or a single instruction takes the slot.
The estimate is an upper bound (forward branches, early loop exits and the
unused blocks of jump tables are counted as run). The classes that cost many
cycles for one check are drawn at a lower share of the randomized weights:
divides, CSR accesses, error-area loads and trapping instructions at half
their former share, uncached accesses and fences at a quarter; the flat
stream of the AXI-violation tests (``+rand_flat``) keeps the drawn weights.
The log's line ``tb: random stream: estimated cost`` gives the estimate and
the bound. Instructions retired by the reference model on the random tests'
seeds and switches (``tb_trace_replay`` with ``+replay_random=1``, which runs
the stream without the core; the halt requests of seeds 13 and 17 cannot be
honoured there, so those two were run without ``+rand_debug``): 15,769 to
23,996 for the 4000-slot streams, 16,843 to 30,728 for the 5000-slot ones;
without the bound the streams retired 25,696 to 265,418 instructions.

Layout:

* 0x8000_0000 jumps to the prologue at 0x8000_0200, which is followed by the
  functions (jumped over) and the stream. The machine trap handler
  at 0x8000_0040 resumes after a faulting instruction (``mepc`` plus 2 or 4
  from its first parcel), after an instruction access or page fault at the
  return address in x1 (the stream reaches such targets only by ``jalr x1``),
  and acknowledges interrupts at the acknowledge device and in ``mip`` (and
  clears ``mwhbuserr`` for interrupt 16); it uses x30 and x31 only. The
  supervisor handler at 0x8000_0100 does the same with ``scause``, ``sepc``,
  ``sip`` and ``sret``, with x21 and x22 (a machine interrupt may arrive
  inside it).
* Data: an 8 KiB region at 0x8010_0000 (x8 = +0x800, x2 = +0x1800), a 4 KiB
  call stack at 0x8010_3000 (x3), a 4 KiB error area at 0x8020_0000 (x27), a
  conflict area of 16 pages at 0x8030_0000 (x23), page tables from
  0x8040_0000, the scratch registers (x26). x29 holds the acknowledge address,
  x28 an alias base (x8 in M-mode, the alias window under translation), x4 and
  x24 loop counters, x25 the recursion depth. The other registers are loaded
  from the data region.
* The epilogue loads every doubleword of the data region (store data is
  checked through the trace), executes ``fence.i`` (which cleans the D-cache)
  and writes the finisher. After the run the data region, the call stack and
  the conflict area in the memory agent must equal the model's memory.

Single instructions (``wh_tb_rand_stream``): OP, OP-IMM and their word forms,
LUI, AUIPC, multiply and divide (division by zero included), loads and stores
of every size to the data region, address generation pairs (an ``addi`` base
then a store or load through it), forward branches, JAL and AUIPC+JALR, RVC
forms (no stack-pointer updates), CSR accesses legal in the stream's mode
(``mscratch``, ``mcycle``, ``minstret``, ``mhartid`` in M-mode; ``sscratch``,
``cycle``, ``instret``, ``sstatus`` in S-mode; the user counters in U-mode),
``fence``, ``fence.i``, uncached loads and stores to the scratch registers. A
source is the last destination with a randomized chance (dependent chains).

Segments:

* ``wh_tb_rand_flow``: loops with trip counts of 2 to 12 (outer) and 2 to 6
  (inner, at most one per outer body), a backward ``bne`` or ``blt`` latch and
  a data-dependent early exit at random; calls to six functions (each may call
  the later ones) and to a recursive function 1 to 24 deep, which overflows
  the 16-entry return stack, each saving x1 on the stack and returning by
  ``jalr`` or ``c.jr``; computed jumps into four 16-byte blocks chosen by two
  bits of a loop counter or a data register, as a jump or as an indirect call
  whose blocks return.
* ``wh_tb_rand_memory``: candidate pairs of every tail kind (ALU, store
  through the head's result, branch) at distance 1 to 7, with the head's
  source loaded just before it at random and refusal conditions in the gap;
  store-to-load aliasing at 0 to 12 instructions with the same, a contained,
  a containing (partial-overlap) or a neighbouring address through the same
  or another base; ordering violations (a store whose base waits for a divide
  or multiply, a younger load of the same doubleword); loads and stores to
  one D-cache set in 16 pages (more lines than ways in both configurations);
  LR and SC with up to three ALU instructions between, a second SC that must
  fail, and AMOs of every kind, width and ordering bit; code rewritten by a
  store (the loop counter in its immediate inside loops), ``fence.i``, then
  executed and at random consumed by a pair tail.
* ``wh_tb_rand_priv`` (S- and U-mode): the prologue writes random
  delegations (``medeleg`` from causes 2 to 5, 8, 9, 12, 13, 15; ``mideleg``
  from SSI, STI, SEI), the counter enables, ``satp`` (after ``sfence.vma``),
  ``mstatus`` (MPP, SUM for U-mode and at random for S-mode, MXR at random,
  SIE with interrupts), ``mie`` and ``mepc``, and enters the stream by
  ``mret``. Segments switch ``satp`` between the two address spaces (S-mode),
  swap two alias PTEs in both address spaces and fence them with one of four
  ``sfence.vma`` forms (all; by address; by address and ASID; by ASID) before
  the next alias access (S-mode), raise ``sip.SSIP`` (S-mode with
  interrupts), and, with traps, access the read-only, invalid and U-inverted
  alias pages, non-canonical addresses, and jump to non-canonical, invalid and
  non-executable pages.
* ``wh_tb_rand_vm``: two Sv39 address spaces with random ASIDs share an
  identity mapping of the memory (one 1 GiB page, or per 2 MiB chunk a 2 MiB
  page or 512 4 KiB pages; I/O pages as 2 MiB or 4 KiB pages; U-mode streams
  start on a page of their own after the supervisor page of the handlers),
  with a global bit drawn once, and differ in an alias window at a random VA
  in the low or high half (global bit clear): data page 0 and page 1 swapped
  between the address spaces, a read-only page, an invalid page, a page with
  the U bit inverted. Every leaf has A clear with 20 % and D clear with 20 %.

Switches: ``+rand_priv=m|s|u|any`` (default ``any``: drawn from the seed);
``+rand_traps`` adds ``ecall``, ``ebreak``, ``c.ebreak``, the all-zero
parcel, a reserved opcode, misaligned loads and the fault segments;
``+rand_stress`` adds error lines in the error area (SLVERR or DECERR; loads
only, since an error on the refill of a committed store is imprecise and
reported through ``mwhbuserr``) and an error range in the scratch registers
(uncached loads and stores take precise access faults), plus randomized
back-pressure, jitter, out-of-order completion and interleaving;
``+rand_irq`` interrupts on all four inputs; ``+rand_debug`` 2 to 6 halt
requests; ``+rand_flat`` the single-instruction stream alone (M-mode);
``+rand_fp=1`` (read by the generator itself) adds F and D instructions: the prologue
sets mstatus.FS to Initial (the S- and U-mode prologue's mstatus value keeps it), loads
f0..f31 from the data region (FLD for even, FLW for odd registers, so that unboxed
binary32 operands occur) and clears fcsr; the stream then holds FP arithmetic of both
formats with static rounding modes and DYN, fused multiply-adds, sign injection,
min/max, compares, FCLASS, moves, conversions, FP loads and stores and their RVC forms,
fflags/frm/fcsr accesses that keep frm in 0..4, and dependent FP chains by the stream's
dependence bias; with ``+rand_traps`` also reserved static rounding modes.
``+rand_mwhctl=1`` (read by the generator itself; M-mode streams only) starts half of the
ordering segments with a ``csrw mwhctl`` of ``0x1B`` or'ed with bit 0 of the loop
counter shifted to bit 2: STORE_SET_EN alternates between the iterations of a loop and
every other bit keeps its reset value, so that a loop trains the store-set predictor in
one iteration and disables it in the next, in front of the trained load.

``+dump_hex=<file>`` writes the generated image, which the model's standalone
harness also runs. ``make regress SEEDS=N`` runs N more seeds (from
``SEED0``, default 1000) in each configuration, with the options of the list
in turn; a seed that fails goes into ``dv/tests.list`` (and
``dv/known_failures.list`` while it fails).

Tests
-----

``+test=`` selects the test class:

* ``program`` (``wh_tb_test_program``): one directed program, ``+program=<name>``
  (image, ELF and QEMU log from ``build/programs/<name>/``; ``+no_qemu=1`` for
  a program without a QEMU log) or ``+hex``, ``+elf``, ``+qemu_log``.
* ``kernels`` (``wh_tb_test_kernels``): the programs of ``+program_list`` one
  after the other, each from reset, each checked by the model and its QEMU
  log, with the geometric mean of their IPC.
* ``random`` (``wh_tb_test_random``): a generated stream.
* ``reset`` (``wh_tb_test_reset``): a generated stream that runs until it has
  retired a randomized 50..1500 instructions while AXI transactions are
  outstanding; both resets are then asserted; the memory image is restored and
  the stream runs again from reset to its end with every check.

Each test prints one final line, ``TEST PASSED`` or ``TEST FAILED: <reason>``,
and ends with ``$finish`` or ``$fatal``; ``TEST PASSED`` only when no assertion
failed and no ``$error`` was reported in the run (`Bound checkers and the
verdict`_).

Registered in ``dv/tests.list``, for each configuration ``<cfg>``
(``vision_host``, ``bringup_min``): the tests of every directed program of
``dv/tests/cases``, named in the Programs table of their README (mostly
``top_<cfg>_<program>``); ``top_<cfg>_random_fp_s31`` to ``_s33`` (F and D
in the stream, ``+rand_fp=1``); ``top_<cfg>_random_mwhctl_s2`` (seed 2,
M-mode, ``+rand_mwhctl=1``); ``top_<cfg>_random_s1`` and ``_random_s2``
(seeds 1 and 2); ``top_<cfg>_random_axi_errors`` (seed 3, back-pressure,
errors, traps); ``top_<cfg>_random_reset`` (seed 4, reset under traffic);
``top_<cfg>_random_irq_debug`` (seed 5, interrupts, halt requests, traps);
``top_<cfg>_axi_violations`` (seed 6, protocol violations of the AXI agent,
``+axi_violations=1``; at vision-host also ``_s7``, seed 7);
``top_<cfg>_random_deep_s11`` to ``_s21`` (the modes and options in turn,
see the test plan, section Random streams); and ``top_<cfg>_kernels_ipc``.

The 19 bench-only programs, ``(core)`` in the Records column of that table
(``PROG_BENCH_ONLY`` of ``programs.mk``, which gives each one's reason: the
custom CSR ``mwhctl``, the core's own event counts or interrupt timing, bus
errors that QEMU cannot inject, the bench's debug agent, limits of QEMU), have
no QEMU log, and their tests run with ``+no_qemu=1``. So do the tests of three
programs that have a QEMU log, which ``programs-qemu-check`` checks:
``misaligned`` (below), ``debug_triggers`` (the trace holds the debug ROM's
instructions, which QEMU does not run) and ``mmu_pte_rewrite`` (the AXI agent
rewrites a PTE between the walk's read and its update; QEMU has no other
master, so there the store retires).

The runner passes the words after ``--`` of a line to the simulation. ``make
test`` builds the programs and their QEMU logs (``programs-qemu-check``)
before the tests; a missing image or log fails the test.

``top_<cfg>_misaligned`` runs with ``+no_qemu=1``: QEMU performs the
misaligned loads and stores that the core and the model trap on (both allowed
by the architecture; README of ``dv/tests/cases``), so its log differs from
the core's at the first misaligned access. The reference model checks every
trap (cause, tval, epc); the program checks its handler's mcause, mepc and
mtval and that the trapped access changed neither its destination register
nor memory; QEMU runs the program's completing path in
``programs-qemu-check``.

Measurements
------------

The directed programs ``add_chain``, ``add_chain_nogroup``, ``load_use``,
``stream`` and the four kernels store raw ``mcycle`` and ``minstret`` values
before and after their measured region into ``wh_perf`` (``crt0.S``). The
stores carry the core's own counter reads (the model takes ``mcycle`` from the
core and checks ``minstret``), so ``wh_tb_perf`` reads the four values from
the model's memory at the ``wh_perf`` symbol of the ELF and prints, per
program, the region's instructions, cycles and IPC:

* add chain: the instructions that write the chain register
  (``+perf_chain_rd=12``, a2) between the two ``mcycle`` reads, per cycle,
  against the target of at least 0.9 with grouping on; with grouping off
  (``add_chain_nogroup``) against the 0.5 that the two-stage wakeup/select
  loop allows at most;
* load to use (``top_<cfg>_load_use``): a chain of dependent L1-hit loads
  in a long and a short run of the same walk (the short run's marks in
  ``wh_perf_short``, the two load counts in ``wh_perf_loads``); the figure is
  the slope between the runs, against the target of 3 cycles a load;
* streaming (``top_<cfg>_stream``): one load per new 64-byte line, 64 bytes
  for each of the region's loads (the writes of ``+perf_chain_rd=5``, t0,
  that the scoreboard counts) per cycle, against the target of at least 4;
* the kernels: each kernel's IPC, and in ``top_vision_host_kernels_ipc`` their
  geometric mean against the target of at least 1.5.

Targets are the requirements' figures at vision-host with a 100-cycle memory;
in another configuration or with another latency the figure is printed with
"target not compared". A target that the core meets is a check: the add
chains, load to use (the slope: the long run's extra cycles within 8 of 3 a
load over its 512 extra loads), streaming and the kernels' geometric mean fail
their test when the figure misses the target (``met (checked)`` / ``NOT MET:
the test fails``); a target not yet met would be printed as ``NOT MET (known
issue, not a test failure)``. The misprediction restart is measured by
``wh_tb_events`` (its agreement with the core's restart records is a check)
and its 14-cycle bound is reported, not checked.

Checks of the environment
-------------------------

Registered tests that run without the core:

* ``axi_mem_check`` (``tb_axi_mem_check``): the memory agent against a
  scripted master: first-beat latency 100 cycles for 100; eight reads on IDs
  0..7 complete out of AR order with interleaved beats and correct data;
  stalls and withheld responses on every channel with correct data; line and
  strobed single-beat writes read back; SLVERR on every beat and in B for an
  error region, a failed write changes nothing, DECERR for unmapped I/O; the
  finisher, UART, CLINT and scratch registers; a reused read ID and a 2-beat
  burst are reported; reads outstanding at a system reset are dropped and a
  read after it works.
* ``sb_replay_model``: a producer reference model runs the ``traps`` program
  alone (the standalone harness's loop) and a replay driver puts its records
  on the trace interface, 0 to 4 slots a cycle at random; monitor, scoreboard,
  a second model and the QEMU-log comparison accept all its records (790 in
  the QEMU log of this tree, as ``make programs-qemu-check`` prints it; the
  comparison fails on a record left in the log), and the commit log written
  equals the standalone harness's log.
* ``sb_replay_qemu``: the QEMU log of ``rvc`` replayed as the trace (2 slots)
  against the model: the model and QEMU agree through the scoreboard path.
* ``sb_replay_random``: a generated random stream (seed 5, traps, error
  loads, interrupts) replayed from a producer model that takes the interrupt
  agent's levels; the stream's handler acknowledges them; all records are
  accepted, and the interrupt-between-head-and-tail cover point is hit.
* ``sb_replay_corrupt``: the ``traps`` stream replayed eight times, each with
  one planted corruption (write data, pc, instruction, a dropped record, trap
  cause, destination flag, trap epc, a record sent twice); each is reported at
  or after its record with the field named. Then the QEMU comparator alone
  reports a differing pc, instruction, destination, data, privilege and record
  kind, skips the data of a counter read and reports that of another CSR.
* ``model_lockstep`` (``dv/unit/model``): the reference model checked by
  itself in lockstep: clean runs (plain, a halt request with debug-ROM code
  and ``dret``, an ``ebreak`` in debug mode, a speculative A bit) are
  accepted; nine planted corruptions are reported.
* ``model_trig`` (``dv/unit/model``): the reference model's triggers (Sdtrig)
  and Sscofpmf registers against expected values typed in from the registers
  chapter: reset values and write rules of ``tselect`` and ``tdata1`` to
  ``tinfo``, equal, NAPOT, greater-or-equal and less-than matches, mode bits,
  the M-mode rule for action 0, a chain, an execute trigger before the
  instruction, a load trigger before the misaligned check, an action-1
  trigger's debug entry (cause 2, ``dpc``), the ``mhpmevent`` write mask,
  ``scountovf`` in M- and S-mode, ``mie``, ``mideleg`` and ``sip`` bit 13.

CI time
-------

``make ci`` must end within 90 minutes of wall time on a machine with two
processors. Most of it is
``make test COVERAGE=1``: the builds of the benches and their runs. Each
build's and each run's wall, user and system seconds are kept in
``build/tests/build-<key>/time`` and ``build/tests/<name>/time``; the figures
below are CPU seconds (user plus system) from those files.

The aim is not met. ``.ci/run`` of commit 43c8a6f on a clean clone, under
``taskset -c 0,1`` with ``JOBS=2`` and ``CI_TIMEOUT=9000`` (so that it ran to
its end; its own limit is 6,600 s), with the vision-host core's synthesis
running on the other six processors: 370 passed, 0 failed, 7,694 s (128 min)
in all. Per target (wall seconds of ``make ci``'s headers): lint 52, test
6,012, elab 171, coverage 35, formal 591, mutants 826. The test phase took
11,706 CPU seconds: 74 builds 5,194 (the vision-host and bringup-min top-level
builds 700 and 454, the 72 unit bench builds 4,040), the 168 top-level runs
5,880 (vision-host 3,457, bringup-min 2,423), the unit runs 631. A cut to 90
minutes needs about 30 % of the whole off; the unit bench builds and the
bringup-min top-level runs are the largest parts not yet worked on. On eight
processors (``JOBS=8``, nothing else running), ``.ci/run`` of commit f0eb281
(the same RTL, benches and checks) passed in 2,613 s (44 min): lint 39, test
1,581, elab 134, coverage 32, formal 551, mutants 271.

Where the C++ of a unit bench goes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The generated C++ of the largest unit benches (``verilator --cc`` with the
runner's flags and ``--coverage-line``; lines of all ``.cpp`` files, summed per
kind of function) showed three causes besides the size of the RTL itself:

* **The RTL's combinational logic compiled twice.** When a bench drives the
  unit's inputs with blocking assignments from a process with timing controls,
  Verilator evaluates the logic that reads those inputs in the active region
  (where the process runs) and again in the NBA region (where the flops'
  outputs change), and emits both copies. In ``wh_issue`` the active-region
  copy was 215,000 lines of 741,000, in ``rename`` 64,000 of 329,000, in
  ``rename_fp_vision_host`` 40,000, in ``decode_vision_host`` 21,000, in
  ``flop_array`` 22,500 of 156,000. Those benches now drive the inputs with
  nonblocking assignments (built in variables first, the values and the
  instants unchanged: at the edge or the delay where they were driven, before
  the unit samples them); the active-region copy is gone.
* **Functions and tasks inlined at every call.** Verilator inlines each task
  and function at each call site. The decode bench's ``lookup`` built the
  117-row decode table inline (each row one inlined ``add``) at each of its
  calls, and its RVC expander was inlined four times: the bench's initial
  process was 199,000 lines. The row is now made by a function of its
  arguments only, ``make_row``, and it, the RVC expander and ``imm_value``
  carry ``/*verilator no_inline_task*/`` (allowed only on functions that read
  no variable outside themselves): 61,000 lines. ``rename_fp`` called its
  cycle task ``tick`` from 15 places, each with the checks of every dispatched
  ROB, IQ and LSQ entry inlined four times (454,000 lines of initial
  processes); the cycle now runs in one process that ``tick`` hands each cycle
  to and waits for (same instants: ``tick`` returns 0.3 ns after the falling
  edge, when the checks are done): 55,000 lines.
* **Coverage points on the bench.** ``--coverage-line`` instrumented every
  bench, checker, model and agent under ``dv/``; ``make coverage`` drops those
  points. The coverage builds now read ``dv/coverage/wh_cov_scope.vlt``
  (``coverage_off -file "dv/*"``) first, unit and top-level alike.

Generated C++ lines of the coverage build, before (the tree before these
changes, ``verilator --cc``) and after (the build folder of ``dv/run_tests.sh``
with ``COVERAGE=1``, the ``.vlt`` included):

.. list-table::
   :header-rows: 1

   * - bench
     - before
     - after
   * - ``wh_issue``
     - 741,689
     - 517,458
   * - ``flop_array``
     - 155,765
     - 105,416
   * - ``decode_vision_host``
     - 290,458
     - 134,059
   * - ``decode_mop_vision_host``
     - 187,421
     - 136,565
   * - ``rename``
     - 328,789
     - 240,838
   * - ``rename_fp_vision_host``
     - 603,447
     - 152,693
   * - ``tb_wh_core``, bringup-min (``verilator --cc`` only)
     - 694,378 (77,343 counter increments)
     - 665,289 (51,274)

The large initial processes of the other unit benches had the same causes.
Generated C++ lines of their coverage builds (``verilator --cc`` with the
runner's flags, ``--coverage-line`` and the scope file; lines of all ``.cpp``
files), the tree before these changes and after:

.. list-table:: Remaining unit benches, generated C++ lines
   :header-rows: 1

   * - bench
     - before
     - after
     - change
   * - ``rob_fp_retire``, vision-host
     - 201,847
     - 30,219
     - the cycle of ``tick`` (28 calls) in one process; nonblocking drives
   * - ``rob_fp_retire``, bringup-min
     - 150,523
     - 25,656
     - as above
   * - ``csr``
     - 113,643
     - 29,603
     - the drive, settle and end-of-cycle steps in one process
   * - ``csr_fp``, vision-host
     - 66,424
     - 27,383
     - ``access_csr`` (47 calls) in one process
   * - ``csr_fp``, bringup-min
     - 66,411
     - 27,370
     - as above
   * - ``bpu``, vision-host
     - 78,811
     - 39,116
     - ``run_blocks``, ``refill_and_redirect`` and ``do_flush`` in one
       process; the model trained from one call
   * - ``bpu``, bringup-min
     - 57,261
     - 24,378
     - as above
   * - ``aligner``, vision-host
     - 29,961
     - 18,186
     - ``run_cycles`` called from one place (a loop over the phases)
   * - ``aligner``, bringup-min
     - 28,467
     - 17,343
     - as above
   * - ``age_matrix``
     - 52,007
     - 44,400
     - nonblocking drives; ``model_grant`` not inlined
   * - ``prio_enc_multi``
     - 53,959
     - 47,090
     - ``model_lowest`` not inlined

Nonblocking drives are used only where the bench assigns each input once in a
time step (``rob_fp_retire``, ``age_matrix``). Two limits of Verilator 5.052
were found on the way. It commits two nonblocking assignments to one variable
in one time step in the order of their statements in the code, not in the
order they ran: ``csr``, ``csr_fp``, ``bpu`` and ``aligner`` drive an input
twice in a cycle (an idle value, then the cycle's), and the BPU bench's FTQ
release never reached the unit. Their drives stay blocking (``csr_fp`` with
nonblocking drives measured 33,571 lines, more than with blocking ones). And a
nonblocking assignment of a whole unpacked array from a task's variable has no
effect: ``age_matrix`` assigns element by element. In ``age_matrix`` the
nonblocking drives removed the active-region copy of the unit's logic (9,186
lines) but a copy of the same size appeared in the settle code, which runs
once. ``prio_enc_multi`` drives a combinational unit: its logic was generated
once, in the active region; nonblocking drives moved it to the NBA region and
added a settle copy (68,822 lines), so its drive stays blocking.

The runs print the same lines before and after (the whole log but the
Verilator summary, compared with ``diff``, with and without coverage where
both were run).

Their coverage builds and runs, before and after, at ``-Os`` and at
``-O0`` (``dv/run_tests.sh`` with ``COVERAGE=1``, ``JOBS=2``, on processors 2
to 7 at a load average of about 12; the tree before the changes in a copy,
run at the same time as a list holding each changed bench twice, as listed and
with ``-MAKEFLAGS OPT_FAST=-O0``). The compiler cache was off
(``CCACHE_DISABLE=1``): every build also compiles the Verilator runtime
library, about 30 CPU seconds at ``-Os`` whatever ``OPT_FAST`` says (the
``rob_fp_retire`` vision-host build at ``-O0`` took 20.7 s with the cache and
52.8 s without), which ``make test`` takes from the cache after its first
build. ``-O0`` is set in ``dv/tests.list`` where build and run together took
less CPU time:

.. list-table:: Remaining unit benches, coverage build and run (CPU seconds)
   :header-rows: 1

   * - test
     - build before, ``-Os``
     - run before, ``-Os``
     - build ``-Os``
     - run ``-Os``
     - build ``-O0``
     - run ``-O0``
     - chosen
   * - ``rob_fp_retire_vision_host``
     - 252.0
     - 0.02
     - 62.3
     - 0.02
     - 52.8
     - 0.04
     - ``-O0``
   * - ``rob_fp_retire_bringup_min``
     - 215.0
     - 0.02
     - 60.3
     - 0.03
     - 53.4
     - 0.04
     - ``-O0``
   * - ``csr``
     - 223.9
     - 0.57
     - 55.6
     - 1.08
     - 48.2
     - 5.20
     - ``-O0``
   * - ``csr_fp_vision_host``
     - 84.9
     - 0.19
     - 54.1
     - 0.44
     - 48.8
     - 1.94
     - ``-O0``
   * - ``csr_fp_bringup_min``
     - 92.4
     - 0.22
     - 63.3
     - 0.34
     - 44.9
     - 2.02
     - ``-O0``
   * - ``bpu_vision_host``
     - 89.8
     - 2.66
     - 55.8
     - 2.76
     - 53.5
     - 21.09
     - ``-Os``
   * - ``bpu_bringup_min``
     - 78.4
     - 1.65
     - 56.6
     - 1.07
     - 42.7
     - 9.47
     - ``-O0``
   * - ``aligner_vision_host``
     - 52.6
     - 0.84
     - 48.6
     - 1.64
     - 44.1
     - 16.61
     - ``-Os``
   * - ``aligner_bringup_min``
     - 54.3
     - 0.76
     - 52.7
     - 1.56
     - 49.4
     - 16.43
     - ``-Os``
   * - ``age_matrix``
     - 70.2
     - 0.93
     - 55.1
     - 0.60
     - 48.3
     - 5.23
     - ``-O0``
   * - ``prio_enc_multi``
     - 94.2
     - 6.37
     - 87.6
     - 8.83
     - 52.0
     - 88.59
     - ``-Os``

Every run of these benches is short: at most 8.8 CPU seconds with coverage at
``-Os``; at ``-O0`` up to 21.1, and 88.6 for ``prio_enc_multi``. ``-O0`` is
set for ``rob_fp_retire``, ``csr``, ``csr_fp``, ``bpu_bringup_min`` and
``age_matrix``; ``bpu_vision_host``, ``aligner`` and ``prio_enc_multi`` keep
the runner's level (then ``-Os``, now ``-O1``, not measured at ``-O1``), their
runs at ``-O0`` costing more than the build saves. Each changed
test was also built and run without coverage (``dv/run_tests.sh``,
``JOBS=2``) at the setting of ``dv/tests.list``, and ``bpu_vision_host`` and
``aligner`` also at ``-O0``; all pass and print the same lines as before.
After the changes ``make mutant-m05`` (BPU, killed: the taken-BTB-miss event
count differs from the model), ``make mutant-m17`` and ``make mutant-m18``
(CSR unit, killed: an mip read, an mret target) were run. The ROB bench
``tb_rob`` was not changed; its mutants were not run again.

The benches of the first table (``decode``, ``rename_fp``, ``flop_array``)
before and after their changes, both coverage builds at ``-O0`` and compiled at
the same time (``dv/run_tests.sh`` with
``COVERAGE=1``; the tree before the changes in a copy), CPU seconds:

.. list-table:: Bench changes at the same flags (``-O0``)
   :header-rows: 1

   * - test
     - build before
     - build after
     - run before
     - run after
   * - ``decode_vision_host``
     - 99.5
     - 54.4
     - 92.8
     - 76.5
   * - ``rename_fp_vision_host``
     - 188.0
     - 62.1
     - 0.2
     - 0.1
   * - ``flop_array``
     - 74.5
     - 54.5
     - 43.8
     - 16.8

The runs print the same lines before and after (``flop_array``: the whole log
but the Verilator summary; ``rename_fp_vision_host``: 245 instructions
dispatched, 130 of them F and D, 5 FP pairs, ``$finish`` at 638 ns). The
``flop_array`` run takes less time because the array's read logic is no longer
evaluated in the active region as well.

Optimization of the bench's C++
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator compiles the evaluation code at ``OPT_FAST`` (its default ``-Os``;
``dv/run_tests.sh`` passes ``-O1``, see "Compile level" below) and the code
run once without optimization. A unit bench runs for seconds to a few minutes,
so for the largest ones the compile costs more than the optimization saves. A
line of ``dv/tests.list`` may carry ``-MAKEFLAGS OPT_FAST=-O0``, which comes
after the runner's and wins; it is set where build and run together took less
CPU time at ``-O0`` than at ``-Os`` (the measurements below, made when ``-Os``
was the runner's level):

Measured with ``dv/run_tests.sh`` as ``make test COVERAGE=1`` runs it
(``COVERAGE=1``, ``JOBS=2``, on processors 2 to 7 of the eight-processor build
machine, shared with other work at a load average of 25 to 35), on a list
holding each bench twice, once as it was and once with ``-MAKEFLAGS
OPT_FAST=-O0``, both builds compiled at the same time; the benches with the
changes above; CPU seconds:

.. list-table:: Coverage build and run, ``-Os`` (default) against ``-O0``
   :header-rows: 1

   * - test
     - build ``-Os``
     - run ``-Os``
     - build ``-O0``
     - run ``-O0``
     - chosen
   * - ``wh_issue``
     - not measured
     - not measured
     - 162.2
     - 217.7
     - ``-O0``
   * - ``flop_array``
     - 304.7
     - 2.1
     - 54.5
     - 16.8
     - ``-O0``
   * - ``decode_vision_host``
     - 346.2
     - 8.7
     - 54.4
     - 76.5
     - ``-O0``

At ``-O0`` the two measured pairs took 5.6 and 6.4 times less CPU time to
build and 8.1 and 8.8 times more to run. The ``-Os`` coverage build of
``wh_issue`` after the change did not end within the runner's 3,600 s
wall-clock limit on the loaded machine and has no figure; the previous full
``make ci`` run, before these changes, gave 616 to 850 CPU seconds for that
build alone, more than the 380 s of build and run at ``-O0``. Under this load a
CPU second costs more than on an idle machine, for builds and runs alike, so
the figures compare with each other, not with those of an idle machine.
``-O0`` is set on these three and on the benches below, whose ``-Os`` build
after the change was not measured: at the build ratio measured above their
``-Os`` builds would take about 300 CPU seconds, more than build and run at
``-O0``:

.. list-table:: Coverage build and run at ``-O0`` only
   :header-rows: 1

   * - test
     - build ``-O0``
     - run ``-O0``
   * - ``decode_bringup_min``
     - 59.0
     - 79.3
   * - ``decode_mop_vision_host``
     - 53.1
     - 29.8
   * - ``decode_mop_bringup_min``
     - 55.8
     - 14.6
   * - ``rename``
     - 101.5
     - 43.4
   * - ``rename_fp_vision_host``
     - 62.1
     - 0.1
   * - ``rename_fp_bringup_min``
     - 58.0
     - 0.1

The builds without coverage (``make test``) take the same setting; measured
with ``make test TESTS="flop_array wh_issue decode_vision_host"`` at ``-O0``:
builds 56.3, 151.3 and 55.4 CPU seconds, runs 18.4, 146.4 and 68.4 (all
pass; the target's program check failed on that run, a QEMU time-out of the
loaded machine, outside these tests). Every other test takes the runner's
level (``-O1``; ``-Os`` when these figures were taken): its figures at ``-O0``
were not measured. The top-level tests were not
tried at ``-O0``: their runs (up to 650 CPU seconds each, many tests per
build) are long against their build.

After the changes ``make mutant-m01``, ``m04``, ``m06`` and ``m11`` (the
scheduler bench's planted faults) were run: all four killed by a check of the
bench. The mutants of ``rename``, ``decode_bringup_min`` and
``decode_mop_bringup_min`` were not run after the changes, nor the builds
without coverage of ``decode_bringup_min``, ``decode_mop_*``, ``rename`` and
``rename_fp_*`` (their coverage builds pass).

Compile level
~~~~~~~~~~~~~

``dv/run_tests.sh`` passes ``-MAKEFLAGS OPT_FAST=-O1`` to every build, before
the test's own arguments. The vision-host top-level coverage build at ``-O1``
took 749.6 CPU seconds (732.3 user, 17.3 system; ``dv/run_tests.sh`` with
``COVERAGE=1``, ``JOBS=2``, ``BUILD_JOBS=2`` and the compiler cache off, beside
two layouts on the eight-processor machine); the same build at ``-Os`` was
started in the same run and stopped unfinished to free memory, so this tree has
no ``-Os`` figure for it. Without coverage, both levels built and run in one
``dv/run_tests.sh`` call (``JOBS=2``, ``BUILD_JOBS=2``, the compiler cache on;
a list of ``top_vision_host_random_s1`` and ``top_vision_host_pmu_events``,
each also with ``-MAKEFLAGS OPT_FAST=-Os``), CPU seconds:

.. list-table:: Top-level bench at vision-host without coverage, ``-Os`` against ``-O1``
   :header-rows: 1

   * - level
     - build
     - run ``random_s1``
     - run ``pmu_events``
   * - ``-Os``
     - 850.2
     - 41.3
     - 63.4
   * - ``-O1``
     - 562.2
     - 37.7
     - 68.7

The build takes a third less at ``-O1``; the runs are within 10 % either way
(one faster, one slower), and every one passes.

Coverage figures unchanged
~~~~~~~~~~~~~~~~~~~~~~~~~~

The scope file removes points of ``dv/`` only. Coverage points that Verilator
inserts per source file, counted in the generated C++ of the coverage builds
before and after: ``wh_issue`` 2,628 in ``rtl/`` both times (399 in ``dv/``
before, none after), ``flop_array`` 1,549 (484 in ``dv/`` before),
``tb_wh_core`` at bringup-min 9,226 (1,037 in ``dv/`` before), and the bench
changes above leave the ``rtl/`` counts of ``decode``, ``rename`` and
``rename_fp`` as they were (1,188, 1,695 and 1,005). The data files of the
runs after the change hold only ``rtl/`` points (``decode_vision_host`` and
``decode_mop_vision_host`` 452, ``wh_issue`` 806, ``flop_array`` 54 after the
merge of instances). ``make coverage`` was not run on the whole suite after
the change.

Builds shared by several tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tests with the same file list and Verilator arguments already share one build
(``dcache`` seeds and tests, ``fpu_fma``, ``mmu_vision_host_ad_exact``, the
top-level tests). Of the tests whose builds differ by a parameter, ``CONFIG``
selects the unit's structure and stays a parameter; only ``biu_async`` and
``biu_async_reset`` differed by a parameter that sets run-time behaviour alone
(``RESETS``, the count of resets under traffic, which also seeded the bench and
its memory model). The bus interface bench now also takes ``+resets=N`` and
``+seed=H`` (its seed; the memory model ``tb_axi_mem`` takes the seed XOR
0x5A from the plusarg that its ``SEED_PLUSARG`` parameter names, and keeps its
``SEED`` parameter when the name is empty, as in the D-cache bench).
``biu_async_reset`` is now built as ``biu_async`` and passes ``+resets=3`` and
the seed that ``RESETS=3`` gave. Both tests and all 11 ``dcache`` tests print
the same lines as before (``dv/run_tests.sh`` without coverage, the tree
before the change in a copy, logs compared with ``diff``). The two builds took
40.2 and 51.3 CPU seconds before, the one build 65.7 (on the loaded machine,
not at the same time).

Two-processor run
~~~~~~~~~~~~~~~~~

``.ci/run`` on a clean clone of an earlier tree, one before commit 58bce73
and before the bench changes above (the ``rob_fp_retire``, ``csr``,
``csr_fp``, ``bpu``, ``aligner``, ``age_matrix``, ``prio_enc_multi`` and
shared ``biu_async`` builds above came after it), with
two processors (``taskset -c 0,1``, ``JOBS=2``) while six other processors ran
layouts and other builds: lint 48 s, then ``make test`` was stopped by the
run's own 6,600 s time-out (``CI_TIMEOUT``) after 226 of its 228 runs
(``fpu_divsqrt`` and ``fpu_fma_pairs`` were running), with no failure and the
two known failures; elab, coverage, formal and mutants did not run. CPU
seconds of that test phase (the ``time`` files): 75 builds 7,380 (the
vision-host top-level bench 1,845, bringup-min's 652, the unit benches 4,883,
the largest ``execute_bringup_min`` 309, ``execute_vision_host`` 283,
``rob_fp_retire_vision_host`` 233, ``execute_fp_bringup_min`` 211,
``rob_fp_retire_bringup_min`` 193, ``execute_fp_vision_host`` 167, ``lsu``
161, ``lsu_order`` 155), 226 runs 5,272 (the 38 random streams 2,644
of them). ``make formal`` alone on two processors took 10 min 11 s of user
time (25 min 36 s of wall time on the loaded machine). The aim of 90 minutes
on two processors is therefore not met: the test phase alone needs about
110 minutes there.

How to run
----------

From the repository root::

    make programs-qemu-check              # images, ELFs, QEMU logs
    make test TESTS="top_vision_host_rv64i_alu axi_mem_check"

or by hand (build directory of your choice)::

    verilator --binary --timing --assert -Wall -Wno-fatal --x-assign unique \
      --x-initial unique --top-module tb_wh_core -GCONFIG=0 -Mdir build/tb/vh \
      -o sim -f dv/tb/tb_wh_core.f
    build/tb/vh/sim +verilator+seed+1 +verilator+rand+reset+2 +test=program \
      +program=rv64i_alu +commit_log=build/tb/rv64i_alu.commits

Every plusarg is listed in the header of ``wh_tb_cfg.sv``. The output has the
settings, ``tb: UART:`` lines from the program, ``tb: PERF`` lines, the
memory agent's statistics, the coverage counts, and the final line.

What is checked and what is not
-------------------------------

Checked: every retired instruction and every trap against the model (pc,
instruction, privilege, destination, write data; cause, tval, epc, entered
privilege); the directed programs record by record against QEMU, except
``misaligned`` (above); the trace port's count/valid rules and its idle state
in reset; the AXI rules listed under `Memory agent`_; the finisher value on
the bus; for random streams the data region in memory after the run; halt
requests honoured and resumed.

Not checked, or only indirectly:

* Store data and addresses are not on the trace; a wrong store is seen when a
  load reads it back (the random streams load every doubleword of their data
  region at the end and compare memory after ``fence.i``; the directed
  programs check their own results).
* The write-back data of evicted lines is not compared when it is written;
  only the final memory of the random streams is.
* At the top level, cycle-level timing is checked only by the tests of the
  performance targets (`Measurements`_): load to use (``top_<cfg>_load_use``),
  streaming bandwidth (``top_<cfg>_stream``), the add chains and the kernels'
  IPC, each checked against its target at vision-host and printed at
  bringup-min. The misprediction restart is measured in every top-level test
  by ``wh_tb_events``, whose count and cycles must agree with the core's
  restart records, and read from the core's restart counters by the kernels
  (``top_vision_host_kernels_ipc``); its 14-cycle bound is reported, not
  checked.
* Interrupt priority among simultaneously pending interrupts is not checked
  (the model accepts any pending and enabled one, as its chapter states).
* Debug mode: single steps in ``top_<cfg>_pmu_debug_count`` (a halt request,
  then eight steps by the debug agent, each entry's ``dcsr.cause`` checked;
  a step entry in the stepped instruction's commit cycle is its required
  cover point ``cg_step_same_cycle``); halt requests there, in
  ``top_<cfg>_random_irq_debug`` and the random streams with
  ``+rand_debug=1``; a halt request held through reset and entries from
  triggers in ``top_<cfg>_debug_triggers``. ``ebreak`` entry by
  ``dcsr.ebreakm`` is not exercised by a registered test.
* Sv39, S- and U-mode are exercised by the directed programs that use them and
  by the random streams in S- and U-mode (identity and alias mappings of the
  random page tables; no stream places code at a non-identity address).
* Verilator ``--lint-only -Wall`` on the bench reports, besides warnings of
  the core and the model, about 340 UNUSEDSIGNAL and UNDRIVEN warnings on class
  members that are read or written only through a handle from another class,
  and UNDRIVEN on interface signals that classes drive; Verilator 5.052 counts
  only accesses inside the class's own methods (a three-class example shows
  it). They are not waived.

What was run
------------

The last full run of the checks: ``.ci/run`` (``make ci``) on a clean clone of
commit 43c8a6f, under ``taskset -c 0,1`` with ``JOBS=2`` and ``CI_TIMEOUT=9000``
(the vision-host core's synthesis on the other processors), which ended with "370
passed, 0 failed" after 128 minutes (lint 52 s, test 6,012 s, elab 171 s, coverage 35 s,
formal 591 s, mutants 826 s):

* ``make lint``: 13 passed, 0 failed;
* ``make test``: 257 passed, 0 failed (the program build and the 256 tests of
  ``dv/tests.list``; ``dv/known_failures.list`` lists none);
* ``make elab``: 2 passed, 0 failed;
* ``make coverage``: 60 passed, 0 failed: line coverage of ``rtl/`` 96.3 %,
  branch coverage 98.9 %, and the 58 cover points of
  ``dv/coverage/cover_points.list``;
* ``make formal``: 9 passed, 0 failed (the 8 proofs and the check of their
  assertion twins);
* ``make mutants``: 29 passed, 0 failed (m21 waived with its reason in the
  table).

The commits after 43c8a6f change only the README, the specification and the
synthesis notes; the RTL, the flow settings and constraints of ``syn/`` and the
benches, tests and checks of ``dv/`` are those of 43c8a6f.
``make gl``, ``make synth`` and ``make pnr`` are not part of ``make ci``: see
`Gate-level check`_ and the synthesis notes. The other run figures of this
chapter come from the runs described with them, not from this one.

Sign-off checks
---------------

The requirements' sign-off checks that run in ``make ci`` besides lint, test
and elab: ``make coverage``, ``make formal`` and ``make mutants``; and the
gate-level check of bringup-min, ``make gl``, which runs outside ``make ci``.
Each prints one PASS or FAIL line per check and ends with ``N passed, N
failed``. A check that cannot run (missing tool, file, report line or data, a
crash, a time-out, an undecided proof) fails.

Code coverage
~~~~~~~~~~~~~

``make test COVERAGE=1`` builds every test of ``dv/tests.list`` with
Verilator's ``--coverage-line`` (line and branch points; toggle coverage is
not collected) in build folders of their own, and each run writes
``build/tests/<name>/coverage.dat``. ``make ci`` builds and runs the tests
this way once, so ``make test`` and ``make coverage`` share the same builds
and runs; ``make coverage`` alone first runs ``make test COVERAGE=1``.

``dv/coverage/coverage.sh`` reads the data of every test of the list: a test
without a result, or a passing test without data, fails the check; a failing
test's data is counted when it exists. It drops each point's hierarchy (so the
instances of one source point, in every test and both configurations, add up:
a line is covered when any test covered it in any instance), keeps the points
of ``rtl/``, drops the exclusions of ``dv/coverage/exclusions.list`` (each
rule a file pattern, a source-line pattern and its reason; the number of
points each rule removed is printed), merges with ``verilator_coverage
--write`` and takes the line and the branch figure from ``verilator_coverage
--filter-type line|branch --annotate`` (annotated sources in
``build/coverage/``). Each figure must be at least 90 %, the requirements'
figure. An RTL file with no point left fails unless a whole-file rule with a
reason excludes it. A figure below 90 % fails the check and is listed as a
known miss with its value; the threshold is never lowered.

Cost of the instrumentation, measured on the top-level bench of bringup-min
(one core each, at the same time, on a loaded machine): build 342 s without
coverage, 675 s with it; run of ``sort`` 15.7 s against 27.2 s, of
``rv64i_alu`` 5.2 s against 5.4 s. Building the tests once with coverage
costs less than building them twice, so CI builds them once, with coverage.

Result in the ``.ci/run`` of commit 43c8a6f (`What was run`_): line coverage
of ``rtl/`` 96.3 %, branch coverage 98.9 %, every cover point of
``dv/coverage/cover_points.list`` hit by its test. The point counts and the
rest of this paragraph are of an earlier sign-off run, on the tree before the
merge of ``f382771``, which changed the D-cache, bus interface and I-cache
(``make test COVERAGE=1 JOBS=2``, the bringup-min
top-level tests run again after their build exceeded the runner's former
1,200 s build limit, then ``dv/coverage/coverage.sh``): line coverage of
``rtl/`` 96.8 % (1,601 of 1,654 points), branch coverage 98.4 % (1,992 of 2,024
points), from 111 tests; per source line, 98 % of the lines with line points
(4,357 of 4,443) have all their points covered. No point is excluded: the
exclusions list names only files without any point (interfaces, packages
without functions run in simulation, the top level and the front-end wrapper,
which hold instances and continuous assignments, and the fixed-priority
arbiter, one continuous assignment), each with its reason. Verilator's line
points are procedural blocks, so continuous assignments and conditional
operators are not counted in either figure. Tests that fail produce no data
(the three known failures of that run), and in that run the ROB benches were
built without coverage. ``dv/coverage/plain_builds.list``, the list of tests
built without coverage, names no test.

Cover points
~~~~~~~~~~~~

The cover points of the test plan that the trace cannot show are counted by
bench probes, bound into the RTL modules from ``dv/tb`` (the RTL has none):
``wh_tb_probe_issue`` in every issue-queue entry (C-01, C-06),
``wh_tb_probe_rob`` in the ROB (C-03, FPC-12) and ``wh_tb_probe_walk_ad`` in
``wh_core`` (C-04, from the page-walker port, the flush interface, the ROB's
``order_violation_flush`` record and the D-cache's bus requests). They and the
covergroup class
(``wh_tb_coverage``, whose bins are also exported) count named points in
``wh_tb_cover_pkg``; every top-level test prints them as ``tb: cover: <point>
<count>`` lines. A test given ``+require_cover=<point>,...`` fails when one of
its points was not hit. ``dv/coverage/cover_points.list`` names each point with
the test that requires it; ``make coverage`` checks that this test passed with
the point's count above zero.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Point
     - Counts
     - Required by
   * - ``c01_pair_head_replay``
     - C-01: a pair entry whose head source (0 or 1) holds a speculative load
       set with a slot of this cycle's replay
     - ``top_<config>_pair_corners``
   * - ``c06_pair_tail_replay``
     - C-06: an issued pair entry whose tail source (2) has a slot of this
       cycle's replay (the tail's operand replayed with the pair before the
       waiting station)
     - ``top_bringup_min_pair_corners``
   * - ``c06_pair_grant_s3``
     - C-06: an issued pair entry that returns to waiting (granted in S+3 or
       S+4 of the replaying load, replayed in S+5)
     - ``top_<config>_pair_corners``
   * - ``c06_pair_grant_s4``
     - C-06: a grant of a pair entry in the cycle of a replay of its load set
       (granted in S+5; the grant does not issue)
     - ``top_vision_host_pair_corners``
   * - ``c03_irq_between_pair``
     - C-03: an interrupt taken while a formed pair's head has retired and
       its tail has not (ROB entries' pair flags)
     - ``top_<config>_corner_irq_between_pair``
   * - ``c04_flush_in_ad_update``
     - C-04: an ordering-violation flush (``flush.valid`` in the cycle of the
       ROB's ``order_violation_flush`` record) while a walker's A/D update is
       in flight: from the cycle the D-cache takes the walker's read of the
       PTE that leads to the update (its last PTE read before its
       ``req_cas`` request) to the response of the update's exclusive write,
       or the walker's compare-and-set response when no write was made; each
       flush counted once
     - ``top_<config>_corner_flush_ad``
   * - ``c04_flush_in_ad_leaf_read``, ``c04_flush_in_ad_line``,
       ``c04_flush_in_ad_excl_read``, ``c04_flush_in_ad_excl_write``
     - The same flushes by the update's phase: leaf PTE read up to the
       compare-and-set request taken; the D-cache giving the line up (flush,
       write-back, wait for its write response) up to the exclusive read
       request; the exclusive read up to the update's write request; the
       write up to its write response
     - ``c04_flush_in_ad_excl_read``:
       ``top_<config>_corner_flush_ad``
   * - ``cg_irq_pair_<kind>_tail``, ``cg_pair_<kind>_tail``,
       ``cg_pair_cond_<condition>``, ``cg_pair_split``, ``cg_retire_<n>``
     - The bins of ``cg_irq_pair``, ``cg_pair`` and ``cg_retire``
     - ``cg_irq_pair_alu_tail``: ``top_<config>_corner_irq_between_pair``

Counts in the earlier sign-off run (`Code coverage`_; in the run of 43c8a6f
every point was above zero, and its counts are not given here):
``c01_pair_head_replay`` 1,023 in each
configuration's ``pair_corners``; ``c06_pair_tail_replay`` 1 in
``top_bringup_min_pair_corners`` (0 in ``top_vision_host_pair_corners``; 1 or
2 in eleven other top-level tests of both configurations: a rare position);
``c06_pair_grant_s3`` 1,024 and 738;
``c06_pair_grant_s4`` 281 at vision-host, 0 at bringup-min;
``c03_irq_between_pair`` 69 (vision-host) and 21 (bringup-min) in the sweep,
0 in every other test printed; ``cg_irq_pair_alu_tail`` 22 and 46.
In the ``make test`` run of ``top_vision_host_corner_flush_ad`` and
``top_bringup_min_corner_flush_ad``: ``c04_flush_in_ad_update`` 26
(vision-host, of 31 ordering-violation flushes) and 31 (bringup-min, of 31),
``c04_flush_in_ad_excl_read`` 10 and 20; 0 in ``top_*_pair_corners``,
``top_*_random_deep_s11``, ``top_*_mmu_pte_rewrite``,
``top_vision_host_mmu_dirty_spec_excl_lost`` and
``top_bringup_min_mmu_dirty_spec_no_excl``.

The program ``corner_flush_ad`` (``dv/tests/cases``) makes the
C-04 case in steps at their own PCs: a store whose address waits for a chain
of divides (in some steps also for one or two D-cache misses), a younger load
of the same doubleword that executes first (an ordering violation, flushed
when it reaches commit), and a still younger access to a page whose PTE has A
clear, whose walk updates A; the next step waits for that access's data, so
each flush falls a fixed time after its step's walk started, and the chain
lengths spread the flushes over the update's phases. The steps' SSIT indices
are all different, so the store-set predictor, trained by each violation,
holds no later step's load. A D update cannot coincide with such a flush: a
walk sets D only for a store that is the oldest instruction (MMU chapter, "A
and D bits"), and while it is, no load reaches commit to be flushed; so the
store steps' pages have D set and their stores walk for A only.

The interrupt sweep ``corner_irq_between_pair`` (``dv/tests/cases``) runs a
loop of dependent single-cycle pairs (distances 1 to 3, a store tail and a
branch tail) under the CLINT's machine timer interrupt; each handler entry
moves ``mtimecmp`` to ``mtime`` + 100 + d with d stepping through 0..28, so
120 interrupts fall on every phase of the loop; the program then checks the
loop's sums against a computation without pairs. It has no QEMU log (its
interrupts follow the core's timing); the reference model checks every
instruction and trap.

Formal
~~~~~~

``make formal`` (``dv/formal/README.rst``) proves the arbiters, FIFOs, credit
counter, age matrix and encoders; an undecided proof (UNKNOWN, a time-out) or
an error fails. Every property of the proof wrappers has a concurrent
assertion of the same name in the cell's bound checker (``dv/assert``),
checked by name for each wrapper, and every checker is bound by its cell's
unit test in ``dv/unit/common``, which ``make test`` runs in Verilator.

Mutants
~~~~~~~

``dv/mutants/mutants.list`` is the one table of the 30 mutants: deliberate
test bugs, one-line RTL faults that are never a switch in the product. The
lines were drawn once by ``dv/mutants/draw.sh`` (``shuf`` with a byte stream
fixed by the seed 20261219): 15 from the control lines and 15 from the
datapath lines of the units' RTL, as the script classifies them; the new text
of each was then written by hand (an inverted condition or comparison, a
swapped logical operator, a constant, a neighbouring field or an off-by-one).
``make mutants`` runs ``dv/mutants/run_mutant.sh`` for each: it copies
``rtl/`` and ``dv/`` to ``build/mutants/<id>/``, replaces the old text by the
new one there (the occurrence nearest the drawn line, so a line that moved is
still found; an old text no longer in the file fails the mutant, whose line is
then drawn again) and runs the mutant's test in the copy. A failing test kills
the mutant; a build error or a wall-clock time-out is no kill; the bench's
cycle watchdog is one. A survivor gets a new test, or an equivalence proof with
``eqy`` (the table's last column), which the runner runs when the test does
not kill it. The catching tests are unit benches where one has the line, in
the smallest configuration whose build has it.

In the ``.ci/run`` of commit 43c8a6f (`What was run`_) ``make mutants``
passed 29 checks, 0 failed, with m21 waived. The figures of the rest of this
paragraph are of an earlier run: ``make mutants JOBS=1`` (25.8 minutes, before
the merge of ``f382771``; after it and after the merge of ``cfffde5`` every old text was
found again, and the mutants whose lines had moved (m17, m18, m19, m26, then
m09, m17, m18, m21, m24) were run again: killed, m21 waived as before; the
kill messages are in ``build/mutants/<id>/verdict``): 28 killed, m14 proved equivalent by ``eqy``
(the default branch of the divider's state case, unreachable: four named
states in two bits; the same ``eqy`` set-up reports a difference for a
mutant that changes a reachable branch), m21 waived with its reason in the
table (the physical register looked up for x0, which no output of the unit
uses). Killed by unit benches: ``wh_issue`` (m01, m04, m06, m11), ``rename``
(m09, m10 by the bound checker; m29), ``decode_bringup_min`` (m30),
``decode_mop_bringup_min`` (m03), ``mpt_bringup_min`` (m23, m27),
``bpu_bringup_min`` (m05, by its new check of the taken-BTB-miss event),
``dcache_bringup_min`` (m07, m15, m26), ``mmu_bringup_min`` (m08, m16; m13 by
the bench's walk watchdog), ``lsu`` (m20, m22, m28), ``lsu_order`` (m12),
``csr`` (m17, m18), ``biu_async`` (m19), ``rob_bringup_min`` (m24, m25) and
``ram_1r1w_macro`` (m02, the new test of the macro tiling with the project's
macro models: no test built that tiling before).

Gate-level check
~~~~~~~~~~~~~~~~

``make gl`` takes the flow's synthesis netlist of bringup-min (``wh_core``,
``build/synth/bringup_min/wh_core/``, made by the flow's synthesis step when
it is not there; ``GL_NETLIST`` names another) and runs ``dv/gl/run_gl.sh``:
Icarus Verilog compiles the netlist with the ASAP7 standard-cell models, read
from the flow's platform folder at run time (``$FLOW_HOME/platforms/asap7/
verilog/stdcell``, never copied into the project), the project's own models of
the RAM macros (``dv/macros``, also used by ``ram_1p_macro`` and
``ram_1r1w_macro``) and the bench ``dv/gl/tb_gl.sv``, and runs one directed
program (``GL_PROGRAM``, default ``fencei``, a short program: 385 records in
its QEMU log) from X: nothing is initialised, as Icarus starts every net
and flop at X. From the first clock edge after each reset is released, every
control output of the core must be known (AXI valid and ready outputs, and the
channel's ID, address, length, size, burst and last while its valid is high;
the trace port's valid, retire count, trap valid and privilege; the debug
status); the program must write the finisher's pass value. The bench's AXI
slave is minimal (one read and one write burst at a time, 4 system-clock
cycles of latency) and checks no protocol rule. The bench writes the trace
port's records as a commit log, and ``run_gl.sh`` requires it to begin with
every line of the RTL bench's log of the same program (``GL_RTL_LOG``, the log
of ``top_bringup_min_<program>``, which ``make gl`` runs first when it is not
there); the netlist is not checked against the reference model itself.

``make gl`` is not part of ``make ci``. Its last run (``dv/gl/README.rst``)
was ``dv/gl/run_gl.sh <netlist> fencei 2000`` on the bringup-min netlist of a
tree before commit 3e55b95 (the bus interface's violation change; the RTL of
this tree differs from it in that and in later changes): 741,080 cells with
26 RAM macros, made by the flow's synthesis step in the flow folder of ``make
gl`` in 1 h 37 min on the shared machine (55 CPU-minutes; synthesis notes,
section Storage in macros). Icarus's compile of it peaked at 7.9 GB, so
``run_gl.sh`` does not start the compile with less than ``GL_MIN_MEM_GB`` (8
GB) of available memory. The check failed: the core left reset with every
checked output known and retired the first 34 instructions of ``fencei``, the
first 34 records of the RTL log, then the X check stopped at core cycle 99 on
an unknown ``trace_valid``, which comes from the branch predictor's
direction-counter RAM read before anything wrote it (Known issues, section
Release conditions).
