ROB, commit, trap and CSR unit, performance monitor and trace
=============================================================

This chapter describes three units that meet at commit:

* the reorder buffer and commit (``rtl/rob``, top ``wh_rob``), which holds every
  dispatched instruction until it retires, takes exceptions, interrupts and
  debug entry at instruction boundaries, flushes the pipeline at commit and
  drives the commit trace port;
* the trap and CSR unit (``rtl/csr``, top ``wh_csr``), which holds the machine,
  supervisor, debug and FP CSRs, executes CSR instructions and ``sfence.vma``
  for lane 0, selects interrupts, applies trap entry, ``mret``, ``sret``,
  ``dret`` and debug entry, accrues the FP flags of retiring instructions, and
  publishes the privilege, translation and FP state;
* the performance monitor (``rtl/pmu``, top ``wh_pmu``), which holds
  ``mcycle``, ``minstret``, eight programmable counters with their event
  selectors, overflow flags and mode filters (Sscofpmf), and computes the
  top-down slot classes and the misprediction-restart measurement.

The registers chapter defines every CSR field and every trap rule seen by
software; this chapter says how the hardware implements them and with which
timing. File lists: ``rtl/rob/wh_rob.f``, ``rtl/csr/wh_csr.f``,
``rtl/pmu/wh_pmu.f``.

Status: written from the requirements, the architecture chapter, the registers
and integration chapters and the interfaces before the RTL. The F and D parts
(the FP completion sources, `FP state at commit`_, the register class in the
commit slots and the trace, ``fp_committed``, the FP CSRs and ``mstatus.FS``)
follow the chapter "F and D in the core" and were written with their RTL. The
section `Verification`_ lists what was run.

.. contents::
   :local:
   :depth: 2

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Quantity
     - Symbol
     - vision-host
     - bringup-min
   * - Commit width (``decode_width``)
     - W
     - 4
     - 2
   * - ROB entries (``rob_entries``)
     - N
     - 128
     - 24
   * - Static-field banks (one per commit slot)
     - W
     - 4
     - 2
   * - Rows per bank
     - R = N / W
     - 32
     - 12
   * - Static bits per entry (``rob_static_t``)
     -
     - 97
     - 97
   * - Bits per bank (``wh_ram_1r1w``: under WH_ASAP7 three 32 x 46 register-file
       macros at vision-host, flops at bringup-min, where no shape holds the bank at
       half its bits; common-cells chapter)
     -
     - 3,104
     - 1,164
   * - Flag bits per entry (``rob_flags_t``, flops)
     -
     - 13
     - 13
   * - Flag bits in all (N x 13)
     -
     - 1,664
     - 312
   * - Programmable counters
     -
     - 8
     - 8

``wh_rob`` checks at elaboration: ``cfg_check``; N a multiple of W (so that
entry ``i`` lives in bank ``i mod W``, row ``i / W``, computed from bit fields
because W is a power of two); R at least 2. N need not be a power of two
(bringup-min has 24): every pointer step wraps by compare and subtract, never
by a modulo operator. ``wh_csr`` checks that ``DM_HALT_ADDR`` and
``DM_EXCEPTION_ADDR`` are 4-byte aligned.

Block diagram
-------------

::

   wh_rob_alloc_if --> +------------------+  window (W slots)  +----------------+
   (DS, W slots)       | wh_rob_store     | -----------------> | wh_rob_retire  |
                       |  static banks    |                    |  retire prefix |
   wh_complete_if ---> |  (W x wh_ram_1r1w|  rows, retire mask |  head events   |
   (10 sources, WB)    |  + bypass)       | <----------------- |  step / fence  |
                       |  done/exc flags  |                    +-------+--------+
                       +------------------+                      |     | commit slots
   wh_branch_if.kill ->  wh_rob (pointers: head, tail, count)    |     v wh_commit_if
                                                                  | event (CM)
   wh_ftq_read_if <---- slot ftq_idx (CM), block pc registered   v
                       +------------------+  X1   +-------------------+
   wh_complete_if ---> | wh_rob_tval      | ----> | wh_rob_event      | <--> wh_trap_if
   (load/store/head    |  oldest tval     |       |  trap/xret/debug, |
    exceptions)        +------------------+       |  flush register   | ---> wh_flush_if
                                                  +-------------------+
   wh_prf_read_if <--> +------------------+
                       | wh_rob_trace     | ---> wh_trace_if (registered, c+2)
                       +------------------+

   wh_trap_if <--> wh_csr: wh_csr_access (CSR pipeline), wh_csr_file (registers),
                           wh_csr_trap (targets, trap/xret/debug updates),
                           wh_csr_irq (interrupt selection)
                   --> wh_csr_status_if, wh_sfence_if, wh_pmu_csr_if --> wh_pmu

Interfaces of the ROB
---------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Port (modport)
     - Use in ``wh_rob``
   * - ``wh_rob_alloc_if.rob alloc``
     - ``valid``/``entry`` written at DS into entries ``tail .. tail+W-1``
       (slots packed from 0). ``tail`` and ``free_count`` are registers
       (``free_count`` is forced to 0 while an event is pending, in the flush
       cycle and while a ``fence.i`` waits for ``icache_inval_done``).
   * - ``wh_complete_if.rob complete``
     - Ten sources, each at most one completion a cycle (see
       `Completion`_); the FP sources ``fp0``, ``fp1``, ``fdiv`` carry
       exception flags.
   * - ``wh_commit_if.rob commit``
     - ``slot[]`` combinational in the commit cycle; ``ftq_release`` and
       ``ftq_release_idx`` registered (one cycle later); ``head``,
       ``head_valid`` registered; ``sq_empty`` input.
   * - ``wh_branch_if.sink branch``
     - ``kill`` only: tail moves to the entry after ``kill.rob_idx`` in the
       kill cycle.
   * - ``wh_flush_if.rob flush``
     - ``valid``, ``kind``, ``pc``, ``fence_i`` from registers;
       ``icache_inval_done`` input; ``dcache_clean_req`` output and
       ``dcache_clean_done`` input for ``fence.i``.
   * - ``wh_ftq_read_if.reader ftq`` (N = W)
     - ``rd_idx[j]`` = FTQ index of window slot j in the commit cycle;
       ``rd_block_pc[j]`` registered at the end of the cycle.
   * - ``wh_trap_if.rob trap``
     - Event signals in cycle X1 from registers; CSR state inputs; see
       `Events at commit`_. ``fflags_accrue`` and ``fp_dirty`` combinational
       in the commit cycle (see `FP state at commit`_).
   * - ``wh_trace_if.rob trace``
     - Driven from registers every cycle (see `Commit trace`_).
   * - ``wh_prf_read_if.reader prf`` (N = W)
     - Register-file read-back of the retired slots' destinations for the
       trace write data, one cycle after commit; ``rd_fp[j]`` selects the FP
       register file for port j.
   * - ``wh_perf_if.rob_src perf``
     - ``perf_rob_t``, registered.

ROB storage
-----------

Entry ``i`` (0 <= i < N) is in bank ``b = i mod W`` at row ``i / W``. The W
entries a dispatch group writes (``tail .. tail+W-1``) and the W entries of
the commit window (``head .. head+W-1``) are consecutive, so each touches
every bank at most once: each bank needs one write and one read port a cycle.

Static fields
~~~~~~~~~~~~~

The fields written at dispatch and never changed are held in W banks, each a
``wh_ram_1r1w`` of R words of ``rob_static_t`` (``wh_rob_pkg``):

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Field
     - Bits
     - Use at commit
   * - ``ftq_idx``, ``ftq_offset``
     - 5, 3
     - PC (FTQ read port), FTQ release
   * - ``insn``, ``is_rvc``
     - 32, 1
     - trace, illegal-instruction ``tval``, next PC (+2 or +4)
   * - ``fu``, ``op``
     - 4, 5
     - system operations, interruptibility
   * - ``rd``, ``rd_valid``, ``pdst``, ``stale_pdst``
     - 5, 1, 7, 7
     - commit slots, trace read-back
   * - ``rd_fp``
     - 1
     - register class of ``rd``, ``pdst``, ``stale_pdst``: commit slots (the
       free list and committed map rename updates), trace read-back
   * - ``fp_dirty``
     - 1
     - ``wh_trap_if.fp_dirty`` at retirement
   * - ``fp_insn``
     - 1
     - F and D instruction, for ``perf_rob_t.fp_committed``; decoded at
       dispatch (see `Performance events of the ROB`_)
   * - ``serialize``
     - 1
     - retired alone at the head, flush after
   * - ``is_load``, ``is_store``, ``lq_idx``, ``sq_idx``
     - 1, 1, 5, 5
     - commit slots, counters
   * - ``exc`` (valid, code, second parcel)
     - 7
     - exception from fetch or decode
   * - ``pair_head``, ``pair_tail``
     - 1, 1
     - counters (pairs retired)

``br_tag``, ``is_branch`` and ``complete`` of ``rob_entry_t`` are not stored
(the kill uses ``kill.rob_idx``; ``complete`` goes into the ``done`` flag).
``fp_insn`` is not a field of ``rob_entry_t``: ``wh_rob_store`` forms it from the
entry's ``fu``, ``rd_fp``, ``is_rvc`` and ``insn`` in the dispatch cycle.

Read timing. The RAM read is registered, so the rows of the next window are
addressed in the commit cycle: for bank ``b`` the window holds exactly one
entry, at window slot ``jb = (b - head) mod W``; if that slot retires in this
cycle the bank reads its next row (``row + 1``, wrapping at R), otherwise the
same row again. The read address is therefore a 2:1 multiplexer on one retire
bit, with both rows registered. Every bank is read every cycle.

Read during write. ``wh_ram_1r1w`` returns the old word for an address written
in the same cycle. When a bank's write address equals its read address (the
ROB is nearly empty and the window reaches the entries being dispatched), the
write data is registered and selected in the next cycle instead of the RAM
output. So an entry written at DS in cycle d is in the window in d+1 and can
retire in d+1 if it is complete at dispatch.

Dynamic flags
~~~~~~~~~~~~~

Per entry, in flops (reset to 0): ``done`` (executed; set at dispatch from
``complete``, from ``fu = FU_SYS`` or from an early exception), ``exc``
(exception reported at completion), ``exc_code`` (5 bits), ``ov`` (ordering
violation), ``fflags`` (5 bits, the FP exception flags NV, DZ, OF, UF, NX
reported at completion). Dispatch writes the flags of the entries it allocates
(``fflags`` to 0); completions set them. The flags cannot be a RAM: every
completion source and every dispatch slot writes them in the same cycle. The
1,664 flag flops of vision-host stay flops: they are written by many ports in
one cycle, so no RAM macro can hold them. A window slot's flags come from its bank's registered row through a
R:1 multiplexer and the W:1 slot rotation, both from registers.

Trap value
~~~~~~~~~~

Only one 64-bit ``tval`` register is kept, for the oldest instruction whose
completion reported an exception with a value (module ``wh_rob_tval``). The
load, store and head-access sources are the only ones that carry a trap value
(misaligned, page-fault and access-fault codes); an exception from lane 0 or 1,
the branch unit or the multiplier/divider can only be an illegal instruction
(CSR access rules, ``sfence.vma``), whose value is the instruction bits that the
ROB holds. Capture is pipelined: in the completion cycle w the three records
with ``exc_valid`` are registered; in w+1 the oldest of them (age = distance
from the head) replaces the held value when no value is held or it is older
than the held one. Records and the held value are dropped when a branch kill
removes their entry, and all are dropped by a flush. A trap that uses the
register is taken in X1 no earlier than w+2, when the value is in place.

Pointers
~~~~~~~~

``head`` and ``tail`` are ``rob_ptr_t`` (index and wrap bit); ``count`` (entries
held) and ``free`` (N - count) are registers, updated in parallel:

* normal cycle: ``tail += nalloc``, ``head += nret``, ``count += nalloc -
  nret``, ``free += nret - nalloc``;
* branch kill (cycle r+1): ``tail = kill + 1`` (the kill's wrap bit is the
  head's if ``kill.rob_idx >= head.idx``, else the inverse), ``count = (kill -
  head) + 1 - nret``, the group dispatched in that cycle is dropped;
* flush cycle: ``head = tail = 0``, ``count = 0``, bank rows 0.

``head + k`` for k = 0..W is formed from the head register at the start of the
cycle and selected by the retire count, so no adder follows the retire logic.

Allocation (DS)
---------------

In a cycle in which the ROB is running (no event pending, no flush), no branch
kill is applied and ``alloc.valid[s]`` is set, slot s is written into entry
``tail + s``: its static fields into bank ``(tail + s) mod W`` (the W:1
rotation selects, for each bank, the slot that maps to it), its flags as above.
``nalloc`` is the number of valid slots (they are packed). Dispatch never
writes more than ``free_count``; a write beyond it is a checker error.

Completion
----------

Sources of ``wh_complete_if`` (index in the ROB's source list): ``alu0`` (0),
``alu1`` (1), ``bru`` (2), ``mdu`` (3), ``load`` (4), ``store`` (5),
``lsu_head`` (6), ``fp0`` (7: port P6, the FMA pipe 0, FMISC and FCVT; a pair's
head and tail complete in turn, each as its own entry), ``fp1`` (8: port P7, the
FMA pipe 1, FMV.F.X and FCVT from integer), ``fdiv`` (9: divide and square
root). A completion of entry ``rob_idx`` in cycle w sets, at the end of w:

* ``done``, unless ``is_io`` is set on a source other than ``lsu_head`` and
  ``exc_valid`` is clear: such a record says that the access goes to the I/O
  region and is performed at the head; ``done`` is then set by the later
  ``lsu_head`` completion;
* ``exc`` and ``exc_code`` when ``exc_valid``;
* ``ov`` when ``order_violation``;
* for the FP sources 7 to 9 only: ``fflags`` \|= ``complete_t.fflags`` (an OR
  rather than a multiplexer; an FP operation completes once). The other
  sources' ``fflags`` are not read (they are 0, which ``wh_rob_chk`` asserts).

FP operations raise no exception in execution (every illegal FP encoding, and
every F or D instruction while ``mstatus.FS`` is Off, is an early exception from
decode): ``wh_rob_chk`` asserts that the FP sources never report
``exc_valid``. FP loads and stores complete on ``load`` and ``store`` like
integer ones.

An ordering-violation record for a load can come after the load's own
completion; it must arrive no later than the completion of the store that
found the violation, which is older than the load, so the load cannot have
retired. Completions need not be in order and have no back-pressure. The
register write of a completed instruction must happen no later than the cycle
after its completion (the trace read-back relies on it, see `Commit trace`_).

Commit (CM)
-----------

Window
~~~~~~

Window slot j (0 <= j < W) is entry ``head + j``; it is occupied when
``j < count``. For each slot the commit logic sees its static fields (bank
output, bypass, rotation), its flags, and:

* ``exc_j = exc.valid | exc`` (early or execution exception);
* ``ser_j = serialize | fu = FU_SYS | fu = FU_CSR``.

Retire rule
~~~~~~~~~~~

Slot j retires (``ret_j``) in a cycle in which the ROB is running when:

* slot 0: occupied, ``done``, no exception, not ``ov``, no asynchronous event
  is taken at the head (see below), and either not serializing, or a
  serializing instruction whose condition of the table in `Events at commit`_
  holds;
* slot j > 0: ``ret_(j-1)``, occupied, ``done``, no exception, not ``ov``, not
  serializing, slot 0 not serializing, and not single-stepping.

So the retire logic is a W-slot prefix of "complete, no exception, not
serializing" with slot 0 qualified by the head events; no search over the N
entries exists. ``nret`` is the number of retiring slots. Exceptions,
ordering violations and serializing instructions are handled only at slot 0:
an instruction that stops the prefix at slot j > 0 becomes the head in the
next cycle. Each instruction of a pair is its own entry and retires as itself.

Commit slots
~~~~~~~~~~~~

``commit.slot[j]`` is driven combinationally in the commit cycle: ``valid =
ret_j``, ``rob_idx`` = entry, and ``rd``, ``rd_valid``, ``rd_fp``, ``pdst``,
``stale_pdst``, ``is_load``, ``is_store``, ``lq_idx``, ``sq_idx``, ``ftq_idx``
from the static fields. Rename frees ``stale_pdst`` into the free list of the
class that ``rd_fp`` names and writes the committed map of that class; the LSU
frees loads and marks stores committed. An FP ``rd`` always has ``rd_valid``
(f0 is an ordinary register); ``wh_rob_chk`` asserts it for every retired
slot. ``commit.head`` is the
head register; ``head_valid`` is high when the ROB holds an entry, is running
and is not waiting to take a single-step debug entry.

FP state at commit
~~~~~~~~~~~~~~~~~~

In the commit cycle c the ROB drives, combinationally from the retire mask:

* ``trap.fflags_accrue`` = OR over the retiring slots j (``ret_j``) of the
  entry's ``fflags`` flag;
* ``trap.fp_dirty`` = OR over the retiring slots of the entry's ``fp_dirty``
  (set by decode for every F and D instruction except FSW, FSD, FMV.X.W,
  FMV.X.D and FCLASS).

The CSR unit ORs ``fflags_accrue`` into ``fflags`` and sets ``mstatus.FS`` to
Dirty when ``fp_dirty``, both at the end of c. Only retiring instructions count:
an instruction that takes an exception or a trigger at the head, that is removed
by a branch kill or by a flush, or that is behind the retire prefix contributes
nothing in that cycle (it contributes in the cycle in which it retires, if it
does). Ordering with CSR instructions: a CSR instruction is serializing and is
performed at the head, so every older instruction has retired in an earlier
cycle, and its flags are in ``fflags``, before lane 0 sends the access (which
the CSR unit reads one cycle after the request); no younger instruction retires before the
CSR instruction, so a ``csrw`` of ``fflags`` or ``fcsr`` is never followed by
the flags of an older instruction. In the cycle of a CSR response nothing
retires (the head is the CSR instruction, not yet done); ``wh_csr_chk``
asserts that no accrual comes in that cycle, and the CSR unit applies a CSR
write after an accrual of the same cycle in any case.

Timing: the per-slot ``fflags`` and ``fp_dirty`` leave the window multiplexers
in parallel with the retire conditions; after the W-slot prefix there is one AND
per slot and a W-input OR, then the OR into the ``fflags`` register of the CSR
unit (see `Timing`_).

FTQ
~~~

In the commit cycle ``ftq.rd_idx[j]`` is slot j's ``ftq_idx`` (from the bank
registers) and ``rd_block_pc[j]`` is registered; the PC of slot j is
``{block_pc[63:4], ftq_offset, 0}`` (the block base has bits 3:0 clear, so no
adder). ``ftq_release`` is registered: when ``nret > 0`` it is set in the next
cycle with ``ftq_release_idx`` = FTQ index of the last retired slot, so the FTQ
frees the entries older than the last retired instruction's block and keeps
that block, which later instructions of the same block may still need. The
index is therefore the oldest entry still needed or the one before it: when
the last retired instruction ended its block, that block is kept one commit
longer than necessary.

Events at commit
----------------

Events are taken only at slot 0 (before the head, or after a serializing head
that retires). At most one event a cycle; the cycle that takes it is the
commit cycle c, and the ROB then stops retiring until the flush.

Interruptible head
~~~~~~~~~~~~~~~~~~

An interrupt or a halt request is taken before the head only when the head
cannot have started an access with side effects: it is not a ``FU_CSR``,
``FU_AMO``, ``FU_LOAD`` or ``FU_STORE`` head that has been published for
execution (``head_valid`` high for it), it is not a ``wfi``, and it is not a
``fence.i`` that has raised ``dcache_clean_req``. A published load or store at
the head therefore retires (or traps) first; an I/O load waits for its data.

CSR accesses, AMOs and I/O loads and stores are performed when their unit sees
them at the published head, so such a head stops being interruptible once
``head_valid`` has been high for it (the ROB records that in a flag, cleared
when the head retires or at a flush). An interrupt must not wait behind them
indefinitely: the privileged architecture requires that an interrupt enabled
by a CSR write is taken before the next instruction, which may itself be a CSR
access, and a stream of loads or stores would otherwise never leave an
interruptible head. While ``irq_pending`` or ``debug_req`` is high, a new head
of these kinds is withheld in its first cycle (``head_valid`` low) and the
event is taken before it in the same cycle; a cacheable load or store has not
changed anything yet and is executed again after the handler.
A single-step entry is taken before any head: while it is due, ``head_valid``
is low, so no head-only operation starts.

Head cases
~~~~~~~~~~

In priority order, for an occupied slot 0 in a running cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 34 36

   * - Condition
     - Event (cycle c)
     - Retired in c
   * - single step due (``debug_step`` and one instruction stepped)
     - debug entry, cause step, ``dpc`` = head PC
     - none
   * - ``debug_req`` and head interruptible
     - debug entry, cause halt request, ``dpc`` = head PC
     - none
   * - ``irq_pending`` and head interruptible
     - interrupt ``irq_cause``, ``epc`` = head PC
     - none
   * - ``done`` and exception (early or from completion)
     - trap, cause and ``tval`` per `Trap values`_; an early breakpoint or
       ecall code is handled as ``ebreak`` or ``ecall`` below
     - none
   * - ``done`` and ``ov``
     - refetch flush at the head PC (no trap)
     - none
   * - ``ecall``
     - trap, cause 8 + privilege (8, 9, 11), ``tval`` 0
     - none
   * - ``ebreak``
     - debug entry, cause ebreak, ``dpc`` = its PC, when ``ebreak_debug``;
       else trap, breakpoint, ``tval`` = PC
     - none
   * - ``mret`` / ``sret`` / ``dret``
     - legal: xRET event; illegal: trap, illegal instruction, ``tval`` = bits
     - legal: the xRET
   * - ``wfi``
     - illegal: trap as above; legal: waits (``wfi_wait``) until
       ``wfi_wakeup``, debug mode or single step, then retires
     - the ``wfi``
   * - ``fence``
     - waits until ``sq_empty``, retires, refetch at PC + 4
     - the ``fence``
   * - ``fence.i``
     - waits until ``sq_empty``, raises ``dcache_clean_req`` until
       ``dcache_clean_done``, retires, refetch at PC + 4 with ``fence_i``
     - the ``fence.i``
   * - ``fu = FU_CSR`` or ``serialize`` (``done``, no exception)
     - retires, refetch at the next PC
     - the instruction
   * - otherwise
     - none: the retire prefix
     - 0 to W

Legality: ``mret`` needs privilege M; ``sret`` privilege M, or S with TSR = 0;
``dret`` debug mode; ``wfi`` debug mode, privilege M, or S with TW = 0 (TW makes
``wfi`` illegal at once: the time limit is 0). Illegal forms raise
an illegal-instruction exception with ``tval`` = the instruction bits.

After a serializing head retires (the next PC is the head PC + 2 for RVC,
else + 4), the event replaces the plain refetch in this order: an xRET event
for ``mret``/``sret``/``dret``; a debug entry with cause step when
single-stepping (except ``fence.i``, whose refetch with ``fence_i`` is kept and
the step entry is taken before the next head); for a ``wfi`` only, a debug
entry with cause halt request if ``debug_req``, else an interrupt if
``irq_pending`` (``epc`` = PC + 4, as the privileged architecture requires for
an interrupt that ends a ``wfi``). After a CSR instruction the interrupt is not
taken at this boundary: its write may have changed the enables, which the
registered ``irq_pending`` shows only two cycles later; the interrupt is taken
at the first head after the refetch instead.

Single step. ``debug_step`` (``dcsr.step`` outside debug mode) limits
retirement to slot 0. When an instruction retires or traps (an exception, an
``ecall``, an illegal xRET) or an xRET or a ``fence.i`` refetch is taken, a
*stepped* flag is set; with it set, the next occupied head takes the step
debug entry with ``dpc`` = its PC (the handler's first instruction after a
trap). Any debug entry clears the flag. No interrupt is taken while stepping
(the CSR unit holds ``irq_pending`` low), as ``dcsr.stepie`` = 0 requires.

Trap values
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Source of the exception
     - ``tval``
   * - Early: instruction access fault, instruction page fault
     - head PC, or PC + 2 with ``second_parcel``
   * - Early or completion: illegal instruction; illegal xRET or ``wfi``
     - instruction bits (an RVC parcel zero-extended, as held in ``insn``)
   * - Early: other codes (breakpoint from decode)
     - PC for breakpoint, 0 for ecall
   * - Completion: any other code
     - the ``tval`` register

An early exception wins over a completion exception of the same entry (such an
entry never executes).

Event pipeline
~~~~~~~~~~~~~~

::

    cycle     c (CM)              c+1 (X1)                    c+2 (F)
    ROB       retire prefix,      trap_if event from          flush.valid,
              event chosen,       registers; target_pc from   pointers cleared
              registered          the CSR unit registered     at the end
    CSR                           trap CSRs, privilege,
                                  debug mode written at end
    trace     slots registered    PRF read-back, record       record on the port
                                  registered

In X1 the ROB drives from its event registers: ``trap_valid``,
``trap_interrupt``, ``trap_cause``, ``trap_tval``, ``trap_epc`` (exceptions and
interrupts); ``xret_valid``, ``xret_op``; ``debug_entry``, ``debug_cause``,
``debug_pc``. ``trap_epc``/``debug_pc`` is the head PC or the next PC (one
64-bit incrementer by 2 or 4, also used for PC + 2 of a second-parcel fault).
The CSR unit answers combinationally with ``target_pc`` and ``target_priv`` and
updates its state at the end of X1. The ROB registers the flush at the end of
X1:

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Event
     - ``flush.kind``
     - ``flush.pc``
   * - exception, interrupt
     - ``FLUSH_TRAP``
     - ``target_pc`` (trap vector; ``DM_EXCEPTION_ADDR`` in debug mode)
   * - debug entry
     - ``FLUSH_DEBUG``
     - ``target_pc`` (``DM_HALT_ADDR``)
   * - xRET
     - ``FLUSH_XRET``
     - ``target_pc`` (``mepc``, ``sepc`` or ``dpc``)
   * - serializing instruction, ordering violation
     - ``FLUSH_REFETCH``
     - next PC, or the load's PC (``fence_i`` set for ``fence.i``)

The flush is valid in c+2, from registers, with every unit dropping its
in-flight state in that cycle. Compared with the architecture chapter's
statement that the flush follows the commit cycle, the trap is applied one
cycle later (X1), so that the flush PC comes from a register and the trap
vector, delegation and vectored-mode addition are not chained with the retire
logic; between c and c+2 nothing retires, no dispatch is accepted
(``free_count`` = 0) and ``head_valid`` is low, so the committed map and the
committed stores seen by the other units are those of cycle c. Branch kills
and completions in X1 and F are ignored (except the flags, which are
rewritten at allocation). After a ``fence.i`` flush, ``free_count`` stays 0
until ``icache_inval_done`` has been seen (the front end also waits for it).

``fence.i`` and the D-cache. Before a ``fence.i`` retires, the D-cache must
have written back every dirty line, so that the refetched instructions read
memory that holds the stores. ``dcache_clean_req`` (level, from a register) is
raised when the ``fence.i`` is the head, is ``done`` and ``sq_empty`` is seen;
it stays high until the ``dcache_clean_done`` pulse, after which the
``fence.i`` retires.

Branch kill
-----------

``branch.kill`` valid in cycle r+1 (the branch completes on ``bru`` or
``alu0`` in that cycle): the tail moves to the entry after ``kill.rob_idx``,
the allocation of that cycle is dropped, and the ``tval`` records of removed
entries are dropped. The killed branch itself is in the ROB and not retired
(its ``done`` is set at the end of r+1, so it retires in r+2 at the earliest,
when the younger entries are already gone). No entry is cleared: entries
beyond the tail are not read, and their flags are rewritten at allocation.

Commit trace
------------

The record of commit cycle c is on ``wh_trace_if`` in c+2, every field from
registers:

* end of c: for each retired slot, ``insn``, ``rd``, ``rd_valid``, ``rd_fp``,
  ``pdst``, ``ftq_offset`` and the FTQ block PC; the retire count; the
  privilege (``trap.priv``, M in debug mode);
* X1 (c+1): ``prf.rd_preg[j]`` = registered ``pdst``, ``prf.rd_fp[j]`` =
  registered ``rd_fp`` (execute reads the FP register file for that port);
  ``rd_data[j]`` = ``prf.rd_data[j]`` when ``rd_valid`` (else 0); ``rd_fp[j]``
  = ``rd_valid`` and ``rd_fp`` of a retired slot (else 0); ``pc[j]`` formed
  without adder; the trap record of the event of c (if it is an exception, an
  interrupt or a debug entry); all registered at the end of X1.

With ``rd_fp`` set, ``rd_data`` is the 64 bits of the FP register (a binary32
result NaN-boxed, as the FP units and the LSU write it); the top-level port
``trace_rd_fp`` carries the bit beside ``trace_rd_valid``.

Write data. The trace value is read back from the physical register file
through ``wh_prf_read_if`` (W combinational read ports of each file, addressed
and selected from registers). It is safe: the instruction completed no later than c-1 and its
register was written no later than c, so the value is in the register file in
c+1; the register cannot have been reallocated, because it becomes free only
when a later writer of the same ``rd`` retires (cycle c at the earliest) and a
register freed in c is renamed, issued and written much later than c+1. The
alternative, capturing results at completion, would need a 64-bit field in
each of the ten completion records and 64 bits per ROB entry with ten write
ports. The same holds for the FP file: an FP register is freed by the
retirement of a later writer of the same FP ``rd``.

Trap record fields: ``trap_valid`` for exceptions, interrupts and debug
entries (including an exception or ``ebreak`` in debug mode); ``trap_interrupt``;
``trap_debug`` for debug entry and for any trap taken in debug mode;
``trap_cause`` = {interrupt, 58 zeros, code} for traps, the ``dcsr.cause``
code of the entry for debug entry and for ``ebreak`` in debug mode (1 for
``ebreak``, also when ``dcsr`` is not written); ``trap_tval`` (0 for
interrupts and debug entry); ``trap_epc``; ``trap_priv`` = ``target_priv`` (3
for debug-module code). Refetch flushes and xRETs produce no trap record.

Performance events of the ROB
-----------------------------

``perf_rob_t``, registered one cycle after the commit cycle (or after X1 for
the trap events): ``insn_committed`` (``nret``), ``fp_committed`` (below),
``pairs_committed`` (retired pair tails, 0..2), ``loads_committed``,
``stores_committed``, ``exception``
(exception trap taken in X1), ``interrupt`` (interrupt taken in X1), ``flush``
(flush cycle, every kind), ``order_violation_flush``, and the fields of the
top-down accounting (registers chapter, "Top-down slots"):

* ``dispatched``: entries written at DS in the cycle (``nalloc``);
* ``removed``: entries removed without retiring: ``count - kill_dist`` in the
  cycle a kill is applied (the group dispatched in that cycle is not written
  and not counted), ``count`` in the flush cycle;
* ``recovery``: the ROB refuses dispatch in the cycle (``alloc_ok`` low: trap
  stage, flush cycle, kill, wait for the I-cache invalidation of a
  ``fence.i``), or such a cycle came before with no dispatch since; a register
  ``recovery_q`` holds "recovery and nothing dispatched";
* ``head_mem_wait``: the ROB holds an entry and slot 0 is a load or store
  (LR, SC and AMOs included) whose ``done`` is not set.

``fp_committed`` (0..W a cycle) counts the retiring slots whose entry is an F
or D instruction, which is exactly one of:

* ``fu`` is ``FU_FMA``, ``FU_FDIV``, ``FU_FMISC`` or ``FU_FCVT`` (every FP
  arithmetic, sign-injection, min/max, compare, classify, move and conversion
  instruction, whether its ``rd`` is an FP or an integer register);
* ``fu`` is ``FU_LOAD`` with ``rd_fp`` set (FLW, FLD, C.FLD, C.FLDSP);
* ``fu`` is ``FU_STORE`` and the instruction is encoded as an FP store: a 32-bit
  instruction with opcode STORE-FP (0100111: FSW, FSD), or an RVC parcel with
  funct3 = 101 in quadrant 0 or 2 (C.FSD, C.FSDSP).

CSR instructions on ``fflags``, ``frm`` and ``fcsr`` are Zicsr instructions and
are not counted. A retired pair counts each of its two instructions. The
store's encoding is read from ``insn`` (the ROB holds an RVC parcel
zero-extended) because its entry names no FP register; the bit is formed at
dispatch and stored (``fp_insn``), so the count adds no logic to the commit
path beyond a W-input adder.

So that the identity of the registers chapter holds exactly, every instruction
written at DS leaves the ROB once, either in ``insn_committed`` or in
``removed``, and the record of a cycle describes that one cycle.

Trap and CSR unit
-----------------

Modules: ``wh_csr`` (top: state registers of privilege and debug, status
outputs, glue), ``wh_csr_file`` (the CSR registers, their write legalization
and the read multiplexer), ``wh_csr_access`` (the CSR instruction pipeline,
legality, ``sfence.vma``, counter port), ``wh_csr_trap`` (trap entry, xRET and
debug entry: targets and state updates), ``wh_csr_irq`` (interrupt selection).

Plain ports of ``wh_csr``: ``hart_id`` (64), ``core_mtime`` (64, the
synchronized ``mtime``), ``irq_m_ext``, ``irq_s_ext``, ``irq_m_timer``,
``irq_m_soft`` and ``debug_req`` (synchronized at the top), ``bus_err_valid``,
``bus_err_refill`` (cause: 1 refill for committed stores, 0 write-back) and
``bus_err_line`` (``line_addr_t``), outputs ``debug_mode`` and
``debug_halted``. Parameters ``CFG``, ``DM_HALT_ADDR``, ``DM_EXCEPTION_ADDR``.

CSR access pipeline
~~~~~~~~~~~~~~~~~~~

Lane 0 raises ``access.req_valid`` in its EX cycle t. The CSR unit registers
the request at the end of t (no logic on the request path, whose operand comes
from the bypass late in t). In t+1 it decodes the registered address, checks
the access, forms the old value and the new value, and answers combinationally:
``resp_valid``, ``resp_rdata`` (old value; 0 when illegal), ``resp_illegal``. A
legal write updates the register at the end of t+1. Requests never overlap (a
CSR instruction is at the head and serializing); ``sfence.vma`` is the only
access whose response can be later (below).

Access checks, in t+1, any of which makes the access illegal with no state
change:

* the address is not implemented (table below);
* the privilege is below address bits 9:8 (debug mode runs at M);
* ``req_write`` and address bits 11:10 = 11;
* a debug CSR (0x7B0 to 0x7B3) outside debug mode;
* ``satp`` in S-mode with ``mstatus.TVM`` = 1;
* a counter 0xC00 to 0xC1F in S-mode with its ``mcounteren`` bit 0, or in
  U-mode with its ``mcounteren`` or ``scounteren`` bit 0 (bits 11 to 31 of both
  are 0, so ``hpmcounter11`` to ``hpmcounter31`` are illegal below M);
* ``fflags``, ``frm`` or ``fcsr`` (0x001 to 0x003) while ``mstatus.FS`` is Off,
  read or write, in every mode including debug mode.

``req_write`` is the only write indication the unit uses (lane 0 clears it for
``csrrs``/``csrrc`` with ``rs1`` = ``x0`` and the immediate forms with a zero
immediate). New value: ``csrrw`` = operand, ``csrrs`` = old OR operand,
``csrrc`` = old AND NOT operand, then legalized per register. For ``mip`` and
``sip`` the old value used by ``csrrs``/``csrrc`` holds the software SEIP bit
only; the value returned holds SEIP OR ``irq_s_ext``.

Implemented addresses (the registers chapter gives the fields):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Addresses
     - Held in
   * - 0x001 to 0x003
     - ``wh_csr_file`` (``fflags``, ``frm``; ``fcsr`` is a view of both)
   * - 0x100, 0x104, 0x105, 0x106, 0x10A, 0x140 to 0x144, 0x180
     - ``wh_csr_file`` (``sstatus``, ``sie``, ``sip`` are views of the M
       registers; ``senvcfg`` reads 0)
   * - 0x300 to 0x306, 0x30A, 0x340 to 0x344
     - ``wh_csr_file`` (``menvcfg`` reads 0, ``misa`` ignores writes)
   * - 0x3A0, 0x3A2, ..., 0x3AE; 0x3B0 to 0x3EF
     - read 0, writes ignored (no PMP entries)
   * - 0x7B0 to 0x7B3, 0x7C0, 0x7C1
     - ``wh_csr_file`` (debug, ``mwhctl``, ``mwhbuserr``)
   * - 0xF11 to 0xF15
     - ``wh_csr_file`` (read-only; ``mhartid`` = ``hart_id``)
   * - 0xC01
     - ``core_mtime``
   * - 0x320, 0x323 to 0x33F, 0xB00, 0xB02 to 0xB1F, 0xC00, 0xC02 to 0xC1F
     - ``wh_pmu`` through ``wh_pmu_csr_if``

The unit decodes existence for the counter addresses itself; ``pmu.rd_hit``
selects the data (the checker asserts that both agree). ``pmu.rd_addr`` is the
registered address; ``pmu.wr_valid`` is raised in t+1 for a legal write to a
PMU address with the new value.

Write legalization (write masks of the registers chapter): ``mstatus``
0x7E79AA with MPP = 2 leaving MPP unchanged and FS taking any of its four
values; ``sstatus`` 0xC6122 (FS included); ``fflags`` bits 4:0, ``frm`` bits 2:0
(every value is kept; the reserved rounding modes 5 to 7 make a DYN instruction
illegal at decode), ``fcsr`` bits 7:0 (``frm`` = bits 7:5, ``fflags`` = bits
4:0), each of the three setting FS to Dirty; ``mie``
0x1_0AAA; ``mip`` 0x222; ``sie`` and ``sip`` only the bits set in ``mideleg``
(``sip`` writes SSIP only); ``medeleg`` 0xB3FF; ``mideleg`` 0x222; ``mtvec``,
``stvec`` bit 1 forced to 0; ``mepc``, ``sepc``, ``dpc`` bit 0 forced to 0;
``mcause``, ``scause`` bits 63 and 4:0; ``mcounteren``, ``scounteren`` 0x7FF;
``satp`` MODE 0 or 8 written with ASID and PPN bits 27:0, any other MODE
leaves the register unchanged; ``dcsr`` ebreakm, ebreaks, ebreaku, stopcount,
step and prv (prv = 2 leaves prv unchanged); ``mwhctl`` bits 4:0;
``mwhbuserr`` a write with bit 0 = 0 clears it, other writes change nothing.

FP accrual. In every cycle ``wh_csr_file`` ORs ``trap.fflags_accrue`` into
``fflags`` and, when ``trap.fp_dirty`` is set, sets FS to Dirty (see `FP state
at commit`_); a CSR write of the same cycle is applied after it and wins (it
never comes in the same cycle: ``wh_csr_chk`` asserts it). SD is not stored: it
reads FS = Dirty (VS and XS are 0).

``sfence.vma`` (``req_op = CSR_OP_SFENCE_VMA``): illegal in U-mode and in
S-mode with TVM. Legal: ``sfence.valid`` pulses in t+1 with ``vaddr`` =
``req_wdata``, ``asid`` = ``sfence_asid[15:0]`` and the two valid flags; the
response (``resp_rdata`` = 0) is given in the first cycle from t+2 on in which
``sfence.busy`` is low. The MMU raises ``busy`` no later than the cycle after
``valid`` unless it finished in the ``valid`` cycle.

Trap, xRET and debug entry
~~~~~~~~~~~~~~~~~~~~~~~~~~

Combinational in X1 from the ROB's event signals and the state registers; the
state is written at the end of X1.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Event
     - State change
     - ``target_pc``, ``target_priv``
   * - trap in debug mode
     - none
     - ``DM_EXCEPTION_ADDR``, M
   * - trap delegated (privilege below M and ``medeleg``/``mideleg`` bit of
       the cause)
     - ``sepc``, ``scause``, ``stval``; SPIE = SIE, SIE = 0, SPP = privilege;
       privilege S
     - ``stvec`` base, + 4 x cause for an interrupt in vectored mode; S
   * - trap to M
     - ``mepc``, ``mcause``, ``mtval``; MPIE = MIE, MIE = 0, MPP =
       privilege; privilege M
     - ``mtvec`` base, + 4 x cause for an interrupt in vectored mode; M
   * - debug entry in debug mode (``ebreak``)
     - none
     - ``DM_HALT_ADDR``, M
   * - debug entry
     - ``dpc`` = ``debug_pc``, ``dcsr.cause``, ``dcsr.prv`` = privilege;
       privilege M; debug mode
     - ``DM_HALT_ADDR``, M
   * - ``mret``
     - privilege = MPP, MIE = MPIE, MPIE = 1, MPP = U, MPRV = 0 if MPP is not
       M
     - ``mepc``, MPP
   * - ``sret``
     - privilege = SPP, SIE = SPIE, SPIE = 1, SPP = U, MPRV = 0
     - ``sepc``, SPP
   * - ``dret``
     - privilege = ``dcsr.prv``, MPRV = 0 if it is not M; debug mode ends
     - ``dpc``, ``dcsr.prv``

The vectored target is the base plus 4 x cause, one adder of the 5-bit cause
into bits 63:2 (the base needs no alignment beyond 4 bytes).

Interrupt selection
~~~~~~~~~~~~~~~~~~~

``mip`` = {16: ``mwhbuserr.VALID``, 11: ``irq_m_ext``, 9: software SEIP OR
``irq_s_ext``, 7: ``irq_m_timer``, 5: STIP, 3: ``irq_m_soft``, 1: SSIP}.
Pending-and-enabled = ``mip`` AND ``mie``. A non-delegated one is takeable below
M or in M with MIE; a delegated one (``mideleg``) in U, or in S with SIE.
None is takeable in debug mode or while single-stepping. The highest takeable,
in the order MBEI, MEI, MSI, MTI, SEI, SSI, STI with every M interrupt before
every S interrupt, is registered as ``irq_pending``/``irq_cause`` every cycle: the
ROB sees a change of an interrupt input in the next cycle, and a change of the
CSR state written at the end of cycle w from w+2 (the ROB's event pipeline
covers this lag for every change made by the core itself, see `Events at
commit`_). ``wfi_wakeup`` is registered: any bit of ``mip`` AND
``mie``, or ``debug_req``.

Other outputs to the ROB, combinational from state registers: ``priv``,
``debug_mode``, ``debug_req`` (``debug_req`` input and not in debug mode),
``debug_step`` (``dcsr.step`` and not in debug mode), ``tsr``, ``tw``,
``ebreak_debug`` (debug mode, or ``dcsr.ebreakm``/``ebreaks``/``ebreaku`` of the
current privilege).

Debug status: ``debug_mode`` is the state register (set at the end of the
entry's X1, so high from the flush cycle, two cycles after the commit cycle
that took the entry; cleared at the end of the ``dret``'s X1, so low from the
second cycle after the ``dret`` retired). The integration chapter says that
``debug_mode`` is 1 from the cycle in which debug entry is taken; here that is
the flush cycle of the entry. ``debug_halted`` is set in the first cycle after the entry's flush in
which ``trap.sq_empty`` is high (the flush dropped every instruction in flight;
committed stores have drained; no uncached access is outstanding because none
is interrupted), and cleared with debug mode.

Status outputs (``wh_csr_status_if``), from registers: ``priv``, ``ld_st_priv``
(MPP when MPRV, else the privilege), ``sum``, ``mxr``, ``satp``, ``mwhctl``,
``trig``, ``fs`` (``mstatus.FS``) and ``frm``. Decode uses ``fs`` and ``frm`` for
instructions decoded after them; a CSR write of either flushes after it
retires, so no instruction in flight was decoded with the old value.

Bus-error record: ``bus_err_valid`` records {VALID, CAUSE, LINE} when VALID is
clear, else sets OVERFLOW. A clearing write in the same cycle is applied first,
so the new error is then recorded.

Counter stop: ``pmu.stop_count`` = debug mode and ``dcsr.stopcount``.

Performance monitor
-------------------

Modules: ``wh_pmu`` (registers of the inputs, event table, control registers,
counters, CSR read decode), ``wh_pmu_counter`` (one 64-bit counter),
``wh_pmu_topdown`` (top-down classes of one cycle) and ``wh_pmu_restart``
(misprediction restarts). Ports: ``wh_perf_if.pmu``, ``wh_pmu_csr_if.pmu``,
``wh_branch_if.sink`` (the kill), ``wh_issue_if.mon`` (valid and ROB index of
the six issue ports, RF stage) and ``wh_commit_if.sink`` (ROB head, retired
slots).

Input registers. Every cycle ``wh_pmu`` registers every ``wh_perf_if`` record,
the counting privilege ``csr.count_priv`` (the privilege, M in debug mode),
``csr.stop_count``, the kill, the issue ports' valid bits and ROB indices, the ROB head index and the
retire count. Events of cycle e are therefore counted at the end of e+1 (e+2
for the units that register their records, which all do except the front
end's fetch bubble, I-cache and BTB fields and the LSU's ordering-violation
field). The privilege and ``stop_count`` are registered with the records, so
an event is filtered by the state of the cycle after it; see the registers
chapter for why that is the state the retiring instruction executed in (a
``dret`` retires in debug mode and is not counted with ``dcsr.stopcount`` set;
an instruction stepped out of debug mode is counted, also when its step entry
follows it in its commit cycle).

Counters (``wh_pmu_counter``, 64 bits): ``mcycle`` adds 1 a cycle;
``minstret`` adds ``insn_committed``; ``mhpmcounter3..10`` add the count of
the event their ``mhpmevent`` selects. A counter does not count while its
``mcountinhibit`` bit is set or while ``stop_count`` is high (``mcycle``: the
live value; ``minstret`` and the ``mhpmcounter``\ s: the value registered with
the records); an ``mhpmcounter`` also not while the registered privilege is M
with MINH, S with SINH or U with UINH. A CSR write sets the value and wins
over the increment of that cycle. After a write to ``minstret``, or to an
``mhpmcounter`` selecting event 2 or 81 (retired instructions, retiring
slots), that counter's next nonzero retire count is reduced by one: the
writing instruction is serializing and retires alone after the write, so that
count is its own retirement, which the registers chapter says is not
counted. After a write to an ``mhpmcounter`` selecting event 67 (flushes at
commit), that counter does not count the next flush record, which is the
writer's own flush after its retirement (a flag per counter, set by the
write, cleared by the next flush record). Each counter adds a 16-bit count to a
64-bit value: the low 16 bits are added, and the carry selects between the
upper 48 bits and the upper bits plus one, which is formed from the register
in parallel. The counter flags an overflow when that carry leaves bit 63
(the upper bits all ones); a write is never an overflow.

Overflow (Sscofpmf). An overflow of ``mhpmcounterN`` sets ``mhpmeventN.OF``
(after a CSR write of the same cycle); when OF was 0 the monitor raises
``ovf_irq`` in the next cycle (a register), and the CSR unit sets
``mip.LCOFIP`` at the end of that cycle (after a software write of the same
cycle). ``mhpmeventN`` holds OF, MINH, SINH, UINH and the 8-bit event number
(write mask 0xF000_0000_0000_00FF). ``scountovf`` (0xDA0) is decoded here
(bit N = OF of counter N); the CSR unit masks it with ``mcounteren`` for an
S-mode read.

``wh_pmu_csr_if``: ``rd_addr`` decoded combinationally (``rd_hit``,
``rd_data``) for 0xB00, 0xB02 to 0xB1F, 0xC00, 0xC02 to 0xC1F (0xB0B to 0xB1F
and 0xC0B to 0xC1F read 0), 0x320 (``mcountinhibit``, mask 0x7FD), 0x323 to
0x33F (``mhpmevent3..10``; 0x32B to 0x33F read 0) and 0xDA0 (``scountovf``);
``wr_valid`` writes the addressed register; ``stop_count`` and
``count_priv`` from the CSR unit, ``ovf_irq`` to it.

Top-down slots (``wh_pmu_topdown``, combinational from the registered ROB and
rename records of one cycle, both registered once by their units, so the two
describe the same cycle): ``empty = W - dispatched``; retiring =
``insn_committed``; bad speculation = ``removed`` plus ``empty`` in a
recovery cycle; otherwise ``empty`` goes to back-end bound when any
``dispatch_stall_*`` field of rename is set (memory bound when
``head_mem_wait`` or the LQ or SQ stall is set, else core bound), or to
front-end bound. Slots = W. The classes of a cycle sum to ``empty +
insn_committed + removed``; summed over a run they give W x cycles minus the
entries in the ROB, which the top-level bench checks every cycle.

Misprediction restarts (``wh_pmu_restart``, from the registered kill, issue
ports, ROB head and retire count): a kill starts a restart and records
``older = dist(head, kill.rob_idx) + 1 - nret``, the entries of the ROB older
than the correct path that are still there in the next cycle; every further
cycle subtracts that cycle's retire count (saturating at 0). The restart ends
in the first cycle in which an issue port is valid with ``dist(head,
rob_idx) >= older`` (an instruction younger than the branch, hence dispatched
after the kill; ``dist`` is the distance from the head modulo N, by compare
and subtract), and not in a cycle with a new kill or with the registered
flush; a flush abandons it, a new kill replaces it. The length counter starts
at 1 in the cycle after the kill and saturates at 65,535, so the ended
restart's length is (issue-record cycle) - (kill cycle) = select - resolve. A
demand I-cache miss or an ITLB miss in the registered records of any cycle of
the restart makes it a miss restart. The result (``restart_t``: valid, miss,
cycles) is registered and feeds events 88 to 93.

Event numbers
~~~~~~~~~~~~~

The numbers and their definitions are the registers chapter's table; this
table gives the source of each.

.. list-table::
   :header-rows: 1
   :widths: 8 42 34 16

   * - Event
     - Counts
     - Source field
     - Per cycle
   * - 0
     - nothing
     -
     - 0
   * - 1
     - cycles
     - (every cycle)
     - 1
   * - 2
     - instructions retired
     - ``rob.insn_committed``
     - 4
   * - 3
     - instructions issued
     - ``issue.issued``
     - 7
   * - 4
     - fetch bubbles
     - ``frontend.fetch_bubble``
     - 1
   * - 8
     - pairs formed
     - ``rename.pairs_formed``
     - 3
   * - 9
     - pairs retired (tails)
     - ``rob.pairs_committed``
     - 2
   * - 10 to 15
     - refusals by rule
     - ``decode.refuse_*``
     - 1
   * - 16
     - MOP pointers not confirmed at formation
     - ``rename.pointers_rejected``
     - 5
   * - 17
     - pairs split by the deadlock breaker
     - ``issue.pair_split``
     - 1
   * - 18
     - last-arriving-operand reports
     - ``issue.pair_harmful_feedback``
     - 1
   * - 19
     - MOP pointers found stale by decode
     - ``decode.mpt_pointer_stale``
     - 1
   * - 20 to 23
     - replays by cause
     - ``issue.replay_*``
     - 1
   * - 24
     - issued instructions squashed by load replays
     - ``execute.replay_squashed`` (per issue port in RF: valid and a load of
       its ``ld_spec`` replays; 2 for an ALU port with a pair)
     - 8
   * - 25
     - loads held by the store-set predictor
     - ``lsu.load_wait_store``
     - 1
   * - 28, 29
     - I-cache demand misses, prefetches
     - ``frontend.icache_miss``, ``frontend.icache_prefetch``
     - 1
   * - 30
     - D-cache primary misses
     - ``dcache.dcache_miss``
     - 1
   * - 31
     - D-cache secondary misses
     - ``dcache.secondary_miss`` (P4 load or walker access that finds its line
       held by an MSHR and waits for it; store-drain access that merges into a
       held MSHR)
     - 2
   * - 32 to 34
     - write-backs, MSHR-full cycles, bank conflicts
     - ``dcache.dcache_writeback``, ``dcache.mshr_full_cycle``,
       ``dcache.bank_conflict``
     - 1
   * - 35
     - store-to-load forwards
     - ``lsu.store_forward``
     - 1
   * - 36
     - uncached accesses performed
     - ``lsu.io_access`` (``wh_dcache_head_if`` request accepted with
       ``req_io``)
     - 1
   * - 37
     - ordering violations detected
     - ``lsu.order_violation``
     - 1
   * - 40 to 43
     - TLB misses and walks
     - ``mmu.*``
     - 1
   * - 48, 49
     - branches resolved, mispredicts
     - ``execute.br_resolved``, ``execute.br_mispredict``
     - 1
   * - 50
     - front-end redirects from IF2
     - ``frontend.if2_redirect`` (the aligner's fix: a block delivered as
       fall-through)
     - 1
   * - 51
     - taken transfers found only at resolution
     - ``frontend.btb_miss_taken``
     - 1
   * - 56 to 61
     - dispatch and rename stalls
     - ``rename.dispatch_stall_rob``, ``_iq``, ``_lq``, ``_sq``, ``_preg``,
       ``_checkpoint``
     - 1
   * - 64 to 69
     - commit events, loads and stores retired
     - ``rob.order_violation_flush``, ``exception``, ``interrupt``, ``flush``,
       ``loads_committed``, ``stores_committed``
     - 1, 4
   * - 80 to 85
     - top-down slots
     - ``wh_pmu_topdown``
     - W, N + W
   * - 88 to 93
     - misprediction restarts
     - ``wh_pmu_restart``
     - 1, 65,535

Timing
------

Paths that set the cycle, all starting at flops:

* retire: bank row register -> flag multiplexer (R:1) -> slot rotation (W:1)
  -> per-slot condition -> W-slot prefix -> bank read-address multiplexer and
  the selection of ``head + k``, ``count`` and ``free``; the commit slots'
  valid bits leave the unit at the prefix;
* FTQ: bank output -> ``rd_idx`` -> FTQ read (in the front end) -> block-PC
  register;
* X1: event registers -> 64-bit incrementer -> ``trap_epc`` -> CSR unit
  delegation and target multiplexer (with the vectored adder on the cause) ->
  flush PC register and CSR registers;
* FP accrual: the retire prefix -> AND with each slot's ``fflags`` and
  ``fp_dirty`` -> W-input OR -> OR into ``fflags`` and the FS multiplexer of the
  CSR unit (a few gates after the prefix, shorter than the count and pointer
  updates that the prefix also drives);
* trace: ``pdst`` register -> register-file read port -> trace register;
* CSR access: request register -> address decode and read multiplexer ->
  RMW -> legalization -> CSR registers; ``resp_rdata`` leaves the unit after
  the read multiplexer;
* counters: event register -> event multiplexer -> 16-bit add -> carry select
  (and the overflow flag from the carry and the all-ones upper bits);
* top-down: record registers -> small adders of ``wh_pmu_topdown`` (up to
  N + W) -> event multiplexer;
* restarts: issue-index registers -> distance from the head (compare and
  subtract) -> compare with the older count -> end of the restart;
* triggers: decode compares each slot's PC with four ``tdata2`` values (equal
  or NAPOT through a precomputed mask, or a 64-bit magnitude compare) in the
  ID cycle; the LSU compares the TR-stage virtual address in the same way,
  before the DTLB request.

No path searches the N entries; completions write the flags through a decoder
per source.

Reset
-----

ROB: empty (head, tail, count 0, free N), running, flags 0, no ``tval`` held, no
flush, trace and perf outputs 0. The static banks are not reset (never read
beyond the tail). CSR unit: the reset values of the registers chapter
(privilege M, ``mstatus`` 0x0000_000A_0000_0000 with FS Off, ``fflags`` and
``frm`` 0, ``dcsr`` 0x4000_0413, ``mwhctl`` 0x1F, everything else 0 except the
registers marked "not reset"), not in debug mode. PMU: counters, selectors and ``mcountinhibit`` 0.

Assertions
----------

Bound checkers in ``dv/assert``:

* ``wh_rob_chk``: dispatch never exceeds ``free_count``; allocation slots
  packed; commit slots packed and each retired slot was occupied and
  ``done`` without exception; a serializing instruction retires only in slot 0
  and alone; at most one event signal of ``wh_trap_if`` a cycle, and only in
  X1; ``flush.valid`` exactly two cycles after the commit cycle that chose an
  event; ``kill.rob_idx`` inside the ROB; completion indices inside the ROB;
  lane and branch sources report only illegal-instruction exceptions; the FP
  sources report no exception, the other sources no FP flags; a retired slot
  with ``rd_fp`` has ``rd_valid``; ``fflags_accrue`` and ``fp_dirty`` only in a
  cycle that retires; count equals tail minus head; ``dcache_clean_req`` held
  until done; ``ftq_release`` only after a retirement.
* ``wh_csr_chk``: no access request while one is answered; one response per
  request; ``sfence.valid`` a pulse; trap, xRET and debug entry mutually
  exclusive; ``irq_pending`` low in debug mode; the unit's counter decode
  agrees with ``pmu.rd_hit``; ``priv`` never 2; no FP accrual (flags or
  ``fp_dirty``) in the cycle of a CSR response, nor while FS is Off.
* ``wh_pmu_chk``: ``rd_hit`` for every PMU address and only those; a write
  sets the value seen one cycle later.

Verification
------------

* ``tb_rob`` (``dv/unit/rob``, registered as ``rob_vision_host`` and
  ``rob_bringup_min``): random dispatch groups, random completion order and
  latency on all ten sources, FP operations of every FP unit class with random
  exception flags (FP or integer ``rd``, with and without ``fp_dirty``), FP
  loads and stores (32-bit and RVC encodings, among integer stores with their
  own encodings), exceptions with trap values (fetch, decode and execution),
  ordering violations, I/O loads and stores and AMOs completed at the head, CSR
  and system instructions (fence, fence.i with the clean and invalidation
  handshakes, ecall, ebreak, xRETs legal and illegal, wfi), branch kills,
  interrupts, halt requests, single step and retire bursts, in phases of fixed
  probabilities from a fixed seed. A cycle model written from this chapter
  decides each cycle which slots retire and which event is taken; the bench
  checks every commit slot (order, index, destinations and their class, freed
  register, load and store indices), ``fflags_accrue`` and ``fp_dirty`` in
  every cycle (the OR over the retiring instructions of the flags delivered to
  the ROB), head and ``head_valid``, tail and ``free_count``, ``wfi_wait``, the
  clean request, the FTQ release (never past a block still in use), the
  trap-stage event on ``wh_trap_if``, the flush two cycles after the commit
  cycle, every trace record (PCs, instructions, ``rd_fp``, data read back from
  the file that ``prf.rd_fp`` selects: the bench's two files hold different
  values for the same register number) and the retire and F and D retire counts
  of ``perf_rob_t``, with ``wh_rob_chk`` bound. It fails if a run did not reach a
  retire burst, a full ROB, each event kind, an ordering violation, a fence.i, a
  kill, a trap value from the register, a single step, an interrupt taken after
  a wfi, a retired F or D instruction, a commit cycle with FP flags, an FP
  register read back for the trace, and an FP instruction with flags removed by
  a kill or a flush.
* ``tb_rob_fp_retire`` (``dv/unit/rob``, registered as ``rob_fp_retire_vision_host`` and
  ``rob_fp_retire_bringup_min``): directed F and D phases with a reference of its own,
  written from this chapter's sections on completion, the retire rule, the commit
  slots, FP state at commit, events, branch kill, the commit trace and the ROB's
  performance events, and from the chapter "F and D in the core": flags over retire
  groups and a prefix stopped by an incomplete instruction, the ``fp_dirty``
  sources, FP loads and stores with their RVC forms, flags of instructions removed
  by a kill, an FP load's page fault with younger FP operations completed, FP pairs
  retiring as two instructions and an interrupt between a pair's head and tail.
  Every cycle it checks the retire prefix, each commit slot, ``fflags_accrue``,
  ``fp_dirty``, the trap stage and the flush, the trace record two cycles later and
  ``fp_committed``, ``insn_committed`` and ``pairs_committed`` one cycle later
  (test plan, rows RB-10 and RB-11).
* ``tb_csr`` (``dv/unit/csr``, registered as ``csr``): ``wh_csr`` and
  ``wh_pmu`` together, with ``wh_csr_chk`` and ``wh_pmu_chk`` bound. A model
  written from the privileged architecture and the registers chapter holds an
  access table (implemented addresses, privilege from address bits 9:8,
  read-only from bits 11:10, debug-only CSRs, satp with TVM, counter enables,
  the FP CSRs while FS is Off), the write masks and WARL rules, ``fflags``,
  ``frm``, ``fcsr``, FS and SD with the FP accrual of commit, trap entry with
  delegation and vectored targets, xRETs, debug entry, interrupt selection,
  the bus-error record and the counters with the event table. The bench makes
  random CSR accesses in U, S, M and debug mode (privilege changed by traps and
  xRETs), SFENCE.VMA with a busy MMU, traps, debug entries, commit cycles with
  random FP flags and ``fp_dirty`` (while FS is not Off, never with a CSR
  response), interrupt inputs, halt requests, bus errors and performance
  events, and checks every response and redirect target and, every cycle, the
  outputs to the ROB, the status outputs (``fs`` and ``frm`` among them) and the
  debug outputs. It fails if no FP CSR access, no access with FS Off, no accrual
  and no FS made Dirty by commit happened.

* ``tb_csr_fp`` (``dv/unit/csr``, ``csr_fp_vision_host`` and
  ``csr_fp_bringup_min``): ``wh_csr`` and ``wh_pmu`` with the checkers bound,
  against a model of the FP state of its own, written from the registers
  chapter and the privileged manual's FS rules apart from ``tb_csr``'s:
  ``fflags``, ``frm``, ``fcsr`` (``frm << 5 | fflags``, reserved bits read 0
  and ignored on write), mstatus.FS (every value kept), SD (FS Dirty), the
  ``sstatus`` view and write mask, ``misa`` (F and D set, writes ignored), the
  FS-Off rule in U, S, M and debug mode, FS Dirty on every write of an FP CSR
  (a ``csrrs``/``csrrc`` that writes the value it read included) and on
  ``fp_dirty`` at commit, the flags ORed in at commit. A directed part (reset
  values, every FP CSR with every operation while FS is Off, reads that leave
  FS unchanged, every FS value through ``mstatus`` and ``sstatus``, reserved
  bits, unchanged-value writes, commit cycles with and without flags and
  ``fp_dirty``) is followed by 40,000 random draws (a commit cycle drawn while FS is
  Off is skipped): accesses to the six
  registers with every operation, commit cycles, FS writes, ``mret`` to S or U,
  exceptions, debug entries and ``dret``. Each response is checked in the
  cycle after its request and, every cycle, ``csr_status.fs``, ``frm``, the
  privilege and the debug mode. It fails if an FP CSR access legal or with FS
  Off never happened in one of U, S, M or debug mode, FS was never made Dirty
  by a write (of an unchanged value too) or at commit, no commit cycle carried
  flags, or an FS value was never written.
* ``tb_rob_fp_accrue`` (``dv/unit/rob``, run by ``rob_fp_vision_host`` and
  ``rob_fp_bringup_min``, which are ``tb_rob`` with this monitor bound into
  ``wh_rob``): per entry, the ``fp_dirty`` bit of its allocation and the OR of
  the flags of the FP completion sources since then; in every cycle
  ``trap.fflags_accrue`` and ``trap.fp_dirty`` must be the OR over the entries
  of the valid commit slots. Which instructions retire is taken from the ROB's
  commit slots (checked by ``tb_rob`` against its model). The test fails if no
  commit cycle had flags or ``fp_dirty``.

What was run: ``tb_rob`` and ``tb_csr`` pass in both configurations (``tb_csr`` in
vision-host; the unit has no size that depends on the configuration) through
``dv/run_tests.sh``. Faults were injected one at a time into copies of the RTL
(serializing retirement, the next-pc of an event, the read-during-write
bypass, the oldest trap value, interruptibility of loads, the count after a
kill, the step rule, the clean handshake; the sstatus mask, the U-mode counter
enable, interrupt priority, delegation from M, the minstret writer rule,
stopcount, the dcsr.prv WARL rule, the satp WARL rule, vectored exceptions,
the debug halted timing): each was caught by its bench. For the F and D
integration eleven more faults, deliberate test bugs applied one at a time to a
copy of the RTL, were each caught: ``fflags_accrue`` from occupied instead of
retiring slots, ``fflags`` not cleared at dispatch, ``prf.rd_fp`` held at 0, the
wrong bit in ``commit.slot.rd_fp``, C.SD counted as an FP store, the flags of
``fp0`` ignored (``rob_vision_host`` or ``rob_bringup_min``); the FS-Off access
rule removed, SD held at 0, an ``fcsr`` write not setting Dirty, the accrual
into ``fflags`` removed, FS missing from the ``sstatus`` write mask (``csr``).
``csr_fp_*`` and ``rob_fp_*`` pass in both configurations through
``dv/run_tests.sh``. One-line faults, deliberate test bugs applied one at a
time to a copy of the RTL, each caught: SD missing from the ``sstatus`` read
mask, FS made Dirty at commit only when flags are accrued, a CSR write that
leaves the value unchanged not performed, a ``frm`` write not setting Dirty
(``csr_fp_*``); ``fp_dirty`` taken from slot 0 only (``rob_fp_vision_host``,
reported by ``tb_rob``'s own check in the same cycle); the flags of ``fdiv``
left out of the monitor's model was reported by the monitor (a check of the
monitor, not of the RTL). Lint (Verilator
``-Wall``, slang with the project flags) and the Yosys elaboration check were
run on each unit in both configurations through wrappers that drive every
interface input, before the units were instantiated in ``wh_core``. With F and
D, Verilator ``-Wall`` and slang on ``wh_core`` in both configurations report
nothing in ``rtl/rob`` and ``rtl/csr``; the Yosys elaboration check was not run
on the F and D changes.

Top level with every unit's F and D changes (``make test``, vision-host only;
bringup-min was not run): ``top_vision_host_rv64i_alu``, ``random_s1``,
``zicsr``, ``priv_mstatus``, ``fp_flags``, ``fp_round`` and ``fp_pair_chain``
pass. ``fp_arith_s``, ``fp_arith_d``, ``fp_nan``, ``fp_fs_off``, ``fp_context``,
``fp_rvc``, ``fp_mem_fwd``, ``fp_matmul``, ``pmu_fp_events``, ``random_fp_s31``
and ``random_fp_s33`` fail only on the bench's check of the retired load and
store counts against the trace: the bench counts integer load and store
encodings, while ``loads_committed`` and ``stores_committed`` count every entry
with ``is_load`` or ``is_store``, FP loads and stores included (which of the two
the event definitions mean is open). ``random_fp_s32`` ran past the 600 s
wall-clock limit.

Interface additions used by these units
---------------------------------------

* ``wh_trap_if``: ``tsr``, ``tw``, ``ebreak_debug`` (CSR unit to ROB),
  ``sq_empty`` (ROB to CSR unit, the LSU's ``sq_empty`` forwarded);
  ``fflags_accrue``, ``fp_dirty`` (ROB to CSR unit, F and D).
* F and D, from the shared definitions: ``wh_complete_if`` sources ``fp0``,
  ``fp1``, ``fdiv`` and ``complete_t.fflags``; ``rob_entry_t.rd_fp`` and
  ``fp_dirty``; ``commit_slot_t.rd_fp``; ``wh_prf_read_if.rd_fp``;
  ``wh_trace_if.rd_fp``; ``wh_csr_status_if.fs`` and ``frm``;
  ``perf_rob_t.fp_committed``; the FP CSR addresses and ``fs_e`` in
  ``wh_isa_pkg``.
* ``wh_pmu_csr_if``: ``stop_count``, ``count_priv``, ``ovf_irq``.
* ``wh_prf_read_if`` (new): W register-file read ports for the trace.
* ``perf_rob_t``: ``pairs_committed`` two bits wide; ``order_violation_flush``,
  ``loads_committed``, ``stores_committed``; ``dispatched``, ``removed``,
  ``recovery``, ``head_mem_wait``.
* Event fields added in the producing units: ``perf_execute_t.replay_squashed``,
  ``perf_dcache_t.secondary_miss``, ``perf_lsu_t.io_access``,
  ``perf_frontend_t.if2_redirect``; ``perf_rename_t.dispatch_stall_lsq`` split
  into ``dispatch_stall_lq`` and ``dispatch_stall_sq``.
* ``wh_issue_if.mon`` and the ``wh_branch_if.sink``/``wh_commit_if.sink``
  ports of ``wh_pmu`` (restart measurement).
* ``wh_csr_status_if.trig`` (trigger configuration to decode and the LSU);
  ``dec_uop_t.trig``, ``rob_entry_t.trig`` (execute trigger action to the ROB);
  ``EXC_TRIGGER_DEBUG`` (internal exception code of a load or store trigger
  with the debug-mode action); ``DBG_CAUSE_RESETHALT``.

Limits of this design
---------------------

* An interrupt or halt request waits while the head is a load, store, AMO or CSR
  instruction that has not retired (including a cacheable load waiting for a
  miss), because the ROB cannot tell whether such a head has started an access
  with side effects.
* Events are taken only at slot 0: an instruction with an exception at slot
  j > 0 traps one cycle after the older slots retire, in its own trace record.
* The FTQ keeps the block of the last retired instruction until a younger
  block retires (one entry more than needed at most).
* After a CSR instruction an interrupt is taken at the first head after the
  refetch, not in place of the refetch.
* Each commit event costs two cycles (X1 and the flush cycle) before the front
  end is redirected, one more than the architecture chapter's flush timing.
* ``fp_committed`` tells an FP store from an integer one by its encoding in
  ``insn`` (the ROB entry names no FP register for it): an encoding outside
  STORE-FP, C.FSD and C.FSDSP that decode sends as an FP store would not be
  counted.
* The FP accrual crosses from the ROB's retire logic into the CSR unit's
  registers in the commit cycle (no register between them); the unit-by-unit
  synthesis has not been run on it.

Not implemented
---------------

* Trigger hit bits, ``tcontrol``, context matching (``tdata3``), data
  (value) matching, sizes other than "any", and trigger types other than 6,
  as the registers chapter states.
* The restart classification "fetch hit / fetch missed" uses the I-cache and
  ITLB miss events reported while the restart is open; a miss of a later
  correct-path block before the first issue also counts as a miss restart.
