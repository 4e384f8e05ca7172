MMU
===

The MMU translates the virtual addresses of instruction fetch (I-cache, IF0)
and of loads and stores (LSU, S+3) under Sv39, checks every physical address
against the memory map, and walks the page tables through the D-cache. It holds
a fully associative ITLB and DTLB, a shared set-associative L2 TLB in RAM
wrappers with a small fully associative superpage array beside it, and one or
two page walkers that set the A and D bits by a compare-and-set in the D-cache (D
only for a store that can no longer be squashed). Its
top module is ``wh_mmu`` in ``rtl/mmu``; the file list is ``rtl/mmu/wh_mmu.f``.
The rules it follows are those of the RISC-V privileged architecture, chapter
"Supervisor-Level ISA", sections "Sv39: Page-Based 39-bit Virtual-Memory
System" and "Virtual Address Translation Process", and the section on the
hardware update of the A and D bits ("Svadu").

.. contents::
   :local:
   :depth: 2

Structure
---------

::

     I-cache (IF0/IF1)              LSU (S+3/S+4)
          | wh_tlb_if                    | wh_tlb_if
     +----v-----------+             +----v-----------+
     | wh_mmu_tlb     |             | wh_mmu_tlb     |    lookup in c,
     | ITLB, CAM      |             | DTLB, CAM      |    response register,
     | wh_mmu_check   |             | wh_mmu_check   |    answered in c+1
     +----+-----------+             +----+-----------+
          | miss (c+1)                   | miss (c+1)
          +-------------+  +-------------+
                        |  |
                   +----v--v----+  merge with walks under way,
                   |  M0: select|  round-robin between the ports
                   +-----+------+
                         | RAM read
                   +-----v-----------------------+
                   | wh_mmu_l2tlb                 |  M1: tag compare of the
                   | 4 KiB pages: ways x wh_ram_1p|  ways and of the
                   | superpages: flop CAM         |  superpage array
                   +-----+-----------------------+
                 hit     |      miss
            +------------+--------------+
            |                           v
            |              +-------------------------+     wh_ptw_if
            |              | wh_mmu_walker x walkers +<----------------> D-cache
            |              +------------+------------+  (round-robin,
            v                           v                locked while waiting)
        +---+---------------------------+---+
        | F: fill stage (one a cycle)        |--> ITLB / DTLB fill, L2 TLB write
        +------------------------------------+--> walk_done (registered)

.. list-table:: Sizes
   :header-rows: 1

   * - quantity
     - vision-host
     - bringup-min
   * - ITLB / DTLB entries (``itlb_entries`` / ``dtlb_entries``)
     - 32 / 32
     - 8 / 8
   * - L2 TLB 4 KiB entries, ways (``l2tlb_entries``, ``l2tlb_ways``)
     - 1024, 4 (256 sets)
     - 32, 2 (16 sets)
   * - L2 TLB set index, tag
     - ``vpn[7:0]``, ``vpn[26:8]``
     - ``vpn[3:0]``, ``vpn[26:4]``
   * - L2 TLB RAMs (``wh_ram_1p``, one per way)
     - 4 x 256 x 70 bits (RAM macros)
     - 2 x 16 x 74 bits (flops, under 4,096 bits)
   * - superpage array (2 MiB and 1 GiB pages, flops)
     - 16
     - 4
   * - page walkers (``page_walkers``)
     - 2
     - 1

``vpn`` is ``vaddr[38:12]``. Elaboration checks: ``cfg_check``; ITLB and DTLB
entries 2 to 64; ``l2tlb_ways`` 1 to 8; at least 2 L2 sets; 1 or 2 walkers.

Submodules:

* ``wh_mmu_pkg``: entry record, page sizes, match and permission functions.
* ``wh_mmu_tlb``: one L1 TLB (entries in flops, CAM lookup, NRU replacement,
  fill with overlap removal, ``sfence.vma`` match), with its response register.
* ``wh_mmu_check``: the response of one lookup (translation mode, canonical
  address, permission and A/D checks, memory map), combinational.
* ``wh_mmu_l2tlb``: the L2 TLB ways in ``wh_ram_1p`` wrappers, the superpage
  array, the victim choice, and the invalidation sweep.
* ``wh_mmu_walker``: one Sv39 walker.
* ``wh_mmu``: miss registers, M0 selection and merging, walker allocation,
  the PTE-port arbiter, the fill stage, ``walk_done``, ``sfence.vma``, counters.

Entry
-----

An L1 entry (``tlb_entry_t``) holds: valid; ``vpn`` (27 bits; the low 9 or 18
bits are ignored for a 2 MiB or 1 GiB page); page size (``PAGE_4K``,
``PAGE_2M``, ``PAGE_1G``); ASID (16 bits); G; ``ppn`` (28 bits, physical bits
39:12; for a superpage the low PPN bits come from the virtual address); R, W,
X, U, A, D; and three fault marks:

* ``pf``: a page fault for every access to the page (invalid PTE, reserved
  encoding, misaligned superpage, non-leaf PTE at level 0);
* ``af``: an access fault for every access (bus error on a PTE read, a PTE
  address beyond 40 bits or in the I/O region);
* ``paddr_err``: the leaf PPN has bits set above physical bit 39; an access
  that passes the permission check gets an access fault.

Entries with ``pf`` or ``af`` are negative entries: they record the result of
a walk that ended in a fault so that the requester, retrying after
``walk_done``, gets the fault instead of another miss. Their size is the
region of the page-table level where the walk stopped (an invalid level-2 PTE
is a 1 GiB negative entry), so that a lookup anywhere in that region and an
``sfence.vma`` of any address in it find them. The privileged architecture
allows invalid translations to be cached until ``sfence.vma``. Negative
entries live only in the L1 TLB of the port that walked.

Lookup and response
-------------------

Cycle c (IF0 or S+3): ``req_valid``, ``req_vaddr``, ``req_access``. The
translation mode is computed from ``status``: fetch is translated when
``satp.MODE`` is Sv39 and ``priv`` is not M; data when ``satp.MODE`` is Sv39
and ``ld_st_priv`` (MPRV applied) is not M. Every entry compares its VPN (masked
by its size) and its ASID (``satp.ASID``; a G entry matches every ASID); the
matching entry is selected by an AND-OR multiplexer (the fill keeps at most one
entry matching any address, see `Fill`_), and ``wh_mmu_check`` forms the
response, which is registered and driven in c+1. ``resp_valid`` marks every
answer (it is ``req_valid`` of c); the answer is exactly one of hit (no
flag: ``resp_paddr``, ``resp_io``), fault (``resp_exc_valid``,
``resp_exc_code``), miss (``resp_miss``) or dirty wait
(``resp_dirty_wait``), in this priority:

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - #
     - condition
     - response
   * - 1
     - untranslated, ``vaddr[63:40]`` not zero
     - access fault of the access type
   * - 2
     - untranslated
     - ``paddr = vaddr[39:0]``; memory map check (row 10)
   * - 3
     - translated, ``vaddr[63:39]`` not all equal to ``vaddr[38]``
     - page fault
   * - 4
     - no entry matches
     - miss
   * - 5
     - entry ``pf`` / ``af``
     - page fault / access fault
   * - 6
     - permission check fails (`Checks`_)
     - page fault
   * - 7
     - A clear, or a store with ``req_nonspec`` and D clear
     - miss (a walk sets the bits)
   * - 7a
     - a store without ``req_nonspec`` and D clear
     - dirty wait: no walk, no fault; the requester translates the store
       again once it can no longer be squashed (`A and D bits`_)
   * - 8
     - ``paddr_err``
     - access fault
   * - 9
     - otherwise
     - ``paddr`` from the entry's PPN (superpage: low PPN bits from the
       virtual address) and ``vaddr[11:0]``
   * - 10
     - the physical address is in the I/O region (at most ``IO_REGION_LIMIT``)
     - ``resp_io``; a fetch there gets an instruction access fault, except
       from the debug page (``DEBUG_REGION_BASE`` to ``DEBUG_REGION_LIMIT``,
       the debug ROM)

Faults are of the access type: instruction, load, or store/AMO page fault or
access fault (``TLB_STORE`` covers stores, SC and AMOs). A hit sets the entry's
NRU bit.

Checks
------

Permission check of a leaf, for the access type and the effective privilege
(``priv`` for fetch, ``ld_st_priv`` for data; M never gets here):

* fetch: X; in U-mode U must be set; in S-mode U must be clear (S-mode never
  fetches from a user page, whatever SUM says);
* load: R, or X with MXR; in U-mode U set; in S-mode U clear or SUM set;
* store/AMO: W; U as for loads.

PTE checks in the walker (pte = the 8 bytes read):

* V clear, or W set with R clear, or any of bits 63:54 set (the N bit, PBMT
  and the reserved field: Svnapot and Svpbmt are not implemented): page fault;
* R and X clear (pointer): at level 0 a page fault; else the next PTE address
  is ``{pte.ppn, vpn[level-1], 3'b000}``; PPN bits 43:28 set, or an address in
  the I/O region, is an access fault. The D, A and U bits of a pointer are not
  checked (they are reserved for software to clear; the reference model does
  not fault on them either);
* leaf at level 2 with ``ppn[17:0]`` not zero, or at level 1 with ``ppn[8:0]``
  not zero: misaligned superpage, page fault;
* leaf with PPN bits 43:28 set: ``paddr_err`` (access fault after a passed
  permission check);
* the root: ``satp.PPN`` bits 43:28 set, or the first PTE in the I/O region,
  is an access fault.

A page-table walk reads PTEs only from the memory region; the D-cache caches
them.

Miss path
---------

A lookup that misses in c registers a miss record (VPN, access type, ASID,
effective privilege, SUM, MXR) for c+1. ``req_kill`` in c+1 cancels the record
before anything starts.

M0 (c+1). For each port's live miss record:

* merge: a walk under way for the same port, VPN and ASID, not marked by
  ``sfence.vma``, where the miss does not need D (a fetch, a load or a
  speculative store) or the walk sets D (a non-speculative store walk); or
  the M1 stage or the fill stage holding the same port and VPN under the same
  rule.
  A merged miss starts nothing: the walk it joined ends with a ``walk_done``
  on that port;
* otherwise the miss wants the L2 TLB. One port is chosen (round-robin when
  both want it) and the L2 RAMs of its set are read. The other is dropped.

The L2 read is not made (both misses are dropped) when the L2 TLB is
invalidating (``sfence.busy``), when ``sfence.valid`` is high, when the fill
stage writes the L2 TLB in this cycle, or when a walker has finished and waits
for the fill stage (it gets the fill stage in the next cycle).

M1 (c+2). The ways' tags, ASIDs and valid bits are compared with the miss,
and the superpage array is searched. A hit is usable unless the miss is a
non-speculative store and the entry's D bit is clear (a speculative store
takes the entry and gets its dirty wait from the L1 entry on its retry). A usable hit goes to the fill stage (the L1
entry gets A = 1 and the L2 entry's bits). Otherwise the first idle walker is
started, with the L2 way to write at the end (the hit way whose D bit was
clear, else the first invalid way of the set, else a way chosen by a
free-running counter). With no idle walker the miss is dropped. An
``sfence.valid`` in M1 drops the miss.

A dropped miss sets the port's retry flag: the port gets a ``walk_done`` at the
next event (any fill-stage cycle), or, when nothing is in progress (no M1, no
fill, no walker busy, no invalidation), at once. Every miss response is
therefore followed by a ``walk_done`` on its port no earlier than the cycle
after the miss response.

Walk states
-----------

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - state
     - action
     - next
   * - ``IDLE``
     - free
     - ``PTE_REQ`` when started in M1 (level 2, root address from ``satp``),
       or ``DONE`` with an access fault when the root address is invalid
   * - ``PTE_REQ``
     - ``ptw.req_valid``, PTE address, ``req_cas`` = 0
     - ``PTE_WAIT`` when the request is taken
   * - ``PTE_WAIT``
     - waits for its response
     - marked: ``DONE`` (no install); bus error: ``DONE`` (access fault);
       pointer: ``PTE_REQ`` one level down (or ``DONE`` on a fault); leaf:
       ``AD_REQ`` when the access is permitted and A (or, for a
       non-speculative store walk, D) is clear, else ``DONE``
   * - ``AD_REQ``
     - ``ptw.req_valid`` with ``req_cas`` = 1, ``req_cmp_data`` = the leaf
       PTE read, ``req_new_data`` = that PTE with A set, and D for a
       non-speculative store walk, at the leaf's address
     - ``AD_WAIT`` when taken
   * - ``AD_WAIT``
     - waits for the old PTE value
     - bus error: ``DONE`` (access fault); marked: ``DONE`` (no install); old
       value equal to the PTE read and ``resp_retry`` clear (the D-cache wrote
       the new value): ``DONE`` with A (and D) set; changed, or
       ``resp_retry`` (nothing was written): ``PTE_REQ`` at level 2 (the walk
       restarts from the root and reads the current PTEs)
   * - ``DONE``
     - result ready
     - ``IDLE`` when the fill stage takes it

A walk keeps, from its start, the VPN, the port, the store flag and whether it
sets D (a non-speculative store), the ASID and
root PPN of ``satp``, and the effective privilege, SUM and MXR of the miss, so
that a change of ``status`` after a flush does not change a walk under way.
Each walker has at most one PTE request outstanding; responses come in order
per walker (``ptw.resp_walker``). The PTE port is shared by the walkers through
a round-robin choice that stays on the chosen walker while its request waits
for ``req_ready``, so a request holds its payload until it is taken.

Fill
----

The fill stage takes one result a cycle: a usable M1 hit first, else a
finished walker (lowest index). In its cycle (F):

* the L1 TLB of the result's port is written, unless the walk was marked or
  ``sfence.valid`` is high. Before the write every entry that overlaps the new
  one is found (the two VPNs compared at the larger of the two page sizes, and
  G on either side or equal ASIDs); the first overlapping entry is rewritten
  and the other overlapping entries are invalidated, so no address ever
  matches two entries. Without an overlap the first invalid entry is written,
  else the first entry whose NRU bit is clear. NRU bits are set by hits and
  fills; when all would be set, all but the new one are cleared;
* a translation with A set, no fault mark and no ``paddr_err`` is also written
  to the L2 TLB: a 4 KiB page into the walk's way of its set, a superpage into
  the superpage array (by the same overlap rule, else the first invalid entry,
  else round-robin);
* ``walk_done`` is raised in F+1 on the result's port (and on a port with its
  retry flag set). The L1 entry is visible to a lookup in F+1.

Translations that failed their permission check are installed in the L1 TLB
only, with the PTE's A and D as read, so the retry reports the page fault.

Timing
------

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - L1 hit, fault or miss response
     - c+1
   * - L2 TLB hit: M0, M1, fill, ``walk_done``
     - c+1, c+2, c+3, c+4
   * - walk: started at the end of M1
     - c+2
   * - first PTE request (``ptw.req_valid``)
     - c+3
   * - per level: request taken in t, response in r, next request
     - r+1
   * - ``walk_done`` after the walker's ``DONE`` cycle d
     - d+2 (d+3 when an M1 hit takes the fill stage first)

Critical paths: c holds the CAM compare (27-bit VPN and 16-bit ASID per entry),
the AND-OR select of the entry, the checks and the 40-bit physical address
into the response register; the requesters receive registered signals in c+1.
M1 holds the RAM output to the tag compare and the way select; F holds the
overlap compare of the fill against every entry and the write. ``req_kill``
enters only the valid bit of the M1 register.

sfence.vma
----------

An ``sfence.vma`` whose address (``vaddr_valid``) is not canonical (bits 63:39
not all equal to bit 38) has no effect, as the architecture specifies for an
address that is not a valid virtual address; ``busy`` stays low. Otherwise, in
the ``sfence.valid`` cycle s:

* the ITLB, DTLB and superpage array invalidate every matching entry: with
  ``vaddr_valid`` the entry must map ``vaddr`` (at its own page size); with
  ``asid_valid`` the entry must be non-global and have that ASID; neither
  flag: every entry;
* every walker under way is marked: it finishes its outstanding request but
  installs nothing (its requesters still get ``walk_done`` and retry);
* the M1 stage is dropped and the fill stage installs nothing; M0 makes no L2
  read.

From s+1 ``busy`` is high while the L2 TLB RAMs are written: with
``vaddr_valid`` the one set of ``vaddr`` (all its ways, whatever their ASID)
in s+1, so ``busy`` is high for one cycle; without it every set, one a cycle,
so ``busy`` is high for as many cycles as there are sets (256 in vision-host,
16 in bringup-min). This removes more L2 entries than named, which the
architecture permits. While ``busy`` is high no L2 lookup is made. After reset
the same sweep clears the L2 TLB (its RAMs have no reset), with ``busy`` high.

A write of ``satp`` is followed by ``sfence.vma`` in software; the MMU needs
nothing else (ASID and root of a walk are taken at its start).

A and D bits
------------

A walk sets A when the access it was started for is permitted and A is clear,
also for a speculative access, which the architecture allows. D is set only
for a store that can no longer be squashed (architecture, "Decisions after the
first integration"): the DTLB request carries ``req_nonspec``, which the LSU
raises for a store that is the oldest unretired instruction (the ROB head).

* A store with ``req_nonspec`` whose page has D clear misses and walks; the
  walk sets A and D.
* A store without it whose L1 entry is permitted but has D clear gets
  ``resp_dirty_wait`` (row 7a): no walk, no page fault. The LSU keeps the
  store in its store queue and translates it again when it is the ROB head.
  A store without it that misses the L1 TLB walks like a load: the walk sets
  A only and installs the entry with D as read, so that the retry gets the
  dirty wait. So a store on a path that is later squashed (wrong path,
  replay, an older exception) never sets D.
* A load or fetch walk never sets D.

An interrupt taken while the store is the ROB head and its walk is under way
still finds D set afterwards: the store is re-executed after the handler on
the same path. That is the architecture decision's rule (the oldest unretired
instruction counts as non-speculative).

The update is a compare-and-set through the D-cache (``wh_ptw_if``,
``req_cas``): the leaf PTE is written with the new value (A, and D for a
non-speculative store, set) only if the doubleword still equals
``req_cmp_data``, the PTE the walker checked; the old value is returned
either way. The D-cache makes it at memory, atomically with respect to other
bus masters as the privileged architecture requires: it gives the PTE's line
up (written back if dirty, invalidated) and performs an AXI exclusive read
and exclusive write of the doubleword (D-cache chapter, "Compare-and-set at
memory"; integration chapter, "Exclusive accesses"). If the old value equals
the PTE read and ``resp_retry`` is clear, the update took place. If it
differs, the PTE changed between the read and the update (a committed store
of this core, or another master's write) and nothing was written; with
``resp_retry`` another master wrote the location between the exclusive read
and write, and nothing was written either. In both cases the walk restarts
from the root, and the new walk reads the current PTEs from memory (the line
is no longer cached), checks and updates the current PTE. A PTE that became
invalid or lost a permission in between is therefore never written. A
slave that defeats every exclusive write makes the D-cache answer an error
after 16 lost writes in a row: the walk then ends in an access fault.

Performance events
------------------

``perf.mmu``: ``itlb_miss`` and ``dtlb_miss`` in each cycle with a miss
response on the port; ``itlb_walk`` and ``dtlb_walk`` when a walker is started
for that port.

Interfaces used
---------------

.. list-table::
   :header-rows: 1

   * - port
     - use
   * - ``wh_tlb_if.mmu itlb``, ``dtlb``
     - requests, responses, ``req_kill``, ``walk_done``
   * - ``wh_ptw_if.walker ptw``
     - PTE reads and the A/D compare-and-set; ``req_walker`` is the walker
       index
   * - ``wh_sfence_if.mmu sfence``
     - invalidation, ``busy``
   * - ``wh_csr_status_if.sink status``
     - ``priv``, ``ld_st_priv``, ``sum``, ``mxr``, ``satp``
   * - ``wh_perf_if.mmu_src perf``
     - ``perf.mmu``

Changed at this release: ``wh_tlb_if`` gained ``req_nonspec`` and
``resp_dirty_wait``; ``wh_ptw_if`` replaced the atomic OR (``req_amo_or``,
``req_or_mask``) by the compare-and-set (``req_cas``, ``req_cmp_data``,
``req_new_data``).

Not built, known weaknesses
---------------------------

* A store to a page with D clear waits for the ROB head before its walk sets
  D (no test of "proven free of older unresolved branches and exceptions",
  which would let it walk earlier).
* A walk that fails its compare-and-set restarts from the root, not from the
  level that changed.
* The PTE reads of a walk use the D-cache's copy of the line: a PTE that
  another bus master rewrites while its line is cached is seen only once the
  line has left the cache (an A/D update, a replacement), as for any data the
  core shares with another master; software that changes page tables from
  another master must not rely on the core seeing the change before an
  ``sfence.vma`` and the line's eviction. The A/D update itself is atomic at
  memory and never overwrites the other master's PTE (test
  ``top_*_mmu_pte_rewrite``).
* No page-walk cache: every walk reads all its levels (through the D-cache).
* A walk error (bus error) is kept as a negative L1 entry until
  ``sfence.vma`` or replacement.
* Misses of the ITLB and the DTLB to the same page are not merged (each port
  walks for itself); misses of one port to different 4 KiB pages of one
  superpage each walk.
* PMP and PMA beyond the memory map are not implemented.

Verification
------------

Checker ``wh_mmu_chk`` (``dv/assert``; the bind statement at the end of its file
binds it into every ``wh_mmu``, so a bench only compiles the file): every
request answered in the next cycle with at most one of miss and fault, and no
answer without a request; at most one L1 entry and one superpage entry match a
lookup; the PTE request holds its payload until taken; a walker has at most
one PTE request outstanding and gets responses only then; walker starts and
fill-stage grants are one-hot, to an idle and to a finished walker; no walker
start, L2 lookup or L2 write in an ``sfence.vma`` cycle or while the L2 TLB is
invalidated; no ``sfence.valid`` while ``busy``; a miss that was not killed is
followed by a ``walk_done`` on its port after its response cycle (within 20,000
cycles).

Unit bench ``tb_mmu`` (``dv/unit/mmu``, written from this chapter and the
privileged architecture): tests ``mmu_vision_host`` and
``mmu_bringup_min`` pass, also with ``wh_mmu_chk`` compiled in (the file list
of the bench does not include it yet). DTLB lookups carry a random
``req_nonspec``; a dirty wait must answer only a translated store without it
whose leaf permits the store with D clear, and is retried as
non-speculative; the PTE responder performs the compare-and-set and checks
that the compare value is the PTE the walker read and that only A and D are
set. ``mmu_vision_host_ad_exact`` also fails when D is set without a live
non-speculative store lookup that justifies it, or when an A/D update writes a
PTE changed since its walk read it. With the compare-and-set and the dirty wait
all three pass (vision-host: 36 dirty waits, 3 compare-and-sets not written
because the PTE had changed; bringup-min: 47 and 2).

Top level: ``top_*_mmu_dirty_spec`` (a store on a mispredicted path to a page
with D clear leaves D clear; a store that retires sets it; with D set again
for speculative stores, in a copy of the RTL not kept,
``top_vision_host_mmu_dirty_spec`` fails: the PTE reads back with D set) and
``top_*_mmu_pte_rewrite`` (another master, the AXI agent, rewrites a leaf PTE
read-only in memory after the walk's read of its line and before the A/D
update: the compare-and-set at memory sees it, writes nothing, the walk starts
again and the store takes a page fault; the reference model sees the write
when it lands). The MMU bench's PTE responder also answers ``resp_retry`` to
10 % of the matching compare-and-sets (nothing written), which the walker
must treat as a changed PTE.

Runs made on the first version of this chapter: Verilator ``--lint-only -Wall`` and slang with the
project's flags on the unit in both configurations (only the warnings of
interface signals that no other unit drives or reads when the unit is linted
alone); Verible format check; Yosys ``syn/elab.ys`` on the unit in both
configurations (no latch, loop, undriven or multiply driven net); Verilator
lint of ``wh_core`` with the MMU in it (the MMU adds one warning: bits 11:0 of
``sfence.vaddr`` are not used, as the page offset has no role in
``sfence.vma``). One-line faults applied to copies of the RTL were caught by ``tb_mmu`` with
the checker (no sfence mark on walks, S-mode fetch from user pages, no D in a
store's OR, no L2 invalidation, no retry ``walk_done``, MXR ignored, PTE-port
grant not held). Faults that ``tb_mmu`` does not catch: a fill in the
``sfence.valid`` cycle not cancelled (a one-cycle race, caught only by a
directed test that changes a leaf and fences in the walk's fill cycle); an L2
hit with D clear used for a store (a retry livelock that the bench's kills
break; a requester that never gives up hangs); removal of either half of the
L1 overlap rule (each half alone keeps one matching entry); ASID fences
removing global entries. Not run: synthesis and timing of the unit, formal
proofs.
