Integration
===========

This chapter is what an SoC integrator needs: the top-level ports of
``wh_core``, its parameters and configuration records, the memory map, the
reset sequence, the clock-domain crossings, the interrupt, debug and trace
ports, and the way the core uses AXI4. The top level is
``rtl/top/wh_core.sv``; the file lists in ``rtl/`` name every source file.

Status: written before the RTL; the port list matches ``rtl/top/wh_core.sv``.
No timing figure in this chapter has been measured.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Parameter
     - Default
     - Meaning
   * - ``CONFIG``
     - 0
     - Configuration record: ``wh_cfg_pkg::CFG_VISION_HOST`` (0) or
       ``wh_cfg_pkg::CFG_BRINGUP_MIN`` (1). Any other value stops
       elaboration.
   * - ``DM_HALT_ADDR``
     - 0x800
     - Address the core jumps to on debug-mode entry and on ``ebreak`` in
       debug mode (the debug module's ROM). 4-byte aligned (checked at
       elaboration). Must lie in the debug module page (0x000 to 0xFFF, see
       `Memory map`_); that is not checked at elaboration.
   * - ``DM_EXCEPTION_ADDR``
     - 0x808
     - Address the core jumps to on an exception in debug mode. 4-byte
       aligned; in the debug module page like ``DM_HALT_ADDR``.

Derived: ``COMMIT_W`` = ``decode_width`` of the record (4 or 2), the number of
trace slots.

Configuration records
~~~~~~~~~~~~~~~~~~~~~

The two records are defined in ``rtl/pkg/wh_cfg_pkg.sv``; the architecture
chapter lists every field. The sizes that matter to integration:

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Quantity
     - vision-host (0)
     - bringup-min (1)
   * - Width (decode, dispatch, commit, trace slots)
     - 4
     - 2
   * - ROB entries / physical registers
     - 128 / 128
     - 24 / 48
   * - Issue-queue entries / LQ / SQ
     - 48 / 32 / 24
     - 8 / 4 / 4
   * - L1 I-cache
     - 32 KiB, 4-way
     - 4 KiB, 2-way
   * - L1 D-cache, MSHRs, write-back buffer
     - 32 KiB, 8-way, 8, 4
     - 4 KiB, 2-way, 2, 2
   * - ITLB / DTLB / L2 TLB / page walkers
     - 32 / 32 / 1024 / 2
     - 8 / 8 / 32 / 1
   * - AXI reads / writes outstanding, at most
     - 8 / 5
     - 5 / 3
   * - Line, fetch block, physical address, AXI data, AXI ID
     - 64 B, 16 B, 40 bits, 128 bits, 4 bits
     - same

Top-level ports
---------------

Widths use ``W`` = ``COMMIT_W``. Domain: ``core`` = ``core_clk``, ``sys`` =
``sys_clk``, ``async`` = no clock relation (synchronized inside), ``static`` =
held constant while the core is out of reset.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 9 49

   * - Port
     - Dir
     - Width
     - Domain
     - Meaning
   * - ``core_clk``
     - in
     - 1
     - core
     - Core clock, 400 MHz.
   * - ``core_rst_n``
     - in
     - 1
     - async
     - Core reset, active low; asserted asynchronously, released through
       ``wh_reset_sync`` in ``core_clk``.
   * - ``sys_clk``
     - in
     - 1
     - sys
     - System (AXI) clock, 250 MHz.
   * - ``sys_rst_n``
     - in
     - 1
     - async
     - System-side reset, active low; released through ``wh_reset_sync`` in
       ``sys_clk``.
   * - ``m_axi_awid``
     - out
     - 4
     - sys
     - Write address ID (0 to 7; bit 3 is 0).
   * - ``m_axi_awaddr``
     - out
     - 40
     - sys
     - Write address (physical).
   * - ``m_axi_awlen``
     - out
     - 8
     - sys
     - Burst length - 1: 3 for a line, 0 for an uncached store.
   * - ``m_axi_awsize``
     - out
     - 3
     - sys
     - 4 (16 bytes) for a line; the access size (0 to 3) for an uncached
       store.
   * - ``m_axi_awburst``
     - out
     - 2
     - sys
     - Always INCR (01): write-backs start at the line address.
   * - ``m_axi_awlock``
     - out
     - 1
     - sys
     - 1 for the exclusive write of a page walk's A/D update (see `Exclusive
       accesses`_), else 0.
   * - ``m_axi_awcache``
     - out
     - 4
     - sys
     - 1111 (write-back, read and write allocate) for write-backs; 0000
       (device, non-bufferable) for uncached stores.
   * - ``m_axi_awprot``
     - out
     - 3
     - sys
     - See `Attributes`_.
   * - ``m_axi_awqos``
     - out
     - 4
     - sys
     - Always 0.
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     - sys
     - Write address handshake.
   * - ``m_axi_wdata``
     - out
     - 128
     - sys
     - Write data.
   * - ``m_axi_wstrb``
     - out
     - 16
     - sys
     - Byte strobes: all ones for a line; the accessed bytes for an uncached
       store.
   * - ``m_axi_wlast``
     - out
     - 1
     - sys
     - Last beat of a burst.
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1, 1
     - sys
     - Write data handshake.
   * - ``m_axi_bid``
     - in
     - 4
     - sys
     - Write response ID.
   * - ``m_axi_bresp``
     - in
     - 2
     - sys
     - OKAY, EXOKAY, SLVERR, DECERR (EXOKAY and OKAY are told apart only for
       an exclusive write; elsewhere EXOKAY counts as OKAY). A response before the
       write's last data beat or for an ID with no write outstanding is a
       protocol violation (see `Errors`_).
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     - sys
     - Write response handshake.
   * - ``m_axi_arid``
     - out
     - 4
     - sys
     - Read address ID (0 to 7; bit 3 is 0).
   * - ``m_axi_araddr``
     - out
     - 40
     - sys
     - Read address (physical); for a line refill the 16-byte aligned address
       of the critical beat.
   * - ``m_axi_arlen``
     - out
     - 8
     - sys
     - 3 for a line refill, 0 for an uncached access.
   * - ``m_axi_arsize``
     - out
     - 3
     - sys
     - 4 for a line and for an uncached instruction fetch; the access size (0
       to 3) for an uncached load.
   * - ``m_axi_arburst``
     - out
     - 2
     - sys
     - WRAP (10) for a line refill (critical beat first), INCR (01) for an
       uncached access.
   * - ``m_axi_arlock``
     - out
     - 1
     - sys
     - 1 for the exclusive read of a page walk's A/D update, else 0.
   * - ``m_axi_arcache``
     - out
     - 4
     - sys
     - 1111 (write-back, read and write allocate) for line refills; 0000
       (device, non-bufferable) for uncached accesses.
   * - ``m_axi_arprot``
     - out
     - 3
     - sys
     - See `Attributes`_.
   * - ``m_axi_arqos``
     - out
     - 4
     - sys
     - Always 0.
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     - sys
     - Read address handshake.
   * - ``m_axi_rid``
     - in
     - 4
     - sys
     - Read data ID.
   * - ``m_axi_rdata``
     - in
     - 128
     - sys
     - Read data.
   * - ``m_axi_rresp``
     - in
     - 2
     - sys
     - Read response per beat (EXOKAY is told apart only for an exclusive
       read).
   * - ``m_axi_rlast``
     - in
     - 1
     - sys
     - Last beat of a burst; early or missing is a protocol violation (see
       `Errors`_).
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     - sys
     - Read data handshake.
   * - ``irq_m_ext``
     - in
     - 1
     - async
     - Machine external interrupt, level, active high (``mip.MEIP``).
   * - ``irq_s_ext``
     - in
     - 1
     - async
     - Supervisor external interrupt, level (ORed into ``mip.SEIP``).
   * - ``irq_m_timer``
     - in
     - 1
     - async
     - Machine timer interrupt, level (``mip.MTIP``).
   * - ``irq_m_soft``
     - in
     - 1
     - async
     - Machine software interrupt, level (``mip.MSIP``).
   * - ``mtime``
     - in
     - 64
     - sys
     - Platform timer value, read by the ``time`` CSR.
   * - ``boot_addr``
     - in
     - 64
     - static
     - PC of the first instruction after reset (bit 0 ignored).
   * - ``hart_id``
     - in
     - 64
     - static
     - Value of ``mhartid``.
   * - ``debug_req``
     - in
     - 1
     - async
     - Halt request from the debug module, level.
   * - ``debug_mode``
     - out
     - 1
     - core
     - The core is in debug mode.
   * - ``debug_halted``
     - out
     - 1
     - core
     - Debug entry is complete (see `Debug`_).
   * - ``trace_valid``
     - out
     - W
     - core
     - Slot i retired (slots 0 to count-1, in program order).
   * - ``trace_retire_count``
     - out
     - 3
     - core
     - Number of retired slots in the record.
   * - ``trace_pc``
     - out
     - W x 64
     - core
     - PC of each retired slot.
   * - ``trace_insn``
     - out
     - W x 32
     - core
     - Instruction bits; a 16-bit RVC parcel in 15:0 with 31:16 zero.
   * - ``trace_rd_valid``
     - out
     - W
     - core
     - The slot wrote a register: an integer register other than ``x0``, or
       an FP register (``trace_rd_fp``).
   * - ``trace_rd_fp``
     - out
     - W
     - core
     - The slot's rd is an FP register (``trace_rd_data`` is its 64 bits, a
       binary32 value NaN-boxed); set only with ``trace_rd_valid``.
   * - ``trace_rd``
     - out
     - W x 5
     - core
     - Destination register number.
   * - ``trace_rd_data``
     - out
     - W x 64
     - core
     - Value written.
   * - ``trace_priv``
     - out
     - 2
     - core
     - Privilege of the retired slots (of the trapping context when no slot
       retired).
   * - ``trace_trap_valid``
     - out
     - 1
     - core
     - A trap is taken after the retired slots.
   * - ``trace_trap_interrupt``
     - out
     - 1
     - core
     - The trap is an interrupt.
   * - ``trace_trap_debug``
     - out
     - 1
     - core
     - The trap goes to debug-module code (debug entry, or an exception or
       ``ebreak`` in debug mode).
   * - ``trace_trap_cause``
     - out
     - 64
     - core
     - ``mcause``/``scause`` value (bit 63 = interrupt); for debug entry, and
       for ``ebreak`` in debug mode, the ``dcsr.cause`` code of the entry (1
       for ``ebreak``, also when ``dcsr`` is not written).
   * - ``trace_trap_tval``
     - out
     - 64
     - core
     - Trap value (0 for interrupts and debug entry).
   * - ``trace_trap_epc``
     - out
     - 64
     - core
     - PC of the trapping instruction, or of the next instruction for an
       interrupt or a halt/step debug entry (the value of ``xepc``/``dpc``).
   * - ``trace_trap_priv``
     - out
     - 2
     - core
     - Privilege the trap enters (3 for debug-module code).
   * - ``test_en``
     - in
     - 1
     - static
     - Scan mode: clock gates open, reset synchronizers bypassed. 0 in
       functional operation.

Memory map
----------

Physical, 40-bit. The same map is used by the core, the test bench and the ISA
simulator that the commit logs are compared with (QEMU's ``virt`` machine), so
one ELF runs on all three.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Range
     - Use
   * - 0x00_0000_0000 to 0x00_7FFF_FFFF
     - I/O region. Uncached; loads and stores are performed one at a time
       when they are the oldest instruction, as single AXI beats. AMOs, LR
       and SC raise access faults here. Instruction fetch raises an
       instruction access fault, except in the debug module page below.
   * - 0x00_0000_0000 to 0x00_0000_0FFF
     - Debug module page, inside the I/O region (``DEBUG_REGION_BASE``,
       ``DEBUG_REGION_LIMIT`` in ``wh_core_pkg``). Instruction fetch is
       allowed and uncached: one 16-byte single-beat read (``ARLEN`` 0,
       ``ARSIZE`` 4) per fetch block, on every fetch, nothing kept in the
       I-cache. Fetch may be speculative, so reads of this page must have no
       side effect. Loads and stores behave as elsewhere in the I/O region.
   * - 0x00_8000_0000 to 0xFF_FFFF_FFFF
     - Cacheable main memory. Programs link at 0x8000_0000; the bench sets
       ``boot_addr`` = 0x8000_0000.

Devices of the test bench (not part of ``wh_core``):

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Address
     - Device
   * - 0x0000_0800
     - Debug module ROM (``DM_HALT_ADDR``, ``DM_EXCEPTION_ADDR`` = 0x808),
       modelled by the debug agent.
   * - 0x0010_0000
     - Test finisher (QEMU ``virt`` "sifive_test"): a 32-bit write of 0x5555
       passes; (code << 16) | 0x3333 fails with code.
   * - 0x0200_0000
     - Timer and software interrupt block at QEMU ``virt``'s CLINT addresses
       (``msip`` at +0x0, ``mtimecmp`` at +0x4000, ``mtime`` at +0xBFF8); it
       drives ``irq_m_soft``, ``irq_m_timer`` and ``mtime``.
   * - 0x1000_0000
     - UART, 16550-compatible transmit register at offset 0.

Addresses that a program produces above the physical address width (bits 63:40
not zero in Bare mode or in M-mode without translation, or a page-table PPN
beyond 40 bits) raise access faults inside the core and never reach the bus.

Reset sequence
--------------

1. Assert ``core_rst_n`` and ``sys_rst_n`` together, with both clocks running,
   for at least 8 ``sys_clk`` cycles. Asserting one reset without the other is
   not supported. Every control output takes its reset value at the first
   rising edge of its clock after assertion: AXI valids low (``rready`` and
   ``bready`` are high: the bridge FIFOs are empty), ``trace_valid`` and
   ``trace_trap_valid`` low, ``debug_mode`` and ``debug_halted`` low.
2. Release the resets in either order; releasing ``sys_rst_n`` no later than
   ``core_rst_n`` avoids a wait. Each is released synchronously after 2 cycles
   of its clock. The core side of the bus interface sends no request into the
   bridge until it has seen the system side out of reset (the synchronized
   system reset status, through ``wh_sync_2ff``), so a core released first
   waits.
3. ``boot_addr`` and ``hart_id`` must be stable before ``core_rst_n`` is
   released and while the core runs.
4. After release the core is in M-mode with the reset values of the registers
   chapter (``mstatus.MIE`` = 0, ``mwhctl`` = 0x1F, ``satp`` Bare), every
   cache, TLB, predictor and the MOP pointer table empty (their valid bits are
   reset flops), and fetches its first instruction from ``boot_addr``. With
   the bench's ``boot_addr`` the first bus transaction is a 4-beat wrapping
   line refill of the line that holds 0x8000_0000 (``ARID`` 0, ``ARADDR``
   0x8000_0000, ``ARBURST`` WRAP, ``ARCACHE`` 1111, ``ARPROT`` 101:
   instruction, secure, privileged).
5. If ``debug_req`` is high when the core leaves reset, the core enters debug
   mode before the first instruction (``dpc`` = ``boot_addr``, cause halt
   request).

Integer registers other than ``x0`` are undefined after reset; the start-up
code writes every register it reads.

Clocks and crossings
--------------------

``core_clk`` and ``sys_clk`` are unrelated; the SDC declares them as
asynchronous clock groups. Every crossing goes through a common cell:

.. list-table::
   :header-rows: 1
   :widths: 26 14 24 36

   * - What
     - From, to
     - Cell
     - Notes
   * - AXI AW, W, AR channels
     - core to sys
     - ``wh_fifo_async``
     - 8 entries, 2-stage synchronizers; one beat a ``sys_clk`` cycle.
   * - AXI B, R channels
     - sys to core
     - ``wh_fifo_async``
     - 8 entries; the R FIFO accepts one beat every ``sys_clk`` cycle
       (``rready`` is low only if it is full).
   * - ``mtime``
     - sys to core
     - ``wh_sync_handshake``
     - 64 bits, sampled whenever the handshake is idle; the core's copy is
       never torn and lags by the handshake round trip.
   * - System reset status
     - sys to core
     - ``wh_sync_2ff``
     - Holds bus requests until the system side is out of reset.
   * - ``irq_*``, ``debug_req``
     - async to core
     - ``wh_sync_2ff``
     - 2 stages; a level must stay stable for at least 3 ``core_clk`` cycles
       to be seen.
   * - ``boot_addr``, ``hart_id``, ``test_en``
     - static
     - none
     - Declared false paths in the SDC.

The AXI outputs come from the read side of the bridge FIFOs (flop storage and
flop pointers, through at most one multiplexer); the AXI inputs go into the
FIFOs' handshake logic. The trace and debug outputs are flop outputs in
``core_clk``.

Timing constraints the integration needs (the SDC in ``syn/`` holds them):
``core_clk`` period 2.5 ns, ``sys_clk`` period 4.0 ns, asynchronous groups;
input and output delays on the AXI ports relative to ``sys_clk`` and on the
trace and debug outputs relative to ``core_clk``; false paths from the static
inputs and into the first synchronizer stage of the asynchronous inputs.

Interrupts
----------

The four interrupt inputs are levels, active high. The interrupt source holds
its level until software clears the cause in the source; the core samples the
level through ``wh_sync_2ff`` and reflects it in ``mip`` two core cycles later.
``irq_s_ext`` is ORed with the software-writable SEIP bit. The timer comparison
is outside the core: ``irq_m_timer`` is the SoC's ``mtime >= mtimecmp``
signal, and ``mtime`` only feeds the ``time`` CSR. The bus-error interrupt
(local interrupt 16) is internal, raised by ``mwhbuserr``. An interrupt that
becomes takeable is taken at the next instruction boundary at commit, except
while the oldest instruction is performing an access with side effects
(uncached access, AMO, SC, CSR write), which finishes and retires first.

Debug
-----

The core implements the execution-based scheme of the RISC-V debug
specification; the debug module (outside the core) provides code and data at
``DM_HALT_ADDR`` and ``DM_EXCEPTION_ADDR`` in the I/O region, readable with
16-byte single-beat reads. Both addresses must lie in the debug module page of
the memory map (0x000 to 0xFFF), the only I/O addresses the core fetches
instructions from; it fetches them uncached, so the I-cache keeps no copy of
code that the debug module changes.

* ``debug_req`` is a level: the core enters debug mode at the next instruction
  boundary after seeing it (cause halt request); the debug module holds it
  until it sees the core halted and releases it before resuming. It is
  ignored in debug mode.
* ``debug_mode`` is 1 from the cycle in which debug entry is taken to the
  cycle after ``dret`` retires.
* ``debug_halted`` is 1 from the cycle in which debug entry is complete (every
  instruction in flight dropped, every committed store written into the
  D-cache, no uncached access outstanding) to the cycle after ``dret``
  retires. It follows ``debug_mode`` by a few cycles.
* Resume is ``dret`` executed from debug-module code; single step and
  ``ebreak`` entry follow ``dcsr`` (registers chapter).

Commit trace port
-----------------

Every ``core_clk`` cycle the port carries one record: the instructions
retired in one commit cycle and the trap taken after them, if any. The
outputs are registered; the record of commit cycle c is on the port in cycle
c+2, all fields together. A cycle with nothing retired and no trap has
``trace_valid`` = 0, ``trace_retire_count`` = 0 and ``trace_trap_valid`` = 0.

* Retired slots are 0 to ``trace_retire_count`` - 1, in program order;
  ``trace_valid`` has exactly those bits set.
* An instruction that traps (exception, ``ecall``, ``ebreak``) does not
  retire: it appears only as the trap record, with ``trace_trap_epc`` = its
  PC. An interrupt taken between two instructions is a trap record with
  ``trace_trap_interrupt`` = 1 after the last retired slot; it may be the only
  content of its record. Each instruction of a pair is its own slot.
* All slots of a record share one privilege (``trace_priv``): a change of
  privilege happens only through a trap or an xRET, which end a commit cycle.
* ``trace_rd_data`` is the value written: the loaded value for loads and LR,
  0 or 1 for SC, the old memory value for AMOs, the old CSR value for CSR
  instructions.

The scoreboard checks the core from this port alone. The commit log text
format, used by the reference-model harness, the trace printer and the
converter of the ISA simulator's log, is one line per retired instruction::

    core   0: <priv> 0x<pc, 16 hex> (0x<insn, 8 hex>)[ x<rd, 2 wide> 0x<data, 16 hex>]

for example ``core   0: 3 0x0000000080000000 (0x00000297) x 5
0x0000000080000000``, and one line per trap::

    core   0: trap cause 0x<16 hex> epc 0x<16 hex> tval 0x<16 hex>

RVC instructions print their 16-bit parcel as ``0x0000xxxx``.

AXI4 usage
----------

IDs
~~~

The bus interface keeps two pools of AXI IDs, 0 to 7 for reads and 0 to 7 for
writes (bit 3 of every ID is 0). A transaction takes the lowest free ID of its
pool when its address is sent (an exclusive write takes the ID of its
exclusive read, waiting until that write ID is free) and returns it with the
last read beat
(``RLAST``) or with the write response, or, after a protocol violation that
leaves it waiting, at the bus interface's violation timeout (`Errors`_). No two outstanding transactions share
an ID, so the slave may complete them in any order and may interleave read
beats of different IDs. The bus interface records, per ID, the requester and
its transaction number and routes the responses by ID. When an ID frees,
waiting requesters are served round-robin.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Requester
     - Pool, at most
     - Transactions
   * - I-cache demand refill or uncached fetch
     - read, 1
     - Line refill (4 beats) or one 16-byte beat from the I/O region.
   * - I-cache next-line prefetch
     - read, 1
     - Line refill into the prefetch buffer.
   * - D-cache MSHRs
     - read, ``dcache_mshrs``
     - Line refills for load misses, committed-store misses (write-allocate),
       page-walker PTE reads and LR/SC/AMO lines.
   * - D-cache head access
     - read, 1
     - Uncached load (one beat of the access size).
   * - D-cache write-back buffer
     - write, ``dcache_wb_entries``
     - Dirty-line write-backs (4 beats), also those of ``fence.i``.
   * - D-cache head access
     - write, 1
     - Uncached store (one beat, byte strobes).
   * - D-cache A/D compare-and-set
     - read 1, then write 1
     - Exclusive read and exclusive write of one PTE (one 8-byte beat each);
       the write takes the AXI ID of the read (`Exclusive accesses`_). The
       uncached engine serves it and the head access one at a time.

The requesters can ask for ``dcache_mshrs`` + 3 reads at once (11 in
vision-host, 5 in bringup-min); the read pool limits the reads outstanding to
8. Writes outstanding are at most ``dcache_wb_entries`` + 1 (5 and 3). No ID is
reserved for a requester, so all 8 read IDs can serve the D-cache while the
I-cache is idle, which the streaming target needs.

Bursts and sizes
~~~~~~~~~~~~~~~~

* Line refills (reads): WRAP, 4 beats of 16 bytes (``ARLEN`` 3, ``ARSIZE``
  4), at the 16-byte aligned address of the critical beat (the beat that holds
  the doubleword of the load, store or walk that missed, or the fetch block of
  the demand fetch; 0 for a next-line prefetch). The beats come in the AXI4
  wrapping order: from the critical beat to the end of the line, then from the
  start of the line. The caches restart the waiting load or fetch from the
  critical beat and fill the rest of the line behind it (the D-cache and
  I-cache chapters).
* Write-backs: INCR, 4 beats of 16 bytes at the line address, in address
  order, all strobes set. A line never crosses a 4 KiB boundary.
* Uncached load and store: one beat (``AxLEN`` 0) of the access size (1, 2, 4
  or 8 bytes, naturally aligned since misaligned accesses trap), at the
  access address; store data and strobes in the byte lanes of address bits
  3:0.
* Uncached fetch: one beat of 16 bytes at the 16-byte-aligned block address.
* Write data follows its address: a W beat of a transaction is presented only
  once its AW has been presented (``AWVALID`` high, or already accepted); W
  never waits for ``AWREADY``, which the AXI4 handshake dependency rules
  forbid. W beats are in AW order without interleaving.

Attributes
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Transaction
     - ``AxCACHE``
     - ``AxPROT`` (bit 2 instruction, bit 1 non-secure, bit 0 privileged)
   * - I-cache refill, next-line prefetch
     - 1111
     - bit 2 = 1; bit 1 = 0; bit 0 = 1 if the demand fetch that started it
       ran in S, M or debug mode, 0 for U (a prefetch takes the privilege of
       the fetch whose miss or prefetch hit queued it).
   * - D-cache refill for a load, a committed store, LR, SC or an AMO
     - 1111
     - bit 2 = 0; bit 1 = 0; bit 0 = 1 if the effective privilege of the
       access that allocated the MSHR (with MPRV, also in debug mode) is S or
       M, 0 for U. Later accesses that merge into the MSHR do not change it.
   * - D-cache refill for a page-table walk (PTE read, A/D update)
     - 1111
     - bit 2 = 0; bit 1 = 0; bit 0 = 1 (walks are privileged).
   * - Write-back of a dirty line (eviction, ``fence.i`` clean)
     - 1111
     - bit 2 = 0; bit 1 = 0; bit 0 = 1 (the cache's own transfer; the line
       may hold data of several privileges).
   * - Uncached load, store
     - 0000
     - bit 2 = 0; bit 1 = 0; bit 0 = 1 if the effective privilege (with
       MPRV) is S or M, 0 for U.
   * - Exclusive read and write of a PTE (A/D update), ``AxLOCK`` = 1
     - 0000
     - bit 2 = 0; bit 1 = 0; bit 0 = 1 (walks are privileged).
   * - Uncached fetch (debug module page)
     - 0000
     - bit 2 = 1; bit 1 = 0; bit 0 = 1 if fetching in S, M or debug mode,
       0 for U.

``AxCACHE`` follows the memory map: every line transfer is to cacheable
memory and every single beat, except the exclusive pair of an A/D update, to
the I/O region, so the bus interface sets ``AxCACHE`` from the transfer kind
(line: 1111, single: 0000). The exclusive pair goes to cacheable memory as
device non-bufferable (0000): it must reach the exclusive monitor, and its
response must come from there, not from a buffer or a system cache. The privilege
of a committed store's refill is the effective privilege in force when the
store drains from the store queue into the D-cache; a store that drains after
a trap or an xRET changed the privilege takes the new one (known issue).

The core has no security state and issues every access as secure
(``AxPROT`` bit 1 = 0); an SoC that needs non-secure accesses sets the bit in
its interconnect. ``AxQOS`` is always 0. ``AxLOCK`` is 1 only for the
exclusive pair of an A/D update; LR/SC and AMOs are performed inside the
D-cache (atomic with respect to this core only), and AMOs to the I/O region
are refused.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

The hardware update of the A and D bits of a PTE must be atomic with respect
to every other access to the PTE (the privileged architecture, on the
hardware update of A and D). The D-cache is not coherent, so the core makes
the update at memory with an AXI4 exclusive pair (AXI4 specification,
"Exclusive accesses"): it first writes its copy of the PTE's line back (if
dirty) and invalidates it, waits for that write's response, then issues an
exclusive read of the PTE (``ARLOCK`` = 1, ``ARLEN`` 0, ``ARSIZE`` 3, 8-byte
aligned, ``ARCACHE`` 0000, privileged data) and, if the value is the one the
walk checked, an exclusive write of the new value with the same AXI ID and
attributes (``AWLOCK`` = 1, one beat, 8 strobes). At most one exclusive pair
is outstanding; nothing else of the core writes the PTE's line between the
read and the write.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Response
     - Core
   * - Read EXOKAY, write EXOKAY
     - The update is made.
   * - Read EXOKAY, value changed
     - No write; the walk starts again and reads the current PTE.
   * - Read EXOKAY, write OKAY
     - The slave wrote nothing (another master wrote the location since the
       read): the walk starts again. After 16 such answers in a row the walk
       ends in an access fault instead (the cause is the interconnect, not the
       program), which is kept in the L1 TLB (`Errors`_).
   * - Read OKAY (no exclusive support at the address)
     - If the value is the one the walk checked, an ordinary write
       (``AWLOCK`` = 0) of the new value follows: the update is then atomic
       only with respect to this core, not to other masters. The core makes
       progress; it never loops on such a slave.
   * - SLVERR or DECERR on either
     - Access fault on the walk, kept in the L1 TLB (`Errors`_).

What the interconnect must provide: an exclusive monitor (AXI4 exclusive
access support) for the memory that holds page tables, keyed on the core's
master port and AXI ID, for single 8-byte accesses; a slave or interconnect
without it must answer OKAY to the exclusive read (the AXI4 rule for slaves
that do not support exclusive accesses), and then another master's write to a
PTE can still be lost against a hardware A/D update. No system cache may
absorb the exclusive pair (``AxCACHE`` 0000 is non-modifiable,
non-bufferable). Another master that changes a PTE must do so with one write
of the whole doubleword (or an exclusive pair of its own), and software must
follow the change with ``sfence.vma`` on this core.

What stays non-coherent: every other access. Loads, stores, LR/SC, AMOs and
the PTE reads of page walks use the D-cache's copies; instruction fetch the
I-cache's. Data written by another master to a cacheable line that this core
holds is not seen until the line leaves the cache, and a dirty line's
write-back overwrites whatever another master wrote to the same line. The core
has no cache-maintenance instructions (``fence.i`` writes every dirty D-cache
line back and invalidates the I-cache, but invalidates no D-cache line), so
memory shared with DMA engines or other processors belongs in the I/O region
(uncached, see `Memory map`_), or its sharing needs a protocol that never lets
the core cache a line that another master writes.

Ordering the core relies on
~~~~~~~~~~~~~~~~~~~~~~~~~~~

None between IDs. The core orders its own transactions: a refill of a line
that is in the write-back buffer is requested only after that line's write
response; uncached accesses are performed one at a time, in program order,
and an uncached store waits for its write response before it retires; the
exclusive read of an A/D update is issued only after the write response of
any write-back of its line. The core is coherent with no other master (see
`Exclusive accesses`_ for what is atomic with respect to them): memory shared
with DMA engines belongs in the I/O region.

Back-pressure
~~~~~~~~~~~~~

The slave may hold ``AWREADY``, ``WREADY`` and ``ARREADY`` low for any time.
The core holds ``RREADY`` and ``BREADY`` high except while the bridge FIFO on
that channel is full; every requester reserves its buffer before it asks, so
responses never wait on the core's pipeline.

Errors
~~~~~~

SLVERR and DECERR on any beat of a read mark the whole transaction failed; a
failed line is not allocated. A load or fetch that was already answered from
an earlier beat without error (early restart) keeps that data; the accesses
that need the failing beat or a later one take the access fault. The core reports them as listed in the
architecture chapter's section on errors: as the matching access fault on the
instruction that needed the access (fetch, load, page walk, uncached load or
store, LR/SC/AMO), or, for a write-back or a refill into which committed
stores merged their bytes (which are then lost), in ``mwhbuserr`` with local
interrupt 16. EXOKAY is treated as OKAY
except on the exclusive pair of an A/D update (`Exclusive accesses`_).
An access fault of a page walk is kept in the L1 TLB of the port that walked,
as a negative entry for the region of the page-table level where the walk
stopped (the page itself when it stopped at its leaf): later accesses of that
region fault without a walk until ``sfence.vma`` covers it or the entry is
replaced.
Protocol violations of the slave corrupt no state. The bus interface checks
every response against its outstanding transactions: per read ID the number
of beats of the burst, per write ID whether the write's last data beat has
been transferred at the port (on the system side of the bridge, through
``wh_axi_wr_track``). A violating response is dropped, recorded in
``mwhbuserr`` with a cause of its own (the AXI ID in ``LINE`` bits 3:0) and
raises local interrupt 16:

.. list-table::
   :header-rows: 1
   :widths: 34 10 56

   * - Violation
     - CAUSE
     - Effect
   * - Read data with an ID that has no read outstanding (or ID bit 3 set)
     - 2
     - The beat is dropped.
   * - ``RLAST`` on a beat before the burst's last one
     - 3
     - The transaction ends failed: its requester gets the beat as its last
       one with the error flag (no data of it is used, the line is not
       installed, a waiting access takes an access fault as for SLVERR),
       and the ID is free again.
   * - The burst's last beat without ``RLAST``
     - 4
     - The transaction ends failed for its requester as above; its further
       beats are dropped without a report until a beat with ``RLAST`` ends
       the slave's burst, or at the latest until the violation timeout (1,025
       to 2,048 cycles), when the ID is free again.
   * - Write response with an ID that has no write outstanding
     - 5
     - The response is dropped.
   * - Write response before the write's last data beat was transferred
     - 6
     - The response is dropped; the W burst is still sent in full. The write
       completes with the slave's next response for that ID after its data,
       or, if none comes before the violation timeout (1,025 to 2,048 cycles
       after the early response), with the error flag once its data has been
       sent; the ID is then free.

One violation is recorded a cycle; a second one of the same cycle, or any
while ``mwhbuserr.VALID`` is set, sets ``OVERFLOW``. No protocol violation
keeps an ID, a write-back entry or a request in use for good (bus interface
chapter, "Protocol violations of the slave"). Not detected: a late beat or
response that arrives after its ID was released and reused is taken as part
of the new transaction; a slave that never answers a legal request holds that
ID (there is no general response timeout).

Software interface
------------------

``sw/`` holds what firmware needs to use the core's own registers: the register
header ``sw/wh_core_regs.h`` (C and assembly; CSR numbers of the custom CSRs
``mwhctl`` and ``mwhbuserr`` and of the counter, Sscofpmf and trigger CSRs, their
fields, the bus-error causes, every performance event number and the top-down
classes, hand-written from the registers chapter) and a freestanding driver
``sw/wh_pmu.h`` and ``sw/wh_pmu.c`` (no C library) that programs, starts, stops and
reads up to eight events on ``mhpmcounter3`` to ``mhpmcounter10`` with their mode
inhibits, computes a top-down CPI stack from events 80 to 85 in integer arithmetic,
and reads, clears and decodes ``mwhbuserr`` in the handler of the bus-error
interrupt (local interrupt 16, see `Errors`_). Its functions that access CSRs run in
M-mode. To build it into firmware: ``-I sw`` and ``sw/wh_pmu.c`` compiled with the
program for RV64 with M (``sw/README.rst``). The directed test programs are built
against both, and the driver is tested on the core by the top-level tests
``top_vision_host_sw_pmu`` and ``top_bringup_min_sw_pmu``; ``mwhbuserr`` decoding is
tested there on constructed values only, not on a recorded bus error.
