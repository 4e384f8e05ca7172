Execute microarchitecture
=========================

This chapter specifies the execute unit in ``rtl/execute`` (top module
``wh_execute``): the physical register file (PRF), the bypass network, ALU
lanes 0 and 1 with their waiting stations, the branch unit, the pipelined
multiplier, the iterative divider, the operand delivery to the load-store unit
(LSU) and the load write-back, the completions to the ROB, and the branch
kill; and, for the F and D extensions, the FP register file, the FP bypass
network and the FP issue ports P6 and P7 with the FP execution units of
``rtl/fpu`` (chapter "FPU microarchitecture"), as the chapter "F and D in the
core" (sections "FP issue ports", "Register files", "Timing" and
"Completion") fixes them. It refines the architecture chapter's sections "Pipeline", "Pair
timing", "Other fixed latencies", "Load timing", "Branch misprediction
timing", "Issue ports", "Sequencing and the waiting station" and "Load
speculation and replay", and it follows the scheduler chapter's issue and
broadcast timing.

The pair sequencing follows the dissertation *Macro-op Scheduling and
Execution*, chapter "Macro-op Scheduling", section "Dispatch stage and
sequencing instructions" (the tail waits one cycle beside the lane and takes
the head's result from the lane's own result register) and section "Pipeline
Considerations".

Status: the integer part was written before the RTL; the FP part (`FP register
file`_, `FP bypass`_, `FP ports P6 and P7`_) was written with its RTL. What was
run is listed in `Verification`_.

Overview
--------

.. code-block:: text

   wh_issue_if (RF)            wh_wakeup_if.ld_resolve       wh_flush_if, wh_commit_if.head
     |  P0  P1  P2  P3  P4  P5       |                                 |
     v   v   v   v   v   v   v       v                                 v
   +-----------------------------------------------------------------------+
   | RF stage: PRF read (11 ports), RF-stage bypass from the 5 result      |
   | registers, EX-stage bypass selects, FTQ read (3 ports), kill/squash   |
   +----+--------+--------+--------+-------------+----------+-------------+
        |        |        |        |             |          |
   +----v---+ +--v-----+ +v------+ +v----------+ +v--------+ +v--------+
   | lane 0 | | lane 1 | | BRU   | | MDU: MUL  | | P4 load | | P5 store|
   | WS,ALU,| | WS,ALU,| | (P2)  | | 3 stages, | | operand | | operand |
   | branch | | store  | |       | | DIV iter. | |         | |         |
   | tail,  | | tail   | |       | |           | |         | |         |
   | CSR    | | address| |       | |           | |         | |         |
   +---+----+ +---+----+ +--+----+ +----+------+ +----+----+ +----+----+
       |          |         |           |             |  ld_wb   |
       v          v         v           v             v    ^     v
   R_ALU0      R_ALU1     R_BRU       R_MDU         R_LOAD |  wh_lsu_issue_if
   (result registers, WB stage: PRF write ports, bypass sources, completions)
       |          |         |           |
       +--> wh_complete_if (alu0, alu1, bru, mdu)   resolve[0], resolve[1] -->
            wh_prf_read_if (trace read-back)         kill in r+1 ----------->

FP part (``wh_execute_fp_lane``, one instance per FP port):

.. code-block:: text

   wh_issue_if P6 (+ fp tail)          wh_issue_if P7 (+ fp tail)       P5 store data
     |                                   |                                 |
   +-v-----------------------------------v---------------------------------v--+
   | RF stage: FP register file read (7 ports: P6 a,b,c; P7 a,b,c; P5 data),  |
   | integer read for P7, RF-stage bypass from the 4 FP result registers       |
   | (and the 6 integer ones), EX-stage bypass selects, unit request decode    |
   +-+--------------------------------------+---------------------------------+
     | EX = req_i of the units              | EX = req_i of the units
   +-v------+ +--------+ +--------+       +-v------+ +---------+ +------+ +-------+
   | FMA 0  | | FMISC  | | FCVT   |       | FMA 1  | | FCVT    | | FMV  | | FDIV/ |
   | (+WS)  | |        | | F->X,  |       | (+WS)  | | X->F    | | 2 reg| | FSQRT |
   |        | |        | | F->F   |       |        | |         | |      | |       |
   +---+----+ +---+----+ +---+----+       +---+----+ +----+----+ +--+---+ +---+---+
       +------OR--+----------+                +------OR---+---------+         |
              |                                      |                        |
         R_FP0 (FP) / R_XFP0 (integer)             R_FP1                    R_FDIV
         complete.fp0                              complete.fp1      complete.fdiv,
                                                                     fdiv_wakeup
   R_FLOAD: ld_wb with fp set (FP load write port)

Every instruction passes RF, EX and WB in execute (the multiplier and the
divider take more cycles between EX and WB). A result is written into the
result register of its write port at the end of its last execute cycle; that
register is the WB stage: it writes the PRF, it is the bypass source, and the
completion to the ROB is sent from it.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 26 14 14 46

   * - Parameter
     - vision-host
     - bringup-min
     - Meaning
   * - ``CFG.phys_regs``
     - 128
     - 48
     - PRF entries (64 bits each).
   * - ``CFG.fp_phys_regs``
     - 96
     - 48
     - FP register-file entries (64 bits each).
   * - ``CFG.decode_width`` (W)
     - 4
     - 2
     - Trace read ports of ``wh_prf_read_if`` (N = W).
   * - ``CFG.rob_entries``
     - 128
     - 24
     - Age of two resolutions (distance from the ROB head).
   * - ``CFG.br_checkpoints``
     - 16
     - 4
     - Branch-mask bits in use.
   * - ``wh_execute_pkg::MUL_LATENCY``
     - 3
     - 3
     - Multiplier stages (EX, M2, M3); the top passes it to ``wh_issue``.
   * - ``wh_execute_pkg::NUM_RD_PORTS``
     - 12
     - 12
     - PRF read ports of the issue ports (P7's integer operand included).
   * - ``wh_execute_pkg::NUM_WR_PORTS``
     - 6
     - 6
     - PRF write ports: ALU0, ALU1, BRU, MDU, LOAD, FP0 (P6's integer results).
   * - ``wh_execute_pkg::NUM_FP_RD_PORTS``
     - 7
     - 7
     - FP file read ports of the issue ports: P6 a, b, c; P7 a, b, c; P5 data.
   * - ``wh_execute_pkg::NUM_FP_WR_PORTS``
     - 4
     - 4
     - FP file write ports: FP0 (P6), FP1 (P7), FDIV, LOAD.
   * - ``wh_fpu_pkg::FMA_LATENCY``, ``MISC_LATENCY``, ``CVT_LATENCY``
     - 4, 2, 2
     - 4, 2, 2
     - Unit latencies (chapter "FPU microarchitecture"); the FMV path of P7 has
       2 as well (checked at elaboration).

Elaboration checks (``$fatal``): ``cfg_check(CFG) == CFG_OK``;
``ftq_i.N == 3``; ``prf_o.N == CFG.decode_width``; ``MUL_LATENCY == 3`` (the
multiplier's datapath has exactly three stages); ``LD_SPEC_SLOTS`` is 4 or
more.

Pipeline
--------

Cycle t is the scheduler's SL (grant). Every port receives its instruction in
RF at t+1 from the scheduler's issue registers.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 26

   * - Port and work
     - RF
     - EX
     - later
     - WB (result register)
     - Outputs
   * - P0/P1 ALU single, pair head
     - t+1
     - t+2
     -
     - t+3
     - ``complete.alu0/1`` in t+3
   * - Pair tail (lanes 0, 1)
     - t+2
     - t+3
     -
     - t+4
     - ``complete.alu0/1`` in t+4
   * - Branch tail (lane 0)
     - t+2
     - t+3
     -
     - t+4
     - ``resolve[1]`` in t+3, kill in t+4
   * - Store tail (lane 1)
     - t+2
     - t+3
     -
     -
     - ``st_valid`` with ``st_addr_computed`` in t+3
   * - CSR access, ``sfence.vma`` (P0)
     - t+1
     - t+2 (request)
     - t+3 (response)
     - t+4
     - ``complete.alu0`` in t+4
   * - P2 branch, JAL, JALR
     - t+1
     - t+2
     -
     - t+3
     - ``resolve[0]`` in t+2, kill in t+3, ``complete.bru`` in t+3
   * - P3 multiply
     - t+1
     - t+2 (M1)
     - t+3 (M2), t+4 (M3)
     - t+5
     - ``complete.mdu`` in t+5
   * - P3 divide
     - t+1
     - t+2 (accept)
     - NORM, n x ITER, FIN
     - FIN + 1
     - ``div_wakeup`` in FIN, ``complete.mdu`` in FIN + 1
   * - P4 load
     - S+1
     - S+2 (AGU in the LSU)
     - ``ld_wb`` in S+4
     - S+5 (R_LOAD)
     - ``ld_valid`` in S+2
   * - P5 store, AMO
     - t+1
     - t+2
     -
     -
     - ``st_valid`` in t+2
   * - P6/P7 FMA (single, pair head)
     - t+1
     - t+2 (``req_i``, FMA stage 1)
     - t+3 .. t+5 (stages 2 to 4)
     - t+6
     - ``complete.fp0/1`` in t+6
   * - P6/P7 FP pair tail
     - t+1 (read with the head)
     - t+6 (stage 1, from the waiting station)
     - t+7 .. t+9
     - t+10
     - ``complete.fp0/1`` in t+10
   * - P6 FMISC, FCVT; P7 FCVT, FMV
     - t+1
     - t+2 (``req_i``)
     - t+3
     - t+4
     - ``complete.fp0/1`` in t+4
   * - P7 FDIV, FSQRT
     - t+1
     - t+2 (``req_i``)
     - unit states
     - ``res_o``
     - ``fdiv_wakeup`` one cycle before, ``complete.fdiv`` with ``res_o``

The PRF is written at the end of the WB cycle, so a register-file read in RF
sees a result from the cycle after its WB on.

Physical register file
----------------------

``wh_execute_regfile``: ``CFG.phys_regs`` entries of 64 bits in a multi-port
flop array (``wh_flop_array``, common-cells chapter; 8,192 bits in vision-host,
3,072 in bringup-min). Each read and write address is decoded into the array's
one-hot selects; an address at or above ``CFG.phys_regs`` reads zero. Read
ports are combinational (the
addresses come from the scheduler's issue registers and the waiting stations,
both flops); writes happen at the clock edge. The entries are datapath
registers: they are not reset and each entry is written with an enable.
Physical register 0 is the reset mapping of ``x0`` only in name: ``x0`` is
never renamed and a source with ``prs*_valid`` = 0 reads as zero without
using a port.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Read port
     - Issue port, operand
     - Address
   * - 0, 1
     - P0 (lane 0) rs1, rs2
     - RF-stage instruction of lane 0: the scheduler's ``uop[0]``, or in the
       cycle after a pair the tail held in the waiting station
   * - 2, 3
     - P1 (lane 1) rs1, rs2
     - as for lane 0
   * - 4, 5
     - P2 rs1, rs2
     - ``uop[2]``
   * - 6, 7
     - P3 rs1, rs2
     - ``uop[3]``
   * - 8
     - P4 rs1 (base)
     - ``uop[4]``
   * - 9, 10
     - P5 rs1 (base), rs2 (data)
     - ``uop[5]``
   * - 11
     - P7 rs1 (integer operand of FMV.W.X, FMV.D.X, FCVT from integer)
     - ``uop[7]``
   * - 12 .. 11+W
     - trace read-back
     - ``wh_prf_read_if.rd_preg`` (used when ``rd_fp`` is 0)

A pair's tail reads its own source one cycle after the head. The scheduler
gives the lane no instruction in that cycle (the port is blocked after a
pair), so the tail uses the lane's two read ports in its own RF cycle: the
third read port per lane that a same-cycle read would need is not built.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Write port
     - Result register
     - Writers
   * - 0 ALU0
     - ``R_ALU0``
     - Lane 0: ALU singles, heads and tails; CSR read value.
   * - 1 ALU1
     - ``R_ALU1``
     - Lane 1: ALU singles, heads and tails.
   * - 2 BRU
     - ``R_BRU``
     - Branch unit: JAL/JALR link.
   * - 3 MDU
     - ``R_MDU``
     - Multiplier and divider (shared, see `Multiplier and divider write
       port`_).
   * - 4 LOAD
     - ``R_LOAD``
     - ``ld_wb`` from the LSU with ``fp`` = 0, registered.
   * - 5 FP0
     - ``R_XFP0``
     - P6's integer results: FEQ, FLT, FLE, FCLASS, FMV.X.W, FMV.X.D, FCVT to
       integer (`FP ports P6 and P7`_).

Each result register holds ``reg_write_t`` (``valid``, ``pdst``, ``data``).
A write port writes entry ``pdst`` when its register is valid and the
instruction is not removed by the kill or flush of the WB cycle (the load
port has no branch mask and always writes). Two ports never write one entry
in a cycle: a physical register has one producer in flight (checked by an
assertion).

The platform's RAM macros are one-port (fakeram) or one-read one-write
(fakeregfile): neither holds a many-read, 5-write register file, and
replicating a 1R1W macro per read port would still need a write per port. The
array is therefore the common multi-port flop array, with a register and a write
enable per entry and AND-OR read multiplexers; no tool infers it as a memory, so
the synthesis flow's limit on inferred arrays (4,096 bits) does not apply to it.
The array's checker asserts that no two write ports write one entry in a cycle
(``WR_EXCLUSIVE`` = 1); the array would give the lower-numbered port priority.

FP register file
----------------

A second instance of ``wh_execute_regfile``: ``CFG.fp_phys_regs`` entries of 64
bits (6,144 bits in vision-host, 3,072 in bringup-min) in the common flop array,
with the same address decode, write enables and exclusive-write checker as the
integer file. The entries are not reset (after reset the FP map names FP
registers 0 to 31, whose values software writes before it reads them). A
binary32 value is held NaN-boxed, as the units and the LSU produce it.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Read port
     - Issue port, operand
     - Address
   * - 0, 1, 2
     - P6 a, b, c
     - ``uop[6]``: ``prs1``, ``prs2``; c is ``prs3`` (the R4 addend) or, for a
       pair, the tail's own operand (`FP pairs`_)
   * - 3, 4, 5
     - P7 a, b, c
     - as for P6, ``uop[7]``
   * - 6
     - P5 data of FSW, FSD
     - ``uop[5].prs2`` (used when ``prs2_fp`` is 1)
   * - 7 .. 6+W
     - trace read-back
     - ``wh_prf_read_if.rd_preg`` (used when ``rd_fp`` is 1)

The trace ports read both files at the same address; ``rd_fp`` (a register of
the ROB) selects the value of port i.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Write port
     - Result register
     - Writers
   * - 0 FP0
     - ``R_FP0``
     - P6's FP results: FMA pipe 0 (singles, pair heads and tails), FMISC sign
       injection and minimum/maximum, FCVT between the formats.
   * - 1 FP1
     - ``R_FP1``
     - P7's FP results: FMA pipe 1, FCVT from integer, FMV.W.X, FMV.D.X.
   * - 2 FDIV
     - ``R_FDIV``
     - The divide and square-root unit's result register.
   * - 3 LOAD
     - ``R_FLOAD``
     - ``ld_wb`` from the LSU with ``fp`` = 1 (FLW NaN-boxed by the LSU),
       registered.

A port writes when its result register is valid and the operation is not
removed by the kill or flush of that cycle (``R_FLOAD`` always writes, as
``R_LOAD``). ``R_LOAD`` and ``R_FLOAD`` share one destination and data register
(one ``ld_wb`` a cycle) and have a valid bit each.

Bypass network
--------------

Each write port k has two records every cycle: the result register
``R[k]`` (the WB stage) and the *next* record ``N[k]``: the value that enters
``R[k]`` at the end of the cycle (from lane k's EX stage, the branch unit's EX
stage, the multiplier's M3 stage or the divider's FIN cycle, or ``ld_wb``).

A result that is in ``R[k]`` in cycle v is in the PRF from v+1. A consumer
with RF in cycle c and EX in c+1 needs the value in c+1. Three cases cover
every producer:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Producer's value is in ``R[k]`` in
     - Source
     - Where
   * - v < c
     - PRF read
     - RF
   * - v = c
     - RF-stage bypass: ``R[k].data`` when ``R[k].valid`` and
       ``R[k].pdst`` = source
     - RF, into the operand register
   * - v = c + 1
     - EX-stage bypass: the select ``sel[k]`` is set in RF when
       ``N[k].valid`` and ``N[k].pdst`` = source; in EX the operand is
       ``R[k].data``
     - EX, 5-input AND-OR with a registered one-hot select

So the operand register of every instruction in EX holds the PRF value or the
value of a result register of RF, and ``sel`` picks a result register that is
written at the end of RF. The EX-stage multiplexer has registered selects,
so the EX critical path is one AND-OR level in front of the ALU, adder or
multiplier.

Every producer's value reaches ``R[k]`` no later than the EX cycle of its
earliest consumer, by the scheduler's broadcast timing (a broadcast in cycle
B lets a consumer execute in B+3):

.. list-table::
   :header-rows: 1
   :widths: 36 20 22 22

   * - Producer (granted in t)
     - Broadcast B
     - In ``R[k]`` in
     - Earliest consumer EX
   * - ALU single, pair head, JAL/JALR link
     - t+1
     - t+3
     - t+4 (PRF or RF bypass)
   * - Pair tail
     - t+1
     - t+4
     - t+4 (EX bypass)
   * - Multiply
     - t+2
     - t+5
     - t+5 (EX bypass)
   * - CSR read value
     - t+2
     - t+4
     - t+5 (RF bypass)
   * - Load, speculative (S = t)
     - S+2
     - S+5
     - S+5 (EX bypass)
   * - Divide (``div_wakeup`` in w)
     - w
     - w+1
     - w+3 (PRF)
   * - LSU load (``lsu_wakeup`` in w)
     - w
     - x+1 for ``ld_wb`` in x
     - w+3 if x <= w+2

The LSU must therefore drive ``ld_wb`` no later than two cycles after
``lsu_wakeup`` (the interfaces chapter has it in the same cycle or the next).

A pair's tail takes the head's result through the EX-stage bypass of its own
lane: the head is in ``R`` of the lane in the tail's EX cycle. For each
operand that ``tail_link`` marks, the RF stage sets the select of the lane's
own write port instead of comparing tags; that is the local forwarding of the
waiting station.

An operand with ``prs*_valid`` = 0 is zero with no select. Operands that are
not registers are placed in the operand register in RF: the PC
(``SRC1_PC``), zero (``SRC1_ZERO``), the sign-extended immediate
(``SRC2_IMM``), the zero-extended CSR immediate.

FP bypass
~~~~~~~~~

The FP file has its own network of the same form over its four result
registers (``R_FP0``, ``R_FP1``, ``R_FDIV``, ``R_FLOAD``): in RF the value is
the FP file read or an RF-stage hit on a result register, and the EX-stage
select ``fsel[k]`` is set when the next record ``FN[k]`` writes the source at
the end of RF; in EX a 4-input AND-OR (registered selects) takes the result
register. An operand that may come from either file (P7's operand a, P5's
store data) has both select sets (``xopnd_t``: 6 integer and 4 FP bits, at most
one set) and one 10-input AND-OR in EX. The integer network gains ``R_XFP0``,
P6's integer result register, and its next record.

Next records. ``FN[LOAD]`` is ``ld_wb`` with ``fp`` set and ``FN[FDIV]`` the
divide unit's ``wake_o`` with its tag (one cycle before ``res_o``). The FP units
do not show the operation in their last stage, so each FP port keeps its own
*result slots* (``wh_execute_fp_slots``): slot d holds the destination
(register, class, ``pdst_valid``) and mask of the operation whose result is in
the port's result register d cycles from now. An operation entering its unit
in EX cycle e with latency L is written into slot L - 1 (FMA 3, FMISC, FCVT and
FMV 1, a pair's tail 7); the slots move down one a cycle, with the kill, flush
and cleared bits applied as in the units' stage cells. Slot 1 is the next
record ``FN[FP0]``/``FN[FP1]`` (and, for an integer destination of P6,
``N[FP0]`` of the integer network); slot 0 gives the destination's
``pdst_valid`` in the result cycle (an integer result with rd = x0 completes
without a write). The checker asserts that slot 0 is valid exactly when a unit
result of the port is, with the same destination, and that no operation enters
a taken slot.

Every FP producer's value reaches its result register no later than the EX
cycle of its earliest consumer (chapter "F and D in the core", section
"Timing"):

.. list-table::
   :header-rows: 1
   :widths: 36 20 22 22

   * - Producer (granted in t)
     - Broadcast B
     - In its result register in
     - Earliest consumer EX
   * - FMA single or pair head
     - t+3
     - t+6
     - t+6 (EX bypass)
   * - FP pair tail
     - t+7
     - t+10
     - t+10 (EX bypass)
   * - FMISC, FCVT, FMV (FP or integer result)
     - t+1
     - t+4
     - t+4 (EX bypass)
   * - FP load, speculative (S = t)
     - S+2
     - S+5
     - S+5 (EX bypass)
   * - FDIV, FSQRT (``fdiv_wakeup`` in w)
     - w
     - w+1
     - w+3 (FP file)

ALU lanes
---------

``wh_execute_lane`` with parameter ``LANE`` (0 or 1). Lane 0 also resolves
branch tails and executes CSR accesses and ``sfence.vma``; lane 1 also
computes store-tail addresses. The lane holds:

* RF stage: the instruction from the scheduler (``valid[p]``, ``uop[p]``,
  ``ld_spec[p]``) or the tail in the waiting station;
* waiting station (WS): ``ws_valid``, the tail ``exe_uop_t``, its
  ``tail_link`` and the pair's speculative set;
* EX stage: the instruction, its operand registers (value and select) for
  rs1, rs2 and, in lane 1, the store data; in lane 0 the PC, the immediate
  and the predicted next PC of a branch tail;
* WB stage: ``R`` and the completion record; lane 0 also the CSR wait
  register (the request of the previous cycle).

Pair sequencing:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Head
     - Tail
   * - t+1
     - RF: ``uop[p]`` read; ``is_pair[p]``
     - ``tail[p]``, ``tail_link[p]`` written into the WS at the end of the
       cycle unless the kill removes the tail or the squash removes the
       pair
   * - t+2
     - EX (squashed, with its tail, by a replay of a slot of its set)
     - RF from the WS (the port has no instruction from the scheduler in
       this cycle): own source read, link operands select the lane's own
       ``R``
   * - t+3
     - WB (``R`` = head result, completion)
     - EX with the head's value from ``R``
   * - t+4
     -
     - WB (completion)

If the scheduler delivers an instruction to a lane whose WS is valid (it
never does: the port is blocked), the WS wins and the instruction is lost; an
assertion of the checker fails.

ALU operations
~~~~~~~~~~~~~~

Operands ``a`` (rs1, PC or zero) and ``b`` (rs2 or immediate), 64 bits;
``shamt`` = ``b[5:0]``, or ``b[4:0]`` for the W forms. W forms (``op32``)
compute on the low 32 bits and sign-extend bit 31 of the result.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - ``alu_op_e``
     - 64-bit
     - ``op32``
   * - ``ALU_ADD``
     - a + b
     - sext32(a + b)
   * - ``ALU_SUB``
     - a - b
     - sext32(a - b)
   * - ``ALU_SLL``
     - a << shamt
     - sext32(a[31:0] << shamt)
   * - ``ALU_SRL``
     - a >> shamt
     - sext32(a[31:0] >> shamt)
   * - ``ALU_SRA``
     - a >>> shamt (arithmetic)
     - sext32(a[31:0] >>> shamt) (arithmetic on 32 bits)
   * - ``ALU_SLT``
     - signed a < b ? 1 : 0
     - not produced by decode
   * - ``ALU_SLTU``
     - unsigned a < b ? 1 : 0
     - not produced by decode
   * - ``ALU_XOR``, ``ALU_OR``, ``ALU_AND``
     - bitwise
     - not produced by decode

LUI is ``ALU_ADD`` with a = 0 and the immediate; AUIPC is ``ALU_ADD`` with
a = PC. The PC of an instruction is ``{rd_block_pc[63:4], ftq_offset, 0}``
(the FTQ returns the block base, 16-byte aligned, so no adder is needed),
read in RF through the lane's FTQ read port.

Branch tails (lane 0)
~~~~~~~~~~~~~~~~~~~~~

A tail with ``fu = FU_BRU`` (a conditional branch) is evaluated in the tail's
EX cycle by the same branch evaluation as the branch unit (`Branch
evaluation`_) and reported on ``resolve[1]``. Its PC and the block's
predicted next PC are read through lane 0's FTQ port in the tail's RF cycle.
It completes on ``complete.alu0`` in its WB cycle.

Store tails (lane 1)
~~~~~~~~~~~~~~~~~~~~

A tail with ``fu = FU_STORE`` computes ``rs1 + sext(imm)`` (the ALU adder,
``ALU_ADD``) in its EX cycle (t+3) and sends ``st_valid`` with
``st_addr_computed`` = 1, ``st_base`` = the address, ``st_data`` = the rs2
operand (PRF, bypass or the head's result when ``tail_link.src2``),
``st_data_valid`` = 1 and ``st_uop``. The scheduler keeps P5 idle in the
matching cycle (P5 is not granted in t+1), so lane 1 and P5 never send in the
same cycle (assertion). The store tail does not complete on
``complete.alu1``: the LSU completes it on ``complete.store`` after the
translation and the store-queue write, which is where its exceptions are
found. ``st_data_valid`` is always 1 with ``st_valid``: every operand of an
issued instruction is available in its EX cycle.

CSR access and ``sfence.vma`` (lane 0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``FU_CSR`` instruction is issued on P0 only as the oldest ROB entry. In EX
(t+2) lane 0 drives ``wh_csr_access_if`` for one cycle:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Signal
     - Value
   * - ``req_valid``
     - EX valid, not killed or flushed in t+2
   * - ``req_op``
     - ``op.csr``
   * - ``req_addr``
     - ``imm[11:0]``
   * - ``req_wdata``
     - rs1 value, or the zero-extended ``rs1`` field when ``csr_imm``;
       for ``sfence.vma`` the rs1 value (virtual address)
   * - ``req_write``
     - 1 for ``CSR_OP_RW``; ``rs1 != 0`` (field) for ``CSR_OP_RS`` and
       ``CSR_OP_RC``; 0 for ``CSR_OP_SFENCE_VMA``
   * - ``sfence_vaddr_valid``, ``sfence_asid_valid``
     - ``rs1 != 0``, ``rs2 != 0`` (architectural fields), for
       ``sfence.vma`` only
   * - ``sfence_asid``
     - rs2 value

In t+3 the CSR unit answers (``resp_valid``). Lane 0 loads ``R_ALU0`` with
``resp_rdata`` when the instruction has a destination and ``resp_illegal`` is
0, and the completion register with ``exc_valid`` = ``resp_illegal``,
``exc_code`` = ``EXC_ILLEGAL_INSN``, ``tval`` = 0 (the ROB supplies the
instruction bits). The register is written and the completion sent in t+4.
The scheduler broadcasts the destination in t+2 (``WAKE_CSR``); the first
consumer has RF in t+4 and takes the value through the RF-stage bypass, so
no separate wakeup channel is needed. Lane 0's EX stage is empty in t+3
because P0 is not granted in t+1 after a CSR access. A CSR access answered in
another cycle than t+3 is a protocol error (assertion). ``sfence.vma`` (no
destination) is answered once the MMU's invalidation is done, in t+3 or
later: lane 0 keeps waiting, and a younger instruction that reaches lane 0's
EX stage meanwhile is dropped without a register write or completion. That is
safe because the ``sfence.vma`` is the oldest instruction and flushes every
younger one when it retires.

Branch unit
-----------

``wh_execute_bru`` (P2): conditional branches, JAL and JALR that are not in a
pair, and split branch tails. RF (t+1): operands; FTQ read through port 2
gives the PC and the predicted next PC, registered. EX (t+2): `Branch
evaluation`_, ``resolve[0]``; the link value ``pc + 2`` (RVC) or ``pc + 4``
enters ``R_BRU`` for JAL/JALR with a destination. WB (t+3): PRF write,
``complete.bru``.

Branch evaluation
~~~~~~~~~~~~~~~~~

``wh_execute_brcheck`` (combinational), used by the branch unit and lane 0:

* direction: ``BEQ`` a = b, ``BNE`` a != b, ``BLT`` signed a < b, ``BGE``
  not ``BLT``, ``BLTU`` unsigned a < b, ``BGEU`` not ``BLTU``; ``JAL`` and
  ``JALR`` always taken;
* target: ``pc + sext(imm)`` for branches and JAL, ``(rs1 + sext(imm))`` with
  bit 0 cleared for JALR; computed whether or not the branch is taken;
* ``target_ok``: the target equals the FTQ entry's ``rd_next_pc`` in bits
  63:1. It is computed from the two addends and ``rd_next_pc`` without the
  sum (each bit of a sum that equals a value needs only the carry that the
  lower bit of the addends and the value imply), so the mispredict signal does
  not wait for the adder's carry chain;
* ``mispredict`` = taken ? (not ``pred_taken`` or not ``target_ok``) :
  ``pred_taken``. A not-taken branch that was predicted not taken is correct
  whatever the block's next PC is (the prediction is the fall-through);
* ``cfi_type``: ``CFI_BRANCH`` for conditional branches; for JAL
  ``CFI_CALL`` when ``rd`` is x1 or x5, else ``CFI_JAL``; for JALR
  ``CFI_CALL`` when ``rd`` is x1 or x5, else ``CFI_RET`` when ``rs1`` is x1
  or x5, else ``CFI_JALR``. The architectural ``rd`` comes from the new
  ``exe_uop_t.rd`` field (see `Interface changes`_);
* misaligned-target exceptions cannot occur with the C extension (every
  target is even); none is raised.

``resolve[i]`` carries ``valid``, ``br_tag``, ``rob_idx``, ``ftq_idx``,
``ftq_offset``, ``is_rvc``, ``cfi_type``, ``taken``, ``target`` and
``mispredict``. It is valid in the EX cycle of every branch that is not
removed by that cycle's kill or flush.

Kill
~~~~

``wh_execute_kill`` registers, at the end of cycle r, the oldest mispredicting
resolution of r: when both are valid and mispredict, the one whose
``rob_idx`` is closer to the ROB head (``wh_commit_if.head``; distance
``(idx - head) mod rob_entries``). In r+1 ``kill`` = {1, its ``br_tag``, its
``rob_idx``} and ``kill_resolve`` = its record. A flush in r suppresses the
kill of r+1 (the resolutions of r were already suppressed).

Branch masks. Every instruction held in execute keeps its ``br_mask``. In
each cycle:

* *cleared*: bit ``br_tag`` of every valid ``resolve[i]`` with
  ``mispredict`` = 0 is removed from every mask moving to the next stage (the
  checkpoint is freed and may be reused by a younger branch);
* *killed*: an instruction whose mask has ``kill.br_tag`` (kill valid) is
  removed in every stage: RF, WS, EX, multiplier stages, the divider, the
  CSR wait register and WB. A removed instruction produces no output in that
  cycle (no resolve, no LSU or CSR request, no register write, no completion,
  no wakeup) and does not advance;
* *flush* (``wh_flush_if.valid``) removes every instruction in every stage
  in the same way.

Speculative load sets
~~~~~~~~~~~~~~~~~~~~~

``ld_resolve`` in cycle c with ``replay`` = 1 *squashes* an instruction in
RF (from the scheduler or the WS) or in the first EX stage of its port
(ALU, branch unit, the multiplier's M1 or the divider's start, the load and
store operands to the LSU) whose ``ld_spec`` has the slot: an instruction
squashed in RF does not enter EX and its tail does not enter the WS; one
squashed in EX writes no result register, sends no resolution, CSR request,
LSU request or completion, and does not enter M1 or the divider. The slots of
``ld_resolve`` (hit or replay) are removed from the set of an instruction
that moves from RF to EX.

An instruction granted in t carries only slots of loads granted in S with
t >= S+3 (their broadcast is in S+2) that did not resolve by t; they resolve
in S+5 <= t+2: in its RF cycle (t+1) or its EX cycle (t+2). A pair's tail is
in RF from the WS in its head's EX cycle and carries the head's set, so a
replay in that cycle squashes both. After the first EX stage every set is
empty (the checker asserts that an instruction in RF carries only slots that
resolve in that cycle or the next), so M2, M3, the divider's iterations and
the result registers need no squash. ``ld_resolve`` comes from a register of
the LSU (LSU chapter, the resolution in S+5): the squash is a slot decode, an
AND-OR with the stage's set register and the gate into the stage's outputs,
and it enters the RF stage's register inputs (the waiting station's load
enable among them) only through that logic.

Multiplier
----------

``wh_execute_mul``: one MUL, MULH, MULHSU, MULHU or MULW per cycle, three
stages, ``MUL_LATENCY`` = 3: EX (M1) t+2, M2 t+3, M3 t+4, ``R_MDU`` t+5. The
stage count is chosen for the 2.5 ns cycle: a 16 x 16 product takes 1.5 ns at
the slow corner (synthesis notes), so M1 holds one 16 x 16 product level
after the EX-stage bypass; M2 a carry-save tree of five full-adder levels; M3
one 64-bit carry-propagate add (a 64-bit add fits a stage) with a carry
select for the upper half and the result selection.

Algorithm. With ``a`` and ``b`` the 64-bit register values read as unsigned
``A`` and ``B``, and ``sa`` (``sb``) set when the operand is signed (MULH:
both; MULHSU: rs1) and negative, the 128-bit product is

``A*B - sa * (B << 64) - sb * (A << 64)  (mod 2**128)``.

* M1: the sixteen 32-bit products ``a[16i+15:16i] * b[16j+15:16j]``
  (i, j = 0..3) and the correction terms ``Ca = sa ? B : 0``,
  ``Cb = sb ? A : 0``, registered (768 bits).
* M2: ten 128-bit rows: seven rows of products (product (i, j) at bit
  16(i+j); the products of even i+j share rows 0..2 and those of odd i+j
  rows 3..6, so no row has overlapping products), ``~Ca << 64`` and
  ``~Cb << 64``, and the constant ``2 << 64`` (the two ``+1`` of the two's
  complements, which also make an inactive correction vanish:
  ``(~0 + 1) << 64 = 2**128 = 0``). A tree of 3:2 compressors
  (10, 7, 5, 4, 3, 2 rows) gives a sum and a carry vector, registered.
* M3: ``lo = sum[63:0] + carry[63:0]`` with carry out ``co``;
  ``hi = sum[127:64] + carry[127:64] + co`` computed as both sums with and
  without the carry and selected by ``co``. Result: MUL ``lo``; MULW
  ``sext32(lo[31:0])``; MULH, MULHSU, MULHU ``hi``.

Each stage has a valid bit, the destination, ROB index and branch mask;
kill, flush and cleared apply in every stage. The scheduler broadcasts a
multiply in t + ``MUL_LATENCY`` - 1 = t+2, so its first consumer executes in
t+5 with the value from ``R_MDU`` through the EX-stage bypass.

Divider
-------

``wh_execute_div``: one divide at a time: DIV, DIVU, REM, REMU, DIVW, DIVUW,
REMW, REMUW. Radix 4, two quotient bits a cycle, on magnitudes, with early
termination on the operands' leading zeros. No divide operator is used.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - State
     - Work
   * - accept (EX)
     - The P3 EX stage holds a divide and the divider is idle: the operands
       (after the EX-stage bypass) are extended (W forms: sign-extended for
       DIVW/REMW, zero-extended for DIVUW/REMUW, from bit 31); their
       magnitudes, the quotient sign (signed and signs differ), the remainder
       sign (signed and dividend negative), divide-by-zero (divisor 0) and the
       extended dividend are registered. State NORM.
   * - NORM
     - Leading-zero counts ``za`` and ``zb`` of the magnitudes (tree of
       six levels; zero counts 64) and, in parallel, three times the divisor
       (one 66-bit add). If divide-by-zero or ``za > zb`` (the dividend is
       smaller than the divisor): quotient 0, remainder = the dividend
       magnitude, state FIN. Otherwise the divisor and its triple are shifted
       left by ``s = zb - za`` with bit 0 cleared (an even shift, so that the
       last step has the divisor itself), the step counter is ``s / 2``,
       state ITER.
   * - ITER
     - Three trial subtractions in parallel: ``rem - d``, ``rem - 2d``,
       ``rem - 3d`` (67 bits). The largest multiple without a borrow gives
       the quotient digit (0 to 3) and the new remainder; the quotient
       shifts left by two, the divisor and its triple right by two (exact:
       the bits shifted out are the alignment's zeros). After the step with
       counter 0 state FIN; otherwise the counter decrements.
   * - FIN
     - Result: divide-by-zero: quotient all ones, remainder the extended
       dividend; otherwise the quotient and the remainder negated when
       their signs say so; REM* select the remainder; W forms sign-extend bit
       31. When the multiplier's M3 stage is empty in this cycle, the result
       enters ``R_MDU`` at the end of the cycle, ``div_wakeup`` is sent in
       this cycle (``valid`` when the divide has a destination, ``tag`` =
       destination, ``ld_spec`` = 0) and the state returns to idle;
       otherwise the divider stays in FIN.

The overflow case (most negative dividend divided by -1) needs no special
case on magnitudes: the quotient magnitude 2**63 (2**31 for W) is not negated
because both signs are negative, which gives the most negative value, and the
remainder is 0, as the ISA manual specifies. Division by zero gives a
quotient of all ones (-1 signed, 2**64 - 1 unsigned; the W forms the
sign-extended 32-bit all ones) and the dividend as remainder (the W forms:
``sext32`` of its low 32 bits), as the ISA manual specifies.

Why one digit is enough: the quotient has at most ``n = zb - za + 1`` bits;
with the even shift ``s`` the ``s / 2 + 1`` digits cover ``s + 2 >= n`` bits,
and the dividend is below four times the aligned divisor
(``2**(64 - za) <= 4 * 2**(63 - zb + s)`` because ``s >= zb - za - 1``); after
each step the remainder is below the divisor of that step, which is four
times the next one.

Latency. With ``m = (zb - za) / 2 + 1`` steps (``ceil(n / 2)``; 0 for
divide-by-zero and for a dividend smaller than the divisor), FIN is in
``e + 2 + m`` for the accept cycle e = t+2, and the result is in ``R_MDU`` in
``t + 5 + m`` when the multiplier does not hold the port: from 5 cycles after
the grant (quotient 0) to 37 (``m`` = 32). Small quotients finish early: ``n``
is the number of quotient bits that can be non-zero. Measured by
``execute_fu`` (``make test TESTS=execute_fu``), accept to result in ``R_MDU``
for DIVU by a one-bit divisor: 4 cycles for a 1- or 2-bit dividend, 7 for 8
bits, 11 for 16, 19 for 32 (also DIVUW), 27 for 48, 35 for 64; by a divisor of
half the dividend's bits: 11 cycles for 32 bits, 19 for 64.

Back-pressure. ``div_ready`` = the divider is idle (a register). The divider
takes a divide granted in t in t+2 and is busy from t+3; the scheduler grants
no divide in t+1 and t+2 on its own, and none while ``div_ready`` is 0. A
divide in RF or EX that is killed or squashed never reaches the divider (the
squash of EX gates the divider's start). A
divide arriving while the divider is busy is a protocol error (assertion).

Kill and flush abort the divide in any state (the divider returns to idle in
the next cycle and sends nothing). Cleared bits are removed from its mask
every cycle.

Multiplier and divider write port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``R_MDU`` takes, at the end of cycle c, the multiply in M3 if there is one
(its timing is fixed by the scheduler's broadcast), otherwise the divide in
FIN. A finished divide waits in FIN while multiplies occupy M3 in
consecutive cycles. The wait is bounded by the run of multiplies that the
scheduler can issue back to back without the divide's consumers, and it
cannot deadlock: a run of multiplies ends when no further multiply is ready
(the ROB fills behind an unretired divide). The completion of the port
(``complete.mdu``) is sent from the same WB stage, so a multiply and a divide
never complete in one cycle.

FP ports P6 and P7
------------------

``wh_execute_fp_lane`` with parameter ``PORT`` (0: P6, 1: P7). Both ports have
the same RF and EX stages; the units differ:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Port
     - Units (``req_i`` in EX)
     - Result register, writes, completion
   * - P6
     - ``wh_fpu_fma`` (pipe 0, with its waiting station), ``wh_fpu_misc``
       (``FU_FMISC``), ``wh_fpu_cvt`` (``FP_CVT_X_F`` and ``FP_CVT_F_F``)
     - the OR of the three units' ``res_o``; FP results to ``R_FP0`` (FP file
       port FP0), results with ``to_int`` to ``R_XFP0`` (integer file port
       FP0); ``complete.fp0``
   * - P7
     - ``wh_fpu_fma`` (pipe 1), ``wh_fpu_cvt`` (``FP_CVT_F_X``), the FMV path
       (FMV.W.X, FMV.D.X: ``FU_FMISC`` on P7), ``wh_fpu_divsqrt``
       (``FU_FDIV``)
     - the OR of FMA, FCVT and FMV results to ``R_FP1``, ``complete.fp1``;
       the divide unit's ``res_o`` is ``R_FDIV`` (port FDIV),
       ``complete.fdiv``

RF stage (t+1): the uop of ``uop[6]`` or ``uop[7]`` reads operand a (``prs1``),
b (``prs2``) and c from the FP file with the FP bypass; on P7 an operand a with
``prs1_fp`` = 0 is read from the integer file (port 11) with the integer bypass
instead. An operand whose ``prs*_valid`` is 0 is zero. The request fields are
decoded from the uop here and registered with the operands: the unit (from
``fu`` and the port), the unit's operation (``op.fp`` to ``fma_op_e``,
``misc_op_e``, ``cvt_op_e``, ``divsqrt_op_e``), ``fp_fmt`` and ``fp_rm``
(resolved by decode, never DYN), the conversion's integer format ``rs2[1:0]``
(W, WU, L, LU), and the tag (``pdst``, ``rob_idx``, the mask without the bits
cleared in RF). A kill or a replay of the RF cycle drops the operation (and its
tail).

EX stage (t+2): the EX-stage bypass gives the operand values, and exactly one
unit gets ``req_i.valid``: the EX valid bit, gated by the squash of a replayed
load slot (``ld_resolve`` is a register; the squash is a slot decode and an
AND-OR). The kill and flush of the EX cycle reach the units through
``kill_i``: each unit removes an operation in the cycle it is presented and in
every later stage (chapter "FPU microarchitecture", section "Common rules of
the units"), and the result slots do the same. Operand mapping: FMA a, b, c;
FMISC a, b; FCVT a (the integer operand for ``FP_CVT_F_X``); divide a, b
(square root a).

FMV path (P7). FMV.W.X and FMV.D.X need only the integer operand, NaN-boxed
for FMV.W.X (``{32'hFFFF_FFFF, x[31:0]}``). A second ``wh_fpu_misc`` would give
latency 2 for the price of a whole compare unit; P7 has instead two registers
with the FPU's stage cell (``wh_fpu_misc_stage``: valid bit, tag, kill and
cleared bits) for each, so that the move has the scheduler's FMISC latency of
2 and no flags.

Result register. The units' ``res_o`` are registers; the port's result
register is their OR with each gated by its valid bit (a 3-input AND-OR after
the registers). The scheduler's result-slot reservation keeps at most one of
them valid a cycle; the checker asserts it. A kill, flush or clear in the
result cycle does not change ``res_o``: the write ports and the completion
apply it (``!is_killed(res_o.tag.br_mask)``).

Divide and square root (P7). ``fdiv_ready`` is ``ready_o`` (nothing in
flight, a register of the unit). A divide granted in t reaches the unit in
t+2; the scheduler grants none while ``fdiv_ready`` is 0 and none in the two
cycles after a grant (as for the integer divider); a divide in EX while the
unit is busy is a protocol error (assertion). ``fdiv_wakeup`` is the unit's
``wake_o`` with ``fp`` = 1, ``tag`` = ``wake_tag_o.pdst`` and ``ld_spec`` = 0,
one cycle before ``res_o``; it is also the next record ``FN[FDIV]``.

FP pairs
~~~~~~~~

``fp_is_pair[f]`` (f = 0 for P6, 1 for P7) with the head in ``uop`` issues a
pair: the head's operands are read from ports a, b, c as for a single; the
tail's own operands (every operand that ``fp_tail_link`` does not mark) are the
one register of IQ source field 2, read through port c. Port c therefore reads
the head's ``prs3`` when the head is an R4 operation, else the tail's first
source that is valid and not linked (``prs1``, ``prs2``, ``prs3`` in that
order). In EX the head enters the FMA pipe's ``req_i`` and the tail, with
operand c's value as its own operand, enters the port's waiting station
``wh_execute_fp_ws``. The station is a ring of ``FMA_LATENCY`` slots indexed by
a free-running counter (as the pipe's own station, chapter "FPU
microarchitecture", section "Waiting station and local forwarding"): the slot
written in t+2 is read in t+6, the cycle the head's result is on the pipe's
``res_o``, and the tail enters ``req_i`` then with that result in every operand
that ``fp_tail_link`` marks and its own operand value in the others. The select
into ``req_i`` is the slot's valid bit (a flop); the kill of that cycle reaches
only the request's valid bit. The scheduler keeps the FMA input free in t+6
(the result-slot rule); the checker asserts it. The head completes in t+6, the
tail in t+10, both on the port's completion.

Why not the pipe's own station: ``fma_tail_t.src`` names one operand, while
the rename chapter forms FP pairs whose tail links two or three operands (FMUL
f2, f1, f1 after the head writing f1; FMADD f3, f1, f1, f1; every tail of an R4
head, whose own operands cannot use source field 2). The port's station
forwards into any set of operands; the pipe's ``tail_i`` is tied off, so its
station is idle and synthesis removes it. The station costs
``FMA_LATENCY`` x (64-bit own operand, operation, format, rounding mode, link,
destination, ROB index, mask) per port, and one 2:1 multiplexer level (the
station or the head) in front of ``req_i``, after the EX-stage bypass.

.. code-block:: text

   cycle       t+1     t+2      t+3..t+5   t+6             t+7..t+9    t+10
   head        RF      S1       S2..S4     R_FP (complete)
   tail        RF      WS slot  WS slot    S1 (head fwd)   S2..S4      R_FP (complete)
   FMA req_i           pair     any        none (tail)                 any

A tail killed alone in RF does not go on (its head does); a replay squashes the
pair in RF or in the head's EX, before anything enters the pipe or the
station.

Load and store operands
-----------------------

``wh_execute_mem`` holds the RF and EX stages of P4 and P5 and ``R_LOAD``.

* P4, RF (S+1): base (rs1) read with the bypass; ``ld_slot`` registered.
  EX (S+2): ``ld_valid`` (not killed or flushed), ``ld_uop`` (the
  instruction with its current mask), ``ld_base`` (the operand after the
  EX-stage bypass), ``ld_spec`` (the set after the RF-stage resolution:
  empty, see `Speculative load sets`_), ``ld_slot``. The LSU adds the
  immediate.
* P5, RF (t+1): base (rs1) and data (rs2; from the FP file, port 6, with the
  FP bypass when ``prs2_fp`` is set: FSW and FSD). EX (t+2): ``st_valid``,
  ``st_uop``, ``st_base``, ``st_data``, ``st_data_valid`` = 1,
  ``st_addr_computed`` = 0. In a cycle in which lane 1 sends a store tail the
  lane's values are sent instead (``st_addr_computed`` = 1).
* ``ld_wb`` (S+4, or any cycle for a load the LSU completes) is registered
  into ``R_LOAD`` (``N[LOAD]`` = ``ld_wb`` when ``fp`` is 0), or into
  ``R_FLOAD`` (``FN[LOAD]``) when ``ld_wb.fp`` is set (FLW, FLD), and written
  into its file in the next cycle. The LSU completes loads itself (``complete.load``); ``ld_wb``
  carries no branch mask and is written as received.

Completions
-----------

Execute drives ``complete.alu0``, ``alu1``, ``bru``, ``mdu``, ``fp0``,
``fp1`` and ``fdiv`` from its WB registers, one per source and cycle, in the WB cycle of the instruction,
which is also the cycle of its register write (the ROB's trace read-back
needs the write no later than the cycle after the completion).

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Source
     - Instructions
     - Exceptions
   * - ``alu0``
     - Lane 0 ALU singles, heads and tails, branch tails, CSR accesses and
       ``sfence.vma``
     - ``EXC_ILLEGAL_INSN`` from ``resp_illegal`` (CSR, ``sfence.vma``)
   * - ``alu1``
     - Lane 1 ALU singles, heads and tails (not store tails)
     - none
   * - ``bru``
     - Branches, JAL, JALR of P2
     - none (no misaligned target with C)
   * - ``mdu``
     - Multiplies and divides
     - none (divide-by-zero is not an exception)
   * - ``fp0``
     - P6: FMA pipe 0 (a pair's head and tail in turn), FMISC, FCVT to integer
       and between the formats
     - none; ``fflags`` = the unit's flags
   * - ``fp1``
     - P7: FMA pipe 1, FCVT from integer, FMV.W.X, FMV.D.X
     - none; ``fflags`` = the unit's flags (0 for the moves)
   * - ``fdiv``
     - FDIV, FSQRT
     - none; ``fflags`` = the unit's flags

``tval``, ``order_violation`` and ``is_io`` are 0; ``fflags`` is 0 for the
integer sources. A completion is not sent
for an instruction removed by the kill or flush of its WB cycle.

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Port of ``wh_execute``
     - Use
   * - ``clk``, ``rst_n``
     - Core clock; synchronous active-low reset.
   * - ``wh_issue_if.exe issue_i``
     - RF-stage instructions of the eight ports, ``fp_is_pair``, ``fp_tail``,
       ``fp_tail_link``; ``div_ready`` and ``fdiv_ready`` out.
   * - ``wh_wakeup_if.exe wakeup_o``
     - ``div_wakeup`` and ``fdiv_wakeup`` out; ``ld_resolve`` in (squash, set
       update).
   * - ``wh_complete_if.exe complete_o``
     - ``alu0``, ``alu1``, ``bru``, ``mdu``, ``fp0``, ``fp1``, ``fdiv``.
   * - ``wh_branch_if.exe branch_o``
     - ``resolve[1:0]``, ``kill``, ``kill_resolve``.
   * - ``wh_flush_if.sink flush_i``
     - ``valid`` removes everything in flight.
   * - ``wh_commit_if.sink commit_i``
     - ``head`` (age of two resolutions of one cycle).
   * - ``wh_lsu_issue_if.exe lsu_o``
     - Load and store operands out, ``ld_wb`` in.
   * - ``wh_csr_access_if.exe csr_o``
     - Lane 0's CSR and ``sfence.vma`` requests; responses in.
   * - ``wh_ftq_read_if.reader ftq_i`` (N = 3)
     - PC and predicted next PC: port 0 lane 0, port 1 lane 1, port 2
       branch unit; ``rd_idx`` from the RF-stage instruction's ``ftq_idx``.
   * - ``wh_prf_read_if.prf prf_o`` (N = W)
     - Trace read-back of the ROB; ``rd_fp`` selects the FP file.
   * - ``wh_perf_if.execute_src perf_o``
     - ``perf_execute_t``.

``wh_perf_if.execute`` (registered, one cycle after the event):
``br_resolved`` when a resolution was valid, ``br_mispredict`` when a kill
was sent.

Signals that execute does not use: ``wh_issue_if.uop[*]`` fields
``mem_size``, ``mem_unsigned``, ``lq_idx``, ``sq_idx`` (passed to the LSU in
``ld_uop``/``st_uop``); ``wh_flush_if`` ``kind``, ``pc``, ``fence_i``;
``wh_commit_if`` ``slot``, ``ftq_release*``, ``head_valid``.

Interface changes
~~~~~~~~~~~~~~~~~

* ``exe_uop_t`` gains ``areg_t rd`` (the architectural destination), written
  by rename from ``dec_uop_t.rd``. The branch unit needs it for
  ``cfi_type`` (``CFI_CALL`` for a JAL/JALR writing x1 or x5, ``CFI_RET``
  for a JALR reading them), which the front end uses for its return stack and
  BTB; ``pdst_valid`` only says whether rd is x0.

Timing
------

Logic depth estimates (no synthesis of this unit has been run):

* RF: operand address (flop) to a 128:1 read multiplexer, the five RF-stage
  tag compares and an AND-OR, into the operand register; the EX-stage select
  compares in parallel. The FTQ read (32:1) and the branch target addend are
  in parallel.
* EX, ALU: one AND-OR (registered select) and the 64-bit adder or shifter and
  the result multiplexer into ``R``. Branch: the AND-OR, a 64-bit compare and
  the ``target_ok`` check (XOR, carry-implied compare, 63-input AND), the
  mispredict, then the cleared-bit fan-out to every mask register and the
  kill register. JALR target: the AND-OR and a 64-bit add into the receivers'
  registers.
* M1: the AND-OR and a 16 x 16 multiplier (1.5 ns). M2: five full-adder
  levels. M3: a 64-bit adder and two multiplexer levels.
* Divider: accept: the AND-OR, the W extension and a 64-bit negation; NORM:
  leading-zero tree, 7-bit subtract, 64-bit barrel shift; ITER: a 64-bit
  subtract and multiplexers; FIN: a 64-bit negation and multiplexers.
* FP RF: the port c address select (three 7-bit 2:1 levels from the issue
  register) and a 96:1 FP file read (48:1 in bringup-min), in parallel with
  the four RF-stage tag compares against the result registers (each the
  3-input AND-OR of its units' ``res_o`` tags) and the four EX-select compares
  against the next records (result-slot and ``wake_o`` flops, ``ld_wb``), then
  the bypass AND-OR into the operand register; P7's operand a adds the
  integer file's read and bypass and a 2:1 select. The request decode (small
  tables on ``op.fp``) is registered beside the operands.
* FP EX: the AND-OR of the registered selects (10 inputs at most) in front of
  the units' ``req_i``; the valid bits see the squash (slot decode, AND-OR).
  The FMA pipe's stage 1 has +964 ps of slack from ``req_i`` at synthesis
  alone (chapter "FPU microarchitecture"); the AND-OR and the station's 2:1
  select are two levels of that. A due tail's operands are the pipe's
  ``res_o`` (a register) through two 2:1 levels (link, station select).
* FP WB: the 3-input AND-OR of the units' result registers, then the register
  files' write data and the RF-stage bypass, and the kill compare for the
  write enables and the completion. No synthesis of the execute unit with the
  FP ports has been run.

Verification
------------

Bound checker ``wh_execute_chk`` (``dv/assert``), FP ports: P6 and P7 get
only their operations; an FP pair is two FMA operations whose tail links an
operand; no FMA request in the cycle a pair's tail leaves the station; at most
one unit result per FP port and cycle; no operation enters a
taken result slot; slot 0 agrees with the units' results (valid and
destination); a divide reaches its unit only when it is ready and its result
follows ``fdiv_wakeup`` by one cycle with that tag; no two FP write ports write
one register; FP and store-data bypass selects one-hot or empty; nothing in
an FP port's EX stage after a flush. Integer part: no RF instruction from the
scheduler while the lane's WS is valid; lane 1's store tail and P5 never send
in one cycle; a divide enters the divider only when it is idle; a CSR response
exactly one cycle after each request and never otherwise; at most one
resolution a cycle; ``kill`` only with a mispredicting ``kill_resolve``; no
two PRF write ports on one register; one-hot0 EX-stage bypass selects;
``div_wakeup`` exactly one cycle before the divide's ``complete.mdu``; empty
speculative sets in EX.

Unit tests (``dv/unit/execute``), with expected values from reference
computations written in the benches from this chapter and the ISA manual (the
FP values from the FPU benches' DPI-C reference), never from the RTL:

* ``tb_execute_fu``: ``wh_execute_alu`` and ``wh_execute_brcheck`` on random
  and corner operands (0, -1, most negative, most positive, shift amounts 0,
  31, 32, 63, W forms); ``wh_execute_mul`` and ``wh_execute_div`` with
  random and corner operands (division by zero, overflow, W-form sign
  extension), back-to-back multiplies, divide latencies against the
  formula above, and kills.
* ``tb_execute``: the whole unit with a bench that plays the scheduler, the
  FTQ, the LSU, the CSR unit and the ROB head under the scheduler's timing
  rules: random dependent and independent traffic on all six ports, pairs
  with ALU, branch and store tails (the tail must complete the cycle after
  its head with the head's value), loads with hits, replays and late
  ``ld_wb``, divides with ``div_ready`` back-pressure, CSR accesses, branch
  mispredicts with their kills, load-replay squashes (the resolution one
  cycle after ``ld_wb``, so consumers granted in S+3 are squashed in EX and
  those granted in S+4 in RF) and flushes; every
  completion, register value (through the trace read port), resolution,
  kill, LSU request and CSR request is compared with the bench's model. Its
  FP ports stay idle.
* ``tb_execute_fp`` (tests ``execute_fp_vision_host``,
  ``execute_fp_bringup_min``): the FP ports with a bench that plays the
  scheduler's FP timing (its own result-slot reservation, the FMA input kept
  free for a pair's tail, one divide in flight with ``fdiv_ready``), the LSU
  (FP and integer ``ld_wb``, load-replay resolutions in the RF or EX cycle of
  the operations that carry the slot) and the ROB (completions, trace reads of
  both files). Every FP register and the integer registers are first written
  through ``ld_wb``; then random FMA singles (all seven operations), FP pairs
  on both ports (tail ADD, SUB, MUL or an R4 form linking one, two or three
  operands, its other operands one register), FMISC with FP and integer results (rd = x0
  too), FCVT in the three directions, FMV.W.X/FMV.D.X, FDIV and FSQRT, FP
  stores on P5 and FP loads, with operands read in the first cycle the timing
  allows (EX-stage and RF-stage bypass), flushes and replays. Every completion
  (source, cycle, ROB index, flags), every store's data and base in its EX
  cycle and register values through the trace ports are compared with the
  model; the result values and flags come from the DPI-C reference of the FPU
  benches. Not exercised by it: branch kills and mask clears of FP operations
  (no branches are issued: ``kill_i`` is only exercised by flushes; the units'
  own benches test the kill and clear paths), FP results consumed by the
  integer ports (only P7 reads P6's integer results), lane 1's store tails.

Not implemented
---------------

* The chapter "F and D in the core" has an FP pair's tail wait in the FMA
  pipe's waiting station; it waits in the port's own station in front of the
  pipe instead (`FP pairs`_), with the same timing, because the pipe's station
  forwards into one operand only.

* The architecture chapter's latency table gives a 4-stage multiplier
  (M1..M4, broadcast t+3); this unit has three stages (``MUL_LATENCY`` = 3,
  broadcast t+2, first consumer in t+5). The top passes
  ``wh_execute_pkg::MUL_LATENCY`` to the scheduler.
