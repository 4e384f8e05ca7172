Scheduler microarchitecture
===========================

This chapter specifies the scheduler in ``rtl/issue`` (top module
``wh_issue``): the unified issue queue (IQ), its two-stage wakeup/select loop,
the payload store, the speculative load dependence tracking with replay, the
deadlock breaker and the last-arriving-operand feedback, for the integer ports
P0 to P5 and the FP ports P6 and P7. It refines the architecture chapter's
sections "Wakeup and select loop", "Pair timing", "Other fixed latencies",
"Load timing", "Issue ports", "Macro-op scheme", "Load speculation and replay"
and "F and D", and the F and D integration chapter's sections "FP pairs", "FP
issue ports" and "Timing". The rules in `Scheduling rules`_ are complete
enough to build a cycle-exact reference model from; the unit test does that.

The scheme follows the dissertation *Macro-op Scheduling and Execution*,
chapter "Macro-op Scheduling": section "Queue stage and insertion policy" for
the pending bit, section "Instruction Scheduling Logic for Macro-op
Scheduling" (wakeup logic, select logic) for a pair's single tag and its
blocked issue slot, section "Pipeline Considerations" for sequencing and for
branch and load mis-speculation handling, and section "The effects of
last-arriving operands" for the feedback. The replay scheme is the
issue-queue-based selective replay of the same dissertation's chapter
"Experimental Framework", section "Speculative scheduling and replay": an
entry leaves the IQ only when its issue can no longer be replayed.

Status: written before the RTL; the FP part (`FP ports and FP pairs`_) was
added with the F and D integration. What was run is listed in `Verification`_.

Overview
--------

.. code-block:: text

     wh_iq_alloc_if (DS)        wh_wakeup_if, wh_branch_if, wh_flush_if, wh_commit_if
          |                                  |
   +------v--------+  tag ready   +----------v-----------------------------------+
   | wh_issue_alloc|<-- tables -->| wh_issue_entry x N  (control, 3 source CAMs) |
   | free entries, | (wh_issue_   |   ready bits (WK, registered)                |
   | DS readiness, |  ready_table,+---------+------------------------------------+
   | pending pair  |  int and FP)           | requests
   +------+--------+              +---------v----------+
          | write                 | wh_issue_select    |  age matrix, 8 selectors,
          v                       | port blocks, result|  registered issue control
          |                       | slots, grants      |
   +--------------+  grant (SL)   +---------+----------+
   | wh_issue_    |<--------------------------+
   | payload      |  head+tail flops, read at SL, issue registers (RF) --> wh_issue_if
   +--------------+
                                  +--------------------+
                                  | wh_issue_wake      |  fixed-latency broadcast
                                  | (per-port delay    |  pipelines, effective
                                  |  lines, bus)       |  broadcast bus (11 tags)
                                  +--------------------+

The IQ has ``iq_entries`` entries (48 in vision-host, 8 in bringup-min); a pair
is one entry. An entry holds up to three source tags (the head's two sources
and the tail's own source, or for an R4 FMA head its three sources), one
destination tag (the single instruction's physical destination, or the head's
for a pair: the MOP tag), its port, its branch masks and its speculative load
set. A tag is a register class (integer or FP) and a physical register number;
a broadcast wakes only sources of its own class. The payload (the ``exe_uop_t`` of
the head and of the tail and the tail's link) is held in flops beside it.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 24 16 16 44

   * - Parameter
     - vision-host
     - bringup-min
     - Meaning
   * - ``CFG.iq_entries`` (N)
     - 48
     - 8
     - IQ entries; a pair is one entry.
   * - ``CFG.decode_width`` (W)
     - 4
     - 2
     - Dispatch slots a cycle (``wh_iq_alloc_if`` WIDTH).
   * - ``CFG.phys_regs``
     - 128
     - 48
     - Integer tags; size of the integer tag ready table.
   * - ``CFG.fp_phys_regs``
     - 96
     - 48
     - FP tags; size of the FP tag ready table.
   * - ``CFG.br_checkpoints``
     - 16
     - 4
     - Branch-mask bits in use.
   * - ``MUL_LATENCY``
     - 3
     - 3
     - Multiplier stages; set by the top to the execute unit's stage count.
   * - ``FMA_LATENCY``
     - 4
     - 4
     - FMA pipe stages (``wh_fpu_pkg``); set by the top.
   * - ``LD_SPEC_SLOTS``
     - 4
     - 4
     - Speculative load slots (``wh_core_pkg``).

``MUL_LATENCY`` is a module parameter of ``wh_issue`` (default 3, the value
agreed with the execute unit). The architecture chapter's latency table shows
a 4-stage multiplier (M1..M4, broadcast t+3); the top passes the execute
unit's actual stage count, and the broadcast follows it (`Broadcast timing`_).
The unit test runs vision-host with 3 and bringup-min with 4.

``FMA_LATENCY`` is a module parameter of ``wh_issue`` (default 4, the FPU's
``FMA_LATENCY``); the top is to pass the FPU package's value.

Elaboration checks (``$fatal``): ``cfg_check(CFG) == CFG_OK``; ``iq_entries``
between 2 and ``MAX_IQ_ENTRIES`` and at least ``decode_width``;
``MUL_LATENCY`` between 1 and 8; ``FMA_LATENCY`` between 2 and 4 (an FP
pair's broadcast delay 2 x ``FMA_LATENCY`` - 1 fits the 7-stage delay line);
``LD_SPEC_SLOTS`` at least 4 (the resolution delay, see `Speculative load
slots`_).

Pipeline
--------

Cycle names are those of the architecture chapter. The scheduler owns DS (the
IQ write), WK, SL and the RF-stage issue registers.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Scheduler work
   * - DS
     - Free entries chosen (the W lowest free indices, ``wh_prio_enc_multi``);
       each dispatched source gets its ready bit and speculative load set from
       rename's ready bit, the tag ready table, the broadcasts of this cycle
       and the other slots of the group; entry control and payload written;
       age-matrix allocation (slot 0 oldest). A pending pair is completed or
       released. The entry takes part in select from the next cycle.
   * - WK
     - The effective broadcasts of the cycle (at most 11 tags) are compared
       with every valid, not-ready source of every entry; the ready bits and
       sets are registered at the end of the cycle. Replays and hit
       resolutions of ``ld_resolve`` and branch kills are applied to the
       same registers in the same cycle.
   * - SL
     - Requests are formed from the registered ready bits, masked by the
       port blocks, the divider holds and the FP ports' result-slot
       reservations (registers); for each of the eight ports the age matrix
       grants the oldest requester; the grant is
       qualified by this cycle's flush, kill and replay; the payload of each
       granted entry is read with the grant and registered as the port's
       issue register; the entry is freed, marked issued, or split.
   * - RF
     - The issue registers drive ``wh_issue_if``; broadcasts with a 1-cycle
       delay are sent from them.

WK and SL are the same clock cycle for different entries: the broadcast
sources of a cycle are registers (the issue registers and the delay lines), the
ready bits they set are registered, and select reads only registered ready
bits. There is no path from a broadcast to a grant within one cycle.

Wakeup and select loop
~~~~~~~~~~~~~~~~~~~~~~

A single-cycle instruction granted in cycle t is in its issue register in t+1
and broadcasts its tag in t+1; the consumer's ready bit is set at the end of
t+1; the consumer is granted in t+2 at the earliest and executes in t+4. An
ungrouped chain of single-cycle instructions is granted every 2 cycles. A pair
granted in t also broadcasts in t+1; its head executes in t+2 and its tail in
t+3; the next pair of a grouped chain is granted in t+2 and its head executes
in t+4: one instruction a cycle.

Broadcast timing
~~~~~~~~~~~~~~~~

A broadcast in cycle B lets a consumer be granted in B+1 and execute in B+3.
For a producer granted in t:

.. list-table::
   :header-rows: 1
   :widths: 30 14 20 36

   * - Producer (wake kind)
     - Port
     - Broadcast in
     - Consumer's earliest EX
   * - ALU single, pair (MOP tag), JAL/JALR link (``WAKE_FIXED1``)
     - P0, P1, P2
     - t+1
     - t+4
   * - Split tail (ALU, branch, store; MOP tag, ``WAKE_FIXED1``)
     - P0/P1, P2, P5
     - t+1
     - t+4
   * - Multiply (``WAKE_MUL``)
     - P3
     - t + max(1, ``MUL_LATENCY`` - 1)
     - t + 2 + ``MUL_LATENCY`` (for ``MUL_LATENCY`` >= 2)
   * - Load, speculative (``WAKE_LOAD``, ``mwhctl.load_spec_en`` = 1)
     - P4
     - t+2 (the AGU cycle)
     - t+5
   * - CSR access with a destination (``WAKE_CSR``)
     - P0
     - t+2
     - t+5
   * - Divide
     - P3
     - ``div_wakeup`` cycle w
     - w+3
   * - Load with speculation off, load after a replay, LR, SC, AMO
     - P4, P5
     - ``lsu_wakeup`` cycle w
     - w+3
   * - FMISC, FCVT (FMV included; ``WAKE_FIXED1``)
     - P6, P7
     - t+1
     - t+4
   * - FMA single, split FP pair's tail (``WAKE_FMA``)
     - P6, P7
     - t + ``FMA_LATENCY`` - 1
     - t + 2 + ``FMA_LATENCY``
   * - FP pair (MOP tag, ``WAKE_FMA``)
     - P6, P7
     - t + 2 x ``FMA_LATENCY`` - 1
     - t + 2 + 2 x ``FMA_LATENCY``
   * - FDIV, FSQRT
     - P7
     - ``fdiv_wakeup`` cycle w
     - w+3
   * - Store, conditional branch, ``sfence.vma``, any instruction without a
       destination (``WAKE_NONE``)
     - any
     - none
     - not applicable

FP loads are loads (P4, ``WAKE_LOAD``) whose destination is of the FP class;
their broadcasts, speculative and from ``lsu_wakeup``, carry the class bit.
On P6 and P7 every broadcast is three cycles before the result it announces is
in the port's result register (the consumer's EX cycle), so one result per
port and cycle (`Result slots of P6 and P7`_) gives one broadcast per port and
cycle.

The CSR timing leaves one cycle for the CSR unit's response (lane 0 sends the
request in EX t+2; the old value is returned in t+3). A CSR access is
serializing and everything younger is flushed after it retires, so its
broadcast only marks its register ready for the instructions fetched after the
flush; it is made at a time at which the value is written.

The effective broadcast bus has 11 positions: P0 (1 or 2 cycles), P1, P2, P3
(multiplier), P4 (load), P5 (split store tails), P6 and P7 (1 cycle to 2 x
``FMA_LATENCY`` - 1), ``div_wakeup``, ``lsu_wakeup`` and ``fdiv_wakeup``. Each
position carries a class bit; ``div_wakeup`` is integer and ``fdiv_wakeup`` FP
whatever their class bit says, ``lsu_wakeup`` carries the load's class. At
most one record of a port reaches its broadcast stage in a cycle: P0's 2-cycle
CSR broadcast cannot meet a 1-cycle broadcast because P0 is not granted in the
cycle after a CSR (`Port blocks`_); on P6 and P7 the result-slot reservation
keeps them apart.

Every record in its broadcast stage is *effective*: neither the flush, nor
the branch kill, nor a replay of a slot of its set in that cycle cancels its
broadcast (they drop the record from the delay line, so that it never
broadcasts in a later cycle). The set carried by an effective broadcast is the
record's set without the slot that ``ld_resolve`` resolves as a hit in that
cycle, and, for a load, with the load's own slot added; a slot replayed in
that cycle stays in it. ``div_wakeup`` and ``lsu_wakeup`` are effective when
valid, with the same rule for their set.

Why the late inputs stay out of the broadcast. A broadcast whose producer is
flushed or killed in the same cycle can only wake instructions younger than
the producer, which the same flush or kill removes (entries, dispatch slots,
the pending tail), and it marks ready in the tag ready table a register that
the flush or kill returns to rename's free list, whose next allocation clears
it at DS. A source woken with a set that holds the slot replayed in that
cycle keeps the slot, and every set that holds the slot replayed in the
previous cycle is cleared (`Wakeup`_), so the source is not ready from the
cycle after; its entry does not request in that cycle (`Requests`_). The slot is
reused only by a load granted in the replay cycle, which broadcasts it two
cycles later, after the clearing. So no flush, kill or ``ld_resolve`` input
reaches the broadcast qualification; the receivers' tag compares see
registers only, and the replay and the hit enter at the receivers' register
inputs (`Timing`_).

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port of ``wh_issue``
     - Use
   * - ``clk``, ``rst_n``
     - Core clock; synchronous active-low reset.
   * - ``wh_iq_alloc_if.iq alloc_i``
     - DS writes (``valid``, ``entry``), pending pair completion
       (``pend_tail_valid``, ``pend_tail``) and release (``pend_release``);
       ``free_count`` out.
   * - ``wh_issue_if.iq issue_o``
     - Issue registers at RF; ``div_ready``, ``fdiv_ready`` in.
   * - ``wh_wakeup_if.iq wakeup_i``
     - ``div_wakeup``, ``lsu_wakeup``, ``fdiv_wakeup``, ``ld_resolve``,
       ``stset_hold``, ``st_addr``.
   * - ``wh_branch_if.sink branch_i``
     - ``resolve[1:0]`` (correct resolutions clear mask bits), ``kill``.
   * - ``wh_flush_if.sink flush_i``
     - ``valid``: drop everything.
   * - ``wh_commit_if.sink commit_i``
     - ``head``, ``head_valid``: the oldest ROB entry.
   * - ``wh_mop_feedback_if.issue feedback_o``
     - Last-arriving-operand reports.
   * - ``wh_perf_if.issue_src perf_o``
     - ``perf_issue_t`` events.
   * - ``wh_csr_status_if.sink csr_status_i``
     - ``mwhctl.load_spec_en``.

Signal use
~~~~~~~~~~

``wh_iq_alloc_if``

* ``valid[i]``, ``entry[i]``: slot i is written in DS. Slots are packed from 0
  in program order. Fields used: ``is_pair``, ``pending``, ``port``,
  ``src[2:0]`` (``valid``, ``fp``, ``tag``, ``ready``), ``dst_tag``,
  ``dst_valid``, ``dst_fp``, ``at_head_only``, ``head``, ``tail``,
  ``tail_link``. ``head.fu`` gives the wake kind, the result kind and the
  divide flag; ``tail.fu`` the tail kind (ALU, branch, store, FMA);
  ``head.fu`` = ``FU_FMA`` with ``head.prs3_valid`` says that ``src[2]`` is
  the head's third operand (an R4 head, `FP ports and FP pairs`_);
  ``head.br_mask`` and ``tail.br_mask`` the two branch masks;
  ``head.rob_idx`` (and ``tail.rob_idx``) the ROB position.
* ``pending``: the head of a pair whose tail is in the next group. The entry
  does not request until ``pend_tail_valid`` or ``pend_release``. ``is_pair``
  is ignored on a pending slot (the entry becomes a pair when the tail
  arrives).
* ``pend_tail_valid``, ``pend_tail``: the tail (``tail``, ``tail_src``,
  ``tail_link``) of the pending entry written in the previous cycle. It is
  written into that entry (the entry index is remembered at the pending
  write); ``tail_src`` is source 2, except for an R4 FMA head, which wrote its
  third operand into source 2 at its own DS: ``tail_src`` is then ignored
  (rename gives it invalid, the tail's operands being all the head's
  result).
* ``pend_release``: the pending entry becomes a single instruction.
* ``free_count``: registered; in cycle c it is the number of entries that are
  free at the start of c, except for entries freed in c-1 by the kill or the
  flush alone and for dispatch slots of c-1 dropped by them, which are counted
  from c+1 (`Free count`_): the count never exceeds the free entries. Reset
  value: N. Dispatch writes at most ``free_count`` slots.

``wh_issue_if`` (RF stage, from registers)

* ``valid[p]``: the entry granted to port p in the previous cycle. It is not
  qualified by the kill, flush or ``ld_resolve`` of the RF cycle itself;
  execute applies those to its RF stage as to every stage it holds.
* ``uop[p]``: the single instruction, the pair's head, or a split tail. Its
  ``br_mask`` is the entry's current mask (bits resolved correctly in the SL
  cycle already cleared).
* ``ld_spec[p]``: the entry's speculative load set at grant, without the
  slots resolved in the SL cycle.
* ``is_pair[1:0]``, ``tail[1:0]``, ``tail_link[1:0]``: lanes 0 and 1; the
  tail is executed by the lane one cycle after the head. ``tail.br_mask`` is
  the tail's mask.
* ``fp_is_pair[1:0]``, ``fp_tail[1:0]``, ``fp_tail_link[1:0]``: P6 (index 0)
  and P7 (index 1); the tail goes into the FMA pipe's waiting station and
  enters the pipe ``FMA_LATENCY`` cycles after the head. ``fp_tail.br_mask``
  is the tail's mask; ``fp_tail_link`` (``src1``, ``src2``, ``src3``) names
  the tail operands that take the head's result.
* ``ld_slot``: the slot of the load on P4 (the SL cycle number mod 4).
* ``div_ready`` (in): sampled in SL. Low while the divider cannot accept a
  divide. The divider takes a divide granted in t in its EX cycle t+2, so
  execute keeps ``div_ready`` low from t+3 until it can take the next one;
  the scheduler itself grants no divide in t+1 and t+2 (`Port blocks`_).
* ``fdiv_ready`` (in): the same for the FP divide and square-root unit and
  ``FU_FDIV`` entries (``FDIV_HOLD_CYCLES`` = 2: no FDIV or FSQRT granted in
  t+1 and t+2 after one granted in t).

``wh_wakeup_if``

* ``div_wakeup``, ``lsu_wakeup``, ``fdiv_wakeup``: broadcasts in the cycle
  they are valid (WK); their ``ld_spec`` is inherited by the sources they
  wake. ``fdiv_wakeup`` wakes FP sources only, ``div_wakeup`` integer sources
  only; ``lsu_wakeup.fp`` gives the load's class.
* ``ld_resolve``: slot ``slot`` resolves in this cycle, as a hit
  (``replay`` = 0) or a replay (``replay`` = 1, ``cause``). It arrives at S+5
  of the load granted in S, from a register of the LSU (the LSU decides hit or
  replay in S+4, after the D-cache's tag compare, and registers it). It is
  used only in front of registers (at most a decode and two gate levels before
  a flop), never in front of select. A replayed load's ``lsu_wakeup`` comes in
  S+6 at the earliest, after its resolution (LSU chapter): a source cleared by
  the replay in S+5 was ready at the start of that cycle and would not take a
  broadcast of the same cycle (`Wakeup`_).
* ``stset_hold[k]`` (k below ``decode_width``): the load at ROB index
  ``rob_idx`` waits for the store at SQ index ``sq_idx`` (`Store-set hold`_).
  Sent by the LSU's store-set predictor two cycles after the load's DS.
* ``st_addr``: the store at ``sq_idx`` wrote its address (or its fault) into
  the SQ in this cycle; it ends the holds that name it, in the same cycle.

``wh_branch_if``

* ``resolve[i]`` with ``valid`` and not ``mispredict``: bit ``br_tag`` is
  cleared in every mask held (entries, issue registers at capture, delay
  lines, dispatch writes of the cycle). A resolution that turns out to be
  younger than a kill of the next cycle clears a bit that only instructions
  removed by that kill carry, which is harmless.
* ``kill``: bit ``br_tag`` removes every instruction whose mask has it, in
  one cycle (`Kill and flush`_).

``wh_flush_if.valid``: every entry, the pending state and every delay-line
record are dropped; the grants of the cycle are cancelled.

``wh_commit_if``: ``head``, ``head_valid``. ``at_head`` of an entry is
registered: it is set in cycle c+1 when in cycle c ``head_valid`` is high and
``head[ROB_IDX_BITS-1:0]`` equals the entry's ROB index. An instruction that
is the oldest in the ROB stays the oldest until it retires, which it cannot do
before it issues, so the registered value is never stale when it is 1.

``wh_mop_feedback_if``: ``valid`` in t+1 with the head's ``ftq_idx`` and
``ftq_offset`` when in t a pair was issued whose tail was last (`Feedback`_),
or a pair was split, on P0, P1, P6 or P7. When several ports report in one
cycle the first of P0, P1, P6, P7 wins; the others are lost (a lost report
costs a later report of the same pair, never a result).

``wh_csr_status_if.mwhctl.load_spec_en``: sampled at the grant of a load;
when 0 the load gets no broadcast from the scheduler (the LSU wakes its
consumers with ``lsu_wakeup``). The bit changes only through a serializing
CSR write.

``wh_perf_if.issue`` is registered: in cycle c it describes the issue
registers and the inputs of cycle c-1 (the monitor registers it once more):

* ``issued``: instructions in the issue registers in c-1, a pair counting 2
  (0 to 12);
* ``fp_issued``: issue registers of P6 and P7 valid in c-1, a pair counting 1
  (0 to 2);
* ``pair_split``: an issue register of P0, P1, P6 or P7 held a split head in
  c-1;
* ``pair_harmful_feedback``: a feedback report was sent in c-1;
* ``replay_dcache_miss``, ``replay_bank_conflict``, ``replay_dtlb_miss``,
  ``replay_forward_fail``: an ``ld_resolve`` replay with that cause was
  received in c-1 (one event per replayed load, whether or not an instruction
  depended on it).

Entry state
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Meaning
   * - ``valid``
     - The entry is occupied.
   * - ``pending``
     - Head of a pair waiting for its tail from the next group.
   * - ``issued``
     - Granted with a non-empty speculative load set; waits until every
       slot of the set has resolved (freed on hits, back to waiting on a
       replay).
   * - ``is_pair``
     - The entry holds a complete pair.
   * - ``link_wait``
     - Set by a split to the cycles until the tail's link operand (source 0,
       now read from the register file or the bypass) is ready: 1 for an
       integer pair (ready at the end of the next cycle), ``FMA_LATENCY`` - 1
       for an FP pair; counts down to zero.
   * - ``at_head``
     - Registered "oldest in the ROB" flag (see ``wh_commit_if`` above).
   * - ``tail_last``
     - The tail's own source became ready after both head sources.
   * - ``st_wait``, ``st_wait_idx``
     - Store-set hold: the entry (a load) does not request until the store at
       SQ index ``st_wait_idx`` has written its address.
   * - ``src[s]`` (s = 0..2)
     - ``valid``, ``ready``, ``spec`` (speculative load set of the
       broadcast that readied it; empty while not ready), ``fp``, ``tag``.
       Sources 0 and 1 belong to the head (or the single instruction),
       source 2 to the tail, or to the head when ``src2_head``.
   * - ``src2_head``
     - Source 2 is the head's third operand (an R4 FMA, single or head).
   * - ``dst_tag``, ``dst_valid``, ``dst_fp``
     - Broadcast tag and its class.
   * - ``port``
     - Issue port (``port_e``), bound at dispatch; changed only by a split.
   * - ``wake_kind``
     - ``WAKE_NONE``, ``WAKE_FIXED1``, ``WAKE_MUL``, ``WAKE_LOAD``,
       ``WAKE_CSR``, from ``head.fu`` and ``dst_valid``: ALU and branch ops
       with a destination are ``WAKE_FIXED1``; MUL ``WAKE_MUL``; loads
       ``WAKE_LOAD``; CSR ``WAKE_CSR``; divides, stores, AMOs and every
       instruction without a destination ``WAKE_NONE``; FMISC and FCVT
       ``WAKE_FIXED1``, FMA ``WAKE_FMA``, FDIV ``WAKE_NONE``.
   * - ``res_kind``
     - Result-register use on P6 and P7: ``RES_SHORT`` (FMISC, FCVT),
       ``RES_FMA`` (FMA), ``RES_FDIV`` (FDIV, FSQRT), ``RES_NONE`` (the
       rest), from ``head.fu``.
   * - ``is_div``, ``is_csr``
     - The instruction is a divide (P3, needs the divider) / a CSR access or
       ``sfence.vma`` (``head.fu`` = ``FU_CSR``).
   * - ``at_head_only``
     - Requests only while ``at_head`` (CSR, ``sfence.vma`` on P0; LR, SC,
       AMO on P5).
   * - ``tail_kind``
     - ``TAIL_ALU``, ``TAIL_BRANCH``, ``TAIL_STORE``, ``TAIL_FMA`` from
       ``tail.fu``.
   * - ``head_mask``, ``tail_mask``
     - Branch masks of the head (or single) and of the tail.
   * - ``rob_idx``, ``tail_rob_idx``
     - ROB indices of the head (or single) and of the tail.

The entry's speculative load set ``spec(e)`` is the union of ``src[s].spec``
over its sources. Control fields are reset; tags, ROB indices and the payload
are datapath registers written with enables and not reset.

An entry is in one of these states: free; waiting (valid, not pending, not
issued); pending; issued. A waiting entry requests when its sources allow
(`Requests`_).

Scheduling rules
----------------

All rules are evaluated in a cycle t on the registered state at the start of
t; their effects are registered at the end of t. "Resolved(t)" is the one-hot
slot of a valid ``ld_resolve`` in t (empty otherwise), "replayed(t)" the same
when ``replay`` is 1, "hit(t)" the same when ``replay`` is 0, and
"replay_clr(t)" is replayed(t) together with replayed(t-1) (the slots whose
sets are cleared in t, `Broadcast timing`_). "Cleared(t)" is the set of
branch-mask bits of the valid, correct resolutions in t. "Kill(t)" hits a mask
when ``kill.valid`` and the mask has bit ``kill.br_tag``.

Requests
~~~~~~~~

Entry e requests port p in t when it is valid, not pending, not issued, not
held (``st_wait``, `Store-set hold`_), ``spec(e)`` holds no slot of
replayed(t-1) (a source woken with that slot in t-1 is cleared in t; the test
uses registers only), its
``port`` is p, p is not blocked in t (`Port blocks`_), it is not a divide or
the divider may be granted in t, it is not an FDIV or the FP divider may be
granted in t, on P6 and P7 its result slot is free (`Result slots of P6 and
P7`_), and one of:

* *normal*: every valid source is ready, and ``at_head_only`` is 0 or
  ``at_head`` is 1;
* *split*: ``is_pair``, ``at_head``, the head's sources (0 and 1, and 2 when
  ``src2_head``) ready (or invalid) with empty sets, ``src2_head`` = 0 and
  source 2 valid and not ready (the deadlock breaker).

The *normal* case also holds, whatever the ready bits, for an entry that is
not ``is_pair`` (a single instruction or a split tail) and is ``at_head``:
every older instruction has retired, so every source it reads is in the
register file. This ends the wait of a split tail on a MOP tag that only a
younger instruction broadcasts. Two crossing pairs (the head of the second lies
between the head and the tail of the first, and its tail after the first's
tail) whose tails each read the other pair's head form such a wait: each pair
waits on the other's MOP tag, the splitting rule splits both as their heads
reach the ROB head, and each split tail waits on the MOP tag that only the
other split tail broadcasts (a split head does not broadcast). The formation
rules (the detector's cycle heuristic) do not refuse such pairs. The entry
issued this way is a normal grant (it broadcasts its tag, its set is that of
its ready sources).

The two cases exclude each other. The request does not depend on ``ld_resolve``,
``kill`` or ``flush`` of cycle t.

Select
~~~~~~

Per port, the grant goes to the oldest requesting entry. Age is allocation
order (the age matrix, ``wh_age_matrix`` with ``NUM_SEL`` = 8 and
``ALLOC_W`` = W); within a DS cycle slot 0 is the oldest. A pair's age is its
head's. Each entry requests at most one port, so no entry is granted twice.

A grant of entry e in t *issues* unless in t a flush is valid, kill(t) hits
``head_mask``, or ``spec(e)`` holds a slot of replay_clr(t). A grant that does
not issue leaves the port idle in t+1 and has no other effect (the entry is
handled by the kill, flush or replay rules). This differs from the
architecture chapter's wording, in which an entry hit by a replay of the
cycle does not request: ``ld_resolve`` is the load pipeline's hit
decision, and putting it in front of the age-matrix select would chain it
with the whole select in one cycle. For
kills and flushes nothing is lost: an entry removed by the kill is younger
than the branch, so every younger requester of its port is removed too.

Issue
~~~~~

When a grant of entry e on port p issues in t, in t+1 the port's issue
register holds:

* ``valid`` = 1; ``uop`` = the head payload (the single instruction, the
  pair's head, or the split tail) with ``br_mask`` = ``head_mask`` without
  cleared(t);
* ``ld_spec`` = ``spec(e)`` without resolved(t); when kill(t) hits
  ``tail_mask`` of a pair, the head issues alone and carries the set of
  sources 0 and 1 only;
* lanes 0 and 1: ``is_pair`` = ``is_pair`` and the grant is normal and
  kill(t) does not hit ``tail_mask``; ``tail``, ``tail_link`` from the
  payload, ``tail.br_mask`` = ``tail_mask`` without cleared(t);
* P6 and P7: ``fp_is_pair``, ``fp_tail``, ``fp_tail_link`` by the same rule;
* P4: ``ld_slot`` = t mod 4.

The grant also starts a broadcast record (its set is ``ld_spec`` above, its
class ``dst_fp``) when ``dst_valid`` and the wake kind
is not ``WAKE_NONE``, except for a split grant (a split head does not
broadcast), and except for a load when ``load_spec_en`` is 0. A ``WAKE_FMA``
record has the delay 2 x ``FMA_LATENCY`` - 1 when the grant issues a pair
(``is_pair`` above) and ``FMA_LATENCY`` - 1 otherwise (a single FMA, a split
FP tail, an FP pair whose tail kill(t) removes). A split grant in
a cycle in which kill(t) removes the tail is handled as a normal grant of a
single instruction (it broadcasts).

Entry after its grant (in the same cycle's update):

* split grant (not removed by kill(t)): the entry keeps the tail as a single
  instruction: the head payload is replaced by the tail payload,
  ``head_mask`` by ``tail_mask`` (without cleared(t)), ``rob_idx`` by
  ``tail_rob_idx``; ``is_pair`` = 0; source 0 = {valid, not ready, empty
  set} with ``link_wait`` = 1 (``FMA_LATENCY`` - 1 for an FMA tail); source 1
  invalid; source 2 unchanged (it keeps waking); ``port`` = unchanged for an
  ALU or FMA tail, P2 for a branch tail, P5 for a store tail; ``wake_kind`` =
  ``WAKE_FIXED1`` (``WAKE_FMA`` for an FMA tail); ``res_kind`` = ``RES_NONE``
  (``RES_FMA`` for an FMA tail); ``dst_valid`` and ``dst_fp`` unchanged (the
  tail broadcasts the MOP tag, which marks both registers ready); ``is_div``,
  ``is_csr``, ``at_head_only`` = 0. ``link_wait`` counts down by one a cycle;
  in the cycle it is 1 it sets source 0 ready (empty set), and while it is
  not zero source 0 takes no broadcast. An integer tail is therefore granted in
  t+2 at the earliest and reads the head's result from the bypass, like any
  consumer of a single-cycle instruction; an FMA tail in t + ``FMA_LATENCY``
  at the earliest, like any consumer of an FMA.
* any other issuing grant: if ``spec(e)`` without resolved(t) is empty, the
  entry is freed; otherwise ``issued`` = 1.

Issued entries: in every cycle, an issued entry whose ``spec(e)`` holds a slot
of replay_clr(t) returns to waiting (``issued`` = 0; the sources concerned are
cleared by the wakeup rules); otherwise, when ``spec(e)`` without resolved(t)
is empty, it is freed. Because a consumer of a load is granted no earlier than
S+3 and the load resolves in S+5, an issued entry waits at most two cycles.

The entry also keeps the set it was issued with, ``iss_spec``, for the RF and
EX cycles of that issue (``iss_rf_spec_q``, then ``iss_ex_spec_q`` without the
slots resolved in RF; both reset), and applies the two rules to ``spec(e)``
together with it: a slot of ``iss_spec`` in replay_clr(t) returns the entry to
waiting, and the entry is not freed while a slot of ``iss_spec`` is
unresolved. This matters when a pair's tail is killed after the grant: the
kill removes the tail's sources, and their load slots, from ``spec(e)``, while
execute still holds the issued pair with the whole set and drops it on a
replay of any of its slots (execute chapter, RF and EX). Without ``iss_spec``
the head would be freed at the kill and lost at the replay. After EX nothing
is dropped by execute, and a slot of a killed load is never resolved, so the
set is not kept longer.

Port blocks
~~~~~~~~~~~

Registered in t from the grants that issued in t, applied in t+1:

* the port (P0 or P1) that issued a pair with ``is_pair`` = 1 is blocked:
  its lane executes the tail in t+3, the EX cycle of a grant in t+1;
* P2 is blocked when a pair with a branch tail issued (on P0): the tail
  resolves in t+3 through the branch unit's resolution path, the EX cycle of a
  P2 grant in t+1;
* P5 is blocked when a pair with a store tail issued (on P1): the tail enters
  the store pipeline's translation and store-queue write stage in t+4, the
  cycle a P5 grant in t+1 uses;
* P0 is blocked when a CSR access or ``sfence.vma`` issued on P0: lane 0
  waits for the CSR unit's response in t+3.

Divides: the divider may be granted in t when ``div_ready`` is 1 in t and no
divide issued in t-1 or t-2 (the scheduler's own reservation until
``div_ready`` reflects the divide). FDIV and FSQRT (``RES_FDIV``): the FP
divider may be granted in t when ``fdiv_ready`` is 1 in t and no FDIV or FSQRT
issued in t-1 or t-2.

An FP pair does not block its port: its tail waits in the FMA pipe's waiting
station, and the result-slot reservation keeps the pipe's input free for it
(`Result slots of P6 and P7`_). A blocked port or a held divide does not
request, so a younger entry of the same port can be granted instead (a held
divide lets a multiply through).

Wakeup
~~~~~~

For every valid source that is not ready at the start of t: if an effective
broadcast of t carries its tag and its class, it becomes ready with the union
of the sets of
the matching broadcasts (a slot of replayed(t) in them stays). For every
source that was ready at the start of t: if its set holds a slot of
replay_clr(t) it becomes not ready with an empty set. Then the slot of hit(t)
is removed from every set. A source that was ready keeps its set (a second
broadcast of the same tag does not change it). A source woken in t with the
slot of replayed(t) in its set is therefore ready at the end of t and cleared
at the end of t+1; its entry does not request in t+1 (`Requests`_).

``link_wait`` = 1 at the start of t makes source 0 ready (empty set) at the
end of t; ``link_wait`` decreases by one in every cycle in which it is not
zero.

Kill and flush
~~~~~~~~~~~~~~

In t, with kill(t):

* an entry whose ``head_mask`` is hit is freed (a pending one included;
  its pending state is dropped);
* a pair whose ``tail_mask`` is hit and whose ``head_mask`` is not becomes a
  single instruction: ``is_pair`` = 0, source 2 invalid unless ``src2_head``
  (its tag is no longer waited on, as the dissertation's section "Branch and
  load mis-speculation handling" describes), ``tail_last`` = 0; if it is
  issued it stays issued;
* dispatch writes of t whose ``head.br_mask`` is hit are dropped; a complete
  pair slot whose ``tail.br_mask`` alone is hit is written as a single
  instruction; a ``pend_tail_valid`` whose ``tail.br_mask`` is hit acts as
  ``pend_release``; one for a pending entry removed in t is ignored.

A flush in t frees every entry, drops the pending state and every dispatch
write and pending completion of t, and clears every broadcast record. The
speculative sets of the tag ready table are emptied (its ready bits stay: the
registers of the committed map are ready).

A broadcast of t is not cancelled by kill(t) or the flush (`Broadcast
timing`_).

Cleared(t) is removed from ``head_mask`` and ``tail_mask`` of every entry, of
the dispatch writes and pending tail of t, of the issue registers at capture
and of the delay-line records.

Store-set hold
~~~~~~~~~~~~~~

The architecture chapter's section "Decisions after the first integration"
makes the store-set wait a scheduler dependence: a load that the predictor
names waits out of select until the store of its set has issued its address,
instead of issuing and being replayed. The LSU's predictor looks a load up
two cycles after its DS (LSU chapter, "Store-set predictor") and sends
``stset_hold`` with the load's ROB index and the store's SQ index. In t:

* an entry (valid at the start of t) whose ``rob_idx`` equals the ``rob_idx``
  of a valid ``stset_hold[k]`` takes ``st_wait`` = 1 and ``st_wait_idx`` =
  its ``sq_idx``;
* then ``st_wait`` becomes 0 when ``st_addr`` is valid with ``sq_idx`` equal
  to ``st_wait_idx`` (also for a hold of the same cycle);
* a DS write clears ``st_wait``; an entry freed in t loses it.

The hold takes effect from t+1: a load granted in t (or before) has issued;
the LSU's own wait test then keeps it from reading stale memory (it is
replayed and waits in the LQ, LSU chapter, "Store-set predictor"). A held
entry that has issued (``issued``) and returns to waiting on a replay stays
held until the store's address. The hold cannot deadlock: the predictor names
only a store dispatched before the load whose address is not written, so the
store is older than the load and its address does not depend on it; a kill or
flush that removes the store removes the load too.

Free count
~~~~~~~~~~

``free_count`` in t+1 is

  N - (entries valid at the start of t) - (dispatch slots valid in t)
  + (grants of t without a split request whose ``spec(e)`` without hit(t) is
  empty and holds no slot of replay_clr(t))
  + (when hit(t) is not empty: issued entries whose ``spec(e)`` is exactly the
  slot of hit(t)).

Each added entry is freed in t whatever kill(t) and the flush do. Entries freed
only by the kill or the flush (including a split grant that the kill turns into
a single), and the slots of t dropped by them, are counted from t+2, through the valid bits. The count is
therefore never above the number of free entries; it is lower for one cycle
after a kill or flush, when the front end is refilling anyway.

Dispatch
~~~~~~~~

Slot i of a DS cycle t is written into the (i+1)-th lowest free entry at the
start of t. The source state written for a source with ``valid``:

1. if rename's ``ready`` is set: ready, empty set;
2. else if another slot of the same group that may produce it (valid, with
   ``dst_valid``, ``dst_fp`` equal to the class and ``dst_tag`` equal to the
   tag) exists: not ready. For the
   head's sources (sources 0 and 1) these are the older slots j < i; for the
   tail's own source (source 2 of a pair) every other slot of the group, since
   the instructions between a pair's head and its tail are dispatched in the
   slots after the pair's entry (a slot younger than the tail cannot produce a
   register the tail reads);
3. else if an effective broadcast of t carries the tag and the class: ready
   with that broadcast's set;
4. else the state of the class's tag ready table at the start of t (ready with
   its set, or
   not ready), not ready with an empty set when that set holds a slot of
   replay_clr(t);

then hit(t) is removed from the set as in `Wakeup`_ (a slot of replayed(t)
taken from a broadcast stays; the entry clears the source in t+1). An invalid
source is ready with an empty set. For the pending tail (``pend_tail_valid``
in t), step 2 compares ``tail_src`` with every valid slot of the group of t.

Source 2 of a pending head, and of a complete pair slot whose tail kill(t)
removes alone, is written invalid unless ``src2_head``.

Other fields written: ``is_pair`` = ``is_pair`` and not ``pending``,
``pending``, ``port``, ``at_head_only``, ``dst_tag``, ``dst_valid``,
``dst_fp``, the wake kind, the result kind, ``src2_head``, ``is_div``,
``is_csr`` and ``tail_kind`` from ``head.fu``/``tail.fu``,
the masks without cleared(t) (and the tail removed if kill(t) hits it alone),
``rob_idx``, ``tail_rob_idx``, ``tail_last`` = 0, ``issued`` = 0.

Pending completion in t (``pend_tail_valid`` for the pending entry, not
removed): source 2 written as above (not for a ``src2_head`` entry, whose
source 2 stays), ``tail_mask``, ``tail_rob_idx``,
``tail_kind``, the tail payload and ``tail_link`` written, ``is_pair`` = 1,
``pending`` = 0, ``tail_last`` = 0. ``pend_release`` in t: ``pending`` = 0.
The IQ remembers one pending entry; a new pending slot may be written in the
same cycle in which the previous one is completed.

Tag ready table
~~~~~~~~~~~~~~~

The scheduler keeps, for every tag, a ready bit and a speculative load set, in
two tables: one of ``phys_regs`` integer tags and one of ``fp_phys_regs`` FP
tags (``wh_issue_ready_table`` with ``FP_CLASS`` 0 and 1). Every update below
applies to the table of its class, and a DS read takes the table of the
source's class (a 2:1 multiplexer after the two reads). This is the architecture chapter's "ready state read at
rename", kept in the scheduler and read at DS: the interfaces give rename no
broadcast and ``iq_src_t`` has no speculative set, so rename's ``ready`` bit is
used only as "known ready without speculation" and every other source is
looked up at DS, which also covers the broadcasts made between rename's map
read and DS. Updates in t:

* replay_clr(t) clears every tag whose set held the slot at the start of t;
  hit(t) removes the slot from every set;
* an effective broadcast sets the tag ready with its set (without hit(t); a
  slot of replayed(t) stays and is cleared in t+1);
* a DS write with ``dst_valid`` clears ``dst_tag``: not ready, empty set,
  also when the slot is dropped by kill(t) or the flush (its register is
  returned to the free list and cleared again at its next allocation); this
  wins over a broadcast of the same cycle;
* flush empties every set.

Reset: every tag ready with an empty set, in both tables (the registers of the
reset maps are ready; a free register is cleared when it is next allocated). A pair's tail
register is never a wake tag (its consumers wait on the MOP tag), so its table
entry is not maintained; rename must not give it as a tag. A wake tag that
rename keeps after its register was freed and reallocated can only make a
consumer wait for the new owner, which is older than the consumer, so it
delays and never deadlocks; rename should stop using a wake tag once its
producer has committed.

Speculative load slots
~~~~~~~~~~~~~~~~~~~~~~

A load granted in S gets slot S mod 4 (a free-running 2-bit cycle counter),
broadcasts in S+2 with its slot added and resolves in S+5. Its consumers are
granted in S+3 or later; every set bit is therefore removed or replayed within
three cycles of being set, and the last sources that can hold the slot (woken
in S+5 by a broadcast that keeps a replayed slot) are cleared in S+6. The load
granted in S+4 reuses the slot. Its broadcast record keeps its own slot apart
from its set until it broadcasts (`Broadcast records`_): in S+5, when the
previous owner resolves, the record is in its first stage, and the hit or
replay concerns only the set it inherited (which holds the slot only if the
new load depends on the previous owner). It broadcasts the slot in S+6, the
last cycle of the previous owner's clearing; the sources it wakes were not
ready at the start of that cycle, and the clearing takes only sources that
were (in the tag ready table a broadcast wins over the clearing), so no trace
of the previous owner reaches them. Its own resolution comes in S+9. A load
granted and not issued (or squashed, or killed) never resolves; the slot is
reused by cycle count all the same. ``LD_SPEC_SLOTS`` must be at least 4
(``LOAD_RESOLVE_DELAY`` - 1).

Feedback
~~~~~~~~

``tail_last`` is set in t when source 2 of a pair goes from not ready to ready
and sources 0 and 1 were ready (or invalid) at the start of t; it is cleared
in t when source 0 or 1 goes from not ready to ready, at allocation, at
pending completion and when the tail is removed. A normal grant of a pair that
issues with ``is_pair`` = 1 and ``tail_last`` = 1 reports; a split grant that
issues as a split reports too (its tail's source is by definition the last).

Broadcast records
~~~~~~~~~~~~~~~~~

A record carries the tag, the set (``ld_spec`` of the issue, `Issue`_), for a
load its own slot (kept apart from the set), the head branch mask and the
delay (1 for ``WAKE_FIXED1``, 2 for ``WAKE_LOAD`` and ``WAKE_CSR``, max(1,
``MUL_LATENCY`` - 1) for ``WAKE_MUL``). The issue register is stage 1; records
with a longer delay move one stage a cycle through the port's delay line. A
record broadcasts in the stage equal to its delay (`Broadcast timing`_), with
the set and the own slot together. In every cycle a record before its
broadcast stage is dropped by the flush, by kill(t) on its mask or by a slot
of replayed(t) in its set, and the record that moves on loses the slots of
resolved(t) and the bits of cleared(t); the own slot takes no part in either
(`Speculative load slots`_).

FP ports and FP pairs
---------------------

This section collects the FP rules of the F and D integration chapter as the
scheduler implements them; the rules above apply to P6 and P7 unchanged where
this section says nothing.

* Ports. P6 (``PORT_FP0``) and P7 (``PORT_FP1``) are two more selectors of the
  same age matrix. The port of every FP operation is bound by rename at
  dispatch (``iq_entry_t.port``; FMA work balanced between P6 and P7, the
  other FP operations on their fixed port). FP loads issue on P4 and FP stores
  on P5 as loads and stores; only the class bits of their tags differ.
* Tags. Every source and every broadcast has a class bit (``iq_src_t.fp``,
  ``iq_entry_t.dst_fp``, ``wakeup_t.fp``); every tag compare (entry sources,
  dispatch sources, group dependences, the pending tail, the tag ready tables)
  takes the class and the register number.
* Wake and result kinds, from ``head.fu``: ``FU_FMA`` is ``WAKE_FMA`` and
  ``RES_FMA``; ``FU_FMISC`` and ``FU_FCVT`` are ``WAKE_FIXED1`` and
  ``RES_SHORT``; ``FU_FDIV`` is ``WAKE_NONE`` (``fdiv_wakeup``) and
  ``RES_FDIV``.
* FP pairs. A pair whose head is ``FU_FMA`` is an FP pair (its tail is
  ``TAIL_FMA``); it issues on its port with ``fp_is_pair``, ``fp_tail`` and
  ``fp_tail_link``. Source 0 and 1 are the head's rs1 and rs2; source 2 is the
  head's rs3 when the head is an R4 operation (``src2_head``: ``head.fu`` =
  ``FU_FMA`` and ``head.prs3_valid``), else the tail's own source. With
  ``src2_head`` source 2 counts as a head source in the splitting rule, in
  ``head_spec`` and in the feedback (the tail has no source of its own, so the
  pair is never split and never reported), it is kept when the tail is killed
  alone, and a pending completion does not write it.
* Pair timing. An FP pair granted in t broadcasts its MOP tag once, in t + 2 x
  ``FMA_LATENCY`` - 1, for the tail's result in t + 2 + 2 x ``FMA_LATENCY``.
  The head's result (the MOP tag's register) is written in t + 2 +
  ``FMA_LATENCY``; its consumers wait on the MOP tag and read it later. When
  kill(t) removes the tail, the head issues alone and broadcasts as a single
  FMA (t + ``FMA_LATENCY`` - 1). A tail killed after t leaves the pair's
  record (it carries the head's mask), so the head's register is marked ready
  at the pair's time.
* Deadlock breaker, recovery, replay and feedback: as for integer pairs
  (`Requests`_, `Issue`_, `Kill and flush`_, `Feedback`_). A split FP tail
  stays on the pair's port as a single FMA; its link operand becomes ready
  ``FMA_LATENCY`` - 1 cycles after the split (``link_wait``), so it is granted
  no earlier than a consumer of the split head would be, and it broadcasts the
  MOP tag as a single FMA. A replay of an issued FP pair returns the whole
  entry to waiting, pair flag included; its tail was never written into the
  waiting station (execute drops the head before its unit).
* Load speculation. An FP consumer of a speculatively woken load carries the
  load's slot in ``ld_spec`` like an integer one, and its entry stays issued
  until the load resolves.
* FDIV and FSQRT: granted only while ``fdiv_ready`` and not in the two cycles
  after another one (`Port blocks`_); woken by ``fdiv_wakeup``. The FP divider
  writes the FP file through its own port, so it takes no result slot.

Result slots of P6 and P7
~~~~~~~~~~~~~~~~~~~~~~~~~

Each FP port has one result register (one write of its FP or integer file a
cycle and one completion). An operation granted in t takes it in:

* t + 4 (``FP_EX_DELAY`` + ``SHORT_LATENCY``): FMISC, FCVT (``RES_SHORT``);
* t + 2 + ``FMA_LATENCY``: an FMA, a split head, a split FP tail, an FP
  pair's head (``RES_FMA``);
* t + 2 + 2 x ``FMA_LATENCY`` as well: an FP pair's tail.

The port's reservation register ``res_q`` has one bit per future cycle (bit k
at the start of t: the result register is taken in t + k by an operation
granted before t, k = 1 to 2 x ``FMA_LATENCY`` + 1). In t an entry requests
P6 or P7 only if the bit of its own result cycle is clear: bit 4 for
``RES_SHORT``, bit 2 + ``FMA_LATENCY`` for ``RES_FMA``; ``RES_FDIV`` is masked
by the FP divider's state instead. A grant that issues in t sets its bits
(shifted to the next cycle's numbering) and the register moves one bit a
cycle. A grant that does not issue sets none; an issue squashed later keeps
its slots (its result register is idle then).

An FP pair needs no more test than a single FMA: no grant before t can have
reserved t + 2 + 2 x ``FMA_LATENCY``. Its tail enters the FMA pipe in t + 2 +
``FMA_LATENCY``, the EX cycle of an FMA granted in t + ``FMA_LATENCY``, whose
result would fall in the tail's slot: the slot test keeps that FMA out, so the
F and D integration chapter's rule "no FMA operation is selected on that port
in t + ``FMA_LATENCY``" follows from the reservation. A pair can be granted in
up to ``FMA_LATENCY`` consecutive cycles on one port; the tails then take the
port's next ``FMA_LATENCY`` results, as the waiting station expects.

Every broadcast of P6 and P7 is three cycles before its result slot (FMISC and
FCVT t+1 for t+4, an FMA t + ``FMA_LATENCY`` - 1 for t + 2 + ``FMA_LATENCY``,
a pair t + 2 x ``FMA_LATENCY`` - 1 for its tail's slot), so the reservation
also keeps one record of the port in its broadcast stage.

Payload
-------

Each entry has flops for the head ``exe_uop_t``, the tail ``exe_uop_t`` and
``tail_link``. They are written by dispatch (the
whole entry), by a pending completion (tail and link) and by a split (head
from tail). The read is done in SL with the combinational grant: a one-hot
AND-OR multiplexer per port (head for all eight ports, tail and link for the
pair ports P0, P1, P6 and P7) whose
output is registered in the port's issue register, so execute receives the
payload and the register-file read addresses from flops at the start of RF.
This is the timing a RAM with registered read data would give (address in SL,
data in RF).

Why the payload stays in flops: it is read by every port in every cycle. The
eight grants of a cycle read eight different entries (the head for all eight
ports, and the tail and link as well for the four pair ports: twelve reads at
eight addresses), all in the SL cycle, because each port's issue register must hold
its payload at the start of RF. In the same cycle up to W dispatch slots, a
pending completion and a split (the tail copied into the head of the same
entry) write it. The platform's RAM macros have one port (one read or one write
a cycle) or one read and one write port, and the RAM wrappers offer the same.
One macro serves one of the eight reads; eight copies, one per port, would each
still need every write of the cycle (W + 1 writes a cycle on a one-write-port
macro), and no copy can be read twice in one cycle by time-multiplexing, since
all the reads fall in the same cycle. Banking by port does not help: the
storage location is the lowest free entry, not the port, and a split moves a
tail from a lane to P2 or P5. So the payload is three multi-port flop arrays
(``wh_flop_array``, common-cells chapter: head, tail and link) with one-hot
AND-OR read multiplexers driven directly by the age-matrix grants (no encoding
of the grant into an address). Their write ports are the W dispatch slots and
one more: the pending completion for the tail and link, the split for the head,
whose data is the entry's tail read through a third read port of the tail array
selected by ``split_now`` (at most one entry a cycle: the pair whose head is the
oldest in the ROB). No two ports write one entry in a cycle (the arrays'
checkers assert it). Its stored ``br_mask`` bits have no reader (the
entry control keeps the masks and overrides ``br_mask`` at the read) and are
removed by synthesis; what remains, two 135-bit instructions and the 3-bit link
per entry (``exe_uop_t`` is 151 bits with its 16-bit mask, ``$bits`` of the
package types), is 13,104 bits in vision-host and 2,184 in bringup-min. The vision-host array is therefore an
exception to the requirement that every array over 4,096 bits be a RAM wrapper
instance: a multi-ported register structure that the one-port macros cannot
implement. The synthesis flow does not count it against its memory limit (a register per
entry, not an inferred memory).

Timing
------

Target: 2.5 ns at the slow corner (WC) of ASAP7 (400 MHz). The unit is
synthesized alone by ``make synth SYN_TOPS=wh_issue`` (unit ports with input
and output delays of 30 % of the period, so a path from an input has 1.75 ns);
the figures and the failing paths are in the synthesis notes
(``syn/README.rst``, "Results"), which name the run that measured them.
Before placement a net has no buffer tree, so a net of high fanout is timed as
one driver into all its loads; where such a net dominates a path, the notes
say so.

Rule of the structure: no flush, kill or ``ld_resolve`` input passes a
48-entry reduction, the age-matrix select or a high-fanout qualifier before
reaching a register. The cycle behaviour of `Scheduling rules`_ follows from
the structure below; the unit test's cycle-exact model is written from those
rules. In the core ``ld_resolve`` itself comes from a register of the LSU
(the resolution in S+5): the whole core's synthesis showed the hit decision
of S+4 (D-cache tag compare and the LSU's result logic) and these receivers
to be too long for one cycle (syn/README.rst).

Kill decode. The kill bit is decoded once in ``wh_issue`` into ``kill_mask``
(a one-hot ``br_mask_t``, empty without a kill). Every kill test (the head and
tail masks of the entries, the dispatch slots, the pending tail, the delay-line
records, the captured grants) is an AND of a mask with ``kill_mask`` and a
16-input OR.

Load resolution decode. ``ld_resolve`` is decoded into its slot sets (the
scheduler package's ``ld_sets``: resolved, replayed, hit, ``replay_clr``) three
times: in ``wh_issue`` for the entries, the tag ready tables and the broadcast
records, where one slot bit of ``replay_clr`` drives over 240 compares, and
once each in ``wh_issue_alloc`` and ``wh_issue_select``, whose uses (the
dispatch sources, the grant qualification, the grant-free count and the free
count) have further logic before their registers and so are kept off that net.
With one decode, ``wakeup_i.ld_resolve`` to ``u_alloc.free_count`` missed
2.5 ns alone ("Synthesis and timing", section "F and D units alone").

Broadcast bus without late qualifiers. ``wh_issue_wake`` gives each bus
position as a candidate (valid, tag, set) from registers only; the broadcast
stage of a port is chosen by the registered condition "valid and delay equal
to the stage" (at most one record of a port is in its broadcast stage: P0 is
not granted in the cycle after a CSR access, P3 holds only multiplies and P4
only loads, P6 and P7 have one result a cycle; the bound checker asserts the
last three). The flush, the kill and
the replay do not cancel a broadcast (`Broadcast timing`_): the only qualifier
left is the valid of ``div_wakeup``, ``lsu_wakeup`` and ``fdiv_wakeup``. The
receivers (144 entry sources, the dispatch sources, the 128 integer and 96 FP
tags of the tag ready tables) compare registered tags and classes;
``ld_resolve`` reaches them only at their register inputs: the hit removes its slot from the new set (one AND), and a replay
clears a source or tag whose registered set holds the slot replayed in this or
the previous cycle (``replay_clr``, one AND-OR and the clear). The kill and the
flush reach the delay-line records only at their register inputs (the record
does not move on).

Dispatch writes and the payload. The entry and payload write selects are
formed without the kill and the flush (a dropped slot writes a free entry that
stays free); the kill and the flush gate only each entry's valid bit. The age
matrix and the tag ready table clear also take the unqualified slots. The
kill therefore drives one AND per entry instead of the write enables of about
300 payload and entry bits each.

Select and capture. Each entry's status for select comes from its registers
only (``entry_stat_t``); the 48:1 capture of the granted entry's status is
followed by the late qualification of the eight captured values: ``issue`` (the
flush, the kill of the captured head mask, ``replay_clr`` against the
captured set), the tail kill, the split, the set without the resolved slot,
the masks without the cleared bits. The kill and ``ld_resolve`` paths into the
issue registers, the broadcast records, the port blocks and the result-slot
reservations are therefore a mask test and a few gates after the input, not
the capture.

Result-slot reservations. The request of an entry on P6 or P7 is masked by one
bit of a reservation register of the port, chosen by the entry's registered
``res_kind`` (`Result slots of P6 and P7`_): the same depth as the divider
hold, in front of the age matrix, and no term of the cycle's grants. The
grants enter only the next state of the reservation register, after the
capture, like the port blocks.

Free count (`Free count`_). The count of the next cycle is N minus the valid
entries minus the dispatch slots (registers and inputs only), plus the issued
entries freed by the hit of this cycle (four per-slot population counts of
the issued entries whose set is one slot, from registers; ``ld_resolve`` selects
one of them), plus the grants that free their entry whatever the kill and the
flush do (an 8-input count after the capture). The multiplexer of the
resolution term keeps the population counts and the late terms apart, so the
grant-free count enters only the final 7-bit adder. Entries freed by the kill
or the flush alone are counted one cycle later, from their valid bits; the
count stays conservative (the bound checker asserts that it never exceeds the
free entries). The kill and the flush do not reach the count.

Remaining long paths by construction: SL (ready flops, request, age-matrix
grant, grant fan-out to the payload's 48:1 AND-OR into the issue registers);
the grant into the free count (select, capture, count, final adder); DS
(dispatch inputs, 128:1 tag ready table read, group tag compares, source next
state, entry write).

Relation to the architecture chapter
------------------------------------

Where this chapter decides something the architecture chapter states
differently or leaves open:

* Replay in the SL cycle. The architecture chapter's select rules say that an
  entry whose set holds a slot replayed in the cycle does not request. Here the
  entry may still win select and its grant is cancelled (`Select`_): the
  replay is the load pipeline's hit decision, and the request path would
  chain it with the whole age-matrix select. The cost is an idle port in that
  cycle when a younger entry of the same port was ready.
* Resolution in S+5. The architecture chapter has the LSU report the
  resolution in S+4 and the squash of the instructions granted in S+4. Here it
  is reported in S+5 from the LSU's register: the hit is decided late in S+4
  after the D-cache's tag compare, and the scheduler and execute apply the
  resolution to every entry and every stage, which does not fit the rest of
  that cycle at 400 MHz. The speculative wakeup is unchanged (consumers
  granted in S+3, load to use 3 cycles). The replay shadow grows by one cycle:
  the instructions granted in S+3 are squashed in EX, those granted in S+4 in
  RF, a grant of S+5 does not issue, and an issued entry waits up to two
  cycles for its load. The slot of the load granted in S+4 is kept apart in its
  record until its broadcast (`Speculative load slots`_).
* Ready state. The architecture chapter reads the ready state "at rename". The
  interfaces give rename no broadcast, and ``iq_src_t`` carries no speculative
  set, so the ready state is the scheduler's tag ready table, read at DS
  (`Tag ready table`_); rename's ``ready`` bit is used as known-ready.
* Split tails. The architecture chapter does not name the port of a split
  tail: an ALU tail stays on its lane, a branch tail goes to P2 and a store
  tail to P5, where it runs as an ordinary branch or store and broadcasts the
  MOP tag; this is why P5 has a broadcast position.
* Multiplier latency. The architecture chapter's latency table shows four
  stages (broadcast t+3); the execute unit builds three, and ``MUL_LATENCY``
  follows the execute unit (`Parameters`_).
* Requests at the ROB head. The architecture chapter's deadlock breaker splits
  a pair at the ROB head; a single instruction or split tail at the ROB head
  here also requests without ready sources (`Requests`_), which the split
  alone does not give for crossing pairs.
* CSR accesses broadcast in t+2 and block P0 for one cycle, and LR, SC and AMOs
  on P5 are ``at_head_only`` entries like CSR accesses on P0; the architecture
  chapter gives no CSR latency.
* FP pair's port. The F and D integration chapter blocks FMA selection on a
  pair's port ``FMA_LATENCY`` cycles after the pair; here that block is the
  result-slot test of the pair's tail (`Result slots of P6 and P7`_), which
  blocks the same FMA grants and also FMISC and FCVT grants whose result would
  fall in the tail's slot.
* Split FP pairs. The integration chapter applies the deadlock breaker to FP
  pairs as to integer pairs without timing the split tail; here the split FP
  tail waits ``FMA_LATENCY`` - 1 cycles for its link operand (`FP ports and FP
  pairs`_).
* R4 heads. The integration chapter puts an R4 head's rs3 in source field 2;
  here ``head.fu`` = ``FU_FMA`` with ``head.prs3_valid`` marks that case
  (``src2_head``), and for a pending R4 head source 2 is written at the head's
  DS, not by the pending completion.

Verification
------------

Unit test ``tb_wh_issue`` (``dv/unit/issue``) and bound checker
``wh_issue_chk`` (``dv/assert``). The bench plays rename/dispatch, the ROB,
execute, the branch unit, the divider, the FP divider and the LSU around one
``wh_issue`` per configuration (vision-host with ``MUL_LATENCY`` 3 and
``FMA_LATENCY`` 4, bringup-min with ``MUL_LATENCY`` 4 and ``FMA_LATENCY`` 3); its
LSU resolves each speculative load in S+5 and its execute squashes an issued
instruction whose set holds a slot replayed in its RF or its EX cycle. A
cycle-exact model of the rules above, written from this chapter, predicts
every cycle's issue registers (which instruction on which port, pair flag,
set, slot), ``free_count`` and the feedback; the bench fails on the first
difference. Independent of that model, a scoreboard checks that no instruction
issues before its producer's value is available (ready times from the latency
table), that every dispatched instruction issues exactly once without a
squash or is removed by a kill or flush, and that a pair's port is idle in the
following cycle. Directed phases measure the grant interval of an ungrouped
dependent chain (expected 2 cycles), the instruction interval of a grouped
chain (expected 1), the load-to-use distance, the deadlock breaker on a pair
whose tail waits on an I/O load between head and tail, the divider
back-pressure, and crossing pairs whose tails read each other's heads (both
pairs split, and the first split tail issues at the ROB head without its
source's broadcast; vision-host only, because the bench dispatches such a
couple as one group of four); random phases mix pairs, pending pairs, kills, flushes and load
replays with load speculation on and off, and store-set holds: a load is held
two cycles after its DS for one of four store numbers, and a store address
write for a random number ends the holds on it (the model applies
`Store-set hold`_; the bench fails if no hold was exercised).

Results are in the test's log (``make test TESTS=wh_issue``). Run with the
timing structure of `Timing`_ (broadcasts without late qualifiers, replay
clearing in the next cycle, conservative free count, late qualification after
the capture): the unit test passes in both configurations, every cycle against
the model; the bench's own check that an executing instruction carries only
slots that resolve in its RF cycle found the head of a pair whose tail the
kill removed in the grant cycle issuing with the tail's set, now fixed (the
head carries its own set, `Issue`_). After a drain the bench waits two more
cycles before it requires ``free_count`` = N (the count returns a flushed
entry one cycle later). Top-level tests run with it: see the synthesis and
test notes of the README.

FP ports. After its integer phases the bench sends FP traffic, and its model
implements `FP ports and FP pairs`_ (class-separated tags, the FP wake delays, the
result slots of P6 and P7, FP pairs with R4 heads, the FP split with its link wait,
``fdiv_ready`` and the FP divider's hold, ``fdiv_wakeup``): every FP class of the F
and D integration chapter (FMA and its R4 forms, FMISC with FP and with integer
results, FMV and FCVT in both directions and between the formats, FDIV and FSQRT, FP
loads and FP store data), FP pairs whole and pending, mixed integer/FP dependences,
and random FP phases with kills, flushes, load replays, speculation off and dispatch
back-pressure. ``div_wakeup.fp`` and ``fdiv_wakeup.fp`` are driven at random (the
rule above makes them integer and FP whatever the bit says). The scoreboard, from
the integration chapter's "Timing" and port table and not from these rules, checks
each FP operation's port, that no operand is read before its producer's result
register is valid (a pair's tail reads its own operand with the head's issue and
the head's result in the head's result cycle), and that no two executing
operations of an FP port take its result register in one cycle. Directed phases
measure an ALU, FMV.D.X, FMA, FLT chain (issued at the intervals 2, 2,
``FMA_LATENCY``, 2), a dependent FMA chain and a chain of FP pairs (one
instruction every ``FMA_LATENCY`` cycles), FP load to use (3 cycles, 5 with
speculation off, whose ``lsu_wakeup`` the bench sends a cycle before the core's
LSU), the FP deadlock breaker on pairs whose tail reads an FP I/O load,
FP divides, and P6's result slots with ready operations of every P6 kind and FP
pairs. Run (``make test TESTS=wh_issue``): the unit test passes in both
configurations with the FP phases, every cycle against the model, no scoreboard or
bound-checker failure; the directed FP intervals are as stated above (vision-host
``FMA_LATENCY`` 4: FMA and FP pair chains 0.25 instructions a cycle; bringup-min
``FMA_LATENCY`` 3: 0.33). Two points this chapter does not state in so many words
are taken by the model as follows, and the run exercises both: a flush leaves the
result-slot reservations (the flush rules do not name them; a reservation made
before a flush masked a request after it, in vision-host), and an FP pair whose tail
kill(t) removes reserves only the head's result slot (`Result slots of P6 and P7`_
gives the tail's slot to an FP pair that issues as one). The bound checker
asserts, wherever the scheduler
runs (the unit bench and the top-level tests with FP programs): FP operations
only on P6 and P7 and nothing else there, FP pair outputs only with an FMA head
and tail, one result per FP port and cycle (from its own model of the result
cycles), no FMA entering the pipe with a pair's tail, and FDIV only with
``fdiv_ready`` and not within two cycles of the previous one.

Run with the F and D units merged into the core (vision-host top-level bench,
C++ compiled at -O0 because of the machine's load, programs started with the
bench's own arguments): ``top_vision_host_rv64i_alu``,
``top_vision_host_add_chain`` (dependent chain 0.978 a cycle, target 0.9 met),
``top_vision_host_add_chain_nogroup`` (0.499), ``top_vision_host_load_use``
(3 cycles), ``top_vision_host_fp_pair_chain`` (4,100 FP pairs formed; the FP
chain runs at 0.250 a cycle, as the pair timing above gives with
``FMA_LATENCY`` 4), ``top_vision_host_fp_pair_chain_nogroup`` (0.250) and
``top_vision_host_fp_pair_corners`` pass, with the bound checker on and no
assertion failing. ``top_vision_host_fp_arith_d`` and
``top_vision_host_fp_matmul`` fail on the bench's check of the load and store
event counts against the commit trace (not a scheduler check; not
investigated here). ``top_vision_host_random_s1`` and
``top_vision_host_random_fp_s31`` timed out (600 s, at -O0) and did not
finish; the bringup-min top-level tests were not run.

Not implemented
---------------

Nothing of the scope above is left out. A load granted in the first two
cycles after its DS (before its hold arrives) is not held by the scheduler;
the LSU holds it by replay, as described in `Store-set hold`_.
