Architecture
============

This chapter fixes the structure, the pipeline, the cycle timing and the rules
that cross unit boundaries in ``wh_core``. The signal lists of the unit
boundaries are in the interfaces chapter; each unit's internals are in its
microarchitecture chapter; the CSRs are in the registers chapter; ports, reset
and bus usage seen by the SoC are in the integration chapter.

Cycle numbers in this chapter are core-clock cycles. Stage names (BP ... CM)
are the ones used by the RTL comments, the assertions and the tests. Unless a
paragraph names a configuration, figures are those of vision-host.

References cited by title and section:

* I. Kim, *Macro-op Scheduling and Execution*, doctoral dissertation,
  University of Wisconsin-Madison, 2004 (below: "the macro-op scheduling
  dissertation").
* J. Emer, *VLIW/EPIC: Statically Scheduled ILP*, lecture notes, 2005 (below:
  "the VLIW/EPIC lecture").
* *The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA* and
  *Volume II: Privileged Architecture* (version 1.12).
* *RISC-V External Debug Support* (version 1.0).
* *AMBA AXI and ACE Protocol Specification* (AXI4).

Status: this chapter was written before the RTL from the requirements and the
architecture decisions. No figure in it has been measured; the targets are
checked by the tests listed in the test plan.

Block diagram
-------------

::

     +-------------+   +-------+   +----------------+   +-----------------+
     | BPU         |-->| FTQ   |-->| fetch, IF0-IF2 |<->| L1 I-cache      |-------------+
     | BTB BHT RAS |   |       |   | aligner, IB    |   | 32 KiB, 4-way   |             |
     +-------------+   +-------+   +----------------+   +-----------------+             |
        ^ redirect       ^ PC            | ID                 | ITLB                    |
        |                |               v                    v                         |
        |                |   +-------------------------+   +------------------+         |
        |                |   | decode: decoders,       |   | MMU: ITLB, DTLB, |         |
        |                |   | MOP detector, MPT       |   | L2 TLB, walkers  |         |
        |                |   +-------------------------+   +------------------+         |
        |                |               | RN1               ^         | PTE          |
        |                |               v                   | DTLB    v              |
        |                |   +-------------------------+     |   +---------------+    |
        |                |   | rename: map, free list, |     |   | L1 D-cache    |----+
        |                |   | checkpoints, formation  |     |   | 32 KiB, 8-way |    |
        |                |   +-------------------------+     |   | 8 MSHRs, WBB  |    |
        |                |      | DS        | DS       | DS  |   +---------------+    |
        |                |      v           v          v     |           ^            v
        |                |   +------+  +---------+  +-------------+      |     +-------------+
        |                +---| ROB  |  | issue:  |  | LSU: LQ, SQ |------+     | BIU: arbiter|
        |                    |commit|  | IQ, WK, |  | store sets  |            | AXI ID pools|
        |                    +------+  | SL,     |  +-------------+            +-------------+
        |                     ^    |   | payload |         ^                          |
        |                     |    v   +---------+         | P4, P5                   v
        |                  +--------+       | P0-P5        |                  +-------------+
        |                  | csr,   |       v              |                  | async bridge|
        |                  | pmu,   |  +-----------------------------+        | core | sys  |
        |                  | trace  |  | execute: PRF, bypass,       |        +-------------+
        |                  +--------+  | ALU0+WS, ALU1+WS, BRU, MUL, |               |
        +------------------------------| DIV                         |               v
            branch resolution          +-----------------------------+        AXI4 m_axi_*
                                                                              (sys_clk)

     WS: waiting station.  WBB: write-back buffer.  P0-P5: issue ports.
     Every box is in core_clk except the system side of the async bridge.

Units and folders
-----------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Folder
     - Unit
     - Function and main structures
   * - ``rtl/frontend``
     - Front end
     - Branch prediction unit (BPU: BTB, global-history direction predictor,
       return address stack with checkpointed top pointer), fetch target
       queue (FTQ), fetch control, aligner (RVC boundaries across 16-byte
       blocks), instruction buffer (IB). The FTQ holds each block's PC and
       prediction state until the block's last instruction commits; the back
       end carries an FTQ index and parcel offset instead of a PC.
   * - ``rtl/icache``
     - L1 instruction cache
     - 32 KiB, 4-way, VIPT, 64-byte lines; one demand refill outstanding plus
       a next-line prefetch with its own line buffer; invalidated by
       ``fence.i``.
   * - ``rtl/decode``
     - Decode and MOP detection
     - Decoders with RVC expansion and illegal-instruction detection; MOP
       detector; MOP pointer table (MPT).
   * - ``rtl/rename``
     - Rename and dispatch
     - Map table with wake tags, committed map, free list, branch
       checkpoints, MOP formation and dependence conversion, dispatch into
       the ROB, IQ, LQ and SQ.
   * - ``rtl/rob``
     - ROB and commit
     - 128-entry reorder buffer, in-order retirement of up to 4 instructions
       a cycle, exception and interrupt boundary, flush at commit, trace
       record.
   * - ``rtl/csr``
     - Trap and CSR
     - M/S/U CSRs, delegation, interrupt selection, trap entry and return,
       WFI, debug mode (dcsr, dpc), custom CSRs.
   * - ``rtl/pmu``
     - Performance monitor and trace
     - ``mcycle``, ``minstret``, 8 programmable counters and their event
       selectors; drive of the commit trace port.
   * - ``rtl/issue``
     - Scheduler
     - 48-entry unified issue queue (a pair is one entry), two-stage
       wakeup/select, age matrix with one selector per port, payload RAM,
       speculative load dependence tracking, replay control, deadlock
       breaker, last-arriving-operand feedback.
   * - ``rtl/execute``
     - Execute and bypass
     - Physical register file, bypass network, ALU lanes 0 and 1 with
       waiting stations, branch unit, 4-stage pipelined multiplier, iterative
       divider.
   * - ``rtl/lsu``
     - Load-store unit
     - Load queue, store queue, store-to-load forwarding, ordering-violation
       detection, store-set predictor (SSIT, LFST), LR/SC reservation, AMO
       and I/O sequencing at the ROB head.
   * - ``rtl/dcache``
     - L1 data cache
     - 32 KiB, 8-way, write-back, write-allocate, word-skewed banks, 8 MSHRs
       with line buffers, write-back buffer, AMO ALU, page-walker port.
   * - ``rtl/mmu``
     - MMU
     - 32-entry fully associative ITLB and DTLB with ASIDs, 1024-entry
       set-associative L2 TLB, two Sv39 page walkers, hardware A/D update,
       ``sfence.vma``.
   * - ``rtl/biu``
     - Bus interface
     - Requester arbitration, AXI ID pool, the AXI4 master, the
       asynchronous bridge to ``sys_clk``.
   * - ``rtl/common``
     - Common cells
     - RAM wrappers, FIFOs, synchronizers, reset synchronizer, clock gate,
       arbiters, age matrix, priority encoders, credit counter (see the
       common cells chapter).
   * - ``rtl/pkg``
     - Packages
     - ``wh_cfg_pkg`` (configuration records), ``wh_isa_pkg`` (encodings,
       CSR addresses and fields), ``wh_core_pkg`` (widths, index types,
       inter-unit records).
   * - ``rtl/if``
     - Interfaces
     - One SystemVerilog interface with modports per unit boundary.
   * - ``rtl/top``
     - Top level
     - ``wh_core``: flat ports, reset synchronizers, crossings of the
       interrupt, debug and ``mtime`` inputs, unit instances.

Unit boundaries
~~~~~~~~~~~~~~~

Every boundary is one of the interfaces in ``rtl/if``; the interfaces chapter
gives their signals.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Interface
     - From
     - To
   * - ``wh_icache_if``
     - front end (fetch, IF0/IF1)
     - I-cache
   * - ``wh_mpt_if``
     - front end (IF0/IF1)
     - decode (MPT)
   * - ``wh_fetch_if``
     - front end (IB)
     - decode (ID)
   * - ``wh_decode_if``
     - decode (ID)
     - rename (RN1)
   * - ``wh_mop_feedback_if``
     - scheduler
     - decode (MOP detector)
   * - ``wh_ftq_read_if``
     - execute, ROB, decode
     - front end (FTQ PC read ports)
   * - ``wh_rob_alloc_if``, ``wh_iq_alloc_if``, ``wh_lsq_alloc_if``
     - rename (DS)
     - ROB, scheduler, LSU
   * - ``wh_issue_if``
     - scheduler (SL/RF)
     - execute
   * - ``wh_wakeup_if``
     - execute (divider), LSU
     - scheduler
   * - ``wh_lsu_issue_if``
     - execute (RF/AGU)
     - LSU; load results back to the register file
   * - ``wh_complete_if``
     - execute, LSU (WB)
     - ROB
   * - ``wh_branch_if``
     - execute (EX)
     - every unit holding speculative state
   * - ``wh_commit_if``
     - ROB (CM)
     - rename, LSU, FTQ, scheduler
   * - ``wh_flush_if``
     - ROB (CM)
     - every unit; I-cache for ``fence.i``
   * - ``wh_trap_if``
     - ROB
     - trap and CSR unit (both directions)
   * - ``wh_csr_access_if``
     - execute (lane 0)
     - trap and CSR unit
   * - ``wh_csr_status_if``
     - trap and CSR unit
     - every unit that reads privilege, translation or feature state
   * - ``wh_sfence_if``
     - trap and CSR unit
     - MMU
   * - ``wh_tlb_if``
     - I-cache (ITLB), LSU (DTLB)
     - MMU
   * - ``wh_ptw_if``
     - MMU (walkers)
     - D-cache
   * - ``wh_dcache_ld_if``, ``wh_dcache_st_if``, ``wh_dcache_head_if``
     - LSU
     - D-cache
   * - ``wh_mem_if``
     - I-cache, D-cache
     - bus interface
   * - ``wh_axi_if``
     - bus interface
     - asynchronous bridge, top-level ports
   * - ``wh_perf_if``
     - every unit
     - performance monitor
   * - ``wh_pmu_csr_if``
     - trap and CSR unit
     - performance monitor
   * - ``wh_trace_if``
     - ROB
     - top-level trace ports

Configurations
--------------

One top-level parameter, ``CONFIG``, selects a configuration record
``wh_cfg_pkg::cfg_t`` (``CFG_VISION_HOST`` = 0, ``CFG_BRINGUP_MIN`` = 1). Every
size is a field of the record; ``wh_cfg_pkg::cfg_check`` verifies the record at
elaboration, and each unit calls it in its parameter-check block. The table
gives every field of the architecture's configuration table and the values
the specification chooses where the architecture leaves the choice to the
designers (marked "chosen").

.. list-table::
   :header-rows: 1
   :widths: 34 24 14 14 14

   * - Quantity
     - Record field
     - vision-host
     - bringup-min
     - Note
   * - Decode, rename, dispatch and commit width
     - ``decode_width``
     - 4
     - 2
     -
   * - Physical integer registers
     - ``phys_regs``
     - 128
     - 48
     -
   * - ROB entries
     - ``rob_entries``
     - 128
     - 24
     -
   * - Issue-queue entries (a pair is one)
     - ``iq_entries``
     - 48
     - 8
     -
   * - Load queue / store queue entries
     - ``lq_entries`` / ``sq_entries``
     - 32 / 24
     - 4 / 4
     -
   * - Branch checkpoints (branch-mask width)
     - ``br_checkpoints``
     - 16
     - 4
     - chosen: 4
   * - Fetch target queue entries
     - ``ftq_entries``
     - 32
     - 8
     - chosen
   * - Instruction buffer, instructions
     - ``ibuf_entries``
     - 16
     - 8
     - chosen
   * - BTB entries / ways
     - ``btb_entries`` / ``btb_ways``
     - 512 / 4
     - 64 / 2
     - chosen for bringup-min
   * - Direction predictor, 2-bit counters
     - ``bht_entries``
     - 4096
     - 512
     - chosen for bringup-min
   * - Return address stack entries
     - ``ras_entries``
     - 16
     - 8
     - chosen for bringup-min
   * - MOP pointer table entries / ways
     - ``mpt_entries`` / ``mpt_ways``
     - 256 / 2
     - 32 / 2
     - chosen
   * - L1 I-cache size, ways
     - ``icache_bytes``, ``icache_ways``
     - 32 KiB, 4
     - 4 KiB, 2
     -
   * - L1 D-cache size, ways
     - ``dcache_bytes``, ``dcache_ways``
     - 32 KiB, 8
     - 4 KiB, 2
     -
   * - D-cache MSHRs
     - ``dcache_mshrs``
     - 8
     - 2
     -
   * - D-cache write-back buffer entries
     - ``dcache_wb_entries``
     - 4
     - 2
     - chosen
   * - ITLB / DTLB entries (fully associative)
     - ``itlb_entries`` / ``dtlb_entries``
     - 32 / 32
     - 8 / 8
     -
   * - L2 TLB entries / ways
     - ``l2tlb_entries`` / ``l2tlb_ways``
     - 1024 / 4
     - 32 / 2
     - ways chosen
   * - Page walkers
     - ``page_walkers``
     - 2
     - 1
     -
   * - Store-set identifier table (SSIT) entries
     - ``ssit_entries``
     - 256
     - 32
     - chosen
   * - Last fetched store table (LFST) entries
     - ``lfst_entries``
     - 16
     - 4
     - chosen

Constants common to both configurations (``wh_core_pkg``): line size 64 bytes,
fetch block 16 bytes (8 parcels), physical address 40 bits, AXI data 128 bits,
AXI ID 4 bits, ASID 16 bits, 6 issue ports, 4 speculative load slots, 3
source tags per IQ entry. Derived values: D-cache data banks = 8 (one 8-byte
word of a line per bank); D-cache sets = ``dcache_bytes`` / (64 x
``dcache_ways``) (64 and 32); checkpoints allocated per rename group at most
``decode_width`` / 2 (2 and 1).

``cfg_check`` rejects a record that violates any of: width 2 or 4; at least
32 + 2 x width physical registers; at least 2 x width ROB entries; IQ at least
width; LQ and SQ at least 2; at least 2 checkpoints; power-of-two FTQ,
cache sizes and ways, BTB, predictor, MPT, SSIT and L2 TLB sizes and ways; a
D-cache way of at most 4 KiB (no synonyms); at least one MSHR and one walker;
every size within the bounds of the index types in ``wh_core_pkg``.

Pipeline
--------

Stages
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - BP
     - The BPU predicts one 16-byte fetch block a cycle and writes it into
       the FTQ: block address, position of the first predicted-taken transfer
       (if any), its target, global history and RAS top pointer at the block.
   * - IF0
     - Fetch reads the FTQ entry; I-cache index (all ways read) and ITLB
       lookup; MPT read request with the block's virtual address.
   * - IF1
     - Tag compare, way select, 16-byte block out; MPT pointers for the
       block's 8 parcel positions.
   * - IF2
     - Predecode, RVC boundary marking, alignment across blocks (the last
       parcel of a block is held to join the first parcel of the next),
       direct-jump target check, write into the instruction buffer.
   * - ID
     - Decode of up to 4 instructions, RVC expansion, illegal-instruction
       detection, MOP pointer attached to each instruction; copy of the
       decoded group to the MOP detector.
   * - RN1
     - Map-table read, intra-group dependences, pair validation and
       dependence conversion.
   * - RN2
     - Free-list allocation, map-table write, checkpoint allocation.
   * - DS
     - ROB, IQ, LQ and SQ allocation and write; a pending pair is completed
       here. An IQ entry is written with its sources' ready bits (from the
       tag ready table and the cycle's broadcasts) and takes part in select
       from the next cycle.
   * - WK
     - Wakeup of the sources not ready at dispatch: destination tags
       broadcast; source comparators set ready bits (registered).
   * - SL
     - Select: per port, the oldest ready entry (registered grant).
   * - RF
     - Payload RAM and physical register file read, bypass.
   * - EX
     - Execute (ALU, branch, AGU; multiplier stages M1..M4).
   * - WB
     - Register write, ROB completion.
   * - CM
     - Commit of up to 4 instructions a cycle.

Fetch to commit
~~~~~~~~~~~~~~~

An independent single-cycle ALU instruction that meets no stall passes one
stage a cycle. With its BP stage in cycle 0 it is in IF0 in 1, IF1 in 2, IF2 in
3, ID in 4, RN1 in 5, RN2 in 6, DS in 7, SL in 8, RF in 9, EX in 10, WB in 11
and commits in cycle 12. The instruction buffer and the FTQ pass an entry
through in the cycle after it is written when they are empty. A load (see
`Load timing`_) commits in cycle 14.

Wakeup and select loop
~~~~~~~~~~~~~~~~~~~~~~

The loop is two stages and is not bypassed by a one-cycle path. A
single-cycle instruction A granted in cycle t broadcasts its destination tag
in t+1 (its RF cycle). A consumer B compares the tag in t+1 and registers its
ready bit at the end of t+1; it is selected in t+2 at the earliest and executes
in t+4::

    cycle           t      t+1     t+2     t+3     t+4     t+5
    A  (single)     SL     RF      EX      WB
                           tag A
    B  (uses A)            WK      SL      RF      EX      WB

A dependent chain of single-cycle instructions therefore executes one
instruction every two cycles: 0.5 instructions a cycle per chain with grouping
off. In general a broadcast in cycle B lets a consumer be selected in B+1 and
execute in B+3. The bypass network at the start of EX supplies results of the
previous two cycles (the WB-stage result register and the register after it);
the register file supplies older values (a register written in WB of cycle w is
read correctly by a register-file read launched in cycle w+1 or later).

Pair timing
~~~~~~~~~~~

A pair P (head H, tail T) granted on P0 or P1 in cycle t reads both
instructions from the payload RAM and up to three sources in t+1, executes H in
EX at t+2 and T at t+3 with H's result forwarded locally from the waiting
station. Its one tag (the MOP tag) is broadcast in t+1, so a consumer C of
either instruction is selected in t+2 and executes in t+4, taking T's result
from the one-cycle bypass::

    cycle           t      t+1     t+2     t+3     t+4     t+5
    P  (H, T)       SL     RF      EX(H)   EX(T)
                           MOP tag         WB(H)   WB(T)
    C  (uses T)            WK      SL      RF      EX
    port of P              busy

A chain of pairs executes two instructions every two cycles: 1.0 instruction
a cycle per chain with grouping on. The port that issued a pair is not granted
in t+1, because its lane executes the tail in t+3, the EX cycle a grant in t+1
would use. The first target (at least 0.9 instructions a cycle per chain with
grouping, 0.5 without) follows from these two timings less the loop overhead.

Other fixed latencies
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Producer
     - Timing (grant in t)
     - Consumer's earliest EX
   * - ALU (P0, P1), JAL/JALR link (P2)
     - EX t+2, broadcast t+1
     - t+4
   * - Pair (P0, P1)
     - EX t+2 (head), t+3 (tail), broadcast t+1
     - t+4
   * - Multiply (P3)
     - M1..M4 at t+2..t+5, broadcast t+3
     - t+6
   * - Divide (P3)
     - iterative, at most 68 cycles; ``div_wakeup`` one cycle before the
       result is on the bypass
     - three cycles after ``div_wakeup``
   * - Load (P4), speculative
     - see `Load timing`_; broadcast S+2
     - S+5
   * - Load completed by the LSU (``lsu_wakeup``)
     - broadcast from a register of the LSU in the cycle after the LSU's WB
       (``ld_wb``), the cycle of the register write; S+5 for a load granted in
       S with load speculation off
     - three cycles after ``lsu_wakeup`` (S+8 for that load)
   * - Conditional branch (P2)
     - resolves in EX t+2 (cycle r)
     - not applicable
   * - Store (P5)
     - RF t+1, AGU t+2, translation, SQ write and ordering check t+3,
       completion t+4
     - not applicable

Load timing
~~~~~~~~~~~

A load granted on P4 in cycle S:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - S
     - SL: grant; speculative load slot S mod 4 assigned.
   * - S+1
     - RF: base register read.
   * - S+2
     - AGU: effective address. The scheduler broadcasts the load's tag,
       assuming a hit, with the load's slot added to the speculative load
       set.
   * - S+3
     - DTLB lookup, tag read of all ways, data read of every way's word that
       holds the address (word-skewed banks); store-queue address compare.
   * - S+4
     - Hit, way select, alignment and sign extension, store-to-load
       forwarding; the hit/miss resolution decided and registered; load data
       on the load result path.
   * - S+5
     - The consumer executes with the load data from the bypass (it was
       selected in S+3); the register file is written; the resolution
       (``ld_resolve``) reaches the scheduler and execute, which squashes the
       consumer in EX on a replay.

The consumer executes 3 cycles after the AGU cycle: the load-to-use target.
With load-hit speculation disabled (``mwhctl`` bit 1 = 0) the LSU broadcasts
the tag with ``lsu_wakeup`` in S+5 (from a register, the cycle after the load
result) and the consumer executes in S+8, 6 cycles after the AGU cycle.

Branch misprediction timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A branch that resolves in EX in cycle r with a misprediction:

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Cycle
     - Count
     - Work
   * - r
     - 0
     - EX: compare and target; mispredict flag and correct target registered.
   * - r+1
     - 1
     - Kill by branch mask in every queue; rename restores the checkpoint
       (one cycle); the ROB moves its tail behind the branch; the FTQ drops
       the entries after the branch's block. BP: the correct target becomes
       the lookup address and the predictor arrays are read for it.
       Correct-path fetch starts here.
   * - r+2
     - 2
     - BP completes the target block's prediction and writes its FTQ entry;
       IF0 requests the block in the same cycle (FTQ bypass).
   * - r+3
     - 3
     - IF1.
   * - r+4
     - 4
     - IF2.
   * - r+5
     - 5
     - ID.
   * - r+6
     - 6
     - RN1 (the checkpoint restored in r+1 is in place).
   * - r+7
     - 7
     - RN2.
   * - r+8
     - 8
     - DS (the free counts include the entries freed by the kill).
   * - r+9
     - 9
     - SL: first correct-path issue.
   * - r+11
     - 11
     - EX of the first correct-path instruction.

The first correct-path issue is in r+9, within the requirement of r+14; the
restart counters read 9 (registers chapter, "Misprediction restarts"). The
count assumes I-cache and ITLB hits and a target instruction that does not
straddle a block boundary (one more cycle if it does). The 5 cycles of margin
are not a budget for any stage: a change that lengthens this path is a
specification change. A redirect from IF2 (a direct jump whose target the BTB
did not provide, or a BTB hit on a non-transfer) restarts BP in the next cycle
and costs 3 fetch cycles.

Commit
~~~~~~

Commit retires up to ``decode_width`` completed instructions a cycle from the
ROB head, in order. It stops before an instruction that is not complete, before
an instruction with an exception (the trap is taken instead, with that
instruction's PC), after a serializing instruction (it is the last of its
cycle and a flush follows) and when an interrupt or debug entry is taken. Each
instruction of a pair retires as itself; when the pair reaches the ROB head
before it completes, its head retires one cycle before its tail, because the
tail completes one cycle later.

Issue ports
-----------

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Port
     - Unit
     - Instructions
   * - P0
     - ALU lane 0
     - Single-cycle ALU instructions; pairs with an ALU or branch tail; CSR
       instructions and ``sfence.vma`` (only when oldest in the ROB).
   * - P1
     - ALU lane 1
     - Single-cycle ALU instructions; pairs with an ALU or store tail.
   * - P2
     - Branch unit
     - Conditional branches, JAL, JALR that are not in a pair.
   * - P3
     - Multiply/divide
     - MUL, MULH, MULHSU, MULHU, MULW, DIV[U][W], REM[U][W].
   * - P4
     - Load
     - Loads.
   * - P5
     - Store
     - Stores (address and data together); LR, SC and AMOs (only when oldest
       in the ROB).

The port is bound at dispatch. A pair with a branch tail is bound to P0, a
pair with a store tail to P1. Other ALU entries (singles and pairs with an ALU
tail) alternate between P0 and P1 within a group, starting with the port that
had fewer waiting entries at the start of the cycle (P0 on a tie). Select never
offers an entry to two ports. ``FENCE``, ``FENCE.I``, ``ECALL``, ``EBREAK``,
``MRET``, ``SRET``, ``DRET`` and ``WFI`` take no IQ entry; they are performed
by the ROB and the CSR unit at commit.

Select applies these rules in every cycle t:

* a pending entry, an entry whose speculative load set contains a slot being
  replayed in t, and an ``at_head_only`` entry that is not the oldest in the
  ROB do not request;
* a port that was granted a pair in t-1 is not granted;
* P2 is not granted in t if a pair with a branch tail was granted on P0 in
  t-1 (the tail resolves in t+2 through the branch unit's resolution path,
  the cycle a P2 grant of t would use);
* P5 is not granted in t if a pair with a store tail was granted on P1 in t-1
  (the tail enters the store pipeline's translation and store-queue write
  stage in t+3, the cycle a P5 grant of t would use);
* P3 is not granted a divide while the divider is busy.

At most one branch resolution is therefore presented per cycle, either a P2
branch or a lane-0 branch tail.

Macro-op scheme
---------------

The scheme follows the macro-op scheduling dissertation, chapter "Macro-op
Scheduling" (sections "Policies to Group Instructions", "MOP Detection", "MOP
Formation", "Instruction Scheduling Logic for Macro-op Scheduling" and
"Pipeline Considerations"), with the choices below. Pairs are formed
dynamically from the executed code; nothing is grouped by the compiler, unlike
the operation packing of the VLIW/EPIC lecture (slides "VLIW: Very Long
Instruction Word" and "VLIW Compiler Responsibilities"). The motivation, the
cost of a wakeup/select loop that must close in one cycle, is the one of the
dissertation's chapter "Understanding the Effects of Pipelined Scheduling" and
of the lecture's slide "Superscalar Control Logic Scaling".

Candidates
~~~~~~~~~~

* Head: a single-cycle integer ALU instruction with a destination other than
  ``x0``: OP, OP-IMM, OP-32, OP-IMM-32, LUI, AUIPC and their RVC forms
  (including ``c.li``, ``c.mv``, ``c.addi``, ``c.addiw``, ``c.lui``,
  ``c.addi16sp``, ``c.addi4spn``, ``c.slli``, ``c.srli``, ``c.srai``,
  ``c.andi``, ``c.add``, ``c.sub``, ``c.xor``, ``c.or``, ``c.and``,
  ``c.addw``, ``c.subw``).
* Tail: a single-cycle ALU instruction that reads the head's destination; a
  store whose address base (rs1) is the head's destination (its data register
  may be any register, including the head's destination); a conditional
  branch that reads the head's destination in rs1 or rs2.
* Not candidates in the first release: loads as tails, multiply and divide,
  jumps, CSR and system instructions, LR/SC/AMOs. An instruction is in at most
  one pair: a tail is not also a head, and a head has one tail.

This is the candidate policy of the dissertation's section "Candidate
instruction types" restricted to pairs (section "MOP sizes": two-instruction
groups).

Detector
~~~~~~~~

The detector sits off the critical path after ID. It receives a copy of each
decoded group, keeps a window of the last 8 decoded instructions (the MOP
scope, dissertation section "MOP scope") and, for each head candidate in the
window, oldest first, looks for the nearest unclaimed tail candidate within
the next 7 that reads the head's destination before it is overwritten and that
no refusal rule refuses, and pairs them; other readers of the destination
before it count as consumers between head and tail. When there is none but an
unclaimed tail candidate exists, the head is refused for the first rule that
holds for the nearest one (decode chapter, "Pairing rule"). Refusal rules, in
the order in which a refusal is counted:

1. Cycle heuristic: the head has a consumer between head and tail and the
   tail also reads a value produced between them (dissertation section
   "Cycle conditions through register dependences").
2. A store and a later load both lie between head and tail (section "Cycle
   conditions through memory dependences").
3. A serializing instruction lies between: CSR access, ``fence``,
   ``fence.i``, ``sfence.vma``, AMO, LR, SC, ``ecall``, ``ebreak``, ``wfi``,
   ``mret``, ``sret``, ``dret``.
4. An indirect jump (JALR) lies between.
5. Two or more taken control transfers lie between (one taken indirect jump
   is already rule 4).
6. The head's pointer is marked harmful (see `Last-arriving-operand
   feedback`_).
7. FP pairs only (chapter "F and D in the core", section "FP pairs"): the
   pair's sources do not fit the IQ entry's three source fields. Fields 0
   and 1 hold the head's rs1 and rs2, field 2 the head's rs3 or the one
   register that the tail's operands other than the head's result name; the
   rule holds when the head is an R4 form (FMADD, FMSUB, FNMSUB, FNMADD) and
   the tail has such an operand, or when the tail's such operands name two or
   more different registers.

The detector writes forward pointers (section "MOP pointers") into the MPT:
for the head's fetch block, at the head's first parcel position, the pointer
{valid, offset (instructions from head to tail, 1 to 7), ctrl (one taken
direct transfer lies between)}. Offsets count instructions along the decoded
stream, which follows the predicted path, so a tail reached through a taken
transfer is counted along that path. One MPT write a cycle; a training result
that finds the write port busy is dropped. The detector is cleared by a flush
with ``fence.i`` so that no training from before the fence lands after the
invalidation. With grouping disabled it does not train.

MOP pointer table
~~~~~~~~~~~~~~~~~

``mpt_entries`` entries (256 and 32), ``mpt_ways``-way set-associative (2),
indexed and tagged by the fetch-block virtual address; one entry per fetch
block holds a pointer for each of the 8 parcel positions and a harmful bit per
position. Entry valid bits are flops, flash-cleared by ``fence.i`` and by
reset; the pointers are in a RAM behind the common RAM wrapper (no write mask:
a training write or a harmful mark rewrites the whole entry from the content
read with the block, which the detector keeps). The read is requested in IF0
and returned in IF1 (``wh_mpt_if``); a miss or disabled grouping returns
invalid pointers. The content is a hint: formation re-checks each pair, so a
stale or aliased pointer can lose a pair but never change a result or create
a pair the detector would refuse.

Formation and dependence conversion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In RN1 each valid pointer of a head is checked against the decoded
instructions (dissertation section "Locating MOP pairs"). A pair is formed when
all of these hold:

* ``mwhctl`` bit 0 (grouping) is set;
* the head is a head candidate, not already the tail of an older pair, and
  has no exception from fetch or decode;
* the instruction ``offset`` positions later is in the same rename group, or
  in the group that reaches RN1 in the next cycle, and is an unclaimed tail
  candidate without an exception from fetch or decode;
* the tail's link source resolves (after intra-group renaming) to the head's
  destination, that is, no instruction between writes the head's
  destination;
* the number of predicted-taken transfers between equals ``ctrl`` (0 or 1)
  and such a transfer is direct;
* refusal rules 1 to 5 of the detector hold for none of the instructions
  between (formation sees all of them: the head's group carries a summary of
  its instructions after the head to the next cycle when the tail is in the
  next group);
* for an FP pair, rule 7 of the detector does not hold (the pair's sources
  fit the IQ entry);
* for a tail in the next group, no other pair of the head's group is pending
  (the IQ holds at most one pending entry).

Dependence conversion (dissertation section "MOP dependence translation"):

* The pair takes one IQ entry with the head's physical destination as its
  only destination tag, the MOP tag. Head and tail keep their own physical
  registers, ROB entries, branch masks and LQ/SQ entries.
* The map table holds, per architectural register, the physical register and
  a wake tag. For the head's destination and the tail's destination the wake
  tag is the MOP tag; consumers of either wait on it. A source whose physical
  register is ready at RN2 needs no tag.
* The IQ entry has three source tag fields: the head's two sources and the
  tail's own source (the one that is not the link), which is enough for any
  pair. ``tail_link`` records which tail operand is the head's result.
* The pair's single broadcast marks both physical registers ready.

Pending pair across rename groups: when the tail is in the next group, the
head's entry is written in DS with its pending bit set and is completed by the
tail's group in the next cycle (``pend_tail_valid``). The decision is made in
RN1 of the tail's group, the cycle after the head's RN1:

* if in that cycle no group reaches RN1 (stall or empty buffer), the group
  there does not hold a valid tail at the pointed position, or a flush or
  redirect removes it, the tail is not converted and the head proceeds alone
  (``pend_release``);
* once the tail is converted, its consumers wait on the MOP tag, so the tail
  must reach the entry. Dispatch guarantees this: the head's group is
  dispatched only in a cycle in which the tail's group passes RN2 (free list
  and checkpoints do not stall it) and the ROB, IQ, LQ and SQ free counts
  cover both groups; the tail's group then dispatches in the next cycle. The
  wait cannot deadlock: RN2 and DS resources are freed by older instructions,
  none of which waits on the head's group. A converted tail is released only
  when a branch kill removes it (the entry becomes a single instruction, see
  `Recovery`_).

Scheduling rules
~~~~~~~~~~~~~~~~

The pair requests select when all three sources are ready and it is not
pending. It issues on the port bound at dispatch; the port is busy in the
following cycle; a branch tail holds the branch resolution path and a store
tail holds the store pipeline's translation and store-queue write stage in the
cycles given in `Issue ports`_ (dissertation section "Select logic"). For
wakeup the pair behaves as a single-cycle instruction (section "Wakeup
logic").

Sequencing and the waiting station
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The payload RAM holds both instructions of an entry (section "Dispatch stage
and sequencing instructions"). In RF the lane receives the head and the tail;
it executes the head in EX and holds the tail in its waiting station, with its
own source values read in RF; in the next cycle it executes the tail with the
head's result forwarded from the lane's own result register. A branch tail
sends its resolution on the branch resolution path; a store tail sends its
address and data to the store pipeline (``st_addr_computed``). Head and tail
complete to the ROB in consecutive cycles on the same lane.

Deadlock breaker
~~~~~~~~~~~~~~~~

A pair whose head is the oldest instruction in the ROB, whose head sources
are ready and whose tail's own source is not is split: the head issues alone,
writes its register and completes, and does not broadcast; the entry keeps the
tail as a single instruction whose link operand is now read from the register
file, and the tail's issue broadcasts the MOP tag, which marks both registers
ready. Because formation applies the cycle heuristic, no instruction between
head and tail consumes the head when the tail waits on an instruction between,
so withholding the head's broadcast delays no instruction the tail waits on.
This breaks every wait on commit order that the detector cannot see (an
uncached load or an AMO between head and tail that the tail depends on, a
load between them held by a partial-overlap stall). A pending entry is never
split: its tail is guaranteed to arrive (see above).

Recovery
~~~~~~~~

* A branch kill that removes the tail but not the head (the branch lies
  between them) turns the entry into a single instruction; the tail's
  consumers are younger than the branch and are removed too.
* A load replay that involves either instruction replays the whole pair: the
  head in RF or EX and the tail in the waiting station are squashed and the
  entry returns to waiting (dissertation section "Branch and load
  mis-speculation handling").
* Commit, exceptions, interrupts and debug entry see two instructions. A tail
  that faults (only a store tail can) traps with its own PC after the head
  has retired; an interrupt can be taken between the head's and the tail's
  retirement, after which the tail is refetched and executes as a single
  instruction.

Last-arriving-operand feedback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a pair issues and the tail's own source became ready in a later cycle
than both head sources, the scheduler reports the head's FTQ index and offset
on ``wh_mop_feedback_if`` (dissertation sections "The effects of last-arriving
operands" and "Filtering harmful grouping"). The detector reads the block
address from the FTQ, clears that pointer in the MPT and sets the position's
harmful bit; the detector then refuses that head (rule 6) until the MPT entry
is replaced or invalidated. Reports are best effort: one a cycle, a report the
detector cannot take is dropped.

Grouping enable
~~~~~~~~~~~~~~~

``mwhctl`` bit 0 (reset 1) enables grouping. When it is 0 the MPT returns no
pointer, formation forms no pair and the detector does not train. The bit is
written by a CSR instruction, which is serializing, so the change applies from
the next instruction on; entries already in the IQ are gone with the flush.
The same program run with the bit set and clear gives the A/B measurement of
the first target through the counters.

Load speculation and replay
---------------------------

Consumers of a load are woken in S+2 assuming an L1 hit. The speculative load
set (``ld_spec_t``, one bit per speculative load slot; 4 slots, slot = grant
cycle mod 4) identifies the in-flight loads an instruction depends on:

* every broadcast carries the producer's set; a load's own broadcast adds its
  slot;
* every IQ source keeps the set of the broadcast that readied it; the entry's
  set is the union over its sources; an issued instruction carries its
  entry's set through RF, EX and the waiting station;
* the ready state read at rename keeps the set of the broadcast that set it,
  so a consumer renamed during the window inherits it.

In S+4 the LSU decides the load's resolution and reports it (``ld_resolve``)
from a register in S+5 (the hit comes late in S+4 from the D-cache's tag
compare; the receivers in the scheduler and execute do not fit the rest of
that cycle at 400 MHz):

* Hit: the slot's bit is cleared in every set (IQ sources, ready state,
  instructions in flight). The slot is reused by the load granted in S+4 at
  the earliest, whose broadcast (which adds the slot only then) is in S+6.
* Replay (L1 miss, including an MSHR-full refusal and a load to the I/O
  region; bank conflict, including the loss of the load pipeline slot to a
  page walker or a load-queue re-execution; DTLB miss; forwarding failure):
  every instruction carrying the slot's bit is squashed: those granted in
  S+5, in RF, in EX and in waiting stations do not write, broadcast or
  complete; IQ sources whose set holds the bit clear their ready bit; the
  ready state of the registers such broadcasts set is cleared; the entries
  return to waiting. The load itself leaves the IQ and is completed by the
  LSU from the load queue.

An IQ entry is freed when it issues with an empty set, or when every slot in
its set has resolved as a hit; it is therefore held at most until S+5 of the
loads it depends on. A load that replayed waits in the load queue: for the
refill of its MSHR, for the walk, for the store it could not forward from to
drain, for a free MSHR, or one cycle after a bank conflict; it then re-executes
through the load pipeline from S+3 and is woken non-speculatively by
``lsu_wakeup``, in the cycle of its register write (the cycle after its
result). Re-executions and
page-walker reads use S+3 slots with no newly issued load; one that has waited
4 cycles takes the slot, and the newly issued load in it replays with cause
bank conflict. A load that faults writes zero, resolves as a hit and carries
the exception to the ROB; the instructions that consumed the zero are younger
and are flushed when it traps.

Ordering, flow control, flush, replay and errors
-------------------------------------------------

Program order
~~~~~~~~~~~~~

The FTQ, instruction buffer, rename pipeline, ROB, LQ and SQ are allocated in
program order. Age is the ROB index with a wrap bit (``rob_ptr_t``); the IQ
keeps age in its age matrix, allocation slot 0 being the oldest of a cycle;
LQ and SQ indices with wrap bits give age within the queues, and each LQ entry
records the SQ tail at its allocation (the stores older than it).

Memory ordering
~~~~~~~~~~~~~~~

The core is the only agent its caches are coherent with; memory shared with
other bus masters must be placed in the I/O region. The RVWMO model is met as
follows:

* Stores write the D-cache only after commit, from the store queue, in order
  (``wh_dcache_st_if``).
* A load forwards from the youngest older store that overlaps it if that store
  covers all its bytes and has its data; a partial overlap waits until that
  store has drained (forwarding failure); a store with an unknown address is
  passed unless the store-set predictor names it.
* Ordering violation: when a store writes its address into the SQ (its S+3),
  the LQ is searched for younger loads that overlap and already produced data;
  the oldest is marked. When the marked load reaches commit, it and everything
  younger are flushed and refetched, and the store-set predictor is trained
  (the load's and the store's SSIT entries get one store set). Load-load
  reordering needs no check: no other agent writes cacheable memory.
* Store sets: at dispatch a load reads the SSIT and the LFST; if a store of its
  set is in flight, the load is held (the LSU gives the scheduler the held
  load-queue entries, and the scheduler does not select them) until that
  store has executed. A store updates the LFST with its SQ index. Disabled by
  ``mwhctl`` bit 2; the SSIT valid bits are cleared every 65,536 cycles.
* I/O region: loads and stores are performed only when the instruction is the
  oldest in the ROB, one at a time, as single AXI beats. An uncached store is
  performed before it retires and waits for its write response, so its error
  is precise.
* ``fence`` (any predecessor and successor sets, also ``fence.tso``) waits at
  the ROB head until the SQ has drained, then retires and flushes.
* LR, SC and AMOs execute at the ROB head after the SQ has drained, as one
  atomic access in the D-cache; the aq and rl bits are met by that order. LR
  reserves its 64-byte line; the reservation is cleared by any SC, by trap
  entry (exception, interrupt, debug entry) and by the eviction of the line.
  SC writes and returns 0 only with a valid reservation for its line, else it
  returns 1 and writes nothing. Because nothing else writes cacheable memory
  and the line is evicted only by the hart's own accesses, a constrained LR/SC
  loop succeeds.
* ``fence.i`` waits at the ROB head until the SQ has drained, then the D-cache
  writes back every dirty line (lines stay valid and clean) and receives
  every write response, then the I-cache and the MPT are invalidated and the
  pipeline is flushed; fetch restarts after the I-cache reports the
  invalidation done.
* ``sfence.vma`` waits at the ROB head until the SQ has drained (so walks see
  earlier page-table stores), then invalidates the TLBs (see `MMU`_).

Flow control
~~~~~~~~~~~~

* Between in-order stages: valid/ready. A block moves from BP into the FTQ
  when the FTQ has room; IF0 requests only when the instruction buffer will
  have room for the block; ID takes a group from the IB when rename is ready;
  RN1, RN2 and DS move as one pipeline and a stall in DS or RN2 holds the
  stages behind it.
* Dispatch credits: the ROB, IQ, LQ and SQ publish free counts every cycle
  (``free_count``, ``lq_free_count``, ``sq_free_count``); an entry freed in
  cycle c is counted from c+1. A group is dispatched whole, or not at all, when
  every count covers it (plus the pending-pair rule above); otherwise DS
  stalls and the stall is counted against the first short resource in the
  order ROB, IQ, LQ, SQ. RN2 stalls when the free list holds fewer registers
  than the group's destinations or no checkpoint is free for a branch.
* After issue nothing stalls: every execution pipeline has a fixed latency,
  the divider is reserved at select, the store pipeline writes an SQ entry
  allocated at dispatch, and a load that cannot complete replays.
  Completions to the ROB have no back-pressure.
* Towards memory: the store drain, the D-cache and I-cache requests to the
  bus interface and the bridge use valid/ready; bus responses have no ready at
  the requester, which reserved a line buffer before asking. The AXI ID pools
  and the dispatch counts are credit counters (``wh_credit_counter``).

Branch-mask kill
~~~~~~~~~~~~~~~~

Each conditional branch and JALR takes a checkpoint in RN2 (map table,
free-list head, RAS and history state in its FTQ entry); every instruction
carries the mask of its older unresolved checkpoints. A correct resolution
clears its bit in every mask in r+1. A mispredict (cycle r) is applied in r+1
in every structure at once:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Structure
     - On kill of checkpoint k in r+1
   * - Front end (IF0..IF2, IB), ID, RN1, RN2, DS
     - Everything is discarded (all of it is younger than a branch in EX).
   * - FTQ, BPU
     - Entries after the branch's entry are dropped; history and RAS top are
       restored from the branch's entry and updated with the correct outcome;
       BP restarts at the correct target.
   * - Map table, free list, checkpoints
     - Map table and free-list head restored from checkpoint k; k and the
       younger checkpoints freed.
   * - IQ
     - Entries with bit k removed; a pending head whose tail was killed, or a
       pair whose tail has bit k and head does not, becomes a single
       instruction.
   * - Instructions in RF, EX, waiting stations, multiplier, divider, load
       and store pipelines
     - Those with bit k are squashed; the divider aborts a killed operation.
   * - ROB
     - Tail set to the entry after the branch.
   * - LQ, SQ
     - Entries with bit k removed (tails restored); committed stores are
       never affected.
   * - LFST
     - Entries that point at removed stores are invalidated.
   * - MSHRs, page walkers
     - Refills and walks continue; load waiters with bit k are removed; a walk
       may install its translation (A bit updates may be speculative).

Flush at commit
~~~~~~~~~~~~~~~

Exceptions, interrupts, debug entry, ordering violations and serializing
instructions flush at commit (``wh_flush_if``, valid in the cycle after the
commit cycle c): every instruction in flight is dropped in every unit, the map
table is restored from the committed map, the free-list head from its
committed copy, all checkpoints and mask bits are freed, history and RAS top
are restored from their committed copies, and fetch restarts at the flush PC
(trap vector, refetch PC, ``xepc``, ``dpc`` or the debug halt address) with BP
in c+1, on the same stage count as a misprediction. Committed stores in the SQ
keep draining; MSHR refills, write-backs, walks (including an A/D update in
progress) and an accepted D-cache request run to completion and their results
are discarded where no longer needed. An interrupt or debug entry is not taken
while the ROB head is an instruction that has started an access with side
effects (uncached access, AMO, SC, CSR write); that instruction retires first.

Replay
~~~~~~

Replay concerns only load-hit speculation (see `Load speculation and
replay`_); no other instruction is re-issued except by a flush. Branch kills and
flushes remove instructions; replays return them to the IQ.

Errors
~~~~~~

Bus errors (``RRESP`` or ``BRESP`` = SLVERR or DECERR) become exceptions on
the instruction that needed the access where that instruction still exists,
and are recorded in ``mwhbuserr`` with the local interrupt 16 otherwise:

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Access
     - Report
     - Precise
   * - I-cache refill, uncached fetch
     - Instruction access fault on the first instruction that needs the
       block; the line is not allocated
     - yes
   * - I-cache next-line prefetch
     - None; the line is discarded (a later demand fetch retries)
     - not applicable
   * - Load refill, LR/AMO line refill
     - Load access fault (loads, LR) or store/AMO access fault (SC, AMO) on
       every instruction waiting on the MSHR; the line is not allocated
     - yes
   * - Page-walk PTE read
     - Access fault of the access that needed the walk (instruction, load,
       store/AMO)
     - yes
   * - Uncached load / uncached store
     - Load access fault / store/AMO access fault (the store waits for
       ``BRESP`` before it retires)
     - yes
   * - Refill for committed stores (store drain miss)
     - ``mwhbuserr`` (cause refill), interrupt 16; the stores' bytes are lost
     - no
   * - Write-back of a dirty line
     - ``mwhbuserr`` (cause write-back), interrupt 16
     - no

Other exceptions come from fetch (instruction page fault, access fault for an
address beyond the physical address space), decode (illegal instruction,
``ecall``, ``ebreak``), address generation (misaligned load, store or AMO:
the core does not perform misaligned accesses) and translation (page faults,
access faults). Exceptions are recorded in the ROB entry and taken when the
instruction reaches commit, in program order, so they are precise.

Memory system
-------------

* D-cache: 8 banks of 8-byte words; word w of way v of a set is in bank
  (w + v) mod 8, so a load reads its word in all ways in one cycle and a
  refill writes a whole line in one cycle. One load-pipeline access (S+3) and
  one store-drain access a cycle; a write that takes a bank that the load
  needs in that cycle is a bank conflict and replays the load. Stores are
  merged by read-modify-write in the drain path (the RAMs have no write mask).
  Tags and data are in RAMs behind the common wrappers; valid and dirty bits
  are flops.
* MSHRs: each holds a line buffer and a list of waiting loads; a later miss to
  the same line merges (loads wait on it, committed stores merge their bytes
  into the line buffer). A refill writes the line into the array, then
  notifies the waiting loads (``refill_valid``). Dirty victims go to the
  write-back buffer; a miss to a line held in the write-back buffer waits for
  that line's write response before it is requested.
* Streaming: by Little's law (the VLIW/EPIC lecture, slide "Little's Law"),
  4 bytes a cycle with 8 MSHRs of 64 bytes needs a miss round trip under 128
  core cycles; with the 100-cycle test memory the core, bridge and bus must
  add less than 28 cycles per miss. The memory latency is counted in core
  cycles from the read-address handshake to the first data beat.
* I-cache: 4 ways read in parallel in IF0; one demand refill and one next-line
  prefetch (issued on a demand miss for the following line when it is not
  present; ``mwhctl`` bit 3) outstanding; a refill writes a whole line; a hit
  on the prefetch buffer moves the line into the array.

MMU
---

The ITLB and DTLB are looked up in IF0 and S+3 (``wh_tlb_if``) and answer in
the next cycle; each entry holds VPN, ASID, global bit, page size (4 KiB,
2 MiB, 1 GiB), PPN, permissions and A/D bits. A miss in both L1 TLB and L2 TLB
starts a walk (a second miss to the same page merges into it). Walkers read
PTEs through the D-cache load pipeline (``wh_ptw_if``). A bit: the walker sets
it during the walk, also for a speculative access. D bit: a store whose
translation has D = 0 waits until it is the oldest instruction in the ROB;
then the walker walks again and sets A and D. The update is a conditional
atomic operation in the D-cache: it writes the PTE with the bits set only if
the PTE still holds the value the walker read, and returns the current value;
on a mismatch the walker restarts. ``sfence.vma`` removes the entries it names
from all TLBs (the L2 TLB may remove more, which is permitted) and marks the
walks under way so that they do not install their result. PTE and permission
checks follow the privileged architecture's section "Virtual Address
Translation Process", with MPRV, SUM and MXR. PTE bits 63:54 (reserved, PBMT
and N are not implemented) set cause a page fault; a leaf PPN beyond the
physical address width causes an access fault.

Clocks and resets
-----------------

* Two clock domains: ``core_clk`` (400 MHz) for every unit and the core side
  of the bridge; ``sys_clk`` (250 MHz) for the AXI port, the system side of the
  bridge and the source side of the ``mtime`` crossing. The clocks are
  unrelated.
* Each domain has its own reset input (``core_rst_n``, ``sys_rst_n``),
  asserted asynchronously by the SoC and released synchronously through
  ``wh_reset_sync`` (2 stages) in its domain. All other flops use the
  synchronized reset synchronously. ``test_en`` bypasses the reset
  synchronizers and opens the clock gates.
* Crossings, all through common cells:

  .. list-table::
     :header-rows: 1
     :widths: 34 22 44

     * - Signal
       - Direction
       - Cell
     * - AXI AW, W, AR
       - core to sys
       - ``wh_fifo_async``, 8 entries, 2-stage synchronizers
     * - AXI B, R
       - sys to core
       - ``wh_fifo_async``, 8 entries, 2-stage synchronizers
     * - ``mtime``
       - sys to core
       - ``wh_sync_handshake`` (64 bits)
     * - system-side reset released
       - sys to core
       - ``wh_sync_2ff``
     * - ``irq_m_ext``, ``irq_s_ext``, ``irq_m_timer``, ``irq_m_soft``,
         ``debug_req``
       - asynchronous to core
       - ``wh_sync_2ff`` (2 stages)

* ``boot_addr`` and ``hart_id`` are static while ``core_rst_n`` is released
  and need no synchronizer.
* Units may gate their clocks with ``wh_clock_gate`` when idle (for example the
  front end while WFI waits); a gated unit keeps its state.

Privilege, interrupts and debug
-------------------------------

M, S and U modes with ``medeleg``/``mideleg`` delegation and the ``mstatus``
fields MPRV, SUM, MXR, TVM, TW and TSR; direct and vectored trap vectors; WFI;
the four interrupt inputs and the bus-error interrupt; ``time`` from the
``mtime`` input. Debug mode follows the execution-based scheme of the RISC-V
debug specification: halt request, ``ebreak`` into debug mode by the dcsr
fields, single step, ``dpc``, ``dcsr``, ``dret``, the halt and exception
addresses, and the ``debug_mode`` and ``debug_halted`` outputs. The registers
chapter defines every CSR; the integration chapter defines the inputs.
