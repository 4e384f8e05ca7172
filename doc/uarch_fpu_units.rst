Divide and square root
----------------------

``wh_fpu_divsqrt`` (P7) computes FDIV and FSQRT in binary32 and binary64, correctly
rounded in all five rounding modes, with one operation in flight. It is a unit of its own
beside the FMA pipes, so a long division never blocks an FMA operation.

Algorithm
~~~~~~~~~

Division and square root share one digit recurrence, radix-2 SRT with the digit set
{-1, 0, 1} and a partial remainder held in carry-save form (sum and carry, 62 bits: 58
fraction bits and four integer bits), after *Digital Arithmetic* by Ercegovac and Lang,
chapters "Division by digit recurrence" and "Square root by digit recurrence". Four
steps (``wh_fpu_divsqrt_step``) are chained in one cycle, so each cycle retires four
digits: a radix-16 iteration built from overlapped radix-2 steps. Per step:

* the digit is selected from a 5-bit estimate of 2w, the top bits of the doubled sum and
  carry added in a 5-bit adder (one fraction bit): q = 1 for an estimate of 0 or more,
  q = 0 for -1/2, q = -1 below. This selection needs no divisor or root bits because the
  divisor is normalized into [1/2, 1) and the root stays in [1/2, 1];
* the addend is -q*d for division and -q*(2Q + q*2^-(j+1)) for the square root. The
  square-root addend is a concatenation: 2Q with the digit-position bit set (q = 1,
  inverted) or 2QM with the two bits below it set (q = -1), where Q and QM = Q - 2^-j are
  the root's on-the-fly forms and a one-hot register marks the digit position;
* a 3:2 carry-save adder forms the new remainder; the +1 of an inverted addend enters at
  the carry's free least significant bit;
* Q and QM take the new digit by setting one bit (on-the-fly conversion): no carry.

No adder wider than the 5-bit estimate is in the loop.

Operands: a significand X or D in [1, 2) (subnormals normalized first). Division starts
with w0 = X/4 and d = D/2, so the quotient digits give X/(2D) in (1/4, 1). The square root
scales the operand by an even power of two into x in [1/4, 1) (M/4 for an even exponent,
M/2 for an odd one), starts with Q = 1 and w0 = x - 1, the -1 held as the initial carry so
that no adder is needed, and the result exponent is the operand's exponent halved
(rounded down).

Digits: binary32 needs 24 significand bits, a guard bit and one more digit for a quotient
below 1/2: 26 digits, rounded up to 28 (7 cycles). Binary64 needs 53 + 2: 55 digits,
rounded up to 56 (14 cycles). The sticky
bit comes from the final remainder: a negative remainder means that the last digit is one
too large, so the result is QM and the remainder that decides the sticky bit is w + d
(division) or w + 2QM + 2^-n (square root). The remainder's sign needs one carry-propagate
adder (REM state, outside the loop); its zero tests use the carry-free identity
a + b = 0 (mod 2^n) exactly when a XOR b = (a OR b) << 1, on the sum and carry and on
their 3:2 compression with the correction. The remainder never equals +d (it is below d
from the start and can only reach d from d), so no upward correction exists; it can equal
-d, which the corrected-remainder test handles (an exact quotient).

The algorithm was modelled in exact integer arithmetic before the RTL (carry-save
estimate, both operations), which showed that the square root needs four integer bits in
the remainder (the magnitude of 2w reaches 4) where division needs three; the remainder has four for both.

Sequence and latency
~~~~~~~~~~~~~~~~~~~~

======== ==================================================================================
State    Work
======== ==================================================================================
IDLE     ``ready_o`` high. A request is taken: both operands decoded (NaN-boxing, class;
         ``wh_fpu_misc_class``) and the leading zeros of their significands counted
PRE      Significands normalized (shift by the count), exponents formed (a subnormal's is
         the smallest normal exponent less its shift), result exponent; initial remainder,
         divisor and root. Special operands end here (to ROUND); a divisor whose
         significand is 1.0 gives the quotient X/2 with a zero remainder (to REM)
ITER     Four recurrence steps a cycle; 7 cycles (binary32) or 14 (binary64)
REM      Remainder sign (62-bit adder) and zero tests; Q or QM chosen, sticky bit
NORM     Quotient below 1/2 shifted up by one (exponent less one); biased exponent; for
         a biased exponent below 1, the denormalization shift 1 - exponent (clamped to 63)
DENORM   Right shift with the shifted-out bits ORed into the sticky bit; guard, sticky and
         least significant bit of the format; rounding decision; tininess
ROUND    Increment added to the exponent and fraction fields together (a carry out of the
         fraction raises the exponent, a subnormal that rounds up becomes normal);
         overflow; special results; packing and flags. ``wake_o`` in this cycle
======== ==================================================================================

A request in cycle t has its result on ``res_o`` in cycle t + L:

=================================== ========================
Operation                           L (cycles)
=================================== ========================
binary32 division or square root    13
binary64 division or square root    20
division by a power of two          6
special operands                    3
=================================== ========================

``ready_o`` is high again in the cycle the result is on ``res_o``, so the next operation
can be taken then: one operation every L cycles. The unit bench prints the measured
latencies per operation, format and operand kind (test ``fpu_divsqrt``).

Early outs: NaN operands (canonical NaN; NV for a signalling NaN), 0/0 and inf/inf (NV),
x/0 with x finite and non-zero (infinity, DZ), inf/x and x/0 for the other cases
(infinity), 0/x and x/inf (zero), square root of a negative non-zero value or -inf (NV),
of +inf, of +0 and -0 (the operand). Division by a power of two skips the recurrence; the
denormalization and rounding of a subnormal quotient still run.

Stage budget
~~~~~~~~~~~~

The ITER cycle is four chained steps: per step the 5-bit estimate adder, the digit
decode, the addend select across 62 bits and one full-adder level. ``make synth
SYN_TOPS=wh_fpu_divsqrt SYN_FLOW_ARGS=SYN_FLIST=rtl/fpu/wh_fpu.f`` (figures in the
synthesis notes) gives its worst register-to-register path, from the remainder's sum
register through the four steps to the root register, 39 logic levels with about 0.62 ns
of slack at the slow corner (three steps a cycle gave about 1.06 ns, for 15 and 25
cycles). PRE
(normalizing shifts, 13-bit exponent arithmetic), REM (one 62-bit adder and the zero
trees), DENORM (58-bit shifter, sticky trees, two rounding decisions) and ROUND (63-bit
incrementer, muxes) are each kept to one cycle of their own outside the loop.

Handshakes, kill and flush
~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``req_i.valid`` only while ``ready_o`` is high (asserted by the unit's checker). A
  request whose mask bit is killed in its own cycle is not taken.
* A kill of the operation's mask bit or a flush, in any state, returns the unit to IDLE:
  ``ready_o`` is high the next cycle and neither ``wake_o`` nor a result follows. A kill
  in the ROUND cycle drops ``wake_o`` and the result.
* ``cleared_i`` bits are removed from the held mask every cycle; ``wake_tag_o`` and the
  result's tag carry the mask as updated.
* ``wake_o`` with ``wake_tag_o`` is high exactly one cycle before ``res_o.valid``, as the
  integer divider's wakeup. A kill or flush in the cycle ``res_o`` is valid is the
  consumer's to apply (the result register is already written).

Flags
~~~~~

NV: a signalling NaN operand, 0/0, inf/inf, the square root of a value below zero
(-0 excluded). DZ: a finite non-zero value divided by zero, alone. OF: the rounded result
exceeds the largest finite value (biased exponent 255 or 2047 before or after rounding);
the result is infinity in RNE and RMM, the largest finite value in RTZ, and by sign in RDN
and RUP; NX with it. UF: the result is tiny after rounding (below the smallest normal
when rounded with an unbounded exponent, as RISC-V specifies) and inexact. For these
operations tininess after rounding is the same as before it: an inexact quotient of two
p-bit significands never rounds up to the next power of two (2 - X/D = (2D - X)/D for
X >= D and 2 - 2X/D = 2(D - X)/D for X < D are both above 2^(1-p), the distance of the
largest significand from 2, unless D = 1 and the quotient is exact), and a square root is
never tiny; so every result with a
biased exponent below 1 is tiny. (An exhaustive check of this over all significand pairs
of 4 to 7 bits was run by hand while designing; the conversion unit, whose binary64 to
binary32 rounding can carry, rounds a second time for tininess.) NX: the result
is inexact. Every NaN result is the canonical NaN; binary32 results are NaN-boxed.

Non-arithmetic operations
-------------------------

``wh_fpu_misc`` (P6; FMV.W.X and FMV.D.X from P7) executes FSGNJ, FSGNJN, FSGNJX, FMIN,
FMAX, FEQ, FLT, FLE, FCLASS, FMV.X.W, FMV.X.D, FMV.W.X and FMV.D.X in two pipeline stages,
one operation a cycle (``MISC_LATENCY`` = 2 in ``wh_fpu_pkg``: a request in cycle t has its
result in t + 2).

M1 decodes both operands with ``wh_fpu_misc_class`` (a binary32 operand that is not
NaN-boxed reads as the canonical NaN; both formats are brought to the binary64 field
layout) and compares their magnitudes (exponent and fraction fields as one 63-bit
unsigned value: one compare for both formats). M2 selects the result:

* Sign injection: every bit of the decoded a but its sign, which is b's sign, its
  inverse, or the XOR of both signs. A non-boxed binary32 operand injects into or from the
  canonical NaN. Results are NaN-boxed.
* FMIN and FMAX (F 2.2: IEEE 754-2019 minimumNumber and maximumNumber): -0 is ordered
  below +0; one NaN operand gives the other operand; two NaNs give the canonical NaN; NV
  for a signalling NaN operand.
* FEQ is quiet: NV only for a signalling NaN. FLT and FLE signal: NV for any NaN. A NaN
  operand gives 0. +0 and -0 are equal.
* FCLASS: the 10-bit one-hot mask of the RISC-V F chapter (bit 0 -inf ... bit 7 +inf,
  bit 8 signalling NaN, bit 9 quiet NaN) in the integer result.
* FMV.X.W: the raw lower 32 bits, sign-extended (no NaN-boxing check); FMV.X.D: the raw
  64 bits. FMV.W.X: the lower 32 bits of the integer operand, NaN-boxed; FMV.D.X: the
  64 bits. No flags.

Handshakes: none; the unit takes an operation in every cycle and has no back-pressure.
Kill, flush and mask clears act in M1 and on the way into the result register (see
`Common cells and pipeline handling`_). Flags: only NV, as listed above.

Stage budget: M1 holds the operand decode and the 63-bit magnitude compare after the
input delay, M2 the result multiplexers. ``make synth SYN_TOPS=wh_fpu_misc`` gives the
worst path into M1 (the compare) with about 1.16 ns of slack at the slow corner. One stage
would fit the logic but not with margin after the 30 % input delay of a unit alone.

Conversions
-----------

``wh_fpu_cvt`` (P6 for FP to integer, P7 for FP to FP and integer to FP) executes
FCVT.S.D, FCVT.D.S, FCVT.{W,WU,L,LU}.{S,D} and FCVT.{S,D}.{W,WU,L,LU} in two pipeline
stages, one operation a cycle (``CVT_LATENCY`` = 2: a request in cycle t has its result in
t + 2).

C1, decode
   The FP operand is decoded (its format is the other one for FCVT.S.D and FCVT.D.S) into
   a 64-bit left-aligned significand M (hidden bit at bit 63) and an unbiased exponent E
   (a subnormal's is the smallest normal exponent). An integer operand is extended (W
   sign-extended, WU zero-extended from bit 31) and its magnitude formed; its leading
   zeros are counted on the extended value, or on its inverse when it is negative, in
   parallel with the negation: the count is then that of the magnitude, or one more when
   the magnitude is a power of two (the shift in C2 then carries that bit out; the fraction
   and rounding bits below it are zero, so only the exponent takes the carry). The range
   checks of FP to integer and the shift amounts are formed from E.
C2, shift and round
   Integer to FP and binary32 to binary64 normalize left (shift by the count); FP to
   integer shifts right by 63 - E and binary64 to binary32 by the denormalization amount
   of a tiny result, both in a 128-bit shifter whose low half gives the guard bit and the
   sticky OR (the shift is clamped to 65, beyond which only sticky bits remain). The
   rounded part (the integer, or the exponent and fraction fields) and its least
   significant, guard and sticky bits feed the rounding decision and one 64-bit
   incrementer: FP results add the increment to the exponent and fraction
   fields together; a negative integer result is formed as ~I + !increment, which is
   -(I + increment), so that no second adder negates after rounding. Saturation,
   overflow and special results are selected.

FP to integer (the RISC-V F chapter's table of conversion results): a NaN gives the
largest value of the format (2^31 - 1, 2^32 - 1, 2^63 - 1, 2^64 - 1) with NV; a value whose
rounded result is above the format's range gives its largest value, below it the
smallest (-2^31, 0, -2^63, 0), with NV; infinities saturate the same way. NX for an inexact
result that is in range; never NV and NX together. A negative value that rounds to zero is
in range for WU and LU (result 0, NX). An out-of-range result is known from E before
rounding except where rounding carries across the limit: W and WU from all ones below
2^31 or 2^32, and any increment of a negative value for WU and LU; a 53-bit significand
cannot round across 2^63 or 2^64. W and WU results are sign-extended from bit 31 to 64
bits (WU too, as RISC-V specifies).

FP to FP: binary32 to binary64 is exact (subnormals normalized); binary64 to binary32
rounds, denormalizes a tiny result before rounding, overflows to infinity or the largest
finite value by rounding mode and sign (OF, NX), and raises UF for a tiny inexact result
(tininess after rounding, found from the rounding of the unshifted significand at the
binary32 position). NaN results are canonical, NV for a signalling NaN. Integer to FP
rounds (NX); zero gives +0.

Handshakes: none; one operation a cycle, no back-pressure; kill, flush and mask clears
act in C1 and on the way into the result register.

Stage budget: ``make synth SYN_TOPS=wh_fpu_cvt`` gives about 0.75 ns of slack into C1 (the
magnitude negation, leading-zero count and range checks after the 30 % input delay of a
unit alone) and about 1.33 ns in C2 (shifter, sticky trees, rounding decision,
incrementer, result selection; 22 logic levels) at the slow corner. With the shift and the
rounding in two stages of their own (a latency of 3) each had about 1.6 ns of slack.

Common cells and pipeline handling
----------------------------------

``wh_fpu_misc_class`` (operand decode), ``wh_fpu_misc_lzc`` (leading-zero count, a binary
tree), ``wh_fpu_misc_round`` (rounding decision from sign, least significant, guard and
sticky bits for the five modes), ``wh_fpu_misc_stage`` (valid bit and tag of one
pipeline stage) and ``wh_fpu_misc_result`` (the ``res_o`` register: a stage cell for the
valid bit and tag, data, flags and ``to_int`` enabled by it) serve the three units. In every stage of ``wh_fpu_misc`` and
``wh_fpu_cvt`` an operation whose mask bit is killed, or any operation on a flush, is
dropped in the stage it is in, and ``cleared_i`` bits are removed from every held mask;
``res_o`` is a register whose tag carries the mask as updated up to it. Valid bits and the
divider's state are reset; datapath registers are enabled by the stage's valid bit or the
divider's state and are not reset.

Assertions (``dv/assert``, bound by the unit benches): ``wh_fpu_misc_stage_chk`` on every
stage (an operation that enters and is not killed arrives, a killed one does not, the tag
loses its cleared bits); ``wh_fpu_divsqrt_chk`` (requests only while ready, one operation
in flight, a kill or flush frees the unit the next cycle without a result, wakeup one cycle
before each result with its tag, canonical NaNs, NaN-boxing, flag combinations);
``wh_fpu_misc_chk`` and ``wh_fpu_cvt_chk`` (flags each operation may raise, integer result
forms, sign extension of W, WU and FMV.X.W results, NaN-boxing, canonical NaNs).

What was run for these units: the unit benches ``fpu_misc``, ``fpu_cvt`` and
``fpu_divsqrt`` (``dv/unit/fpu``, written from the specification with the host's IEEE
arithmetic as the reference through DPI-C) pass with these checkers bound (``make test
TESTS="fpu_misc fpu_cvt fpu_divsqrt"``); ``make lint`` lints each unit alone (Verilator
``-Wall`` and slang); the elaboration checks of ``syn/elab.ys`` (latches, loops, undriven
and multiply driven nets) were run on each unit alone by hand (Yosys with
``read_slang``), since ``make elab`` reads ``wh_core`` only; ``make synth`` as in the
synthesis notes. Not run: layout, gate-level simulation, formal proofs, coverage of these
units, and any test of them inside ``wh_core`` (they are not integrated).
