Interfaces
==========

Every boundary between two units is a SystemVerilog interface in ``rtl/if`` with
one modport per side. The records they carry (micro-ops, queue entries, branch,
completion and wakeup records, performance events) are defined once in
``rtl/pkg/wh_core_pkg.sv``; ISA encodings and architectural CSR records are in
``rtl/pkg/wh_isa_pkg.sv``. Index types are sized for the largest configuration
(``wh_cfg_pkg::MAX_*``), so the interfaces are the same in both configurations
except for the slot count of the width-parameterized ones
(``WIDTH = CFG.decode_width``).

All interfaces are in the core clock domain except ``wh_axi_if`` on the system
side of the asynchronous bridge. Signals are registered at the producing unit's
output unless a section says that a response is combinational.

Each section below gives the boundary, the modports, the signals, the handshake
and timing, and what happens on a flush, a branch kill and an error. Signal
names are those of the interface file; the file's header repeats the handshake
rules.

Common rules
------------

* **Flush.** ``wh_flush_if.valid`` (from commit) removes every uncommitted
  instruction from every unit in the cycle it is seen. Requests in flight on an
  interface are dropped by the receiver unless the section says otherwise
  (accepted memory transactions always complete; their results are discarded).
* **Branch kill.** ``wh_branch_if.kill`` removes, in the cycle it is seen, every
  instruction whose ``br_mask`` has bit ``kill.br_tag`` set. A correct
  resolution clears bit ``br_tag`` of every mask.
* **Slots.** On width-parameterized interfaces slot 0 is the oldest; slot ``i``
  is valid only if slot ``i-1`` is.
* **No retraction.** A valid/ready sender keeps ``valid`` and its payload until
  the beat is taken.

Front end
---------

``wh_icache_if`` (fetch unit to L1 instruction cache)
  Modports ``fetch`` and ``icache``.

  ==============================  ======  ==========================================
  signal                          from    meaning
  ==============================  ======  ==========================================
  ``req_valid``, ``req_vaddr``    fetch   IF0 request for the 16-byte block
  ``req_ready``                   icache  the cache accepts a request this cycle
  ``req_kill``                    fetch   IF1: discard the response of the request
  ``resp_valid``, ``resp_data``   icache  IF1: the block
  ``resp_miss``                   icache  IF1: line absent, refill started
  ``resp_exc_valid/_code``        icache  IF1: translation or bus fault of the block
  ``retry``                       icache  one cycle: a refill finished, request again
  ``perf_miss/_prefetch``         icache  event pulses for the front end's record
  ==============================  ======  ==========================================

  Timing: a request in IF0 is answered in IF1, the next cycle. On a redirect the
  fetch unit raises ``req_kill``; a refill already started completes and is
  installed. An AXI error on a refill installs nothing; the block's
  instructions get an instruction access fault.

``wh_fetch_if`` (instruction buffer, IF2, to decode, ID)
  Modports ``frontend`` and ``decode``; ``WIDTH`` slots of ``fetch_slot_t``
  (instruction bits, ``is_rvc``, ``pc``, FTQ index and parcel offset, predicted
  taken, fetch exception, MOP pointer). ``ready`` from decode takes all valid
  slots (all or nothing) and does not depend on ``valid``. Flush and kill: the
  buffer empties in the cycle of the flush or kill; decode drops its stage.

``wh_mpt_if`` (front end to the MOP pointer table in decode)
  Modports ``frontend`` and ``mpt``. ``rd_valid`` and ``rd_vaddr`` in IF0, one
  ``mop_ptr_t`` per parcel position in ``rd_ptr`` in IF1 (all invalid on a miss
  or with grouping disabled). The pointers are hints; no error case.

``wh_ftq_read_if`` (FTQ PC read ports)
  Modports ``reader`` and ``ftq``, parameter ``N`` ports. Combinational: for
  ``rd_idx[i]`` the FTQ gives the block's start address ``rd_block_pc[i]`` and
  the predicted next block address ``rd_next_pc[i]``. The FTQ keeps an entry
  until ``wh_commit_if.ftq_release`` passes it, so any in-flight instruction can
  read its own entry. Three instances: execute (``N = 3``: lanes 0 and 1 and the
  branch unit), commit (``N = WIDTH``) and the MOP detector (``N = 1``).

``wh_mop_feedback_if`` (scheduler to decode)
  Modports ``issue`` and ``decode``. ``valid`` for one cycle with the FTQ index
  and offset of a pair's head when the tail's own source was the last to become
  ready. Best effort; the detector may drop a report.

Decode, rename and dispatch
---------------------------

``wh_decode_if`` (decode, ID, to rename, RN1)
  Modports ``decode`` and ``rename``; ``WIDTH`` slots of ``dec_uop_t``. Same
  transfer rule as ``wh_fetch_if``. ``ready`` is low when rename or dispatch
  stalls (a full ROB, IQ, LQ, SQ, no free register or checkpoint).

``wh_rob_alloc_if`` (dispatch, DS, to the ROB)
  Modports ``dispatch`` and ``rob``. The ROB publishes ``tail`` (with wrap bit)
  and ``free_count`` every cycle; rename assigns consecutive indices from
  ``tail`` in RN2, and dispatch writes ``entry[i]`` (``rob_entry_t``) for its
  valid slots in DS, never more than ``free_count``. After a kill or flush the
  published ``tail`` of the next cycle is the recovered one.

``wh_iq_alloc_if`` (dispatch to the issue queue)
  Modports ``dispatch`` and ``iq``. ``entry[i]`` (``iq_entry_t``) for each valid
  slot, at most ``free_count``. A pair is one entry. An entry with ``pending``
  set is a pair's head whose tail is in the next rename group; the IQ holds at
  most one. In the next cycle dispatch sends ``pend_tail_valid`` with
  ``pend_tail`` (the tail's source and payload) or ``pend_release`` (the head
  proceeds alone). A pending entry is not selected until then. A kill or flush
  that removes the head also cancels the pending state.

``wh_lsq_alloc_if`` (dispatch to the load-store unit)
  Modports ``dispatch`` and ``lsu``. The LSU publishes ``lq_tail``,
  ``sq_tail`` and the free counts; rename assigns indices in RN2, dispatch
  writes ``entry[i]`` (``lsq_alloc_t``) in DS for loads, stores and AMOs.

Scheduler and execute
---------------------

``wh_issue_if`` (scheduler to execute, RF stage)
  Modports ``iq`` and ``exe``. One slot per issue port (``NUM_PORTS = 6``:
  ``PORT_ALU0``, ``PORT_ALU1``, ``PORT_BRU``, ``PORT_MDU``, ``PORT_LOAD``,
  ``PORT_STORE``): ``valid[p]``, ``uop[p]`` (``exe_uop_t``), ``ld_spec[p]`` (the
  unresolved loads the instruction was woken by). ALU lanes also carry
  ``is_pair``, ``tail`` and ``tail_link``: the lane executes the head, holds the
  tail in its waiting station and executes it the next cycle. ``ld_slot`` is the
  speculation slot of the load on ``PORT_LOAD``. ``div_ready`` from execute is
  low while the divider is busy. Timing: an entry granted in SL (cycle t) is on
  this interface in cycle t+1. Kill, flush and load replay: execute drops the
  affected instructions in every stage; the scheduler does not resend them,
  except squashed ones, which it reissues from the queue.

``wh_wakeup_if`` (variable-latency wakeups and load resolution)
  Modports ``exe``, ``lsu`` and ``iq``. ``div_wakeup`` (divider) broadcasts a
  tag one cycle before the value is on the bypass network, ``lsu_wakeup``
  (loads that missed, replayed or were not woken speculatively, LR, SC, AMOs,
  uncached loads) from a register in the cycle the value is in execute's
  ``R_LOAD``.
  ``ld_resolve`` reports at S+5 of each speculatively woken load, from a
  register of the LSU, whether it hit in S+4; on ``replay`` the scheduler
  returns the instructions of that load's shadow to waiting and execute
  squashes them (in RF and in the first EX stage); on a hit the slot bit is
  cleared everywhere.

``wh_complete_if`` (execute and LSU to the ROB, WB stage)
  Modports ``exe``, ``lsu`` and ``rob``. Seven ``complete_t`` sources:
  ``alu0``, ``alu1``, ``bru``, ``mdu`` from execute; ``load``, ``store`` and
  ``lsu_head`` from the LSU. Each carries the ROB index, an exception with its
  code and ``tval``, the ordering-violation mark of a load and the I/O mark.
  Killed or squashed instructions never complete.

``wh_branch_if`` (execute to every unit with speculative state)
  Modports ``exe`` and ``sink``. ``resolve[0]`` (branch unit) and ``resolve[1]``
  (a branch tail in lane 0) carry ``br_resolve_t`` in EX (cycle r); the
  scheduler's slot rule makes at most one valid a cycle. ``kill`` and
  ``kill_resolve`` are valid in r+1 for the oldest mispredict: queues remove by
  mask, rename restores the checkpoint, the ROB moves its tail after
  ``kill.rob_idx`` and the front end redirects and repairs its history and
  return stack from the FTQ entry.

``wh_csr_access_if`` (lane 0 to the CSR unit)
  Modports ``exe`` and ``csr``. A ``FU_CSR`` instruction executes only as the
  oldest ROB entry. In EX lane 0 sends the operation, address, operand and the
  write flag (and the SFENCE.VMA operands); in the next cycle the CSR unit
  answers ``resp_rdata`` or ``resp_illegal``. A legal write takes effect with
  the response; an illegal access changes nothing. A legal SFENCE.VMA is
  answered once the MMU has finished its invalidation (``wh_sfence_if`` busy
  low), two or more cycles after the request; lane 0 holds its CSR wait until
  then (the younger instructions it drops meanwhile are flushed when the
  serializing instruction retires). The instruction is serializing.

Load-store unit and caches
--------------------------

``wh_lsu_issue_if`` (execute to the LSU, and load results back)
  Modports ``exe`` and ``lsu``. Load issue at S+2 (``ld_valid``, ``ld_uop``,
  base value, speculation set and slot), store issue (``st_valid``, base and
  data, or the address computed by lane 1 with ``st_addr_computed``), and the
  load result ``ld_wb`` at S+4 for the register file and the bypass.

``wh_tlb_if`` (I-cache to the ITLB, LSU to the DTLB)
  Modports ``requester`` and ``mmu``. Request in cycle c (``req_valid``,
  ``req_vaddr``, ``req_access`` of type ``tlb_access_e``), response in c+1
  without handshake: ``resp_paddr``, ``resp_io`` (I/O region),
  ``resp_exc_valid/_code`` (access or page fault) or ``resp_miss`` (walk
  started; ``walk_done`` pulses when a walk ends and the requester retries)
  or ``resp_dirty_wait``. ``req_kill`` drops a pending walk request.
  ``req_nonspec`` marks a store that can no longer be squashed (the LSU sets
  it for a store at the ROB head); only its walk may set D. A permitted store
  without it to a page whose D bit is clear gets ``resp_dirty_wait`` (no walk
  for D, no fault) and is translated again once it is the ROB head.

``wh_dcache_ld_if`` (LSU load pipeline to the D-cache)
  Modports ``lsu`` and ``dcache``. S+3: ``req_valid``, virtual address and
  size; S+4: ``s4_paddr`` and ``s4_kill`` from the LSU, and in the same cycle
  ``resp_hit`` with ``resp_data``, ``resp_miss`` with the MSHR index,
  ``resp_replay`` with ``resp_cause`` (bank conflict, MSHR full) or
  ``resp_err``. ``refill_valid`` and ``refill_mshr`` pulse when an MSHR's line
  is in the array.

``wh_dcache_st_if`` (store-queue drain to the D-cache)
  Modports ``lsu`` and ``dcache``. One committed store a cycle in program order
  (``req_valid``/``req_ready``, doubleword address, data, byte mask); ``done``
  pulses in request order when the store is in the array or an MSHR. Stores are
  committed: flushes do not affect this interface.

``wh_dcache_head_if`` (head-only accesses)
  Modports ``lsu`` and ``dcache``. AMOs, LR, SC and uncached I/O accesses, one
  at a time: request, then ``resp_valid`` with the data or ``resp_err`` (bus
  error, reported as the instruction's access fault). An SC answers 0 when it
  wrote and 1 when it failed in the cache (its line was evicted since the LR).
  ``evict_valid`` pulses with ``evict_line`` when a valid line leaves the
  cache; the LSU clears a reservation of that line. An LR hit keeps its line
  in the cache for ``RESV_HOLD_CYCLES`` (128) cycles (D-cache chapter,
  "Reservation").

``wh_ptw_if`` (page walkers to the D-cache)
  Modports ``walker`` and ``dcache``. PTE reads and the compare-and-set of the
  A/D update (``req_cas``: the doubleword is written with ``req_new_data``
  only if it still equals ``req_cmp_data``; the old value is returned either
  way; ``resp_retry``: the compare matched at memory but another bus master
  defeated the exclusive write, nothing was written), answered in order per
  walker; accepted requests are never dropped.

``wh_mem_if`` (a cache to the bus interface unit)
  Modports ``requester`` and ``biu``; parameter ``ID_BITS``. Read requests
  (line or single beat, with size and requester id) and beat responses with
  ``rd_resp_err``; write requests and data (line or one beat with strobes) and
  write responses with ``wr_resp_err``. ``rd_req_excl`` and ``wr_req_excl``
  make a single request an AXI exclusive access (the bus interface gives the
  exclusive write the AXI ID of the requester's last exclusive read);
  ``rd_resp_exokay`` and ``wr_resp_exokay`` report EXOKAY. Responses of
  different ids may interleave. The requester reserves its buffer before it
  asks, so read beats have no ready.

``wh_axi_if`` (bus interface unit, bridge and top-level ports)
  Modports ``master`` and ``slave``; the five AXI4 channels, 128-bit data,
  4-bit IDs, 40-bit addresses, with the protocol's handshakes. SLVERR and DECERR
  become the access faults of the instructions that needed the data; a
  write-back error is recorded in ``mwhbuserr`` (registers chapter).

Commit, traps and status
------------------------

``wh_commit_if`` (ROB to rename, LSU, FTQ and scheduler)
  Modports ``rob``, ``lsu`` and ``sink``. ``slot[i]`` (``commit_slot_t``) for
  each retiring instruction; ``ftq_release`` with the oldest FTQ index still
  needed; ``head`` and ``head_valid`` (the oldest ROB entry); ``sq_empty`` from
  the LSU for FENCE.

``wh_flush_if`` (flush from commit)
  Modports ``rob``, ``icache``, ``dcache`` and ``sink``. ``valid`` with
  ``kind`` (``flush_kind_e``) and the restart ``pc``. For FENCE.I the ROB first
  requests a D-cache clean (``dcache_clean_req`` until ``dcache_clean_done``),
  then raises ``fence_i`` with the flush; the I-cache and the MOP pointer table
  are invalidated and fetch waits for ``icache_inval_done``.

``wh_trap_if`` (ROB to the trap and CSR unit)
  Modports ``rob`` and ``csr``. Every cycle the CSR unit gives the pending
  interrupt (already filtered), the debug request and step state, the WFI
  wake-up and the privilege. At commit the ROB raises at most one of
  ``trap_valid`` (exception or interrupt with cause, tval and epc),
  ``xret_valid`` or ``debug_entry``, after the instructions retired in that
  cycle; the CSR unit updates its state and returns ``target_pc`` and
  ``target_priv`` in the same cycle. ``retire_count`` feeds ``minstret``.

``wh_csr_status_if`` (CSR unit to every unit)
  Modports ``csr`` and ``sink``. Privilege, the MPRV-effective data privilege,
  SUM, MXR, ``satp`` and the feature enables of ``mwhctl``, from registers
  (debug mode's effect on the data privilege is already in the MPRV-effective
  privilege). Changes follow serializing instructions only.

``wh_sfence_if`` (CSR unit to the MMU)
  Modports ``csr`` and ``mmu``. SFENCE.VMA with optional address and ASID;
  ``busy`` until the TLBs are invalidated and walks under way are marked not to
  install.

``wh_pmu_csr_if`` (CSR unit to the performance monitor)
  Modports ``csr`` and ``pmu``. Combinational read decode (``rd_hit``,
  ``rd_data``) and a write port for the counter CSRs.

``wh_perf_if`` (every unit to the performance monitor)
  One ``perf_<unit>_t`` record per producing unit, each driven by that unit
  through its own modport (``<unit>_src``); the monitor registers them before
  counting.

``wh_trace_if`` (ROB to the top-level trace ports)
  Modports ``rob`` and ``sink``, ``WIDTH`` slots; the fields of the commit
  trace listed in the integration chapter.

State of this chapter
---------------------

Written from the interface files of ``rtl/if`` as they stand. Units add fields
to an interface only additively; each unit chapter names the signals it uses.

