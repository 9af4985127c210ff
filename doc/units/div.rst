.. ===========================================================================
.. div.rst : divide and square-root unit
.. ===========================================================================

=====================================
Redondo-DSP Divide and Square Root
=====================================

.. sectnum::

Design
======

``rdn_divsqrt`` computes DIV, DIVU, REM, REMU and SQRT for the core. It runs
the radix-2 digit recurrence with a redundant residual that is described for
division in "ARCHITECT: Arbitrary-precision Hardware with Digit Elision for
Efficient Iterative Compute", section II-B (Online Arithmetic), part 3
(Division). Every operand bit is present at the start, so the online delay
and the digit-vector storage of that paper have no counterpart here. The
unit keeps the paper's normalized divisor range [1/2, 1) and its
signed-digit selection function.

The residual is held in carry-save form as a sum word and a carry word.
Each step doubles it, picks a digit in {-1, 0, 1} and adds the matching
multiple of the divisor (or the root term) with one row of full adders.
The digit is +1 when the doubled residual is 1/4 or more, -1 when it is
below -1/4, and 0 otherwise. It is taken from an estimate that adds the top
seven bits (four integer and three fraction bits) of the two words. The
estimate lies less than 1/4 below the true value, which the thresholds
tolerate for every divisor in [1/2, 1) and for every partial root above
1/4, so the residual stays inside its bound and no digit is ever wrong.

The digits are assembled by on-the-fly conversion into a quotient register
Q and its decrement QM, so the quotient needs no carry-propagate add. Two
steps are cascaded in every cycle (``rdn_divsqrt_step``, instantiated
twice), so 32 digits take sixteen cycles.

Square root shares the residual adder. Its subtrahend is 2S + 2^-j for a +1
digit and -(2S - 2^-j) for a -1 digit, where S is the partial root in Q and
QM and j the digit position. Both terms are bit patterns appended below Q
or QM, selected by a one-hot digit mask.

Pipeline
--------

The cycles of one operation are listed below, counted from the cycle in
which ``start`` is presented.

=====  ===========  ========================================================
Cycle  State        Work
=====  ===========  ========================================================
0      idle         sign removal and leading-zero count side by side,
                    magnitudes and count registered
1      ``NORM``     normalizing shift, recurrence registers loaded
2-17   ``STEP``     two radix-2 steps each, digits 1 to 32
18     ``FINISH``   residual added, negative residual corrected, right
                    shift by the normalization, sign applied
19     idle         ``done`` asserted with ``result`` and ``done_dest``
=====  ===========  ========================================================

Every operation takes exactly 20 cycles from start to result, counting the
start cycle, which is the limit of the instruction set. ``busy`` is low in
the ``done`` cycle, so the next operation can start there and the unit
delivers one result every 19 cycles.

Normalization
-------------

For a divide, the magnitude of b is shifted left by its leading-zero count
s, so the divisor lies in [1/2, 1). The magnitude of a is shifted left by
the same s into 64 bits. The upper half starts the residual, and the lower
half enters the residual one bit per step at its free low bit. After 32
steps the quotient is Q, or QM when the residual is negative. The remainder
is the residual (plus the divisor when negative) shifted right by s. The
signs of the quotient and remainder are applied last.

Both corrections are formed side by side in ``FINISH``, scaled and signed,
and the sign of the residual selects one of them at the end. The sign is
folded into the sums so that no incrementer follows the shift. The
on-the-fly registers keep QM equal to Q less one unit in the low word, so
the negated quotient -Q is the complement of QM and -QM is the complement
of QM plus one, which is formed from the register beside the residual
sum. A negated remainder r is taken as the complement of r - 1, where the
-1 is one more operand of the residual sum. The restoring operand, the
divisor less one for a negated remainder, is added during the steps into
``restore_reg``, so each correction is a sum of three words. Its low s bits are zero, so an
arithmetic right shift by s scales it exactly.

The leading zeros are counted on the operand itself rather than on its
magnitude, so that the count runs beside the negation in the start cycle.
The magnitudes wait in the dividend and divisor registers, and the shift
takes ``NORM``, because the negation, the count and the shift do not fit
one cycle in series. A negative operand is
counted in its one's complement, which has the leading zeros of the
magnitude, except when the magnitude is a power of two. The complement is
then a run of low ones (zero for -1), which is detected without a carry
chain, and the count is reduced by one. The upper dividend word is formed
as half the magnitude of a shifted right by 31 - s (the complement of s),
and the divisor is shifted by the raw count, which differs from s only for
a zero divisor or a square root. Each shifter then has its own amount.

For a square root, a is shifted left by an even amount 2k, the largest not
above its leading-zero count, so the radicand x lies in [1/4, 1). The
recurrence starts from S = 1 with residual x - 1. The 32 digits give
floor(sqrt(x) 2^32), which is shifted right by k.

Registers
---------

The datapath registers are listed below. They are loaded by ``start`` and
in ``NORM`` and are not reset. The control state, ``done``, ``done_dest`` and ``result`` are
reset.

======================  =====  ===============================================
Register                Width  Contents
======================  =====  ===============================================
``sum_reg``             36     residual sum word, 4 integer and 32 fraction
                               bits
``carry_reg``           36     residual carry word
``quotient_reg``        33     Q, 1 integer and 32 fraction bits
``quotient_minus_reg``  33     QM
``dividend_low_reg``    32     magnitude of a until ``NORM``, then dividend
                               bits not yet in the residual
``divisor_reg``         32     magnitude of b until ``NORM``, then normalized
                               divisor
``restore_reg``         36     divisor, less one for a negated remainder
``norm_shift_reg``      5      dividend shift s for ``NORM``
``count_value_reg``     5      divisor shift for ``NORM``
``state_reg``           2      ``IDLE``, ``NORM``, ``STEP``, ``FINISH``
``count_reg``           4      double step in ``STEP``
======================  =====  ===============================================

Ports
=====

The ports are listed below. The function codes are the ``RDN_DIV_*`` values
of ``rtl/include/rdn_defs.vh``.

=============  =====  ===  ====================================================
Port           Width  Dir  Description
=============  =====  ===  ====================================================
clk            1      in   core clock
rst_n          1      in   synchronous reset, active low
start          1      in   one-cycle pulse, operands valid
func           3      in   ``RDN_DIV_*`` function
dest           5      in   destination register, returned on ``done_dest``
a              32     in   dividend or radicand
b              32     in   divisor, not used by SQRT
kill           1      in   abandon the operation in flight
busy           1      out  an operation is in flight
done           1      out  one-cycle pulse, result valid
done_dest      5      out  ``dest`` of the finished operation
result         32     out  quotient, remainder or root
=============  =====  ===  ====================================================

Operands, ``func`` and ``dest`` are sampled only in the start cycle.
``result`` and ``done_dest`` hold their values until the next ``done``.

Protocol
========

``start`` is allowed only while ``busy`` is low, and ``busy`` rises in the
cycle after it. A start while busy is a protocol error that the checker
flags. The unit then drops the operation in flight and runs the new one.

``kill`` takes effect at once. ``busy`` is low in the next cycle and no
``done`` is given for the abandoned operation, even when ``kill`` comes in
its last busy cycle. A ``start`` in the same cycle as ``kill`` is dropped as
well. A ``kill`` while idle has no effect, and a ``kill`` in the ``done``
cycle leaves that result standing. Reset acts like ``kill``, and a start in
the first cycle after reset is taken.

Results
=======

The results are those of the instruction set specification, section Divide
and square root, including a zero divisor and 0x8000_0000 divided by -1.
The unit needs no special path for the latter, because the magnitudes give
a quotient of 2^31 and both operands are negative.

Only the quotient of a zero divisor is forced to all ones. The remainder
comes out of the recurrence unchanged, because a zero divisor leaves the
residual a plain shift of the dividend. A square root of zero is forced to
zero, because its radicand cannot be normalized. Function codes 5 to 7 are
never issued and run as SQRT.

Verification
============

The testbench ``tb_divsqrt`` compares every result and ``done_dest`` with a
model written from the instruction set definitions in 64-bit arithmetic. It
checks the latency of every operation against 20 cycles and fails above
it. The stimulus covers every pair of 24 edge operands under every
function, powers of two and their neighbours, negative divisors at and
beside every power of two, 400 perfect squares with
their neighbours, the unused function codes and 1,500 random operand pairs
per function drawn from mixed magnitude classes. It kills an operation in
each of its busy cycles and in its ``done`` cycle, and starts another in the
next cycle. It also resets the unit at each point of an operation and
starts in the first cycle after reset. A
local generator seeded by ``+seed=N`` (default 1) makes the same stimulus
in both simulators. The test passes in the two-state and four-state
simulators and from a random initial state.

The bound checker ``rdn_divsqrt_sva`` carries the assertions below.

==============================  ==============================================
Assertion                       Rule
==============================  ==============================================
``a_no_start_while_busy``       ``start`` only while ``busy`` is low
``a_start_sets_busy``           ``busy`` follows an accepted ``start``
``a_idle_stays_idle``           ``busy`` rises only after ``start``
``a_busy_until_done``           ``busy`` falls only with ``done`` or ``kill``
``a_kill_at_once``              no ``busy`` or ``done`` after ``kill``
``a_done_one_cycle``            ``done`` is one cycle long
``a_done_not_busy``             ``busy`` is low with ``done``
``a_done_after_start``          ``done`` comes 19 cycles after ``start``,
                                with that start's ``dest``
``a_done_in_time``              every start that is not killed gives
                                ``done`` 19 cycles later
``a_outputs_known``             outputs are never unknown out of reset
``a_divide_residual_bounded``   divide residual magnitude below the divisor
``a_estimate_in_range``         residual estimates from -5.25 to 3.875,
                                except for a zero divisor or radicand
==============================  ==============================================

Timing of the unit within the whole design is given in Redondo-DSP Synthesis, as measured by ``make synth``.

Limitations
===========

The latency is fixed, so small quotients and zero operands take the full
20 cycles. The square-root residual is checked only through its estimate
range and the end results, not against its exact bound. The integer bit of
Q and QM is not used by a divide and is left unchecked.
