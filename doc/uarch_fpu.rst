FPU microarchitecture
=====================

This chapter specifies the FP execution units in ``rtl/fpu``: the FMA pipe
(``wh_fpu_fma``, one instance on each FP issue port), the divide and square-root unit
(``wh_fpu_divsqrt``), the non-arithmetic unit (``wh_fpu_misc``) and the conversion unit
(``wh_fpu_cvt``). It refines the architecture chapter's section on the F and D
extensions (the FP issue ports P6 and P7, the FMA pipe, FP pairs). The units are built
and tested alone; their integration into ``wh_core`` (register file, scheduler, commit of
``fflags``) is not part of this chapter.

Status: the FMA pipe's sections were written with its RTL. What was run is listed in
`Verification of the FMA pipe`_ and in the sections of the other units.

Overview
--------

.. code-block:: text

      P6 (FP issue port 0)                          P7 (FP issue port 1)
       |          |          |                       |          |          |
       v          v          v                       v          v          v
   +--------+ +--------+ +--------+              +--------+ +---------+ +--------+
   | FMA    | | misc   | | cvt    |              | FMA    | | divsqrt | | cvt    |
   | pipe 0 | | 2 st.  | | 2 st.  |              | pipe 1 | | iter.   | | 2 st.  |
   | 4 st., | | compare| | FP->int|              | 4 st., | | one in  | | int->FP|
   | WS     | | minmax | | FP->FP |              | WS     | | flight  | |        |
   +---+----+ +---+----+ +---+----+              +---+----+ +----+----+ +---+----+
       |          |          |                       |           |          |
       v          v          v                       v           v          v
     res_o      res_o      res_o                   res_o       res_o      res_o
   (registered fp_res_t records: data, flags, to_int, tag with its updated mask)

Port P6 carries FMA pipe 0, the compares, minimum and maximum, classify, sign injection,
and the FP-to-integer moves and conversions; port P7 carries FMA pipe 1, division and
square root, and the integer-to-FP moves and conversions. Which conversions each port
issues is the scheduler's choice; the conversion unit itself does all of them.

Common rules of the units
-------------------------

Every unit has ``clk`` and ``rst_n`` (synchronous, active low), ``kill_i``
(``wh_execute_pkg::exe_kill_t``: ``kill_valid`` with ``kill_tag`` removes every
operation whose ``br_mask`` has that bit set; ``flush`` removes all), ``cleared_i``
(mask bits cleared in this cycle, removed from every operation held) and ``res_o``
(``wh_fpu_pkg::fp_res_t``). The types are those of ``wh_fpu_pkg``.

* ``res_o`` is a register. It is valid for one cycle per operation and carries the data
  (an FP result NaN-boxed for binary32, an XLEN integer with ``to_int`` set), the five
  flags in ``fflags`` order and the operation's tag: physical destination, ROB index,
  and the mask as updated by every ``cleared_i`` up to the register. A kill, flush or
  clear in the cycle ``res_o`` is valid does not change it: the receiver applies them.
* An operation is removed by a kill or flush in any cycle from the cycle it is presented
  to the cycle before its result; then no result comes for it.
* Operands are raw 64-bit register values. A binary32 operand whose upper 32 bits are not
  all ones reads as the canonical NaN (a quiet NaN, so it raises no invalid flag by
  itself); sign injection and FMV.X.W follow the F chapter's own rule for such operands.
* The rounding mode in a request is resolved: the scheduler substitutes ``frm`` for DYN.
* Flags follow the RISC-V F and D chapters and IEEE 754-2008 (tininess detected after
  rounding). NaN results are the canonical NaN of the format.
* Valid bits and the divider's state are reset; datapath registers are written only when
  an operation enters them and are not reset.

Unit ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Ports besides the common ones
   * - ``wh_fpu_fma``
     - ``req_i`` (``fma_req_t``), ``tail_i`` (``fma_tail_t``, valid only together with
       ``req_i.valid``: the head of an FP pair in ``req_i``, its tail in ``tail_i``),
       ``ws_busy_o`` (a tail waits in the waiting station). An operation in ``req_i`` in
       cycle t has ``res_o`` in t + ``FMA_LATENCY``; a tail issued with its head in t
       enters stage 1 in t + ``FMA_LATENCY`` and has ``res_o`` in t + 2 *
       ``FMA_LATENCY``. The issuer keeps ``req_i.valid`` clear in every cycle a tail
       enters.
   * - ``wh_fpu_divsqrt``
     - ``req_i`` (``divsqrt_req_t``), ``ready_o`` (a request is taken this cycle: nothing
       in flight), ``wake_o`` and ``wake_tag_o`` one cycle before ``res_o``. One
       operation in flight; a kill or flush of it frees the unit.
   * - ``wh_fpu_misc``
     - ``req_i`` (``misc_req_t``); ``res_o`` after ``MISC_LATENCY`` cycles, one
       operation a cycle.
   * - ``wh_fpu_cvt``
     - ``req_i`` (``cvt_req_t``); ``res_o`` after ``CVT_LATENCY`` cycles, one operation
       a cycle.

FMA pipe
--------

``wh_fpu_fma`` computes +-(a * b) +- c with a single rounding, and the operations that the
F and D extensions derive from it, in binary32 and binary64, one operation a cycle.


.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Stage
     - Work
     - Worst arrival (slack), ps
   * - 1
     - select of a station tail (with the forwarded head result) or ``req_i``;
       NaN-boxing and operand decode; special results and the invalid flag; radix-4 Booth
       recoding of y, the 27 rows 0, x or 2x (inverted when negative), the negation-bit
       row and the sign-extension constant (29 rows, no sign-extension logic); one level
       of 3:2 compressors (29 to 20 rows)
     - from ``req_i``: 1,517 (+964); from the station: 1,397 (+1,084)
   * - 2
     - exponent arithmetic (``wh_fpu_fma_expo``: shift, window placement, biased
       exponent of window bit 0, the minimum normal exponent's window position) in
       parallel with seven compressor levels (20 rows to 2); the addend's shift, sticky
       bit and inversion; the product proxy; a last 3:2 compressor adds the addend
     - 1,364 (+1,117): the exponents to the carry-in, through the shift and the
       addend's sticky bit
   * - 3
     - 164-bit Kogge-Stone compound adder (T and T + 1); the magnitude (T + carry-in, or
       ~T when negative); two leading-one detectors on both candidates in parallel, with
       the minimum normal exponent's position ORed in; zero detection
     - 1,117 (+1,375): the carry row to the normalization position
   * - 4
     - normalization shift (the leading one onto the hidden bit), sticky OR of the bits
       below; rounding in the mode, the increment with the carry into the exponent;
       overflow, tininess after rounding, flags; the special and zero results; packing,
       NaN-boxing
     - 1,078 (+1,403)
   * - station
     - ring index and slots
     - from ``kill_i``: 1,186 (+1,307)

The whole pipe: 52,824 cells, 7,325.9 um^2, worst setup slack +963.6 ps (stage 1's
input path from ``req_i``), by the same make target; ``syn/README.rst`` keeps the figures.
Stage 1 is the fullest because its operands arrive 750 ps into the cycle; the multiplier
is split one compressor level into stage 1 and seven into stage 2
(``FMA_TREE_S1_LEVELS``), and the exponent arithmetic of the alignment sits in stage 2
beside the tree. A three-stage pipe was considered and not built: merging stages 3 and 4
gives about 2.1 ns and merging stages 2 and 3 about 2.4 ns at synthesis, which leaves
0.1 to 0.4 ns of the 2.48 ns for wires and buffer trees after placement; four stages keep
at least 0.96 ns in every stage.

Stage 3: addition and leading one
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compound adder gives T = sum + carry and T + 1 from one prefix tree (the carry into
bit i of T + 1 is the generate or the propagate of bits i-1 .. 0). With the carry-in the
sum is T + 1; it is negative only with the carry-in (the addend was larger), and then the
magnitude is ~T, with no second increment. The result's sign is the product's sign,
inverted when the difference is negative.

The leading-one detectors (``wh_fpu_fma_lzc``, binary trees) run on T (or T + 1) and on
~T in parallel, and the sign selects one position; the count is exact, so normalization
needs no correction shift. The window position of the format's minimum normal exponent
(1 in the biased exponent) is ORed into both detector inputs as a one: the detected
position is never below it, which gives subnormal results their place without a separate
denormalization step. When that position lies above the window (the whole window is
below the minimum normal exponent), it is the position itself, saturated to 255 (every
window bit then goes to the sticky bit).

Stage 4: normalization and rounding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The shifter moves window bit p (the detected position) onto the significand's hidden
bit; its 55 output bits are the 53-bit significand, the guard bit and one more bit. A
mask compare of p with constants selects the window bits that fall below the output, and
their OR with the addend's sticky bit forms the rest of the sticky bit, in parallel with
the shifter. The exponent is the biased exponent of window bit 0 plus p.

* Rounding: the FPU's rounding cell (``wh_fpu_misc_round``) decides the increment from
  the sign, the last kept bit, the guard and the sticky bit in the mode. binary32
  rounds at bit 29: ones are ORed into the bits below it, so that one 53-bit incrementer
  carries the increment to bit 29. A carry out of the significand adds one to the
  exponent; a subnormal whose rounding carries into the hidden bit becomes the minimum
  normal (biased exponent 1).
* Overflow: a biased exponent of 255 (binary32) or 2047 (binary64) or more after the
  rounding carry gives an infinity in RNE and RMM, in RUP for a positive and in RDN for a
  negative result, else the largest finite number; OF and NX.
* Underflow, tininess after rounding (RISC-V F chapter, IEEE 754-2008 section 7.5): a
  result whose hidden bit is zero is below the minimum normal before rounding. It is
  tiny unless, rounded to the format's precision with an unbounded exponent range, it
  reaches 2^emin: that second rounding is the same shifter output read one bit lower
  (the significand one bit lower all ones and the rounding cell's increment on that
  layout). UF is raised for a tiny and inexact result.
* NX: guard or sticky bit set (and with every overflow).
* An exact zero (the magnitude is zero, no sticky bit) takes the sign fixed in stage 1:
  the common sign when both the product and the addend are zeros of one sign, else +0,
  or -0 in RDN (IEEE 754-2008 section 6.3). A non-zero result that rounds to zero keeps
  its sign.

Special cases and the invalid flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fixed in stage 1 from the operand classes and selected in stage 4 over the datapath:

* a NaN operand among those the operation reads (x, y and, except FMUL, z): the
  canonical NaN; NV if any of them is a signalling NaN;
* infinity times zero: the canonical NaN and NV, also when the addend is a quiet NaN.
  IEEE 754-2008 section 7.2 leaves the flag for fusedMultiplyAdd(0, inf, qNaN)
  implementation-defined; the RISC-V F chapter (section on single-precision
  floating-point computational instructions, fused multiply-add) requires NV in that case,
  and the pipe follows it. A binary32 operand that is not NaN-boxed counts as a quiet NaN
  here too;
* an infinite product and an infinite addend of opposite effective signs: the canonical
  NaN and NV (IEEE 754-2008 section 7.2, addition of infinities of opposite signs);
* otherwise an infinite product or addend: that infinity, no flag.

DZ is never raised by the FMA pipe.

Waiting station and local forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An FP pair is one issue: the head in ``req_i``, its tail in ``tail_i`` (the tail's own
operands read at issue, ``src`` naming the operand a, b or c that takes the head's
result). ``wh_fpu_fma_ws`` holds the tails in a ring of ``FMA_LATENCY`` slots indexed by a
free-running counter: a tail issued in cycle t is written into the slot of t and read
from the same slot in t + ``FMA_LATENCY``, the cycle its head's result is on ``res_o``.
It then enters stage 1 with ``res_o.data`` in the operand named by ``src``:

.. code-block:: text

   cycle      t        t+1      t+2      t+3      t+4         t+5 .. t+7    t+8
   head       S1       S2       S3       S4       res_o
   tail       slot     slot     slot     slot     S1 (res_o    S2 .. S4      res_o
                                                  forwarded)
   req_i      pair     any      any      any      must be idle any           any

A pair may be issued in every cycle in which the port is free: pairs in
``FMA_LATENCY`` consecutive cycles fill every slot, and their tails then take the port's
next ``FMA_LATENCY`` cycles. ``ws_busy_o`` is set while any slot holds a tail. The stage-1
select takes the tail when its slot is valid, without waiting for the kill of the cycle
(the kill then clears only the tail's valid bit), so that ``kill_i`` is not on the operand
path.

Kill, flush and mask clears
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every stage's valid bit and tag are one instance of the FPU's stage cell
(``wh_fpu_misc_stage``): an operation whose mask bit is killed, or any on a flush, is
dropped in the stage it is in, and ``cleared_i`` bits are removed as the operation moves
on. A station slot is killed the same way in every cycle it is held, and its mask loses
the cleared bits each cycle; a tail killed in the cycle it is due does not enter stage 1.
A tail's mask holds its head's bits (it is younger), so a kill of the head also removes
the tail, in the station or in the pipe. A tail that is killed alone leaves its head
unaffected.

Assertions
~~~~~~~~~~

``dv/assert/wh_fpu_fma_chk.sv``, bound into ``wh_fpu_fma`` (its header gives the bind
line with the internal nets): no ``req_i`` in a cycle a tail enters; ``tail_i`` only
with ``req_i``, with a mask that holds the head's bits; a tail entering stage 1 finds its
head's result on ``res_o``; each result comes ``FMA_LATENCY`` cycles after its operation
entered stage 1 (so at most one a cycle); no X on ``res_o.valid`` and ``ws_busy_o``, nor
on a valid result; no DZ, OF and UF only with NX, ``to_int`` clear; NaN results canonical
and binary32 results NaN-boxed; nothing left in the pipe, the result register or the
station in the cycle after a flush. The unit bench ``tb_fpu_fma`` binds this checker and
the stage cells' checker (``wh_fpu_misc_stage_chk``).

Verification of the FMA pipe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit bench ``dv/unit/fpu/tb_fpu_fma.sv`` (test plan, rows FP-01 to FP-03 and FP-08)
checks the pipe against the DPI-C reference: ``fpu_fma`` (directed corners in every mode
and format, random operations with kills, flushes, mask clears and resets) and
``fpu_fma_pairs`` (pairs through the waiting station). Both pass on this RTL (``make test
TESTS="fpu_fma fpu_fma_pairs"``). ``make lint`` lints the pipe alone
(``lint-verilator-wh_fpu_fma``, ``lint-slang-wh_fpu_fma``). Not run: any layout of the
pipe; formal proofs; no project test simulates the pipe's synthesized netlist.

.. include:: uarch_fpu_units.rst
