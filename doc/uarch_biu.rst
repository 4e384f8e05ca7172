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
  outstanding (no AR transferred at this port, or, behind the bridge, at the
  system port: ``r_unknown``; or ID bit 3 set: cause 2, the beat is dropped), when it has ``RLAST`` before the burst's last beat (cause
  3) or when the burst's last beat has no ``RLAST`` (cause 4). In the last two
  cases the beat goes to the requester as its last beat with ``rd_resp_err``
  set, so the requester neither waits for beats that will not come nor takes
  beats of another burst, and treats the transaction as failed; after an
  early ``RLAST`` the ID is free, after a missing one it stays busy with its
  drain bit set and every further beat on it is dropped until one with
  ``RLAST`` frees it.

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
  ``b_unknown`` nor ``b_unsent``; otherwise it is dropped and reported (cause
  5 when no AW of the ID is outstanding at the port, 6 when its data is not
  complete there). Behind the bridge the unit's own W handshakes are the FIFO
  pushes, which come before the port's, so there the bridge's check at the
  system port decides; attached to a slave directly, the unit's own.
* **Violation report.** ``proto_err_valid`` with the cause and the AXI ID,
  registered (one cycle after the response), read channel first;
  ``proto_err_more`` when a read and a write violation came in the same
  cycle. The CSR unit records it in ``mwhbuserr`` (registers chapter).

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

* A burst whose ``RLAST`` was missing keeps its ID until the slave ends it,
  and a write whose early response was dropped waits for the slave's next
  response: a slave that sends neither takes an ID out of the pool for good
  (integration chapter, "Errors").

Tests
-----

``dv/unit/biu/tb_biu.sv`` (tests ``biu``, ``biu_async``, ``biu_async_reset``),
written from this chapter by a verification engineer: the unit with an
I-cache-like and a D-cache-like requester against an AXI4 slave memory model
(latency, back-pressure on every channel, out-of-order completion, SLVERR and
DECERR by address), alone, through the asynchronous bridge at 400/250 MHz, and
with resets of both domains under traffic. The D-cache bench
(``dv/unit/dcache``) runs the D-cache through this unit and the bridge.

In this release the three tests check line reads as WRAP bursts (the
requesters check the wrapping order of every beat), ``ARPROT``/``AWPROT`` from
the requests' random privilege, and, in the random phase, protocol violations
injected by the slave model: every kind was injected (``biu``: 56, 103, 263,
77 and 74 of causes 2 to 6) and every report named an injected kind and ID,
with all injections reported (behind the bridge, the few read and write
violations of one cycle as ``proto_err_more``). At the top level
``top_vision_host_axi_violations`` and ``top_bringup_min_axi_violations``
passed with every kind injected and reported through ``mwhbuserr``, and the
AXI agent's attribute check passed in every top-level test run. A hand-made
copy of this unit with ``ARPROT`` bit 0 always set (the behaviour before this
landing; a deliberate test fault, not in the product) failed
``top_vision_host_smode_kernel`` at the attribute check (a user-mode data line
read marked privileged).
