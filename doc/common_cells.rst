Common cells
============

The common cells in ``rtl/common`` are the only place where the design holds
storage arrays, clock gates, clock-domain crossings and reset synchronization.
Every unit uses them through the ports below. All cells use the project's reset
convention: ``rst_n`` is active low and synchronous to ``clk``, except the reset
synchronizer, whose input is the asynchronous reset from the SoC.

Parameters are checked at elaboration with ``$fatal`` in a generate block; a
cell never silently accepts a size it does not support.

Conventions
-----------

* A *valid/ready* handshake transfers a beat in a cycle where both are high.
  A sender does not withdraw ``valid`` or change its payload until the beat is
  taken. ``ready`` may depend on ``valid`` only where a cell says so.
* Outputs called ``*_onehot`` carry at most one set bit.
* All RAM read data is registered: it is valid in the cycle after the read
  request and holds its value until the next read request.

Synchronous FIFO: ``wh_fifo_sync``
----------------------------------

Parameters: ``WIDTH`` (at least 1), ``DEPTH`` (at least 1, any value; not
restricted to powers of two).

Ports: ``clk``, ``rst_n``, ``flush`` (clears the FIFO in one cycle; a push in
the same cycle is dropped), ``push_valid``, ``push_ready``, ``push_data``,
``pop_valid``, ``pop_ready``, ``pop_data``, ``count`` (entries held,
``$clog2(DEPTH+1)`` bits).

Timing: first-word-fall-through with a registered storage array. A beat pushed
in cycle t is visible at the pop side in t+1. ``push_ready`` is high when the
FIFO is not full; it does not depend on ``pop_ready`` (a full FIFO does not
accept a push in the cycle it is popped). ``pop_valid`` is high when not empty.

Asynchronous FIFO: ``wh_fifo_async``
------------------------------------

Parameters: ``WIDTH``, ``ADDR_BITS`` (depth is ``2**ADDR_BITS``, at least 2
entries), ``SYNC_STAGES`` (at least 2).

Ports: write side ``wr_clk``, ``wr_rst_n``, ``wr_valid``, ``wr_ready``,
``wr_data``; read side ``rd_clk``, ``rd_rst_n``, ``rd_valid``, ``rd_ready``,
``rd_data``.

Pointers are binary inside each domain and cross as Gray code through
``wh_sync_2ff``. The storage is a flop array written in the write domain and
read combinationally in the read domain by the read pointer, which changes only
when the entry it points at was written at least ``SYNC_STAGES`` read cycles
earlier. Latency from a write to ``rd_valid`` is ``SYNC_STAGES`` to
``SYNC_STAGES+1`` read clocks. Throughput: one beat a cycle of the slower clock
when the depth covers the round trip (depth of 8 or more for two-stage
synchronizers). Both resets are asserted together by the integration (see the
integration chapter's reset sequence); each side comes out of reset empty.

Bit synchronizer: ``wh_sync_2ff``
---------------------------------

Parameters: ``WIDTH``, ``STAGES`` (at least 2), ``RESET_VALUE``.

Ports: ``clk``, ``rst_n``, ``d`` (asynchronous input), ``q``. Each bit is
synchronized independently; use it only for levels, or for Gray-coded values
in which one bit changes at a time. Latency ``STAGES`` cycles.

Reset synchronizer: ``wh_reset_sync``
-------------------------------------

Parameters: ``STAGES`` (at least 2).

Ports: ``clk``, ``rst_async_n`` (asynchronous assertion from the SoC),
``test_en`` (scan mode: the output follows ``rst_async_n`` directly),
``rst_sync_n`` (output). Assertion is asynchronous, release is synchronous
after ``STAGES`` rising edges of ``clk``. This is the only cell with
asynchronously reset flops.

Handshake synchronizer: ``wh_sync_handshake``
---------------------------------------------

Moves a multi-bit value between unrelated clocks (used for the ``mtime``
value).

Parameters: ``WIDTH``, ``SYNC_STAGES`` (at least 2).

Ports: source side ``src_clk``, ``src_rst_n``, ``src_valid``, ``src_ready``,
``src_data``; destination side ``dst_clk``, ``dst_rst_n``, ``dst_valid``
(one-cycle pulse), ``dst_data`` (holds the last value delivered).

Four-phase request/acknowledge: the source captures ``src_data`` when
``src_valid && src_ready``, toggles a request that crosses through
``wh_sync_2ff``; the destination captures the held data on the synchronized
request edge and returns an acknowledge. ``src_ready`` is high when no
transfer is in flight. The captured data register is stable while the request
crosses, so its bits need no synchronizer.

Clock gate: ``wh_clock_gate``
-----------------------------

Ports: ``clk``, ``en``, ``test_en``, ``gclk``. Glitch-free: the enable
``en || test_en`` is latched while ``clk`` is low and ANDed with ``clk``. With
the macro define ``WH_ASAP7`` the wrapper instantiates the library's
integrated clock gate cell; otherwise it uses the behavioural latch model. The
latch in this cell is the only intended latch in the design.

One-port RAM: ``wh_ram_1p``
---------------------------

Parameters: ``WIDTH``, ``DEPTH`` (at least 2), ``STORAGE`` (storage kind, a
``wh_ram_macro_pkg::ram_storage_e``: ``RAM_STORAGE_PLATFORM``, the default, builds the
array from the platform's macros by the rule of "ASAP7 macro mapping" below;
``RAM_STORAGE_FLOPS`` keeps it in flops, and is refused at elaboration for an array
above 4,096 bits).

Ports: ``clk``, ``req`` (access this cycle), ``we`` (write when ``req``),
``addr`` (``$clog2(DEPTH)`` bits), ``wdata``, ``rdata``.

One access a cycle: a read or a write of a whole word. **There is no write
mask**: a partial write is done by the user as a read-modify-write. Read data
is registered (valid the cycle after a read, held until the next read); a
write leaves ``rdata`` unchanged. The content after reset is undefined; users
that need valid bits keep them in flops. With ``WH_ASAP7`` defined, the array is
built from the platform's one-port RAM macros (tiled in width and depth) where
"ASAP7 macro mapping" says so; otherwise, and in simulation without ``WH_ASAP7``,
it is flops.

Two-port RAM: ``wh_ram_1r1w``
-----------------------------

Parameters: ``WIDTH``, ``DEPTH`` (at least 2), ``STORAGE`` as for ``wh_ram_1p``.

Ports: ``clk``, ``rd_en``, ``rd_addr``, ``rd_data``, ``wr_en``, ``wr_addr``,
``wr_data``. One read and one write a cycle. Read data is registered; a read
of the address written in the same cycle returns the old content. No write
mask. ASAP7 mapping to the platform's register-file macros as for
``wh_ram_1p``.

Multi-port flop array: ``wh_flop_array``
----------------------------------------

Storage with many ports that every port uses in the same cycle (the physical
register file, the scheduler payload), which no RAM macro of the platform
offers: each entry is its own register with a write enable, reads are
combinational one-hot AND-OR multiplexers. Nothing in it is an inferred memory
(no array indexed by a signal), so synthesis maps it to flops and gates and the
flow's limit on inferred arrays does not apply to it, whatever its size.

Parameters: ``ENTRIES`` (at least 2), ``WIDTH`` (at least 1), ``RD_PORTS`` and
``WR_PORTS`` (at least 1 each, at most 32), ``WR_EXCLUSIVE`` (1: the user
guarantees that no two write ports write one entry in a cycle; 0: such
collisions are allowed and resolved by priority).

Ports: ``clk``; ``rst_n`` (the reset of the ``clk`` domain: the cell holds
datapath only and resets nothing; ``rst_n`` qualifies its checker);
``wr_en[WR_PORTS]`` (``ENTRIES`` bits each: the entries that port writes this
cycle), ``wr_data[WR_PORTS]`` (``WIDTH`` bits each); ``rd_sel[RD_PORTS]``
(``ENTRIES`` bits each, at most one bit set: the entry that port reads),
``rd_data[RD_PORTS]`` (``WIDTH`` bits each).

Behaviour:

* Write: at the clock edge, every entry whose enable bit is set in some port
  takes that port's data. A port may write several entries in one cycle (all
  with its data). When more than one port writes an entry in the same cycle,
  the port with the lowest index wins and the others' writes to that entry are
  dropped. An entry that no port writes keeps its value.
* Read: ``rd_data[p]`` is the entry selected by ``rd_sel[p]`` as it was before
  the clock edge of this cycle (a write is seen by reads from the next cycle
  on; the user's bypass covers the cycle of the write), and zero when
  ``rd_sel[p]`` has no bit set. Reads are combinational and may select any
  entry on any port, several ports the same entry.
* Content after reset is undefined: the entries are not reset. A user that
  needs valid bits keeps them in its own reset control state.

Timing: a read is one AND per bit and an OR tree over ``ENTRIES`` inputs (seven
2-input levels for 128 entries); a write is the enable priority over the ports
(depth independent of ``WIDTH``) and an AND-OR over ``WR_PORTS`` data inputs
ahead of the entry's enable multiplexer. A user with addresses decodes them into
``rd_sel`` and ``wr_en`` (an address that matches no entry reads zero).

Checker: ``rd_sel`` has at most one bit per port; with ``WR_EXCLUSIVE`` = 1, no
entry has its enable set in two ports in one cycle; controls are known; and a
read returns the last value written to the entry, from a shadow copy of the
array written with the priority above.

Round-robin arbiter: ``wh_arb_rr``
----------------------------------

Parameters: ``N`` (at least 1).

Ports: ``clk``, ``rst_n``, ``req`` (N bits), ``grant_onehot`` (N bits,
combinational from ``req`` and the priority state), ``advance`` (the granted
requester was served this cycle: the requester after it gets top priority from
the next cycle). A grant is given whenever any request is present; a requester
that keeps requesting is granted within N grants.

Fixed-priority arbiter: ``wh_arb_fixed``
----------------------------------------

Parameters: ``N``. Ports: ``req``, ``grant_onehot``. Index 0 has the highest
priority. Combinational.

Age-matrix selector: ``wh_age_matrix``
--------------------------------------

Tracks the relative age of ``N`` entries and selects the oldest requesting
entry for each of ``NUM_SEL`` independent selectors.

Parameters: ``N`` (at least 2), ``ALLOC_W`` (entries allocated per cycle, at
least 1), ``NUM_SEL`` (at least 1).

Ports: ``clk``, ``rst_n``, ``alloc_valid[ALLOC_W]``, ``alloc_index[ALLOC_W]``
(allocation slot 0 is the oldest of the cycle; indices of one cycle are
distinct), ``req[NUM_SEL]`` (N bits each), ``grant_onehot[NUM_SEL]`` (N bits
each, combinational: the oldest entry among the requesters of that selector).

An allocated entry is younger than every entry allocated before it and than
lower allocation slots of the same cycle. Storage is the N x N older-than
matrix (a row per entry; the diagonal is not stored). Entries that are freed
need no action: a freed entry does not request, and its row is rewritten when
it is allocated again.

Priority encoders: ``wh_prio_enc`` and ``wh_prio_enc_multi``
------------------------------------------------------------

``wh_prio_enc``: parameter ``N``; ports ``in`` (N bits), ``valid``,
``index`` (``$clog2(N)`` bits, lowest set bit), ``onehot``. Combinational.

``wh_prio_enc_multi``: parameters ``N``, ``K``; ports ``in`` (N bits),
``valid[K]``, ``index[K]``, ``onehot[K]``: the K lowest set bits of ``in``, in
increasing order. Combinational, built as a prefix count, not as K chained
encoders.

Credit counter: ``wh_credit_counter``
-------------------------------------

Parameters: ``MAX_CREDITS`` (at least 1), ``MAX_TAKE``, ``MAX_GIVE`` (credits
taken and returned in one cycle, at least 1 each).

Ports: ``clk``, ``rst_n``, ``take`` (credits consumed this cycle, up to
``MAX_TAKE``), ``give`` (credits returned, up to ``MAX_GIVE``), ``credits``
(available now), ``full`` (all credits home). Resets to ``MAX_CREDITS``.
``take`` is bounded by ``credits`` and ``give`` by ``MAX_CREDITS`` -
``credits``; both bounds use the credits of the same cycle: a credit given in
cycle t can be taken from t+1. A violation of either bound is an error flagged
by its checker.

Checkers
--------

Each cell has a bound checker module ``wh_<cell>_chk`` in ``dv/assert`` with
concurrent assertions: payload stability while a handshake waits, no push when
full and no pop when empty, one-hot grants, a grant only to a requester,
round-robin fairness bound, credit underflow and overflow, one-hot read selects
and exclusive writes of the flop array, Gray code changing
one bit at a time across the asynchronous FIFO, and the RAM address range.
Each unit test binds its checker (the flop array's checker file binds itself).
The properties of a checker start at the first reset seen on its clock
(``wh_chk_reset_guard``; verification chapter, section Bound checkers and the
verdict).

ASAP7 macro mapping
-------------------

The one-port wrapper uses the ``fakeram7_*`` and ``fakeram_*`` one-port RAMs, the
two-port wrapper the ``fakeregfile_*`` register files. A tiling of a macro shape (depth
x width) covers a ``WIDTH`` x ``DEPTH`` array with ``ceil(DEPTH/depth)`` rows of
``ceil(WIDTH/width)`` macros; it holds the array at half its bits or better when
``WIDTH * DEPTH`` is at least half the tiling's bits. With ``WH_ASAP7`` defined and
``STORAGE`` = ``RAM_STORAGE_PLATFORM``, an array is built from macros:

* wherever a shape of its wrapper's macro list holds it at half its bits or better,
  whatever its size (the architecture's decision on storage in macros: every array read
  by one port a cycle goes into the platform's macros where a shape holds it so);
* and always when it is above 4,096 bits, the flow's limit on inferred arrays, even when
  no shape holds it at half its bits (it is then the least costly tiling, never an
  inferred array).

Every other array is flops: one too small for any shape, or one whose user sets
``RAM_STORAGE_FLOPS`` because the architecture keeps that structure in flops (the load
and store queues, a searched structure). Multi-ported files (the register files, the
scheduler payload) are ``wh_flop_array`` instances, not RAM wrappers. A flop array
above 4,096 bits is refused at elaboration, so no instance can bring an inferred array
over the flow's limit. The choice is the constant function ``ram_1p_uses_macros`` or
``ram_1r1w_uses_macros`` of ``wh_ram_macro_pkg``; the wrapper's ``USE_MACROS``
localparam holds it, and the RAM benches check it against their own table.

Among the shapes that hold the array at half its bits or better (all shapes if none
does), a constant function in ``wh_ram_macro_pkg`` picks the shape whose tiling costs
least: the number of tiles, ``ceil(DEPTH/depth) * ceil(WIDTH/width)``, times the
footprint (from each macro's LEF view) grown by the 2 um placement halo on each side
plus a fixed 100 um^2 per macro. That per-macro cost makes a few larger macros win over
many small ones of about the same area. The array is then
tiled in width and depth. All macro depths are powers of two, so the high address bits
pick the row, and only that row's macros are enabled. The columns share the address and
split the data, and the unused bits of the last column are written as zeros. The
register files' write mask is tied all-ones, because the wrappers have no mask, and both
of their clocks are ``clk``. The row of the last read is registered to select the
output. A hold register copies the output in the cycle after each read, so read data
stays as this chapter specifies (valid the cycle after a read, held until the next read)
whatever a macro drives on its outputs in write or idle cycles. The macro's own output
register takes the place of the flop model's read register, so the read latency stays
one cycle.

For synthesis the macros are black boxes: the flow reads their LEF and Liberty views
(``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``) and must pass ``WH_ASAP7`` as a Verilog
define. The wrappers rely on what the LEF and Liberty views state: the pin names, and
read data launched by the clock edge. They also assume three things the views do not
state: the enables ``ce_in``, ``we_in``, ``ren_in`` and ``wen_in`` are active high (as
their names suggest); a one-port macro reads when ``ce_in`` is high and ``we_in`` low;
and, for ``wh_ram_1r1w``, a register-file read of the address written in the same cycle
returns the old word. For simulation the project has its own models of the macros
(``dv/macros``, built from those assumptions; none of the platform's simulation models is
used): the tests ``ram_1p_macro`` and ``ram_1r1w_macro`` run the RAM benches with
``WH_ASAP7`` through them, and the gate-level check uses them for the netlist's macros.
Other simulation builds do not define ``WH_ASAP7`` and run the flop model. Synthesis
against the Liberty views is described in "Synthesis and timing", section
"Storage in macros".
