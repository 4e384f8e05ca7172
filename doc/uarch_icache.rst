L1 instruction cache
====================

The L1 instruction cache serves the fetch stages IF0 and IF1 of the front end
(chapter *Front end*). It is virtually indexed and physically tagged, reads all
ways in parallel, refills a whole line in one write, keeps one refill and one
next-line prefetch on the bus, fetches blocks of the debug module's page
uncached, and reports translation and bus faults on the block that needs them. Its top module is ``wh_icache`` in ``rtl/icache``; the
file list is ``rtl/icache/wh_icache.f``.

.. contents::
   :local:
   :depth: 2

Geometry
--------

.. list-table::
   :header-rows: 1

   * - quantity
     - vision-host
     - bringup-min
   * - size, ways (``icache_bytes``, ``icache_ways``)
     - 32 KiB, 4
     - 4 KiB, 2
   * - line, fetch block
     - 64 B, 16 B
     - 64 B, 16 B
   * - sets (``SET_BITS``)
     - 128 (7)
     - 32 (5)
   * - index
     - ``vaddr[12:6]``
     - ``vaddr[10:6]``
   * - tag (``TAG_LSB = min(12, 6 + SET_BITS)``)
     - ``paddr[39:12]``, 28 bits
     - ``paddr[39:11]``, 29 bits
   * - data banks (``wh_ram_1p``, 128 bits wide)
     - 4 x 512 words
     - 4 x 64 words
   * - tag arrays (``wh_ram_1p``, one per way)
     - 4 x 128 x 28
     - 2 x 32 x 29

Vision-host indexes with virtual bit 12, above the 4 KiB page offset, so a
physical line can be present at two indices (a synonym). That is harmless for a
read-only cache that fence.i invalidates as a whole; the tag holds physical bit
12 so a lookup never matches a line of another physical address.

Elaboration checks: ``cfg_check``; ways 2 or 4 (at most the four banks); at
least 2 sets; ``icache_bytes / icache_ways`` at most 8 KiB (the tag starts at bit
12 at the latest).

Arrays
------

Data. Four banks of 128 bits; bank ``b`` word ``{set, way}`` holds block
``(b - way) mod 4`` of that way's line (a word-skewed layout). A fetch of block
``j`` reads, in every bank ``b``, the word of way ``(b - j) mod 4`` (banks whose
way does not exist stay idle), so the four ways' copies of block ``j`` are read
in one cycle from four banks. A refill writes all four banks in one cycle:
bank ``b`` gets block ``(b - v) mod 4`` of the line for victim way ``v``. In
IF1 way ``w``'s data comes from bank ``(j + w) mod 4``.

Tags: one array per way, written only with a refill. Valid bits (sets x ways)
and pseudo-LRU state (a binary tree, ``ways - 1`` bits a set) are flops. The
RAMs are not reset; valid bits are.

Request pipeline
----------------

IF0 (``req_valid && req_ready``): the data banks and tag arrays are read with
``req_vaddr``'s set and block, the valid bits are sampled, and the ITLB lookup
is requested (``tlb.req_valid``, ``req_access = TLB_FETCH``).

IF1: one of three exclusive outcomes, in this priority:

.. list-table::
   :header-rows: 1

   * - condition
     - response
   * - ``tlb.resp_miss``
     - ``resp_miss``; ``retry`` after the MMU's next ``walk_done``
   * - ``tlb.resp_exc_valid``
     - ``resp_exc_valid``, ``resp_exc_code`` from the MMU
   * - ``tlb.resp_io`` (uncached fetch, see `Uncached fetch`_)
     - the uncached block holds this block: ``resp_valid`` with it, or
       ``resp_exc_valid``, ``EXC_INSN_ACCESS`` if its read had a bus error;
       otherwise ``resp_miss``, ``retry`` follows
   * - a valid way's tag equals ``paddr[39:TAG_LSB]``
     - ``resp_valid``, the block in ``resp_data``; the way is made most
       recently used
   * - the refill under way is for ``paddr[39:6]`` and its buffer holds the
       block (see `Early restart`_)
     - ``resp_valid``, the block from the refill buffer; no replacement
       update
   * - the line is the recorded error line
     - ``resp_exc_valid``, ``EXC_INSN_ACCESS``
   * - otherwise
     - ``resp_miss``; the miss is handled as below, ``retry`` follows

``req_kill`` in IF1 turns the response into nothing for the cache: no refill,
no prefetch, no TLB wait and no replacement update are started, and the MMU
drops the walk (``tlb.req_kill``). The outputs still show the outcome; the
fetch unit ignores them.

``req_ready`` is low in a cycle that writes a line (refill or prefetch
install) and in the invalidation cycle. It does not depend on ``req_valid``.

Misses
------

A demand miss of physical line ``L`` (virtual set ``s``):

1. the prefetch buffer holds or is fetching ``L`` for set ``s``: complete,
   without error: install from the prefetch buffer; complete with an error:
   record ``L`` as the error line; still on the bus: the demand waits for it;
2. otherwise, if the refill engine is idle: it starts a refill of ``L``
   (``perf_miss``), clears the error line, and may start a prefetch of
   ``L + 64`` (see `Prefetch`_);
3. otherwise (refill engine busy): nothing; the retry after the busy refill
   ends lets the fetch unit ask again.

Refill engine: ``IDLE`` -> ``REQ`` (``rd_req_valid`` with ``rd_req_line``, id
0, at the demand's block address ``{L, blk, 0000}``, held until
``rd_req_ready``) -> ``DATA`` (beats collected into a 64-byte line buffer in
the bus's wrapping order: the demand's block first, then the following ones,
wrapping at the end of the line; any ``rd_resp_err`` marks the line) ->
``INSTALL`` -> ``IDLE``. In ``INSTALL`` the victim way is chosen (the lowest invalid way,
else the pseudo-LRU way), the four data banks and the tag are written, the way
is made valid and most recently used. A line with an error is not installed;
it becomes the error line. A refill that was under way at a fence.i is not
installed either.

``retry`` is a one-cycle pulse, registered, in the cycle after:

* every beat of a refill (so that a fetch of a block of the line under way
  asks again as soon as the block may be there);
* an install (refill or prefetch buffer);
* the end of any refill (with an error, or one not installed after fence.i), or
  of a waited-for prefetch with an error;
* ``walk_done`` in a cycle where a TLB miss waits or is being answered.

A miss answered in cycle t is always followed by a ``retry`` after t: the
refill or walk it waits for ends later. A ``retry`` in the cycle of the miss
response is for an earlier event.

Early restart
~~~~~~~~~~~~~

The refill engine keeps a bit per block of its buffer, set by a beat without
``rd_resp_err``. From the first beat to the install cycle, a fetch in IF1
whose physical line is the refill's and whose block has arrived is answered
from the buffer (``resp_valid``), in parallel with the tag compare, as one more
input of the response multiplexer. The demand fetch that missed is thus
answered from the critical beat: its ``retry`` follows the first beat, and its
re-request hits the buffer; the fetch unit then requests the next blocks,
which hit the buffer as their beats arrive (or miss and ask again after the
next beat's ``retry``), while the rest of the line fills behind them. The line
is installed after its last beat as before. The buffer answers nothing once a
beat had an error (the line becomes the error line at the end), for an
uncached read, or after a ``fence.i`` (the refill is marked not to be
installed). The prefetch buffer does not answer fetches: a demand claims it as
before. The requests carry the fetch privilege (``rd_req_priv``: the current
privilege of the status interface is S or M; debug mode runs in M); a
prefetch takes the privilege of the demand that queued it.

Error line
~~~~~~~~~~

One register (valid, line address). Set by a refill that ended with an error,
or when a demand claims a prefetched line that ended with an error; cleared
when a refill starts, by fence.i, and by the first fetch it answers (IF1 not
killed). A request that misses on it gets an instruction access fault, so the
faulting block is reported once the fetch unit asks again after ``retry``; a
fault is reported only for a line that a demand fetch needed, and only to
that fetch: any later fetch of the line misses and reads it again.

Uncached fetch
--------------

The MMU answers a fetch from the I/O region with an instruction access fault,
except in the debug module's page (``DEBUG_REGION_BASE`` to
``DEBUG_REGION_LIMIT``, physical 0x0000_0000 to 0x0000_0FFF, which holds
``DM_HALT_ADDR`` and ``DM_EXCEPTION_ADDR``); there it answers a hit with
``resp_io``. So ``resp_io`` without a fault reaches the cache only for that page,
and the cache treats it as uncached, without checking the address range again.

Such a fetch is not looked up (the tag compare result is ignored, no way can
hold an I/O line since none is ever installed), the error line does not apply,
and no replacement state changes. If the *uncached block* holds the block, the
fetch is answered from it; otherwise it misses and, when the refill engine is
idle, the engine makes one single-beat read: ``REQ`` with ``rd_req_line`` 0, the
16-byte aligned block address, ``rd_req_size`` 4, id 0 -> ``DATA`` (one beat) ->
``IDLE``. The beat goes to the uncached block (valid, block address, error flag;
the data sits in the refill buffer's word of that block), and ``retry`` is pulsed
as at the end of a refill. The engine being busy gives a miss and a later
``retry``, as for a cacheable miss.

The uncached block serves one answer: any fetch in IF1 that is not killed
clears it (the block's re-request after ``retry`` is the next such fetch, as the
fetch unit kills the request behind a miss). So every block is read from the
bus again on every fetch, and nothing of the page is kept: one block per bus
round trip. A beat with ``rd_resp_err`` makes the re-request an instruction
access fault. fence.i clears the uncached block and marks a read under way as
not to be used. An uncached fetch starts no prefetch and does not count as
``perf_miss``; a prefetch candidate is the next line of a cacheable line in the
same 4 KiB page, so no prefetch reaches the I/O region.

Cached fetch is unchanged: the uncached block's address compare runs in IF1 in
parallel with the tag compare, and its data is one more input of the response
multiplexer.

Prefetch
--------

With ``mwhctl.prefetch_en``, a refill start for virtual line ``V``, physical
``L`` queues a *probe* of the next line when ``V + 64`` is in the same 4 KiB
page and the prefetch engine has no request on the bus. The same happens after
an install from the prefetch buffer (the next line of that line), so a
sequential stream keeps one line ahead.

Prefetch engine: ``IDLE`` -> ``PROBE`` (the tag arrays of the next line's set
are read in a cycle without a fetch request or write; in the next cycle, if the
line is present or equal to the line being refilled, back to ``IDLE``) ->
``REQ`` (id 1, ``perf_prefetch``) -> ``DATA`` (beats into the prefetch
buffer) -> ``DONE`` (buffer full, error flag kept) -> ``IDLE`` when a demand
claims it, when a newer probe replaces it, or at fence.i. A demand that waits
on a prefetch in ``DATA`` is served when the last beat arrives. A prefetch
that nobody claims never reports its error.

Invalidation
------------

``flush.valid && flush.fence_i`` in cycle t: all valid bits are cleared at the
end of t, the prefetch buffer is dropped, the error line is cleared, and a
refill or prefetch on the bus is marked not to be installed (its beats are
still taken). ``icache_inval_done`` pulses in t+1. ``req_ready`` is low in t.

Bus port
--------

``wh_mem_if.requester`` with ``ID_BITS >= 1``: id 0 for refills and uncached reads, id 1
for the prefetch (bit 0 tells them apart; the other id bits are zero). Line
reads (cacheable addresses only) and single-beat reads (the debug module's page
only) are issued, both with ``rd_req_size`` 4 (the full 16-byte bus width); the
write channel is tied off (no request). Beats of the two ids may interleave; each goes
to its own buffer. A presented request is held until it is taken, also when the
other engine asks meanwhile.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - port
     - use
   * - ``wh_icache_if.icache``
     - request and response as in `Request pipeline`_; ``retry``;
       ``perf_miss`` (a refill starts, or a demand claims a prefetched line),
       ``perf_prefetch`` (a prefetch request is issued)
   * - ``wh_tlb_if.requester``
     - IF0 request, IF1 response, ``req_kill`` from the fetch unit's kill,
       ``walk_done`` for ``retry``
   * - ``wh_mem_if.requester``
     - refill and prefetch line reads, uncached single-beat reads
   * - ``wh_flush_if.icache``
     - ``fence_i`` invalidation, ``icache_inval_done``
   * - ``wh_csr_status_if.sink``
     - ``mwhctl.prefetch_en``

Timing
------

IF1 holds the path from the RAM's registered outputs and the MMU's response to
``resp_data``: a 28-bit tag compare per way, the hit one-hot rotated by the
block number to a bank select, and a 4:1 multiplexer of 128 bits. The refill
buffer's answer runs beside it: a 34-bit line compare against the same
physical address and a 4:1 block multiplexer from flops selected by the
untranslated block bits, ORed into the response. The fetch unit registers the
response.

Verification
------------

``tb_icache`` (``dv/unit/icache``), run in both configurations: random fetch
traffic (sequential runs, jumps, kills, fence.i with the memory content changed)
against a memory model behind a ``wh_mem_if`` responder with random latency,
back-pressure, interleaved ids and error lines (an error on one or all beats),
and an MMU model with synonyms, random TLB misses, page faults, pages on the
debug module page and pages on other I/O addresses (access fault from the
MMU); every IF1 answer is checked against the models, a reset comes in the
middle of traffic, and the test fails unless hits, misses, each fault kind,
fence.i, kills and uncached hits and faults all occurred. The debug module
page is modelled as a device whose content changes with every read; an
answer for it must carry the data (or the bus error) of a single-beat read of
that block made since the last fence.i and not used by an earlier answer, and
any line read below 0x8000_0000 or single read outside that page, not of 16
bytes or not on id 0 fails the test. A cold sequential stream of 48 lines
needed one refill and 48 prefetches (at most 24 refills are allowed); the same
lines then all hit. 16 blocks of the debug page fetched three times gave
exactly 16 single reads, 16 misses and no line read each time, with 16 hits
the first two times and, with every read answered by SLVERR, 16 access faults
the third time. The I-cache also runs under ``tb_frontend`` (front-end
chapter). In the top-level random test with debug halts (vision-host, seed 5)
the core entered debug mode four times, fetched and retired the debug ROM at
0x800 through single-beat reads and resumed with ``dret`` each time; that test
then stops at an assertion of another unit (a known failure). Checker: ``wh_icache_chk`` in ``dv/assert`` (line reads at a block address, a
prefetch at block 0). With critical-block-first refills and early restart the
bench's memory wraps each line read from its requested block, and a hit on an
error line is accepted only for a block that its refill sent without error
(its data still checked); ``icache_vision_host`` and ``icache_bringup_min``
passed in this release. Hand-applied faults on
copies (refill installed after fence.i, wrong bank rotation; for the uncached
path: the uncached block not cleared by later fetches, a read error dropped,
a prefetch started by an uncached fetch) were caught; one (the
claimed-prefetch guard of a new candidate) cannot change behaviour, since a
refill cannot start in the cycle that blocks a claimed install.
