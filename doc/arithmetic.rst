Arithmetic
==========

The floating-point primitives in ``rtl/fp`` are fixed-latency pipelines. Each
one accepts an operation in every cycle in which you assert ``valid_i`` and
asserts ``valid_o`` with the result a fixed number of cycles later. There is no
ready signal and no backpressure, so you must be able to take every result in
the cycle it appears. Results leave in the order the operations entered.

Only the valid pipeline is reset. Data registers load only in a stage that holds
a valid operation and are never reset, so a reset drops every operation in
flight and none of their results appear afterwards. An operation presented in
the first cycle after ``rst_ni`` rises is accepted normally.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Format
     - Sign
     - Exponent
     - Mantissa
     - Bias
     - Package type
   * - FP32
     - bit 31
     - bits 30 to 23
     - bits 22 to 0
     - 127
     - ``yr_fp_pkg::fp32_t``
   * - BF16
     - bit 15
     - bits 14 to 7
     - bits 6 to 0
     - 127
     - ``yr_fp_pkg::bf16_t``

BF16 is the upper half of FP32, so the two have the same exponent range.

Modules
-------

Every module has the ports ``clk_i``, ``rst_ni`` (active low, asynchronous),
``valid_i``, its operand inputs, ``valid_o`` and its result output. The latency
is the number of rising clock edges from the one that samples ``valid_i`` to the
one after which ``valid_o`` is asserted. Use the constants in ``yr_fp_pkg``
rather than the numbers below, because the depths can change.

.. list-table::
   :header-rows: 1

   * - Module
     - Operands
     - Result
     - Latency constant
     - Cycles
   * - ``yr_fp_bf16_mul``
     - ``a_i``, ``b_i`` (BF16)
     - ``product_o`` (FP32)
     - ``BF16_MUL_LAT``
     - 2
   * - ``yr_fp32_bf16_mul``
     - ``a_i`` (FP32), ``b_i`` (BF16)
     - ``product_o`` (FP32)
     - ``FP32_BF16_MUL_LAT``
     - 4
   * - ``yr_fp32_add``
     - ``a_i``, ``b_i`` (FP32)
     - ``sum_o`` (FP32)
     - ``FP32_ADD_LAT``
     - 4
   * - ``yr_fp32_mul``
     - ``a_i``, ``b_i`` (FP32)
     - ``product_o`` (FP32)
     - ``FP32_MUL_LAT``
     - 5
   * - ``yr_fp32_max``
     - ``a_i``, ``b_i`` (FP32)
     - ``max_o`` (FP32)
     - ``FP32_MAX_LAT``
     - 1
   * - ``yr_fp_exp2``
     - ``x_i`` (FP32)
     - ``result_o`` = 2^x (FP32)
     - ``EXP2_LAT``
     - 8
   * - ``yr_fp_recip``
     - ``x_i`` (FP32)
     - ``result_o`` = 1/x (FP32)
     - ``RECIP_LAT``
     - 10
   * - ``yr_fp32_to_bf16``
     - ``a_i`` (FP32)
     - ``result_o`` (BF16)
     - ``TO_BF16_LAT``
     - 1

Each pipeline stage holds about one 24-bit addition or one 12 by 12 bit
multiplication plus its multiplexers. The multipliers split their significands
into 12-bit slices and add the slice products in the following stage. Every
module was synthesized on its own for the ASAP7 slow corner with the 2.222 ns
clock and met it. None has been placed and routed on its own.

The adder aligns in its first stage. Both operands are shifted, each by its own
exponent difference, beside the magnitude compare, and the compare then keeps
the smaller one. The second stage holds only the 28-bit add or subtract, the
third normalizes and the fourth rounds. Both multipliers round in two stages of
their own. The first normalizes by one bit and decides the rounding, and the
second adds the rounding increment and packs. In the FP32 multiplier these are
the fourth and fifth stages, after the slice products and the two sums that
assemble the 48-bit product. In the FP32 by BF16 multiplier they are the third
and fourth.

Rounding
--------

The adder, the FP32 multiplier, the FP32 by BF16 multiplier and the BF16
conversion round to nearest, ties to even. The BF16 multiplier needs no
rounding, because the product of two 8-bit significands fits in the 24 bits of
an FP32 result. ``yr_fp32_max`` returns one of its operands.

``yr_fp_exp2`` and ``yr_fp_recip`` compute an approximation with about 27
correct fraction bits and round it to nearest. Their results are within 0.6 ulp
of the exact value and are correctly rounded in about 99% of cases.

Zeros, infinities, NaNs and subnormals
--------------------------------------

The modules do not support subnormal numbers. The following rules apply to
every module, and the C reference of the testbenches implements the same rules.

- A subnormal operand is treated as a zero of the same sign.
- A result whose exact value is below 2^-126 in magnitude is flushed to a zero
  with the sign of the result. The test is made on the exact value before
  rounding, so a product that would round up to 2^-126 also becomes zero.
- A result that rounds above the largest finite value becomes an infinity with
  the sign of the result, unless the module's ``SATURATE`` parameter is set
  (see below).
- Infinities follow IEEE 754. Both inf - inf and 0 times inf give a NaN.
- Any NaN operand gives the canonical quiet NaN, ``FP32_QNAN`` (``0x7FC00000``)
  or ``BF16_QNAN`` (``0x7FC0``). The sign and payload of an input NaN are not
  kept.
- An exact zero sum is +0, except that (-0) + (-0) is -0. A flushed sum keeps
  the sign of the operand with the larger magnitude.

The following rules belong to single modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Operand
     - Result
   * - ``yr_fp32_max``
     - either operand NaN
     - ``FP32_QNAN``
   * - ``yr_fp32_max``
     - +0 and -0, in either order
     - +0 (the result is -0 only when both operands are zeros of negative sign)
   * - ``yr_fp32_max``
     - a subnormal operand that is the maximum
     - that operand flushed to a signed zero
   * - ``yr_fp32_to_bf16``
     - a value that rounds above ``0x7F7F``
     - infinity of the same sign
   * - ``yr_fp_exp2``
     - x >= 128, including +inf
     - +inf
   * - ``yr_fp_exp2``
     - x < -126, including -inf
     - +0
   * - ``yr_fp_exp2``
     - x = -126
     - 2^-126 (``0x00800000``)
   * - ``yr_fp_exp2``
     - a zero or subnormal x
     - 1.0
   * - ``yr_fp_recip``
     - a zero or subnormal x
     - infinity with the sign of x
   * - ``yr_fp_recip``
     - an infinite x
     - zero with the sign of x
   * - ``yr_fp_recip``
     - \|x\| > 2^126
     - zero with the sign of x
   * - ``yr_fp_recip``
     - x a power of two, including \|x\| = 2^126
     - the exact reciprocal

Saturating forms
----------------

``yr_fp32_add``, ``yr_fp32_mul`` and ``yr_fp_bf16_mul`` have a parameter
``SATURATE``, which is 0 by default. When it is 1, a result of finite operands
that would become an infinity becomes the largest finite value of its sign
(``0x7F7FFFFF`` or ``0xFF7FFFFF``) instead. Infinity and NaN operands give the
same results as without the parameter, and nothing else changes.

The QK array sets ``SATURATE`` in its BF16 multipliers, in every adder of its
adder trees and in both multipliers of the scaling (the scale times log2(e),
and the sum times that factor). Its scores are therefore finite for finite
inputs, as the Interface specification requires. The softmax and the PV array
use the IEEE forms, so the sum of P times V can overflow to infinity. The unit
testbenches of the three modules run them without the parameter. The saturating
forms are tested in the datapath testbench.

exp2
----

``yr_fp_exp2`` converts x to fixed point with 8 integer and 32 fraction bits and
splits it into the integer part n = floor(x) and the fraction f = x - n. The
integer part becomes the exponent of the result, and 2^f lies in [1, 2). Bits of
x below 2^-32 are dropped, which happens only for \|x\| < 2^-9 and changes the
result by less than 2^-32 of its value.

The fraction is split into its top 6 bits f1, the next 6 bits f2 and the
remaining 20 bits f3, so that

   2^f = 2^f1 * (1 + (2^f2 - 1)) * (1 + (2^f3 - 1)).

Two tables of 64 entries give 2^f1 with 30 fraction bits and 2^f2 - 1 with 30
fraction bits. Because f3 is below 2^-12, the series ln(2) f3 + (ln(2) f3)^2 / 2
gives 2^f3 - 1 with a truncation error below 2^-40. The two products are formed in 12-bit
and 10-bit slices. The linear term ln(2) f3 is registered as two slice products, by the upper
and the lower 12 bits of ln(2), and the stage after adds them up with the square term. The result is rounded to 23 fraction bits, and a carry to 2.0
adds one to the exponent.

Reciprocal
----------

``yr_fp_recip`` writes x as 1.m times 2^(E - 127) and computes y = 1/d for
d = 1.m in [1, 2). A table of 128 entries, indexed by the top 7 bits of m, gives
a seed y0 with 10 fraction bits. Each seed is 2/(a + b) for its interval [a, b),
rounded to 10 fraction bits, which limits the relative error of the seed to 2^-7.9. Two Newton-Raphson steps
follow, with no divider.

- y1 = y0 (2 - d y0), kept with 20 fraction bits, with an error near 2^-15.8
- y2 = y1 + y1 (1 - d y1), kept with 36 fraction bits, with an error near 2^-30

Newton-Raphson approaches 1/d from below, and the truncations in the pipeline
only lower the estimate, so 1 - d y1 is never negative. The result is 2 y2,
rounded to 23 fraction bits, with the biased exponent 253 - E. When m is zero
the mantissa is forced to zero and the exponent is 254 - E, so powers of two
have exact reciprocals.

The tables of both modules are written by ``rtl/fp/gen_fp_tables.py``. Run it
from the repository root after you change the script, and commit the tables it
writes.

Verification
------------

Each module has a unit testbench in ``dv/unit``, run by ``make test-<unit>``.
All eight share a harness (``dv/unit/fp_common``) that checks every result
against a C reference through DPI-C. The reference uses C ``float`` and
``double`` arithmetic and the C library with the rules above, and shares no code
with the RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Check
   * - ``fp32_add``
     - ``yr_fp32_add``
     - bit exact
   * - ``fp32_mul``
     - ``yr_fp32_mul``
     - bit exact
   * - ``fp_bf16_mul``
     - ``yr_fp_bf16_mul``
     - bit exact
   * - ``fp32_bf16_mul``
     - ``yr_fp32_bf16_mul``
     - bit exact
   * - ``fp32_max``
     - ``yr_fp32_max``
     - bit exact
   * - ``fp32_to_bf16``
     - ``yr_fp32_to_bf16``
     - bit exact
   * - ``fp_exp2``
     - ``yr_fp_exp2``
     - within 0.6 ulp, special results bit exact
   * - ``fp_recip``
     - ``yr_fp_recip``
     - within 0.6 ulp, special results bit exact

Each test first sends every pair of edge operands (every edge operand alone for
the single-operand modules). The edge operands are zeros of both signs,
subnormals, the smallest and largest normals, infinities, quiet and signaling
NaNs, values next to 1.0, and products that would round up to 2^-126. The exp2
and reciprocal tests add the range limits of their functions. Random operands
follow (20,000, or 100,000 for exp2 and the reciprocal), with exponents chosen
to produce cancellation, rounding ties, underflow and overflow. Operations are
sent back to back with random idle cycles, the measured latency is checked
against the package constant, and a reset is applied with operations in flight.

The error of exp2 and the reciprocal is measured as \|result - exact\| / ulp,
where the exact value comes from ``exp2()`` or ``1.0 / x`` in double precision
and the ulp is 2^(floor(log2 \|exact\|) - 23). The softmax range is
x in [-150, 0] for exp2 and x in [1, 65536] for the reciprocal. The figures
below are the largest over every run of the target, which runs the event
simulator in four states with seed 1, the event simulator from a random start
with seeds 1 to 3, and Verilator with seeds 1 to 3.

.. list-table::
   :header-rows: 1

   * - Test
     - Max error in the softmax range
     - Max error over all inputs
     - Correctly rounded
   * - ``make test-fp_exp2``
     - 0.520 ulp
     - 0.520 ulp
     - 99.6%
   * - ``make test-fp_recip``
     - 0.507 ulp
     - 0.507 ulp
     - 99.0%
