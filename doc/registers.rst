Registers
=========

This chapter lists every control and status register (CSR) that ``wh_core``
implements, with its address, access, reset value, fields and the legal-value
behaviour chosen where the RISC-V specifications leave it to the
implementation. It follows *The RISC-V Instruction Set Manual, Volume II:
Privileged Architecture*, version 1.12 (chapters "Machine-Level ISA",
"Supervisor-Level ISA" and "Control and Status Registers (CSRs)"), and *RISC-V
External Debug Support*, version 1.0 (chapters "Core Debug" and "Sdtrig"),
and the *RISC-V Count Overflow and Mode-Based Filtering Extension* (Sscofpmf),
version 1.0. Encodings and field layouts are named in ``wh_isa_pkg``.

Status: written before the RTL (the Sscofpmf fields, the events 24, 31, 36, 50,
59 and 80 to 93 and the triggers before their RTL).

Software sees these registers through ``sw/``: the register header
``sw/wh_core_regs.h`` names, for C and assembly, the CSR numbers of the custom,
counter, Sscofpmf and trigger CSRs, the ``mwhctl`` and ``mwhbuserr`` fields and
causes, every event number with the top-down classes, and the ``mcontrol6``
fields; it is hand-written from this chapter, each group citing its section, and
where the two disagree this chapter holds. ``sw/wh_pmu.h`` is a small driver for
the counters, the top-down CPI stack and ``mwhbuserr`` (integration chapter,
section "Software interface").

Conventions
-----------

Access:

* ``MRW``, ``MRO``: read/write, read-only, accessible in M-mode.
* ``SRW``: read/write, accessible in S-mode and M-mode.
* ``URO``: read-only, accessible in every mode, subject to the counter-enable
  registers.
* ``URW``: read/write, accessible in every mode, subject to ``mstatus.FS``.
* ``DRW``: read/write, accessible only in debug mode.

Field access: ``RW`` (written as given), ``WARL`` (any value may be written; the
field holds the legalized value stated), ``RO`` (writes ignored), ``0`` (reads
zero, writes ignored).

Reset: the value after ``core_rst_n`` is released. "Not reset" marks a data
register whose content is undefined until software writes it; software and the
reference model must not read it earlier.

Access rules
------------

A CSR instruction raises an illegal-instruction exception, and changes no
state, when:

* the address is not implemented (see `Registers not implemented`_);
* the current privilege is below the one encoded in address bits 9:8;
* it writes a register whose address bits 11:10 are ``11`` (read-only); a
  ``csrrs`` or ``csrrc`` with ``rs1`` = ``x0`` and the immediate forms with a
  zero immediate do not write and are legal on read-only registers;
* it accesses a debug CSR (0x7B0 to 0x7B3) outside debug mode;
* it accesses ``satp`` in S-mode while ``mstatus.TVM`` = 1;
* it accesses a counter (``cycle``, ``time``, ``instret``,
  ``hpmcounterN``) from S-mode while the ``mcounteren`` bit is 0, or from
  U-mode while the ``mcounteren`` or the ``scounteren`` bit is 0;
* it accesses ``fflags``, ``frm`` or ``fcsr`` (read or write, in any mode)
  while ``mstatus.FS`` is Off.

CSR instructions execute when they are the oldest instruction in the ROB
(issue port P0) and are serializing: the pipeline is flushed after they
retire, so a written value applies to every later instruction. ``csrrw`` with
``rd`` = ``x0`` does not read; no CSR has a read side effect.

Summary
-------

.. list-table::
   :header-rows: 1
   :widths: 14 20 8 22 36

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x001
     - ``fflags``
     - URW
     - 0
     - FP accrued exception flags (illegal while ``mstatus.FS`` is Off)
   * - 0x002
     - ``frm``
     - URW
     - 0
     - FP dynamic rounding mode (illegal while ``mstatus.FS`` is Off)
   * - 0x003
     - ``fcsr``
     - URW
     - 0
     - ``{frm, fflags}`` (illegal while ``mstatus.FS`` is Off)
   * - 0x100
     - ``sstatus``
     - SRW
     - 0x0000_0002_0000_0000
     - Restricted view of ``mstatus``
   * - 0x104
     - ``sie``
     - SRW
     - 0
     - Restricted view of ``mie``
   * - 0x105
     - ``stvec``
     - SRW
     - 0
     - S trap vector
   * - 0x106
     - ``scounteren``
     - SRW
     - 0
     - U-mode counter access enables
   * - 0x10A
     - ``senvcfg``
     - SRW
     - 0
     - S environment configuration, all fields 0
   * - 0x140
     - ``sscratch``
     - SRW
     - not reset
     - S scratch
   * - 0x141
     - ``sepc``
     - SRW
     - not reset
     - S exception PC
   * - 0x142
     - ``scause``
     - SRW
     - 0
     - S trap cause
   * - 0x143
     - ``stval``
     - SRW
     - not reset
     - S trap value
   * - 0x144
     - ``sip``
     - SRW
     - 0
     - Restricted view of ``mip``
   * - 0x180
     - ``satp``
     - SRW
     - 0 (Bare)
     - Translation mode, ASID, root page table
   * - 0x300
     - ``mstatus``
     - MRW
     - 0x0000_000A_0000_0000
     - Machine status
   * - 0x301
     - ``misa``
     - MRW
     - 0x8000_0000_0014_112D
     - ISA: RV64 I M A F D C S U; writes ignored
   * - 0x302
     - ``medeleg``
     - MRW
     - 0
     - Exception delegation to S
   * - 0x303
     - ``mideleg``
     - MRW
     - 0
     - Interrupt delegation to S
   * - 0x304
     - ``mie``
     - MRW
     - 0
     - Interrupt enables
   * - 0x305
     - ``mtvec``
     - MRW
     - 0
     - M trap vector
   * - 0x306
     - ``mcounteren``
     - MRW
     - 0
     - S/U-mode counter access enables
   * - 0x30A
     - ``menvcfg``
     - MRW
     - 0
     - M environment configuration, all fields 0
   * - 0x320
     - ``mcountinhibit``
     - MRW
     - 0
     - Counter inhibit
   * - 0x323 to 0x32A
     - ``mhpmevent3`` to ``mhpmevent10``
     - MRW
     - 0
     - Event selectors, overflow flags and mode-inhibit bits (Sscofpmf)
   * - 0x32B to 0x33F
     - ``mhpmevent11`` to ``mhpmevent31``
     - MRW
     - 0
     - Read-only zero
   * - 0x340
     - ``mscratch``
     - MRW
     - not reset
     - M scratch
   * - 0x341
     - ``mepc``
     - MRW
     - not reset
     - M exception PC
   * - 0x342
     - ``mcause``
     - MRW
     - 0
     - M trap cause
   * - 0x343
     - ``mtval``
     - MRW
     - not reset
     - M trap value
   * - 0x344
     - ``mip``
     - MRW
     - 0 (software bits)
     - Interrupt pending
   * - 0x3A0, 0x3A2 ... 0x3AE
     - ``pmpcfg0``, ``pmpcfg2`` ... ``pmpcfg14``
     - MRW
     - 0
     - Read-only zero (no PMP entries)
   * - 0x3B0 to 0x3EF
     - ``pmpaddr0`` to ``pmpaddr63``
     - MRW
     - 0
     - Read-only zero (no PMP entries)
   * - 0x7A0
     - ``tselect``
     - MRW
     - 0
     - Trigger select (4 triggers)
   * - 0x7A1
     - ``tdata1``
     - MRW
     - 0xF000_0000_0000_0000
     - Selected trigger's control (``mcontrol6``, or type 15 when disabled)
   * - 0x7A2
     - ``tdata2``
     - MRW
     - 0
     - Selected trigger's compare address
   * - 0x7A3
     - ``tdata3``
     - MRW
     - 0
     - Read-only zero (no ``textra`` matching)
   * - 0x7A4
     - ``tinfo``
     - MRW
     - 0x0000_0000_0100_8040
     - Trigger types supported (6 and 15), version 1; writes ignored
   * - 0x7B0
     - ``dcsr``
     - DRW
     - 0x4000_0413
     - Debug control and status
   * - 0x7B1
     - ``dpc``
     - DRW
     - not reset
     - Debug PC
   * - 0x7B2
     - ``dscratch0``
     - DRW
     - not reset
     - Debug scratch 0
   * - 0x7B3
     - ``dscratch1``
     - DRW
     - not reset
     - Debug scratch 1
   * - 0x7C0
     - ``mwhctl``
     - MRW
     - 0x1F
     - Feature enables (custom)
   * - 0x7C1
     - ``mwhbuserr``
     - MRW
     - 0
     - Imprecise bus-error status (custom)
   * - 0xB00
     - ``mcycle``
     - MRW
     - 0
     - Cycle counter
   * - 0xB02
     - ``minstret``
     - MRW
     - 0
     - Retired-instruction counter
   * - 0xB03 to 0xB0A
     - ``mhpmcounter3`` to ``mhpmcounter10``
     - MRW
     - 0
     - Programmable counters
   * - 0xB0B to 0xB1F
     - ``mhpmcounter11`` to ``mhpmcounter31``
     - MRW
     - 0
     - Read-only zero
   * - 0xC00
     - ``cycle``
     - URO
     - 0
     - Alias of ``mcycle``
   * - 0xC01
     - ``time``
     - URO
     - (input)
     - Core's copy of the ``mtime`` input
   * - 0xC02
     - ``instret``
     - URO
     - 0
     - Alias of ``minstret``
   * - 0xC03 to 0xC0A
     - ``hpmcounter3`` to ``hpmcounter10``
     - URO
     - 0
     - Aliases of ``mhpmcounter3`` to ``mhpmcounter10``
   * - 0xC0B to 0xC1F
     - ``hpmcounter11`` to ``hpmcounter31``
     - URO
     - 0
     - Read zero in M-mode; illegal in S/U (enable bits are 0)
   * - 0xDA0
     - ``scountovf``
     - SRO
     - 0
     - Overflow flags of ``mhpmcounter3`` to ``mhpmcounter10`` (Sscofpmf)
   * - 0xF11
     - ``mvendorid``
     - MRO
     - 0
     - No JEDEC vendor ID
   * - 0xF12
     - ``marchid``
     - MRO
     - 0
     - Architecture ID not allocated
   * - 0xF13
     - ``mimpid``
     - MRO
     - 0
     - Implementation version not given
   * - 0xF14
     - ``mhartid``
     - MRO
     - ``hart_id`` input
     - Hart ID
   * - 0xF15
     - ``mconfigptr``
     - MRO
     - 0
     - No configuration structure

Machine information registers
-----------------------------

``mvendorid``, ``marchid``, ``mimpid`` and ``mconfigptr`` read 0. ``mhartid``
reads the ``hart_id`` input, which is static while the core is out of reset.

``misa`` (0x301)
----------------

Reads 0x8000_0000_0014_112D: MXL (bits 63:62) = 2 (64-bit), and the extension
bits A (0), C (2), D (3), F (5), I (8), M (12), S (18) and U (20). Writes are
ignored: no extension can be disabled (F and D are made unusable by
``mstatus.FS`` = Off instead), and MXL is fixed.

``mstatus`` (0x300) and ``sstatus`` (0x100)
-------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning and chosen behaviour
   * - 0
     - WPRI
     - 0
     - 0
     -
   * - 1
     - SIE
     - RW
     - 0
     - S-mode interrupt enable. Also in ``sstatus``.
   * - 2
     - WPRI
     - 0
     - 0
     -
   * - 3
     - MIE
     - RW
     - 0
     - M-mode interrupt enable.
   * - 4
     - WPRI
     - 0
     - 0
     -
   * - 5
     - SPIE
     - RW
     - 0
     - SIE before the last trap into S. Also in ``sstatus``.
   * - 6
     - UBE
     - 0
     - 0
     - U-mode data accesses are little-endian. Also in ``sstatus``.
   * - 7
     - MPIE
     - RW
     - 0
     - MIE before the last trap into M.
   * - 8
     - SPP
     - RW
     - 0
     - Privilege before the last trap into S (0 U, 1 S). Also in
       ``sstatus``.
   * - 10:9
     - VS
     - 0
     - 0
     - No vector unit. Also in ``sstatus``.
   * - 12:11
     - MPP
     - WARL
     - 0
     - Privilege before the last trap into M: 0 (U), 1 (S), 3 (M). A write of
       2 leaves the field unchanged.
   * - 14:13
     - FS
     - WARL
     - 0
     - State of the F and D extensions: 0 Off, 1 Initial, 2 Clean, 3 Dirty;
       every value is legal and kept as written. While FS is Off every F and D
       instruction (FP loads and stores included) and every access to
       ``fflags``, ``frm`` and ``fcsr`` raises an illegal-instruction
       exception. FS becomes Dirty when an instruction that writes FP state
       retires: every F and D instruction except FSW, FSD, FMV.X.W, FMV.X.D
       and FCLASS (whether or not its result changes a register or a flag),
       and every write of ``fflags``, ``frm`` or ``fcsr``. Nothing sets it to
       Initial or Clean but software. Reset Off. Also in ``sstatus``
       (readable and writable).
   * - 16:15
     - XS
     - 0
     - 0
     - No other extension state. Also in ``sstatus``.
   * - 17
     - MPRV
     - RW
     - 0
     - Loads and stores use the privilege in MPP. Cleared by ``mret``,
       ``sret`` and ``dret`` when they return to a mode below M.
   * - 18
     - SUM
     - RW
     - 0
     - S-mode may access U pages. Also in ``sstatus``.
   * - 19
     - MXR
     - RW
     - 0
     - Loads from executable-only pages allowed. Also in ``sstatus``.
   * - 20
     - TVM
     - RW
     - 0
     - ``satp`` access and ``sfence.vma`` in S-mode are illegal.
   * - 21
     - TW
     - RW
     - 0
     - ``wfi`` in S-mode is illegal (the time limit is 0). ``wfi`` in U-mode is
       always illegal.
   * - 22
     - TSR
     - RW
     - 0
     - ``sret`` in S-mode is illegal.
   * - 31:23
     - WPRI
     - 0
     - 0
     -
   * - 33:32
     - UXL
     - RO
     - 2
     - U-mode XLEN = 64. Also in ``sstatus``.
   * - 35:34
     - SXL
     - RO
     - 2
     - S-mode XLEN = 64.
   * - 36
     - SBE
     - 0
     - 0
     - S-mode data accesses are little-endian.
   * - 37
     - MBE
     - 0
     - 0
     - M-mode data accesses are little-endian.
   * - 62:38
     - WPRI
     - 0
     - 0
     -
   * - 63
     - SD
     - RO
     - 0
     - FS = Dirty (VS and XS are 0, so FS is the only state it summarizes).
       Also in ``sstatus``.

Writable bits of ``mstatus``: SIE, MIE, SPIE, MPIE, SPP, MPP, FS, MPRV, SUM,
MXR, TVM, TW, TSR (write mask 0x0000_0000_007E_79AA, MPP legalized). ``sstatus``
reads SIE, SPIE, UBE, SPP, VS, FS, XS, SUM, MXR, UXL and SD of ``mstatus`` and
writes SIE, SPIE, SPP, FS, SUM and MXR (write mask 0x0000_0000_000C_6122); its
other bits read 0. ``ustatus`` does not exist. The reset value of ``mstatus``
is 0x0000_000A_0000_0000 (FS Off); with FS Dirty, ``mstatus`` reads bit 63 and
bits 14:13 set.

Floating-point registers: ``fflags`` (0x001), ``frm`` (0x002), ``fcsr`` (0x003)
-------------------------------------------------------------------------------

These follow the F chapter of *The RISC-V Instruction Set Manual, Volume I:
Unprivileged ISA* (section "Floating-Point Control and Status Register"). All
three are user-level read/write registers; every access to them, read or
write, is illegal while ``mstatus.FS`` is Off, and every write (a ``csrrw``, or
a ``csrrs``/``csrrc`` that writes) sets ``mstatus.FS`` to Dirty.

.. list-table::
   :header-rows: 1
   :widths: 14 10 10 8 58

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning and chosen behaviour
   * - ``fcsr``
     - 4:0
     - fflags
     - 0
     - Accrued exception flags, bit 4 to bit 0: NV (invalid operation), DZ
       (divide by zero), OF (overflow), UF (underflow), NX (inexact). An F or
       D instruction that retires ORs the flags it raised into this field; an
       instruction that does not retire (trapped, killed, flushed) raises
       none. A CSR instruction that reads the field after an F or D
       instruction in program order sees that instruction's flags.
   * - ``fcsr``
     - 7:5
     - frm
     - 0
     - Dynamic rounding mode: 0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM. Any value
       0 to 7 is written and read back; an F or D instruction with rm = DYN
       (7) raises an illegal-instruction exception while frm holds 5, 6 or 7.
   * - ``fcsr``
     - 63:8
     - 0
     - 0
     - Reserved: read 0, writes ignored.

``fflags`` reads the accrued flags in bits 4:0 (bits 63:5 read 0) and writes
only them. ``frm`` reads the rounding mode in bits 2:0 (bits 63:3 read 0) and
writes only them. ``fcsr`` reads ``{56 zeros, frm, fflags}`` and writes both
fields from bits 7:0. Writes of ``frm`` (through ``frm`` or ``fcsr``) take
effect for the instructions after the CSR instruction (it is serializing).

Trap vectors: ``mtvec`` (0x305) and ``stvec`` (0x105)
-----------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 70

   * - Bits
     - Field
     - Access
     - Meaning and chosen behaviour
   * - 1:0
     - MODE
     - WARL
     - 0 direct (every trap to BASE), 1 vectored (interrupts to BASE + 4 x
       cause, exceptions to BASE). Bit 1 is hardwired 0, so a write of 2 gives
       0 and a write of 3 gives 1.
   * - 63:2
     - BASE
     - RW
     - Vector base, 4-byte aligned. No further alignment is required in
       vectored mode.

Reset value 0 (direct, base 0).

Delegation: ``medeleg`` (0x302) and ``mideleg`` (0x303)
-------------------------------------------------------

``medeleg`` writable bits (write mask 0xB3FF): 0 instruction address
misaligned (never raised, since IALIGN is 16), 1 instruction access fault, 2
illegal instruction, 3 breakpoint, 4 load address misaligned, 5 load access
fault, 6 store/AMO address misaligned, 7 store/AMO access fault, 8 ecall from
U, 9 ecall from S, 12 instruction page fault, 13 load page fault, 15
store/AMO page fault. Bits 10, 11 (ecall from M), 14 and 16 to 63 read 0.

``mideleg`` writable bits (write mask 0x2222): 1 SSI, 5 STI, 9 SEI, 13 LCOFI
(local counter overflow). Bits 3 (MSI), 7 (MTI), 11 (MEI), 16 (MBEI) and all
others read 0: machine-level interrupts and the bus-error interrupt are always
taken in M-mode.

An exception is delegated when its ``medeleg`` bit is set and it occurs in
S-mode or U-mode; a trap is never taken from M-mode into S-mode. An interrupt
whose ``mideleg`` bit is set is handled in S-mode.

Interrupts: ``mip`` (0x344), ``mie`` (0x304), ``sip`` (0x144), ``sie`` (0x104)
------------------------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 10 38 46

   * - Bit
     - Name
     - ``mip`` source and access
     - ``mie`` / ``sip`` / ``sie``
   * - 1
     - SSI
     - Software bit, RW from M (and from S through ``sip`` when delegated).
     - ``mie`` RW. ``sip``/``sie`` alias the ``mip``/``mie`` bit when
       ``mideleg`` bit 1 is set, else read 0.
   * - 3
     - MSI
     - ``irq_m_soft`` input (synchronized), RO.
     - ``mie`` RW.
   * - 5
     - STI
     - Software bit, RW from M only (no Sstc extension).
     - ``mie`` RW. ``sip`` RO alias / ``sie`` RW alias when ``mideleg`` bit 5
       is set, else 0.
   * - 7
     - MTI
     - ``irq_m_timer`` input (synchronized), RO.
     - ``mie`` RW.
   * - 9
     - SEI
     - Read value: software bit OR ``irq_s_ext`` input (synchronized). A write
       sets the software bit; ``csrrs`` and ``csrrc`` modify the software bit
       only.
     - ``mie`` RW. ``sip`` RO alias / ``sie`` RW alias when ``mideleg`` bit 9
       is set, else 0.
   * - 11
     - MEI
     - ``irq_m_ext`` input (synchronized), RO.
     - ``mie`` RW.
   * - 13
     - LCOFI
     - Local counter-overflow interrupt (Sscofpmf). Software bit, RW from M;
       set by the hardware when a programmable counter overflows while its
       ``mhpmevent.OF`` is 0 (see `Counter overflow`_); cleared only by
       software.
     - ``mie`` RW (LCOFIE). ``sip``/``sie`` RW alias of the ``mip``/``mie``
       bit when ``mideleg`` bit 13 is set, else read 0 (writes ignored).
   * - 16
     - MBEI
     - ``mwhbuserr.VALID``, RO (cleared by clearing ``mwhbuserr``).
     - ``mie`` RW (local interrupt 16 enable).

All other bits read 0. ``mie`` write mask 0x1_2AAA; ``mip`` write mask 0x2222.
``sip`` writes SSIP and LCOFIP, each only when delegated; ``sie`` writes the
delegated bits of ``mie``. A software write of LCOFIP and a hardware overflow
in the same cycle: the overflow is applied after the write (the bit is set).

An interrupt is pending-and-enabled when its ``mip`` and ``mie`` bits are both
set. A non-delegated interrupt is taken when the hart runs below M, or in M
with ``mstatus.MIE`` = 1. A delegated interrupt is taken when the hart runs in
U, or in S with ``mstatus.SIE`` = 1; never in M. No interrupt is taken in
debug mode or while single-stepping (``dcsr.stepie`` = 0). Among the
interrupts that can be taken, the priority is MBEI, MEI, MSI, MTI, SEI, SSI,
STI, LCOFI (highest first; LCOFI is the lowest, as Sscofpmf suggests for the
local counter-overflow interrupt); an interrupt to M precedes one to S. The interrupt
inputs reach ``mip`` two core cycles after they change (``wh_sync_2ff``).

Trap handling registers
-----------------------

``mscratch``, ``sscratch`` (not reset): 64 bits, RW, no effect on the
hardware.

``mepc``, ``sepc`` (not reset): bits 63:1 RW; bit 0 reads 0 (instructions are
2-byte aligned). Written with the PC of the trapping instruction, or for an
interrupt with the PC of the next instruction to retire.

``mcause``, ``scause`` (reset 0): bit 63 interrupt, bits 4:0 exception or
interrupt code; bits 62:5 read 0. Software writes are stored in the same bits
(WLRL: software writes only legal codes).

``mtval``, ``stval`` (not reset): 64 bits, RW. Written at trap entry as in the
table below.

Exception codes and trap values:

.. list-table::
   :header-rows: 1
   :widths: 8 36 56

   * - Code
     - Exception
     - ``xtval`` written with
   * - 1
     - Instruction access fault
     - Virtual address of the parcel that faulted (PC + 2 for the second
       half of an instruction that straddles a page or an error boundary)
   * - 2
     - Illegal instruction
     - The instruction bits; an RVC parcel zero-extended from 16 bits
   * - 3
     - Breakpoint (``ebreak``, ``c.ebreak``; a trigger with ``action`` = 0)
     - PC of the ``ebreak``; for a trigger, the address it matched: the PC of
       the instruction (execute) or the access's virtual address (load,
       store; see `Triggers`_)
   * - 4
     - Load address misaligned
     - Effective virtual address
   * - 5
     - Load access fault
     - Effective virtual address
   * - 6
     - Store/AMO address misaligned
     - Effective virtual address
   * - 7
     - Store/AMO access fault
     - Effective virtual address
   * - 8, 9, 11
     - Environment call from U, S, M
     - 0
   * - 12
     - Instruction page fault
     - Virtual address of the parcel that faulted (as for code 1)
   * - 13
     - Load page fault
     - Effective virtual address
   * - 15
     - Store/AMO page fault
     - Effective virtual address

Interrupt codes: 1 SSI, 3 MSI, 5 STI, 7 MTI, 9 SEI, 11 MEI, 13 LCOFI, 16 MBEI;
the trap value is 0. Code 0 (instruction address misaligned) is never raised.
Synchronous exceptions of one instruction follow the priority of the
privileged architecture's table of synchronous exception priorities
(instruction address breakpoint, instruction page fault, instruction access
fault, illegal instruction / ecall / ebreak, load/store/AMO address breakpoint,
address misaligned, page fault, access fault).

Illegal-instruction sources: undefined or reserved encodings (including the
all-zero parcel), every F and D instruction, also in RVC form, while
``mstatus.FS`` is Off, an F or D instruction with rm = DYN while ``frm`` holds
5, 6 or 7, the CSR access rules above, ``mret`` below M, ``sret`` in U or in S with TSR, ``sfence.vma``
in U or in S with TVM, ``wfi`` in U or in S with TW, ``dret`` outside debug
mode.

Trap entry into M: ``mepc``, ``mcause``, ``mtval`` written; MPIE = MIE, MIE =
0, MPP = previous privilege; privilege = M; PC = ``mtvec``. Trap entry into S:
``sepc``, ``scause``, ``stval``; SPIE = SIE, SIE = 0, SPP = previous privilege;
privilege = S; PC = ``stvec``. ``mret``: privilege = MPP, MIE = MPIE, MPIE =
1, MPP = 0 (U), MPRV = 0 if MPP was not M, PC = ``mepc``. ``sret``: privilege
= SPP, SIE = SPIE, SPIE = 1, SPP = 0, MPRV = 0, PC = ``sepc``. Trap entry
(exception, interrupt, debug entry) clears the LR reservation.

WFI: ``wfi`` waits at the ROB head until an interrupt is pending-and-enabled
in ``mip``/``mie`` (whatever the global enables and delegation) or a debug
request arrives; it then retires, and a takeable interrupt is taken before the
next instruction. In debug mode, and when single-stepping, ``wfi`` retires at
once.

Environment configuration: ``menvcfg`` (0x30A), ``senvcfg`` (0x10A)
-------------------------------------------------------------------

All fields read 0 and ignore writes: FIOM = 0 (the fences need no extra I/O
ordering, since I/O accesses are performed in order at the ROB head), CBIE,
CBCFE, CBZE = 0 (no cache-block instructions), PBMTE = 0, STCE = 0.

Address translation: ``satp`` (0x180)
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 70

   * - Bits
     - Field
     - Access
     - Meaning and chosen behaviour
   * - 63:60
     - MODE
     - WARL
     - 0 Bare, 8 Sv39. A write with any other MODE has no effect on the whole
       register.
   * - 59:44
     - ASID
     - RW
     - 16 bits, all implemented (ASIDLEN = 16).
   * - 43:28
     - PPN (upper)
     - 0
     - Beyond the 40-bit physical address: hardwired 0.
   * - 27:0
     - PPN
     - RW
     - Root page-table page number.

Reset value 0 (Bare). A write to ``satp`` does not flush the TLBs; software
uses ``sfence.vma`` as the privileged architecture requires.

Physical memory protection
--------------------------

No PMP entries are implemented. ``pmpcfg0``, ``pmpcfg2`` ... ``pmpcfg14`` and
``pmpaddr0`` to ``pmpaddr63`` read 0 and ignore writes; the odd-numbered
``pmpcfg1`` ... ``pmpcfg15`` do not exist in RV64 and are illegal. With no
entry, every access of every mode passes the PMP check.

Counters
--------

``mcycle`` (0xB00) counts core-clock cycles. ``minstret`` (0xB02) counts
retired instructions (a trapping instruction does not retire; each instruction
of a pair counts). ``mhpmcounter3`` to ``mhpmcounter10`` (0xB03 to 0xB0A)
count the event selected by ``mhpmevent3`` to ``mhpmevent10`` (0x323 to
0x32A). All are 64 bits and reset to 0. ``mhpmcounter11`` to ``mhpmcounter31``
and ``mhpmevent11`` to ``mhpmevent31`` read 0 and ignore writes.

Counting rules:

* Each counter adds the count of its event in a cycle (0 to 65,535; see "Per
  cycle" in the event table) one or two cycles after the event: the units
  register their event records and the performance monitor registers them
  again. An event's count is added whole in one cycle.
* A counter does not count while its ``mcountinhibit`` bit is set, nor in
  debug mode while ``dcsr.stopcount`` = 1. ``mcycle`` stops in the cycles of
  debug mode; for ``minstret`` and ``mhpmcounter3`` to ``mhpmcounter10``,
  debug mode and ``dcsr.stopcount`` are registered with the event records,
  like the mode below, so a retirement is counted by the state its
  instruction executed in: ``dret``, which retires in debug mode, is not
  counted, and an instruction stepped with ``dcsr.step`` = 1 is, also when
  its step entry is taken in its commit cycle.
* ``mhpmcounter3`` to ``mhpmcounter10`` also do not count in a mode whose
  inhibit bit is set in their ``mhpmevent`` (MINH, SINH, UINH; debug mode
  counts as M). The mode of a count is the privilege registered by the
  monitor together with the event records, which is the privilege of the
  cycle after the unit's event. The privilege changes only at the end of the
  trap stage of a commit event, and no instruction retires from the commit
  cycle of that event until the refetched instructions arrive, so a
  retirement is always counted in the mode its instruction executed in.
* A CSR write to a counter sets its value; the write has priority over the
  increment of that cycle. A counter written by a CSR instruction does not
  count that instruction's own events (its retirement, and its flush at
  commit), so the next instruction reads the value written (*The RISC-V
  Instruction Set Manual, Volume I: Unprivileged ISA*, chapter "Zicsr",
  section "CSR Instructions": for a CSR modified as a side effect of
  instruction execution, the write is done instead of the increment): the
  writer retires alone after its write and is flushed after it, so its
  retirement is not counted by ``minstret`` or by an ``mhpmcounter`` selecting
  event 2 or 81, and its flush not by an ``mhpmcounter`` selecting event 67.
  The other counters count both. What follows from the flush (the
  instructions it removes and the empty slots of its recovery cycles in
  event 82, the refetch's events, the cycles) is counted like the events of
  any other cycle.
* A counter read returns a value that includes the events of every
  instruction retired before the reading instruction.

``mhpmeventN`` (N = 3 to 10), reset 0:

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 70

   * - Bits
     - Field
     - Access
     - Meaning and chosen behaviour
   * - 7:0
     - EVENT
     - RW
     - The event number of the table below. A number not in the table is held
       but counts nothing.
   * - 57:8
     -
     - 0
     - Read 0.
   * - 58
     - VUINH
     - 0
     - No hypervisor: reads 0.
   * - 59
     - VSINH
     - 0
     - No hypervisor: reads 0.
   * - 60
     - UINH
     - RW
     - The counter does not count in U-mode.
   * - 61
     - SINH
     - RW
     - The counter does not count in S-mode.
   * - 62
     - MINH
     - RW
     - The counter does not count in M-mode (and in debug mode when
       ``dcsr.stopcount`` = 0).
   * - 63
     - OF
     - RW
     - Overflow flag: set by the hardware when the counter overflows (see
       `Counter overflow`_). Software may write it; an overflow in the cycle
       of a write sets it after the write. A write of 0 re-arms the
       interrupt.

Write mask 0xF000_0000_0000_00FF.

``mcountinhibit`` (0x320): bit 0 CY (``mcycle``), bit 2 IR (``minstret``), bits
3 to 10 HPM3 to HPM10; bit 1 (TM) and bits 11 to 31 read 0. Write mask
0x7FD. Whether the instruction that writes ``mcountinhibit`` is counted by
the counters it starts or stops is not specified; software must not rely on
either.

``mcounteren`` (0x306), ``scounteren`` (0x106): 32 bits; bit 0 CY, bit 1 TM,
bit 2 IR, bits 3 to 10 HPM3 to HPM10 RW; bits 11 to 31 read 0 (so
``hpmcounter11`` to ``hpmcounter31`` are illegal in S and U). Write mask
0x7FF. Reset 0.

``cycle``, ``instret``, ``hpmcounter3`` to ``hpmcounter10`` (0xC00, 0xC02,
0xC03 to 0xC0A) read the machine counters. ``time`` (0xC01) reads the core's
copy of the ``mtime`` input, which lags the SoC's value by the handshake
synchronizer's round trip (a few cycles of each clock) and never goes
backwards; ``time`` is not stopped in debug mode (``dcsr.stoptime`` = 0).

Counter overflow
~~~~~~~~~~~~~~~~

An increment of ``mhpmcounterN`` (N = 3 to 10) that carries out of bit 63 is
an overflow: the counter keeps the low 64 bits of the sum, ``mhpmeventN.OF``
is set, and if OF was 0 before that increment ``mip.LCOFIP`` (bit 13) is set.
An overflow while OF is already 1 sets nothing new. A CSR write that sets a
counter is never an overflow. ``mcycle`` and ``minstret`` have no overflow
flag and raise no interrupt. LCOFIP is set at the end of the cycle after the
overflowing increment; the interrupt (code 13) is then taken under the rules
of the interrupt section (``mie.LCOFIE``; delegated to S when ``mideleg`` bit 13 is
set).

``scountovf`` (0xDA0), SRO, reset 0: bit N (N = 3 to 10) is
``mhpmeventN.OF``; bits 0 to 2 and 11 to 63 read 0. Read in S-mode, bit N
reads 0 while ``mcounteren`` bit N is 0; read in M-mode (and in debug mode)
every bit is seen. A U-mode access is illegal (address bits 9:8), as is any
write (address bits 11:10).

Event numbers
~~~~~~~~~~~~~

"Per cycle" gives the largest count of one cycle. Unit is the unit that
produces the event on ``wh_perf_if`` (``pmu``: computed by the performance
monitor from the records of other units, see `Top-down slots`_ and
`Misprediction restarts`_). W is the dispatch width (4 at vision-host, 2 at
bringup-min) and N the number of ROB entries.

.. list-table::
   :header-rows: 1
   :widths: 7 51 10 12 20

   * - Event
     - Counts
     - Per cycle
     - Unit
     - Note
   * - 0
     - Nothing (the counter holds its value)
     - 0
     -
     -
   * - 1
     - Core-clock cycles
     - 1
     - pmu
     -
   * - 2
     - Instructions retired
     - W
     - rob
     - As ``minstret``: the instruction that writes this counter is not
       counted by it (the writer of ``minstret`` or of another counter is)
   * - 3
     - Instructions issued: grants on the eight ports (P0 to P7), a pair
       counting two (an integer pair on P0 or P1, an FP pair on P6 or P7);
       grants later squashed by a load replay are included
     - 12
     - issue
     -
   * - 4
     - Fetch bubbles: cycles in which the instruction buffer hands no
       instruction to decode (none is valid, or decode does not accept)
     - 1
     - frontend
     -
   * - 8
     - Pairs formed: pairs dispatched as one IQ entry; a pending pair counts
       in the cycle its tail completes it
     - 3
     - rename
     - Grouping A/B
   * - 9
     - Pairs retired: retired instructions that are the tail of a pair
     - 2
     - rob
     -
   * - 10
     - Pairs refused by the detector: cycle heuristic
     - 1
     - decode
     - Detector rule 1
   * - 11
     - Pairs refused: a store and a later load between
     - 1
     - decode
     - Detector rule 2
   * - 12
     - Pairs refused: serializing instruction between
     - 1
     - decode
     - Detector rule 3
   * - 13
     - Pairs refused: indirect jump between
     - 1
     - decode
     - Detector rule 4
   * - 14
     - Pairs refused: more than one taken transfer between
     - 1
     - decode
     - Detector rule 5
   * - 15
     - Pairs refused: pointer marked harmful
     - 1
     - decode
     - Detector rule 6
   * - 16
     - MOP pointers not confirmed at formation (stale, aliased or out of
       reach), including a pending head released without its tail
     - 5
     - rename
     -
   * - 17
     - Pairs split by the deadlock breaker
     - 1
     - issue
     -
   * - 18
     - Last-arriving-operand reports (pointers marked harmful): one per cycle
       with a pair grant whose tail's own source became ready last, or a
       split grant (a grant later squashed by a load replay included; of
       two in one cycle one is reported); a pointer may be reported more
       than once
     - 1
     - issue
     -
   * - 19
     - MOP pointers read from the MPT that decode finds stale (the pointed
       position holds no candidate tail)
     - 1
     - decode
     -
   * - 20
     - Scheduler replays: L1 miss (including MSHR full and I/O loads)
     - 1
     - issue
     - One per replaying load
   * - 21
     - Scheduler replays: bank conflict (including loss of the load-pipeline
       slot)
     - 1
     - issue
     -
   * - 22
     - Scheduler replays: DTLB miss
     - 1
     - issue
     -
   * - 23
     - Scheduler replays: store-to-load forwarding failure
     - 1
     - issue
     -
   * - 24
     - Issued instructions squashed by load replays: instructions dropped in
       the RF stage or the first EX stage of a port because a load of their
       speculative set replays (a pair counts two: in RF its head and tail,
       in EX its head there and its tail in RF); saturated at 15
     - 15
     - execute
     -
   * - 25
     - Loads held by the store-set predictor (holds sent to the scheduler, and
       loads that issued before their hold and wait in the LQ)
     - 5
     - lsu
     -
   * - 28
     - I-cache demand misses
     - 1
     - icache
     -
   * - 29
     - I-cache next-line prefetches issued
     - 1
     - icache
     -
   * - 30
     - D-cache primary misses (MSHR allocated: load, store drain, page walk,
       AMO)
     - 1
     - dcache
     -
   * - 31
     - D-cache secondary misses: a load of the load pipeline or a committed
       store of the drain path whose line is already held by an MSHR and
       that merges into it (the load waits for that refill, the store merges
       its bytes) instead of allocating one. A load counts once for each
       answer of the load pipeline that makes it wait for the holding MSHR
       (one woken by an early restart whose beat did not hold its doubleword
       and that waits again counts again). Not counted: a load answered from
       the MSHR's line buffer, a load sent back because the MSHR is writing
       its line or notifies in that cycle (it is counted when a later answer
       makes it wait), page-walk reads, LR, SC and AMOs
     - 2
     - dcache
     -
   * - 32
     - D-cache write-backs of dirty lines
     - 1
     - dcache
     -
   * - 33
     - MSHR-full cycles: a miss needed an MSHR and none was free
     - 1
     - dcache
     -
   * - 34
     - D-cache bank conflicts
     - 1
     - dcache
     -
   * - 35
     - Store-to-load forwards
     - 1
     - lsu
     -
   * - 36
     - Uncached accesses performed: loads and stores to the I/O region sent
       by the LSU from the ROB head to the D-cache's uncached engine, counted
       when the request is accepted (an access that faults before it is sent
       is not counted)
     - 1
     - lsu
     -
   * - 37
     - Ordering violations detected (a store found a younger load that had
       produced data)
     - 1
     - lsu
     -
   * - 40
     - ITLB misses
     - 1
     - mmu
     -
   * - 41
     - DTLB misses
     - 1
     - mmu
     -
   * - 42
     - Page walks for instruction fetch (ITLB and L2 TLB miss)
     - 1
     - mmu
     -
   * - 43
     - Page walks for loads and stores (DTLB and L2 TLB miss)
     - 1
     - mmu
     -
   * - 48
     - Branches resolved in EX (conditional branches, JAL, JALR, including
       wrong-path ones)
     - 1
     - execute
     -
   * - 49
     - Branch mispredicts (kills applied by a resolution)
     - 1
     - execute
     -
   * - 50
     - Front-end redirects from IF2: fetch blocks whose prediction the
       aligner corrects (a direct jump or branch the BPU did not predict, or
       a predicted transfer that is not one), restarting fetch from IF2
     - 1
     - frontend
     -
   * - 51
     - Taken transfers found only at resolution (no BTB entry predicted
       them)
     - 1
     - frontend
     -
   * - 56
     - Dispatch stall cycles: ROB full
     - 1
     - rename
     - First short resource
   * - 57
     - Dispatch stall cycles: IQ full
     - 1
     - rename
     - First short resource
   * - 58
     - Dispatch stall cycles: LQ full
     - 1
     - rename
     - First short resource
   * - 59
     - Dispatch stall cycles: SQ full
     - 1
     - rename
     - First short resource
   * - 60
     - Rename stall cycles: no free physical register
     - 1
     - rename
     -
   * - 61
     - Rename stall cycles: no free branch checkpoint
     - 1
     - rename
     -
   * - 64
     - Ordering-violation flushes
     - 1
     - rob
     -
   * - 65
     - Exceptions taken (trap stage of an exception, also in debug mode)
     - 1
     - rob
     -
   * - 66
     - Interrupts taken
     - 1
     - rob
     -
   * - 67
     - Flushes at commit (every kind)
     - 1
     - rob
     - The flush of the instruction that writes this counter is not counted
       by it (the flush of the writer of another counter is)
   * - 68
     - Loads retired: every instruction that takes a load-queue entry (the
       LOAD and LOAD-FP opcodes and the compressed loads, FLW, FLD, C.FLD
       and C.FLDSP included; LR is counted by 69)
     - W
     - rob
     -
   * - 69
     - Stores retired, with LR, SC, the AMOs and the FP stores (every
       instruction that takes a store-queue entry: the STORE, STORE-FP and AMO
       opcodes and the compressed stores, FSW, FSD, C.FSD and C.FSDSP
       included)
     - W
     - rob
     -
   * - 80
     - Dispatch slots: W every cycle
     - W
     - pmu
     - Top-down total
   * - 81
     - Top-down retiring slots: instructions retired
     - W
     - pmu
     - `Top-down slots`_; the instruction that writes this counter is not
       counted by it
   * - 82
     - Top-down bad-speculation slots: instructions removed from the ROB
       without retiring, plus the empty slots of recovery cycles
     - N + W
     - pmu
     - `Top-down slots`_
   * - 83
     - Top-down front-end-bound slots
     - W
     - pmu
     - `Top-down slots`_
   * - 84
     - Top-down back-end-bound slots, memory bound
     - W
     - pmu
     - `Top-down slots`_
   * - 85
     - Top-down back-end-bound slots, core bound
     - W
     - pmu
     - `Top-down slots`_
   * - 88
     - Misprediction restarts whose correct-path fetch hit in the I-cache
       and the ITLB
     - 1
     - pmu
     - `Misprediction restarts`_
   * - 89
     - Cycles of those restarts, from resolution to the first correct-path
       issue, added when a restart ends
     - 65,535
     - pmu
     - `Misprediction restarts`_
   * - 90
     - Those restarts that took more than 14 cycles
     - 1
     - pmu
     - `Misprediction restarts`_
   * - 91
     - Misprediction restarts whose correct-path fetch missed in the I-cache
       or the ITLB
     - 1
     - pmu
     - `Misprediction restarts`_
   * - 92
     - Cycles of those restarts, added when a restart ends
     - 65,535
     - pmu
     - `Misprediction restarts`_
   * - 93
     - Those restarts that took more than 14 cycles
     - 1
     - pmu
     - `Misprediction restarts`_
   * - 94
     - FP issues: grants on the FP ports P6 and P7 (FMA, divide and square
       root, FMISC, FCVT and the FMV moves); an FP pair counts one (its tail
       enters the FMA pipe from the waiting station without a grant); grants
       later squashed by a load replay are included. FP loads (P4) and FP
       stores (P5) are not counted here
     - 2
     - issue
     - Also counted by 3 (a pair twice there)
   * - 95
     - FP pairs formed: pairs of two FMA-class instructions dispatched as one
       IQ entry; a pending pair counts in the cycle its tail completes it
     - 3
     - rename
     - Also counted by 8
   * - 96
     - Pairs refused by the detector: an FP pair whose sources do not fit the
       IQ entry's three source fields (``refuse_fp_sources``)
     - 1
     - decode
     - Detector rule 7
   * - 97
     - Rename stall cycles: no free FP physical register
     - 1
     - rename
     - Back-end bound in `Top-down slots`_
   * - 98
     - F and D instructions retired: every retired instruction of the F and D
       extensions, FP loads and stores, moves, conversions and compares
       included (a CSR instruction on ``fflags``, ``frm`` or ``fcsr`` is not
       one); each instruction of an FP pair counts
     - W
     - rob
     - Also counted by 2

Top-down slots
~~~~~~~~~~~~~~

Events 80 to 85 account for the dispatch slots: W slots every cycle at the
DS stage. Every cycle t, the ``d`` instructions that dispatch writes into the
ROB take ``d`` slots, which are accounted later when those instructions
leave the ROB; the ``W - d`` empty slots are accounted in that cycle to
exactly one class:

* Retiring (81): each instruction retired counts one slot, in its commit
  cycle.
* Bad speculation (82): each instruction removed from the ROB without
  retiring counts one slot, in the cycle it is removed: the entries younger
  than a mispredicted branch in the cycle of its kill, and every entry in the
  flush cycle of a commit event (exception, interrupt, debug entry, xRET,
  ordering violation, serializing instruction). The empty slots of every
  *recovery cycle* count here as well: a recovery cycle is a cycle in which
  the ROB does not accept dispatch because of an event (the kill cycle, the
  trap stage and flush cycle of a commit event, the wait for the I-cache
  invalidation of a ``fence.i``), and every cycle after it up to and
  including the first cycle in which dispatch writes the ROB again.
* Front-end bound (83): in a cycle that is not a recovery cycle and in which
  no back-end resource stopped dispatch, the empty slots (decode delivered
  fewer than W instructions, or the rename stages held a group back while
  they wait for a pair's tail).
* Back-end bound (84, 85): in a cycle that is not a recovery cycle and in
  which a back-end resource stopped dispatch (the cycles of events 56 to 61
  and 97: ROB, IQ, LQ or SQ full, no free integer or FP physical register, no
  free checkpoint), the empty slots. They are memory bound (84) when, in that cycle, the ROB head
  is a load, store or AMO that has not completed (waiting for its data, a
  refill of an MSHR or a free MSHR, or its turn at the head), or the resource
  was the LQ or the SQ; otherwise core bound (85).

FP instructions take ROB entries as integer ones do (each instruction of an
FP pair its own, as for an integer pair), so ``d``, the retirements (81, from
the ROB's retire count that event 2 uses) and the removals (82) count them,
and a cycle stopped by the FP free list (event 97) is back-end bound like one
stopped by the integer free list: the identity below holds with F and D.
The issue counts (events 3 and 94) take no part in the accounting.

Identity: 81 + 82 + 83 + 84 + 85 = 80 - (instructions in the ROB). Over any
interval that begins and ends with an empty ROB, the five classes add up to
exactly W x cycles; at any other moment the difference is the ROB's
occupancy, at most N. All six events are counted with the same lag (two
cycles after the cycle they describe), so counters with the same inhibit and
mode settings keep the identity. The per-cycle classes of the cycle after
reset count the reset state (an empty dispatch group, not a recovery cycle)
as front-end bound.

Misprediction restarts
~~~~~~~~~~~~~~~~~~~~~~

A restart begins in the cycle a branch kill is applied (r + 1 for a branch
resolved in EX in cycle r) and ends in the first cycle in which an issue
port presents (RF stage, one cycle after select) an instruction younger than
the killed branch; the instructions older than the branch are the ones
between the ROB head and the branch in the kill cycle, less those retired
since. Its length is the end cycle minus the begin cycle, which equals the
select cycle of the first correct-path instruction minus the resolution
cycle r: the requirement's figure "from resolution to correct-path issue".

A restart is abandoned, and counts in no event, when another kill begins a
new restart before it ends, or when a flush at commit comes before it ends or
in the cycle it would end; a kill in the cycle of a flush begins no restart.
A restart is a miss restart (91 to 93) when an I-cache demand miss (event 28)
or an ITLB miss (event 40) is reported during it, from its begin cycle to its
end cycle; otherwise it is a hit restart (88 to 90). The architecture's bound
of 14 cycles applies to hit restarts. The length is held in a 16-bit register
that saturates at 65,535 (a restart that long would also trip the bench's
stall watchdog).

Custom registers
----------------

``mwhctl`` (0x7C0), MRW, reset 0x1F
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 8 62

   * - Bit
     - Field
     - Reset
     - Meaning when 1 (when 0)
   * - 0
     - MOP_GROUP_EN
     - 1
     - Macro-op detection and grouping (no pointer is used and the detector
       does not train).
   * - 1
     - LOAD_SPEC_EN
     - 1
     - Speculative wakeup of load consumers (consumers are woken by the LSU
       after the hit is known: the consumer executes 6 cycles after the AGU
       cycle, architecture chapter, "Load timing").
   * - 2
     - STORE_SET_EN
     - 1
     - Store-set predictor (no load is held; the predictor is not trained).
   * - 3
     - PREFETCH_EN
     - 1
     - I-cache next-line prefetch (no prefetch is issued).
   * - 4
     - BRANCH_PRED_EN
     - 1
     - Branch prediction (every fetch block is predicted not taken and falls
       through; the predictors are not trained; IF2 still corrects direct
       jumps).
   * - 63:5
     -
     - 0
     - Read 0, writes ignored.

The write is serializing, so a new setting applies from the next instruction.

``mwhbuserr`` (0x7C1), MRW, reset 0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Records the first bus error that cannot be reported as an exception: an error
response to the write-back of a dirty line, or to a refill into which bytes of
committed stores were merged (the bytes are lost; loads that wait on the same
refill get their access fault as well), or an AXI protocol violation of the
slave (integration chapter, section "Errors"). Of a D-cache error and a
protocol violation in the same cycle, the D-cache's is recorded and the other
sets OVERFLOW.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 66

   * - Bits
     - Field
     - Access
     - Meaning
   * - 0
     - VALID
     - RO/clear
     - An error is recorded. Drives ``mip.MBEI`` (local interrupt 16).
   * - 1
     - OVERFLOW
     - RO/clear
     - Another such error occurred while VALID was set, or in the cycle of
       the recorded one; the fields keep the first error.
   * - 4:2
     - CAUSE
     - RO/clear
     - 0: write-back of a dirty line; 1: refill for committed stores, whose
       bytes were lost; 2: read data with an ID that has no read outstanding;
       3: ``RLAST`` before the last beat of a burst; 4: the last beat of a
       burst without ``RLAST``; 5: write response with an ID that has no write
       outstanding; 6: write response before the write's last data beat was
       sent. 7 is not used.
   * - 5
     -
     - 0
     - Read 0.
   * - 39:6
     - LINE
     - RO/clear
     - CAUSE 0 and 1: physical line address (address bits 39:6) of the failed
       transaction. CAUSE 2 to 6: the AXI ID of the response in bits 9:6
       (LINE bits 3:0), the other bits 0.
   * - 63:40
     -
     - 0
     - Read 0.

Writes: a write whose bit 0 is 0 clears the whole register (for example
``csrw mwhbuserr, x0`` or ``csrrc`` with bit 0 set in the mask); a write whose
bit 0 is 1 changes nothing, so software cannot create a record. An error that
arrives in the cycle of a clearing write is recorded after the clear.

Debug registers
---------------

Accessible only in debug mode (DRW); any access outside debug mode is an
illegal instruction. Debug mode follows the execution-based scheme of the
debug specification's chapter "Debug Module" and the core behaviour of its
chapter "Core Debug".

``dcsr`` (0x7B0), reset 0x4000_0413
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 12 10 8 62

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning and chosen behaviour
   * - 31:28
     - debugver
     - RO
     - 4
     - External debug support as the debug specification describes.
   * - 27
     -
     - 0
     - 0
     -
   * - 26:24
     - extcause
     - 0
     - 0
     - No extended causes.
   * - 23:20
     -
     - 0
     - 0
     -
   * - 19
     - cetrig
     - 0
     - 0
     - No trigger fires on debug-mode entry caused by ``cetrig`` (no
       ``etrigger`` type).
   * - 18
     - pelp
     - 0
     - 0
     - No landing-pad extension.
   * - 17, 16
     - ebreakvs, ebreakvu
     - 0
     - 0
     - No virtualization modes.
   * - 15
     - ebreakm
     - RW
     - 0
     - ``ebreak`` in M-mode enters debug mode (else it raises a breakpoint
       exception).
   * - 14
     -
     - 0
     - 0
     -
   * - 13
     - ebreaks
     - RW
     - 0
     - ``ebreak`` in S-mode enters debug mode.
   * - 12
     - ebreaku
     - RW
     - 0
     - ``ebreak`` in U-mode enters debug mode.
   * - 11
     - stepie
     - 0
     - 0
     - Interrupts are disabled while single-stepping.
   * - 10
     - stopcount
     - RW
     - 1
     - 1: ``mcycle``, ``minstret`` and the programmable counters do not count
       in debug mode. 0: they count.
   * - 9
     - stoptime
     - 0
     - 0
     - ``time`` comes from the SoC's ``mtime`` and is not stopped.
   * - 8:6
     - cause
     - RO
     - 0
     - Reason of the last debug entry: 1 ``ebreak``, 2 trigger (a trigger
       with ``action`` = 1 fired), 3 halt request, 4 step, 5 halt request
       taken before any instruction has retired since reset (``debug_req``
       held through reset: resethaltreq; an instruction of the debug module's
       code counts as retired).
   * - 5
     - v
     - 0
     - 0
     - No virtualization mode.
   * - 4
     - mprven
     - RO
     - 1
     - ``mstatus.MPRV`` takes effect in debug mode.
   * - 3
     - nmip
     - 0
     - 0
     - No non-maskable interrupt.
   * - 2
     - step
     - RW
     - 0
     - Single step: after ``dret``, retire one instruction and enter debug
       mode again (cause 4).
   * - 1:0
     - prv
     - WARL
     - 3
     - Privilege before debug entry, restored by ``dret``. Legal 0, 1, 3; a
       write of 2 leaves the field unchanged.

``dcsr`` is 32 bits; on RV64 bits 63:32 read 0.

``dpc`` (0x7B1), not reset: bits 63:1 RW, bit 0 reads 0. At debug entry it
holds the PC of the ``ebreak`` (cause 1), of the instruction whose trigger
fired (cause 2; that instruction has not executed and has made no access) or
of the next instruction to execute (causes 3, 4 and 5). ``dret`` continues at ``dpc``.

``dscratch0`` (0x7B2), ``dscratch1`` (0x7B3), not reset: 64 bits RW, for the
debug module's code.

Debug behaviour:

* Entry (halt request, ``ebreak`` with the matching ``ebreak*`` bit, step,
  trigger with ``action`` = 1): taken at an instruction boundary like an
  interrupt but before any interrupt;
  ``dpc``, ``dcsr.cause`` and ``dcsr.prv`` are written, the hart runs with
  M-mode rights, fetch continues at ``DM_HALT_ADDR``. A halt request that is
  present when the core leaves reset is taken before the first instruction
  (``dpc`` = ``boot_addr``, cause 5).
* In debug mode: no interrupt is taken, ``wfi`` retires at once, an
  exception jumps to ``DM_EXCEPTION_ADDR`` without writing any CSR, and
  ``ebreak`` jumps to ``DM_HALT_ADDR`` without writing ``dpc`` or ``dcsr``.
* ``dret`` in debug mode: privilege = ``dcsr.prv``, MPRV = 0 if ``dcsr.prv``
  is not M, PC = ``dpc``, debug mode ends. Outside debug mode ``dret`` is
  illegal.
* Single step: with ``dcsr.step`` = 1 the hart leaves debug mode, retires one
  instruction and re-enters with cause 4; if that instruction traps, the
  re-entry happens before the first instruction of the handler (``dpc`` = the
  handler address).
* Triggers do not match in debug mode (`Triggers`_).

Triggers
--------

Four address-match triggers of type 6 (``mcontrol6``) of the debug
specification's chapter "Sdtrig". The trigger registers are M-mode CSRs
(accessible in M-mode and in debug mode); ``tselect`` selects the trigger that
``tdata1`` to ``tdata3`` show. A write to a trigger register is serializing
like every CSR write, so a new setting applies from the next instruction.

``tselect`` (0x7A0), reset 0: WARL, 0 to 3. A write of 4 or more leaves it
unchanged (a debugger finds the number of triggers by writing and reading
back).

``tdata1`` (0x7A1), reset 0xF000_0000_0000_0000 for every trigger (type 15:
present, disabled). Layout when ``type`` = 6:

.. list-table::
   :header-rows: 1
   :widths: 10 14 10 66

   * - Bits
     - Field
     - Access
     - Meaning and chosen behaviour
   * - 63:60
     - type
     - WARL
     - 6 (``mcontrol6``) or 15 (disabled). A write of 6 enables the fields
       below; a write of any other value gives 15, with every field below
       reading 0 except ``dmode``.
   * - 59
     - dmode
     - WARL
     - 1: only debug mode may write ``tdata1`` to ``tdata3`` of this trigger;
       a write from M-mode outside debug mode is ignored (the instruction
       retires, nothing changes). Written only in debug mode; a write outside
       debug mode writes 0.
   * - 58:27
     -
     - 0
     -
   * - 26
     - uncertain
     - 0
     - Matches are always certain.
   * - 25
     - hit1
     - 0
     - Hit bits are not implemented (read 0).
   * - 24, 23
     - vs, vu
     - 0
     - No virtualization modes.
   * - 22
     - hit0
     - 0
     - Hit bits are not implemented (read 0).
   * - 21
     - select
     - 0
     - Address match only (no data match).
   * - 20:19
     -
     - 0
     -
   * - 18:16
     - size
     - 0
     - Any access size: the address compared is that of the instruction (its
       first parcel) or the access's lowest byte.
   * - 15:12
     - action
     - WARL
     - 0 breakpoint exception, 1 debug-mode entry. 1 is kept only when
       ``dmode`` = 1 is written in the same write; every other value gives 0.
   * - 11
     - chain
     - WARL
     - 1: this trigger and the next one fire only together (below). Writable
       on triggers 0 and 2; reads 0 on triggers 1 and 3, so chains are the
       pairs (0, 1) and (2, 3).
   * - 10:7
     - match
     - WARL
     - 0 equal, 1 NAPOT, 2 greater or equal (unsigned), 3 less than
       (unsigned). Any other value gives 0.
   * - 6
     - m
     - RW
     - Match in M-mode.
   * - 5
     - uncertainen
     - 0
     -
   * - 4
     - s
     - RW
     - Match in S-mode.
   * - 3
     - u
     - RW
     - Match in U-mode.
   * - 2
     - execute
     - RW
     - Match the PC of an instruction about to execute.
   * - 1
     - store
     - RW
     - Match the virtual address of a store, SC or AMO.
   * - 0
     - load
     - RW
     - Match the virtual address of a load, LR or AMO.

``tdata2`` (0x7A2), reset 0: 64 bits RW, the compare value (``maddress``).

``tdata3`` (0x7A3): reads 0, writes ignored (no ``mhselect``/``sselect``
context matching, no ``sbytemask``).

``tinfo`` (0x7A4): reads 0x0100_8040 for every trigger: version 1 (bits 31:24)
and types 6 and 15 (bits 6 and 15); writes ignored.

Matching. An enabled trigger (``type`` = 6) *matches* an instruction when the
hart's privilege mode has its ``m``, ``s`` or ``u`` bit set, the hart is not in
debug mode, and:

* ``execute`` = 1 and the compare of the instruction's PC succeeds, or
* ``load`` = 1 and the instruction is a load, LR or AMO whose virtual address
  compares, or
* ``store`` = 1 and the instruction is a store, SC or AMO whose virtual
  address compares.

Compares of an address A with ``tdata2`` = T: equal A = T; NAPOT: with i the
index of the lowest 0 bit of T, A and T agree in bits 63 to i + 1 (a
naturally aligned range of 2^(i+1) bytes, T = base + size/2 - 1); greater or
equal A >= T; less than A < T.

A trigger in M-mode with ``action`` = 0 matches only while ``mstatus.MIE``
= 1 (the debug specification's first way of keeping a breakpoint handler from
re-triggering itself; ``tcontrol`` is not implemented).

Firing. A trigger without ``chain`` fires when it matches. Trigger i (0 or 2)
with ``chain`` = 1 never fires by itself; trigger i + 1 then fires only when
both i and i + 1 match the same instruction (for load and store matches, the
same access), and the action is that of trigger i + 1. So an address range
[B, E) is one chain: trigger i "greater or equal B" with ``chain``, trigger
i + 1 "less than E". The two triggers of a chain may match in any of the
kinds: both by the PC (execute + execute), both by the access (load or store
+ load or store), or one by the PC and the other by the access (execute +
load or store, in either order; a trigger with several kind bits matches when
any of them does). A chain whose two matches are both execute matches fires
as an execute match; a chain with at least one load or store match fires as
a load or store match of the access, at the LSU (decode hands the execute
matches of a load's or store's PC to the LSU with the instruction).

Actions, taken when the instruction reaches the ROB head, before it retires
and before it performs any access that software can observe (an execute
match is found at decode, a load or store match at the LSU's address stage,
before translation; an instruction with an execute match may still have
read the cache speculatively, and an access with a load or store match has
read the DTLB, a load also the cache, the next stage cancelling its page
walk and its D-cache miss, so that the compares stay off the DTLB and D-cache
request valids; neither makes an I/O access, store or AMO):

* 0: breakpoint exception (code 3) on the instruction, with ``xepc`` = its PC
  and ``xtval`` = the PC (execute) or the access's virtual address (load,
  store, and a chain that fires at the access); delegated by ``medeleg`` bit 3
  like an ``ebreak``.
* 1: debug-mode entry with ``dcsr.cause`` = 2 and ``dpc`` = the PC of the
  instruction.

When several triggers fire on one address of an instruction, a debug-mode
entry is taken before a breakpoint exception; an execute match of an
instruction is taken before any load or store match of the same instruction,
whatever their actions. Priority against other exceptions of the same
instruction: an execute match precedes the fetch faults and every other
exception of the instruction; a load or store match precedes the address
misaligned, page-fault and access-fault exceptions of the access (the
privileged architecture's order). Each instruction of a pair is matched as
itself: a trigger on a pair's tail takes its action after the head has
retired, and one on a pair's head leaves the tail unexecuted as far as
software can see.

Registers not implemented
-------------------------

Accesses to these addresses raise an illegal-instruction exception:
``ustatus`` and the other N-extension registers (``uie``, ``utvec``,
``uscratch``, ``uepc``, ``ucause``, ``utval``, ``uip``), ``sedeleg``,
``sideleg``; vector CSRs; ``seed``;
``stimecmp``; hypervisor CSRs, ``mtinst``, ``mtval2``; ``mseccfg``;
``tcontrol`` (0x7A5), ``mcontext`` (0x7A8), ``mscontext`` (0x7AA), the other
addresses 0x7A6 to 0x7AF and ``scontext`` (0x5A8); ``scountinhibit`` and the
``mhpmeventNh`` registers (RV32 only); the odd ``pmpcfg`` registers; every
address not listed in the summary.
