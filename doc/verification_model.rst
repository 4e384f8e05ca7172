Reference model
===============

The reference model is a transaction-level, untimed model of the ``wh_core``
instruction set architecture in plain SystemVerilog classes, in ``dv/model``. It
checks every instruction that the core retires: the top-level scoreboard feeds
it the commit trace port, record by record, and the model executes the same
program and compares. It also runs alone, without the core, in the harness
``wh_model_run``, which writes a commit log in the format that the ISA
simulator's log is converted to, so the model itself is checked against QEMU.

The model is written from these documents, never from the core's RTL:

* *The RISC-V Instruction Set Manual, Volume I: Unprivileged ISA*: chapters
  "RV32I Base Integer Instruction Set", "RV64I Base Integer Instruction Set",
  "M Standard Extension", "A Standard Extension" (sections on LR/SC and AMOs),
  "C Standard Extension" (RVC listings, HINTs, reserved encodings, the RV64C
  floating-point loads and stores), "F Standard Extension for Single-Precision
  Floating-Point" (version 2.2: NaN-boxing is the D chapter's; FMIN/FMAX,
  compares, FCLASS, conversions and their saturation, fcsr), "D Standard
  Extension for Double-Precision Floating-Point" (NaN-boxing of narrower values,
  conversions between the formats), "Zicsr" and "Zifencei".
* *IEEE Standard for Floating-Point Arithmetic* (IEEE 754-2008): rounding in
  the five modes, tininess after rounding, the five exception flags.
* *The RISC-V Instruction Set Manual, Volume II: Privileged Architecture*,
  version 1.12: chapters "Machine-Level ISA" (mstatus, with its section on the
  extension context status FS and SD; misa; trap delegation, interrupts, mtvec,
  counters, WFI, exception priority), "Supervisor-Level ISA" (sstatus, sip/sie,
  satp, Sv39 and its section "Virtual Address Translation Process").
* *RISC-V External Debug Support*, version 1.0, chapter "Core Debug".
* This specification's chapters Registers (every CSR, reset value and
  legal-value choice), Integration (memory map, commit trace port and commit
  log format), Architecture (load-store unit, MMU and error reporting) and "F
  and D in the core" (the rule by which mstatus.FS becomes Dirty, fcsr,
  ``trace_rd_fp``).

Files
-----

One class per file; the package includes them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Content
   * - ``wh_model_pkg.sv``
     - Package ``wh_model_pkg``: privilege, cause, interrupt, CSR address and
       memory-map constants, the access kind and exception types, and the
       includes below.
   * - ``wh_commit_rec.sv``
     - ``wh_commit_rec``: one retired instruction (pc, insn, rd_valid, rd_fp,
       rd, rd_data, priv; the model adds its memory access). ``to_log_line()``
       gives the commit log line; ``rd_desc()`` names the destination with its
       class ("FP register f5").
   * - ``wh_trap_rec.sv``
     - ``wh_trap_rec``: one trap record (interrupt, debug, cause, tval, epc,
       entered privilege). ``to_log_line()`` gives the trap line.
   * - ``wh_model_mem.sv``
     - ``wh_model_mem``: sparse memory of 64-bit words in an associative array
       and the hex-file loader.
   * - ``wh_model_rvc.sv``
     - ``wh_model_rvc``: RV64C expansion and reserved-encoding detection.
   * - ``wh_model_alu.sv``
     - ``wh_model_alu``: extension, division and AMO helpers.
   * - ``wh_model_fpu.sv``
     - ``wh_model_fpu``: decode of every F and D encoding (reserved fields and
       rounding modes), and the result and flags of each FP operation.
   * - ``wh_model_csr.sv``
     - ``wh_model_csr``: CSRs, privilege mode, debug mode, trap entry and
       return, interrupt state.
   * - ``wh_model_mmu.sv``
     - ``wh_model_mmu``: Sv39 translation, hardware A/D update, physical
       access checks.
   * - ``wh_model_hart.sv``
     - ``wh_model_hart``: registers, fetch, decode and execution of one
       instruction, LR/SC reservation, test finisher.
   * - ``wh_model.sv``
     - ``wh_model``: the checking API and standalone stepping.
   * - ``wh_model_run.sv``
     - Module ``wh_model_run``: standalone harness.
   * - ``wh_model_pkg.f``, ``wh_model_run.f``
     - File lists (paths from the repository root) for a bench that uses the
       package, and for the harness. ``wh_model_pkg.f`` adds the DPI-C FP
       reference ``dv/unit/fpu/tb_fpu_ref.c`` with the compile flags it needs
       (``-ffp-contract=off -frounding-math -fno-fast-math``).

What the model implements
-------------------------

Instruction set
~~~~~~~~~~~~~~~

RV64I, M, A, F, D, C, Zicsr and Zifencei (F and D in their own section below),
with:

* Illegal instruction, with the instruction bits as ``tval`` (an RVC parcel
  zero-extended), for every encoding that is not defined: unknown opcodes and
  function fields, RV64 shift encodings with reserved ``imm[11:6]`` (or, for
  the word shifts, ``imm[11:5]``) bits, ``jalr`` with ``funct3`` not 0, branch
  ``funct3`` 010 and 011, load ``funct3`` 111, store ``funct3`` 1xx, LR with
  ``rs2`` not 0, SYSTEM ``funct3`` 100, ``ecall``/``ebreak``/xRET/``wfi`` with
  non-zero reserved fields, and in RVC the all-zero parcel, C.ADDI4SPN with a
  zero immediate, C.ADDIW with ``rd`` = x0, C.ADDI16SP and C.LUI with a zero
  immediate, C.LWSP/C.LDSP with ``rd`` = x0, C.JR with ``rs1`` = x0, the two
  reserved CA encodings next to C.SUBW/C.ADDW and quadrant 0 ``funct3`` = 100.
  An instruction whose first parcel announces
  more than 32 bits is fetched as 32 bits and is illegal with those 32 bits as
  ``tval``.
* RVC HINTs (C.NOP with an immediate, C.LI/C.LUI/C.MV/C.ADD/C.SLLI with
  ``rd`` = x0, shifts by 0) execute as the instruction they are encoded as,
  which changes no state. ``fence`` with any field values and ``fence.i``
  retire with no other effect (the model has no caches).
* Misaligned loads, stores, LR, SC and AMOs raise the address-misaligned
  exception (load for loads and LR, store/AMO for stores, SC and AMOs) with the
  effective address as ``tval``; this is checked before translation.
* ``ebreak`` raises a breakpoint with ``tval`` = its pc, or enters debug mode
  when ``dcsr.ebreakm/s/u`` selects it. ``ecall`` raises cause 8, 9 or 11.
* ``wfi`` retires as a no-op (the core's wait is timing, which the model does
  not have); it is illegal in U-mode, and in S-mode with ``mstatus.TW``.
* ``sfence.vma`` retires with no effect (the model has no TLB); it is illegal
  in U-mode and in S-mode with ``mstatus.TVM``. ``sret`` is illegal in U-mode
  and in S-mode with ``mstatus.TSR``; ``mret`` below M; ``dret`` outside debug
  mode.

F and D
~~~~~~~

``wh_model_hart`` holds 32 FP registers of 64 bits beside the x registers;
``wh_model_fpu`` decodes and computes. What the model implements, from the F
and D chapters:

* Instructions: FLW, FLD, FSW, FSD; C.FLD, C.FSD, C.FLDSP (``rd`` = f0 is
  legal), C.FSDSP; FMADD, FMSUB, FNMSUB, FNMADD; FADD, FSUB, FMUL, FDIV, FSQRT;
  FSGNJ, FSGNJN, FSGNJX; FMIN, FMAX; FEQ, FLT, FLE; FCLASS; FMV.X.W, FMV.W.X,
  FMV.X.D, FMV.D.X; FCVT.S.D, FCVT.D.S and FCVT between S or D and W, WU, L,
  LU; each in S and D. f0 is an ordinary register.
* Illegal instruction (``tval`` the instruction bits, or the RVC parcel) for
  every F and D instruction, loads and stores included, while ``mstatus.FS``
  is Off; for fmt 10 and 11 (H, Q); LOAD-FP and STORE-FP widths other than W
  and D; a static rounding mode of 5 or 6, and DYN while ``frm`` holds 5, 6 or
  7, for every instruction with an rm field (FCVT.D.S and FCVT.D.W/WU, whose
  result cannot depend on it, included, as the F chapter requires); FSQRT,
  FCLASS, FMV with ``rs2`` not 0; FCVT.S.D/FCVT.D.S with another ``rs2``; FCVT
  to or from integers with ``rs2`` above 3; the ``funct3`` values that FSGNJ
  (3 to 7), FMIN/FMAX (2 to 7), the compares (3 to 7), FMV.X/FCLASS (2 to 7)
  and FMV.W.X/FMV.D.X (1 to 7) do not define; every other ``funct5``.
* NaN-boxing: FLW, FMV.W.X and every binary32 result write the upper 32 bits
  as ones; a binary32 operand whose upper 32 bits are not all ones reads as
  the canonical NaN (0x7FC0_0000) in every operation except FSW and FMV.X.W,
  which move the low 32 bits as they are (FMV.X.W sign-extends bit 31).
* NaN results are the canonical NaN (0x7FC0_0000, 0x7FF8_0000_0000_0000);
  sign injection keeps the payload of its operand; FLD, FSD and the moves
  transfer bits without a flag.
* FMIN/FMAX of the F chapter version 2.2: one NaN operand gives the other
  operand, two give the canonical NaN, -0 is less than +0, and NV only for a
  signalling NaN. FEQ raises NV for a signalling NaN operand, FLT and FLE for
  any NaN; -0 equals +0. FCLASS sets one of the ten bits.
* Conversions to integers round in the instruction's mode; NaN and values
  above the range give the largest integer, values below it the smallest, with
  NV and without NX; a rounded result in range with a lost fraction sets NX.
  32-bit results (W and WU) are sign-extended from bit 31.
* Arithmetic in all five rounding modes (DYN takes ``frm``), tininess after
  rounding, the five accrued flags; inf x 0 + c raises NV also when c is a
  quiet NaN.
* Flags accrue into ``fflags`` when the instruction retires; an instruction
  that traps changes no FP register, flag or FS.

The rounding operations (FMA forms, FADD to FSQRT, every FCVT) are computed by
the DPI-C reference of the FP unit benches (``dv/unit/fpu/tb_fpu_ref.c``, see
the test plan): the host's IEEE 754 arithmetic under ``fesetround`` with the
flags from ``fetestexcept``, RMM from the RNE, RDN and RUP results and an
exact halfway test in binary128, and the RISC-V rules above. Sign injection,
FMIN/FMAX, the compares, FCLASS, the moves, NaN-boxing, decode and the state
rules are the model's own SystemVerilog, independent of that file. No
SystemVerilog ``real`` arithmetic is used.

FP state (privileged architecture, "F and D in the core"): ``mstatus.FS``
(bits 14:13) is writable through ``mstatus`` and ``sstatus`` and resets to Off;
``mstatus.SD`` and ``sstatus.SD`` read 1 when FS is Dirty (VS and XS are 0).
FS becomes Dirty when an F or D instruction retires, except FSW, FSD,
FMV.X.W, FMV.X.D and FCLASS (the design's rule: an instruction that writes an
FP register or may raise a flag dirties FS, whether or not it raised one), and
on every write of ``fflags``, ``frm`` or ``fcsr`` (``csrrs``/``csrrc`` with
``rs1`` = x0 do not write). ``fflags`` (0x001, bits 4:0), ``frm`` (0x002, bits
2:0, any value accepted) and ``fcsr`` (0x003, ``{frm, fflags}``, bits 31:8
read 0 and ignore writes) are illegal to read or write while FS is Off.
``misa`` reads 0x8000_0000_0014_112D (A, C, D, F, I, M, S, U).

LR/SC and AMOs
~~~~~~~~~~~~~~

As the Architecture chapter's load-store unit section states: LR reserves the
64-byte line of its physical address; SC succeeds, writes and returns 0 only
with a valid reservation for its line, else returns 1 and writes nothing; every
SC clears the reservation, and so does every trap entry (exception, interrupt,
debug entry). Stores and AMOs of the hart, and xRET, do not clear it. A failing
SC still raises the misaligned, page and access faults of a store, but writes
no A/D bit (no memory access is made). LR, SC and AMOs whose physical address
is in the I/O region raise a load access fault (LR) or a store/AMO access fault
(SC, AMOs). The line eviction that also clears the core's reservation is not
modeled (see `What the model does not implement`_).

Privileged architecture and CSRs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

M, S and U modes; every CSR of the Registers chapter with its address, access
rule, reset value and legal values: ``mstatus``/``sstatus`` (SIE, MIE, SPIE,
MPIE, SPP, MPP with 2 keeping the old value, FS, MPRV, SUM, MXR, TVM, TW, TSR,
UXL/SXL = 2, SD; write masks 0x0000_0000_007E_79AA and 0x0000_0000_000C_6122,
FS included), ``misa`` (F and D set, writes ignored), ``fflags``/``frm``/``fcsr``
(section F and D), ``medeleg`` (mask 0xB3FF),
``mideleg`` (mask 0x2222), ``mie`` (mask 0x1_2AAA), ``mip`` (software bits
SSIP, STIP, SEIP, LCOFIP; MSIP, MTIP, MEIP and the external part of SEIP from
the interrupt inputs; MBEI from ``mwhbuserr.VALID``), ``sie``/``sip`` through
``mideleg`` (``sip`` writes SSIP and LCOFIP when delegated), ``mtvec``/``stvec`` (direct and vectored, bit 1 reads 0),
``mepc``/``sepc``/``dpc`` (bit 0 reads 0), ``mcause``/``scause`` (bits 63
and 4:0), ``mtval``/``stval``, ``mscratch``/``sscratch``, ``satp`` (Bare and
Sv39; any other MODE leaves the register unchanged; 16-bit ASID; PPN bits 27:0),
``mcounteren``/``scounteren`` (mask 0x7FF), ``mcountinhibit`` (mask 0x7FD),
``mcycle``, ``minstret``, ``mhpmcounter3..10``, ``mhpmevent3..10`` (EVENT,
bits 7:0, and the Sscofpmf fields UINH, SINH, MINH, OF, bits 63:60: mask
0xF000_0000_0000_00FF), ``scountovf`` (the OF bits 3 to 10; in S-mode only
those that ``mcounteren`` enables), the triggers ``tselect``, ``tdata1``,
``tdata2``, ``tdata3``, ``tinfo`` (below), the read-only-zero ``mhpmcounter11..31``/``mhpmevent11..31``, the user
counters ``cycle``, ``time``, ``instret`` and ``hpmcounter3..31`` with the
``mcounteren``/``scounteren`` checks, ``mvendorid``/``marchid``/``mimpid``/
``mconfigptr`` = 0, ``mhartid`` from ``reset()``, ``menvcfg``/``senvcfg``
(read 0), the even ``pmpcfg`` and all ``pmpaddr`` registers (read 0, no PMP
entry), the custom ``mwhctl`` (bits 4:0, reset 0x1F) and ``mwhbuserr`` (a
write with bit 0 clear clears it), and ``dcsr`` (reset 0x4000_0413;
``ebreakm/s/u``, ``stopcount``, ``step`` and ``prv`` writable, ``stepie`` and
``stoptime`` 0, ``mprven`` 1), ``dscratch0``/``dscratch1``. The WARL masks are
properties of ``wh_model_csr`` (``*_wmask``) so that a change of the Registers
chapter is one line.

A CSR instruction is illegal on an address that does not exist, on a write to
a read-only address (``csrrs``/``csrrc`` with ``rs1`` = x0 and the immediate
forms with 0 do not write), below the privilege in address bits 9:8, on a debug
CSR outside debug mode, on ``satp`` in S-mode with TVM, and on a counter that
``mcounteren``/``scounteren`` do not enable. ``csrrw`` with ``rd`` = x0 does
not read. CSRRS/CSRRC of ``mip``/``sip`` modify the software SEIP bit, not
the value OR-ed with the input. A CSRRS/CSRRC with ``rd`` = x0 of a register
that the core does not reset and that nothing has written (``mscratch``,
``sscratch``, the EPC and TVAL registers, ``dpc``, ``dscratch0/1``) leaves a
value the model cannot know, so the register stays unwritten and its next read
takes the core's value; so does a write to one of them from an integer
register that has not been written since reset (x1 to x31 have no reset
value: the debug ROM saving ``s0`` at a halt before the program has set it).
An instruction that reads such an integer register takes the core's result.

Triggers (Sdtrig, ``wh_model_trig``, the registers chapter's section
Triggers): four type-6 (``mcontrol6``) triggers, reset type 15; ``tselect``
keeps a write of 4 or more unchanged; ``tdata1`` writes give type 6 or 15,
``dmode`` only from debug mode (a trigger with ``dmode`` = 1 ignores writes to
``tdata1`` and ``tdata2`` from M-mode), action 1 only with ``dmode``, ``chain``
only on triggers 0 and 2, match 0 to 3 (equal, NAPOT, greater or equal, less
than); ``tdata3`` reads 0, ``tinfo`` 0x0100_8040. An enabled trigger matches in
a mode whose ``m``/``s``/``u`` bit is set, never in debug mode, in M-mode with
action 0 only while ``mstatus.MIE`` = 1: ``execute`` against the PC before the
fetch (before fetch faults), ``load``/``store`` against the virtual address of
a load or LR, a store or SC, and an AMO for either, before the misaligned,
page and access checks. A chained pair (0, 1) or (2, 3) fires through its
second trigger when both match. Action 0 raises a breakpoint (tval = the PC or
the address), action 1 a debug-mode entry with ``dcsr.cause`` = 2, taken
before a breakpoint when both fire. In lockstep a debug entry of cause 2 is
accepted only when the next instruction fires an action-1 trigger.

Sscofpmf: the model does not predict counter values, so it cannot know when a
counter overflows. The OF bits and ``mip.LCOFIP`` are therefore checked one
way: a 1 that the model holds (written by software, or seen before) must be
read as 1; a 1 that the core reads where the model has 0 is taken as an
overflow and kept; an interrupt 13 taken by the core sets LCOFIP in the model
and is checked for being enabled. The mode-inhibit bits are held and read back;
their effect on counting is not checked (counters are not predicted).

Traps: exceptions and interrupts are delegated to S by ``medeleg``/``mideleg``
when they occur below M; trap entry and MRET/SRET update the status fields as
the privileged architecture states (MRET and SRET to a mode below M clear
MPRV). Vectored mode adds 4 x cause for interrupts only. Interrupts are
pending in ``mip`` and enabled in ``mie``; a non-delegated one is taken below M
or in M with MIE, a delegated one in U or in S with SIE, never in M; none in
debug mode or while single-stepping. When the model runs alone it takes the
highest-priority takeable interrupt before each instruction, in the order of
the Registers chapter (MBEI, MEI, MSI, MTI, SEI, SSI, STI, LCOFI; M before S).

Counters: ``minstret`` counts retired instructions (an instruction that traps
does not retire; the instruction that writes ``minstret`` is not counted; not
while ``mcountinhibit.IR`` is set or in debug mode with ``dcsr.stopcount``).
``mcycle`` and the programmable counters are not predicted (see below).

Debug: entry (halt request, ``ebreak`` selected by ``dcsr``, single step)
writes ``dpc``, ``dcsr.cause`` and ``dcsr.prv`` and continues in M-mode at the
halt address (parameter default 0x800; ``set_debug_addresses()`` changes it).
In debug mode an exception goes to the exception address (0x808) and
``ebreak`` to the halt address, without writing any CSR; ``dret`` restores the
privilege from ``dcsr.prv`` (clearing MPRV below M) and continues at ``dpc``.

Address translation
~~~~~~~~~~~~~~~~~~~

Sv39 as in the privileged architecture's translation process: instruction
fetch uses the current privilege; loads and stores use MPP when MPRV is set in
M-mode (also in debug mode, since ``dcsr.mprven`` is 1). Bits 63:39 must equal
bit 38; the walk reads 8-byte PTEs from ``satp.PPN``; a PTE with V = 0, with
W = 1 and R = 0, or with any of bits 63:54 set (N and PBMT are not
implemented) is a page fault, as are a non-leaf at level 0, a misaligned
superpage, and the permission checks (X for fetch, R or MXR with X for loads,
W for stores and AMOs; U pages need U-mode, or S-mode with SUM for data and
never for fetch). The hardware A/D update sets A on every access and A and D
on a store or AMO, by writing the PTE before the access. A physical address at
or above 2^40, a PTE in the I/O region, and the access-fault regions that the
bench declares (``add_access_fault_region()``, for the AXI agent's error
injection) raise the access fault of the access that needed it. A one-time
fault region (``add_access_fault_once()``, for a transient read error the AXI
agent has just injected) does so for the first access that reaches it and is
then gone; a fetch translation without A/D update (the quiet lookups for a
record's instruction bits and the ebreak check) does not use it up. A 32-bit
instruction that straddles a page is translated twice; a fault on its second
half has ``tval`` = pc + 2.

Memory
~~~~~~

``wh_model_mem`` holds memory as 64-bit words in an associative array;
unwritten locations read 0. ``load_hex()`` parses the byte-addressed hex
format of ``riscv64-unknown-elf-objcopy -O verilog`` itself (``@address``
lines and two-digit bytes), since ``$readmemh`` cannot fill a sparse array; a
token it cannot parse, or a file it cannot open, is an error. The memory map
is the Integration chapter's: addresses below 0x8000_0000 are the I/O region,
which is not modeled: a load there returns the core's value (0 when running
alone), a store there is accepted and not stored, and a 32-bit (or wider)
store of 0x5555 or (code << 16) | 0x3333 to the test finisher at 0x0010_0000
ends the run with pass or with that code. Code in the I/O region (the debug
module's ROM) is fetched from the model's memory where the bench has written
it (``write_mem()``), else from the trace record in lockstep, else it is an
instruction access fault.

Checking API
------------

``wh_model`` is the only class a bench needs. Its methods:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Method
     - Use
   * - ``reset(boot_addr, hart_id)``
     - Architectural reset: pc = ``boot_addr``, M-mode, CSR reset values,
       registers 0, reservation clear. Memory is kept.
   * - ``load_hex(path, error)``
     - Loads a program image; returns the number of bytes or -1 with a
       message.
   * - ``write_mem(paddr, data, size)``, ``read_mem(paddr, size)``
     - Bench access to the model's memory (no translation or side effect).
   * - ``set_irq(m_ext, s_ext, m_timer, m_soft)``
     - The interrupt input levels. Call once per core clock cycle (the model
       keeps the last 8 calls as the synchronizer history).
   * - ``set_time(mtime)``
     - The bench's ``mtime`` value.
   * - ``set_debug_addresses(halt, exception)``
     - The core's ``DM_HALT_ADDR`` and ``DM_EXCEPTION_ADDR`` if not the
       defaults.
   * - ``add_access_fault_region(base, size)``
     - A physical range that answers with a bus error.
   * - ``step_check(core_rec, error)``
     - One retired slot of the trace, in program order. The model executes its
       next instruction and compares pc, instruction bits, privilege,
       rd_valid, the destination's class (``rd_fp``: x or f) and number, and
       the write data (all 64 bits of an FP register). A mismatch names the
       register with its class ("rd data of FP register f5 ..."). Returns the
       model's record.
   * - ``take_trap(core_trap, error)``
     - The trap record of a trace cycle, after its retired slots. Returns the
       model's record.
   * - ``step(rec, trap)``
     - Standalone: executes one instruction or takes one interrupt; exactly
       one of the outputs is non-null.
   * - ``finished()``, ``finish_pass()``, ``finish_code()``
     - Test-finisher state.
   * - ``get_pc()``, ``get_xreg(i)``, ``get_freg(i)``, ``get_priv()``
     - State for messages and end-of-test checks.

``error`` is empty when the record matches, else a message that ends with the
core's and the model's records. After a mismatch the model's state is not
defined; the scoreboard stops at the first error.

``take_trap`` checks, per kind of record:

* Exception: the model's next instruction must raise exactly this exception:
  cause, ``tval``, ``epc`` (its pc) and the privilege the trap enters (from
  ``medeleg``). The model then takes it.
* Interrupt: bit 63 of the cause must be set and the code implemented; the
  interrupt must be pending (its input high in the current level or the
  history, or its software bit set; MBEI is taken as pending, see below) and
  takeable in the current mode; ``epc`` must be the model's next pc, ``tval``
  0, and the privilege the one ``mideleg`` gives. The model then takes it.
* Debug entry (``debug`` set, outside debug mode): ``cause`` is the
  ``dcsr.cause`` value (0 lets the model infer it). Cause 1 requires that the
  next instruction is an ``ebreak`` selected by ``dcsr``; cause 4 requires
  ``dcsr.step``; cause 3 (halt request) is accepted at any boundary; cause 2
  requires that the next instruction fires a trigger with action 1; cause 5
  (halt request before the first retirement since reset) is accepted only
  while nothing has retired.
  ``epc`` must be the model's pc, ``tval`` 0, the privilege 3.
* A trap in debug mode must carry the ``debug`` flag. The model's next
  instruction must be an ``ebreak`` (back to the halt address) or raise an
  exception of the record's cause (to the exception address).

``step_check`` also reports, for the retired instruction: an instruction that
the model would trap on; a ``time`` value below the previous one or above the
bench's ``mtime``; and an interrupt that stays pending (at stable input levels)
and takeable for more than ``irq_take_limit`` (512) retired instructions
without the core taking it (MBEI excluded).

Values taken from the core
--------------------------

The model follows the core where the architecture leaves a value to timing or
to the world outside the hart, and checks what it still can:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Value
     - Why and how
   * - Interrupt timing
     - An interrupt may be taken at any instruction boundary after it becomes
       pending; the inputs cross synchronizers and the trace lags commit. The
       model takes an interrupt where the trace reports it, after checking it
       is pending and enabled, and reports one left untaken too long.
   * - I/O load data
     - The I/O region is the bench's devices. A load there takes its value
       from the trace; the model applies its own sign or zero extension, so a
       wrong extension is still reported.
   * - ``mcycle``, ``cycle``, ``mhpmcounter3..10``, ``hpmcounter3..10``
     - Cycle and event counts are timing. A read takes the core's value.
       ``minstret``/``instret`` are predicted.
   * - ``time``
     - The core's copy lags the bench's ``mtime``. A read takes the core's
       value, checked not to go backwards and not to exceed ``mtime``.
   * - ``mip``/``sip`` input bits
     - MEIP, MTIP, MSIP and the external part of SEIP may show any level seen
       in the input history; the software bits must match exactly.
   * - ``mwhbuserr`` and MBEI
     - Write-back bus errors are asynchronous to the program. A read takes the
       core's value; an MBEI interrupt is accepted when ``mie`` bit 16 and the
       global enable allow it.
   * - Code in the I/O region
     - The debug module's ROM is not in the model unless the bench writes it
       there; its instruction bits come from the trace. For a trap record of
       such code the core's cause is taken, and in debug mode a cause of 1 or
       3 counts as an ``ebreak``.
   * - FP registers not written since reset
     - f0 to f31 have no reset value (the F and D chapter of the
       specification). A result computed from one takes the core's value; the
       flags it raises are unknown, so the next read of ``fflags`` or ``fcsr``
       takes the core's flags (a ``csrrs``/``csrrc`` of them without a read
       leaves them unknown). An FP store of such a register marks the bytes it
       writes unknown; the next load of them takes the core's value and the
       model keeps it. LR, AMOs and page walks read the model's value.
   * - Speculative A bits
     - The core's walker may set a PTE's A bit for a speculative access, which
       the privileged architecture allows for A but not for D. A load whose
       core value differs from the model's only by the A bit of a valid PTE
       with A clear is accepted and the model sets the bit
       (``wh_model_hart.accept_speculative_a_bit``, on by default).

Standalone harness
------------------

Build and run, from the repository root::

    verilator --binary --timing -Wall -Wno-fatal -j 2 -Mdir build/model \
      --top-module wh_model_run -f dv/model/wh_model_run.f
    build/model/Vwh_model_run +hex=prog.hex +log=prog.log [+max_insns=N] \
      [+boot_addr=<hex>] [+hart_id=N]

The harness loads ``+hex``, resets the model to 0x8000_0000 (hart ID 0) with
every interrupt input low, and steps until the test finisher is written or
``+max_insns`` steps (retired instructions plus traps, default 10,000,000)
have run. Each retired instruction and each trap is one line of ``+log``, in
the commit log format of the Integration chapter. A byte store to the UART
transmit register prints the character; I/O loads return 0; ``time`` reads the
number of steps so far. A finisher pass ends with ``$finish``; a finisher
failure, a missing or unparsable hex file, a missing ``+log`` and reaching
``+max_insns`` end with ``$fatal``, so none of them is a pass.

Comparing with QEMU
-------------------

QEMU's ``virt`` machine has the same RAM base and test finisher. For its log to
match the model's, QEMU must run the core's extension set, for example::

    qemu-system-riscv64 -machine virt -bios none -nographic -icount shift=0 \
      -cpu rv64i,m=true,a=true,f=true,d=true,c=true,zicsr=true,zifencei=true,\
    zicntr=true,s=true,u=true,pmp=false,sv39=true,mmu=true -kernel prog.elf

(the ``-cpu`` value is one word). The default ``rv64`` CPU adds V, H, B and
more extensions (another ``misa``, other legal encodings) and Sv48/Sv57,
and with PMP present but unconfigured QEMU refuses S- and U-mode accesses.
Known differences that remain, so that programs compared with QEMU avoid them:

* QEMU performs misaligned loads and stores; the core and the model trap.
* QEMU performs AMOs, LR and SC in the I/O region; the core and the model
  raise access faults.
* QEMU has no ``mwhctl`` or ``mwhbuserr``, and without PMP its ``pmpcfg`` and
  ``pmpaddr`` registers are illegal where the core reads them as 0; its WARL
  choices differ (for example the ``medeleg``, ``mideleg``, ``mie`` and
  ``mcounteren`` masks).
* QEMU 10.0 keeps bit 0 of a value written to ``mepc``; the privileged
  architecture and the model read it as 0.
* QEMU's SC fails when the address differs from the LR's or the memory value
  changed, and its reservation is cleared by xRET; the model's reservation is
  the LR's 64-byte line and survives xRET and the hart's own stores.
* Counter values (``minstret`` includes QEMU's reset code; ``cycle``, ``time``)
  and I/O load values differ.

What was run
------------

The integer model was built with Verilator 5.052 and run on hand-written
smoke programs and random instruction streams that are not kept in the
repository:

* directed programs for the integer, M and RVC arithmetic (expected values
  computed independently), traps and delegation, illegal encodings and their
  ``tval``, CSR access rules, Sv39 (A/D update, SUM, MXR, reserved PTE
  encodings, superpage alignment, non-canonical addresses, fetch faults, TVM,
  TSR, TW, MPRV), AMOs and LR/SC; each passes in the harness, and, without the
  parts listed under `Comparing with QEMU`_, on QEMU with the CPU options
  above, where a comparison of the two logs instruction by instruction showed
  no difference except counter values;
* ten random streams of 6,000 instructions each on fixed seeds (OP, OP-IMM and
  their word forms with random function fields, random RVC parcels including
  reserved encodings, loads and stores including the RVC forms, forward
  branches and jumps, and the trap handler that skips illegal instructions),
  about 180,000 log records, identical to QEMU's log record by record;
* a lockstep smoke test in which one model produces the records and a second
  one checks them: a clean run, an interrupt, a halt request with debug-ROM
  code and ``dret``, an ``ebreak`` in debug mode and a speculative A bit pass;
  a changed write value, pc, trap cause, an interrupt that is not pending, a
  wrong load extension, an ``ecall`` reported as retired, an interrupt left
  untaken, an exception in debug mode without the debug flag and a D bit that
  the model did not set are each reported.

The comparison of the model with QEMU on the project's directed programs is
the test suite's (``dv/tests``).

F and D, as run when they were added (Verilator 5.052):

* ``model_fp`` (``dv/unit/model/tb_model_fp.sv``, in ``dv/tests.list``): the
  DPI-C reference's self-test (167 hand-computed vectors, 0 mismatches), then
  162 single-instruction vectors computed by hand from the F and D chapters
  (every arithmetic operation in the rounding modes that change its result, DYN
  through ``frm``, overflow and underflow with tininess after rounding,
  subnormal results, signalling and quiet NaNs, operands that are not NaN-boxed,
  sign injection, FMIN/FMAX with -0 and NaNs, compare signalling, every FCLASS
  bit, the moves, every FCVT with saturation, NV and NX, the reserved rounding
  modes and encodings, each checked for result, class of the destination,
  flags and FS), and sequences for FP loads and stores (NaN-boxing, FSW of an
  unboxed register, misaligned FLD and FSW, FS after a store), the four RVC
  forms (C.FLDSP to f0 included, and illegal with FS Off), ``fflags``/``frm``/
  ``fcsr`` (layout, reserved bits, FS Dirty on a write and not on a read, SD
  in ``mstatus`` and ``sstatus``, accrual, DYN after a ``frm`` write),
  ``misa``, the traps while FS is Off, and lockstep reports of a wrong FP
  result and of a wrong register class: 640 checks, 0 failed. A copy of the
  model with the NaN-box check of ``unbox`` removed fails 4 of them.
* ``model_lockstep``, ``model_trig``, ``sb_replay_model``, ``sb_replay_qemu``,
  ``sb_replay_corrupt`` (with a new planted corruption: the register class of a
  destination, reported as "rd FP register f6, model integer register x6"; and
  a new comparator check of the class), ``sb_replay_random`` and
  ``axi_mem_check``: pass.
* The standalone harness on the eleven F and D programs of ``dv/tests/cases``
  (``fp_arith_s``, ``fp_arith_d``, ``fp_round``, ``fp_nan``, ``fp_flags``,
  ``fp_fs_off``, ``fp_context``, ``fp_rvc``, ``fp_mem_fwd``, ``fp_pair_chain``,
  ``fp_matmul``; their expected values come from the test suite's own exact
  IEEE model): each ends with the finisher's pass value, and each commit log
  equals QEMU's (with F and D, FP registers logged) record by record with
  ``compare_commits.py``, FP register data included (156,000 records in all).
  On the integer programs the harness's logs equal QEMU's except
  ``interrupts`` (the harness has no interrupt inputs), ``misaligned`` (QEMU
  performs misaligned accesses) and ``zicsr`` (``misa`` with F and D).
* Top-level tests in both configurations on the F and D shared definitions
  before the units were merged, built with the test flags of
  ``dv/run_tests.sh`` but ``-O0`` (a build at the default optimization did not
  finish within 50 minutes on the loaded machine) and run with the same
  run-time arguments plus ``+ignore_trace_rd_fp``, since that core did not
  drive ``trace_rd_fp`` (with the check on, the first integer write was reported
  as an FP one): ``top_vision_host_rv64i_alu``, ``top_vision_host_random_s1``,
  ``top_bringup_min_rv64i_alu``, ``top_bringup_min_random_s1``,
  ``top_vision_host_traps``, ``top_vision_host_priv_mstatus``,
  ``top_vision_host_rvc`` and ``top_vision_host_smode_kernel`` pass;
  ``top_vision_host_zicsr`` fails as it must against that core: it reads
  ``misa`` without F and D (0x8000_0000_0014_1105), the model expects
  0x8000_0000_0014_112D.
* After the F and D units were merged (the core executes F and D), same build
  (``-O0``) and run-time arguments of ``dv/tests.list``, with the check of
  ``trace_rd_fp`` on, vision-host: the reference model and the QEMU log accept
  every record of ``fp_arith_s``, ``fp_arith_d``, ``fp_round``, ``fp_nan``,
  ``fp_flags``, ``fp_fs_off``, ``fp_context``, ``fp_rvc``, ``fp_mem_fwd``,
  ``fp_matmul``, ``fp_pair_chain`` and ``fp_pair_corners`` (about 150,000
  records, FP register data included). ``top_vision_host_fp_flags``,
  ``fp_round``, ``fp_pair_chain``, ``fp_pair_corners``, ``rv64i_alu``,
  ``random_s1`` and ``zicsr``, and ``top_bringup_min_rv64i_alu``, pass;
  ``top_bringup_min_random_s1`` was not run on the merged core. ``fp_arith_s``,
  ``fp_arith_d``, ``fp_nan``, ``fp_fs_off``, ``fp_context``, ``fp_rvc``,
  ``fp_mem_fwd`` and ``fp_matmul`` fail only in the bench's event check
  (``wh_tb_events``): its count of loads and stores from the trace takes the
  integer opcodes only, where the core's events 68 and 69 count FP loads and
  stores too. ``top_vision_host_random_fp_s31`` had checked 21,893 records
  (1,050 FP register writes) without a mismatch when the run's wall-clock limit
  of 1,500 s ended it, and ``top_vision_host_random_fp_s32`` was stopped at
  36,667 records without a mismatch: neither is a pass.
* ``verilator --lint-only -Wall`` of ``tb_model_lockstep``: three warnings,
  all in code older than F and D (an unused variable, an unused parameter, an
  unused argument bit range). slang with ``lint/slang.flags`` on the package
  and the harness: the F and D code adds no diagnostic; what remains is older (unused class methods of the
  API, one sign comparison in ``wh_model_trig``, one width mix and two unused
  variables in ``wh_model_hart`` and ``wh_model``).

What the model does not implement
---------------------------------

* Timing: cycles, the WFI wait, cache and TLB behaviour. The model has no TLB,
  so it always uses the current page tables; it matches the core only for
  software that issues ``sfence.vma`` as the privileged architecture
  requires. ``fence.i`` is likewise not needed by the model.
* The priority among interrupts is not checked in lockstep (the inputs reach
  the core at different times through the synchronizers); only that the one
  taken is pending and enabled.
* Loss of the reservation by the core's eviction of the reserved line: the
  model predicts success for such an SC. The core evicts the line only through
  the hart's own accesses, so constrained LR/SC sequences agree.
* The values of ``mcycle`` and the programmable counters, and the core's
  write-back bus-error status, are not predicted.
* PMP entries, the N, V and H extensions, Zfh, Zfa, Sstc, PBMT and Svnapot:
  none is in the core (their F-related encodings are illegal in the model).
* The FP rounding arithmetic is shared with the FP unit benches (the DPI-C
  reference): an error in it would not be found by comparing the model with
  the core, since the units were checked against the same file. Its own
  self-test (hand-computed vectors) and the model's test (below) are the
  independent checks of it. Triggers and Sscofpmf follow the registers chapter (above);
  whether the core counts in an inhibited mode, and when a counter overflows,
  are not predicted.
* Writes by another bus master: the model keeps its own copy of memory and sees
  only the core's stores. A bench component that changes memory as another
  master would (a PTE rewritten between a walk's read and its update) must
  write it through ``wh_tb_env::external_write``, which writes the memory
  agent's and the model's memory in the same cycle (the AXI agent's PTE
  rewrite does so); a write straight into the memory agent is not seen by the
  model. The model is then a few cycles behind the core (at the record the
  scoreboard has reached): an access that the core made before the write
  landed but that the model checks after it would see the new value in the
  model; the tests that use another master's write have no such access.
* Misaligned accesses are never emulated.
