Load-store unit
===============

This chapter describes the load-store unit (``rtl/lsu``, top ``wh_lsu``): the
load queue (LQ) and store queue (SQ) allocated at dispatch, the load pipeline
with store-to-load forwarding and speculation past stores of unknown address,
the ordering check that finds the loads that read a stale value, the
store-set predictor, the store pipeline, the in-order drain of committed stores
into the L1 data cache, and the accesses performed only at the ROB head
(uncached I/O loads and stores, LR, SC and AMOs) with the LR/SC reservation,
and the FP loads and stores of the F and D extensions (FLW, FLD, FSW, FSD).
File list: ``rtl/lsu/wh_lsu.f``.

It is written from the requirements, the architecture chapter (sections
"Load timing", "Other fixed latencies", "Load speculation and replay",
"Memory ordering", "Flow control", "Branch-mask kill", "Flush at commit",
"Errors" and "Memory system"), the interfaces chapter, the scheduler, execute
and ROB chapters and the reference model chapter (section "LR/SC and AMOs"),
and, for the FP accesses, the chapter "F and D in the core" (sections
"Register classes and tags", "FP issue ports" and "Timing") and the
architecture chapter's section on the F and D extensions. Section
`Verification`_ says what was run.

.. contents::
   :local:
   :depth: 2

Scope of this release
---------------------

Implemented: LQ and SQ with dispatch allocation, commit, branch-mask kill and
flush; the load pipeline with the architecture's 3-cycle load-to-use timing;
full-overlap forwarding from the youngest older store; partial-overlap wait
until that store has left the SQ; loads pass older stores whose address is
unknown unless the store-set predictor names one of them; the ordering check
on every store address write, with the ordering-violation record on
``complete.load`` (the ROB flushes from the load at commit and refetches it);
the store-set predictor (SSIT, LFST, training on a violation, periodic clear,
``mwhctl.store_set_en``); replay of loads from the LQ with non-speculative
wakeup; the store pipeline; the drain of committed stores, one a cycle;
uncached accesses, LR, SC and AMOs at the ROB head; the reservation; FENCE
support (``sq_empty``); misaligned-address exceptions; the performance record
(``store_forward``, ``order_violation``, ``load_wait_store``); FP loads into
the FP register file with NaN-boxing of FLW and FP stores
(`FP loads and stores`_).

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 28

   * - Quantity
     - vision-host
     - bringup-min
     - Source
   * - LQ entries ``NLQ``
     - 32
     - 4
     - ``CFG.lq_entries``
   * - SQ entries ``NSQ``
     - 24
     - 4
     - ``CFG.sq_entries``
   * - Dispatch and commit width ``W``
     - 4
     - 2
     - ``CFG.decode_width``
   * - MSHR index width used (``refill_mshr``, ``resp_mshr``)
     - 3
     - 3
     - ``MSHR_IDX_BITS``
   * - Slot starvation limit (cycles)
     - 4
     - 4
     - architecture, "Load speculation and replay"
   * - Drain request FIFO depth
     - 24
     - 4
     - ``NSQ``
   * - SSIT entries (valid bit, SSID)
     - 1,024
     - 64
     - ``CFG.ssit_entries``
   * - LFST entries (store sets)
     - 16
     - 4
     - ``CFG.lfst_entries``
   * - SSIT clear period (cycles)
     - 65,536
     - 65,536
     - architecture, "Memory ordering"

Elaboration checks (``$fatal``): ``cfg_check(CFG) == CFG_OK``; ``NLQ`` and
``NSQ`` at least ``2 W`` (the rename chapter's rule, also needed here so that
an allocation group never wraps a whole queue) and at most 32; SSIT entries a
power of two from 2 to 1,024, LFST entries a power of two from 2 to 16.

Queue pointers carry a wrap bit above the index (``lq_ptr_t``, ``sq_ptr_t``
of ``wh_lsu_pkg``); indices count from 0 to N-1 and wrap at N (N need not be a
power of two). For two pointers ``a`` and ``b`` that lie less than N positions
apart, ``a`` is before ``b`` when ``a.wrap == b.wrap ? a.idx < b.idx : a.idx >
b.idx`` (``qptr_lt``). Exactly N positions apart (the head and the tail of a
full queue) the indices are equal and the wrap bits differ, so the test needs
to know which end is which: a store at the head of a full SQ is older than a
load whose first younger SQ position is the tail; ``qptr_lt_n`` (``a.idx >=
b.idx`` when the wrap bits differ) is used where ``b - a`` lies in ``[1 - N,
N]``. Where a position may have left the queue (the forwarding source of a
load), ``qptr_in_queue`` first tells whether it still lies in ``[head, head +
N)``.

Block diagram
-------------

::

      wh_lsq_alloc_if      wh_lsu_issue_if (ld_valid, st_valid)      wh_commit_if
            |                    |                                     |   |
            v                    v                                     |   |
   +----------------+   +-----------------+  slot arbiter   +-------+  |   |
   | wh_lsu_lq      |<--| wh_lsu_pipe     |<----------------| head  |<-+   |
   | LQ state, VA   |-->|  AG  (S+2)      |   re-exec,      | engine|      |
   | RAM, waits,    |   |  TR  (S+3) -----+--> wh_tlb_if    | wh_lsu|----> wh_dcache_head_if
   | re-exec select |   |  WB  (S+4) -----+--> wh_dcache_ld | _head |
   +----------------+   |       |    ^    |    ld_wb,       +-------+
   +----------------+   |       v    |    |    ld_resolve,      ^
   | wh_lsu_sq      |<->| wh_lsu_sq_search|    lsu_wakeup,      | capture
   | SQ entries, VA |   | (age-masked CAM |    completions      |
   | RAM, pending   |   |  + priority)    |---------------------+
   | translation    |   +-----------------+
   |                |<--| wh_lsu_drain    |--> wh_dcache_st_if (one committed store a cycle)
   +----------------+   +-----------------+
     store address (WB) -> wh_lsu_order (CAM over the LQ) -> complete.load
                           (ordering-violation record), training
     wh_lsq_alloc_if ----> wh_lsu_ssp (SSIT, LFST; DS+1, DS+2) -> LQ prediction

Modules:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``wh_lsu``
     - Top: interface ports, submodule wiring, kill and flush decode,
       performance record.
   * - ``wh_lsu_pkg``
     - Pointer and entry types, op records, alignment and byte-mask
       functions.
   * - ``wh_lsu_lq``
     - LQ entry state, allocation, waits and wake-up conditions, oldest-ready
       re-execution select, virtual-address RAM, commit, kill, flush, the
       store-set prediction and the ordering-check record of each entry.
   * - ``wh_lsu_sq``
     - SQ entry state and payload, allocation, address and data writes,
       pending-translation select, commit, kill, flush, in-order free,
       virtual-address RAM.
   * - ``wh_lsu_sq_search``
     - Forwarding search of a load against the SQ and the store-set wait test
       (combinational, in S+3).
   * - ``wh_lsu_order``
     - Ordering check: CAM of a store address against the LQ (in the store's
       WB), oldest-hit select, the ordering-violation record and the training
       request (next cycle).
   * - ``wh_lsu_ssp``
     - Store-set predictor: SSIT and LFST in flops, the two-stage lookup after
       DS, LFST update, training, periodic clear.
   * - ``wh_lsu_drain``
     - Drain pointer, requests on ``wh_dcache_st_if``, ``done`` tracking.
   * - ``wh_lsu_pipe``
     - AG stage (address generation of loads and stores), the S+3 slot
       arbiter, TR stage (DTLB and D-cache requests, SQ search), WB stage
       (result, replay and wait decisions; ``ld_wb``, ``ld_resolve``,
       ``lsu_wakeup``, completions).
   * - ``wh_lsu_head``
     - Head engine: uncached loads and stores, LR, SC, AMOs at the ROB head;
       the reservation; ``lsu_head`` completions that write no register.

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Port of ``wh_lsu``
     - Use
   * - ``clk``, ``rst_n``
     - Core clock, synchronous active-low reset.
   * - ``wh_lsq_alloc_if.lsu alloc_i``
     - ``valid[k]``, ``entry[k]`` in DS; ``lq_tail``, ``sq_tail``,
       ``lq_free_count``, ``sq_free_count`` out (registered).
   * - ``wh_lsu_issue_if.lsu issue_i``
     - Load and store operands in (S+2 and the store's AG cycle); ``ld_wb``
       out (S+4, combinational).
   * - ``wh_tlb_if.requester dtlb_o``
     - Request in S+3 (TR), response in S+4 (WB).
   * - ``wh_dcache_ld_if.lsu dcache_ld_o``
     - Request in TR, ``s4_paddr``/``s4_kill`` and the response in WB;
       ``refill_valid``/``refill_mshr``.
   * - ``wh_dcache_st_if.lsu dcache_st_o``
     - Committed-store drain.
   * - ``wh_dcache_head_if.lsu dcache_head_o``
     - Head accesses.
   * - ``wh_wakeup_if.lsu wakeup_o``
     - ``ld_resolve`` (decided in WB, registered: S+5), ``lsu_wakeup`` (the
       cycle after WB, registered), ``stset_hold`` (P2 of the predictor, combinational
       from its registers) and ``st_addr`` (WB).
   * - ``wh_complete_if.lsu complete_o``
     - ``load``, ``store``, ``lsu_head`` (registered).
   * - ``wh_commit_if.lsu commit_i``
     - ``slot[i]``, ``head``, ``head_valid`` in; ``sq_empty`` out
       (registered).
   * - ``wh_branch_if.sink branch_i``
     - ``resolve[1:0]`` (mask clear), ``kill``.
   * - ``wh_flush_if.sink flush_i``
     - ``valid``, ``kind``.
   * - ``wh_csr_status_if.sink csr_status_i``
     - ``mwhctl.load_spec_en``, ``mwhctl.store_set_en``.
   * - ``wh_perf_if.lsu_src perf_o``
     - ``perf_lsu_t`` (registered).

No interface or package file was changed for this unit.

Signal use
~~~~~~~~~~

``wh_lsq_alloc_if``

* ``valid[k]``, ``entry[k]``: packed from slot 0 in program order. An entry
  with ``is_load`` takes LQ entry ``entry.lq_idx``; an entry with
  ``is_store`` takes SQ entry ``entry.sq_idx``. Every ``FU_AMO`` instruction
  (LR, SC, AMOs) has ``is_amo`` and ``is_store`` set and ``is_load`` clear: it
  takes one SQ entry and no LQ entry. Fields used: ``is_load``,
  ``is_store``, ``is_amo``, ``mem_op``, ``mem_size``, ``mem_unsigned``,
  ``rob_idx``, ``br_mask``, ``lq_idx``, ``sq_idx``, ``fp`` (an FP load or
  store; read by the checker only, `FP loads and stores`_), and ``ssp_pc`` (PC bits
  20:1 of the instruction, read by rename from the FTQ) for the SSIT index
  (`Store-set predictor`_), and ``trig_exec`` (the execute-trigger matches of
  the instruction's PC from decode, for trigger chains; `TR stage`_).
* ``br_mask`` is taken as written: dispatch removes the bits of the cycle's
  correct resolutions (rename chapter), so the LSU does not apply the
  cycle's mask clear to an allocation.
* The indices must be consecutive from the published tails in slot order
  (checked by an assertion). A load's ``sq_idx`` is the SQ index the next
  store takes: the stores older than the load are the SQ entries before it.
  The LSU adds the wrap bit: ``wrap = (sq_idx >= sq_tail.idx) ? sq_tail.wrap :
  !sq_tail.wrap`` (valid because a group holds fewer than N stores).
* ``lq_tail``, ``sq_tail``: the tail index registers (no wrap bit). After a
  kill or flush the value of the next cycle is the recovered tail.
* ``lq_free_count``, ``sq_free_count``: entries free at the start of the
  cycle; an entry freed in cycle c is counted from c+1, an entry allocated in
  c is not counted from c+1. Allocations are dropped in a cycle with a kill
  or a flush (dispatch does not allocate then).

``wh_lsu_issue_if``

* ``ld_valid``, ``ld_uop``, ``ld_base``, ``ld_slot`` in S+2 (AG); a load
  carries no speculative load set (see `Kill, flush and replay`_).
  Fields of ``ld_uop`` used: ``imm``, ``mem_size``, ``mem_unsigned``,
  ``pdst``, ``pdst_fp``, ``pdst_valid``, ``rob_idx``, ``br_mask``,
  ``lq_idx``.
* ``st_valid``, ``st_uop``, ``st_base``, ``st_addr_computed``,
  ``st_data_valid``, ``st_data`` in the store's AG cycle (t+2 for P5, t+3 for a
  store tail of lane 1). Fields of ``st_uop``: ``fu``, ``op.mem``, ``imm``,
  ``mem_size``, ``pdst``, ``pdst_valid``, ``rob_idx``, ``br_mask``,
  ``sq_idx``. With ``st_addr_computed`` the address is ``st_base``, else
  ``st_base + sext(imm)``. For FSW and FSD, execute reads ``st_data`` (64
  bits) from the FP register file; the LSU stores the bytes of the access
  size from it as for SW and SD.
* Data arriving late: a store sent with ``st_data_valid`` = 0 takes its data
  from the next cycle, which must have ``st_data_valid`` = 1 and
  ``st_valid`` = 0 (checker). Execute always sends the data with the store,
  so this path is not used by the current core.
* ``ld_wb`` (WB, combinational): ``valid`` when a load, LR, SC or AMO writes
  its destination register (``pdst_valid``) in this cycle; ``fp`` when that
  register is in the FP file (FLW, FLD); ``data`` is the aligned and extended
  value (an FLW NaN-boxed), zero for a load that faults.

``wh_tlb_if``

* TR: ``req_valid``, ``req_vaddr``, ``req_access`` (``TLB_LOAD`` for loads
  and LR, ``TLB_STORE`` for stores, SC and AMOs), ``req_nonspec`` for a
  store whose ROB entry is the head (``head_valid`` and ``head_idx`` equal to
  the op's ``rob_idx``; at the head nothing older can squash it). Misaligned
  accesses make no request.
* WB: ``resp_miss``, ``resp_paddr``, ``resp_io``, ``resp_exc_valid``,
  ``resp_exc_code``, ``resp_dirty_wait``; ``req_kill`` is raised in WB when the op that made the
  request is killed or flushed in that cycle; ``walk_done`` wakes the loads
  and stores that wait for a walk.

``wh_dcache_ld_if``

* TR: ``req_valid``, ``req_vaddr``, ``req_size`` for a load (new or
  re-executed) that is aligned and not killed.
* WB: ``s4_paddr`` = ``dtlb.resp_paddr``; ``s4_kill`` is raised for a request
  of the previous cycle when the load is killed or flushed, the DTLB missed or
  faulted, the address is in the I/O region, the SQ search found an older
  overlapping store (the load forwards or waits, and the cache must not
  allocate an MSHR for it), the store-set predictor holds the load, or the
  load replays for the store address written in the previous cycle (`WB
  stage`_).
* WB response (used only without ``s4_kill``): ``resp_valid``; then
  ``resp_replay`` (``resp_cause`` ``REPLAY_BANK_CONFLICT``, or
  ``REPLAY_DCACHE_MISS`` for no free MSHR), else ``resp_err`` (access fault),
  else ``resp_miss`` with ``resp_mshr``, else ``resp_hit`` with
  ``resp_data``. ``resp_valid`` = 0 is treated as a bank conflict.
* ``resp_data`` is the doubleword at ``s4_paddr & ~7`` with each byte in its
  lane; the LSU selects and extends the bytes.
* ``refill_valid``, ``refill_mshr``: wake the loads waiting on that MSHR, and
  every load that waits for a free MSHR. The LSU assumes that every MSHR is
  freed with a ``refill_valid`` pulse (also after a refill error).

``wh_dcache_st_if``: see `Store drain`_. ``req_paddr`` is doubleword aligned,
``req_data`` holds the bytes in their lanes, ``req_mask`` marks them.

``wh_dcache_head_if``: see `Head engine`_. ``req_paddr`` is the byte
address; ``req_wdata`` holds the store or AMO operand in the byte lanes of the
doubleword at ``req_paddr & ~7`` (the same layout as the drain); ``resp_rdata``
is read in the same lanes (the old memory value for AMOs and LR, the loaded
value for an uncached load); the LSU selects and extends. ``req_op`` is
``MEM_LOAD``, ``MEM_STORE`` (with ``req_io`` = 1) or the ``mem_op`` of the
LR, SC or AMO (``req_io`` = 0). A failing SC is not sent.

``wh_wakeup_if``

* ``ld_resolve`` (decided in WB, sent from a register in the next cycle): for
  every load that entered AG from the scheduler with ``mwhctl.load_spec_en`` =
  1 and was neither killed, flushed nor squashed up to its WB: in its S+5,
  ``replay`` = 0 when it produced its data in S+4 (hit, forwarding, or a
  fault that writes zero), else ``replay`` = 1 with the cause of the table in
  `WB stage`_. ``slot`` = the ``ld_slot`` it arrived with. It is not gated
  again by the kill or flush of S+5: every instruction that carries the slot
  is younger than the load and is removed by the same kill or flush. The
  register is there for timing: the hit comes from the D-cache's tag compare
  late in S+4, and the scheduler and execute apply the resolution to every
  entry and every stage (scheduler chapter, "Speculative load slots").
* ``lsu_wakeup`` (WB): ``valid`` with ``tag`` = ``pdst``, ``fp`` = the
  write's ``ld_wb.fp`` and ``ld_spec`` = 0
  for every register write that the scheduler did not time itself: a load
  re-executed from the LQ, a load issued with ``load_spec_en`` = 0, and LR,
  SC, AMO and uncached-load results. It is sent from a register in the cycle
  after ``ld_wb`` (its valid depends on the D-cache's hit, late in WB, and
  goes to every source comparator of the scheduler), the cycle of the
  register-file write, so the consumer executes three cycles after the
  wakeup, four after ``ld_wb``.
* ``stset_hold[k]`` (P2, DS+2): for a load of the group in P2 that the
  predictor makes wait (``pred_valid``, ``store_set_en`` = 1), ``rob_idx`` of
  the load and ``sq_idx`` of the predicted store; not sent when that store
  writes its address in the same cycle. The scheduler holds the load out of
  select until ``st_addr`` names the store (scheduler chapter, "Store-set
  hold").
* ``st_addr`` (WB): a store's address or fault written into the SQ
  (``sq_upd`` of kind address or fault), with its SQ index; the same event
  clears the LFST entries that name the store.

``wh_complete_if`` (all registered, one cycle after the WB decision)

* ``load``: a load that produced its data or faulted (``exc_valid``,
  ``exc_code``, ``tval`` = virtual address); an uncached load the first time
  its I/O region is found (``is_io`` = 1, no exception: the ROB does not mark
  it done); the ordering-violation record of a load (``order_violation`` = 1,
  ``rob_idx`` of the load, no exception), after the load's own completion
  and in the cycle of the completion of the store that found it
  (`Ordering check`_).
* ``store``: a store after its translation (no exception, or a misaligned,
  page or access fault with ``tval``); an uncached store with ``is_io`` = 1;
  LR, SC or an AMO only when it faults in translation (misaligned, page or
  access fault, or an I/O address).
* ``lsu_head``: the completion of every head access (with ``is_io`` for
  uncached ones), or its bus error as an access fault.

``wh_commit_if``: ``slot[i]`` with ``is_load`` frees LQ entry ``lq_idx``;
with ``is_store`` marks SQ entry ``sq_idx`` committed (both consecutive from
the LQ head and the SQ commit pointer; assertion). ``head``, ``head_valid``:
the oldest ROB entry, for head accesses. ``sq_empty``: see `FENCE and
sq_empty`_.

``wh_branch_if``: ``resolve[i]`` valid and not mispredicted clears bit
``br_tag`` in every mask the unit holds; ``kill`` removes every instruction
whose mask has bit ``kill.br_tag``.

``wh_flush_if``: ``valid`` removes every uncommitted instruction;
``kind`` = ``FLUSH_TRAP`` or ``FLUSH_DEBUG`` also clears the reservation.

``wh_perf_if.lsu``: ``store_forward`` pulses one cycle after a load took its
data from the SQ; ``order_violation`` pulses with each ordering-violation
record; ``load_wait_store`` pulses one cycle after a load was held by the
store-set predictor (its WB).

Load queue
----------

One entry per load in flight, allocated at DS, freed when the load commits
(or by a kill or flush). Control fields are flops with reset; payload fields
have enables.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - entry allocated
   * - ``state``
     - 3
     - ``LQ_ISSUE``, ``LQ_WAIT``, ``LQ_READY``, ``LQ_DONE``, ``LQ_HEAD``
   * - ``cause``
     - 3
     - wait cause in ``LQ_WAIT`` (table below)
   * - ``wait_idx``
     - 5
     - MSHR index (``WAIT_REFILL``) or SQ index (``WAIT_SQFREE``,
       ``WAIT_STSET``)
   * - ``rob_idx``, ``br_mask``
     - 7, 16
     - from allocation; mask bits cleared by correct resolutions
   * - ``size``, ``is_unsigned``
     - 2, 1
     - from allocation
   * - ``sq_ptr``
     - 6
     - the first SQ position younger than the load (``sq_idx`` with wrap)
   * - ``ssit_idx``
     - 10 / 6
     - SSIT index of the load (hash of ``ssp_pc``), from allocation; for
       training
   * - ``pred``, ``pred_idx``
     - 1, 5
     - the store-set prediction: the SQ index of the store the load waits for;
       written two cycles after DS (cleared at allocation)
   * - ``has_data``
     - 1
     - the load produced data (cache or forwarding, no fault); set in WB with
       ``LQ_DONE``
   * - ``fwd``, ``fwd_ptr``
     - 1, 6
     - the data came from SQ position ``fwd_ptr`` (with wrap), else from the
       cache
   * - ``ppn``, ``off``, ``mask``
     - 28, 9, 8
     - physical page, doubleword in the page and byte mask of the load, written
       in WB with ``has_data``: the key of the ordering check
   * - VA RAM word
     - 73
     - virtual address, ``pdst``, ``pdst_fp``, ``pdst_valid``; written in AG
       when the load arrives from the scheduler, read for a re-execution
       (``wh_ram_1r1w``, ``NLQ`` words)

States:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning and transitions
   * - ``LQ_ISSUE``
     - Allocated; waiting for the scheduler's issue, or in TR/WB. Set at
       allocation and when the entry is selected for re-execution. WB sets
       the next state.
   * - ``LQ_WAIT``
     - Replayed; waits for ``cause``. Becomes ``LQ_READY`` when its condition
       holds.
   * - ``LQ_READY``
     - Requests the S+3 slot for a re-execution. Also the state of a new
       load that lost its slot (bumped).
   * - ``LQ_DONE``
     - Data written (or fault reported); waits for commit.
   * - ``LQ_HEAD``
     - Uncached load taken by the head engine; done for commit.

Wait causes and their wake-up conditions (evaluated every cycle from
registered state; the WB cycle that sets the wait also checks the event of
that cycle, so no wake-up is lost):

.. list-table::
   :header-rows: 1
   :widths: 20 34 46

   * - Cause
     - Set by (WB)
     - Ready when
   * - ``WAIT_REFILL``
     - D-cache miss, ``resp_mshr``
     - ``refill_valid`` with ``refill_mshr == wait_idx``
   * - ``WAIT_MSHR``
     - ``resp_replay`` with cause ``REPLAY_DCACHE_MISS`` (no free MSHR)
     - any ``refill_valid``
   * - ``WAIT_WALK``
     - DTLB miss
     - ``walk_done``
   * - ``WAIT_STSET``
     - the store named by the store-set prediction (``wait_idx`` =
       ``pred_idx``) is older than the load and has no known address
     - SQ entry ``wait_idx`` is not valid or has its address (a level
       condition from the SQ flops: ``valid & !addr_valid`` selected by
       ``wait_idx``)
   * - ``WAIT_SQFREE``
     - forwarding failure on SQ entry ``wait_idx`` (partial overlap, a
       different physical page at the same page offset, SC/AMO, data not
       written)
     - the SQ frees entry ``wait_idx`` (the SQ frees only at its head, one a
       cycle); ready at once in WB if the entry is no longer older than the
       load
   * - ``WAIT_IOHEAD``
     - I/O-region load not at the ROB head
     - the head engine's trigger (`Head engine`_)

A bank conflict (``resp_replay`` with ``REPLAY_BANK_CONFLICT``, no
``resp_valid``) and a bumped load go to ``LQ_READY`` directly.

Re-execution select: among entries in ``LQ_READY``, the oldest from the LQ
head (a circular priority select: the lowest ready index at or above the head
index, else the lowest below it). The select is made in the AG cycle and its
VA RAM read address is registered by the RAM, so the entry's address is at the
RAM output in TR.

Allocation, commit, kill and flush:

* DS: entries ``entry.lq_idx`` of the valid slots with ``is_load`` become
  valid in ``LQ_ISSUE``; ``lq_tail`` advances by their count.
* Commit: entries ``slot[i].lq_idx`` of retiring loads are freed; ``lq_head``
  advances by their count. A retiring load is in ``LQ_DONE`` or ``LQ_HEAD``
  (assertion).
* Kill: entries with bit ``kill.br_tag`` are freed. They are the youngest
  entries, so the new tail is the killed entry whose predecessor is not
  killed (or the head entry if it is killed): a local test per entry, encoded,
  no priority chain. Its wrap bit is the head's if its index is at or above
  the head index, else the inverse.
* Flush: every entry is freed; ``lq_tail`` = ``lq_head``.

Store queue
-----------

One entry per store, SC, LR or AMO, allocated at DS, freed at the SQ head
after commit once its memory effect is done.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - ``valid``, ``committed``
     - 1, 1
     - allocated; retired by the ROB
   * - ``addr_valid``
     - 1
     - physical address known (set in WB; at allocation for LR, which writes
       nothing)
   * - ``fault``
     - 1
     - misaligned or translation fault: the entry never matches a load
   * - ``io``
     - 1
     - physical address in the I/O region
   * - ``data_valid``
     - 1
     - data written
   * - ``drained``
     - 1
     - memory effect done: drain ``done`` received, or performed by the head
       engine, or nothing to write
   * - ``xlate_pending``, ``walk_wait``, ``head_pass``
     - 1, 1, 1
     - waits for a translation slot; waits for ``walk_done``; translation
       requested by the head engine for an uncached store at the ROB head
   * - ``busy``
     - 1
     - the store's translation is in TR or WB (granted, result not yet
       written); keeps the head engine from triggering a second pass
   * - ``ssit_idx``
     - 10 / 6
     - SSIT index of the store (hash of ``ssp_pc``), from allocation; for
       training
   * - ``rob_idx``, ``br_mask``, ``size``, ``mem_op``
     - 7, 16, 2, 5
     - from allocation (``mem_op`` distinguishes stores, LR, SC, AMOs)
   * - ``off``
     - 9
     - address bits 11:3 (page offset of the doubleword, equal in the virtual
       and physical address), written in AG
   * - ``mask``
     - 8
     - byte mask in the doubleword, written in AG
   * - ``ppn``
     - 28
     - physical address bits 39:12, written in WB
   * - ``data``
     - 64
     - store data in its byte lanes, written in AG (or the next cycle)
   * - VA RAM word
     - 64
     - virtual address, written in AG, read for a pending translation
       (``wh_ram_1r1w``, ``NSQ`` words)

Pointers: ``sq_head`` (oldest entry), ``sq_drain`` (next committed entry for
the drain), ``sq_commit`` (oldest uncommitted entry), ``sq_tail``.
``sq_head <= sq_drain <= sq_commit <= sq_tail`` in queue order.

* DS: entries of the valid slots with ``is_store`` become valid, with
  ``addr_valid`` = 1 only for LR; ``sq_tail`` advances.
* AG: ``off``, ``mask``, ``data`` (if ``st_data_valid``) and the VA RAM word
  are written; ``xlate_pending`` is set if the store does not get the S+3
  slot in this cycle.
* WB: see `WB stage`_.
* Commit: ``committed`` is set for ``slot[i].sq_idx``; ``sq_commit``
  advances.
* Free: the head entry is freed when it is committed, ``drained`` and the
  drain pointer has passed it; one entry a cycle. The free is published to
  the LQ (``WAIT_SQFREE``).
* Kill: uncommitted entries with bit ``kill.br_tag`` are freed; tail
  recovery as for the LQ. Flush: every uncommitted entry is freed;
  ``sq_tail`` = ``sq_commit``. Committed entries are never affected.

Unknown-address vector: ``valid & !addr_valid`` per entry, from the flops; it
feeds the store-set wait test (TR) and the ``WAIT_STSET`` wake-up (LQ).

Pending translation select: the oldest entry with ``xlate_pending`` (circular
select from the SQ head); its VA RAM word is read for TR.

Load pipeline
-------------

A load granted by the scheduler in cycle S:

.. list-table::
   :header-rows: 1
   :widths: 10 8 82

   * - Cycle
     - LSU stage
     - Work
   * - S+2
     - AG
     - ``ld_valid``: the effective address ``ld_base + sext(imm)``, the
       misalignment check, the VA RAM write; the S+3 slot arbiter.
   * - S+3
     - TR
     - DTLB request and D-cache request with the virtual address; SQ
       search (page-offset compare, age mask, youngest older overlapping
       store, its data and page number registered); store-set wait test.
   * - S+4
     - WB
     - DTLB response; ``s4_paddr``/``s4_kill``; the cache's hit and way
       select; page-number check of the forwarding candidate; merge,
       alignment and extension; ``ld_wb``; the resolution and
       ``lsu_wakeup`` decided and registered; the LQ update.
   * - S+5
     -
     - ``complete.load``; ``ld_resolve``; ``lsu_wakeup`` of a
       non-speculative load; the consumer executes with the load data from
       the bypass (squashed by execute in this cycle on a replay); the
       register file is written.

The consumer executes three cycles after the AGU cycle (the load-to-use
target). With ``load_spec_en`` = 0 the load broadcasts with ``lsu_wakeup`` in
S+5 and its consumer executes in S+8. A load re-executed from the LQ enters
TR directly (its address is in the VA RAM), writes back in its WB cycle and
sends ``lsu_wakeup`` in the next cycle.

S+3 slot arbiter
~~~~~~~~~~~~~~~~

TR and WB hold one op a cycle, shared by loads, stores and the head engine's
register write-back (there is one DTLB port and one load result path). The
arbiter runs in the AG cycle and writes the TR register. Requesters:

* L: a new load in AG (not killed, flushed or squashed).
* H: the head engine's register write-back.
* T: a store translation: the oldest SQ entry with ``xlate_pending``, else
  the new store in AG.
* R: the oldest LQ entry in ``LQ_READY``.

Priority: L, then H, T, R. A counter counts consecutive cycles in which one
of H, T, R requested and was not granted; when it has reached 4, the best of
H, T, R takes the slot and a new load in AG is *bumped*: its LQ entry goes to
``LQ_READY`` and, if it was speculative, its ``ld_resolve`` in its S+5 is a
replay with cause ``REPLAY_BANK_CONFLICT`` (the architecture's loss of the
load pipeline slot to a load-queue re-execution). The bumped entry may be
re-executed from the next cycle (AG S+3, WB S+5); its ``lsu_wakeup``, one
cycle after its WB, comes in S+6 at the earliest, after its replay in S+5, as
the scheduler needs (a source that the replay of a cycle clears does not take
a broadcast of that cycle). Every other replayed load writes back in S+7 or
later (its LQ update is in S+4). A new store in AG that does
not get the slot sets ``xlate_pending``. The counter is cleared when one of H,
T, R is granted or none requests.

TR stage
~~~~~~~~

The op's virtual address is the TR register's, or the VA RAM output for a
re-executed load or a pending store. Misaligned: the address is not a
multiple of the size. Requests: DTLB for loads and stores that are aligned
and live; D-cache for aligned, live loads (a load held by the predictor is
stopped in WB by ``s4_kill``, which keeps the store-set test out of the
request path).

Debug triggers (registers chapter, "Triggers"): the virtual address is
compared with the four triggers' ``tdata2`` (equal or NAPOT through the
mask, greater or equal, less than: one 64-bit compare each) and qualified by
the op's kind (a load and LR are loads, a store and SC stores, an AMO both).
A chain of an execute and a load or store trigger is completed with the
instruction's execute matches, which decode found and dispatch wrote into
the LQ or SQ entry (``trig_exec``; read in AG with the entry's other fields,
for a new op and a re-executed or pending one alike). The fired action
(``trig_fire_access``, ``trig_action`` of ``wh_core_pkg``) is registered into
WB as ``trig``. The compares do not gate the DTLB or D-cache request: WB
cancels the access of a fired op (below), so no compare is in a request
valid of its cycle. The cost: a matched access looks up the DTLB (a DTLB
miss is counted by event 41) and a load reads the D-cache and may take a
bank-conflict slot; no page walk, MSHR, refill or I/O access follows.

SQ search (``wh_lsu_sq_search``), for a load:

#. Per SQ entry e, in parallel: ``older[e]`` (e lies in ``[sq_head,
   load.sq_ptr)``: two compares of 5-bit indices with the two wrap cases),
   ``match[e]`` = ``off[e] == vaddr[11:3]`` and ``(mask[e] & load_mask) !=
   0``, ``cand[e]`` = ``valid & addr_valid & !fault & !io & (mem_op != LR) &
   older & match``; ``cover[e]`` = ``(load_mask & ~mask[e]) == 0`` and the
   entry is a plain store with its data.
#. Youngest older candidate: the highest candidate index below the load's
   ``sq_ptr`` index, else the highest candidate at or above it (the older
   entries in that range lie before the wrap). Two find-last-set encoders and
   a 2:1 select.
#. One-hot select of the candidate's data, page number, ``cover`` and index,
   registered into WB as ``fwd_sel``, ``fwd_ok_pre`` (cover), ``fwd_ppn``,
   ``fwd_data``, ``fwd_idx``.
#. ``stset_wait`` = ``mwhctl.store_set_en`` and the load has a prediction
   and SQ entry ``pred_idx`` lies in ``[sq_head, load.sq_ptr)`` and has no
   known address (a 24:1 select of the unknown-address vector and an index
   range test, in parallel with the compare). Any other older store of
   unknown address is passed: the ordering check finds the loads that should
   not have passed it.

The search compares only the page offset because the physical page number
arrives in WB. The youngest older store with the same page offset and
overlapping bytes is checked in WB against the load's physical page number
(one 28-bit compare): equal, covering and with data, it forwards; otherwise
the load waits for that store to leave the SQ. This is correct: any older
store that truly overlaps also matches the page offset, and a younger true
match would have been selected instead; a candidate on another physical page
(the same offset in another page) only delays the load until that older store
drains.

WB stage
~~~~~~~~

WB decides for the op in it, in priority order (``live`` = not killed by this
cycle's kill and no flush):

Loads:

.. list-table::
   :header-rows: 1
   :widths: 32 28 40

   * - Condition
     - ``ld_resolve`` (speculative)
     - LQ state, completion, outputs
   * - not live
     - none
     - none (the kill or flush frees the entry)
   * - trigger fired (``trig``)
     - hit
     - ``LQ_DONE``; ``EXC_BREAKPOINT`` or the debug-entry code, ``tval`` =
       address; writes 0; ``s4_kill`` and the DTLB's ``req_kill`` cancel the
       miss handling
   * - misaligned
     - hit
     - ``LQ_DONE``; ``EXC_LOAD_MISALIGNED``, ``tval`` = address; writes 0
   * - DTLB miss
     - replay, ``REPLAY_DTLB_MISS``
     - ``WAIT_WALK``
   * - DTLB fault
     - hit
     - ``LQ_DONE``; the DTLB's code, ``tval``; writes 0
   * - I/O region, at the ROB head, head engine free
     - replay, ``REPLAY_DCACHE_MISS``
     - ``LQ_HEAD``; captured by the head engine
   * - I/O region otherwise
     - replay, ``REPLAY_DCACHE_MISS``
     - ``WAIT_IOHEAD``; ``complete.load`` with ``is_io`` (first pass)
   * - ``stset_wait`` (the predicted store has no address)
     - replay, ``REPLAY_FORWARD_FAIL``
     - ``WAIT_STSET`` on ``pred_idx``; ``load_wait_store``
   * - late conflict: a store wrote its address in the previous cycle (its WB
       was this load's TR, so the search could not see it), the store is
       older than the load, and page offset and bytes overlap
     - replay, ``REPLAY_FORWARD_FAIL``
     - ``LQ_READY`` (the re-execution sees the address)
   * - forwarding candidate: covers, has data, same page
     - hit
     - ``LQ_DONE``; data from the SQ; ``store_forward``
   * - forwarding candidate otherwise
     - replay, ``REPLAY_FORWARD_FAIL``
     - ``WAIT_SQFREE`` on ``fwd_idx`` (or ``LQ_READY`` if it has left)
   * - no cache response, or ``resp_replay`` bank conflict
     - replay, ``REPLAY_BANK_CONFLICT``
     - ``LQ_READY``
   * - ``resp_replay`` no MSHR
     - replay, ``REPLAY_DCACHE_MISS``
     - ``WAIT_MSHR``
   * - ``resp_err``
     - hit
     - ``LQ_DONE``; ``EXC_LOAD_ACCESS``; writes 0
   * - ``resp_miss``
     - replay, ``REPLAY_DCACHE_MISS``
     - ``WAIT_REFILL`` on ``resp_mshr``
   * - ``resp_hit``
     - hit
     - ``LQ_DONE``; data from the cache

A load that ends in ``LQ_DONE`` drives ``ld_wb`` (if ``pdst_valid``), and,
when it is not speculative, ``lsu_wakeup``. A replayed load drives neither.
A load that ends in ``LQ_DONE`` without a fault writes its ordering-check
record into the LQ: ``has_data``, ``ppn`` (DTLB response), ``off``, ``mask``,
and ``fwd`` with ``fwd_ptr`` when it forwarded (the wrap bit of the source
follows from the load's ``sq_ptr``: the source is older than the load).

Stores (including LR, SC, AMOs; ``exc`` codes are the load ones for LR):

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Condition
     - SQ update and completion
   * - not live
     - none
   * - trigger fired (``trig``)
     - ``addr_valid``, ``fault``; ``complete.store`` with ``EXC_BREAKPOINT``
       or the debug-entry code; the DTLB's ``req_kill`` cancels a walk
   * - misaligned
     - ``addr_valid``, ``fault``; ``complete.store`` with the misaligned
       exception
   * - DTLB miss
     - ``walk_wait`` (``xlate_pending`` again on ``walk_done``)
   * - DTLB dirty wait (page with D clear, store not at the ROB head)
     - ``dirty_wait``: no completion; when the entry is at the commit pointer
       and its ``rob_idx`` is the ROB head, ``xlate_pending`` is set again and
       the store is translated with ``req_nonspec`` (its walk sets D)
   * - DTLB fault
     - ``addr_valid``, ``fault``; ``complete.store`` with the fault
   * - LR, SC, AMO in the I/O region
     - ``addr_valid``, ``fault``; ``complete.store`` with a load (LR) or
       store/AMO access fault
   * - LR, SC, AMO otherwise
     - ``addr_valid``, ``ppn``; captured by the head engine (it is the ROB
       head: the scheduler issues these only there)
   * - store in the I/O region, at the ROB head, head engine free
     - ``addr_valid``, ``io``, ``ppn``; captured by the head engine
   * - store in the I/O region otherwise
     - ``addr_valid``, ``io``, ``ppn``; ``complete.store`` with ``is_io``
       (not on a head pass)
   * - store
     - ``addr_valid``, ``ppn``; ``complete.store``

Result data path: the raw doubleword is ``fwd_data`` when ``fwd_sel`` (a flop
from TR), else ``resp_data``; it is shifted right by ``8 * vaddr[2:0]`` and
sign- or zero-extended from the access size (an FLW fills bits 63:32 with
ones instead: `FP loads and stores`_); a head write-back takes the head
engine's final value instead; faults force 0.

Timing of S+4
~~~~~~~~~~~~~

The forwarding select, the candidate's data and its page number are
registered at the end of S+3, so S+4 contains, after the cache's way select:
one 2:1 multiplexer whose select is a flop, the byte alignment (an 8:1
multiplexer per byte, three levels), the extension (a 4:1 choice of the sign
byte and a fill select, about three levels), the zero force and the final
head/load 2:1 multiplexer: about 8 gate levels after ``resp_data``, ending in
execute's ``R_LOAD`` register. The page-number check (a 28-bit equality from
the DTLB's output register, about 5 levels) runs in parallel with the cache's
own tag compare and feeds only control: ``ld_wb.valid``, the resolution
register, ``lsu_wakeup`` and the LQ next state. ``s4_kill`` depends only on flops and the
DTLB response (no page compare), so it reaches the cache's MSHR logic early:
the store-set hold is a flop from TR, and the late-conflict test compares the
WB register with the previous cycle's store key (a 9-bit equality, a byte AND
and a 6-bit pointer test, about 5 levels).
Estimate: the cache's 8-way tag compare and way select are about 10 levels;
with the LSU's 8 and the wire to execute, the path is about 20 levels, which
fits 2.5 ns on ASAP7 at the slow corner where a 32-bit adder is quoted at 1.1
ns (roughly 12 levels). This has not been synthesized; it is a gate-level
estimate.

S+3 holds the SQ search: the page-offset compare (9-bit equality, about 4
levels) and byte overlap (3 levels) in parallel with the age mask (5-bit
compares), the candidate AND, two 24-bit find-last-set encoders (about 6
levels) and the 2:1 choice, and the one-hot 24:1 data multiplexer (about 5
levels): about 20 levels from the TR register and the RAM output (one 2:1
multiplexer in front), within the cycle by the same estimate. No sequential
search is made.

Other paths: the resolution depends on the cache's ``resp_hit`` in S+4 and
is registered in the LSU: the whole core's synthesis measured the path from
the D-cache's tag macro through the hit, the LSU and the scheduler's
speculative-set registers and free count at -1,360 ps, and into execute's
waiting station at -285 ps (syn/README.rst), so ``ld_resolve`` is sent in
S+5. ``lsu_wakeup.valid`` also depends on ``resp_hit``; into the scheduler's
ready registers and tag ready table in the same cycle the same netlist
measured -885 ps and -711 ps (the broadcast qualifier of every source
comparator and of dispatch), so it is registered as well and sent in the
cycle after ``ld_wb``, which costs a non-speculative consumer one cycle.
``complete_*`` are registered.

Store pipeline
--------------

A store from P5 granted in t has AG in t+2 (``st_valid``; a store tail from
lane 1 in t+3 with the address computed), TR in t+3 (DTLB request), WB in
t+4 (SQ address write), and ``complete.store`` in t+5 (registered). This is
one cycle later than the architecture table's completion in t+4, which only
delays the retirement of a store by a cycle. If the store does not get the
S+3 slot, it waits in the SQ with ``xlate_pending`` and takes a later slot
(through the VA RAM); it then completes later. Stores have no register
result and no wakeup.

AG writes ``off`` = address bits 11:3, ``mask`` = the size's byte mask
shifted by address bits 2:0, ``data`` = ``st_data`` shifted left by ``8 *
address[2:0]``, and the VA RAM. The store's address becomes visible to the
SQ search at the end of its WB (``addr_valid``); data is always written
before (AG, or the next cycle on the late-data path), so an entry with
``addr_valid`` also has its data.

FP loads and stores
-------------------

FLW and FLD take the load pipeline (P4), FSW and FSD the store pipeline (P5),
with the LQ and SQ entries, timing, forwarding, ordering check, store-set
prediction, misalignment rule (a word or doubleword at an address that is not
a multiple of its size traps) and I/O handling of the integer accesses of the
same size. What differs:

* Register class. The destination of FLW and FLD is in the FP register file:
  dispatch marks the allocation (``lsq_alloc_t.fp``) and the scheduler's uop
  (``ld_uop.pdst_fp``). AG writes ``pdst_fp`` with ``pdst`` into the LQ's VA
  RAM word and the TR register (``lsu_op_t.fp``), so that every path that
  writes a load's result carries it: the pipeline's first pass (hit or
  forwarding), a re-execution from the LQ after a miss, a refill, a walk, a
  forwarding wait, a store-set wait or a lost slot (the class read from the
  VA RAM with the register number), and the head engine's write-back of an
  uncached load (the class captured from WB, ``head_cap_t.fp``, returned on
  the H request of the slot arbiter). ``ld_wb.fp`` and ``lsu_wakeup.fp``
  (registered with the tag) give it to the FP file and to the scheduler,
  whose tag is the pair (class, register). Ops of the store pipeline with a
  destination (LR, SC, AMOs) always write the integer file. ``ld_resolve``
  names a speculation slot, not a register, and is the same for both
  classes, as is the speculative wakeup the scheduler makes itself.
* NaN-boxing. An FLW writes its word with bits 63:32 set to ones, whatever
  the word's sign and ``mem_unsigned``: ``load_extract`` takes a
  ``nan_box`` input that replaces the sign bits of a word, after the
  alignment shift. The boxing is applied to the doubleword the load took,
  whether it came from the cache or was forwarded from an older store in
  the SQ (an FLW forwarded from an integer SW is boxed too; the SQ holds
  bytes, not classes), and by the head engine to an uncached FLW. FLD writes
  the 64 bits it read. A load that faults writes zero, as an integer load
  does; its instruction traps, so the value is never read.
* FP store data. Execute reads FSW's and FSD's data from the FP file and
  sends 64 bits on ``st_data``; the SQ stores the bytes of the access size
  (FSW the low 32 bits, like SW), so forwarding, drain, the uncached path
  and the ordering check see an FSW as an SW and an FSD as an SD. Stores
  have no result, so nothing in the store pipeline depends on the class.
* No AMO. FP accesses are never LR, SC or AMOs (the checker asserts that an
  allocation with ``fp`` is a plain load or store of a word or doubleword);
  an FP store is never a pair's tail, so its address is never computed by
  lane 1.

Timing: the box takes the place of the sign-fill bits of a word (the fill is
``nan_box | (~is_unsigned & sign)``), so the S+4 data path keeps its gate
levels (`Timing of S+4`_); the class bit goes through the same registers as
``pdst``.

Ordering check
--------------

A load passes older stores whose address is unknown (unless the predictor
holds it), so it may read a value that such a store replaces. The check runs
when a store writes its address into the SQ and marks the oldest load that
read a stale value; the ROB flushes from that load when it reaches commit and
refetches it (ROB chapter, "Completion" and "Events at commit"), and the
predictor is trained.

Search (``wh_lsu_order``), in the WB cycle t of a store, SC or AMO whose
translation writes a cacheable address (``SQ_UPD_ADDR``, not I/O; LR writes
nothing; a fault writes nothing). The key is the store's SQ position
(``qptr_of(sq_idx, sq_head)``), physical page (the DTLB response), doubleword
``vaddr[11:3]`` and byte mask, all from the WB register and the DTLB's output
register. Per LQ entry, in parallel (a CAM over at most 32 entries of flops):

* the entry is valid and ``has_data``;
* the store is older than the load: ``qptr_lt_n(store, entry.sq_ptr)``;
* the load's data is stale for this store: it came from the cache, or from a
  source F older than the store (F has left the SQ: ``!qptr_in_queue(F,
  sq_head)``; or ``qptr_lt(F, store)``). A load that forwarded from a store
  between the late store and itself took the bytes that stay after both
  (forwarding needs a store that covers the load);
* overlap: equal ``ppn`` and ``off``, and a common byte.

The oldest hit (circular priority from the LQ head: the lowest hit index at
or above the head index, else the lowest) is registered as a one-hot vector,
dropped by a kill of that entry or a flush in t. In t+1 the record of that
load (``rob_idx`` through a one-hot multiplexer from the LQ flops,
``order_violation`` = 1) goes out on ``complete.load``, dropped by a kill of
the load or a flush in t+1; ``perf.order_violation`` pulses with it, and the
load's and the store's SSIT indices go to the predictor.

Why one cycle is enough, and why nothing is missed:

* ``complete.load`` is free in t+1: the WB slot held the store in t, so no
  load completion is registered for t+1 (assertion ``a_ov_port``).
* The store's own completion is registered from the same WB cycle and also
  goes out in t+1 (an SC or AMO completes later, from the head engine). So
  the record reaches the ROB no later than the store's completion. The load
  is younger than the store and retires only after it; the store retires at
  the earliest in t+2, after its completion. Hence the load cannot commit
  between the store's address write and the mark. The LQ needs no mark of its
  own: only loads that have already produced data (and completed) are
  marked, and a marked load never re-executes.
* Loads whose WB was at or before t-1 have ``has_data`` in the flops in t.
  No load is in WB in t (the store is). A load in TR in t searched the SQ
  before the store's address was visible (from t+1): in its WB, t+1, it is
  replayed when the store is older and page offset and bytes overlap (the
  late-conflict row of `WB stage`_; no page compare, so ``s4_kill`` depends
  only on flops); its re-execution sees the address. A load with TR in t+1 or
  later sees the address and forwards from the store, or from a younger one,
  or waits: it never meets the stale-data condition.
* The condition does not depend on when the search runs, so a record is
  never a false one because of timing: a false record can come only from a
  load that is already stale.

Timing of t (WB): the key comes from flops and the DTLB output register; per
entry a 28-bit and a 9-bit equality and a byte AND (about 6 gate levels), in
parallel with three 6-bit pointer tests (about 4), the AND (1), the circular
find-first over 32 bits (about 7) and the kill AND into the one-hot register:
about 15 levels. t+1: a 32:1 one-hot AND-OR of 7 bits (about 6 levels) from
flops into the ROB's completion decode. Not synthesized; a gate-level
estimate by the rule of `Timing of S+4`_.

Store-set predictor
-------------------

``wh_lsu_ssp`` holds, in flops:

* SSIT: ``ssit_entries`` entries (1,024 at vision-host, 64 at bringup-min) of
  a valid bit and an SSID (``log2 lfst_entries`` bits), indexed by
  ``ssit_hash(ssp_pc)``: PC bits 20:1 of the load or store folded by XOR into
  ``log2 ssit_entries`` bits (PC bit 1 + i into index bit i mod the index
  width). The PC is a static property of the instruction, so a trained pair
  is recognised on every later execution. The valid bits are a vector of
  flops (cleared in one cycle); the SSIDs, 1,024 x 4 = 4,096 bits at
  vision-host, are a flop array at the flow's 4,096-bit limit for inferred
  arrays (not over it), read by ``decode_width`` slots a cycle, which no
  one-port RAM macro could serve;
* LFST: one entry per store set (``lfst_entries`` = 2 to the SSID width: 16
  at vision-host, 4 at bringup-min), each a valid bit and the SQ index of the
  youngest dispatched store of the set whose address is not yet written.

Lookup, in two registered stages after DS, for every load and store of the
group (LR, SC and AMOs take part as stores: their address is written in the
store pipeline's WB like a store's, which clears their LFST entry):

#. DS: the slot's SSIT index is computed and registered (P1).
#. P1 (DS+1): SSIT read (one ``ssit_entries``:1 select of 5 bits per slot),
   registered (P2).
#. P2 (DS+2): a load with a valid SSID takes the LFST entry of its set, or the
   SQ index of the youngest older store of the same group in the same set; a
   store with a valid SSID writes its SQ index into the LFST entry of its set
   (the youngest of the group wins). The prediction of each load (valid and
   SQ index) is written into its LQ entry at the end of P2, and sent to the
   scheduler as ``stset_hold`` unless the store writes its address in that
   cycle.

A kill or a flush in P1 or P2 drops the groups in those stages (their loads
carry no prediction, their stores do not update the LFST): a prediction is a
hint, and speculation stays correct without it. A flush clears the LFST. A
kill clears the LFST entries that name a store it removes (the SQ's killed
entries of that cycle, ``sq_killed``): such a store's SQ index is then given
to a store younger than later loads, and a hold on it could wait for a store
that depends on the load. An entry naming a store older than the killed branch
stays, so the loads fetched after the kill still wait for that store (a loop
whose store address is late keeps its prediction across a misprediction of
its own branch). An LFST entry therefore always names a store dispatched
before every load that reads it and whose address is not written, so a hold
always ends. A store's address write (or
fault) clears the LFST entries that name its SQ index, so that later loads of
the set do not wait for a store that has executed.

Hold: the scheduler holds a predicted load out of select (scheduler chapter,
"Store-set hold") until ``st_addr`` names the store. A load granted before its
hold arrives (in the two cycles after its DS) is held by the LSU as before: it
reads its prediction from the LQ in AG (with ``sq_ptr``), a re-executed load
with its select; TR tests it (``stset_wait``, `TR stage`_); WB replays the
load (``ld_resolve`` replay, ``REPLAY_FORWARD_FAIL``) into ``WAIT_STSET``; the
LQ re-executes it once the store's address is in the SQ, and it then forwards
the store's data (the store's data is always written before its address: AG,
or the next cycle on the late-data path, while the address is written in WB
at the earliest one cycle later), or waits for it to drain on a partial
overlap. A load held by the scheduler reaches TR after the store's address
write, so the TR test finds the address and it does not wait again.

Event 25 ("loads held by the store-set predictor", ``perf_lsu_t.
load_wait_store``) counts, per cycle, the holds sent to the scheduler and the
loads that the TR test makes wait (0 to ``decode_width`` + 1). Event 37 counts
the ordering-violation records.

Prediction timing: a load whose AG is earlier than DS+3 reads no prediction
(it speculates). In the core, AG is at DS+3 at the earliest (SL in DS+1,
RF in DS+2), so every load sees its prediction.

Training, on each ordering-violation record (t+1): T1 registers the load's
and the store's SSIT indices; T2 reads both SSIT entries and writes both with
one SSID: the smaller of the two when both are valid, the valid one when one
is, else a new SSID from a round-robin counter. Not trained while
``store_set_en`` = 0.

Periodic clear: a free-running 16-bit counter clears every SSIT valid bit
once every 65,536 cycles (architecture chapter, "Memory ordering" and
"Decisions after the first integration"), so that a pair that no longer
conflicts stops delaying its load; a recurring alias is learnt again at its
next violation.

``mwhctl.store_set_en`` (bit 2) = 0: no load waits on a prediction (the TR
test is gated with it, WB gates the wait found in TR with the enable of its own
cycle, so a write of ``mwhctl`` between the two stages applies at once, and no
hold is sent) and the predictor is not trained. The lookup still
runs. ``load_spec_en`` does not concern the predictor (it selects the
speculative wakeup of consumers).

Store drain
-----------

``wh_lsu_drain`` owns ``sq_drain``. Each cycle, if ``sq_drain`` is before
``sq_commit`` (the entry is committed):

* a plain cacheable store: ``req_valid`` with ``req_paddr`` = ``{ppn, off,
  000}``, ``req_data``, ``req_mask`` from the entry (a multiplexer at a
  registered pointer); on ``req_ready`` the SQ index is pushed into the
  outstanding FIFO (``wh_fifo_sync``, ``NSQ`` deep) and ``sq_drain``
  advances;
* an entry whose effect is already done (uncached store, LR, SC, AMO):
  ``sq_drain`` advances without a request.

``done`` pops the FIFO and sets ``drained`` of that entry. One store is
requested a cycle; ``done`` is in request order. A store's SQ entry forwards
until it is freed, at least one cycle after ``done``, so a load whose S+3 is
after ``done`` reads the bytes from the array or the MSHR (the D-cache
guarantees that a load after ``done`` sees them). Flushes do not affect the
drain.

FENCE and sq_empty
~~~~~~~~~~~~~~~~~~

``sq_empty`` (registered, from the next-state pointers) is high when no
committed store is left: ``sq_head == sq_commit``. Uncommitted entries are
not counted: a FENCE waits at the ROB head, where every older store is
committed, and younger stores dispatched behind it are in the SQ
uncommitted, so counting them would never let it retire. After a flush only
committed stores are left, so the debug halted status (which uses
``sq_empty``) sees the drain of all stores.

Head engine
-----------

``wh_lsu_head`` performs, one at a time, the accesses that are made only when
the instruction is the oldest in the ROB: uncached (I/O region) loads and
stores, LR, SC and AMOs.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - ``H_IDLE``
     - Nothing in progress. Triggers: (a) the LQ head entry is in
       ``WAIT_IOHEAD`` and is the ROB head: it is set ``LQ_READY`` to
       re-execute (its physical address is obtained again through TR and WB)
       and the engine goes to ``H_LD_XLATE``; (b) the SQ entry at
       ``sq_commit`` is an uncached store with its address, not performed,
       not waiting for or in a translation (``xlate_pending``, ``walk_wait``,
       ``busy``), and is the ROB head: it is set ``xlate_pending`` with
       ``head_pass`` and the engine goes to ``H_ST_XLATE``. If that
       translation misses the DTLB, the engine returns to ``H_IDLE`` and the
       store retranslates after the walk; without the ``busy`` condition the
       trigger would fire again while that translation is in TR or WB, and
       both passes would perform the store.
   * - ``H_LD_XLATE``, ``H_ST_XLATE``
     - Waiting for the op's WB.
   * - capture
     - From WB (in ``H_IDLE`` or the two states above): physical and virtual
       address, size, signedness, ``mem_op``, ``pdst``, ``pdst_valid``, the
       register class ``fp`` (an uncached FLW or FLD), ``rob_idx``, LQ and SQ
       index. Uncached accesses go to ``H_REQ``;
       LR, SC and AMOs to ``H_DRAIN``.
   * - ``H_DRAIN``
     - Waits until every older store has drained (``sq_head == sq_commit``).
       SC: the reservation is checked and cleared; without a valid
       reservation for the SC's line the result is 1, the SQ entry is marked
       drained and no request is made. Otherwise to ``H_REQ``.
   * - ``H_REQ``
     - ``req_valid`` until ``req_ready``.
   * - ``H_RESP``
     - Waits for ``resp_valid``. ``resp_err``: ``lsu_head`` completes with
       ``EXC_LOAD_ACCESS`` (uncached load, LR) or ``EXC_STORE_ACCESS``
       (uncached store, SC, AMO), ``tval`` = virtual address. Otherwise the
       result is formed (uncached load: selected and extended by size and
       signedness, an FLW NaN-boxed; LR, AMO: selected and sign-extended; SC: bit 0 of
       ``resp_rdata``, 0 when the cache wrote, 1 when the SC failed there
       because its line had left the cache), the SQ
       entry is marked drained (stores, SC, AMO; LR too), LR sets the
       reservation; with a destination register the engine goes to ``H_WB``,
       else ``lsu_head`` completes.
   * - ``H_WB``, ``H_WB_PIPE``
     - Requests the S+3 slot (H); once granted, the op passes TR and WB
       without a DTLB or cache request, drives ``ld_wb`` and ``lsu_wakeup``
       (with the captured class: an uncached FP load writes the FP file)
       in WB and completes on ``lsu_head`` from there.
   * - ``H_DISCARD``
     - A flush came while a request was accepted: waits for the response and
       drops it.

Uncached accesses do not wait for older stores to drain: older cacheable
stores cannot overlap an I/O address, and no other agent observes cacheable
memory (architecture, "Memory ordering"). A flush (not expected while a head
access is in progress, since the ROB does not take an interrupt at such a
head) drops a request not yet accepted; the request is withdrawn in the cycle
after the flush.

LR/SC reservation
~~~~~~~~~~~~~~~~~

One reservation: ``res_valid`` and the 64-byte line address (physical bits
39:6). LR sets it when its access returns without error. Every SC clears it
(whether it succeeds or not) when the SC reaches ``H_DRAIN``'s check. A flush
with ``kind`` ``FLUSH_TRAP`` or ``FLUSH_DEBUG`` (exception, interrupt, debug
entry) clears it. The D-cache's eviction notice (``evict_valid`` with the
line address ``evict_line`` of ``wh_dcache_head_if``) clears it when the
line matches, also in the cycle of the LR's response (a line replaced after
the LR's lookup). Stores and AMOs of this hart, ``FLUSH_XRET`` and
``FLUSH_REFETCH`` do not clear it. An SC whose line has left the cache also
fails in the D-cache, which closes the few cycles between a replacement and
its notice (D-cache chapter, "Reservation"). After an LR the D-cache keeps
the line for 128 cycles, so that a constrained LR/SC loop completes under
eviction pressure (test ``top_*_lrsc_evict``).

The reference model does not model evictions: it expects an SC to succeed
whenever its own reservation is valid, so an SC that fails in the core
because its line was evicted (an unconstrained loop, or loads that conflict
with the line between the LR and the SC) is reported as a mismatch by the
model; see the README's known issues.

Kill, flush and replay
----------------------

* Branch kill (cycle r+1): LQ and SQ entries with the bit are freed; the ops
  in AG, TR, WB, the bumped-load records and the late-data register with the
  bit are dropped (no request, output, completion or ``ld_resolve``).
  ``resolve`` clears the mask bit everywhere (entries, stages, and the
  allocation of the cycle).
* Flush: all uncommitted state is dropped in the cycle it is seen, except a
  head access already accepted by the D-cache (``H_DISCARD``); committed
  stores keep draining. The predictor's lookup stages and the LFST are
  cleared (the SSIT is kept).
* Ordering check: the registered hit is dropped by the kill of its load or a
  flush in the search cycle, the record by the kill of its load or a flush in
  the next cycle.
* Squash: a load or store reaches AG (its EX cycle) with at most the slots
  that resolve in that cycle, and execute removes it from ``ld_valid`` or
  ``st_valid`` when one of them replays (execute chapter, "Speculative load
  sets"); ``ld_resolve`` is a register, so that squash is a slot decode and an
  AND in front of the slot arbiter. ``wh_lsu_issue_if`` carries no
  speculative load set and the LSU itself never squashes a load.

Deadlock freedom: a load waits only for older stores (the address of the
predicted store, the drain of a partial-overlap source), for the D-cache or
the MMU, or for the ROB head; older stores
translate in a bounded time through the slot arbiter's starvation rule and
drain after they commit, which does not depend on the waiting load. The
head engine serves only the ROB head.

Performance events
------------------

``perf_lsu_t``: ``store_forward`` (registered: a load completed with SQ data
in the previous cycle), ``order_violation`` (an ordering-violation record on
``complete.load`` in this cycle; from the registered select), ``load_wait_store``
(registered: a load was held by the predictor in the previous cycle's WB).

Assertions
----------

``dv/assert/wh_lsu_chk.sv`` (bound by the bench):

* allocation slots packed, indices consecutive from the published tails,
  never more than the free counts; commit slots consecutive from the LQ head
  and SQ commit pointer;
* free counts at most N; ``sq_empty`` only with no committed entry;
* drain request and head request held stable until accepted (the head
  request may be withdrawn only after a flush); at most one head request
  outstanding, responses only when one is;
* ``done`` only with an outstanding drain;
* the late-data rule of ``st_data_valid``;
* ``ld_resolve`` replay never in the cycle after a speculative ``ld_wb``
  (an ``ld_wb`` without ``lsu_wakeup``); ``lsu_wakeup`` only in the cycle
  after the ``ld_wb`` of the same register; no ``ld_wb``, ``ld_resolve`` or completion
  in the cycle after a flush;
* one-hot internal selects: the slot arbiter grant, the forwarding candidate,
  the re-execution select, the drain ``done`` target and the ordering-check
  select;
* the ordering-violation record never with a WB load completion, only in the
  cycle after a store address write, only for a load in ``LQ_DONE``, and with
  the ``order_violation`` event; a ``WAIT_STSET`` wait only with
  ``store_set_en``, and ``load_wait_store`` only after one;
* FP accesses: an allocation with ``fp`` is a plain load or store (not an
  AMO) of a word or doubleword; a load arrives in AG with the register class
  of its allocation; ``ld_wb.fp`` only for a load (of the pipeline, or an
  uncached one written back by the head engine); every FLW result that does
  not fault has bits 63:32 all ones (pipeline and head paths);
  ``lsu_wakeup.fp`` equals the ``ld_wb.fp`` of the write it follows.

The checker file binds itself into every ``wh_lsu`` (the bind is at the end
of the file), so a bench only adds the file to its list.

Verification
------------

Unit test ``lsu`` (``tb_lsu``, ``dv/unit/lsu``), in both configurations, with
the checker bound. The bench plays dispatch, the scheduler and execute (loads
and stores issued out of order with random delays, store tails with computed
addresses, speculation on and off), the ROB (in-order completion tracking,
commit, traps, random flushes, and the refetch flush at a load that carries an
ordering-violation record), the branch unit (random kills and correct
resolutions), the MMU (page mapping with two virtual pages on one physical
page, random DTLB misses and walks, page faults, the I/O region) and a D-cache
stand-in behind the three D-cache interfaces (random hits, misses, bank
conflicts, MSHR-full replays, refills, drain back-pressure and ``done``
delay, uncached and AMO accesses with random latency and bus errors). Memory
instructions carry an FTQ index from a pool of 8, and ``store_set_en`` is
toggled at random flushes. A program-order memory model checks every
committed load's value (so a load that read a stale value without a record
fails), every head access's value, the order and content of every drained
store, the exception codes and values, and the final memory image; overlaps
of all sizes and offsets are drawn on a small address pool. It requires at
least one ordering-violation record, one refetch flush from one and one
store-set wait in each configuration. It also requires at least one SC that
succeeds and one that fails: after an LR retires, the bench plays a constrained
LR/SC sequence in 60 % of the cases (up to four instructions that cannot trap,
then an SC of the LR's address and size), besides the SCs of random
addresses.

Unit test ``lsu_order`` (``tb_lsu_order``, ``dv/unit/lsu``), both
configurations, checker bound, deterministic DTLB and D-cache stand-ins. Its
directed scenarios (header of ``tb_lsu_order_harness.sv``): a load that passed
a store of unknown address gets its record no later than the store's
completion, and the event pulses; the same pair (the same static PCs) is then
held (store and load in two dispatch groups, and in one): the LSU sends the
scheduler a hold of the load naming the store's SQ index and reports the
store's address write on ``st_addr`` (not before it), and, as the bench issues
the load anyway, replays it and forwards the store's data once the address is
known; a load at another PC with the same store is not held and violates;
with ``store_set_en`` = 0 the pair violates again; no
record for other bytes of the doubleword, for the same offset on another
physical page, or for a load that forwarded from a store younger than the late
store; a record when the source is older than it; a load in TR in the store's
WB cycle replays and forwards; after the periodic clear the pair is not held.

Run for the integer release, before the FP accesses were added to the bench
(``make test TESTS="lsu lsu_order"``, seed 1, with the PC-indexed predictor
and the scheduler hold): both pass. ``lsu``: vision-host
53,764 cycles, 5,958 instructions retired, 849 ordering-violation records (61
refetch flushes from them; most marked loads were removed first by a kill, trap
or other flush), 3,564 store-set waits, 1 SC success; bringup-min 44,729
cycles, 6,760 retired, 108 records (44 flushes), 132 store-set waits.
``lsu_order``: scenarios A to G pass in both configurations. Three faults
planted in a copy of the RTL of the previous release were each caught by
``lsu_order``: no late-conflict replay (scenario E: stale value), no
prediction from the LFST (B1: the load is not held), no store older than any
load in the search (A: no record); they were not applied again to this
release's RTL.

The end check of ``lsu`` failed after the reservation work (SC result from the
D-cache, eviction notice) was integrated: no SC succeeded at vision-host (SC ok
0, fail 44, seed 1). Analysis of that run: the bench's expectation (this
chapter's reservation rules: set by the LR, cleared by every SC and by a trap
or debug flush, kept over the other flushes) and the RTL agreed on every SC
result that the bench checks; no SC of the run had a valid reservation for its
line. The cause was the stimulus: the bench takes every retired AMO, LR and SC
as serializing and flushes everything younger (a refetch flush), so an SC
dispatched behind its LR was always removed, and the next SCs, drawn at random
and often far later, came after a trap had cleared the reservation. Neither the
RTL nor the expectation was wrong; the stimulus now makes the constrained
sequence after the LR's retirement (above). ``make test TESTS=lsu`` (seed 1,
integer release): vision-host SC ok 25, fail 55; bringup-min SC ok 29, fail
55; every value, order and exception check passes, and so does the end check.

FP loads and stores in ``lsu``: a word or doubleword load or store of the
random stream is FLW, FLD, FSW or FSD with probability 0.35, drawn from a
random stream of its own (the other draws of a seed are those of the integer
bench; their timing differs, since an FP load always has a destination); an
FP store is
never a store tail (no computed address) and never takes the late-data path.
The bench's model gives FLW its word with bits 63:32 set, FLD its doubleword;
it checks ``ld_wb.fp`` against the instruction's class on every write and
``lsu_wakeup.fp`` against the class of the write it follows, and requires, in
each configuration, an FP load and an FP store retired, an uncached FP load,
and an FLW that forwarded from an integer store (the bench finds the
forwarding store from the design's WB record, for the count only).
``make test TESTS="lsu lsu_order"`` (seed 1), both pass. ``lsu``: vision-host
55,666 cycles, 5,944 retired, 334 FP loads retired (36 uncached, 145 FLW
forwarded from an integer store), 322 FP stores, 840 ordering-violation
records (67 flushes), 3,621 store-set waits, SC ok 24, fail 53; bringup-min
42,789 cycles, 6,870 retired, 361 FP loads (40 uncached, 10 FLW forwarded from
an integer store), 292 FP stores, 97 records (38 flushes), 102 store-set
waits, SC ok 27, fail 55. ``lsu_order`` drives integer accesses only. Three faults planted in a copy of the RTL (deliberate
test faults, not in the product) were each caught by ``lsu``: no NaN-boxing in
the WB data path (``a_nan_box``), no NaN-boxing of an uncached FLW in the head
engine (``a_nan_box``), and the register class dropped on the re-execution path
from the VA RAM (the bench's ``ld_wb`` class check).

The bump case of the slot arbiter is required only where the LQ has more than
``STARVE_LIMIT`` entries: a bump needs new loads in five consecutive cycles,
each with its own LQ entry, which an LQ of four entries cannot hold.

Lint: Verilator ``-Wall`` and slang (``lint/slang.flags``) of ``wh_lsu`` alone
in both configurations report nothing in ``rtl/lsu`` (the unconnected
interface signals of a unit linted alone aside). With the FP accesses,
Verilator ``-Wall`` and slang of ``wh_core`` in both configurations (the
commands of ``make lint``) report nothing in ``rtl/lsu``; what they report
is in the F and D signals of other units (interfaces and execute), and
Verible's format check passes on every file of the unit and its bench.

``tb_lsu`` with seed 2 (outside the test list; run before the constrained
LR/SC sequences were added, not run again since): every value, order and
exception check passes in both configurations (vision-host 949 records, 3,200
store-set waits; bringup-min 81 records); the run still fails because no SC
succeeds in vision-host (0 of 57), one of the bench's required cases: the
random stream seldom keeps a reservation from an LR to a later SC through the
traps and flushes between them. This is a limit of the stimulus, not of the
unit (the model agrees with every SC result).

Top-level tests run on the integer core with these FP changes (``make test``,
one configuration at a time): ``top_*_rv64i_alu``, ``top_*_random_s1``,
``top_*_pmu_events`` and ``top_*_pmu_csr`` in both configurations pass.

Not run: synthesis and timing (the timing figures in this chapter are
gate-level estimates), other seeds of the unit benches, the other top-level
tests.
