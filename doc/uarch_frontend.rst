Front end: branch prediction, fetch target queue, fetch, alignment
==================================================================

The front end turns a stream of predicted fetch blocks into instructions for
decode. It holds the branch prediction unit (BPU), the fetch target queue (FTQ),
the fetch stages IF0 and IF1 that drive the L1 instruction cache (its own
chapter, *L1 instruction cache*), and the aligner and instruction buffer of
IF2. Its top module is ``wh_frontend`` in ``rtl/frontend``; the file list is
``rtl/frontend/wh_frontend.f``.

.. contents::
   :local:
   :depth: 2

Terms
-----

Fetch block
  A 16-byte aligned piece of the address space, eight 16-bit *parcels*. The
  *base* of a block is its address with bits 3:0 cleared; the *position* of a
  parcel is address bits 3:1.

FTQ entry
  One predicted block: it starts at a *start position* (the position of the
  address fetch enters the block at) and ends either at the last parcel of
  the block (*fall-through*) or at the first predicted-taken control transfer
  (CFI) at or after the start position. Every instruction is owned by the
  entry of its *first* parcel.

Straddling instruction
  A 32-bit instruction whose first parcel is at position 7: its second parcel
  is at position 0 of the next block.

ftq_offset
  The position of an instruction's first parcel (``pc[3:1]``). Every reader
  forms ``pc = rd_block_pc + 2 * ftq_offset``, where ``rd_block_pc`` is the
  entry's base (see `FTQ read ports`_).

Configuration
-------------

All sizes come from the configuration record ``CFG`` (``wh_cfg_pkg``).

.. list-table::
   :header-rows: 1

   * - quantity
     - field
     - vision-host
     - bringup-min
   * - decode width W
     - ``decode_width``
     - 4
     - 2
   * - FTQ entries
     - ``ftq_entries``
     - 32
     - 8
   * - instruction buffer entries
     - ``ibuf_entries``
     - 16
     - 8
   * - BTB entries / ways / sets
     - ``btb_entries``, ``btb_ways``
     - 512 / 4 / 128
     - 64 / 2 / 32
   * - direction counters / rows of 8
     - ``bht_entries``
     - 4096 / 512
     - 512 / 64
   * - return stack entries
     - ``ras_entries``
     - 16
     - 8
   * - fetch block queue (IF1 to IF2)
     - fixed
     - 3
     - 3
   * - training queue
     - fixed
     - 4
     - 4

Elaboration checks (besides ``cfg_check``): ``btb_entries / btb_ways`` from 2
to 256 sets and ``btb_ways`` 1, 2 or 4; ``bht_entries`` at least 16 and at most
32768; ``ras_entries`` a power of two from 2 to 16; ``ibuf_entries`` 8 or 16 (a
block can produce 8 instructions); ``ftq_entries`` at least 4. The FTQ read
ports are built for N = 3 (execute), N = W (commit) and N = 1 (decode); the
instantiating top sizes the three ``wh_ftq_read_if`` accordingly.

Pipeline
--------

::

   BP0    BTB and direction-counter RAM read (address: start pc, history)
   BP1    tag compare, direction, first taken CFI, next pc; FTQ write; RAS update
   IF0    I-cache, ITLB and MOP pointer table request for the FTQ entry at the
          fetch pointer (same cycle as BP1 of that entry through a bypass)
   IF1    I-cache response; push into the fetch block queue (FBQ)
   IF2    predecode, instruction boundaries, check of the prediction, write of up
          to 8 instructions into the instruction buffer
   ID     the instruction buffer presents up to W instructions to decode

The BPU predicts one block a cycle. BP0 assumes that the block it looks up
falls through, unless the level-0 BTB (`Level-0 BTB`_) holds a next pc for
its lookup address; the next cycle's lookup is made at that assumed address.
When BP1 predicts something else (taken where fall-through was assumed, or a
different target, or fall-through where taken was assumed), the lookup made
behind the block is dropped and BP1's next pc is looked up in the next cycle:
one bubble. So a taken block costs no bubble when the level-0 BTB knew it,
one otherwise. The fetch side also takes one block a cycle while it hits in
the I-cache.

Redirect timing, counted from the resolving cycle r of a mispredicted branch
(``wh_branch_if.kill`` arrives in r+1):

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - r+1
     - kill seen; FTQ truncated; history and return stack repaired; BP0 reads
       the correct target; IF1, the FBQ, the aligner state and the instruction
       buffer are cleared; the fetch signals are gated so that decode sees no
       valid slot
   * - r+2
     - BP1 writes the first correct-path entry; IF0 requests it (bypass)
   * - r+3
     - IF1 (hit): block pushed into the FBQ
   * - r+4
     - IF2: instructions written into the instruction buffer
   * - r+5
     - first correct-path instruction offered to decode (ID)

A flush from commit (``wh_flush_if.valid``) has the same timing. A fence.i
flush also waits for ``icache_inval_done`` before IF0 requests again.

Branch prediction unit
----------------------

Modules ``wh_bpu`` (stages BP0 and BP1), ``wh_btb``, ``wh_btb_l0``, ``wh_bht``, ``wh_ras``
and ``wh_bp_train`` (training).

BP0: lookup address
~~~~~~~~~~~~~~~~~~~

Each cycle BP0 picks the lookup address ``pc0`` and the history ``h0``, in this
priority:

1. commit flush: ``flush.pc``; history and return stack from the checkpoints
   of the flushed instruction's FTQ entry (`Flush recovery`_; the current ones
   when the FTQ is empty);
2. branch kill: the resolved target (taken) or ``pc + 2`` / ``pc + 4`` (not
   taken), history and return stack repaired as in `Repair`_;
3. IF2 redirect (`Prediction check in IF2`_, `Jumps and returns in IF2`_):
   the base of the entry plus 16 (fall-through fix), the jump target or the
   checkpointed return-stack top; history ``{h_k, taken}``, return stack from
   entry ``k``'s checkpoints;
4. otherwise the registered next lookup address ``bp_pc`` and ``bp_hist``
   (BP1's next pc after a correction, else the address assumed behind the
   previous lookup).

The lookup is made (``lookup_go``) when the FTQ will have room for it: the
number of entries after this cycle's redirect plus a block in BP1 is below
``ftq_entries``, and the training unit does not hold the RAMs this cycle
(a redirect takes the RAMs from training). So BP1 never finds the FTQ full.
When the lookup is not made, ``bp_pc``/``bp_hist`` keep ``pc0``/``h0``.

A lookup reads the BTB set ``pc0[4 +: SET_BITS]`` (all ways, valid bits from
flops), and row ``pc0[4 +: ROW_BITS] ^ fold(h0)`` of the direction counters.
After a lookup without a redirect, the level-0 BTB is searched with
``bp_pc``: on a hit ``bp_pc`` becomes its next pc and ``bp_hist`` becomes
``{h0[30:0], 1}``; otherwise (and after a redirect's lookup) ``bp_pc``
becomes the next block base (``pc0[63:4] + 1``) and ``bp_hist``
``{h0[30:0], 0}``: the assumed successor is looked up in the next cycle.

BP1: prediction
~~~~~~~~~~~~~~~

With ``start = pc1[3:1]`` and ``tag1`` the partial tag of ``pc1``, for each way
``w``:

* ``match_w = valid_w && tag_w == tag1`` (stored in the FTQ for training);
* ``hit_w = match_w && pos_w >= start``;
* ``taken_w = hit_w && (cfi_w != CFI_BRANCH || ctr[pos_w] >= 2)``.

The taken CFI is the one with the lowest position among the ``taken_w``; of
two ways with the same position the lower way wins. With
``mwhctl.branch_pred_en = 0`` no way is taken. The block's next pc:

.. list-table::
   :header-rows: 1

   * - selected type
     - next pc
   * - none (fall-through)
     - ``{pc1[63:4] + 1, 4'b0}``
   * - ``CFI_RET``
     - top of the return stack
   * - any other
     - ``{pc1[63:40], target_w, 1'b0}``

BP1 writes the FTQ entry at the tail every cycle it holds a block that no
redirect drops. BP1 *agrees* with the assumption made behind the block when
it predicts taken and the level-0 BTB gave the same next pc (compared per way
with the way's target, and with the return-stack top for a return, in
parallel with the way select), or when it predicts fall-through and the
level-0 BTB missed. If it does not agree, the lookup made by BP0 in this
cycle is dropped, ``bp_pc`` becomes the next pc and ``bp_hist`` becomes
``{h1[30:0], taken}``. A taken ``CFI_CALL`` pushes the return
address ``base + 2 * pos + (len32 ? 4 : 2)``; a taken ``CFI_RET`` pops.
A taken CFI whose ``len32`` is set at position 7 *straddles*: the fetch side
fetches the next block (the *continuation*) for its second parcel before it
follows the target, and the continuation belongs to the same FTQ entry.

Level-0 BTB
~~~~~~~~~~~

``wh_btb_l0``: ``btb_entries / 32`` entries (vision-host 16, bringup-min 2),
fully associative in flops; each holds a 24-bit partial tag of a lookup pc
(pc bits 24:1 XOR bits 48:25 XOR bits 63:49: the start position is part of
it) and the next pc BP1 predicted the last time that lookup was taken. BP0
searches it with the registered lookup address (not with a redirect's,
which arrives late in the cycle), so the search is a compare of registers.
BP1 updates it when it does not agree: predicted taken, it writes the next pc
into the entry of the tag (searched again with BP1's pc), else into the
round-robin victim (valid bits and victim pointer reset); predicted
fall-through after a hit, it invalidates that entry. The content is a hint: a
stale or aliased entry costs the one-bubble correction, never a result.

BTB
~~~

Set associative, ``btb_ways`` ways of ``btb_entries / btb_ways`` sets, each way
one ``wh_ram_1p`` (registered read, no write mask) of ``btb_entry_t``:

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``tag``
     - 12
     - ``pc[T +: 12] ^ pc[T+12 +: 12]``, ``T = 4 + SET_BITS``
   * - ``pos``
     - 3
     - position of the CFI's first parcel
   * - ``len32``
     - 1
     - the CFI is a 32-bit instruction
   * - ``cfi``
     - 3
     - ``cfi_type_e``: ``CFI_BRANCH``, ``CFI_JAL``, ``CFI_JALR``,
       ``CFI_CALL``, ``CFI_RET``
   * - ``target``
     - 39
     - target bits 39:1; bits 63:40 are taken from the block's pc

Valid bits live in flops (reset clear). Allocation victim: the lowest invalid
way of the set, otherwise the way named by the set's round-robin pointer
(``btb_ways``-valued, in flops, reset 0), which then advances by one. A write
makes the way valid. An IF2 fix clears the valid bit of the way that made the
bad prediction.

Direction predictor
~~~~~~~~~~~~~~~~~~~

``bht_entries`` 2-bit saturating counters (0, 1 not taken; 2, 3 taken) in rows
of eight, one counter per parcel position: one ``wh_ram_1r1w`` of
``bht_entries / 8`` words of 16 bits (counter ``p`` in bits ``2p+1:2p``).
Contents after reset are undefined (the predictor is a hint). The row index is
``pc[4 +: ROW_BITS] ^ fold(h)`` where ``h`` is the 16-bit global history and
``fold`` XORs the consecutive ``ROW_BITS``-bit pieces of the newest
``HIST_LEN`` history bits (the last piece zero-padded), ``HIST_LEN =
min(32, 4 * ROW_BITS)`` for 512 rows or more and ``2 * ROW_BITS`` below:
vision-host (``ROW_BITS`` 9, 32 bits) ``h[8:0] ^ h[17:9] ^ h[26:18] ^ {4'b0,
h[31:27]}``, bringup-min (``ROW_BITS`` 6, 12 bits) ``h[5:0] ^ h[11:6]``. A
loop whose body takes two blocks needs twice its trip count in history bits
before its exit branch sees a history that differs from the iterations
before: the 16-iteration inner loop of the matrix-multiply kernel needs about
30 (with 16 bits its exit was mispredicted on every pass of the loop). In the
64-row table of bringup-min 24 bits aliased more than they separated
(``bpu_bringup_min``: a loop-of-four branch 12.5 % mispredicted, against at
most 2 % with 12 bits).

Global history: 32 bits, one bit per predicted block, 1 when the block ends in
a taken CFI, 0 when it falls through; the newest bit is bit 0. The history
used for a block's lookup is kept in its FTQ entry (``hist``).

Return stack
~~~~~~~~~~~~

``ras_entries`` return addresses (64-bit, flops, not reset) and a top pointer
(reset 0). Push: ``ptr + 1`` (wrapping), then write the address there. Pop:
``ptr - 1``. The top is ``ras[ptr]``. Overflow overwrites the oldest entry;
underflow wraps. Every FTQ entry keeps the pointer and the top entry from
before its block's own push or pop (``ras_ptr``, ``ras_top``): the checkpoint.

A restore (every redirect but a flush into an empty FTQ) writes the
checkpointed top back at the checkpointed pointer, loads the repaired pointer
and, for a call, writes its return address at the repaired pointer (one
above): two writes to different entries in one cycle. So a wrong path that
popped and pushed over the top entry cannot leave a wrong return address on
top; entries below the top that a wrong path overwrote are not restored.

Repair
~~~~~~

For a kill of the instruction at ``ftq_idx = k``, ``ftq_offset = o`` with
resolved ``taken``, ``cfi_type`` and ``target``:

* ``pc = base_k + 2o``; ``fall = pc + (is_rvc ? 2 : 4)``;
  next lookup ``taken ? target : fall``;
* history ``{hist_k[30:0], taken}``;
* return stack: entry ``ras_ptr_k`` rewritten with ``ras_top_k``, pointer
  ``ras_ptr_k``, then ``+ 1`` with a write of ``fall`` for ``CFI_CALL``,
  ``- 1`` for ``CFI_RET``;
* FTQ entry ``k``: ``taken``, ``pos = o``, ``len32 = !is_rvc``, ``cfi``,
  ``next_pc`` := next lookup; the tail moves to ``k + 1``.

The entries after ``k`` are dropped; entry ``k`` now ends at the resolved
instruction.

Flush recovery
~~~~~~~~~~~~~~

A commit flush empties the FTQ and restarts at ``flush.pc`` with the
checkpoints of the flushed instruction's entry ``e``: history ``hist_e``,
return stack as in a restore (entry ``ras_ptr_e`` rewritten with
``ras_top_e``, pointer ``ras_ptr_e``). The ROB chooses an event in cycle c for
the instruction at its head and flushes in c+2 (ROB chapter); in c its commit
read port's slot 0 names the head's FTQ entry. The FTQ keeps that index and
``commit.head_valid`` of each cycle for two cycles and uses the pair of c:

* ``e`` is that index when ``head_valid`` was set in c and the entry is still
  held; otherwise (an interrupt taken on an empty ROB, a head withheld for an
  interrupt or a debug step) ``e`` is the oldest entry, which on an empty ROB
  is the block of the last retired instruction;
* a ``FLUSH_REFETCH`` whose pc is in the block after ``e``'s block (bit 4
  differs: a serializing instruction that ended its block) takes history
  ``{hist_e[30:0], 0}``: the entry fell through to that block.

For a trap, xRET or debug entry the new path is unrelated to ``e``; its
checkpoints keep the return stack as it was at the flushed instruction, so
the returns after an ``mret`` back into the interrupted code find their
addresses.

Training
~~~~~~~~

``wh_bp_train`` registers ``resolve[0]`` and ``resolve[1]`` (cycle r) and
processes them in r+1 (T1). A resolution younger than that cycle's kill is
dropped (age: distance of ``ftq_idx`` from the FTQ head, then
``ftq_offset``). T1 reads the resolution's FTQ entry and decides:

* **Direction update** for ``CFI_BRANCH``: needed when the counter read at
  prediction time, moved one step towards the outcome, differs from the value
  read (a saturated counter that agrees with the outcome is not written).
* **BTB write** when the CFI is taken and either it was not in the BTB (no
  ``match_w`` with ``pos_w == ftq_offset`` at prediction time: allocate) or it
  was mispredicted (overwrite that way, the lowest such way), except a
  ``CFI_RET`` that was predicted taken at that position as a return (the
  return stack, not the BTB, was wrong; a way of another type at that
  position is rewritten). The entry written is ``{tag, ftq_offset, !is_rvc,
  cfi_type, target[39:1]}``, indexed by the block of the first parcel.
* ``perf.btb_miss_taken`` for a taken resolution that was not in the BTB.

Up to two operations a cycle enter a 4-entry training queue; one that finds
the queue full is dropped (a hint is lost, never a result). The queue head is
executed (T2) in a cycle without a BP0 redirect: T2 writes the BTB way and
reads the counter row, taking BP0's RAM cycle (one prediction bubble). T3
writes the counter row with counter ``ftq_offset`` moved one step towards the
outcome, starting from the row read in T2 or, when T2 read the row that the
previous T3 wrote, from that write.

Fetch target queue
------------------

``wh_ftq``: ``ftq_entries`` entries in flops, three pointers with a wrap bit:
``head`` (oldest held), ``tail`` (next to write) and, in ``wh_fetch``, the
fetch pointer. Per entry: ``start_pc`` (64 bits), ``next_pc`` (64 bits) and
``ftq_pred_t``: ``taken``, ``pos``, ``len32``, ``cfi``, ``btb_way``, ``hist``,
``ras_ptr``, ``ras_top``, the eight counters read (``bht_ctr``), ``btb_match``
and the position of each way (``btb_pos``).

* Write: BP1, one entry a cycle at the tail.
* Release: ``commit.ftq_release`` moves ``head`` to ``ftq_release_idx``, which
  must name an entry the FTQ holds (or the tail when everything before it is
  released); the distance from the head is taken modulo ``ftq_entries``.
* Kill: entry ``k`` updated as in `Repair`_, tail to ``k + 1``.
* IF2 fix of entry ``k``: ``taken`` := 0, ``next_pc`` := base + 16, tail to
  ``k + 1``.
* Flush recovery sample: the commit read port's slot 0 index and
  ``commit.head_valid``, kept two cycles (`Flush recovery`_).
* Flush: ``head`` := ``tail`` (empty); the storage is untouched, so reads in
  the flush cycle and the next cycles still return the old content until new
  entries overwrite it.

* IF2 redirect of entry ``k``: as in `Jumps and returns in IF2`_.

Priority in a cycle: flush, kill, IF2 redirect, BP1 write.

FTQ read ports
~~~~~~~~~~~~~~

Three ``wh_ftq_read_if.ftq`` ports, combinational from the flops: execute
(N = 3), commit (N = W) and decode (N = 1). For ``rd_idx[i]``:
``rd_block_pc`` is the **base** of the entry's block (``start_pc`` with bits
3:0 cleared), so that ``rd_block_pc + 2 * ftq_offset`` is an instruction's pc
for every instruction of the entry; ``rd_next_pc`` is the entry's next pc
(the predicted target of its taken CFI, or the next block base, or after a
kill the resolved next pc). The branch unit checks a predicted-taken
instruction's target against ``rd_next_pc``; a straddling CFI belongs to the
entry of its first parcel, which also holds its prediction.

Fetch: IF0 and IF1
------------------

``wh_fetch``. IF0 requests the block of the FTQ entry at the fetch pointer
when:

* the entry exists (the fetch pointer is not at the tail), or BP1 writes it in
  this cycle (bypass of BP1's start pc);
* ``icache.req_ready``;
* the FBQ will have room: FBQ count plus a request in IF1 is below 3;
* fetch is not waiting for ``retry`` after a miss, for ``icache_inval_done``
  after fence.i, or stopped after an exception, and no redirect is seen.

The request address is the entry's ``start_pc`` (the cache reads the aligned
block); the MOP pointer table is read for the same block
(``mpt.rd_vaddr`` = base). For an entry whose prediction straddles, IF0 then
requests the continuation (base + 16, same entry, no MPT read) before it moves
to the next entry.

IF1 receives the response. A hit or an exception is pushed into the FBQ
with the entry's start position and prediction (read from the FTQ), the MPT
pointers and the exception. On ``resp_miss`` the fetch pointer goes back to
the missed request (entry, or its continuation), the request in IF0 of that
cycle is killed in the next cycle (``req_kill``), and IF0 waits for a
``retry`` pulse in a later cycle. After an exception response IF0 stops
until the next redirect (the trap flushes). ``req_kill`` is driven in IF1 for
a redirect of this cycle and for a request behind a miss, an exception or an
IF2 fix.

Aligner: IF2
------------

``wh_aligner`` takes the FBQ head (an *item*: 16 bytes, start position,
prediction, MPT pointers, exception, FTQ index, continuation flag) and keeps
one *pending* parcel: the first half of a straddling instruction with its FTQ
index, base, MOP pointer and whether it is the entry's taken CFI.

For a normal item:

* If a parcel is pending, parcel 0 completes it; it is the first instruction
  of the item (``ftq_offset`` 7 in the pending entry) and the scan starts at
  position 1. Otherwise the scan starts at the item's start position.
* Boundaries: a parcel whose bits 1:0 are ``11`` starts a 32-bit instruction
  that covers the next parcel; any other parcel is a 16-bit instruction.
* End: predicted taken at ``pos``: instructions starting at positions up to
  ``pos``; otherwise up to 7. A 32-bit instruction starting at 7 becomes the
  pending parcel; it is the entry's taken CFI only when the prediction is
  taken at 7 with ``len32``.
* Each instruction gets its pc, ``ftq_idx``, ``ftq_offset``, ``pred_taken``
  (the taken CFI of the entry), the MOP pointer at its first parcel's
  position and no exception.

A continuation item completes the pending parcel (with ``pred_taken`` of the
pending parcel) and delivers nothing else; without a pending parcel it is
dropped.

An item with an exception delivers one instruction: the pending one, with
``exc.second_parcel = 1``, if a parcel is pending, otherwise one at the start
position; ``insn`` 0, ``is_rvc`` 0, ``exc.code`` from the I-cache. Nothing is
pending afterwards.

The item is consumed when the instruction buffer has room for all its
instructions; otherwise it waits.

Prediction check in IF2
~~~~~~~~~~~~~~~~~~~~~~~

For a normal item predicted taken at ``pos`` the aligner checks that a
boundary is at ``pos``, the instruction there is a CFI (``JAL``, ``JALR``,
``BRANCH``, ``C.J``, ``C.JR``, ``C.JALR``, ``C.BEQZ``, ``C.BNEZ``) and its
length agrees with ``len32``. If not (a partial-tag alias, or code changed
since training), the item is delivered as a fall-through block ending at 7,
with no ``pred_taken``; the FBQ is cleared in the same cycle, and in the next
cycle the front end redirects to base + 16 (`BP0: lookup address`_), the FTQ
entry is fixed, the fetch pointer moves to the entry after it and the BTB way
that predicted is invalidated. Instructions already in the instruction buffer
stay. A jump found in IF2 (next section) takes precedence over this
fall-through; the BTB way is invalidated then too.

Jumps and returns in IF2
~~~~~~~~~~~~~~~~~~~~~~~~

Predecode also finds, at every boundary, the unconditional transfers whose
target IF2 knows:

* direct jumps: ``JAL`` (a call when ``rd`` is ``ra`` or ``t0``, else
  ``CFI_JAL``) and ``C.J``, with their offsets (the ISA manual's J and CJ
  immediates, 21 bits);
* returns: ``JALR`` with ``rs1`` ``ra`` or ``t0``, ``rd`` neither, offset 0;
  ``C.JR`` with ``rs1`` ``ra`` or ``t0``.

A 32-bit one starting at position 7 (its second parcel is in the next block)
and the pending instruction completed at position 0 are not considered. The
first such instruction at a delivered position before the predicted-taken CFI
(any position up to 7 when the item is not predicted taken or fails the
check above; the predicted position itself is the BTB's hit) is a BTB miss:
the item is delivered up to it, it carries ``pred_taken``, the FBQ is cleared,
and the registered IF2 redirect (``if2_redirect_t``: entry, kind, position,
length, type, offset, BTB invalidation) is applied by the FTQ in the next
cycle:

* entry ``k``: ``taken``, ``pos``, ``len32``, ``cfi``, ``next_pc`` := target;
  tail to ``k + 1``; fetch pointer to ``k + 1``;
* target: jump ``{base_k, pos, 0} + offset`` (two adders in parallel give the
  target and its next block base); return ``ras_top_k``, the checkpointed top;
* history ``{hist_k[30:0], 1}``; return stack from entry ``k``'s checkpoints,
  then for a call ``+ 1`` with a write of the return address
  (``{base_k, pos, 0} + 2`` or ``+ 4``), for a return ``- 1``.

The branch unit then finds the jump predicted taken with the right target;
training allocates it in the BTB at its resolution (it was not a BTB hit at
its position), so the next fetch of the block predicts it in BP1. A redirect
costs the fetch of three blocks (IF2 in t, BP0 in t+1, the target in IF2 in
t+4) instead of a misprediction at execution.

Instruction buffer
~~~~~~~~~~~~~~~~~~

``wh_ibuf``: ``ibuf_entries`` ``fetch_slot_t`` in a circular buffer. Up to
8 writes a cycle at the tail, in program order. ``fetch.valid[i]`` is set
for ``i < count``, ``fetch.slot[i]`` is entry ``head + i``; when
``fetch.ready`` is high, ``min(count, W)`` entries leave. A flush or a kill
empties the buffer in its cycle and forces every ``fetch.valid`` low in that
cycle.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - port
     - signals and use in the front end
   * - ``boot_addr`` (input, static)
     - address of the first lookup after reset
   * - ``wh_icache_if.fetch``
     - IF0 ``req_valid``/``req_ready``/``req_vaddr``; IF1 ``resp_*``,
       ``retry``, ``req_kill``; ``perf_miss``, ``perf_prefetch`` feed the
       performance record
   * - ``wh_mpt_if.frontend``
     - ``rd_valid``/``rd_vaddr`` in IF0 for a normal request, ``rd_ptr`` in IF1
   * - ``wh_fetch_if.frontend``
     - ``valid``, ``slot``, ``ready`` as in `Instruction buffer`_
   * - ``wh_ftq_read_if.ftq`` x3
     - execute (N = 3), commit (N = W), decode (N = 1)
   * - ``wh_branch_if.sink``
     - ``resolve[]`` trains; ``kill``/``kill_resolve`` redirect in r+1
   * - ``wh_flush_if.sink``
     - ``valid``, ``pc`` redirect, ``kind`` (refetch in the next block);
       ``fence_i`` and ``icache_inval_done`` hold IF0
   * - ``wh_commit_if.sink``
     - ``ftq_release``, ``ftq_release_idx``; ``head_valid`` for the flush
       recovery sample
   * - ``wh_csr_status_if.sink``
     - ``mwhctl.branch_pred_en``
   * - ``wh_perf_if.frontend_src``
     - ``fetch_bubble`` (no valid slot offered to decode), ``icache_miss``,
       ``icache_prefetch``, ``btb_miss_taken``

Reset
-----

Reset empties the FTQ, FBQ, instruction buffer and training queue, clears the
BTB valid bits, the history, the return-stack pointer and every wait state,
and sets the next lookup address to ``boot_addr``. The BTB and counter RAMs and
the return-stack entries are not reset; the counters start undefined.

Hazards and ordering
--------------------

* BP1 and a redirect in one cycle: the redirect wins; BP1 writes nothing and
  does not touch the return stack.
* Kill and IF2 redirect in one cycle, or kill while a redirect is
  registered: the kill wins (the redirected block is younger than every
  instruction in the back end).
* The flush recovery sample relies on the ROB's event timing (event in c,
  flush in c+2, the head's entry on the commit read port in c). A change of
  that timing breaks only the exactness of the history, never a result.
* Training and prediction share the RAMs; a redirect lookup has priority, and
  a training operation costs one BP0 cycle. A counter row read by BP0 in the
  cycle T3 writes it returns the old row (a hint).
* The BTB RAM read data is held by the RAM wrapper while no read is made; BP1
  never stalls, so it never depends on held data.

Timing
------

Paths that set the cycle, as designed (no layout has been run on the unit):

* BP0: the kill record and the FTQ entry it names (32:1 read of the start pc and
  the history), the fall-through add, the pc multiplexer and the XOR with the
  folded history into the RAM addresses; the FTQ room check (a 5-bit distance)
  into the RAM enables.
* BP1: from the BTB and counter RAM outputs through the 12-bit tag compare, the
  counter select by position, the first-taken priority over eight positions and
  the way select to the target multiplexer; every path ends in a register (FTQ
  storage, next lookup address, return stack).
* IF2: from the FBQ head through the parcel predecode, the eight-parcel
  boundary chain, the prediction check, the jump mask and its prefix OR, the
  delivery mask and the instruction count to the room compare and the
  instruction-buffer write enables. The jump's offset and position go only
  to the IF2 redirect register.
* IF2 redirect cycle: from the registered redirect through the 32:1 read of
  the entry's base (or its checkpointed top) and the target add to the BP0
  pc multiplexer; the RAM index needs only the add's low bits, the next block
  base comes from a second adder in parallel.

Verification
------------

Unit benches, each run in both configurations (``dv/tests.list``):

* ``tb_bpu`` (``dv/unit/frontend``): BPU and FTQ against a model of this
  chapter's BTB, counters, history, return stack, training queue order and FTQ
  repair. The bench keeps the FTQ full and releases one entry at a time, so the
  model sees predictions and training in the RTL's order; the power-up contents
  of the counter RAM and return stack are taken from the arrays. Random program
  (about 12,000 blocks), two trained kernels that must then be predicted with at
  most 1-2 % mispredictions (they were predicted without one), a random program
  written over trained tables (IF2 fixes), prediction disabled, flushes and a
  reset in the middle. The bench emulates IF2's jump and return redirects on its
  program (vision-host: 455 jumps and calls, 58 returns; at least 50 and 20
  required) and names the flushed instruction's entry on the commit read port
  two cycles before 80 % of the flushes (75 such flushes). The level-0 BTB
  changes only when lookups are made, so the model's block order is unchanged.
* ``tb_aligner``: aligner and instruction buffer against the boundary rules with
  random RVC/32-bit streams, straddles, taken and wrong predictions,
  continuations, faults (also on a second half), kills and back-pressure, and
  the IF2 redirect record of every direct jump and return (position, length,
  type, offset) against the bench's own decoding of the ISA encodings. With
  full supply the delivery rate was 3.58 instructions a cycle (W = 4) and 1.89
  (W = 2): about one instruction in twelve of the random code is a jump that
  ends its block.
* ``tb_frontend``: the front end with the I-cache, a memory, an MMU model and a
  back end that executes the program: every correct-path slot checked (pc, bits,
  length, fault, MOP pointer, FTQ pc and next pc), kills with real resolution
  delays, traps on page faults (first and second parcel), refetch flushes,
  fence.i with the code rewritten at the pc, TLB misses. Measured: 4 cycles from
  the kill (r+1) to the first correct-path slot offered to decode, and 4.00
  (W = 4) and 1.87 (W = 2) instructions a cycle on straight code; 21.6 % of the
  returns that had a matching call mispredicted (vision-host; 28 % before the
  top entry was checkpointed). The bench's jump targets are not encoded in the
  jumps' immediates, so an IF2 redirect there goes to the encoded target and is
  corrected at execution; the target arithmetic is checked by ``tb_bpu`` and
  the top-level programs.

Checkers (``dv/assert``, bound by the benches): ``wh_frontend_chk`` (across the
top), ``wh_frontend_ftq_chk``, ``wh_frontend_align_chk``,
``wh_frontend_ibuf_chk``.

Hand-applied faults, each on a copy of one file, all caught: no forwarding in
the counter read-modify-write, no return-stack push on a kill of a call, no
offset in the younger-than-kill compare, a round-robin step on every write,
fault delivery with a pending first half, no length check in IF2, no
continuation request, no kill of the request behind a miss, no BP1 bypass into
IF0 (caught by the latency check). One (``>=`` for ``>`` in the pop count of
the instruction buffer) is equivalent.

Limitations
-----------

* The global history has one bit per block (taken or not). Where every block of
  a path ends taken, different paths to a branch give the same history, so such
  a branch is predicted by its block address alone.
* The return stack checkpoints its pointer and top entry; deeper entries
  overwritten on a wrong path are not restored.

Not implemented
---------------

* Indirect jumps and calls (``JALR`` other than a return, ``C.JALR``,
  ``C.JR`` through other registers) that miss in the BTB are found at
  execution; so are jumps and returns that straddle a block.
* A commit flush on an empty ROB or with a withheld head uses the oldest
  entry's checkpoints (`Flush recovery`_).
