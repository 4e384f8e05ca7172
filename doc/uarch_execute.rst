Execute microarchitecture
=========================

This chapter specifies the execute unit in ``rtl/execute`` (top module
``wh_execute``): the physical register file (PRF), the bypass network, ALU
lanes 0 and 1 with their waiting stations, the branch unit, the pipelined
multiplier, the iterative divider, the operand delivery to the load-store unit
(LSU) and the load write-back, the completions to the ROB, and the branch
kill. It refines the architecture chapter's sections "Pipeline", "Pair
timing", "Other fixed latencies", "Load timing", "Branch misprediction
timing", "Issue ports", "Sequencing and the waiting station" and "Load
speculation and replay", and it follows the scheduler chapter's issue and
broadcast timing.

The pair sequencing follows the dissertation *Macro-op Scheduling and
Execution*, chapter "Macro-op Scheduling", section "Dispatch stage and
sequencing instructions" (the tail waits one cycle beside the lane and takes
the head's result from the lane's own result register) and section "Pipeline
Considerations".

Status: written before the RTL. What was run is listed in `Verification`_.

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
     - 11
     - 11
     - PRF read ports of the six issue ports.
   * - ``wh_execute_pkg::NUM_WR_PORTS``
     - 5
     - 5
     - PRF write ports: ALU0, ALU1, BRU, MDU, LOAD.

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
   * - 11 .. 10+W
     - trace read-back
     - ``wh_prf_read_if.rd_preg``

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
     - ``ld_wb`` from the LSU, registered.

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

Load and store operands
-----------------------

``wh_execute_mem`` holds the RF and EX stages of P4 and P5 and ``R_LOAD``.

* P4, RF (S+1): base (rs1) read with the bypass; ``ld_slot`` registered.
  EX (S+2): ``ld_valid`` (not killed or flushed), ``ld_uop`` (the
  instruction with its current mask), ``ld_base`` (the operand after the
  EX-stage bypass), ``ld_spec`` (the set after the RF-stage resolution:
  empty, see `Speculative load sets`_), ``ld_slot``. The LSU adds the
  immediate.
* P5, RF (t+1): base (rs1) and data (rs2). EX (t+2): ``st_valid``,
  ``st_uop``, ``st_base``, ``st_data``, ``st_data_valid`` = 1,
  ``st_addr_computed`` = 0. In a cycle in which lane 1 sends a store tail the
  lane's values are sent instead (``st_addr_computed`` = 1).
* ``ld_wb`` (S+4, or any cycle for a load the LSU completes) is registered
  into ``R_LOAD`` (``N[LOAD]`` = ``ld_wb``) and written into the PRF in the
  next cycle. The LSU completes loads itself (``complete.load``); ``ld_wb``
  carries no branch mask and is written as received.

Completions
-----------

Execute drives ``complete.alu0``, ``alu1``, ``bru`` and ``mdu`` from its WB
registers, one per source and cycle, in the WB cycle of the instruction,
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

``tval``, ``order_violation`` and ``is_io`` are 0. A completion is not sent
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
     - RF-stage instructions of the six ports; ``div_ready`` out.
   * - ``wh_wakeup_if.exe wakeup_o``
     - ``div_wakeup`` out; ``ld_resolve`` in (squash, set update).
   * - ``wh_complete_if.exe complete_o``
     - ``alu0``, ``alu1``, ``bru``, ``mdu``.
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
     - Trace read-back of the ROB.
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

Verification
------------

Bound checker ``wh_execute_chk`` (``dv/assert``): no RF instruction from the
scheduler while the lane's WS is valid; lane 1's store tail and P5 never send
in one cycle; a divide enters the divider only when it is idle; a CSR response
exactly one cycle after each request and never otherwise; at most one
resolution a cycle; ``kill`` only with a mispredicting ``kill_resolve``; no
two PRF write ports on one register; one-hot0 EX-stage bypass selects;
``div_wakeup`` exactly one cycle before the divide's ``complete.mdu``; empty
speculative sets in EX.

Unit tests (``dv/unit/execute``), with expected values from reference
computations written in the benches from this chapter and the ISA manual,
never from the RTL:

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
  kill, LSU request and CSR request is compared with the bench's model.

Not implemented
---------------

* The architecture chapter's latency table gives a 4-stage multiplier
  (M1..M4, broadcast t+3); this unit has three stages (``MUL_LATENCY`` = 3,
  broadcast t+2, first consumer in t+5). The top passes
  ``wh_execute_pkg::MUL_LATENCY`` to the scheduler.
