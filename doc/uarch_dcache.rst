L1 data cache
=============

This chapter describes the L1 data cache (``rtl/dcache``, top ``wh_dcache``):
the word-skewed data banks and the tag arrays, the load pipeline that serves
the LSU's loads, the page walkers and the head accesses, the committed-store
drain, the miss status holding registers (MSHRs) with their line buffers, the
array sequencer that installs refilled lines, evicts victims and cleans the
cache for ``fence.i``, the write-back buffer (WBB), the AMO ALU and the
uncached (I/O) engine. File list: ``rtl/dcache/wh_dcache.f``.

It is written from the requirements, the architecture chapter (sections
"Load timing", "Load speculation and replay", "Memory system", "Errors"), the
interfaces chapter, the LSU chapter (how the LSU drives the three D-cache
ports), the bus interface chapter and the registers chapter (``mwhbuserr``).
Section `Verification`_ says what was run.

.. contents::
   :local:
   :depth: 2

Parameters and geometry
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 28

   * - Quantity
     - vision-host
     - bringup-min
     - Source
   * - Size, ways ``WAYS``
     - 32 KiB, 8
     - 4 KiB, 2
     - ``dcache_bytes``, ``dcache_ways``
   * - Sets ``SETS`` (index bits)
     - 64 (``paddr[11:6]``)
     - 32 (``paddr[10:6]``)
     - size / (64 x ``WAYS``)
   * - Tag ``paddr[39:TAG_LSB]``, ``TAG_LSB = 6 + log2(SETS)``
     - 28 bits
     - 29 bits
     -
   * - Data banks (``wh_ram_1p``, 64 bits wide)
     - 8 x 512 words
     - 8 x 64 words
     - one 8-byte word of a line per bank
   * - Tag arrays (``wh_ram_1p``, one word = all ways of a set)
     - 2 x 64 x 224
     - 2 x 32 x 58
     - load copy and store copy
   * - MSHRs ``NM`` (bus read ids 0 .. NM-1)
     - 8
     - 2
     - ``dcache_mshrs``
   * - Write-back buffer entries ``NWB`` (bus write ids 0 .. NWB-1)
     - 4
     - 2
     - ``dcache_wb_entries``
   * - Store buffer entries (after the tag lookup)
     - 2
     - 2
     - ``STB_DEPTH`` in ``wh_dcache_pkg``
   * - Uncached bus id (read and write)
     - 8
     - 8
     - ``UNC_ID`` in ``wh_dcache_pkg``

Elaboration checks (``$fatal``): ``cfg_check(CFG) == CFG_OK``; ``WAYS`` a
power of two from 2 to 8 (at most one way per bank); ``NM`` at most 8 (the
read ids below ``UNC_ID``); ``NWB`` from 1 to 8; ``mem_o.ID_BITS`` at least 4.

The index is taken from the untranslated address bits: a way is at most 4 KiB
(one page), so ``vaddr`` and ``paddr`` agree on the index and no synonym
exists.

Block diagram
-------------

::

   ld_i (S+3/S+4)   ptw_i   head_i (cacheable)    head_i (req_io)   st_i
        |             |        |                        |             |
        |          +--v--------v---+                +---v----+   +----v----------+
        |          | wh_dcache_aux |                | wh_    |   | wh_dcache_    |
        |          | PTW + LR/SC/  |                | dcache_|   | store         |
        |          | AMO, AMO ALU  |                | io     |   | ST0 ST1 STB   |
        |          +--+---------+--+                +-+----+-+   | RD WR, done   |
        v             | P3 slot | P5 write            |    |     +--+-------+----+
   +---------------------------------------+          |    |        |tags   |merge
   | wh_dcache_load: P3 (tag + bank read,  |<---------|----|--------+       |
   | bank conflicts), P4 (hit, way select, |   MSHR   |    |                |
   | miss -> MSHR, replay, error)          |   CAM    |    |                |
   +---+-------------------------------+---+          |    |                |
       |                               |              |    |                |
   +---v-------------------------------v--------------|----|----------------v---+
   | wh_dcache_arrays: 8 data banks (word-skewed), load tag copy, store tag copy|
   +---^--------------------------------------------------|----|----------------+
       | R1 read / R2 write                               |    |
   +---+-------------------+   +----------------------+   |    |
   | wh_dcache_seq:        |<--| wh_dcache_mshr       |<--|----|-- read beats
   | install, evict, sweep,|   | NM MSHRs, line bufs, |---|----|-> read requests
   | valid/dirty/PLRU flops|   | store merge, errors  |   |    |
   +---+-------------------+   +----------------------+   |    |
       | victim / swept line                              |    |
   +---v-------------------------------------------+      |    |
   | wh_dcache_wbb: NWB lines, AW/W/B for the      |<-----+----+  (uncached store)
   | write-backs and the uncached store            |------------> mem_o write channel
   +-----------------------------------------------+

Modules:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``wh_dcache``
     - Top: ports, submodule wiring, the read-request multiplexer of
       ``mem_o`` (uncached read before MSHR refills), routing of read beats
       and write responses by id, ``bus_err_*``, ``dcache_clean_done``, the
       performance record.
   * - ``wh_dcache_pkg``
     - Geometry functions, state encodings, bus ids, the bank rotation, the
       pseudo-LRU functions, the AMO ALU function.
   * - ``wh_dcache_arrays``
     - The eight data banks and the two tag arrays (``wh_ram_1p``) and the
       multiplexing of their ports between the users of a cycle.
   * - ``wh_dcache_load``
     - P3 and P4 of the load pipeline: the slot shared by LSU loads and the
       auxiliary engine, bank-conflict detection, tag compare, way select,
       the miss decision and the response on ``ld_i``.
   * - ``wh_dcache_store``
     - The store drain: ST0 (accept, tag read), ST1 (compare, MSHR merge),
       the store buffer, RD (bank read), WR (merge and write), ``done``.
   * - ``wh_dcache_mshr``
     - MSHR states, line addresses, line buffers with store byte masks,
       the two lookup ports, allocation, refill beats, error records,
       write-back hazard masks, read requests.
   * - ``wh_dcache_seq``
     - Array sequencer (install, evict), victim choice, valid, dirty and
       pseudo-LRU flops, the ``fence.i`` sweep.
   * - ``wh_dcache_wbb``
     - Write-back buffer and the whole write channel of ``mem_o``.
   * - ``wh_dcache_aux``
     - Auxiliary engine: page-walker reads and A/D ORs, LR, SC and AMOs
       through the load pipeline; the atomic write (P5).
   * - ``wh_dcache_io``
     - Uncached loads and stores (``req_io``): single-beat bus accesses.

Arrays
------

Data. Eight banks of 64-bit words, ``wh_ram_1p`` each (one access a cycle,
no write mask). Word ``w`` (address bits 5:3) of the line in way ``v`` of set
``s`` is held by bank ``(w + v) mod 8`` at address ``{s, v}``. Hence:

* a load of word ``w`` reads, in every bank ``b`` with ``(b - w) mod 8 <
  WAYS``, address ``{s, (b - w) mod 8}``; way ``v``'s copy of the word is in
  bank ``(w + v) mod 8`` (all eight banks in vision-host, two in
  bringup-min);
* a whole line of way ``v`` is read or written in one cycle: bank ``b``
  holds line word ``(b - v) mod 8`` (a rotation by ``v``);
* a store or atomic write touches one bank, ``(w + v) mod 8``.

Tags. Two copies, each one ``wh_ram_1p`` word per set holding the tags of all
ways (way ``v`` in bits ``[v*TAG_BITS +: TAG_BITS]``): the load copy is read
by P3, the store copy by ST0 and by the sequencer. Both are written together,
only by an install (a read-modify-write of the set word: the store copy is
read in R1, the victim's field replaced in R2). The RAMs are not reset.

Flops: ``valid`` and ``dirty`` (sets x ways) and the pseudo-LRU state. Only
``valid`` is reset (to 0); ``dirty`` and the pseudo-LRU bits are reset too.

Replacement: tree pseudo-LRU, ``WAYS - 1`` bits a set. The victim of an
install is the lowest invalid way of the set, else the pseudo-LRU way. A way
is made most recently used by a load hit in P4 (not killed), a PTW or head hit
in P4, a store hit in ST1 and an install. Two touches of one set in a cycle
are applied in the order ST1, P4, install.

Bank users and priorities
~~~~~~~~~~~~~~~~~~~~~~~~~

In each cycle, in priority order:

#. Sequencer R1: reads all banks at ``{s, v}`` when the victim is valid and
   dirty or the operation is an eviction; reads the store tag copy.
#. Sequencer R2 of an install: writes all banks and both tag copies.
#. Store WR: writes one bank (always in the cycle after its RD).
#. Auxiliary atomic write (P5): one bank.
#. Store RD when it has yielded for ``STORE_YIELD_MAX`` = 3 cycles in a row
   (starved): one bank.
#. P3 (an LSU load or an auxiliary access): the banks of the word, the load
   tag copy.
#. Store RD otherwise: one bank, only if P3 does not need it.

Users 1 to 4 never collide with each other (see `Hazards`_). A P3 access whose
banks (or, in R2, the load tag copy) are taken by users 1 to 5 is a *bank
conflict*: the LSU load gets ``resp_replay`` with ``REPLAY_BANK_CONFLICT`` in
P4; an auxiliary access does not issue in such a cycle.

Load pipeline
-------------

P3 is the LSU's S+3 and P4 its S+4. The slot is shared by LSU loads
(``ld_i.req_valid``) and the auxiliary engine (page walkers and cacheable head
accesses). ``ld_i`` has no back-pressure: the auxiliary engine takes P3 in a
cycle without an LSU load, or, after it has waited ``AUX_WAIT_MAX`` = 2
cycles, in a cycle with one; that load is *bumped* (in its P4 it gets
``resp_replay``, ``REPLAY_BANK_CONFLICT``). Requests of the auxiliary engine
are at most one at a time and finite, so loads cannot starve; the auxiliary
engine waits at most 2 cycles plus conflict cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - P3 (S+3)
     - Set ``vaddr[TAG_LSB-1:6]`` and word ``vaddr[5:3]`` (the auxiliary
       engine uses its physical address); bank-conflict test against the
       cycle's other users; without a conflict, the load tag copy and the
       word's banks are read. Registered: valid, bumped, conflict, set, word,
       auxiliary flag.
   * - P4 (S+4)
     - Tag compare of every way (valid flop and tag equal to
       ``s4_paddr[39:TAG_LSB]``), one-hot way select of the word, rotated
       from the banks; in parallel the MSHR lookup of the line (CAM on
       ``s4_paddr[39:6]``) and the error-record lookup. Outcome below;
       response on ``ld_i`` in the same cycle.

P4 outcome of an LSU load (exactly one of ``resp_hit``, ``resp_miss``,
``resp_replay``, ``resp_err``; ``resp_valid`` = 1 whenever P4 holds an LSU
load, killed or not), in priority order:

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Condition
     - Response and action
   * - bumped, or bank conflict in P3
     - ``resp_replay``, ``REPLAY_BANK_CONFLICT``
   * - a valid way matches
     - ``resp_hit``, ``resp_data`` = the doubleword at ``s4_paddr & ~7``
       (bytes in their lanes); pseudo-LRU touch unless ``s4_kill``
   * - MSHR ``m`` holds the line, not in ``M_WRITE``, no beat of its refill
       has failed, and the beat of the doubleword has arrived (LSU loads
       only; see `Early restart`_)
     - ``resp_hit``, ``resp_data`` = the doubleword from ``m``'s line buffer
       (refill beat with the merged store bytes over it); no pseudo-LRU
       touch
   * - MSHR ``m`` holds the line and is writing it into the array (R2)
     - ``resp_replay``, ``REPLAY_BANK_CONFLICT`` (the line is in the array
       from the next cycle)
   * - MSHR ``m`` holds the line and ``refill_valid`` for ``m`` pulses in
       this cycle (an early-restart pulse)
     - ``resp_replay``, ``REPLAY_BANK_CONFLICT`` (the load would miss the
       pulse)
   * - MSHR ``m`` holds the line (any other busy state), or the store
       pipeline allocates ``m`` for the line in this cycle
     - ``resp_miss``, ``resp_mshr`` = ``m`` (secondary miss, nothing
       allocated)
   * - the line matches the error record of an idle MSHR
     - ``resp_err``
   * - the line of a compare-and-set under way (`Compare-and-set at memory`_)
     - ``resp_replay``, ``REPLAY_BANK_CONFLICT`` (nothing allocated)
   * - an MSHR is free
     - ``resp_miss``, ``resp_mshr`` = the allocated MSHR (primary miss),
       unless ``s4_kill``
   * - no MSHR free, one of them ending (``refill_valid`` in this cycle), or
       an idle MSHR held for its error record (it frees without a pulse)
     - ``resp_replay``, ``REPLAY_BANK_CONFLICT``
   * - no MSHR free
     - ``resp_replay``, ``REPLAY_DCACHE_MISS``

``s4_kill`` changes no state: no MSHR is allocated, no pseudo-LRU touch; the
response signals still show the outcome (the LSU ignores them). A load never
allocates a second MSHR for a line that one holds.

A load to a line whose dirty copy waits in the write-back buffer is a miss:
its MSHR is allocated in ``M_WAIT_WB`` and asks the bus only after that
entry's write response (AXI does not order a read after a write on another
id).

Refill notification: ``refill_valid`` with ``refill_mshr`` = ``m`` pulses

* once the critical beat of ``m``'s refill has arrived without error (the
  early-restart pulse, from the cycle after the beat, when no final pulse
  takes the cycle; not for a refill whose first beat failed or is its last);
* and finally in the cycle in which MSHR ``m``'s line is written into the
  array (R2, three cycles after the last beat at the earliest), or, for a
  refill that ended with a bus error, in the cycle after the sequencer took
  it; MSHR ``m`` is free from the next cycle.

Every allocated MSHR gives exactly one final pulse and at most one
early-restart pulse before it. Early-restart pulses are held back while an
LSU load may wait for a free MSHR (a ``REPLAY_DCACHE_MISS`` answer since the
last final pulse): such loads wake on any pulse, and an early-restart pulse
frees none, so they would replay for nothing; a held pulse stays pending and
is given after the next final pulse, or dropped by its own MSHR's final pulse.
So when all MSHRs are busy (streaming), loads wait for the install as before
and early restart serves the isolated misses. At most one pulse a cycle: a final pulse
first, the lowest pending early-restart pulse otherwise. A load replayed from
the cycle after an early-restart pulse hits the line buffer if its beat has
arrived, and otherwise misses on ``m`` again and waits for the next pulse; a
load replayed from the cycle after the final pulse hits (or, after an error,
gets ``resp_err`` from the error record, which lasts until the end of its hold:
`MSHRs`_, "Errors"). ``resp_miss`` for
``m`` and ``refill_valid`` for ``m`` are never in the same cycle. The
auxiliary engine waits for the final pulse only (the wake-up of an auxiliary
access is ``refill_valid`` of the MSHR sequencer, not the LSU's).

Early restart
~~~~~~~~~~~~~

A line is requested critical beat first: the MSHR records the beat (address
bits 5:4) of the access that allocated it and asks for the line at that beat's
address; the bus interface makes it an AXI WRAP burst, so the beats arrive
from the critical beat to the end of the line and then from its start. The
MSHR counts beats from the critical one and keeps a bit per beat received
without error. P4 serves an LSU load whose line an MSHR holds from the line
buffer when the load's beat has arrived and no beat of the refill failed, in
``M_WAIT_WB`` to ``M_INSTALL`` (not in ``M_WRITE``, where the load replays
and hits the array in the next cycle). The buffer holds the refill beats with
the bytes of merged committed stores over them, so the value is the one the
install will write. So the load that missed restarts from the first beat of
its refill: its early-restart pulse wakes it, its replay reads the buffer,
and the rest of the line fills behind it. Loads of other beats woken by the
same pulse hit if their beat has arrived by their replay, otherwise they wait
for the final pulse. Auxiliary accesses (page walks, LR, SC, AMOs) are not
served from the buffer: they need the line in the array (the atomic write)
and wait for the install.

Timing of the buffer answer in P4: the MSHR lookup on ``s4_paddr[39:6]`` is
already in P4; the doubleword of each MSHR buffer is selected by the
registered word bits (flops, beside the DTLB), so the answer adds a one-hot
AND-OR of the MSHRs' words after the lookup and one 2:1 multiplexer after the
way select.

Bus attributes: the MSHR also records the privilege of the access that
allocated it (``rd_req_priv``): a page walk is privileged; a load, LR, SC,
AMO or committed store takes the MPRV-effective privilege of the status
interface (``ld_st_priv``) as the access is made (for a committed store, as
it drains). Write-backs are privileged; an uncached access takes
``ld_st_priv`` (it is made at the ROB head).

MSHRs
-----

Each MSHR holds the line address, a 64-byte line buffer, a 64-bit mask of the
bytes written by stores (``st_mask``), an error flag, the beat count, and a
mask of write-back-buffer entries it waits for.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - ``M_IDLE``
     - Free. Its line address and ``err_valid`` form the error record, from
       ``M_NOTIFY`` to the end of the hold (``ERR_HOLD_CYCLES``).
   * - ``M_WAIT_WB``
     - Allocated; a write-back-buffer entry holds the same line: waits for
       every such entry's write response.
   * - ``M_REQ``
     - ``rd_req`` with ``rd_req_line`` = 1, ``rd_req_size`` = 4, id ``m``,
       the address of the critical beat. The lowest-numbered MSHR in ``M_REQ`` is presented,
       after an uncached read; a request presented and not taken stays
       presented, unchanged, until it is taken (an uncached read then waits).
       Requests issue back to back.
   * - ``M_FILL``
     - Beats return in wrapping order from the critical beat; beat ``k`` of
       the line fills bytes ``16k`` to ``16k+15`` except those in
       ``st_mask``. ``rd_resp_err`` on any beat sets the error flag. The last
       beat moves to ``M_READY``; the MSHR already counts as ready in the
       cycle of its last beat, so an idle sequencer takes it then (into
       ``S_WAIT``; R1 at the earliest in the cycle after that, R2, which reads
       the buffer, in the one after).
   * - ``M_READY``
     - Waits for the sequencer.
   * - ``M_INSTALL``
     - Taken by the sequencer (its ``S_WAIT`` and ``S_R1``); stores may
       still merge.
   * - ``M_WRITE``
     - Sequencer ``S_R2``: the buffer is written into the array;
       ``refill_valid``. Next: ``M_IDLE``.
   * - ``M_NOTIFY``
     - Refill with error, taken by the sequencer: ``refill_valid``; the
       error record is set. Next: ``M_IDLE``.

Allocation: two ports a cycle, the store pipeline's ST1 (priority) and P4.
ST1 takes the lowest free MSHR; P4 takes the lowest of the rest. An MSHR whose
error record lasts is not free (it is held). A line that ST1 allocates in the
same cycle in which P4 misses on it counts as held for P4. Allocation clears
the MSHR's ``st_mask`` and records the write-back entries of the same line (not
those freed in that cycle).

Store merge: a store that misses in ST1 writes its bytes into the line buffer
of the MSHR that holds the line (``M_WAIT_WB`` to ``M_INSTALL``), or of the
one it allocates, and sets their ``st_mask`` bits. Store bytes always win over
refill beats, also in the same cycle. The install writes the line dirty when
``st_mask`` is not zero.

Errors: a refill with an error is not installed. The loads that wait on it
are woken by ``refill_valid`` and get ``resp_err`` on their replay: the
MSHR's error record (its line and its error flag), which port B finds from the
``M_NOTIFY`` cycle on, matches their lookup. The record lasts for the MSHR's
hold, ``ERR_HOLD_CYCLES`` = 16 cycles after its notification, during which the MSHR is not free for any
allocation, so that the loads it woke find the record even when other misses
keep every MSHR busy (without the hold, such a load could lose the record to
another miss on every attempt). A lookup of the line within the hold by an
access that did not wait on the refill (a load, a walker read or an auxiliary
access at P4 after the notification) also gets ``resp_err``, as it would have had it merged
into the MSHR before the error. The record ends with the last cycle of the
hold; from then on every access of the line misses and refills it, so a failed
line leaves nothing behind. If store bytes were merged (``st_mask`` not
zero), they are lost: ``bus_err_valid`` pulses with ``bus_err_refill`` = 1
and the line (``mwhbuserr`` CAUSE 1) from a register, in the cycle after
``refill_valid`` (one cycle later when a write-back error takes that cycle,
section `Write-back buffer and write channel`_).
A load served from the line buffer before a later beat of the same refill
failed (early restart) keeps its data: its own beat came without error. Loads
of the failing beat, and every load after the first error, wait and get
``resp_err``.

Store drain
-----------

One committed store a cycle (``st_i``), in order:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - ST0
     - ``req_valid && req_ready``: the store tag copy is read at the set.
       ``req_ready`` is high when ST1 is empty or moves in this cycle, and
       none of: the sequencer is in ``S_WAIT``, ``S_R1`` or ``S_R2`` or
       starts in this cycle; the auxiliary engine holds an atomic
       operation. It depends on flops only, not on ``req_valid``.
   * - ST1
     - Tag compare (valid flops and the tag); the result is kept if ST1
       holds. Hit: the store moves to the store buffer as a write entry (set,
       way, word, data, mask); pseudo-LRU touch. Miss: bytes merged into
       the MSHR that holds the line or a newly allocated one, and a *token*
       entry moves to the store buffer. ST1 holds when the store buffer is
       full, or on a miss with no MSHR holding the line and none free.
   * - STB
     - Two-entry FIFO in order. A token at the head pops in a cycle where WR
       is empty and pulses ``done``. A write entry at the head goes to RD.
   * - RD
     - The head write entry reads its bank at ``{s, v}`` and moves to WR.
       If WR holds a write of the same doubleword, no read is made: WR's
       merged value is forwarded. If WR writes another word of the same bank
       in this cycle, RD waits. RD yields to P3 when P3 needs the bank,
       except after 3 yields in a row; it never reads in a sequencer R1 or
       R2 cycle or in the cycle the sequencer starts.
   * - WR
     - Merge: the store's bytes over the bank's read data (or the forwarded
       doubleword); write of the bank; ``dirty`` set; ``done``.

Latency: a store hit accepted in cycle t is written and ``done`` in t+3 at
the earliest; a store miss pulses ``done`` in t+2 at the earliest. Throughput
is one store a cycle on hits (RD of one store with WR of the previous one),
and on misses to lines already held by MSHRs. ``done`` is in request order and
at most one a cycle. A load whose P3 is after ``done`` reads the bytes from
the array or from the MSHR (the line is in an MSHR, so the load misses and
waits for the refill, which carries the bytes). Flushes do not affect the
drain.

Auxiliary engine
----------------

Serves one operation at a time from the page walkers (``ptw_i``) and the
cacheable head accesses (``head_i`` with ``req_io`` = 0: ``MEM_LR``,
``MEM_SC``, ``MEM_AMO_*``). When both ask, they alternate. ``ptw_i.req_ready``
and ``head_i.req_ready`` (for ``req_io`` = 0) are high in ``A_IDLE`` for the
granted side. *Atomic* operations: SC, the AMOs and ``req_cas``. While
``dcache_clean_req`` is high an A/D update (``req_cas``) is not taken (it
waits with ``req_ready`` low), so that the clean can end; PTE reads are still
served. The walk that waits belongs to an instruction younger than the
``fence.i`` at the ROB head, so nothing the clean waits for depends on it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Meaning
   * - ``A_IDLE``
     - Takes a request: physical address, operation, size, operand
       (``req_wdata`` in lanes, or ``req_new_data`` and ``req_cmp_data``),
       walker.
   * - ``A_ISSUE``
     - Asks for P3. Issues in a cycle without a bank conflict, and, when an
       LSU load is present, only after 2 cycles of waiting (bumping it).
       Atomic operations also need the store pipeline empty (ST1, store
       buffer, WR) and the sequencer in ``S_IDLE`` without a start.
   * - ``A_P4``
     - P4 with the operation's address. Compare-and-set: see
       `Compare-and-set at memory`_ (hit: ``A_FLUSH``; an MSHR holds the line:
       ``A_WAIT_REFILL``, or ``A_ISSUE`` while it is in ``M_WRITE``; otherwise
       ``A_WB_WAIT``). Hit, read (PTE read, LR): response next cycle; an LR
       hit on the line an install is replacing goes back to ``A_ISSUE``
       (`Reservation`_). Hit, atomic (SC, AMO): the old doubleword and the way
       are kept, to ``A_WRITE``. Miss of an SC: response next cycle, the SC
       failed (no write, no MSHR wait): its line was evicted since the LR,
       which hit. Other misses: as for a load (error record: response with
       error; MSHR held or allocated: ``A_WAIT_REFILL``; MSHR in ``M_WRITE``
       or no MSHR free: ``A_WAIT_FREE``).
   * - ``A_WRITE``
     - P5: the AMO ALU forms the new doubleword from the old one and the
       operand (SC: the operand); the bytes of the access size are written
       into the bank; ``dirty`` set; response next cycle.
   * - ``A_WAIT_REFILL``
     - Waits for ``refill_valid`` of its MSHR, then ``A_ISSUE``.
   * - ``A_WAIT_FREE``
     - Waits until an MSHR is free and none is in ``M_WRITE``, then
       ``A_ISSUE``.
   * - ``A_FLUSH``
     - Compare-and-set whose line hit: asks the sequencer for a *flush* of
       its set and way (`Array sequencer`_); at the flush's R2,
       ``A_WB_WAIT``.
   * - ``A_WB_WAIT``
     - Compare-and-set: waits until no write-back-buffer entry holds its line
       (the write response of a write-back of it has come), then
       ``A_MEM_REQ``.
   * - ``A_MEM_REQ``, ``A_MEM_WAIT``
     - Compare-and-set: hands the address, ``req_cmp_data`` and
       ``req_new_data`` to the uncached engine and waits for its answer (the
       doubleword read at memory, error, retry).
   * - ``A_RESP``
     - Response (registered): ``ptw_i.resp_valid`` with ``resp_walker``,
       ``resp_data`` (the old PTE), ``resp_err`` and ``resp_retry``; or
       ``head_i.resp_valid`` with ``resp_rdata`` (the old doubleword, all
       lanes; for an SC 0 when it wrote, 1 when it failed) and ``resp_err``.
       Next: ``A_IDLE``.

AMO ALU: ``MEM_AMO_SWAP``, ``ADD``, ``XOR``, ``AND``, ``OR``, ``MIN``,
``MAX``, ``MINU``, ``MAXU`` on 32 bits (``MEM_SIZE_W``: the word at
``paddr[2]``; the result replaces only that word) and 64 bits. The head port's
``resp_rdata`` is the old doubleword; the LSU selects and sign-extends.

Timing: a PTE read hit accepted in cycle t is answered in t+3; an atomic hit
in t+4. A flush does not affect the engine (the MMU and the LSU drop what they
no longer need).

Compare-and-set at memory
~~~~~~~~~~~~~~~~~~~~~~~~~

The A/D update of a page walk (``req_cas``) must be atomic with respect to
every other access to the PTE, also those of other bus masters (the privileged
architecture's rule for the hardware update of A and D). The cache is not
coherent, so the update is not made on the cached copy of the line but at
memory, with an AXI4 exclusive pair:

#. *Give the line up.* The lookup in P4 finds the line in the cache (hit): the
   sequencer flushes it (a dirty copy is captured into the write-back buffer,
   the line is invalidated and its eviction notice sent). If an MSHR holds the
   line, the engine waits for its install and looks up again. Then it waits
   until no write-back of the line is outstanding (AXI does not order the
   exclusive read after a write on another ID). Memory now holds the current
   PTE, and no later write-back of a stale copy can overwrite the update.
#. *Exclusive read* of the doubleword (uncached engine, ``ARLOCK`` = 1, one
   8-byte beat, ``ARCACHE`` 0000, privileged). A value different from
   ``req_cmp_data`` is answered as the old value: nothing is written and the
   walker restarts from the root.
#. *Exclusive write* of ``req_new_data`` with the same AXI ID, if the read
   matched. ``EXOKAY``: written, answered with the old value (equal to the
   compare value). ``OKAY``: another master wrote the location since the
   exclusive read; the slave wrote nothing; answered with ``resp_retry``, and
   the walker restarts from the root.
#. SLVERR or DECERR on either answers ``resp_err`` (access fault of the walk).

From the engine's acceptance of the compare-and-set to its response, no MSHR
is allocated for its line (``cas_block`` to the load pipeline): an LSU load
that misses it and would allocate is answered ``resp_replay``
(``REPLAY_BANK_CONFLICT``) and tries again; the store drain is closed (the
operation is atomic, ``atomic_held``); the auxiliary engine serves nothing else.
A refill read issued before the exclusive write could otherwise bring the line
back without the update. A walk that restarts after the compare-and-set finds
the line absent and reads the current PTE from memory.

Slaves without exclusive support. An exclusive read answered ``OKAY``
(instead of ``EXOKAY``) means that no exclusive monitor serves the address:
the engine then makes the write, if the read matched, as an ordinary write
(``AWLOCK`` = 0), so the update is atomic only with respect to this core's
own accesses (integration chapter, "Exclusive accesses"). It never loops on
such a slave. An interconnect that answers ``EXOKAY`` to exclusive reads but
``OKAY`` to every exclusive write would make walks restart without end: after
``EXCL_LOST_MAX`` = 16 lost exclusive writes in a row (``wh_dcache_pkg``), the
compare-and-set answers ``resp_err`` instead, and the walk ends in an access
fault.

Cost: a compare-and-set takes two bus round trips (three when the line was
dirty), during which the store drain waits; A/D updates happen once per page
and access kind (the first access sets A, the first store D).

Reservation
-----------

The LSU keeps the LR/SC reservation (LSU chapter); the D-cache keeps the
reserved line present long enough for a constrained LR/SC loop (the
unprivileged architecture's rule: an LR, at most 16 integer instructions, an
SC) and tells the LSU when a line leaves:

* Hold. An LR that hits in P4 starts a hold of its set and way for
  ``RESV_HOLD_CYCLES`` = 128 cycles (``wh_dcache_pkg``). While the hold is
  on, an install whose victim (lowest invalid way, else pseudo-LRU) would be
  the held way takes the other way of its pseudo-LRU pair (way index with bit
  0 inverted) instead. The held line is valid, so it is never the lowest
  invalid way. The hold never delays an install, so an unconstrained loop
  cannot keep the line: after the window the line is an ordinary victim. The
  next SC looked up in P4 (hit or miss) ends the hold.
* Window. 128 cycles cover, from the LR's lookup, its response and
  write-back, its retirement, up to 16 instructions fetched from the I-cache,
  a misprediction restart, and the SC's wait for the ROB head and its lookup.
  A first attempt that misses the I-cache or the ITLB on the way to its SC
  may fail; the next attempt finds them present (test
  ``top_*_lrsc_evict``).
* Eviction notice. An install that replaces a valid line raises
  ``head_i.evict_valid`` with that line's address ``evict_line`` (its tag from
  the store tag copy read in R1) in the cycle after R2. The LSU clears its
  reservation when the line matches. Lines leave the cache only by
  replacement (the ``fence.i`` clean writes lines back and keeps them valid;
  there is no invalidation from outside).
* SC that misses. Between the LR's hit and the notice there is a window of a
  few cycles in which the LSU's reservation check can pass for a line that
  has just been replaced; an SC that misses in P4 therefore fails in the
  cache (response 1, no write). With the notice this makes an SC fail
  whenever its line left the cache after the LR.

* LR on a victim. An install chooses its victim before the LR's lookup can
  start a hold. An LR that hits in P4 the line that an install replaces
  (``repl_valid``, ``repl_set``, ``repl_way`` of the sequencer: from the
  cycle it starts to R2) is not taken as a hit: the engine asks for P3
  again, the LR then misses, refills and holds the new copy. After a refill
  the line is the most recently used of its set (the install touches it), so
  the next install into that set does not choose it before the LR's lookup.

Uncached engine
---------------

``head_i`` with ``req_io`` = 1 (``MEM_LOAD`` or ``MEM_STORE``), and the
memory step of a compare-and-set from the auxiliary engine, one at a time.
``I_IDLE`` takes the request (the compare-and-set first: it keeps the store
drain closed while it waits; ``head_i.req_ready`` for ``req_io`` = 1 is low
while it asks).
Load: ``I_RD_REQ`` (``rd_req_line`` = 0, ``rd_req_size`` = the access size,
address ``req_paddr``, id ``UNC_ID``) then ``I_RD_WAIT``; the beat's 16 bytes
contain the address, and ``resp_rdata`` is its half ``paddr[3]``. Store:
``I_WR_REQ`` (single write request, size, address, id ``UNC_ID``; the data
beat holds the doubleword in half ``paddr[3]`` with the strobes of the size's
bytes at ``paddr[3:0]``) then ``I_WR_WAIT`` for the write response.
Response registered in the cycle after the beat or the write response:
``head_i.resp_valid``, ``resp_err`` = ``rd_resp_err`` / ``wr_resp_err``.
Uncached accesses never use the arrays or the MSHRs.

Compare-and-set (`Compare-and-set at memory`_): ``I_RD_REQ`` with
``rd_req_excl`` = 1, size 8 bytes, then ``I_RD_WAIT``; the doubleword read is
kept with the beat's ``rd_resp_exokay``. Equal to the compare value and no
error: ``I_WR_REQ`` with the new value, all 8 strobes and ``wr_req_excl`` =
the read's ``EXOKAY`` (an ordinary write after an ``OKAY`` read), then
``I_WR_WAIT``; otherwise the answer. An exclusive write answered without error
and without ``wr_resp_exokay`` answers retry; a counter of such answers in a
row (cleared by any other end of a compare-and-set write) turns the
``EXCL_LOST_MAX``-th into an error. The bus accesses of a compare-and-set are
privileged (``AxPROT`` bit 0, a page walk's).

Array sequencer
---------------

One operation at a time: an *install* of a ready MSHR (lowest index first), a
*notify* of an MSHR whose refill failed, a *flush* of a compare-and-set's line
(auxiliary engine, ``flush_req`` with its set, way and line), or an
*eviction* of a dirty line for the ``fence.i`` sweep (in that order of
priority).

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Work
   * - ``S_IDLE``
     - Picks an operation. Error MSHR: moves it to ``M_NOTIFY`` (pulse in
       the next cycle), stays idle. Install, flush or eviction: registers
       its set, line and MSHR index (a flush and an eviction also their own
       way) and goes to ``S_WAIT``.
   * - ``S_WAIT``
     - Checks the start conditions each cycle with the current victim of
       the registered set; when they hold, starts (R1 in the next cycle).
   * - ``S_R1``
     - Reads the store tag copy of the set and, when the victim is valid and
       dirty (or for an eviction), all banks at ``{s, v}``.
   * - ``S_R2``
     - A dirty victim (or the evicted line) is captured into a free WBB
       entry with its line address (the victim's tag from R1); an install
       writes the MSHR's line (rotated by ``v``) into all banks and the set's
       tag word (the victim field replaced) into both tag copies, sets
       ``valid``, sets ``dirty`` to ``st_mask != 0``, touches the way and
       pulses ``refill_valid``. An eviction clears ``dirty``. A flush acts
       only if the way still holds its line (valid, and the tag read in R1
       equal to the line's; an install that started before it may have
       replaced the line, and that install wrote it back): the dirty copy is
       captured, ``valid`` and ``dirty`` are cleared and the eviction notice
       is sent; ``flush_done`` pulses in R2 either way.

Start conditions, for set ``s``, victim way ``v``, line ``L``:

* ST1 holds no store that hit ``(s, v)`` and no miss of ``L``;
* no store-buffer write entry for ``(s, v)``;
* the auxiliary engine has no atomic operation in ``A_P4`` or ``A_WRITE`` (a
  flush is asked for only after ``A_P4``);
* if the victim is valid and dirty (always for an eviction): a WBB entry is
  free, and no WBB entry holds ``(s, v)`` (two write-backs of one line must
  not be on the bus together: AXI does not order writes on different ids).

In the cycle the sequencer starts, RD does not read (so WR is empty in R1 and
R2), ST0 does not accept and the auxiliary engine does not issue an atomic
operation. The start is therefore decided only in ``S_WAIT``, from registers
(the set, line and index taken in ``S_IDLE``, the victim of that set, the
store pipeline's and the WBB's state): decided in ``S_IDLE``, it followed the
MSHR file's ready choice and line multiplexer, and with them the bus response
of the last beat, into the store pipeline's acceptance and the load
pipeline's bank arbitration in one cycle (the whole core's synthesis measured
that path at -355 ps into the data banks' enables and at -87 ps into the LSU's
drain, syn/README.rst). Every install and eviction takes one cycle in
``S_WAIT`` at least.

``fence.i`` sweep: while ``dcache_clean_req``, a pointer steps through the
sets, one a cycle, while the sequencer is idle and no MSHR is ready; a set
with a dirty way gives an eviction of its lowest dirty way. The
``dcache_clean_done`` register is set while ``dcache_clean_req`` is high and,
in the previous cycle: no ``dirty`` bit is set, no MSHR holds store bytes, the
WBB is empty, the store pipeline (ST1, store buffer, WR) is empty, the
sequencer is idle and the auxiliary engine holds no atomic operation. It
falls in the cycle after the request drops. Lines stay valid and become clean.
During the request no A/D update is taken (see `Auxiliary engine`_); the A/D
updates write memory, not the cache, but they are held back all the same, so
that their flushes and bus accesses do not mix with the sweep.

Write-back buffer and write channel
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - ``W_FREE``
     - Free.
   * - ``W_AW``
     - Captured in R2 (line address, set, way, 64 bytes): wants a write
       request.
   * - ``W_BUSY``
     - Request accepted; data sent in order; waits for the write response,
       then ``W_FREE``; the entry's bit is cleared in every MSHR's
       write-back mask.

Write requests (``wr_req_line`` = 1, ``wr_req_size`` = 4, id = entry, the line
address) are presented for the lowest entry in ``W_AW``; the uncached store
goes first. A request presented and not taken stays presented, unchanged. Each accepted request pushes its source into an order FIFO
(``wh_fifo_sync``, ``NWB + 1`` entries); the data channel sends the beats of
the FIFO head: 4 beats of a line (``wr_strb`` all ones), or the uncached
beat, ``wr_data_last`` on the last. Data never leads its request.

A write response with an error for entry ``e`` pulses ``bus_err_valid`` with
``bus_err_refill`` = 0 and ``bus_err_line`` = the entry's line (``mwhbuserr``
CAUSE 0). If a refill error with lost store bytes falls in the same cycle, it
is reported in the next cycle.

Hazards
-------

* Load and store in flight on one doubleword: a load never sees the store
  pipeline; the LSU forwards from a store until ``done``, and ``done`` pulses
  only once the bytes are in the array (WR) or an MSHR (ST1 merge).
* Back-to-back stores to one doubleword: RD forwards WR's merged value.
* A line evicted under a store: the sequencer does not start while a store
  in ST1 or the store buffer hit the victim ``(s, v)``; ST0 accepts nothing
  from the start to R2, so no store reads stale tags.
* A store miss racing the install of its line: stores merge into the MSHR
  up to R1; the sequencer does not start while ST1 holds a miss of the line.
* A load racing the install of its line: a P4 miss on a line in ``M_WRITE``
  replays as a bank conflict; P3 in R2 is a bank conflict; P3 in R1 reads the
  old tags and data consistently.
* Atomic read-modify-write: issued only with the store pipeline empty and
  ST0 closed while the engine holds the operation; the sequencer does not
  start while the operation is in P4 or P5; so nothing writes the doubleword
  or evicts the line between the read and the write.
* Compare-and-set at memory against the core's own copies: the line is
  flushed and its write-back completes before the exclusive read; until the
  answer no MSHR allocates the line (LSU loads replay, stores are closed out,
  the auxiliary engine is busy), so no refill can read the PTE before the
  exclusive write lands and reinstall a copy without the update.
* Read after write-back on another id: an MSHR for a line in the WBB waits in
  ``M_WAIT_WB``.
* Two write-backs of one line: not started together (start conditions).
* Two MSHRs for one line: the MSHR lookup covers every busy state and the
  same-cycle allocation of ST1; an MSHR in ``M_WRITE`` makes loads replay.
* ``refill_valid`` and a miss answer naming the same MSHR never fall in one
  cycle; a no-MSHR replay is never given in a cycle with ``refill_valid``
  (the LSU wakes ``WAIT_MSHR`` loads only with a pulse).

Deadlock freedom: the sequencer's start conditions wait only for the store
buffer and ST1 to move (store-buffer entries need one bank read, which
is given after 3 yields; ST1 needs store-buffer room or an MSHR, which
installs free), for an atomic operation to finish its P4/P5 (fixed length),
and for write responses. The auxiliary engine waits for refills, which
complete. The store pipeline waits for MSHRs, which the sequencer frees.

Flush, reset, errors
--------------------

``flush_i.valid`` is not used: committed stores, accepted head and walker
operations, refills and write-backs all complete. Reset clears every state
machine, ``valid`` and ``dirty``, the pseudo-LRU bits, the error records and
the FIFOs; the RAMs keep their content (they are invalid).

Bus errors: a refill error is reported to the loads, walkers and head
accesses that wait for the line (``resp_err``); with merged store bytes also
on ``bus_err_valid``. An uncached access error is ``head_i.resp_err``. A
write-back error is ``bus_err_valid`` with ``bus_err_refill`` = 0.

Performance events
------------------

``perf_o.dcache`` (``perf_dcache_t``), registered (one cycle after the event):

* ``dcache_miss``: one pulse per MSHR allocation (a primary miss of a load,
  store, walker or head access); two allocations of one cycle give pulses in
  two cycles;
* ``dcache_writeback``: a dirty line captured into the WBB (victim or sweep);
* ``mshr_full_cycle``: every MSHR busy in the cycle;
* ``bank_conflict``: an LSU load not killed answered ``REPLAY_BANK_CONFLICT``
  (bumps included);
* ``secondary_miss`` (0 to 2): an LSU load not killed answered ``resp_miss``
  with the MSHR that already holds its line (not a line-buffer answer, not a
  load sent back while that MSHR writes its line or notifies, not an auxiliary
  access), plus a committed store of ST1 that merges into a held MSHR.

Timing
------

P4 holds: the 28-bit tag compares of 8 ways against ``s4_paddr`` (from the
DTLB's output register), the valid-bit AND, the one-hot 8:1 select of 64-bit
words (each word rotated from the banks by the registered word index, a
select of flops), then the LSU's alignment. In parallel: the MSHR CAM (8
compares of 34 bits), the error record, the free-MSHR encoder; the miss
decision uses the hit only at its last gate. The store pipeline's merge (a
byte multiplexer after the bank output) goes straight into the bank's write
port. The AMO ALU (a 64-bit add or compare and a select) is in its own cycle
P5 after the P4 register. The paragraph above is a gate-level estimate.

Synthesized figures are in the synthesis notes (syn/README.rst), which name
the run: the whole core (``make synth``) and the unit alone through its
wrapper (``make synth SYN_TOPS=wh_syn_dcache``; the wrapper gives the bus
interface its 4 id bits). The whole core's synthesis found the bus response
reaching the data banks' enables and the LSU's drain in one cycle, through a
sequencer start decided in the cycle of an MSHR's last beat; the sequencer
now starts only from ``S_WAIT`` with its candidate in registers (`Array
sequencer`_), which delays an install by one cycle. The loads' hit goes to the LSU in P4 as
before; the LSU registers the resolution it derives from it (LSU chapter).

Not built in this release
-------------------------

* No bypass of the store buffer: a store hit is written in t+3, not t+2.
* Page-walker requests are served one at a time, not overlapped.
* Coherence with other bus masters: only the A/D compare-and-set is made
  at memory. Ordinary loads and stores, LR/SC, AMOs and the PTE reads of a
  walk use the cached line: data that another master writes while its line is
  cached is not seen, and a dirty line's write-back overwrites what another
  master wrote to other bytes of the line. Memory shared with another master
  belongs in the I/O region, or needs software maintenance (the core has no
  cache-maintenance instructions: a ``fence.i`` writes every dirty line back
  but invalidates none).
* LR/SC and AMOs are not made with exclusive bus accesses: they are atomic
  with respect to this core only.

Assertions
----------

``dv/assert/wh_dcache_chk.sv``, bound into ``wh_dcache``:

* exactly one of hit, miss, replay and error for each P4 LSU load, none
  without one; ``resp_replay`` carries a cause;
* bus read and write requests held with their payload until accepted;
* read beats only for an MSHR in ``M_FILL`` or the uncached read; write
  responses only for an entry in ``W_BUSY`` or the uncached write;
* ``refill_valid`` only for a busy MSHR, never together with ``resp_miss``
  for the same MSHR;
* ``done`` only with a store in the pipeline; at most one head and one walker
  operation outstanding;
* no two MSHRs busy with the same line;
* at most one user per data bank in a cycle (one-hot bank ownership);
* ``dcache_clean_done`` only while ``dcache_clean_req``.

Verification
------------

The unit bench is written from this chapter, independently of the RTL
(``dv/unit/dcache``, tests ``dcache_vision_host``, ``dcache_bringup_min``,
``dcache_stream_vision_host``, ``dcache_stream_bringup_min``: the cache with
the bus interface, the asynchronous bridge and an AXI memory).

What was run when the unit was first written:

* Verilator ``--lint-only -Wall`` and slang (``lint/slang.flags``) of the whole
  core in both configurations: no warning in ``rtl/dcache``; of the unit alone:
  only the expected warnings of unconnected interface signals. Verible format
  check of every file of the unit and of the checker.
* A smoke bench kept outside ``dv/``: the cache alone
  behind a ``wh_mem_if`` memory with random latency, out-of-order beats across
  ids and back-pressure on every channel; random loads with ``s4_kill`` and
  retries after ``refill_valid``, committed stores in a footprint that
  overflows the sets, LR/SC/AMOs and uncached accesses, walker reads and ORs,
  refill errors on a region, write-back errors on one line, ``fence.i`` cleans
  with a compare of the bus memory against a reference memory after each;
  checker bound. 60,000 cycles, two seeds, each configuration: passed.
* The unit bench as it stood then, built and run in a separate folder with the
  fixed seed: ``dcache`` passed in
  both configurations (including its reset under traffic and error pages);
  the stream test measured 4.26 bytes per core cycle at vision-host (target
  4.0) and 1.06 at bringup-min (two MSHRs; no target there).

* Critical beat first with early restart (this release): ``dcache_vision_host``,
  ``dcache_bringup_min``, ``dcache_stream_vision_host`` and
  ``dcache_stream_bringup_min`` passed; the stream test measured 4.26 bytes per
  core cycle at vision-host, as before. The miss latency of an isolated load
  (first S+3 request to the data, 100-cycle memory, through the bus interface
  and the bridge, printed by ``dcache_stream_vision_host``) went from 122.9
  core cycles (122 to 125) with the line installed before the replay to 116.6
  (116 to 118) with early restart; at bringup-min from 122.6 to 116.8. The
  bench's hit checks accept a load served early from a good beat of a line
  whose other beat fails, and, for a failing line, the bus memory's bytes
  when the committed stores merged into an earlier failed refill were lost.

* One-line faults applied by hand to copies of the unit and run with the smoke
  bench in a one-hot-set mode (stores and loads crowded into one set): caught
  were the removal of the ST1 hit start condition, of the atomic-operation
  start condition, of the store-byte priority over refill beats, of the
  ``M_WRITE`` replay and of the write-back hazard of an MSHR. Not caught: the
  WR start condition and the same-place write-back condition (both need an
  eviction of a way touched one or two cycles earlier, which the pseudo-LRU
  almost never picks, or two write-backs of one line reordered on the bus,
  which the smoke bench's memory does not do), and the ST1 miss condition in
  bringup-min. These windows want directed tests; the checks are kept.
  Removing RD's same-doubleword forwarding changes no result (RD then waits a
  cycle for the bank); it is a throughput feature.

Reservation, eviction notice, compare-and-set and the SC result (this
release): the unit bench drives compare-and-sets with the current value
(written) and with a changed one (not written) and checks the SC result
against the reference memory at every clean; ``dcache_resv_vision_host`` and
``dcache_resv_bringup_min`` (``+test=resv``) run LRs under a stream of loads
of fresh lines of the LR's set and check that the line is not evicted within
the hold and that after it the SC fails exactly when the line's eviction
notice came. Both pass, as do ``dcache_vision_host`` and
``dcache_bringup_min``. With the hold cut to one cycle (a copy of the RTL,
not kept), ``dcache_resv_vision_host`` fails ("held line evicted 47 cycles
after the LR") and so does ``top_vision_host_lrsc_evict`` (an SC of a
constrained loop fails); ``top_bringup_min_lrsc_evict`` still passes (its
4-entry load queue puts too few misses in flight around the LR). The first
version of the top-level program also showed an LR hitting the line that an
install was replacing, which the retry of `Reservation`_ now covers.

Compare-and-set at memory and the error-record hold (this release): the unit
bench's AXI memory has no exclusive monitor (it answers ``OKAY`` to the
exclusive read), so there the compare-and-set runs its ordinary-write path; the
bench now expects, for a compare-and-set in the read-error page, the answer of
the one 8-byte read and write at memory (an error only when the beat of its
doubleword fails or its write is made) and accepts a load served early from a
failing line whose bytes are each the reference's or the bus memory's (later
stores merged over a buffer that lost earlier ones). ``dcache_vision_host``,
``dcache_bringup_min``, ``dcache_stream_vision_host`` (4.26 bytes per core
cycle, as before), ``dcache_stream_bringup_min``, ``dcache_resv_vision_host``
and ``dcache_resv_bringup_min`` pass (plain builds, ``make test``). Before the
error-record hold, ``dcache_bringup_min`` failed its 2,000-try limit: a load of
a failing line woke by its MSHR's notification found the MSHR reallocated by
another miss each time (two MSHRs under constant misses), so it never saw the
error record. The checker's new property (no MSHR allocated for the line of a
compare-and-set under way) fired in ``dcache_vision_host`` on a copy of the RTL
with the load pipeline's block removed (not kept). The exclusive-monitor paths
(EXOKAY, a lost exclusive write) run at the top level only, against the AXI
agent's monitor.

Not run: coverage, formal, synthesis and timing; the figures of `Timing`_ are
estimates.
