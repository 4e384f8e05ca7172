F and D in the core
===================

This chapter specifies how the FP execution units of ``rtl/fpu`` (chapter "FPU
microarchitecture") are integrated into ``wh_core``, so that both shipped configurations
implement RV64IMAFDC with Zicsr and Zifencei. It refines the architecture chapter's section
on the F and D extensions. Each unit chapter gives the detail of its own part; this chapter
fixes what the units must agree on: register classes and tags, the FP issue ports and their
timing, the FP pairs, the records and interface signals, and the rules of commit, fflags
and mstatus.FS.

Register classes and tags
-------------------------

* The FP physical register file has ``fp_phys_regs`` entries of 64 bits (vision-host 96,
  bringup-min 48), separate from the integer file. A physical register number
  (``preg_t``) names an entry of one file; every record that names a register carries a
  class bit beside it: ``rd_fp``, ``rs1_fp``, ``rs2_fp`` in ``dec_uop_t``;
  ``pdst_fp``, ``prs1_fp``, ``prs2_fp`` in ``exe_uop_t`` (``prs3`` is always FP);
  ``iq_src_t.fp``, ``iq_entry_t.dst_fp``; ``wakeup_t.fp``; ``reg_write_t.fp``;
  ``rob_entry_t.rd_fp`` and ``commit_slot_t.rd_fp``.
* A scheduler tag is the pair (class, physical register): a broadcast of FP register 5
  never wakes a source waiting on integer register 5.
* f0 is an ordinary register: an FP ``rd`` or source is valid for register 0 too. x0 keeps
  its rule (never renamed, reads zero).
* After reset the FP map is f\ *i* to FP physical register *i*, all ready; the values are
  not reset (datapath registers). Software writes an FP register before it reads it.

Decode
------

* Every instruction of the F and D extensions for RV64 (loads FLW, FLD; stores FSW, FSD;
  FMADD, FMSUB, FNMSUB, FNMADD; FADD, FSUB, FMUL, FDIV, FSQRT; FSGNJ, FSGNJN, FSGNJX; FMIN,
  FMAX; FEQ, FLT, FLE; FCLASS; FMV.X.W, FMV.W.X, FMV.X.D, FMV.D.X; FCVT between S and D and
  to and from W, WU, L, LU), and the RV64C forms C.FLD, C.FSD, C.FLDSP, C.FSDSP.
* Functional-unit classes (``fu_e``): ``FU_FMA`` (FADD, FSUB, FMUL and the four R4 forms),
  ``FU_FDIV`` (FDIV, FSQRT), ``FU_FMISC`` (sign injection, FMIN/FMAX, compares, FCLASS,
  both FMV directions), ``FU_FCVT`` (every FCVT); FP loads and stores are ``FU_LOAD`` and
  ``FU_STORE`` with ``rd_fp`` (load) or ``rs2_fp`` (store data) set. The operation is
  ``uop_op_u.fp`` (``fp_op_e``); the format is ``fp_fmt``; the integer format of a
  conversion is the rs2 field (``rs2[1:0]``: W, WU, L, LU).
* Rounding mode: decode resolves it. A static rm of 5 or 6 is illegal; DYN (7) takes
  ``csr_status.frm``, and is illegal when frm holds 5, 6 or 7. ``fp_rm`` of a uop is never
  DYN. frm changes only by a CSR write, which flushes after it retires, so no instruction
  in flight was decoded with an old frm.
* Illegal instruction: every F and D instruction (FP loads and stores included) when
  ``csr_status.fs`` is Off; an encoding with a reserved rm or fmt (fmt 10 and 11), FCVT
  with an rs2 value it does not define, FMV.X.W/FCLASS with funct3 other than theirs.
* ``fp_dirty`` is set for every F and D instruction except FSW, FSD, FMV.X.W, FMV.X.D and
  FCLASS: these write no FP register and raise no flag. The others write an FP register or
  may raise a flag, and the privileged architecture lets FS become Dirty then.
* The MOP detector learns FP pairs (below) with the same scope, pointer format and refusal
  rules as integer pairs, and one more refusal: a pair whose sources do not fit the
  issue-queue entry (``refuse_fp_sources``).

FP pairs
--------

* Head: an ``FU_FMA`` instruction. Tail: an ``FU_FMA`` instruction that reads the head's
  FP rd in one or more of its operands (a, b, c). Both formats, any mix.
* Source fields: the entry's three source fields hold the head's rs1 (field 0), rs2 (field
  1) and, for an R4 head, rs3 (field 2); the tail's own operands (those that are not the
  head's result) name at most one register, held in field 2, so a pair needs field 2 for
  at most one of the two. A pair that needs more is refused (an FMADD head with an FADD
  tail that reads another register; an FMADD tail with two other registers).
  ``tail_link`` (``src1``, ``src2``, ``src3``) marks the tail operands that take the
  head's result; every other tail operand reads field 2.
* The pair is one issue-queue entry with one destination tag, the head's FP physical
  register (the MOP tag), issued on P6 or P7. The head enters the FMA pipe in its EX; the
  tail waits in that pipe's waiting station and enters stage 1 in the cycle the head's
  result is on the pipe's output, with the head's result forwarded (chapter "FPU
  microarchitecture", section "Waiting station and local forwarding"). The pair's one
  broadcast marks both registers ready, timed for the tail's result.
* Deadlock breaker, recovery, replay, last-arriving-operand feedback and ``mwhctl``'s
  grouping enable apply as to integer pairs. FP stores and FP loads are never tails; an
  integer head never has an FP tail.

FP issue ports
--------------

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Port
     - Operations
     - Register-file ports
   * - P6 (``PORT_FP0``)
     - FMA pipe 0 (single and pairs), ``FU_FMISC`` except FMV.W.X/FMV.D.X,
       ``FU_FCVT`` FP to integer (``FP_CVT_X_F``) and between the formats
     - FP reads a, b, c; one FP write (FP results); one integer write (compares, FCLASS,
       FMV.X, FCVT to integer)
   * - P7 (``PORT_FP1``)
     - FMA pipe 1 (single and pairs), ``FU_FDIV``, FMV.W.X and FMV.D.X, ``FU_FCVT`` from
       integer (``FP_CVT_F_X``)
     - FP reads a, b, c; one integer read (FMV and FCVT from integer); one FP write; the
       divide and square-root unit has its own FP write

FMA operations are bound at dispatch to P6 or P7, balanced as ALU work is between P0 and
P1; the other FP operations have a fixed port. FP loads issue on P4 and FP store data is
read by the store pipe P5, both through the FP register file.

Register files
~~~~~~~~~~~~~~

* FP file (``wh_flop_array``): 7 read ports for issue (P6 a, b, c; P7 a, b, c; P5 store
  data) plus ``decode_width`` read ports for the trace; 4 write ports: P6, P7, divide and
  square root, FP load (the LSU's ``ld_wb`` with ``fp`` set).
* Integer file: one more write port (P6's integer results) and one more read port (P7's
  integer operand) than without F and D.
* Each write port has one result register, which is a bypass source of its file; the FP
  bypass network reads the four FP result registers, the integer one gains P6's integer
  result register.

Timing
~~~~~~

Let an FP operation be selected in cycle t: it reads the register file and the RF-stage
bypass in t + 1 and enters its unit (``req_i``, the FMA pipe's stage 1) in t + 2, its EX
cycle. Its result register is valid in t + 2 + L, where L is ``FMA_LATENCY`` (4) for the
FMA pipe and 2 (``MISC_LATENCY``, ``CVT_LATENCY``) for FMISC, FCVT and the FMV moves. A
consumer's EX is that cycle, with the value taken from the EX-stage bypass of the result
register, so:

* FMA: the destination tag is broadcast in t + ``FMA_LATENCY`` - 1 and a dependent FMA
  runs ``FMA_LATENCY`` cycles after its producer (0.25 instructions a cycle on a chain);
* FMISC, FCVT, FMV: broadcast in t + 1, as an ALU result (0.5 a cycle on a chain of
  them);
* FP pair selected in t: the head's result is on the FMA output in t + 6, the tail enters
  stage 1 then and its result is valid in t + 2 + 2 x ``FMA_LATENCY``; the one broadcast
  is in t + 2 x ``FMA_LATENCY`` - 1;
* FDIV, FSQRT: variable latency; ``wh_wakeup_if.fdiv_wakeup`` carries the tag one cycle
  before the result register is valid (as the integer divider's ``div_wakeup``);
  ``wh_issue_if.fdiv_ready`` low blocks the selection of another one.
* FP loads: as integer loads (speculative wakeup of consumers assuming a hit, the same
  load-to-use distance; FLW data NaN-boxed by the LSU).

Port and result conflicts, kept out by the scheduler:

* One result per port and cycle: each FP port has a result-slot reservation (the cycles in
  which its result register is taken by an operation already selected); an operation whose
  result would fall in a taken slot is not selected on that port in that cycle.
* A pair selected in t takes the FMA pipe's input in t + 2 + ``FMA_LATENCY`` for its tail:
  no FMA operation is selected on that port in t + ``FMA_LATENCY``.
* The divide and square-root unit has one operation in flight.

Squash by a load replay acts as on the integer ports: an FP operation woken by a load
that replays is dropped before it enters its unit (``req_i.valid`` gated in EX by the
registered resolution); its pair's tail is then never written into the waiting station.
Branch kills, flushes and mask clears reach the FP units through their ``kill_i`` and
``cleared_i`` inputs.

Completion, commit, fflags and mstatus.FS
-----------------------------------------

* Completion: ``wh_complete_if`` sources ``fp0`` (P6: FMA pipe 0, FMISC, FCVT; a pair
  completes head and tail in turn), ``fp1`` (P7), ``fdiv``. ``complete_t.fflags`` carries
  the instruction's five flags (zero for instructions that raise none). FP operations raise
  no exception in execution.
* The ROB keeps each entry's flags and, at commit, sends the OR of the flags of the
  instructions retiring in that cycle (``wh_trap_if.fflags_accrue``) and whether one of
  them has ``fp_dirty`` (``wh_trap_if.fp_dirty``). The CSR unit ORs the flags into fflags
  and sets mstatus.FS to Dirty in that cycle, so that a CSR instruction at the ROB head
  afterwards reads them. An instruction that does not retire (killed, flushed, or taking
  an exception) accrues nothing.
* Commit frees ``stale_pdst`` into the free list of ``rd_fp``'s class and writes the
  committed map of that class.
* CSRs: fflags (0x001), frm (0x002), fcsr (0x003) with fcsr = {frm, fflags}; a read or
  write of any of them is illegal when mstatus.FS is Off; a write sets FS to Dirty.
  mstatus.FS is writable (reset Off), mstatus.SD reads FS == Dirty, sstatus shows both;
  misa has F (bit 5) and D (bit 3) set. ``csr_status.fs`` and ``csr_status.frm`` publish
  FS and frm.

Commit trace
------------

``trace_rd_fp`` (one bit per retire slot, top-level port beside ``trace_rd_valid``) says
that the slot's rd is an FP register; ``trace_rd_data`` is then the FP register's 64 bits
(a binary32 result NaN-boxed). The ROB reads the FP file for it through
``wh_prf_read_if.rd_fp``.

Performance events
------------------

FP instructions issued on P6 and P7 (``perf_issue_t.fp_issued``), FP pairs formed
(``perf_rename_t.fp_pairs_formed``), FP pairs refused for their sources
(``perf_decode_t.refuse_fp_sources``), dispatch stalls for lack of an FP physical register
(``perf_rename_t.dispatch_stall_fp_preg``) and F and D instructions retired
(``perf_rob_t.fp_committed``); numbers and definitions in the registers chapter.

Verification
------------

The reference model implements F and D from the F and D chapters of the RISC-V
unprivileged specification (rounding in every mode, flags, NaN-boxing, canonical NaNs,
mstatus.FS) and checks every retired instruction, FP register writes included. Top-level
tests in both configurations: directed programs for each instruction, the rounding modes,
the flags, traps when FS is Off and a context switch that saves and restores the FP state;
random instruction streams with FP instructions; an FP kernel from L1 with its IPC and FP
pair rate; the FP pair add chain with grouping on and off; covergroups over FP pairs and
flags. The test plan lists them.
