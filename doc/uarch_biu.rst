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
  the next cycle: line requests as ``ARLEN`` 3, ``ARSIZE`` 4 at the line
  address, ``ARCACHE`` 1111; single requests as ``ARLEN`` 0 with the
  requester's size at its address, ``ARCACHE`` 0000. ``ARPROT`` bit 2 is set for
  the I-cache. The register holds its content until ``ARREADY``.
* **R routing.** ``RREADY`` is always high (the bridge FIFO provides the
  back-pressure towards the slave). Each beat is routed by ``RID`` to the owner
  and registered: the requester sees it one cycle later with its own id. A
  per-ID error bit makes ``rd_resp_err`` sticky over the remaining beats of a
  transaction once one beat had SLVERR or DECERR, so the last beat carries the
  status of the whole transaction. The ID is freed with ``RLAST``.

Write path
~~~~~~~~~~

* **Arbitration and IDs** as for reads, with the write pool (IDs 0 to 7), and
  one more condition: a free entry in the W-order FIFO.
* **AW register** as for AR; ``AWPROT`` is 001.
* **W order.** Every accepted write pushes its source into the W-order FIFO
  (``wh_fifo_sync``, 8 entries). The W channel takes beats only from the source
  at the FIFO head, through a W output register, and pops the FIFO with the
  beat the source marks ``wr_data_last``. W beats therefore follow AW order and
  are never interleaved.
* **B routing.** ``BREADY`` is always high; each response is routed by ``BID``
  and registered; ``wr_resp_err`` is ``BRESP[1]``. The ID is freed.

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

* ``AxPROT`` bit 0 is 1 on every transaction: ``wh_mem_if`` carries no
  privilege, so uncached accesses from U-mode are marked privileged.
* There is no check of an AXI response with an ID that has no outstanding
  transaction (a protocol violation by the slave); the owner table is read
  regardless.

Tests
-----

``dv/unit/biu/tb_biu.sv`` (tests ``biu``, ``biu_async``, ``biu_async_reset``),
written from this chapter by a verification engineer: the unit with an
I-cache-like and a D-cache-like requester against an AXI4 slave memory model
(latency, back-pressure on every channel, out-of-order completion, SLVERR and
DECERR by address), alone, through the asynchronous bridge at 400/250 MHz, and
with resets of both domains under traffic. The D-cache bench
(``dv/unit/dcache``) runs the D-cache through this unit and the bridge.
