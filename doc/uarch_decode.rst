Decode and MOP detection microarchitecture
==========================================

This chapter specifies the decode unit in ``rtl/decode`` (top module
``wh_decode``): the ID stage with ``decode_width`` decoders for RV64IMAFDC,
Zicsr, Zifencei and the privileged instructions, the expansion of every RV64C
encoding, illegal-instruction detection, the resolution of FP rounding modes,
the macro-op (MOP) detector with integer and FP pairs, its training path and
the MOP pointer table (MPT). It refines the architecture chapter's sections
"Stages", "Macro-op scheme" (subsections "Candidates", "Detector", "MOP
pointer table", "Last-arriving-operand feedback", "Grouping enable"), "Flush
at commit" and "Next release: F and D", and the chapter "F and D in the
core" (sections "Register classes and tags", "Decode" and "FP pairs"), which
fixes the records and rules shared with the other units. Formation and
dependence conversion are the rename unit's and are not specified here.

The detector follows the dissertation *Macro-op Scheduling and Execution*
(I. Kim, University of Wisconsin-Madison, 2004), chapter "Macro-op
Scheduling": section "MOP scope" for the 8-instruction scope, section "Cycle
conditions through register dependences" for the cycle heuristic, section
"Cycle conditions through memory dependences" for the store-and-load rule,
section "MOP detection process" for the oldest-first scan with one tail per
head, section "MOP pointers" for forward pointers with one control bit, and
section "The effects of last-arriving operands" for the harmful-pointer
filter. The instruction encodings follow *The RISC-V Instruction Set Manual,
Volume I: Unprivileged ISA*, chapters "RV32I Base Integer Instruction Set",
"RV64I Base Integer Instruction Set", "M Standard Extension", "A Standard
Extension", "F Standard Extension for Single-Precision Floating-Point", "D
Standard Extension for Double-Precision Floating-Point", "Zicsr", "Zifencei"
and "C Standard Extension for Compressed Instructions" (section "RVC
Instruction Set Listings"), and *Volume II: Privileged Architecture*, chapter
"Machine-Level ISA" and "Supervisor-Level ISA" for the privileged
instructions and the FS field of mstatus (section "Extension Context Status in
mstatus Register"), and *RISC-V External Debug Support*, section "Core
Debug" for ``dret``.

The rules of `MOP detector`_ and `Training`_ are complete enough to build a
cycle-exact reference model from; the unit tests do that.

Status: written before the RTL. What was run is listed in `Verification`_.

Overview
--------

.. code-block:: text

    wh_fetch_if (IF2/IB)                                   wh_branch_if, wh_flush_if,
        |                                                  wh_csr_status_if
        v                                                        |
   +-----------------------------+      +------------------------v------------+
   | wh_decode_slot x W          |      | break = kill | flush | grouping off |
   |  wh_decode_rvc (expander)   |      +-------------------------------------+
   |  wh_decode_insn (32-bit)    |
   +-------------+---------------+
                 | ID output register (dec_uop_t x W) ---------> wh_decode_if (RN1)
                 | copy of each transferred group
                 v
   +-----------------------------+  decisions   +-------------------------------+
   | wh_decode_mop_detect        |------------->| wh_decode_mop_train           |
   |  D0 register, producer      |  (D2, regs)  |  per-visit records, change    |
   |  search, 7-entry history,   |              |  test, write queue, refusal   |
   |  window of W+7 entries,     |              |  event counters --------------+--> wh_perf_if
   |  oldest-first pairing       |              +---------------+---------------+
   +-----------------------------+                              | one write a cycle
                                                                v
   wh_mpt_if (IF0/IF1) <------------------------> +-------------------------------+
   wh_mop_feedback_if --> wh_ftq_read_if (N=1) -->| wh_mpt                        |
                                                  |  valid, tag, harmful, victim  |
                                                  |  in flops; pointers in one    |
                                                  |  wh_ram_1r1w per way          |
                                                  +-------------------------------+

Modules (one per file, in ``rtl/decode``):

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``wh_decode``
     - Unit top: the decoders, the ID output register and handshake, the
       break condition, the detector, training and MPT instances.
   * - ``wh_decode_slot``
     - One decoder: RVC expansion, 32-bit decode, exception selection, MOP
       pointer pass-through. Combinational.
   * - ``wh_decode_rvc``
     - RV64C parcel to its 32-bit equivalent and a reserved flag.
       Combinational.
   * - ``wh_decode_insn``
     - 32-bit instruction to the ``dec_uop_t`` operation fields and an
       illegal flag. Combinational.
   * - ``wh_decode_mop_detect``
     - MOP detector: input register, producer search, window, pairing
       decisions.
   * - ``wh_decode_mop_train``
     - Records per fetch-block visit, write queue to the MPT, refusal and
       stale-pointer event counters.
   * - ``wh_mpt``
     - MOP pointer table: read for the front end, training write, harmful
       marks from the scheduler's feedback, flash invalidation.
   * - ``wh_decode_pkg``
     - Unit-internal types (detector input and window entries, decisions,
       training writes) and the MPT index and tag functions.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 42

   * - Parameter
     - vision-host
     - bringup-min
     - Meaning
   * - ``CFG.decode_width`` (W)
     - 4
     - 2
     - Decoders, slots of ``wh_fetch_if`` and ``wh_decode_if``, detector
       instructions taken and decided per cycle.
   * - ``MOP_SCOPE`` (package)
     - 8
     - 8
     - Instructions examined per head: the head and the next 7.
   * - Window entries (W + 7)
     - 11
     - 9
     - Detector window (flops); see `Window`_ for why it never overflows.
   * - ``CFG.mpt_entries``
     - 256
     - 32
     - MPT entries, one per fetch block.
   * - ``CFG.mpt_ways``
     - 2
     - 2
     - MPT associativity (any power of two of at least 1).
   * - MPT sets (entries / ways)
     - 128
     - 16
     - Index bits 4 + log2(sets) - 1 .. 4 of the block address.
   * - ``MPT_TAG_BITS`` (package)
     - 12
     - 12
     - Partial tag: the block address bits above the index folded by XOR.
   * - ``MPT_WQ_DEPTH`` (package)
     - 4
     - 4
     - Training write queue entries.
   * - ``EVENT_CNT_BITS`` (package)
     - 4
     - 4
     - Width of each event backlog counter (saturates at 15).

Elaboration checks (besides ``cfg_check``): ``mpt_entries / mpt_ways`` at
least 2; ``mpt_ways`` at least 1; ``decode_width`` 2 or 4 (``cfg_check``).

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port
     - Use in the decode unit
   * - ``clk``, ``rst_n``
     - Core clock, synchronous active-low reset.
   * - ``wh_fetch_if.decode fetch_i``
     - ``valid``, ``slot`` in; ``ready`` out (see `ID stage`_).
   * - ``wh_decode_if.decode decode_o``
     - ``valid``, ``uop`` out from the ID output register; ``ready`` in.
   * - ``wh_mpt_if.mpt mpt_i``
     - ``rd_valid``, ``rd_vaddr`` in at IF0; ``rd_ptr`` out at IF1.
   * - ``wh_mop_feedback_if.decode feedback_i``
     - ``valid``, ``ftq_idx``, ``ftq_offset``: a pointer to mark harmful.
   * - ``wh_ftq_read_if.reader ftq_o`` (N = 1)
     - ``rd_idx`` = ``feedback_i.ftq_idx``; ``rd_block_pc`` gives the block
       address of the reported head. ``rd_next_pc`` is not used.
   * - ``wh_flush_if.sink flush_i``
     - ``valid``: break (see `Breaks`_); with ``fence_i``: MPT invalidation,
       training queue cleared. ``kind``, ``pc``, ``icache_inval_done`` are
       not used.
   * - ``wh_branch_if.sink branch_i``
     - ``kill.valid``: break. ``resolve`` and ``kill_resolve`` are not used
       (decode holds no branch mask: everything in ID is younger than any
       branch that resolves).
   * - ``wh_csr_status_if.sink csr_status_i``
     - ``mwhctl.mop_group_en``; ``fs`` (mstatus.FS) and ``frm`` for the FP
       rules of `Illegal instructions`_ and `Rounding mode`_; ``trig`` for the
       execute triggers. The other fields are not used (see `Illegal
       instructions`_ for the privilege rules).
   * - ``wh_perf_if.decode_src perf_o``
     - ``perf_decode_t`` (see `Performance events`_).

ID stage
--------

Decode is one pipeline stage. The W decoders work on the fetch slots
combinationally; their results are written into the ID output register, which
drives ``decode_o``.

* ``fetch_i.ready`` = ``decode_o.ready`` or no slot of the output register is
  valid. It does not depend on ``fetch_i.valid``.
* A group is taken (``take``) when ``fetch_i.ready`` is high, no break is seen
  in the cycle (kill or flush; grouping enable does not matter here) and
  ``fetch_i.valid[0]`` is high: the output register loads all W slots
  (``valid`` = ``fetch_i.valid``).
* When ``fetch_i.ready`` is high and no group is taken, the output register's
  valid bits are cleared (its content was taken by rename or it was empty).
* When ``decode_o.ready`` is low and the register holds a group, it holds it
  unchanged.
* ``branch_i.kill.valid`` or ``flush_i.valid`` in cycle b clears every valid
  bit at the end of b; the fetch slots of b are not taken. Rename also sees
  the kill or flush and discards what ``decode_o`` offers in b.
* Output valid bits are reset; the uop payload is a datapath register with a
  load enable and no reset.

A group *transfers* to rename in a cycle in which ``decode_o.valid[0]`` and
``decode_o.ready`` are high and no break is seen. The transferred groups form
the *decoded stream* that the MOP detector examines; it is the stream that
formation sees.

Execute triggers (registers chapter, "Triggers"): each slot's PC is compared
with the four triggers' ``tdata2`` (``trig_compare`` of ``wh_core_pkg``: four
64-bit compares a slot) and qualified by their ``execute`` bits. The action
of the triggers that fire on these matches alone (``trig_fire_exec``: an
unchained trigger, or a chain whose two triggers both match the PC) is
``trig``, taken by the ROB at the head; the match vector is ``trig_exec``,
which rename hands to the LSQ entry of a load or store so that the LSU can
complete a chain of an execute and a load or store trigger. Both go into the
ID output register; no valid or ready depends on them.

Timing: RVC expansion (a multiplexer of the quadrant tables), the 32-bit
decode (opcode and function-field compares) and the exception and field
selection lie between the instruction buffer's output and the ID register,
in parallel with the trigger compares of the slot's PC.
A generic Yosys synthesis of the vision-host unit (no technology mapping, the
pointer RAMs built as flops by the simulation model of the RAM wrapper) gives
about 95,000 generic cells; no timing analysis has been run on this unit.

Decoder output
--------------

Conventions for every ``dec_uop_t`` produced:

* ``ftq_idx``, ``ftq_offset``, ``pred_taken`` are copied from the slot.
* ``insn``: the 32-bit instruction; for RVC the parcel in bits 15:0 with bits
  31:16 zero. ``is_rvc`` is copied from the slot; a slot with ``is_rvc`` = 1 is
  decoded from its parcel by the expander (a parcel with bits 1:0 = ``11`` is
  then illegal), any other slot by the 32-bit decoder.
* ``rd``, ``rs1``, ``rs2``, ``rs3`` are the instruction fields 11:7, 19:15,
  24:20 and 31:27 of the (expanded) 32-bit instruction, whatever the
  instruction. ``rd_valid``, ``rs1_valid``, ``rs2_valid``, ``rs3_valid`` are
  set only for a register the instruction writes or reads; an integer
  register only when the field is not ``x0``, an FP register also for f0 (f0
  is an ordinary register). An integer source with valid 0 reads zero: the
  consumer supplies zero, never a renamed value.
* ``rd_fp``, ``rs1_fp``, ``rs2_fp`` are set for a used field that names an FP
  register (table below); ``rs3`` is read only by the R4 forms and is always
  an FP register. They are 0 for fields the instruction does not use.
* ``fp_fmt``: the instruction's format, the fmt field of OP-FP and the R4
  forms (S or D; for FCVT.S.D and FCVT.D.S the result's format, for the
  conversions to and from integers the FP side's), S for FLW and FSW, D for
  FLD and FSD; S for every other instruction.
* ``fp_rm``: the resolved rounding mode of an instruction with an rm field
  (`Rounding mode`_), 0 for every other instruction. It is never 5, 6 or 7.
* ``fp_dirty``: set for every F and D instruction except FSW, FSD, FMV.X.W,
  FMV.X.D and FCLASS.
* ``imm`` is the immediate of the format, sign-extended to 32 bits (bits
  31:12 of a U-type immediate with bits 11:0 zero); for shifts by an
  immediate the shift amount zero-extended (6 bits, 5 for the W forms); for
  CSR instructions the CSR address zero-extended; 0 for instructions without
  an immediate (R-type, AMOs, FENCE, system instructions).
* ``trig`` and ``trig_exec``: the execute-trigger action and matches of the
  slot's PC (`ID stage`_), also for an instruction with an exception.
* ``mop_ptr`` is the slot's pointer with ``valid`` cleared when
  ``mwhctl.mop_group_en`` is 0 (the other fields are copied).
* ``exc``: a fetch exception of the slot is copied and wins; otherwise an
  illegal instruction gives ``{valid: 1, code: EXC_ILLEGAL_INSN,
  second_parcel: 0}``; otherwise ``valid`` = 0. The trap value of an illegal
  instruction is ``insn`` (the ROB takes it from there).
* An instruction with ``exc.valid`` executes nothing: ``fu`` = ``FU_SYS``,
  ``op`` = 0, ``op32`` = 0, ``mem_size`` = ``MEM_SIZE_B``, ``mem_unsigned`` = 0,
  ``src1_sel`` = ``SRC1_REG``, ``src2_sel`` = ``SRC2_REG``, ``imm`` = 0,
  ``csr_imm`` = 0, ``rd`` = ``rs1`` = ``rs2`` = ``rs3`` = 0, every register
  valid and class bit 0, ``fp_fmt`` = S, ``fp_rm`` = 0, ``fp_dirty`` = 0,
  ``serialize`` = 0.
* ``serialize`` is 1 exactly for ``FU_CSR``, ``FU_SYS`` and ``FU_AMO``
  instructions without an exception.

Decode table (32-bit)
~~~~~~~~~~~~~~~~~~~~~

Fields not named are 0 (``op32``, ``mem_unsigned``, ``csr_imm``), ``MEM_SIZE_B``
(``mem_size``), ``SRC1_REG`` / ``SRC2_REG``. "rd", "rs1", "rs2" mark the
integer registers whose valid bit follows the field (valid when not ``x0``);
"frd", "frs1", "frs2", "frs3" mark FP registers (valid, class bit set).

.. list-table::
   :header-rows: 1
   :widths: 24 10 16 14 14 22

   * - Instructions
     - fu
     - op
     - src1 / src2
     - registers
     - imm, other fields
   * - LUI
     - ALU
     - ADD
     - ZERO / IMM
     - rd
     - U-immediate
   * - AUIPC
     - ALU
     - ADD
     - PC / IMM
     - rd
     - U-immediate
   * - ADDI, SLTI, SLTIU, XORI, ORI, ANDI
     - ALU
     - ADD, SLT, SLTU, XOR, OR, AND
     - REG / IMM
     - rd, rs1
     - I-immediate
   * - SLLI, SRLI, SRAI
     - ALU
     - SLL, SRL, SRA
     - REG / IMM
     - rd, rs1
     - shamt[5:0]
   * - ADDIW; SLLIW, SRLIW, SRAIW
     - ALU
     - ADD; SLL, SRL, SRA
     - REG / IMM
     - rd, rs1
     - I-immediate; shamt[4:0]; ``op32``
   * - ADD, SUB, SLL, SLT, SLTU, XOR, SRL, SRA, OR, AND
     - ALU
     - same name
     - REG / REG
     - rd, rs1, rs2
     -
   * - ADDW, SUBW, SLLW, SRLW, SRAW
     - ALU
     - ADD, SUB, SLL, SRL, SRA
     - REG / REG
     - rd, rs1, rs2
     - ``op32``
   * - MUL, MULH, MULHSU, MULHU; MULW
     - MUL
     - same name; MUL
     - REG / REG
     - rd, rs1, rs2
     - ``op32`` for MULW
   * - DIV, DIVU, REM, REMU; DIVW, DIVUW, REMW, REMUW
     - DIV
     - DIV, DIVU, REM, REMU
     - REG / REG
     - rd, rs1, rs2
     - ``op32`` for the W forms
   * - JAL
     - BRU
     - JAL
     - PC / IMM
     - rd
     - J-immediate
   * - JALR
     - BRU
     - JALR
     - REG / IMM
     - rd, rs1
     - I-immediate (target rs1 + imm; link pc + 2 or 4)
   * - BEQ, BNE, BLT, BGE, BLTU, BGEU
     - BRU
     - same name
     - REG / REG
     - rs1, rs2
     - B-immediate
   * - LB, LH, LW, LD, LBU, LHU, LWU
     - LOAD
     - MEM_LOAD
     - REG / IMM
     - rd, rs1
     - I-immediate; ``mem_size`` B, H, W, D; ``mem_unsigned`` for LBU, LHU,
       LWU
   * - SB, SH, SW, SD
     - STORE
     - MEM_STORE
     - REG / IMM
     - rs1 (base), rs2 (data)
     - S-immediate; ``mem_size``
   * - LR.W/D
     - AMO
     - MEM_LR
     - REG / REG
     - rd, rs1
     - ``mem_size`` W, D; ``serialize``
   * - SC.W/D, AMOSWAP, AMOADD, AMOXOR, AMOAND, AMOOR, AMOMIN, AMOMAX,
       AMOMINU, AMOMAXU (.W/.D)
     - AMO
     - MEM_SC, MEM_AMO_*
     - REG / REG
     - rd, rs1, rs2
     - ``mem_size`` W, D; ``serialize``; aq and rl are not decoded (AMOs
       execute alone at the ROB head)
   * - FENCE (also FENCE.TSO and every fm/pred/succ value)
     - SYS
     - FENCE
     -
     -
     - ``serialize``
   * - FENCE.I
     - SYS
     - FENCE_I
     -
     -
     - ``serialize``
   * - ECALL, EBREAK, MRET, SRET, DRET, WFI
     - SYS
     - same name
     -
     -
     - ``serialize``
   * - SFENCE.VMA
     - CSR
     - SFENCE_VMA
     - REG / REG
     - rs1, rs2
     - ``serialize``
   * - CSRRW, CSRRS, CSRRC
     - CSR
     - RW, RS, RC
     - REG / IMM
     - rd, rs1
     - imm = CSR address; ``serialize``
   * - CSRRWI, CSRRSI, CSRRCI
     - CSR
     - RW, RS, RC
     - REG / IMM
     - rd
     - imm = CSR address; ``csr_imm``; the ``rs1`` field is the uimm
       (``rs1_valid`` = 0); ``serialize``
   * - FLW, FLD
     - LOAD
     - MEM_LOAD
     - REG / IMM
     - frd, rs1
     - I-immediate; ``mem_size`` W, D; ``fp_fmt`` S, D; ``fp_dirty``
   * - FSW, FSD
     - STORE
     - MEM_STORE
     - REG / IMM
     - rs1 (base), frs2 (data)
     - S-immediate; ``mem_size`` W, D; ``fp_fmt`` S, D
   * - FMADD, FMSUB, FNMSUB, FNMADD (.S/.D)
     - FMA
     - FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD
     - REG / REG
     - frd, frs1, frs2, frs3
     - ``fp_fmt``; ``fp_rm``; ``fp_dirty``
   * - FADD, FSUB, FMUL (.S/.D)
     - FMA
     - FP_ADD, FP_SUB, FP_MUL
     - REG / REG
     - frd, frs1, frs2
     - ``fp_fmt``; ``fp_rm``; ``fp_dirty``
   * - FDIV; FSQRT (rs2 = 0) (.S/.D)
     - FDIV
     - FP_DIV; FP_SQRT
     - REG / REG
     - frd, frs1, frs2; frd, frs1
     - ``fp_fmt``; ``fp_rm``; ``fp_dirty``
   * - FSGNJ, FSGNJN, FSGNJX; FMIN, FMAX (.S/.D)
     - FMISC
     - FP_SGNJ, FP_SGNJN, FP_SGNJX; FP_MIN, FP_MAX
     - REG / REG
     - frd, frs1, frs2
     - ``fp_fmt``; ``fp_dirty`` (funct3 selects the operation)
   * - FEQ, FLT, FLE (.S/.D)
     - FMISC
     - FP_EQ, FP_LT, FP_LE
     - REG / REG
     - rd, frs1, frs2
     - ``fp_fmt``; ``fp_dirty``
   * - FCLASS (.S/.D), FMV.X.W, FMV.X.D (rs2 = 0)
     - FMISC
     - FP_CLASS, FP_MV_X_F
     - REG / REG
     - rd, frs1
     - ``fp_fmt`` (not ``fp_dirty``)
   * - FMV.W.X, FMV.D.X (rs2 = 0)
     - FMISC
     - FP_MV_F_X
     - REG / REG
     - frd, rs1
     - ``fp_fmt``; ``fp_dirty``
   * - FCVT.W, FCVT.WU, FCVT.L, FCVT.LU (.S/.D; rs2 = 0 .. 3)
     - FCVT
     - FP_CVT_X_F
     - REG / REG
     - rd, frs1
     - ``fp_fmt`` (source); ``fp_rm``; ``fp_dirty``; integer format in
       ``rs2[1:0]``
   * - FCVT.S.W, .S.WU, .S.L, .S.LU, FCVT.D.W, .D.WU, .D.L, .D.LU (rs2 = 0 .. 3)
     - FCVT
     - FP_CVT_F_X
     - REG / REG
     - frd, rs1
     - ``fp_fmt`` (result); ``fp_rm``; ``fp_dirty``; integer format in
       ``rs2[1:0]``
   * - FCVT.S.D (fmt S, rs2 = 1), FCVT.D.S (fmt D, rs2 = 0)
     - FCVT
     - FP_CVT_F_F
     - REG / REG
     - frd, frs1
     - ``fp_fmt`` (result); ``fp_rm``; ``fp_dirty``

Every F and D instruction has an rm field but the sign injections, FMIN, FMAX,
the compares, FCLASS and the FMV moves, whose funct3 is a function field. The
rm field is decoded (`Rounding mode`_) for every instruction that has it,
FCVT.D.S, FCVT.D.W and FCVT.D.WU included, whose results are exact.

Illegal instructions
~~~~~~~~~~~~~~~~~~~~

The decoder flags every encoding that the table above does not list:

* a 32-bit instruction whose bits 1:0 are not ``11``, and every major opcode
  other than LOAD, LOAD-FP, MISC-MEM, OP-IMM, AUIPC, OP-IMM-32, STORE,
  STORE-FP, AMO, OP, LUI, OP-32, MADD, MSUB, NMSUB, NMADD, OP-FP, BRANCH,
  JALR, JAL and SYSTEM (this covers the custom opcodes and the 48-bit and
  longer encodings);
* JALR with funct3 not 0; BRANCH with funct3 010 or 011; LOAD with funct3
  111; STORE with funct3 100 to 111;
* OP-IMM SLLI with imm[11:6] not 0, SRLI/SRAI with imm[11:6] not 000000 or
  010000 (SRAI only for 010000);
* OP-IMM-32 with funct3 010, 011, 100, 110, 111; SLLIW with funct7 not 0;
  SRLIW/SRAIW with funct7 not 0000000 or 0100000;
* OP with funct7 other than 0000000, 0100000 (only with funct3 000 and 101)
  and 0000001;
* OP-32 with funct7 0000000 and funct3 other than 000, 001, 101; funct7
  0100000 and funct3 other than 000, 101; funct7 0000001 and funct3 001, 010,
  011; any other funct7;
* MISC-MEM with funct3 other than 000 and 001 (FENCE ignores its fm, pred,
  succ, rs1 and rd fields and FENCE.I its imm, rs1 and rd fields, as the
  manual requires of base implementations);
* AMO with funct3 other than 010 and 011, with a funct5 other than the eleven
  listed, and LR with rs2 not 0;
* SYSTEM funct3 000 other than the six exact encodings of ECALL, EBREAK,
  MRET, SRET, DRET, WFI and SFENCE.VMA (funct7 0001001, rd = 0); SYSTEM
  funct3 100;
* LOAD-FP and STORE-FP with funct3 other than 010 (FLW, FSW) and 011 (FLD,
  FSD) (the other widths are vector loads and stores);
* MADD, MSUB, NMSUB, NMADD and OP-FP with fmt 10 or 11 (half and quad
  precision);
* an instruction with an rm field (table above) whose rm is 5 or 6;
* OP-FP with funct5 other than the thirteen of the table; FSGNJ with funct3
  011 to 111; FMIN/FMAX with funct3 010 to 111; FEQ/FLT/FLE with funct3 011
  to 111; funct5 11100 with funct3 other than 000 (FMV.X) and 001 (FCLASS);
  FMV.W.X/FMV.D.X with funct3 other than 000; FSQRT, FCLASS, FMV.X.W/D and
  FMV.W.X/D.X with rs2 not 0; FCVT to or from an integer with rs2 4 to 31;
  FCVT between the formats with rs2 other than 1 (fmt S) or 0 (fmt D);
* every reserved RVC form (see `RVC expansion`_).

State rules applied in the ID stage from ``csr_status_i``, with the same
exception (``EXC_ILLEGAL_INSN``, trap value ``insn``):

* every F and D instruction (FP loads and stores, C.FLD, C.FSD, C.FLDSP and
  C.FSDSP included) while ``csr_status.fs`` is ``FS_OFF``;
* an instruction whose rm field is DYN (111) while ``csr_status.frm`` holds
  5, 6 or 7.

The accesses to fflags, frm and fcsr are CSR instructions; the CSR unit makes
them illegal while FS is Off.

Rounding mode
~~~~~~~~~~~~~

``fp_rm`` = the rm field for a static mode (0 to 4); for DYN (7) it is
``csr_status.frm``, read in the cycle the instruction is decoded. frm changes
only through a CSR write, which is serializing and flushes the younger
instructions after it retires, so no instruction in flight was decoded with an
older frm. No uop carries DYN: the FP units never see it.

Other state rules
~~~~~~~~~~~~~~~~~

Rules that depend on the privilege mode or on CSR state other than FS and frm
are not decided here:
the CSR access rules, ``mret`` below M, ``sret`` in U or with TSR,
``sfence.vma`` in U or with TVM, ``wfi`` in U or with TW, ``dret`` outside
debug mode. All of these instructions are serializing and are performed alone
at the ROB head, where the trap and CSR unit holds the state they depend on
and raises the illegal-instruction exception (registers chapter, "Access rules"
and "Illegal-instruction sources").

RVC expansion
~~~~~~~~~~~~~

Each valid RV64C parcel is replaced by the 32-bit instruction it expands to
and decoded by the 32-bit decoder; ``insn`` keeps the parcel. rd', rs1', rs2'
denote ``x8 + field``. HINT code points expand to the instruction they are
encoded as and change no architectural state (``rd`` = ``x0`` has no valid
bit). Reserved code points raise an illegal-instruction exception.

.. list-table::
   :header-rows: 1
   :widths: 10 22 40 28

   * - Quadrant, funct3
     - Instruction
     - Expansion
     - Reserved (illegal)
   * - 0, 000
     - C.ADDI4SPN
     - ``addi rd', x2, nzuimm``
     - nzuimm = 0 (includes the all-zero parcel)
   * - 0, 001 / 101
     - C.FLD / C.FSD
     - ``fld frd', uimm(rs1')`` / ``fsd frs2', uimm(rs1')``
     - (illegal with FS Off, as FLD and FSD)
   * - 0, 010 / 011
     - C.LW / C.LD
     - ``lw`` / ``ld rd', uimm(rs1')``
     -
   * - 0, 100
     - reserved
     - none
     - always
   * - 0, 110 / 111
     - C.SW / C.SD
     - ``sw`` / ``sd rs2', uimm(rs1')``
     -
   * - 1, 000
     - C.ADDI, C.NOP
     - ``addi rd, rd, imm``
     -
   * - 1, 001
     - C.ADDIW
     - ``addiw rd, rd, imm``
     - rd = 0
   * - 1, 010
     - C.LI
     - ``addi rd, x0, imm``
     -
   * - 1, 011, rd = 2
     - C.ADDI16SP
     - ``addi x2, x2, nzimm``
     - nzimm = 0
   * - 1, 011, rd != 2
     - C.LUI
     - ``lui rd, nzimm``
     - nzimm = 0
   * - 1, 100, bits 11:10 = 00 / 01
     - C.SRLI / C.SRAI
     - ``srli`` / ``srai rd', rd', shamt`` (shamt 0 is a HINT)
     -
   * - 1, 100, 10
     - C.ANDI
     - ``andi rd', rd', imm``
     -
   * - 1, 100, 11, bit 12 = 0
     - C.SUB, C.XOR, C.OR, C.AND
     - ``sub``, ``xor``, ``or``, ``and rd', rd', rs2'``
     -
   * - 1, 100, 11, bit 12 = 1
     - C.SUBW, C.ADDW
     - ``subw``, ``addw rd', rd', rs2'``
     - bits 6:5 = 10 or 11
   * - 1, 101
     - C.J
     - ``jal x0, offset``
     -
   * - 1, 110 / 111
     - C.BEQZ / C.BNEZ
     - ``beq`` / ``bne rs1', x0, offset``
     -
   * - 2, 000
     - C.SLLI
     - ``slli rd, rd, shamt``
     -
   * - 2, 001 / 101
     - C.FLDSP / C.FSDSP
     - ``fld frd, uimm(x2)`` / ``fsd frs2, uimm(x2)``
     - (f0 is a valid C.FLDSP destination; illegal with FS Off)
   * - 2, 010 / 011
     - C.LWSP / C.LDSP
     - ``lw`` / ``ld rd, uimm(x2)``
     - rd = 0
   * - 2, 100, bit 12 = 0, rs2 = 0
     - C.JR
     - ``jalr x0, 0(rs1)``
     - rs1 = 0
   * - 2, 100, bit 12 = 0, rs2 != 0
     - C.MV
     - ``add rd, x0, rs2``
     -
   * - 2, 100, bit 12 = 1, rs1 = rs2 = 0
     - C.EBREAK
     - ``ebreak``
     -
   * - 2, 100, bit 12 = 1, rs2 = 0, rs1 != 0
     - C.JALR
     - ``jalr x1, 0(rs1)``
     -
   * - 2, 100, bit 12 = 1, rs2 != 0
     - C.ADD
     - ``add rd, rd, rs2``
     -
   * - 2, 110 / 111
     - C.SWSP / C.SDSP
     - ``sw`` / ``sd rs2, uimm(x2)``
     -

The immediates are scattered as in the manual's RVC listings: C.ADDI4SPN
nzuimm[5:4|9:6|2|3] in bits 12:5; C.LW/C.SW uimm[5:3] in 12:10 and uimm[2|6]
in 6:5; C.LD/C.SD uimm[5:3] in 12:10 and uimm[7:6] in 6:5; C.ADDI, C.ADDIW,
C.LI, C.ANDI imm[5] in 12 and imm[4:0] in 6:2 (sign-extended); C.ADDI16SP
nzimm[9] in 12 and nzimm[4|6|8:7|5] in 6:2; C.LUI nzimm[17] in 12 and
nzimm[16:12] in 6:2; shifts shamt[5] in 12 and shamt[4:0] in 6:2; C.J
offset[11|4|9:8|10|6|7|3:1|5] in 12:2; C.BEQZ/C.BNEZ offset[8|4:3] in 12:10
and offset[7:6|2:1|5] in 6:2; C.LWSP uimm[5] in 12 and uimm[4:2|7:6] in 6:2;
C.LDSP uimm[5] in 12 and uimm[4:3|8:6] in 6:2; C.SWSP uimm[5:2|7:6] in 12:7;
C.SDSP uimm[5:3|8:6] in 12:7. C.FLD and C.FSD have the immediates of C.LD and
C.SD, C.FLDSP and C.FSDSP those of C.LDSP and C.SDSP; rd', rs2' of C.FLD and
C.FSD name ``f8 + field``.

MOP detector
------------

The detector examines the decoded stream (see `ID stage`_) and decides for
every instruction, in program order, whether it is the head of a pair and
where the pair's tail is. It forms integer pairs (a single-cycle ALU head)
and FP pairs (an FMA head and an FMA tail) with the same scope, pointer
format and rules, and one more refusal for FP pairs (rule 7).

A register is its class and number everywhere in the detector: ``x5`` and
``f5`` are different registers. The producer search, the consumer relation,
the head-to-tail link and the cycle heuristic compare the class bit
(``rd_fp``, ``rs1_fp``, ``rs2_fp``; ``rs3`` is FP) as well as the number. It sits off the critical path: nothing in ID, RN1
or later waits for it, and its decisions reach formation only through the MPT,
the next time the block is fetched.

Instruction attributes
~~~~~~~~~~~~~~~~~~~~~~

Computed from each transferred ``dec_uop_t`` (an instruction with
``exc.valid`` is none of the candidate kinds):

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Attribute
     - Definition
   * - head candidate
     - ``fu`` = ``FU_ALU``, ``rd_valid``, no exception (OP, OP-IMM, OP-32,
       OP-IMM-32, LUI, AUIPC and their RVC forms); or ``fu`` = ``FU_FMA``,
       no exception (FADD, FSUB, FMUL and the four R4 forms, both formats).
   * - ALU tail kind
     - ``fu`` = ``FU_ALU``, no exception (a destination is not required).
   * - FMA tail kind
     - ``fu`` = ``FU_FMA``, no exception.
   * - store tail kind
     - ``fu`` = ``FU_STORE`` with ``rs2_fp`` = 0 (an integer store: FP stores
       are never tails), no exception; its link is ``rs1`` (the base).
   * - branch tail kind
     - ``fu`` = ``FU_BRU`` with ``op`` a conditional branch (BEQ ... BGEU), no
       exception.
   * - writes r
     - ``rd_valid`` and (``rd_fp``, ``rd``) = r.
   * - reads r
     - (``rs1_valid`` and (``rs1_fp``, ``rs1``) = r) or (``rs2_valid`` and
       (``rs2_fp``, ``rs2``) = r) or (``rs3_valid`` and (FP, ``rs3``) = r).
   * - store / load
     - ``fu`` = ``FU_STORE`` / ``FU_LOAD`` (FP stores and loads included).
   * - serializing
     - ``serialize`` or ``exc.valid`` (CSR access, FENCE, FENCE.I,
       SFENCE.VMA, AMO, LR, SC, ECALL, EBREAK, WFI, MRET, SRET, DRET; and an
       instruction that traps at commit).
   * - indirect jump
     - ``fu`` = ``FU_BRU`` and ``op`` = ``BR_JALR`` (also C.JR, C.JALR).
   * - taken
     - ``pred_taken``: the stream continues at the predicted target.
   * - harmful
     - ``mop_ptr.harmful`` as delivered with the instruction (the MPT's
       harmful bit of its block position at fetch).

Pairing rule
~~~~~~~~~~~~

Let the stream since the last break be s\ :sub:`0`, s\ :sub:`1`, ... For a
head candidate h and an instruction t with 1 <= t - h <= 7 (the scope):

* t is a *consumer* of h if t reads ``rd``\ (h) and no instruction strictly
  between h and t writes ``rd``\ (h). Equivalently, h is the nearest
  instruction before t that writes the register t reads.
* t is a *tail candidate* of h if it is a consumer of h and either has ALU,
  branch or FMA tail kind, or has store tail kind and reads ``rd``\ (h)
  through ``rs1``. Since the relation compares classes, an integer head only
  has ALU, branch and store tail candidates and an FMA head only FMA tail
  candidates (an integer head never has an FP tail).
* Rule 1 (cycle heuristic): some instruction strictly between h and t is a
  consumer of h, and t has a source whose nearest earlier writer lies
  strictly between h and t.
* Rule 2: a store and a later load both lie strictly between h and t.
* Rule 3: a serializing instruction lies strictly between h and t.
* Rule 4: an indirect jump lies strictly between h and t.
* Rule 5: two or more taken instructions lie strictly between h and t.
* Rule 6: h is harmful.
* Rule 7 (FP sources): t has FMA tail kind and the pair does not fit the
  issue-queue entry's three source fields. Fields 0 and 1 hold h's ``rs1``
  and ``rs2``; field 2 holds h's ``rs3`` (an R4 head) or the one register
  named by t's operands that are not h's result (its *other* operands: rs1,
  rs2, and rs3 for an R4 tail, whose register is not ``rd``\ (h)). Rule 7
  holds when h is an R4 form and t has an other operand, or when t's other
  operands name two or more different registers.
* (h, t) is *allowed* if t is a tail candidate of h and none of rules 1 to 7
  holds.

Heads are decided one at a time in stream order. Each instruction carries a
*claimed* mark, set when an older head takes it as its tail. For instruction
h, in stream order:

1. If h is not a head candidate, or is claimed, it is no head: its pointer is
   invalid.
2. Otherwise, among t = h + 1 ... h + 7 that are not claimed, the nearest
   allowed t is h's tail: the pointer of h is {valid, offset = t - h, ctrl =
   one taken instruction lies strictly between h and t} and t is claimed.
3. If no unclaimed t is allowed but some unclaimed tail candidate exists, h is
   *refused*; the reason counted is the first of rules 1 to 7 (in that order)
   that holds for the nearest unclaimed tail candidate. Its pointer is
   invalid.
4. Otherwise (no unclaimed tail candidate) h has an invalid pointer and no
   event.

The scan passes over a candidate that rule 1 or rule 7 refuses and may pick a
later one (as the dissertation's priority scan over dependence marks does);
rules 2 to 5 hold for every later candidate once they hold for one, and rule
6 for all. Consumers that are not candidates (loads, multiplies, jumps,
stores that use the value as data, FP stores, FDIV, FMISC and FCVT
instructions, claimed instructions) count for rule 1. Rule 2 counts FP
stores as stores and FP loads as loads. A tail is never a
head (it is claimed before its own turn), and a head has one tail. Offsets
count instructions along the decoded stream, which follows the predicted
path, so a tail behind a predicted-taken direct transfer is counted along that
path and the pointer's ``ctrl`` is 1.

For every decided instruction the detector also reports whether its delivered
pointer is *stale*: delivered ``mop_ptr.valid`` = 1 and the computed pointer
differs (invalid, or another offset or ``ctrl``).

Pipeline and timing
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - t
     - A group transfers on ``wh_decode_if`` (no break in t, grouping
       enabled); its attributes are written into the detector input register
       D0 at the end of t.
   * - t+1
     - D1: producer search for the D0 group: for each valid source (rs1,
       rs2, rs3) of each instruction, the distance (1 to 7) to its nearest
       earlier writer of the same class and number among the earlier slots of
       the group and the 7-entry history of the stream's last instructions
       (``rd``, its class bit, write flag); none if there is no writer within
       7. The group is appended to the window and to the history at the
       end of t+1.
   * - u
     - D2: every head whose 7th successor is in the window at the start of u
       is decided in u (k heads, the oldest k entries, k = min(W, count - 7)
       or 0); the k entries leave the window at the end of u; the decisions
       are registered.
   * - u+1
     - Training input: the decisions are merged into the open record, closed
       records that changed are pushed into the write queue at the end of u+1,
       and the event counters are updated.
   * - u+2
     - The queue head is written into the MPT (one write a cycle); the entry
       is visible to an IF0 read in u+3.

Training latency is therefore at least 5 cycles from the transfer of a head's
7th successor to the first read that returns its pointer, plus the time until
the head's block visit ends (its record closes when the first decided
instruction of the next visit arrives) and the time the record waits in the
queue. The latency does not matter for correctness: the pointer is a hint.

Window
~~~~~~

The window holds the undecided instructions of the stream in order, W + 7
entries in flops, entry 0 the oldest. An entry holds the attributes, the
producer distances of its three sources (one-hot over 1..7, or zero), the
claimed mark and the training fields (block address bits 63:4 from the slot's
``pc``, ``ftq_idx``, ``ftq_offset``, delivered pointer).

With ``count`` entries at the start of a cycle, k = min(W, count - 7) heads are
decided when ``count`` > 7, else none; then up to W entries are appended. If
``count`` <= 7 the new count is at most 7 + W; otherwise it is 7 plus the
entries appended. So ``count`` never exceeds W + 7, the window never
overflows, the detector never stalls decode, and every head is decided in the
first cycle in which its 7 successors are in the window.

Decision logic of one cycle, from the window registers: for each of the W
oldest entries h and each distance d = 1..7 the consumer, tail-candidate and
rule bits are formed from the producer distances of entry h + d and prefix ORs
over entries h + 1 .. h + d - 1 (stores, loads after a store, serializing,
indirect, taken count 0 / 1 / 2 or more, consumers). Rule 7 needs no register
compare in D2: an operand of entry h + d is linked to h exactly when its
producer distance is d, and the equalities of the entry's own source numbers
(rs1 = rs2, rs1 = rs3, rs2 = rs3) are computed with its attributes, before
D0. The claimed marks are
then resolved oldest first: head h's search mask is its allowed vector less
the claims of the older heads of the cycle, and a find-first gives its tail,
whose claim is passed on to the younger heads. That chain is W steps of a
7-bit AND and find-first; the rest is in parallel.

Breaks
~~~~~~

A *break* is a cycle in which ``branch_i.kill.valid``, ``flush_i.valid`` or
``mwhctl.mop_group_en`` = 0 is seen. A break in cycle b:

* clears D0 (the group transferred in b - 1), the history and the window at the
  end of b; the group offered in b does not transfer;
* discards the decisions made in b (they are not registered) and the
  decisions registered at the end of b - 1 (the training input of b);
* clears the open record of the training stage;
* with ``flush_i.fence_i`` or grouping disabled also clears the write queue
  (no training from before the invalidation or the disable lands after it),
  and with ``fence_i`` flash-clears the MPT valid bits.

After a break the stream starts again with no history: an instruction after it
has no producer, consumer or claim relation with one before it. The
instructions dropped by a break are never decided; their blocks are trained on
a later pass.

Training
--------

The training stage turns the decisions into MPT writes. The MPT RAM has no
write mask, so a write replaces the pointers of all 8 positions of an entry.

Records
~~~~~~~

A *visit* is a run of consecutive decided instructions with the same
``ftq_idx`` and block address. The stage keeps one *open record*: block
address, ``ftq_idx``, and per position p (0..7) a known bit, the computed
pointer and the delivered pointer. Each decided instruction sets the known bit
of its position ``ftq_offset`` and stores both pointers there. When a decided
instruction belongs to another visit than the open record (or than the
previous instruction of the cycle), the record closes and a new one opens; a
cycle can close up to W records.

A closed record *changed* if at some known position the computed and the
delivered pointer differ (two invalid pointers are equal whatever their other
fields). A changed record becomes a training write: block address, and per
position the computed pointer at known positions and an invalid pointer at
the others (positions that were not the start of an instruction of this visit:
before the entry point, after a predicted-taken exit, second parcels). An
unchanged record is dropped, so a trained loop causes no writes.

Write queue
~~~~~~~~~~~

``MPT_WQ_DEPTH`` entries in flops. The changed records closed in a cycle are
pushed in stream order at the end of the cycle; those that find no free entry
are dropped (best effort). The head is presented to the MPT from the cycle
after its push and is removed in the cycle it is written; the MPT takes one
write every cycle, so an entry waits only behind older entries. The queue is
cleared on ``fence_i`` and while grouping is disabled.

MOP pointer table
-----------------

Organization
~~~~~~~~~~~~

``mpt_entries`` entries in ``mpt_ways`` ways of S = ``mpt_entries`` /
``mpt_ways`` sets. For a block address A (bits 63:4 of a virtual address):

* index = A[4 + log2(S) - 1 : 4];
* tag = XOR of the bits of A above the index taken in consecutive
  ``MPT_TAG_BITS``-bit fields (the last field zero-padded).

Per entry: valid bit, tag and 8 harmful bits in flops; the victim pointer of
each set (log2(ways) bits) in flops; the 8 pointers (``valid``, ``offset``,
``ctrl``: 40 bits) in one ``wh_ram_1r1w`` per way with S words. The tag is
partial: two blocks with the same index and tag share an entry, which can
only cost pairs, because formation re-checks every pointer.

Read (``wh_mpt_if``)
~~~~~~~~~~~~~~~~~~~~

* IF0: with ``rd_valid``, every way's RAM is read at the index of
  ``rd_vaddr``; the valid and tag flops of the set are compared with the tag;
  the hit (at most one way: a training write allocates only on a miss), the
  hit way's 8 harmful bits and ``rd_valid`` are registered.
* IF1: ``rd_ptr[p]`` = the hit way's RAM pointer p with ``valid`` and-ed with
  not harmful[p], and ``harmful`` = harmful[p]; all zero without a hit, without
  ``rd_valid`` in IF0, or when grouping is disabled in IF1.

Training write
~~~~~~~~~~~~~~

The queue head is looked up in the tag flops in the cycle it is presented:

* hit: the RAM word of the hit way is written; valid, tag and harmful bits
  stay;
* miss and the write holds at least one valid pointer: the way is the lowest
  invalid way of the set, else the set's victim pointer, which then advances
  by one (round robin); valid and tag are written, the 8 harmful bits cleared
  and the RAM word written;
* miss and no valid pointer: nothing is written.

A read and a write of the same set in one cycle: the read sees the state from
before the write (old tags and RAM word).

Harmful marks
~~~~~~~~~~~~~

A report on ``feedback_i`` in cycle t reads the block address of
``ftq_idx`` through ``ftq_o`` and registers it with ``ftq_offset``; in t+1 the
block is looked up and on a hit harmful[``ftq_offset``] of the hit way is set.
From then on reads return that position's pointer invalid with ``harmful`` =
1, and the detector refuses that head (rule 6) until the entry is replaced
(which clears its harmful bits) or invalidated. Reports while grouping is
disabled are ignored. A report of a cycle in which a training write
allocates the same way is lost (the allocation clears the bits). One report a
cycle is taken, as the interface delivers.

Invalidation, enable and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``flush_i.valid`` with ``fence_i`` clears every valid bit at the end of its
cycle; a training write or harmful mark in that cycle is dropped. Reset clears
the valid bits and the victim pointers. Tags, harmful bits and RAM contents are
not reset; they are read only under a valid bit, and an allocation writes all
of them. With ``mwhctl.mop_group_en`` = 0 the table returns invalid pointers,
takes no training write and no harmful mark, and keeps its content.

Performance events
------------------

``perf_decode_t`` fields are driven from registers:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Event (one pulse per event)
   * - ``refuse_cycle``
     - A head refused by rule 1.
   * - ``refuse_store_load``
     - A head refused by rule 2.
   * - ``refuse_serializing``
     - A head refused by rule 3.
   * - ``refuse_indirect``
     - A head refused by rule 4.
   * - ``refuse_two_taken``
     - A head refused by rule 5.
   * - ``refuse_harmful``
     - A head refused by rule 6.
   * - ``refuse_fp_sources``
     - A head refused by rule 7.
   * - ``mpt_pointer_stale``
     - A decided instruction whose delivered pointer is stale (see `Pairing
       rule`_).

Events are counted from the decisions at the training input (so decisions
discarded by a break count nothing). Each field has an ``EVENT_CNT_BITS``-bit
backlog counter: it adds the events of the cycle (up to W) and gives one pulse
a cycle while non-zero, so the counts are exact as long as no counter
saturates (more than 15 events of one kind waiting). The pulses lag the
decisions by one or more cycles. The registers chapter lists event 16 as
pointers not confirmed at formation, counted by rename; ``perf_rename_t`` has
no such field, and the decode unit's ``mpt_pointer_stale`` counts the
detector's view described here.

Reset
-----

Reset clears the ID output valid bits, D0, the history, the window, the
decision register valid bits, the open record, the write queue, the event
counters, the MPT valid bits and victim pointers, and the feedback register.
Datapath registers (uop payloads, window payloads, queue payloads, tags,
RAMs) are not reset.

Hazards and ordering
--------------------

* Kill and flush win over everything in their cycle: the ID register, D0, the
  window and the records are cleared even if a group is taken or transfers.
* fence.i: the MPT invalidation, the write queue clear and the detector clear
  happen in the same cycle, so no write trained before the fence lands after
  it. A read in IF0 of the flush cycle still sees the old table; the front end
  drops it (it restarts after the flush).
* A training write for a block whose pointer was marked harmful after the
  block was fetched: the write keeps the harmful bits, so the pointer stays
  hidden.
* The delivered pointers used for the change test were read at fetch; a write
  in between can make a record look changed and cause a redundant write,
  never a wrong one.
* Grouping enable changes only through a serializing CSR write, which flushes;
  the ID stage still masks ``mop_ptr.valid`` with the enable.

Interface changes
-----------------

* ``wh_core_pkg::mop_ptr_t`` gains the field ``harmful`` (after ``ctrl``): the
  MPT's harmful bit of the position, delivered with the block so that the
  detector can apply rule 6 to the heads it sees. Formation uses only
  ``valid``, ``offset`` and ``ctrl``; the front end copies the pointer
  unchanged.

Verification
------------

Unit tests in ``dv/unit/decode``, each registered in ``dv/tests.list`` in both
configurations (``decode_*``, ``decode_mop_*``, ``mpt_*``):

* ``tb_decode``: the unit top through its interfaces. Every 16-bit parcel
  (65,536, marked compressed; a parcel with bits 1:0 = ``11`` marked compressed
  must decode as illegal) and 200,000 random 32-bit words (half uniform, half
  a random row of the table with random free bits and an occasional flipped
  bit) go through the decoders in groups of 1 to W with random rename
  back-pressure, kills, flushes, fetch exceptions, pointers, FTQ fields,
  predictions, grouping enable, mstatus.FS (Off about a tenth of the time) and
  frm (all eight values); a group dropped by a kill or flush is offered
  again. Every transferred slot is compared, all ``dec_uop_t`` fields, with a
  decode table written in the bench from the manuals (mask/match rows with
  their register classes, rm and format flags, the FS and rounding-mode rules,
  and an RVC expander that computes each immediate's value and re-assembles
  the instruction); fetch ready and the decode valid bits are checked every
  cycle. The bench's RVC expander is also compared, for every parcel of
  quadrants 0 to 2, with the reference model's expander (``dv/model``,
  written by other engineers); that expander does not expand C.FLD, C.FSD,
  C.FLDSP and C.FSDSP, so those 8,192 parcels are compared only with the
  bench's own expander (the bench prints the count). The test fails if any
  row of the table was never decoded legal, or no instruction was illegal for
  FS Off, for a reserved rm, for DYN with a reserved frm, or no DYN was
  resolved.
* ``tb_decode_fp`` (``decode_fp_vision_host``, ``decode_fp_bringup_min``): the
  unit top through its interfaces, against an F and D decode reference of its
  own (``tb_decode_fp_ref_pkg``), written from the F, D and C chapters of the
  manual and this chapter apart from ``tb_decode``'s table: it decodes field by
  field (major opcode, funct5, fmt, rs2, funct3 or rm), expands the eight RVC
  slots of quadrants 0 and 2 with funct3 001, 011, 101 and 111 (C.FLD, C.FSD,
  C.FLDSP, C.FSDSP, and C.LD, C.SD, C.LDSP, C.SDSP in the RV32 C.FLW, C.FSW,
  C.FLWSP, C.FSWSP slots), and gives the whole ``dec_uop_t`` and the issue
  port class (P4, P5, P6, P7, or P6 or P7 for the FMA operations) of the
  chapter "F and D in the core". Stimulus: every OP-FP funct5, fmt, rs2 and rm
  value (32,768 words) with FS on and again with FS Off, the 4,096 DYN words
  under each frm value 0 to 7, every legal OP-FP word sixteen more times with
  random registers, the R4 forms under every FS, frm, fmt and rm value, FP
  loads and stores with every funct3 and FS value, every parcel of the eight
  RVC slots with FS on and with FS Off (bits 31:16 of the slot random half of
  the time), and 60,000 random words in the FP major opcodes, the unlisted
  major opcodes and with bits 1:0 not ``11``; each instruction carries its FS
  and frm, held on ``csr_status`` while its group is offered, groups of 1 to
  W sharing them; back-pressure, kills, flushes, the grouping enable and the
  status fields decode does not use are random. Every transferred slot is
  compared, all ``dec_uop_t`` fields, and the port class implied by its
  ``fu`` and ``op`` with the reference's. The test fails if an F or D
  instruction of the reference (both formats, every FCVT variant, the eight
  RVC forms) was never decoded legal, an illegal reason (FS Off, rm 5 or 6,
  DYN with frm 5 to 7, fmt H or Q, each reserved funct3, rs2 and funct5 case,
  the FP load and store widths, C.LDSP with rd = 0) never occurred, DYN never
  resolved to one of the five modes, or no kill, flush or stall happened.
* ``tb_decode_mop``: the unit top with the bench as front end, rename and
  scheduler. A random program of 43 fetch blocks (16- and 32-bit instructions
  on few registers; stores, loads, multiplies, CSR accesses, fences, indirect
  jumps, branches, illegal encodings; FMA, R4, FDIV, sign-injection, compare,
  conversion and move instructions, FP loads and stores, compressed ones too,
  on FP registers with the same numbers as the integer ones and f0) with
  directed blocks for rules 1, 2, 4, 5 and 7 (an R4 tail whose only other
  register is its rs3 among them), FP pairs (an R4 head and an R4 tail too),
  integer and FP registers of the same number between a head and its
  consumer, an offset-7 pair and a chain of short visits that changes its
  pointers on every visit, is walked along random predicted paths; each visit takes a new
  FTQ index, reads the MPT through ``wh_mpt_if`` (IF0/IF1, one visit a cycle)
  and delivers its instructions with the pointers read. Rename stalls (random
  and 24-cycle periods), kills, flushes (a quarter with ``fence_i``), periods
  with grouping disabled and last-arriving-operand reports through the FTQ read
  port are random. Cycle models of this chapter (detector, training, table,
  written over register numbers rather than producer distances) are compared
  every cycle with the detector's decisions, the training write, the event
  pulses and the MPT read data. The model states rule 7 over register numbers
  (the set of the tail's other registers), the RTL over producer distances.
  The test fails if a refusal rule (1 to 7), an FP pair, an offset of
  1 or 7, a pair with ``ctrl`` = 1, a stale pointer, a harmful mark, an
  eviction, a read hit, a fence.i or a disabled period never happened, and in
  vision-host if the write queue never dropped a record (with W = 2 a cycle
  closes two records only when two one-instruction visits meet, which the
  program does not produce).
* ``tb_mpt``: ``wh_mpt`` alone against the table model: random reads (also of
  the block written in the same cycle, with random low address bits),
  training writes (hits, allocations with and without a free way, writes with
  no valid pointer), harmful marks, fence.i invalidations, grouping-disable
  periods and a reset in the middle of the traffic, on a pool of blocks that
  share four sets.

Checkers in ``dv/assert``, bound by these tests: ``wh_decode_chk`` (interface
widths equal to ``decode_width``, slot order of ``fetch_i`` and ``decode_o``,
fetch ready exactly when the ID register is empty or taken, an offered group
held while rename is not ready, the ID register empty after a kill or flush,
no valid integer register field naming ``x0``, an excepting instruction
naming no register, setting no ``fp_dirty`` and not serializing,
``serialize`` exactly for CSR/SYS/AMO, ``fp_rm`` never 5, 6 or 7, ``rs3``
read only by ``FU_FMA``),
``wh_decode_mop_detect_chk`` (window count at most W + 7, decisions in order, a
valid computed pointer with an offset of 1 to 7 and no refusal, a break
emptying D0, the window and the decisions), ``wh_decode_mop_train_chk`` (queue
count within its depth, a write only from a non-empty queue, a clear emptying
the queue) and ``wh_mpt_chk`` (at most one hit way for a read, a write and a
mark; at most one way written a cycle; no write or allocation while disabled
or invalidating; no valid entry after an invalidation; no valid pointer read
while disabled).

What was run on this chapter's RTL with F and D (the commands of the
Makefile and ``dv/run_tests.sh``):

* ``decode_vision_host``, ``decode_bringup_min``, ``decode_mop_vision_host``,
  ``decode_mop_bringup_min``, ``mpt_vision_host`` and ``mpt_bringup_min``
  through ``dv/run_tests.sh``: all pass. The ``decode_mop_*`` and ``mpt_*``
  runs were made before the last RTL edit (the R4 operation taken from
  opcode bits 3:2 instead of a case over the opcode enumeration, for slang's
  enumeration rule); ``decode_*`` was run after it.
* ``decode_fp_vision_host`` and ``decode_fp_bringup_min`` through
  ``dv/run_tests.sh``: both pass (253,120 instructions each). Three one-line
  faults, deliberate test bugs applied one at a time to a copy of the RTL,
  were each caught by ``decode_fp_*``: FCVT to or from an integer accepted with
  rs2 4 to 7, DYN accepted with frm = 5, C.FLDSP expanded with the FLW width.
* The bench's F and D encodings were checked once against the GNU assembler
  (``riscv64-unknown-elf-as -march=rv64imafdc``): one instruction of every
  F and D row and eight C.FLD, C.FSD, C.FLDSP, C.FSDSP parcels, assembled and
  disassembled; every word matched its row of the bench's table and every
  compressed parcel expanded, in the bench, to the assembler's 32-bit form.
  This check is not part of the test suite.
* One-line faults applied to a copy of the tree (deliberate test bugs, not
  product switches), each against one test: the producer search without the
  class compare of the history (caught by ``decode_mop_vision_host``), DYN
  accepted with frm = 5 (caught by ``decode_bringup_min``), FP stores taken as
  store tails (caught by ``decode_mop_vision_host``), rule 7 ignoring an R4
  tail's rs3 (survived the random program; caught by
  ``decode_mop_bringup_min`` after the directed R4 tail of ``FP_SRC_BLK`` was
  added).
* ``make lint``: Verilator ``-Wall`` and slang on both configurations and
  Verible's format check. No warning or error in ``rtl/decode``; the
  warnings and errors left are F and D interface signals of other units
  (``wh_complete_if``, ``wh_issue_if``, ``wh_trap_if``, ``wh_wakeup_if``,
  ``wh_prf_read_if``, ``wh_trace_if``, ``fs`` and ``frm`` of
  ``wh_csr_status_if`` not yet driven by the CSR unit) and fields those
  units do not yet use, so the two lint targets fail in this tree. Verible
  passes.
* The top-level integer tests ``top_vision_host_rv64i_alu``,
  ``top_vision_host_random_s1``, ``top_bringup_min_rv64i_alu`` and
  ``top_bringup_min_random_s1`` (``make test``): pass, on the RTL before the
  last edit above (which changes only the decoding of the R4 opcodes).

Not run: FP programs at the top level (the FP execution, rename and
scheduler parts are not in this tree), synthesis, timing analysis, formal
proofs. The six one-line faults run on the integer RTL before F and D (rule 1
disabled, ``ctrl`` at two taken transfers, the change test of a record, the
harmful mask of a read, the C.LWSP reserved form, the SLLIW function field)
were not re-run.

Not implemented
---------------

* Privilege- and state-dependent illegal-instruction rules other than FS and
  frm are left to the trap and CSR unit (see `Illegal instructions`_).
* Rule 7 counts the distinct registers of a tail's other operands (an FMADD
  tail reading f2 twice besides the head's result needs field 2 once);
  formation re-checks every pointer and may apply its own rule.
* No timing analysis of the F and D additions: the producer search compares
  class and number for three sources per instruction, and the window holds a
  third producer distance.
* Pointers of block positions not seen in a visit are cleared when the visit
  writes the entry (the RAM has no write mask and the detector sees only the
  pointers delivered with the visit's instructions). A block entered at
  different positions on different paths can therefore lose pointers.
* Instructions dropped by a break (the last ones before a kill or flush) are
  not trained in that pass.
* Training writes are dropped when the write queue is full; refusal and
  stale events are undercounted when a backlog counter saturates.
* No timing analysis: the depth of the detector's oldest-first claim chain (W
  steps of a 7-bit AND and find-first) and of the three MPT tag look-ups has
  only been estimated, not measured.
* No independent pairs (same sources, no dependence) are detected; the
  dissertation's section "Grouping independent instructions" is not part of
  the architecture.
