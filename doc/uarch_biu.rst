Bus interface unit and asynchronous bridge
==========================================

The bus interface unit (``rtl/biu/wh_biu.sv``) joins the two cache memory ports
(``wh_mem_if``: the I-cache and the D-cache) onto one AXI4 master in the core
clock domain. The asynchronous bridge (``rtl/biu/wh_axi_async_bridge.sv``)
carries the five AXI channels to the system clock. The AXI usage (IDs, bursts,
attributes, errors) is specified in the integration chapter, section "AXI4
usage"; this chapter describes how the two modules implement it.

Bus interface unit
------------------

Read path
~~~~~~~~~

* **Arbitration.** A round-robin arbiter (``wh_arb_rr``) chooses between the
  I-cache and D-cache read requests. A request is accepted
  (``rd_req_ready``) in a cycle where it is granted, a read ID is free, the AR
  output register is free or drains in that cycle, and ``sys_ready`` is high
  (the system side of the bridge is out of reset).
* **IDs.** The lowest free ID of the read pool (IDs 0 to 7, ``wh_prio_enc``
  over a busy mask) is taken when the request is accepted. The owner table
  records the requester and the requester's id per AXI ID.
* **AR register.** The accepted request is registered and presented on AR in
  the next cycle: line requests as ``ARLEN`` 3, ``ARSIZE`` 4, ``ARBURST``
  WRAP at the 16-byte aligned requested address (the requester's critical
  beat), ``ARCACHE`` 1111; single requests as ``ARLEN`` 0, ``ARBURST`` INCR
  with the requester's size at its address, ``ARCACHE`` 0000. ``ARPROT`` is
  {I-cache, 0, ``rd_req_priv``}; ``ARLOCK`` is the request's ``rd_req_excl``
  (only the D-cache's single-beat compare-and-set read sets it), and the ID of
  an exclusive read is recorded for its exclusive write. The register holds
  its content until ``ARREADY``.
* **R routing.** ``RREADY`` is always high (the bridge FIFO provides the
  back-pressure towards the slave). Each beat is routed by ``RID`` to the owner
  and registered: the requester sees it one cycle later with its own id, in
  the order the slave sent it (for a line: the wrapping order). A per-ID error
  bit makes ``rd_resp_err`` sticky over the remaining beats of a transaction
  once one beat had SLVERR or DECERR, so the last beat carries the status of
  the whole transaction; ``rd_resp_exokay`` is set when the beat's ``RRESP``
  is EXOKAY. The ID is freed with ``RLAST``.
* **Burst checks.** Per read ID the unit keeps the burst length (line or
  single), the count of beats received, whether its AR has been transferred
  at the port and a drain bit. A beat is a violation when its ID is not
  outstanding (cause 2), when it has ``RLAST`` before the burst's last beat
  (cause 3) or when the burst's last beat has no ``RLAST`` (cause 4); section
  `Protocol violations of the slave`_ gives what each does.

Write path
~~~~~~~~~~

* **Arbitration and IDs** as for reads, with the write pool (IDs 0 to 7), and
  one more condition: a free entry in the W-order FIFO.
* **AW register** as for AR, always ``AWBURST`` INCR at the line address for
  a line; ``AWPROT`` is {0, 0, ``wr_req_priv``}; ``AWLOCK`` is
  ``wr_req_excl``. An exclusive write takes the AXI ID recorded for the last
  exclusive read, not the lowest free one (the AXI4 exclusive pair uses one
  ID), and is accepted only once that write ID is free.
* **W order.** Every accepted write pushes its source into the W-order FIFO
  (``wh_fifo_sync``, 8 entries). The W channel takes beats only from the source
  at the FIFO head, through a W output register, and pops the FIFO with the
  beat the source marks ``wr_data_last``. W beats therefore follow AW order and
  are never interleaved.
* **B routing.** ``BREADY`` is always high; each response is routed by ``BID``
  and registered; ``wr_resp_err`` is ``BRESP[1]``, ``wr_resp_exokay``
  ``BRESP`` = EXOKAY. The ID is freed.
* **Write response check.** ``wh_axi_wr_track`` watches the AW and W
  handshakes of the unit's own AXI port: an AW marks its ID outstanding and
  queues it, the handshake of a burst's last W beat marks the queue head as
  sent. A response is the write's completion only if its ID is busy, the
  tracker has its AW and its data as sent and the bridge marked it neither
  ``b_unknown`` nor ``b_unsent``; any other response is a violation (cause 5
  or 6, section `Protocol violations of the slave`_). Behind the bridge the
  unit's own W handshakes are the FIFO pushes, which come before the port's,
  so there the bridge's check at the system port decides; attached to a
  slave directly, the unit's own.
* **Violation report.** ``proto_err_valid`` with the cause and the AXI ID,
  registered (one cycle after the response), read channel first;
  ``proto_err_more`` when a read and a write violation came in the same
  cycle. The CSR unit records it in ``mwhbuserr`` (registers chapter).

Protocol violations of the slave
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule: every protocol violation of the slave is recorded, and the access
it hit completes, so that no slave behaviour keeps a read or write ID, a
requester's buffer (an MSHR, a write-back entry, the uncached engine) or a
request in use for good. Where the data of the access may be lost, it
completes as a bus error (``rd_resp_err`` or ``wr_resp_err``), which its
requester handles as it handles SLVERR: an access fault on the instruction
that needed it, or, for a write-back or a refill into which committed stores
merged their bytes, a record in ``mwhbuserr`` (cause 0 or 1). A W burst whose AW the unit
has issued is always completed on the bus with all its beats, whatever the
slave answered.

**Recording.** Each violation is reported on ``proto_err_*`` in the cycle
after its beat or response reaches the unit (the unit sees the system port
one bridge crossing later): its cause (below, the ``mwhbuserr`` CAUSE of the
registers chapter) and the AXI ID of the beat or response (all four bits, so
an ID outside the pool is reported as it came). One report a cycle, the read
channel first; ``proto_err_more`` when a read and a write violation came in
the same cycle. The beats dropped in the drain state of cause 4 (below)
belong to a burst already reported and are not reported again.

**Violation timeout.** An ID that a violation leaves waiting for something
the slave may never send is returned by a timeout: a free-running counter of
1,024 core cycles (reset to 0) ticks when it wraps, and the held ID is
released at the second tick after the violation, that is 1,025 to 2,048 core
cycles after the cycle in which the violating beat or response reached the
unit. The held state takes effect in the cycle after that beat or response,
the release in the cycle after the tick. The timeout is the same for both
pools and is not programmable.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Violation
     - CAUSE
     - Access, ID, late beats or responses
   * - Read beat with an ID that has no read outstanding: the pool ID is
       free, or its AR has not been transferred at this port (or, behind the
       bridge, at the system port: ``r_unknown``), or the ID has bit 3 set
       (outside the pool)
     - 2
     - The beat is dropped: no requester sees it and no state changes. No
       access is hit; an outstanding read of the same ID that is still
       waiting for its AR handshake is not affected and completes with the
       beats that follow its AR.
   * - ``RLAST`` on a beat before the burst's last one (a line read: on beat
       0, 1 or 2)
     - 3
     - The requester gets this beat as the transaction's last beat with
       ``rd_resp_err`` set (and ``rd_resp_exokay`` clear): the read fails, no
       data of it is used. ``RLAST`` ends the burst by the protocol, so the
       ID is returned at once (free in the next cycle). Later beats of that
       ID, until a new AR of it has been transferred, are cause 2.
   * - The burst's last due beat (a line read's fourth beat, a single read's
       only one) without ``RLAST``
     - 4
     - The requester gets this beat as the transaction's last beat with
       ``rd_resp_err`` set, as for cause 3. The ID stays busy in a drain
       state: every further beat of that ID is dropped without a report,
       until a beat with ``RLAST`` ends the drain (the ID is free in the next
       cycle) or the violation timeout releases it, whichever comes first.
       After that, beats of that ID are cause 2 until a new AR of it has been
       transferred.
   * - Write response with an ID that has no write outstanding: the pool ID
       is free, or its AW has not been transferred at this port (or, behind
       the bridge, at the system port: ``b_unknown``), or the ID has bit 3
       set
     - 5
     - The response is dropped; no state changes. No access is hit: a write
       of that ID whose AW the slave has not yet taken is not affected and
       waits for its own response after its AW and data, as every write
       does.
   * - Write response for an outstanding write (its AW transferred at the
       port) before its last W beat has been transferred there (or, behind
       the bridge, at the system port: ``b_unsent``)
     - 6
     - The response is dropped and the write is marked answered early (a
       second early response of the same write is reported again and changes
       nothing). The W burst is not cut short: its remaining beats are sent as
       usual. The write then completes in one of two ways. (a) A response of
       that ID that arrives once the last W beat has been transferred at the
       port, and before (b) has completed the write, is the write's
       completion, with that response's status (OKAY, EXOKAY, SLVERR or
       DECERR), as for a write without violation. (b) Otherwise the write
       completes without a response: at the violation timeout counted from its
       first early response, once its last W beat has been transferred at this
       port, the unit gives the requester the write's response with
       ``wr_resp_err`` set and ``wr_resp_exokay`` clear (whether the slave
       wrote the data is unknown), in a cycle in which no response is on the B
       channel, within 8 such cycles of the later of the timeout and that
       transfer (the requester sees it in the cycle after). The ID is free in
       the cycle after the completion. A response of that ID after a
       completion by timeout is cause 5 while the ID is free or its next
       write's AW has not been transferred, or cause 6 if that write's data is
       not yet sent (and then that write completes as (a) or (b) says).
       Behind the bridge the system side keeps its record of the completed
       write until the next AW of that ID reaches the system port, so a late
       response that arrives after the next write's AW has been transferred
       at this port and before it reaches the system port is cause 6 as well.
   * - Any of the above on an exclusive access (``AxLOCK`` = 1)
     - 2 to 6
     - As above. The exclusive read is a single read, so the one violation
       that can hit it is cause 4 (its beat without ``RLAST``); it then fails
       with ``rd_resp_err``, the D-cache issues no exclusive write and the
       walk takes an access fault. An exclusive write answered early completes
       with the status of its late response (EXOKAY, OKAY, an error) or, at
       the timeout, as a bus error (access fault on the walk). The exclusive
       write waits for its write ID to be free, and every write ID is
       returned as above, so it cannot wait for good.

What a late beat cannot be told from a new one: once an ID has been returned
by the timeout (cause 4) or at an early ``RLAST`` (cause 3) and given to a new
read whose AR has been transferred, a beat that the slave still sends for the
old burst is taken as a beat of the new one (its count makes a wrong
``RLAST`` of the new burst a cause 3 or 4 violation, but a single read takes
a beat with ``RLAST`` as its data); likewise a response of a write completed
by timeout, sent after the next write of its ID has sent its data, is taken
as that write's completion. The timeout of at least 1,025 cycles is far
longer than a slave's response latency, so only a slave that keeps a broken
burst or response back for longer than that can do this.

Not protocol violations, and not covered by this rule: a slave that never
sends a burst's beats or a write's response at all (AXI4 bounds no
latency), or holds ``AWREADY``, ``WREADY`` or ``ARREADY`` low for good; the
unit has no response timeout, so such a slave keeps its ID and the
requester's buffer in use (integration chapter, "Errors"). RRESP or BRESP
EXOKAY on an access that is not exclusive is not checked; the requesters
treat it as OKAY.

Timing
~~~~~~

Every AXI output is a register. The request path is an arbiter over two
requesters, an 8-bit priority encoder and a multiplexer into the output
registers; the response path is a table read by ID into a register. Both fit
one 2.5 ns cycle with margin. Throughput: one request a cycle per channel, and
one read beat and one write response a cycle.

Asynchronous bridge
-------------------

Each channel crosses in a ``wh_fifo_async`` of 8 entries with two-stage
synchronizers: AW, W and AR from the core clock to the system clock, B and R
back. The depth covers the pointer round trip, so every channel sustains one
beat a cycle of the slower clock; in particular the R channel accepts one beat
every ``sys_clk`` cycle (``RREADY`` low only when its FIFO is full).

On the system side a W beat is presented only once the AW of its transaction
has been presented: a counter of writes whose address was accepted and whose
data is not complete, or an AW valid at the head of the AW FIFO, enables W.
W never waits for ``AWREADY``, as the AXI4 handshake rules require.

A ``wh_axi_wr_track`` on the system side follows the port's AW and W
handshakes; a write response for an ID with no write outstanding at the port
crosses with its ``b_unknown`` bit set, one that comes before the write's last
data beat has been transferred there with ``b_unsent`` (two more bits in the B
FIFO), and the bus interface drops it. ``b_unknown`` and ``b_unsent`` are
signals of ``wh_axi_if`` between the bridge and the bus interface only; the
top level ties them to 0 on the port side. Likewise a read beat for an ID
with no read outstanding at the port (from the AR handshake to the beat with
``RLAST``) crosses with ``r_unknown``.

Each side of each FIFO is reset by the reset of its own domain; both resets are
asserted together by the integration.

Streaming budget
----------------

Core-side overhead on a D-cache line miss, counted from the D-cache's request to
the AR at the bridge input: 1 cycle (AR register). Bridge AR crossing: 2 to 3
``sys_clk`` cycles (3.2 to 4.8 core cycles at 2.5 ns / 4 ns). Return: each R
beat crosses in 2 to 3 core cycles, plus 1 cycle in the response register. The
bus interface and the bridge thus add about 8 to 10 core cycles to a miss, out
of the 28-cycle budget of the architecture chapter; the remainder belongs to
the D-cache and the LSU. These figures are counted from the RTL, not measured.

Not implemented
---------------

* A response timeout for a slave that never answers an access without
  violating the protocol (section `Protocol violations of the slave`_).

Tests
-----

``dv/unit/biu/tb_biu.sv`` (tests ``biu``, ``biu_async``, ``biu_async_reset``,
``biu_w_first``, ``biu_async_w_first``, ``biu_viol``, ``biu_viol_async``),
written from this chapter by a verification engineer: the unit with an
I-cache-like and a D-cache-like requester against an AXI4 slave memory model
(latency, back-pressure on every channel, out-of-order completion, SLVERR and
DECERR by address), alone, through the asynchronous bridge at 400/250 MHz, and
with resets of both domains under traffic. The D-cache bench
(``dv/unit/dcache``) runs the D-cache through this unit and the bridge.
``biu_w_first`` and ``biu_async_w_first`` add, before the random phase, line
writes to a slave that raises ``WREADY`` before ``AWREADY`` and holds each AW
for 24 of its cycles, so that W bursts complete before their AW's handshake
(behind the bridge with the next write queued). The bench's AXI monitor, and
behind the bridge the bound checker ``dv/assert/wh_axi_async_bridge_chk.sv``,
fail a W beat presented before its own AW, counting AW handshakes against
complete W bursts; the checker also fails a beat held back once its AW has
been presented. It is bound into every bridge, so it also runs in the D-cache
bench and at the top level, where ``top_vision_host_wb_stream_w_first`` and
``top_bringup_min_wb_stream_w_first`` run a stream of write-backs against the
AXI agent's mode of the same kind (``+axi_w_first``).

The tests check line reads as WRAP bursts (the requesters check the wrapping
order of every beat), ``ARPROT``/``AWPROT`` from the requests' random
privilege, and, in the random phase, protocol violations injected by the
slave model: a test fails when a cause of 2 to 6 was never injected, when a
report names a cause or an ID that was not injected, or when an injection
is not reported (behind the bridge, a second read or write violation of one
cycle only as ``proto_err_more``); each phase prints its counts
(``violations injected (cause 2..6)``). In ``make test TESTS=biu`` on the
tree of commit c8150a7 the random phase injected 56, 103, 263, 77 and 74 of
causes 2 to 6; no later counts are recorded here. At the top level
``top_<cfg>_axi_violations`` (seed 6) and ``top_vision_host_axi_violations_s7``
(seed 7) fail when a kind or one of the two silent forms was never injected,
or was never reported through ``mwhbuserr``, or when a report names a kind or
ID not injected; in the ``.ci/run`` of commit 43c8a6f all three passed. The AXI agent's attribute check runs in every
top-level test. A hand-made copy of this unit with ``ARPROT`` bit 0 always
set (a deliberate test fault, not in the product) failed
``top_vision_host_smode_kernel`` at the attribute check (a user-mode data line
read marked privileged; run on the tree of commit c8150a7).

In the random phase of ``biu``, ``biu_async``, ``biu_async_reset`` and the
``_w_first`` tests the slave model follows a missing
``RLAST`` with a beat that has it, and an early write response with the
write's own response after its data, so they do not reach the violation
timeout. ``biu_viol`` (core clock) and ``biu_viol_async`` (through the
bridge, both built with ``VIOL`` = 1) do: first one directed case per kind,
including a read whose ``RLAST`` is missing with nothing after it and a
write whose early response is its only one, each injected with other
transactions in flight and followed by the report check and a pool check
(8 reads and 8 writes outstanding at once; after those two forms, no later
than the violation timeout); then every kind at random, those two forms
included. A read left without ``RLAST`` must keep its ID for at least the
violation timeout, and a write answered early only must complete with
``wr_resp_err`` after it. At the top level the AXI agent's violation mode
(``top_*_axi_violations``) makes both forms too.

The bound checker ``dv/assert/wh_biu_chk.sv`` (report timing, the error end
of a burst without ``RLAST``, no drained beat delivered, IDs returned only
after their AR or their W burst was transferred at the port, the bounds of
the drain and of the completion by timeout) binds itself into every
``wh_biu`` by the bind statement at the end of its file. The file lists of
the bus interface bench (``dv/unit/biu/tb_biu.f``: every ``biu*`` test), of
the D-cache bench (``dv/unit/dcache/tb_dcache.f``: every ``dcache*`` test)
and of the top-level bench (``dv/tb/tb_wh_core.f``) compile it; no bench adds
a bind of its own.
