Rename, macro-op formation and dispatch
=======================================

This chapter specifies the unit in ``rtl/rename`` (top module ``wh_rename``,
file list ``rtl/rename/wh_rename.f``): register renaming of the integer and
the FP registers, each class with its own map table, committed map and circular
free list, and branch checkpoints that hold both maps; macro-op (MOP)
formation of integer and FP pairs with dependence conversion to the MOP tag;
and dispatch into the ROB, the issue queue (IQ) and the load and store queues
(LQ, SQ). It refines the architecture chapter's sections "Stages", "Issue
ports", "Formation and dependence conversion", "Flow control", "Branch-mask
kill", "Flush at commit" and "F and D", and the chapter "F and D in the core"
(sections "Register classes and tags", "FP pairs", "FP issue ports" and
"Completion, commit, fflags and mstatus.FS"). The decoders, the MOP detector and the MOP pointer table (MPT) are in
the decode unit; this unit receives the decoded group with one MOP pointer per
instruction and trusts none of the pointers.

The formation rules follow the macro-op scheduling dissertation, chapter
"Macro-op Scheduling": section "Locating MOP pairs" for the check of each
pointer against the decoded instructions, section "MOP dependence translation"
for the conversion of register dependences to the MOP tag, and section "Queue
stage and insertion policy" for the pending bit of a pair whose tail is in the
next rename group.

Status: written before the RTL. What was run is listed in `Verification`_.

.. contents::
   :local:
   :depth: 2

Overview
--------

.. code-block:: text

   wh_decode_if (ID)                                wh_commit_if   wh_branch_if  wh_flush_if
        |                                                |              |             |
   RN1  v                                                v              v             v
   +----------------------+   +------------------+  +-----------+  +-----------------------+
   | wh_rename_rn1        |<--| wh_rename_map    |<-| committed |  | wh_rename_ckpt        |
   | map read, group and  |   | map table (31),  |  | map       |  | checkpoint busy mask, |
   | previous-group deps, |   | checkpoint maps  |  +-----------+  | allocation, kill mask |
   | wh_rename_form:      |   +------------------+                 +-----------------------+
   | pointer check, pairs |          ^ map write, snapshots
   +----------+-----------+          |
   RN2        v  (RN2 registers)     |        +-------------------+  +--------------------+
   +----------------------+----------+------->| wh_rename_freelist|  | wh_rename_ptab     |
   | wh_rename_rn2        |  allocate          | circular list,    |  | per physical reg:  |
   | new registers, ROB / |<-------------------| committed head    |  | written bit, wake  |
   | IQ / LSQ entries;    |<-------------------------------------------| tag                |
   | wh_rename_src: wake  |                    +-------------------+  +--------------------+
   | tags, sources        |
   +----------+-----------+
   DS         v  (DS registers)
   +----------------------+
   | wh_rename_ds         |--> wh_rob_alloc_if, wh_iq_alloc_if, wh_lsq_alloc_if
   | resource check,      |    (wh_decode_if.ready: the input skid buffer is empty)
   | pending-pair rule,   |--> wh_perf_if.rename
   | port binding         |
   +----------------------+

``wh_rename_map``, ``wh_rename_freelist`` and ``wh_rename_ptab`` are instanced
once per register class: ``u_map``, ``u_freelist``, ``u_ptab`` for the integer
registers (x1..x31 renamed) and ``u_fmap``, ``u_ffreelist``, ``u_fptab`` for
the FP registers (f0..f31 renamed). Both classes are allocated by the same RN2
group, checkpointed by the same branch slots (one ``ck_we``/``ck_slot`` for
both maps and both free-list heads) and restored by the same kill or flush in
the same cycle. The class of each register is the class bit beside it in
``dec_uop_t`` (``rd_fp``, ``rs1_fp``, ``rs2_fp``; ``rs3`` is always FP).

The three stages move as one pipeline with bubbles collapsed: a stage takes a
new group when it is empty or when its group moves on in the same cycle. RN1 is
the cycle in which the group sits in decode's output registers
(``wh_decode_if``), or in rename's input skid buffer; rename registers the RN1
results into the RN2 registers when RN1 takes the group. RN2 registers into the
DS registers; the DS registers drive the three allocation interfaces.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Quantity
     - vision-host
     - bringup-min
     - Meaning
   * - ``CFG.decode_width`` (W)
     - 4
     - 2
     - Instructions renamed and dispatched a cycle.
   * - ``CFG.phys_regs`` (NP)
     - 128
     - 48
     - Physical registers. Register 0 is never allocated; registers 1 to
       31 hold x1 to x31 after reset.
   * - Free-list capacity (NP - 32)
     - 96
     - 16
     - Registers that can be free at once.
   * - Free-list storage (``FL_DEPTH``)
     - 128
     - 16
     - Power of two at least NP - 32, so that pointers wrap without a
       modulo.
   * - ``CFG.fp_phys_regs`` (NPF)
     - 96
     - 48
     - FP physical registers. Registers 0 to 31 hold f0 to f31 after reset
       (ready); FP register 0 is an ordinary register.
   * - FP free-list capacity (NPF - 32)
     - 64
     - 16
     - FP registers that can be free at once.
   * - FP free-list storage
     - 64
     - 16
     - Power of two at least NPF - 32.
   * - ``CFG.br_checkpoints`` (NC)
     - 16
     - 4
     - Branch checkpoints, branch-mask bits in use.
   * - ``CFG.rob_entries``
     - 128
     - 24
     - ROB index wrap (indices assigned by rename).
   * - ``CFG.lq_entries``, ``CFG.sq_entries``
     - 32, 24
     - 4, 4
     - LQ and SQ index wrap.

Elaboration checks (``$fatal``): ``cfg_check(CFG) == CFG_OK``; W at most 4
(the slot indices of the unit are 2 bits); ``iq_entries``, ``lq_entries`` and
``sq_entries`` at least 2 x W and ``br_checkpoints`` at least W, so that the
pending-pair rule (two groups dispatched back to back) and a group of W
branches can always be satisfied once older instructions leave
(`Deadlock freedom`_); ``rob_entries`` at least 2 x W is already a rule of
``cfg_check``.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - RN1
     - Map-table read of rs1, rs2 and rd of every slot; comparison of each
       source and each rd with the destinations of the older slots of the
       group and of the group in RN2; classification of every slot
       (ROB-only, allocating, branch); MOP pointer check and pair choice
       (`Formation`_), including the check of the tail of the RN2 group's
       pending candidate; per-group counts. Result registered into RN2.
   * - RN2
     - Free-list read and allocation; checkpoint allocation; physical
       sources, stale destination, wake tags and ready bits of every source
       (`Sources and wake tags`_); map-table, wake-tag-table and
       written-bit updates; checkpoint snapshots; ROB, LQ and SQ indices;
       ROB, IQ (compacted) and LSQ (compacted) entries. Registered into DS.
   * - DS
     - Resource check against the published free counts, the pending-pair
       rule (`Pending pairs`_), issue-port binding (`Port binding`_), and
       the writes into the ROB, IQ, LQ and SQ.

Timing of a group taken from decode in cycle c, with no stall: RN2 in c+1,
DS (written into the ROB, IQ, LQ and SQ) in c+2. Throughput: one group of up to
W instructions a cycle.

Stage control
~~~~~~~~~~~~~

Signals of a cycle (all from registers of the unit or of its neighbours, none
from ``wh_decode_if.valid``):

* ``rn2_ok``: the free list holds at least the RN2 group's number of
  allocating slots and at least as many checkpoints are free as the group has
  branches.
* ``ds_go``: the DS group is written this cycle (`Dispatch`_).
* ``ds_free = !ds_valid || ds_go``; ``rn2_adv = rn2_valid && rn2_ok &&
  ds_free``; ``rn2_free = !rn2_valid || rn2_adv``.
* ``wh_decode_if.ready`` is the registered "skid buffer empty". Decode hands
  a group over when ``valid[0]`` and ``ready``.
* RN1's group is the skid buffer's when it holds one, else decode's. RN1
  takes it (``take``) when ``rn2_free`` and no kill or flush is valid. A group
  handed over by decode in a cycle in which RN1 does not take it (``rn2_free``
  low) is written into the skid buffer; the buffer empties when RN1 takes its
  group or on a kill or flush (which also drops decode's content).

The skid buffer (one group of W ``dec_uop_t`` and their valid bits) keeps the
published free counts of the ROB, IQ, LQ and SQ out of decode's handshake: the
counts reach only rename's registers in the cycle (RN2, DS, the skid buffer's
load enable), never ``wh_decode_if.ready``. It does not change the throughput
or the latency: with no stall, RN1 takes decode's group directly; after a stall,
RN1 takes the buffered group in the first cycle ``rn2_free`` is high and
decode's next group in the cycle after, which is the first cycle decode sees
``ready`` again, so RN1 takes a group in every cycle in which it can.

A kill (``wh_branch_if.kill.valid``) or a flush (``wh_flush_if.valid``)
empties RN2 and DS in the cycle it is seen; nothing is taken from decode and
nothing is written into the ROB, IQ, LQ or SQ in that cycle (`Recovery`_).

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Structure
     - Size (vision-host)
     - Content and update
   * - Map table
     - 31 x 7 bits, flops
     - Physical register of x1..x31. Reset: x\ *i* -> *i*. Written by RN2
       (youngest slot wins), restored from a checkpoint on a kill and from
       the committed map on a flush.
   * - FP map table
     - 32 x 7 bits, flops
     - Physical FP register of f0..f31. Reset: f\ *i* -> *i*. Updated as the
       integer map table, by the slots with an FP destination.
   * - Committed maps
     - 31 x 7 and 32 x 7 bits, flops
     - Written at commit: ``rd -> pdst`` for each retiring slot with
       ``rd_valid``, into the map of the slot's ``rd_fp`` class (youngest slot
       wins). Reset as the map tables.
   * - Free lists
     - ``FL_DEPTH`` x 7 and 64 x 7 bits, flops
     - Circular lists of free registers, one per class. ``head`` (allocation)
       and ``tail`` (release) with a wrap bit; free count ``tail - head``.
       Reset: registers 32..NP-1 (32..NPF-1) in order, ``head`` = 0,
       ``tail`` = NP - 32 (NPF - 32).
   * - Committed heads
     - 2 pointers
     - ``head`` as seen by the retired instructions: advanced by the number of
       retiring slots with ``rd_valid`` of the class. A flush sets ``head`` to
       it.
   * - Checkpoints
     - NC x (31 x 7 + 8 + 32 x 7 + 7) bits (7,296 bits): the two maps in a
       ``wh_flop_array`` each (NC x 217 and NC x 224 bits), the heads in flops
     - Both map tables and both free-list heads just after the branch (the
       branch's own link register included). Written in RN2 (one write port
       per slot: the snapshot after that slot), read on a kill (one read
       port, one-hot by the kill's checkpoint). Not reset (written before
       use).
   * - Checkpoint masks
     - NC x NC bits, flops
     - For each checkpoint, the mask of the older checkpoints still
       unresolved. A resolution of checkpoint *m* clears bit *m* in every
       mask.
   * - Busy checkpoints (``ckpt_busy``)
     - NC bits
     - Allocated and unresolved checkpoints; also the branch mask given to
       the next renamed instruction.
   * - Written bits
     - NP + NPF bits
     - One table per class. Set when the register's producer retires (``wh_commit_if``), cleared
       when the register is allocated. Reset: all set. A set bit means the
       value is in the register file and no wakeup is needed.
   * - Wake-tag tables
     - NP x 7 and NPF x 7 bits, flops
     - One table per class. For each allocated register, the tag its
       consumers wait on (a register of the same class): the
       register itself, or the head's register (the MOP tag) for a register
       written by an instruction of a pair. Written in RN2. Read only while
       the written bit is clear, which is only after the register has been
       allocated and written here; not reset.
   * - Last-group registers
     - W x (6 + 1 + 7 + 7) bits
     - rd with its class, allocation flag, physical register and wake tag of each slot of
       the group that last left RN2, for the sources of the group that read
       the map while that group was in RN2.

The architecture keeps the wake tag in the map table next to the physical
register. This unit keeps it per physical register instead: the wake tag is a
property of the producer, which the physical register identifies uniquely
while it is allocated, so the lookup ``map[a] -> p -> wake[p]`` gives the same
tag. A mapped register cannot be freed and reallocated while a checkpoint that
maps it can still be restored (its release needs a younger writer of the same
architectural register to retire, and that writer is younger than the
checkpoint's branch, which has not resolved). The same holds for each class.
The checkpoints therefore need no wake tags. Their maps exceed 4,096 bits
together, so they are instances of the common multi-port flop-array cell
(architecture chapter, "Decisions after the first integration"), as the
physical register files are.

Integer register 0 is never allocated and never written: sources that read x0
(decode clears ``rs1_valid``/``rs2_valid`` for them) carry physical register 0
with ``prs1_valid``/``prs2_valid`` = 0. f0 is renamed like every FP register:
an FP ``rd`` or source names a valid register for register number 0 too.

RN1
---

Slot classification
~~~~~~~~~~~~~~~~~~~

For each valid slot ``i`` of ``wh_decode_if`` (slots are packed from 0):

* ROB-only: ``fu == FU_SYS`` or ``exc.valid``. The instruction takes a ROB
  entry written complete, and nothing else: no physical register, no
  checkpoint, no IQ, LQ or SQ entry. Its ``rd_valid`` in the ROB is 0.
* Allocating: ``rd_valid``, ``rd_fp`` or ``rd != 0``, and not ROB-only. It
  takes a physical register of its ``rd_fp`` class.
* Branch: ``fu == FU_BRU`` (conditional branch, JAL, JALR) and not ROB-only.
  It takes a checkpoint.
* Load: ``FU_LOAD``; store-queue user: ``FU_STORE`` or ``FU_AMO``; each not
  ROB-only.

``dst_off[i]`` is the number of allocating slots of the same class before
``i`` and ``br_rank[i]`` the number of branch slots before ``i``. A source is
read when its valid bit is set and it is FP or not x0.

Dependences
~~~~~~~~~~~

For every source ``rs1`` (if ``rs1_valid``), ``rs2`` (if ``rs2_valid``),
``rs3`` (if ``rs3_valid``) and for ``rd`` (if allocating, for the stale
register) of slot ``i``, RN1 records where the value comes from, in this
priority. A register is compared as the pair (class, number), so x5 and f5
never match:

1. the youngest older slot ``k < i`` of the group that is allocating with
   ``rd`` equal to the register (code ``GRP k``);
2. else the youngest slot ``k`` of the group in RN2 that is allocating with
   that ``rd``, when an RN2 group is present and leaves RN2 in this cycle
   (code ``PREV k``): that group writes the map at the end of this cycle, after
   this group's map read;
3. else the map table of the register's class (code ``MAP``), with the
   physical register read now.

A group is taken from decode only in a cycle in which RN2 is empty or its group
leaves, so the group recorded as ``PREV`` is always the group that next leaves
RN2, and it is the last-group register set while this group is in RN2.

Formation
~~~~~~~~~

The decoded group carries one pointer per instruction (``mop_ptr``: valid,
offset 1..7, ctrl). Formation checks each pointer against the decoded
instructions; the pointer is a hint and is never trusted. No pair is formed
and no pointer is used when ``wh_csr_status_if.mwhctl.mop_group_en`` is 0.

Definitions, for instructions H (head candidate) and T (tail candidate) with
``rd(H) = r``. Every register compare below is of the pair (class, number):
a register is the same only when its class bit is the same too.

* Head candidate: ``fu == FU_ALU`` with an integer ``rd`` (an *integer
  head*), or ``fu == FU_FMA`` with an FP ``rd`` (an *FP head*); ``rd_valid``
  and no ``exc.valid`` in both cases. An FP head with ``rs3_valid`` (FMADD,
  FMSUB, FNMSUB, FNMADD) is an *R4 head*.
* Tail candidate for ``r``, no ``exc.valid``, with link bits
  ``l1 = rs1_valid && rs1 == r``, ``l2 = rs2_valid && rs2 == r`` and
  ``l3 = rs3_valid && rs3 == r``. For an integer head:

  * ``FU_ALU`` with ``l1 || l2``;
  * ``FU_STORE`` with an integer ``rs2`` (not an FP store) and ``l1`` (the
    address base; ``l2`` may also be set: the data is then the head's result
    too);
  * ``FU_BRU`` with a conditional branch operation (``BR_BEQ`` ..
    ``BR_BGEU``) and ``l1 || l2``.

  ``tail_link = {l1, l2, 0}``. The tail's own source is rs1 when ``rs1_valid``
  and not ``l1``, else rs2 when ``rs2_valid`` and not ``l2``, else none (at
  most one exists, because a link bit is set).

  For an FP head: ``FU_FMA`` with ``l1 || l2 || l3``, whose *own operands*
  (the valid operands among rs1, rs2, rs3 whose link bit is clear) name at most
  one register (two own operands that name the same register count once), and
  none when H is an R4 head, whose rs3 takes IQ source field 2.
  ``tail_link = {l1, l2, l3}``; the tail's own source is the first own operand
  (rs1, rs2, rs3), else none. Every other kind of tail (loads, FP stores,
  FMISC, FCVT, FDIV, integer instructions) is refused, and so is a pair of an
  integer head with an FP tail or of an FP head with an integer tail: the
  link compares already refuse the latter, since the classes differ.
* Between: the instructions strictly after H and before T in program order.
* Serializing: ``fu`` is ``FU_CSR``, ``FU_SYS`` or ``FU_AMO``, or
  ``serialize`` is set.
* Bad transfer: ``pred_taken`` on an instruction that is not ``FU_BRU`` with
  an operation other than ``BR_JALR``.

A pair (H, T) satisfies the rules when all of these hold:

1. H is a head candidate and T a tail candidate for ``rd(H)``;
2. no instruction between has ``rd_valid`` with ``rd == rd(H)`` (the link
   reads H's result);
3. the number of instructions between with ``pred_taken`` equals
   ``mop_ptr(H).ctrl``, and none between is a bad transfer;
4. none between is serializing, and none between is ``FU_BRU`` with
   ``BR_JALR``;
5. there is no ``FU_STORE`` between that is followed by a ``FU_LOAD``
   between;
6. not both: an instruction between reads ``rd(H)`` (``rs1_valid`` and
   ``rs1 == rd(H)``, or the same for rs2 or rs3), and an instruction between
   has ``rd_valid`` with ``rd`` equal to T's own source register (the
   dissertation's cycle heuristic, detector rule 1).

Rules 3 to 6 are the detector's refusal rules 1 to 5; the harmful mark (rule
6 of the detector) is the detector's alone; the FP source rule of rule 1 is the
detector's ``refuse_fp_sources``. The rules use the decoded fields
of the instructions between even when those have an exception.

Choice of pairs in a group G (slots ``0 .. n-1``):

1. The pending tail: when the RN2 group has a pending candidate (below) whose
   tail position ``p`` is a valid slot of G and the pair satisfies the rules
   (the between instructions are the candidate's group after its head and
   slots ``0 .. p-1`` of G, `Pending pairs`_), slot ``p`` is *claimed* as that
   pair's tail.
2. Heads in slot order ``i = 0 .. n-1``: slot ``i`` is skipped when it is
   claimed. Otherwise, when its pointer is valid with offset ``o``:

   * if ``i + o < n``: the pair (``i``, ``i + o``) is formed when slot
     ``i + o`` is not claimed and the pair satisfies the rules; slot ``i + o``
     is then claimed;
   * else, if ``i + o - n < W`` and G has no pending candidate yet, and the
     rules that concern G alone hold for slots ``i+1 .. n-1`` (H is a head
     candidate; rules 2, 4 and 5; none is a bad transfer; at most ``ctrl`` of
     them have ``pred_taken``): slot ``i`` is G's *pending candidate* with tail
     position ``p = i + o - n`` in the next group;
   * else the pointer forms nothing.

A claimed slot is never a head; a head has at most one tail; a tail has one
head. A pointer with offset 0, or with ``harmful`` set, forms nothing.

Pending candidate summary, registered with G into RN2: head slot, tail
position, ctrl, ``rd(H)`` with its class, whether H is an R4 head, and over
G's slots after the head: whether one reads ``rd(H)``, whether one is a store,
whether one has ``pred_taken`` (at most one, else there is no candidate), and
the set of architectural registers written (a 64-bit mask over both
classes).

Per-group counts registered into RN2: instructions (ROB entries), allocating
slots of each class, branches, loads, store-queue users, and IQ entries
assuming the pending tail (if claimed) joins its head: non-ROB-only slots minus
in-group tails minus the claimed pending tail.

RN2
---

Allocation
~~~~~~~~~~

Each free list is read at ``head + 0 .. head + W-1``; allocating slot ``i``
takes entry ``dst_off[i]`` of the free list of its class. The group's checkpoints are the ``n_br`` lowest free
checkpoint indices (``wh_prio_enc_multi`` over ``~ckpt_busy``); branch slot
``i`` takes the one of rank ``br_rank[i]`` as its ``br_tag``.

``br_mask`` of slot ``i`` = ``ckpt_busy`` with the tags of the group's branch
slots before ``i`` added, and with the bits of this cycle's correct
resolutions removed. A branch's own tag is not in its mask.

``rn2_ok`` holds when each free list covers the group's allocating slots of
its class (``tail - head >= n_alloc`` for the integer list, ``>= n_falloc``
for the FP list) and at least ``n_br`` checkpoints are free; otherwise RN2
stalls (``dispatch_stall_preg`` or ``dispatch_stall_fp_preg``,
``dispatch_stall_checkpoint``). A group with no FP destination never waits
for the FP list, so integer code sees no new stall or bubble.

Sources and wake tags
~~~~~~~~~~~~~~~~~~~~~

``new[i]``: the register allocated to slot ``i``. ``self_wake[i]``, the tag
consumers of slot ``i`` wait on:

* ``new[h]`` for the tail of an in-group pair with head ``h``;
* the head's register (from the last-group registers) for a pending tail
  whose pair is confirmed this cycle (`Pending pairs`_);
* ``new[i]`` otherwise (singles, heads, pending candidates).

For a source with code (the source's ``fp`` bit is its class bit):

* ``MAP`` and physical register ``p`` read in RN1: ``prs = p``; ``ready =
  written[p]``; ``tag = written[p] ? p : wake[p]``, with the written bits and
  wake tags of the source's class (the integer table is read for rs1 and rs2
  of every slot, the FP table for rs1, rs2 and rs3);
* ``GRP k``: ``prs = new[k]``, ``ready = 0``, ``tag = self_wake[k]``;
* ``PREV k``: ``prs``, ``tag`` = physical register and wake tag of slot
  ``k`` in the last-group registers; ``ready = 0``.

The stale register of an allocating slot is ``p``, ``new[k]`` or the
last-group register of slot ``k`` by the same code.

A source that is ``ready`` needs no wakeup: its producer has retired, so the
value is in the register file and carries no speculation. Every other source
gives the tag to wait on and leaves the ready state to the scheduler, which
looks the tag up at DS in its tag ready table (scheduler chapter, "Tag ready
table"). Using the written bit for ``ready`` also ends the use of a wake tag
once its producer has retired: a wake tag is consulted only while the
register's written bit is clear.

Updates when the group leaves RN2 (``rn2_adv``), each in the tables of the
destination's class: ``head += n_alloc`` (``n_falloc``); map ``[rd] =
new[i]`` in slot order; ``written[new[i]] = 0``, ``wake[new[i]] =
self_wake[i]``; last-group registers; checkpoint of each branch slot ``i``:
both maps with the writes of slots ``0 .. i`` applied, both heads advanced by
the allocating slots ``0 .. i`` of their class, and its ``br_mask``;
``ckpt_busy`` gains the group's tags.

ROB, LQ and SQ indices
~~~~~~~~~~~~~~~~~~~~~~

The ROB, the LSU publish their tails every cycle; a group that leaves RN2 is
written in the next cycle, after the DS group (written in this cycle, if
any). So RN2 assigns ``rob_idx`` of slot ``i`` = ``wh_rob_alloc_if.tail`` +
(DS group's instruction count if DS holds a group) + ``i``, wrapping at
``rob_entries`` (the wrap bit of ``rob_ptr_t`` is kept internally; entries carry
the index). ``lq_idx`` and ``sq_idx`` likewise from ``lq_tail`` and ``sq_tail``
with the DS group's load and store counts and the number of older loads (store
users) of the group, wrapping at ``lq_entries`` (``sq_entries``). Every slot
gets both indices: a load's ``sq_idx`` is the SQ index the next store takes
(the stores older than the load are those before it), a store's ``lq_idx`` the
LQ index the next load takes.

Entries
~~~~~~~

ROB entry (``rob_entry_t``) of every valid slot: decoded fields, ``rd``,
``rd_valid`` = allocating, ``rd_fp`` = allocating with an FP ``rd`` (``pdst``
and ``stale_pdst`` are then FP registers), ``fp_dirty`` from decode, ``pdst`` =
``new[i]``, ``stale_pdst`` (of the class of ``rd``), ``serialize``,
``is_branch`` = branch, ``br_tag``, ``is_load``, ``is_store`` (store-queue
user), ``lq_idx``, ``sq_idx``, ``exc``, ``complete`` = ROB-only, ``pair_head``,
``pair_tail`` (in-group pairs, pending pairs as confirmed).

``exe_uop_t`` of a slot: decoded fields (``fp_fmt``, ``fp_rm`` included),
``prs1``/``prs2``/``prs3`` with their valid bits, ``prs1_fp``/``prs2_fp`` (set
only with the valid bit; ``prs3`` is always FP), ``pdst``/``pdst_valid``,
``pdst_fp`` (set only with ``pdst_valid``), ``rob_idx``, ``br_mask``,
``br_tag`` (0 for non-branches), ``lq_idx``, ``sq_idx``.

IQ entries (``iq_entry_t``), one per slot that is not ROB-only, not the tail of
an in-group pair and not a confirmed pending tail, compacted from IQ slot 0 in
program order:

* single: ``src[0]``, ``src[1]`` = the slot's rs1, rs2 sources (``valid`` =
  ``rs1_valid``/``rs2_valid``, ``fp`` = their class); ``src[2]`` = the rs3
  source of an R4 FMA, else invalid; ``dst_tag`` = ``new[i]``, ``dst_valid`` =
  allocating, ``dst_fp`` = allocating with an FP ``rd``; ``head`` = its
  ``exe_uop_t``;
* in-group pair: as a single for the head, plus ``is_pair`` = 1, ``src[2]`` =
  the tail's own source (invalid if none) unless the head is an R4 head (then
  ``src[2]`` stays the head's rs3 and the tail has no own source), ``tail``,
  ``tail_link``. For an FP pair the entry's tag is the head's FP register
  (``dst_fp`` = 1): ``src[0]``, ``src[1]`` = head rs1, rs2; ``src[2]`` = head
  rs3 or the tail's own source; ``tail_link.src1/src2/src3`` mark the tail's
  operands a, b, c that take the head's result, every other tail operand reads
  ``src[2]``;
* pending head: as a single plus ``pending`` = 1 (`Pending pairs`_);
* ``at_head_only`` = 1 for ``FU_CSR`` and ``FU_AMO``;
* ``port`` from the port class (`Port binding`_).

An invalid source is written ``valid`` = 0, ``fp`` = 0, ``tag`` = 0, ``ready`` = 1.

LSQ entries (``lsq_alloc_t``), one per load or store-queue user, compacted from
slot 0 in program order: ``is_load``, ``is_store``, ``is_amo`` (``FU_AMO``;
it is also ``is_store``), ``fp`` (an FP load, FLW or FLD, or an FP store,
FSW or FSD), ``mem_op``, ``mem_size``, ``mem_unsigned``, ``rob_idx``,
``br_mask``, ``lq_idx``, ``sq_idx``, ``ftq_idx``, ``ftq_offset``.

Dispatch
--------

Resource check
~~~~~~~~~~~~~~

The DS group needs ``n_rob`` ROB entries, ``n_iq`` IQ entries (a pair or a
pending head counts 1, a pending tail 0), ``n_lq`` and ``n_sq``. It *fits* when
``free_count`` of the ROB, ``free_count`` of the IQ, ``lq_free_count`` and
``sq_free_count`` each cover it. The counts are registered by their owners; an
entry written in cycle c is no longer counted free in c+1, an entry freed in c
is counted from c+1.

``ds_go`` = DS valid, no kill, no flush, and:

* the group completes a pending pair (it is *forced*, `Pending pairs`_): always;
* else, the group fits, and, if it holds a pending head, the pending rule
  holds or the group is forced.

Every valid slot of a group that goes is written: ``wh_rob_alloc_if.valid[i]``
for every instruction, ``wh_iq_alloc_if.valid[k]`` for the compacted IQ
entries, ``wh_lsq_alloc_if.valid[k]`` for the compacted LSQ entries. The
``br_mask`` fields written have this cycle's correct resolutions removed
(combinationally from ``wh_branch_if.resolve``), so that no written mask holds
a bit whose checkpoint is freed in the same cycle.

Pending pairs
~~~~~~~~~~~~~

A pair whose tail is in the next group is formed across RN1, RN2 and DS of
two groups A (head) and B (tail):

* A in RN1: slot ``h`` becomes A's pending candidate (`Formation`_).
* A leaves RN2 in cycle x: in x, B is in RN1. If B is taken in x and its slot
  ``p`` satisfies the rules with the candidate, B's slot ``p`` is claimed
  (a *pending tail*) and A enters DS with a *pending head*; otherwise the
  candidate is dropped and A's head enters DS as a single. (In x, A leaves RN2
  and B is taken at the same edge: a group is taken only when RN2 is free.)
* A in DS with a pending head, B in RN2: the *pending rule* holds when B can
  leave RN2 this cycle (``rn2_ok``) and the free counts cover A and B
  together (ROB, IQ, LQ and SQ, with B's IQ count as registered in RN1). A is
  written only when the rule holds: its head with ``pending`` = 1. B leaves
  RN2 in the same cycle, and its tail is *converted*: its wake tag is the
  head's register (the MOP tag), so B's consumers of the tail, in B and in
  later groups, wait on the MOP tag.
* B in DS in the next cycle is forced: it is written in that cycle with
  ``pend_tail_valid`` and ``pend_tail`` = {tail's own source, tail
  ``exe_uop_t``, ``tail_link``}. The free counts covered it in the previous
  cycle and only dispatch lowers them, so it fits; the one exception is the
  cycle after the ROB takes an event at commit, in which the ROB publishes no
  free entries and drops the group, and the flush of the next cycle removes
  it from the other queues.
* FP pairs cross groups in the same way. When the pending head is an R4 head,
  its rs3 holds IQ source field 2, which the completion writes: the
  completion's ``pend_tail.tail_src`` then repeats the head's rs3 source (the
  one written with the head; the scheduler looks its tag up again), so the
  entry keeps it whatever the scheduler does with the field. The formation
  rules give such a tail no own source.

This is the architecture's rule (section "Formation and dependence
conversion"), with one addition for a group that is forced and also holds a
pending head (B above, whose own head points into the group C after it): B
cannot wait for C. If the pending rule for B and C does not hold in that
cycle, B's pending candidate is *released*: B's head is written as a single
(``pending`` = 0, port class of a single ALU or FMA instruction, ``pair_head``
= 0),
and C's claimed tail is renamed as an ordinary instruction: if C leaves RN2 in
that cycle its tail is not converted, and if C stays in RN2 its claim is
dropped and its IQ count grows by one. The decision in the cycle is made
before C's wake tags are written.

The architecture also lists ``pend_release`` for a tail that does not arrive;
with the rule above a pending head is written only when its tail is sure to
follow in the next cycle, so ``pend_release`` is sent only in a cycle with a
kill in which DS holds a forced group (the kill removes that group, and the
IQ's pending head with it; the release covers the case where the head is not
removed). ``pend_tail_valid`` is never sent in a kill or flush cycle.

Deadlock freedom
~~~~~~~~~~~~~~~~

A pending head waits in DS for resources that only older instructions hold:
free registers and checkpoints come back when older instructions retire or
older branches resolve, ROB, IQ, LQ and SQ entries when older instructions
issue, retire or drain; no older instruction waits for A or B. The elaboration
checks make two groups always fit into empty queues.

Port binding
~~~~~~~~~~~~

Each IQ entry has a port class:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Entry
     - Port
   * - ALU single, pair with an ALU tail, pending head with an ALU tail
       (``ALT``)
     - P0 or P1, alternating
   * - Pair or pending head with a branch tail
     - P0
   * - Pair or pending head with a store tail
     - P1
   * - ``FU_CSR``
     - P0 (``at_head_only``)
   * - ``FU_BRU`` (single)
     - P2
   * - ``FU_MUL``, ``FU_DIV``
     - P3
   * - ``FU_LOAD``
     - P4
   * - ``FU_STORE`` (single), ``FU_AMO``
     - P5 (``FU_AMO``: ``at_head_only``)
   * - ``FU_FMA`` single, FP pair, pending FP head (``FALT``)
     - P6 or P7, alternating
   * - ``FU_FDIV``; ``FU_FMISC`` with ``FP_MV_F_X`` (FMV.W.X, FMV.D.X);
       ``FU_FCVT`` with ``FP_CVT_F_X`` (from integer)
     - P7
   * - ``FU_FMISC`` otherwise; ``FU_FCVT`` otherwise (to integer, between
       the formats)
     - P6
   * - FP loads (``FU_LOAD``), FP stores (``FU_STORE``)
     - P4, P5, as the integer ones

A register ``alu_next`` (reset P0) gives the port of the next ``ALT`` entry.
In IQ slot order, an ``ALT`` entry takes ``alu_next`` and flips it; an entry
bound to P0 by its class sets ``alu_next`` to P1, one bound to P1 sets it to P0.
``alu_next`` is updated when the group is written. A released pending head is
an ``ALT`` entry (a released FP head a ``FALT`` entry). The FP ports have their
own register ``fp_next`` (reset P6) with the same rule: a ``FALT`` entry takes
it and flips it, an entry bound to P6 sets it to P7 and one bound to P7 sets it
to P6, so the FMA work is balanced between the two FMA pipes as the ALU work
is between the ALU lanes.

The architecture starts the alternation of each group at the port with fewer
waiting entries. The IQ does not publish its waiting entries per port on
``wh_iq_alloc_if``, so this unit continues the alternation from the previous
group instead; see `Differences from the specification`_.

Recovery
--------

Correct resolution
~~~~~~~~~~~~~~~~~~

``wh_branch_if.resolve[j]`` with ``valid`` and not ``mispredict`` frees
checkpoint ``br_tag`` in this cycle: its bit leaves ``ckpt_busy``, every
checkpoint mask, the ``br_mask`` of every slot in RN2 and DS (registers and
the DS outputs of the cycle). The freed checkpoint can be allocated from the
next cycle.

Kill
~~~~

With ``kill.valid`` in cycle r+1 for checkpoint ``k``:

* RN2 and DS are emptied; nothing is taken from decode or written;
* both map tables := checkpoint ``k``'s maps; both free-list ``head``
  pointers := checkpoint ``k``'s heads;
* ``ckpt_busy`` := checkpoint ``k``'s mask without this cycle's correct
  resolutions: ``k`` and every younger checkpoint are freed (every busy
  checkpoint is either older than ``k``, and in its mask, or younger);
* the last-group registers are invalid.

Everything is in place for a group taken in r+2. The written bits and wake
tags need no repair: the registers allocated after the branch are free again
and are cleared and rewritten when they are next allocated; their stale content
is never read, because no restored mapping names them.

Releasing the registers of the killed instructions by moving ``head`` back is
correct because the free list is allocated and released in program order:
every entry between the checkpoint's head and the current head was taken by
an instruction younger than the branch, and the list never overwrites them,
since at most NP - 32 registers are free at once and ``FL_DEPTH`` is at least
that. The same holds for the FP list with NPF - 32.

Flush
~~~~~

With ``wh_flush_if.valid``: RN2 and DS emptied, nothing taken or written; each
map table := its committed map (including the retirements of the cycle); each
``head`` := its committed head (likewise); ``ckpt_busy`` := 0; last-group registers invalid.
After a flush every mapped register has retired, so its written bit is set and
every source of the next groups is ready or produced by the new groups.

Commit
~~~~~~

For each slot of ``wh_commit_if.slot`` with ``valid`` and ``rd_valid``, in slot
order, in the tables of the slot's ``rd_fp`` class (``pdst`` and
``stale_pdst`` are registers of that class): committed map ``[rd] = pdst``;
``written[pdst] = 1``; ``stale_pdst`` is written at the free-list tail
(``tail`` advances by the count of the class); committed head advances by the
same count. The register becomes allocatable in the next cycle. ``rd_fp`` is
driven by the ROB from the ROB entry's ``rd_fp``.

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Port of ``wh_rename``
     - Use
   * - ``clk``, ``rst_n``
     - Core clock; synchronous active-low reset.
   * - ``wh_decode_if.rename decode_i``
     - ``valid``, ``uop`` (RN1); ``ready`` out, registered (skid buffer
       empty).
   * - ``wh_rob_alloc_if.dispatch rob_o``
     - ``valid``, ``entry`` out (DS); ``tail``, ``free_count`` in.
   * - ``wh_iq_alloc_if.dispatch iq_o``
     - ``valid``, ``entry``, ``pend_tail_valid``, ``pend_tail``,
       ``pend_release`` out; ``free_count`` in.
   * - ``wh_lsq_alloc_if.dispatch lsq_o``
     - ``valid``, ``entry`` out; ``lq_tail``, ``sq_tail``, ``lq_free_count``,
       ``sq_free_count`` in.
   * - ``wh_ftq_read_if.reader ftq_o`` (N = W)
     - ``rd_idx[i]`` out = the FTQ index of RN2 slot i; ``rd_block_pc[i]`` in
       (the block's start address). The LSQ entry of a load or store carries
       ``ssp_pc`` = PC bits 20:1: the block start's bits 20:4 and the slot's
       parcel offset (the block is 16-byte aligned), for the store-set
       predictor's PC-indexed SSIT (architecture chapter, "Decisions after the
       first integration"; LSU chapter, "Store-set predictor").
   * - ``wh_branch_if.sink branch_i``
     - ``resolve[1:0]`` (correct resolutions), ``kill``.
   * - ``wh_flush_if.sink flush_i``
     - ``valid``.
   * - ``wh_commit_if.sink commit_i``
     - ``slot[]``: ``valid``, ``rd``, ``rd_valid``, ``rd_fp``, ``pdst``,
       ``stale_pdst``.
   * - ``wh_csr_status_if.sink csr_status_i``
     - ``mwhctl.mop_group_en``.
   * - ``wh_perf_if.rename_src perf_o``
     - ``perf_rename_t``.

Output timing: ``wh_rob_alloc_if``, ``wh_iq_alloc_if`` and ``wh_lsq_alloc_if``
entries come from the DS registers; the ``valid`` bits are the registered slot
valid bits gated by ``ds_go``; the ``br_mask`` fields have this cycle's correct
resolutions removed; the IQ ``port`` and, for a pending head, ``pending``,
``pair_head`` and the port class follow the release decision of the cycle.
``wh_decode_if.ready`` is a register.

The unit drives no wakeup: the architecture's "ready state read at rename"
is the scheduler's tag ready table (scheduler chapter), and this unit's
``ready`` bit means only "the producer has retired".

Performance events
------------------

``perf_rename_t``, registered (one cycle after the event):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Event
   * - ``pairs_formed``
     - IQ entries written as a pair (in-group pairs) plus a pending pair
       completed (``pend_tail_valid``) in the cycle; at most 2.
   * - ``fp_pairs_formed``
     - The FP pairs (FMA head and tail) among ``pairs_formed``.
   * - ``pointers_rejected``
     - Valid MOP pointers (grouping enabled) that formed no pair: counted
       for a group when it leaves RN2 (pointers that formed nothing, pointers
       of claimed tails, and a pending candidate dropped at that time), plus 1
       for a pending candidate released in DS; at most W + 1.
   * - ``dispatch_stall_rob``, ``dispatch_stall_iq``, ``dispatch_stall_lq``, ``dispatch_stall_sq``
     - DS holds a group, no kill or flush, and the group is not written
       because of that resource: the first short one in the order ROB, IQ,
       LQ or SQ, checked for the group alone, or for A and B together when A
       waits for the pending rule and B could leave RN2.
   * - ``dispatch_stall_preg``
     - RN2 holds a group that has fewer free integer registers than it
       allocates.
   * - ``dispatch_stall_fp_preg``
     - RN2 holds a group that has fewer free FP registers than it allocates
       (both preg events can be set in one cycle).
   * - ``dispatch_stall_checkpoint``
     - RN2 holds a group that has fewer free checkpoints than it has
       branches.

Timing
------

Estimates of logic depth (the synthesized figures are in the synthesis notes,
``syn/README.rst``, and in `Results`_):

* RN1: decode registers -> 6-bit comparators of (class, number) (W x 4
  against the older slots and the RN2 group), 63:1 map read over both map
  tables (7 bits), pointer decode and the pair rules (comparators shared with
  the dependence check, the FP tail's own-operand compare of three 6-bit
  registers, OR over at most 6 slots), the greedy choice over 4 heads (a chain
  of 4 small stages): about 19 gate levels, registered.
* RN2: free-list read (``FL_DEPTH``:1 multiplexer from the head register,
  W entries, integer or FP list by the slot's class), 4:1 slot select,
  wake-tag and written-bit reads (NP:1 and NPF:1 from the registered map
  values, in parallel, 2 x W integer and 3 x W FP reads), 2:1 class select,
  source select, compaction of IQ and
  LSQ entries (W:1 per slot, selects from a prefix count of registered
  flags), map-table write decode and the checkpoint snapshot select (W:1 per
  checkpoint): about 16 levels. The pending-pair decision of the cycle
  (counts compare in DS) reaches the wake-tag select and the IQ compaction of
  the tail slot: about 6 levels before them.
* DS: small adders and comparators on registered counts, the port
  alternation over W entries, output gating.
* Published counts (inputs) to the registers: counts compare, ``ds_go``,
  ``rn2_adv``, ``take`` and the skid buffer's load enable: about 12 levels.
  ``wh_decode_if.ready`` is a register; the skid buffer adds a 2:1
  multiplexer in front of RN1.
* Kill restore: one-hot 16:1 AND-OR read of the two checkpoint
  ``wh_flop_array`` cells (217 and 224 bits) and of the two heads from the
  registered ``kill`` into the map and head registers.

Verification
------------

Bound checker ``wh_rename_chk`` (``dv/assert``) and unit test ``tb_rename``
(``dv/unit/rename``). See the test's header and `Results`_. The directed F and D test
``tb_rename_fp`` (``rename_fp_vision_host``, ``rename_fp_bringup_min``) has a reference of
its own, in program order, of both register classes (maps, committed maps, free lists,
written bits, wake tags and checkpoints), written from this chapter and the chapter "F
and D in the core"; its phases are listed in its header and in the test plan (rows RN-07
to RN-10). For F and D the
checker adds: FP pairs of two FMA operations on P6 or P7 with an FP MOP tag,
integer pairs without FP tails, the link bits of each kind of pair, an R4
head's rs3 in field 2 with no own tail operand, the fixed ports of every FP
operation, the class bits of the sources and of the destination against the
entry's uop, distinct destinations per class, and the FP free-list capacity.

Results
~~~~~~~

``make test TESTS=rename`` (both configurations in one bench, seed 1): passes.
Vision-host 49,245 instructions dispatched (6,392 with an FP destination),
2,446 pairs (170 of them FP pairs, 815 pending, 18 released), 258 kills, 75
flushes; bringup-min 22,320 dispatched (3,033 with an FP destination), 1,129
pairs (78 FP), 103 kills, 52 flushes; 0 errors. The bench's F and D phases mix
integer and FP instructions (FMA with two and three sources, divide, moves and
conversions between the classes, compares, FP loads and stores, f0 and x\ *i*
/ f\ *i* of one number) and FP head-between-tail patterns; its model keeps the
registers by class and number, and checks the FP sources, classes, field 2,
``tail_link.src3``, the FP ports, ``fp_pairs_formed``, and the FP free list
and FP map after each drain. A planted test bug (the R4 field rule removed from
``wh_rename_form``, on a copy of the tree) was caught by the bench's model and
by ``a_fp_pair_r4_field``. The bench does not count pending FP pairs nor R4
heads apart, so how often the R4 completion path ran is not measured.
At the top level, ``make test TESTS="top_vision_host_rv64i_alu
top_vision_host_random_s1 top_vision_host_fp_pair_chain"`` passes with the
checker bound; the bringup-min top-level tests were not run with this version.
The throughput phase gives 4.00 instructions a cycle at vision-host (2.00 at
bringup-min) with a latency of 2 cycles from decode to
DS, with the input skid buffer and decode's registered ready checked against
the bench's model of the buffer; the LSQ entries' PC bits are checked against
the bench's FTQ stand-in. Synthesis: ``syn/README.rst`` (its figures predate
the F and D changes; the unit was not synthesized again).

Differences from the specification
----------------------------------

* Checkpoints per group: the architecture chapter gives at most
  ``decode_width`` / 2 checkpoints allocated per rename group. This unit
  allocates a checkpoint for every branch of the group (up to W) in one
  cycle, so decode never has to split a group; it costs a W:1 snapshot
  select per checkpoint.
* Every ``FU_BRU`` instruction takes a checkpoint, JAL included (the front
  end does not correct direct-jump targets at fetch, so a JAL can mispredict
  and is resolved in execute). The architecture chapter's section
  "Branch-mask kill" names conditional branches and JALR.
* Port alternation starts from the port after the previous group's last
  ALU binding, not from the port with fewer waiting entries (no such count on
  ``wh_iq_alloc_if``).
* Wake tags are kept per physical register, not in the map table (see
  `Storage`_); the behaviour seen at the interfaces is the same.
* A forced group's own pending candidate is released when its pending rule
  fails (`Pending pairs`_); the architecture does not cover this case.
* ``pend_release`` is used only in the kill case described in `Pending
  pairs`_.
* FP tails whose own operands name one register in two operands (for
  example an FMADD tail reading another register as b and c) are accepted:
  the register fits IQ source field 2 once. The integration chapter counts
  the registers the own operands name, which is the same rule; a detector
  that counts operands instead refuses a few more pairs, never fewer.
* A pending FP pair with an R4 head repeats the head's rs3 source as the
  completion's ``tail_src`` (`Pending pairs`_); the integration chapter does
  not say what the completion carries in that case.
* The FP port alternation follows the ALU rule (continued across groups,
  moved by entries bound to P6 or P7 by their class).

Not implemented
---------------

Nothing of the scope above is left out.
