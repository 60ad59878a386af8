Arithmetic
==========

Samarkand-PAE multiplies BF16 operands, accumulates in IEEE binary32 (FP32)
and approximates exp2, log2 and the reciprocal in fixed point. Every result is
defined here bit for bit, so a model written from this text matches the RTL
exactly. Pipeline latency never changes a result, because the order of every
operation is fixed below.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Format
     - Sign, exponent, fraction bits
     - Exponent bias
     - Used for
   * - FP32
     - 1, 8, 23
     - 127
     - scores, running maximum ``m``, sum ``l``, accumulators ``O``
   * - BF16
     - 1, 8, 7
     - 127
     - Q, K, V and output rows
   * - P16
     - FP32 encoding whose low 8 fraction bits are zero
     - 127
     - softmax weights ``p`` (16 significant bits with the hidden bit)
   * - FP8 E4M3
     - 1, 4, 3
     - 7
     - FP8 pages (OCP variant: no infinities, NaN is 0x7F or 0xFF,
       largest finite magnitude 448, subnormals down to 2^-9)

FP32 rules
----------

Every FP32 operation in the engine follows these rules, and BF16 and P16
operands follow them as the FP32 values they encode.

* An operand whose exponent field is 0 is read as zero of the same sign, so
  subnormal inputs count as zeros.
* The exact result is rounded to 24 significant bits, to nearest with ties to
  even, as if the exponent range were unbounded. A rounded magnitude below
  2^-126 then becomes zero with the sign of the result, and a rounded magnitude
  of 2^128 or more becomes infinity. Note that underflow is judged after
  rounding, so a result that rounds up to 2^-126 is kept.
* Every NaN result is 0x7FC00000. A NaN operand gives a NaN, and so do
  ``inf - inf`` and ``0 x inf``. Infinities otherwise follow IEEE 754.
* An exact zero sum of two operands with opposite signs is +0, so
  ``x + (-x) = +0``. The sum of two zeros of the same sign keeps that sign.
  A product takes the exclusive OR of the operand signs.

Operations
----------

.. list-table::
   :header-rows: 1

   * - Operation
     - Cell
     - Result
   * - ``add(a, b)``
     - ``sk_fp32_add``
     - ``a + b`` under the FP32 rules. Subtraction ``a - b`` is ``add(a, b)``
       with the sign bit of ``b`` inverted.
   * - ``mul(a, b)``
     - ``sk_fp32_mul``
     - ``a x b`` under the FP32 rules.
   * - ``max(a, b)``
     - ``sk_fp32_max``
     - The larger operand, with -0 ordered below +0. A subnormal operand is
       returned as zero of its sign. If either operand is NaN the result is
       0x7FC00000.
   * - ``bf16_mul(a, b)``
     - ``sk_bf16_mul``
     - Product of two BF16 values as FP32. It is exact apart from flush and
       overflow.
   * - ``p16_mul(p, v)``
     - ``sk_bf16_mul #(A_WIDTH(32))``
     - Product of a P16 value ``p``, held as FP32, and a BF16 value ``v``,
       exact apart from flush and overflow. The low 8 fraction bits of ``p``
       are ignored for numbers, but a NaN is recognized from all 23 fraction
       bits.
   * - ``bf16_rne(x)``
     - ``sk_bf16_round``
     - FP32 to BF16, nearest even on the 24-bit significand. A carry out of
       exponent 254 gives infinity, NaN gives 0x7FC0 and a subnormal input
       gives zero of its sign. Because subnormal inputs are read as zero, no
       result can fall into the BF16 subnormal range.
   * - ``p16(x)``
     - ``sk_bf16_round #(OUT_WIDTH(32))``
     - FP32 to P16, nearest even to 16 significant bits, with the same rules
       as ``bf16_rne``. NaN gives 0x7FC00000.
   * - ``treeN(x0 .. xN-1)``
     - ``sk_fp32_add_tree``
     - Balanced binary tree of ``add`` in lane order, described below.
   * - ``exp2(x)``, ``log2(l)``, ``recip(l)``
     - ``sk_exp2``, ``sk_log2``, ``sk_recip``
     - Fixed-point approximations, described below.
   * - ``e4m3_to_bf16(c)``
     - ``sk_fp8_to_bf16``
     - FP8 code to BF16, described below.
   * - ``e4m3_quant(v, k)``
     - ``sk_fp8_quant``
     - BF16 value and FP32 inverse scale to an FP8 code, described below.

Adder trees
~~~~~~~~~~~

An N-input tree (N a power of two) adds lane ``2i`` and lane ``2i+1`` at the
first level, with lane ``2i`` as the first operand. Each later level adds
neighbouring pairs of the level before in the same way, so four lanes give
``add(add(x0, x1), add(x2, x3))``. Addition under the FP32 rules is
commutative, so only the pairing matters.

exp2
----

``exp2(x)`` approximates 2^x. The engine calls it only with ``x <= 0`` or
minus infinity, but every input has a defined result.

.. list-table::
   :header-rows: 1

   * - Input
     - Result
   * - NaN
     - 0x7FC00000
   * - +infinity, or finite ``x >= 128``
     - +infinity
   * - -infinity, or finite ``x <= -128``
     - +0
   * - zero or subnormal, either sign
     - 1.0, by the steps below
   * - any other ``x``
     - the steps below

Let ``e`` be the exponent field and ``f`` the fraction field of ``x``. The
steps use integer arithmetic, and ``floor`` rounds toward minus infinity.

#. Significand ``M = 2^23 + f``, or ``M = 0`` when ``e = 0``.
#. Fixed-point argument. ``A = floor(M * 2^(e - 127))`` is ``|x|`` with 23
   fraction bits, truncated. ``X = A`` for a positive ``x`` and ``X = -A``
   for a negative one, a 31-bit two's complement value.
#. Split. ``n = floor(X / 2^23)`` is the integer part (-128 to 127),
   ``F = X - n * 2^23`` the fraction, ``j = floor(F / 2^16)`` the table
   index (0 to 127) and ``r = F mod 2^16`` the remainder.
#. Polynomial. ``s = SLOPE[j] + floor(CURVE[j] * floor(r / 2^5) / 2^10)``,
   ``q = floor(r * s / 2^19)`` and ``y = BASE[j] + q``. The mantissa ``y``
   carries 26 fraction bits and lies in ``[2^26, 2^27 - 16]`` for every
   ``F``.
#. Rounding. ``g`` is ``y / 8`` rounded to nearest, ties to even. It stays
   below 2^24, so rounding never changes ``n``.
#. Packing. With ``b = n + 127`` (at most 254), ``b <= 0`` gives +0, and
   otherwise the result has sign 0, exponent field ``b`` and fraction field
   ``g - 2^23``.

The tables have 128 entries. Each value is the exact real number rounded to
the nearest integer.

.. list-table::
   :header-rows: 1

   * - Table
     - Entry ``j``
     - Width
   * - ``BASE``
     - ``2^(j/128) * 2^26``
     - 27 bits
   * - ``SLOPE``
     - ``2^(j/128) * ln 2 * 2^22``
     - 23 bits
   * - ``CURVE``
     - ``2^(j/128) * (ln 2)^2 / 2 * 2^14``
     - 13 bits

``y / 2^26`` is thus ``2^(j/128)`` times the degree-2 Taylor polynomial of
``2^t`` at ``t = r / 2^23``. An integer ``x`` from -126 to 127 gives exactly
``2^x``, and ``exp2(0) = 1.0``, so the row maximum always gets the weight
1.0. Where 2^x lies in the normal range, the relative error is at most 2^-20.

log2
----

``log2(l)`` approximates the base-2 logarithm for ``l >= 1``.

.. list-table::
   :header-rows: 1

   * - Input
     - Result
   * - NaN, or any negative number including -infinity
     - 0x7FC00000
   * - zero or subnormal, either sign
     - -infinity
   * - ``0 < l < 1``
     - 0x7FC00000 (outside the supported range)
   * - +infinity
     - +infinity
   * - finite ``l >= 1``
     - the steps below

#. ``E = e - 127`` (0 to 127), ``j = floor(f / 2^16)`` and
   ``d = f mod 2^16``.
#. Polynomial. ``s = SLOPE[j] - floor(CURVE[j] * floor(d / 2^4) / 2^11)``,
   ``w = floor(s * d / 2^14)`` and ``z = OFFSET[j] + w``. The value ``z``
   carries 30 fraction bits and lies in ``[0, 2^30)`` for every ``f``.
#. Fixed-point result. ``Z = E * 2^30 + z``, 37 bits.
#. Conversion. ``Z = 0`` gives +0. Otherwise ``Z * 2^-30`` is rounded to an
   FP32 number, nearest even, by the FP32 rules. No overflow or underflow is
   possible.

The tables have 128 entries. With ``h = 1/128`` and
``y_k = log2(1 + j*h + k*h/2)`` for ``k = 0, 1, 2``, the three values of
entry ``j`` are the quadratic through the start, middle and end of the
segment, each rounded to the nearest integer.

.. list-table::
   :header-rows: 1

   * - Table
     - Entry ``j``
     - Width
   * - ``OFFSET``
     - ``y_0 * 2^30``
     - 30 bits
   * - ``SLOPE``
     - ``(4*y_1 - 3*y_0 - y_2) / h * 2^21``
     - 22 bits
   * - ``CURVE``
     - ``2 * (2*y_1 - y_0 - y_2) / h^2 * 2^13``
     - 13 bits

``log2(1.0)`` is exactly +0. Before the final rounding, ``Z * 2^-30`` is
within 2^-25 of ``log2(l)`` for every ``l >= 1``. The FP32 result is therefore
within 2^-22 of ``log2(l)`` for ``l < 16``. For larger ``l`` half an ulp of the
result is already 2^-22 or more, and the result stays within 2^-25 plus half
an ulp.

Reciprocal
----------

``recip(l)`` approximates ``1/l`` by a table seed and two Newton-Raphson steps
in fixed point. The engine calls it with ``l >= 1``, but every input has a
defined result.

.. list-table::
   :header-rows: 1

   * - Input
     - Result
   * - NaN
     - 0x7FC00000
   * - infinity
     - zero of the same sign
   * - zero or subnormal
     - infinity of the same sign
   * - fraction field 0 (a power of two)
     - exactly ``1/l``: same sign, exponent field ``254 - e``, or zero of
       the same sign when ``254 - e <= 0``
   * - any other normal ``l``
     - the steps below

#. ``M = 2^23 + f`` and ``j = floor(f / 2^16)``. The seed
   ``SEED[j] = floor(2^17 / (129 + j))`` is 10 bits wide and never exceeds
   ``1/m`` for the significand ``m`` of the segment.
#. First step. ``p0 = M * SEED[j]``, ``e0 = floor((2^33 - 1 - p0) / 2^13)``
   and ``y1 = SEED[j] * 2^6 + floor(SEED[j] * e0 / 2^14)``. The error term
   ``e0`` is below 2^14 and ``y1`` fits 16 bits.
#. Second step. ``p1 = M * y1``, ``e1 = floor((2^39 - 1 - p1) / 2^9)`` and
   ``y2 = y1 * 2^12 + floor(y1 * e1 / 2^18)``. The error term ``e1`` is
   below 2^17 and ``2^27 <= y2 < 2^28``.
#. Rounding. ``g`` is ``y2 / 16`` rounded to nearest, ties to even. Because
   ``y2`` stays below ``2^28 - 8``, ``g`` stays below 2^24.
#. Packing. With ``b = 253 - e``, ``b <= 0`` gives zero of the input sign,
   and otherwise the result has the input sign, exponent field ``b`` and
   fraction field ``g - 2^23``.

``y2 / 2^28`` approximates ``1/m`` from below. The relative error of the
result is at most 2^-22.

FP8 E4M3
--------

``e4m3_to_bf16(c)`` gives the exact value of the code as BF16. The codes 0x7F
and 0xFF give 0x7FC0, E4M3 subnormals become BF16 normals, and 0x80 gives
-0 (0x8000).

``e4m3_quant(v, k)`` quantizes a BF16 value ``v`` with the FP32 inverse scale
``k`` in two roundings:

#. ``y = mul(fp32(v), k)``, where ``fp32(v)`` appends 16 zero bits to the
   BF16 encoding. The FP32 rules apply in full.
#. A NaN ``y`` gives 0x7F and an infinite ``y`` gives 448 with its sign
   (0x7E or 0xFE). Otherwise ``y`` is rounded to the nearest E4M3 value,
   subnormals included, and a tie goes to the code with an even last bit. A
   magnitude above 448 saturates to 448. The sign is kept, zeros included,
   so a negative ``y`` that rounds to zero gives 0x80.

Attention datapath
------------------

The units apply the operations above in this order for each query row. Here
``D`` is the head dimension, ``c`` the FP32 score factor of the job and
``v_scale`` its FP32 V factor, both as the job configuration supplies them.

Score
~~~~~

For each token, the 32 products ``bf16_mul(q[d], k[d])`` of one 32-dimension
slice are summed by ``tree32`` with dimension ``32*i + t`` in lane ``t``.
The score ``s`` starts as the sum of slice 0 and takes
``s = add(s, slice_sum[i])`` for ``i = 1 .. D/32 - 1`` in order. Then
``sigma = mul(s, c)``. A token that is out of range, after the causal limit
of its row or outside the sliding window gets ``sigma = -infinity``
regardless of its data.

Online softmax
~~~~~~~~~~~~~~

A row starts with ``m = -infinity``. For each tile of 16 tokens:

#. ``tile_max`` is the ``max`` of the 16 values of ``sigma``. Any order gives
   the same result under the ``max`` rules.
#. ``m_new = max(m, tile_max)``. If ``m_new`` is -infinity, the row keeps
   ``m``, ``l`` and ``O`` unchanged for this tile.
#. ``alpha = exp2(m - m_new)`` and, for token ``t`` of the tile,
   ``p[t] = p16(exp2(sigma[t] - m_new))``. A masked token has
   ``p[t] = +0``.
#. ``l = add(mul(alpha, l), tree16(p[0] .. p[15]))`` with tokens in lane order.
#. For each dimension, ``O = add(mul(alpha, O), tree16(products))``, where
   the product of token ``t`` is ``p16_mul(p[t], v[t])`` and is +0 for a
   masked token whatever ``v[t]`` holds.
#. ``m = m_new``.

At the first tile that contributes to a row, ``m`` is -infinity, so ``alpha``
is exactly +0. The old ``l`` and ``O`` are then taken as +0 whatever the
store holds, so the update computes ``add(+0, tree16(...))``. Note that a
tile sum of -0 therefore becomes +0.

Finalize
~~~~~~~~

A row whose ``m`` is still -infinity has no unmasked token. It writes +0 for
every output and 0xFF800000 (-infinity) for its log-sum-exp, and its
completion record carries the masked-row flag. Any other row computes:

* ``r = mul(v_scale, recip(l))``
* ``out[d] = bf16_rne(mul(O[d], r))``
* ``lse = mul(add(m, log2(l)), LN2)`` with ``LN2`` = 0x3F317218

Cells
-----

Every cell except ``sk_fp8_to_bf16`` is a fixed-latency pipeline without
stall. It takes ``clk`` and the synchronous active-low reset ``rst_n``,
accepts an operand set in every cycle that ``in_valid`` is high, and raises
``out_valid`` with the result exactly ``LATENCY`` cycles later. Each module
exports ``LATENCY`` as a local parameter of its header. Only the valid
pipeline is reset. Every data register loads only when the valid of its stage
is high, so an idle cell does not toggle, and ``out_result`` holds the last
result while ``out_valid`` is low. The types ``fp32_t``, ``bf16_t`` and ``e4m3_t`` come from
``sk_arith_pkg``. Align side data with ``sk_delay``.

.. list-table::
   :header-rows: 1

   * - Cell
     - Inputs
     - Output
     - Latency
   * - ``sk_fp32_add``
     - ``in_a``, ``in_b`` (``fp32_t``)
     - ``out_result`` (``fp32_t``)
     - 2
   * - ``sk_fp32_mul``
     - ``in_a``, ``in_b`` (``fp32_t``)
     - ``out_result`` (``fp32_t``)
     - 2
   * - ``sk_fp32_max``
     - ``in_a``, ``in_b`` (``fp32_t``)
     - ``out_result`` (``fp32_t``)
     - 1
   * - ``sk_bf16_mul``
     - ``in_a`` (``bf16_t``), ``in_b`` (``bf16_t``)
     - ``out_result`` (``fp32_t``)
     - 1
   * - ``sk_bf16_mul #(A_WIDTH(32))``
     - ``in_a`` (``fp32_t``, P16), ``in_b`` (``bf16_t``)
     - ``out_result`` (``fp32_t``)
     - 1
   * - ``sk_fp32_add_tree #(INPUTS)``
     - ``in_data`` (``fp32_t [INPUTS-1:0]``, lane ``i`` is ``in_data[i]``)
     - ``out_result`` (``fp32_t``)
     - ``2 * log2(INPUTS)``
   * - ``sk_bf16_round``
     - ``in_a`` (``fp32_t``)
     - ``out_result`` (``bf16_t``)
     - 1
   * - ``sk_bf16_round #(OUT_WIDTH(32))``
     - ``in_a`` (``fp32_t``)
     - ``out_result`` (``fp32_t``, P16)
     - 1
   * - ``sk_exp2``
     - ``in_a`` (``fp32_t``)
     - ``out_result`` (``fp32_t``)
     - 6
   * - ``sk_log2``
     - ``in_a`` (``fp32_t``)
     - ``out_result`` (``fp32_t``)
     - 6
   * - ``sk_recip``
     - ``in_a`` (``fp32_t``)
     - ``out_result`` (``fp32_t``)
     - 8
   * - ``sk_fp8_quant``
     - ``in_value`` (``bf16_t``), ``in_scale`` (``fp32_t``)
     - ``out_code`` (``e4m3_t``)
     - 2
   * - ``sk_fp8_to_bf16``
     - ``in_code`` (``e4m3_t``)
     - ``out_result`` (``bf16_t``)
     - combinational, no clock or valid

``sk_fp32_add_tree`` accepts any power of two from 2 upward and stops
elaboration otherwise. The bound checkers in ``rtl/checkers`` assert the
latency in both directions and the result encodings (no subnormal, canonical
NaN) of every cell.

Timing
------

The cells are split for the 2.78 ns clock, with a 32-bit add at 1.1 ns and a
16 x 16 multiply at 1.5 ns. In exp2, log2 and the reciprocal every stage holds
at most one carry chain or one multiplier, and every multiplier there has one
operand of at most 16 bits, so its partial-product tree is no deeper than a
16 x 16 multiplier's.

.. list-table::
   :header-rows: 1

   * - Cell
     - Stages
   * - ``sk_fp32_add``
     - 1: exponent compare, alignment shift with sticky, 28-bit add or
       subtract (with the reverse difference for equal exponents formed in
       parallel). 2: leading-zero count and shift for a cancellation, which
       needs no rounding, in parallel with a one-bit normalize and the
       rounding increment.
   * - ``sk_fp32_mul``
     - 1: two 24 x 12 partial products. 2: their sum, normalize, rounding
       increment.
   * - ``sk_exp2``
     - 1: alignment shift and 31-bit negate. 2: table and 13 x 11 multiply.
       3: 23-bit add. 4: 16 x 23 multiply. 5: 27-bit add. 6: rounding
       increment and packing.
   * - ``sk_log2``
     - 1: table and 13 x 12 multiply. 2: 22-bit subtract. 3: 16 x 22
       multiply. 4: 30-bit add. 5: 37-bit leading-zero count and shift.
       6: rounding increment and packing.
   * - ``sk_recip``
     - 1: table. 2: 10 x 24 multiply. 3: 10 x 14 multiply. 4: 16-bit add.
       5: 16 x 24 multiply. 6: 16 x 17 multiply. 7: 28-bit add. 8: rounding
       increment and packing.
   * - ``sk_fp8_quant``
     - 1: 8 x 24 product. 2: FP32 rounding, E4M3 rounding and saturation.
   * - one-stage cells
     - an 8 x 8 or 16 x 8 product, or one rounding increment of at most
       23 bits.

Stages 2 to 5 of ``sk_exp2`` and stages 1 to 4 of ``sk_log2`` are one
module, ``sk_arith_poly``, which takes the table entry and the remainder and
returns ``base + ((slope +/- curve term) x remainder)`` with the widths and
shifts that each function gives it.

Verification
------------

The unit tests in ``dv/units/arith`` (run by ``make test``) compare every cell bit for bit with an
independent model of this text, on directed special values (zeros of both
signs, subnormals, infinities, NaNs, ties, overflow) and on random operands
with fixed seeds. The error bounds are measured on the model against binary64,
over every fraction of the exp2 fixed-point grid, every significand of five
log2 binades and every reciprocal significand, plus millions of random
inputs.

.. list-table::
   :header-rows: 1

   * - Function
     - Bound
     - Worst measured
   * - ``exp2``, relative
     - 2^-20
     - 2^-22.6
   * - ``log2``, absolute, ``1 <= l < 16``
     - 2^-22
     - 2^-22.8
   * - ``log2``, absolute beyond half an ulp, ``l >= 1``
     - 2^-25
     - 2^-25.4
   * - ``recip``, relative
     - 2^-22
     - 2^-23.8

The table generator ``scripts/gen_arith_tables.py`` writes the three table
files in ``rtl/arith``. It stops if an entry lies within 2^-16 of a rounding
tie, so any binary64 evaluation of the formulas above gives the same integers.

Engine error bound
------------------

The top-level accuracy tests check the engine's output against the FP64
result ``o_ref`` of the same inputs, rounded to BF16, with this bound.

Before its final BF16 rounding, the engine's value of an output differs from
``o_ref`` by a small relative error. Its sources are the P16 rounding of every
``p`` (at most 2^-16 relative), exp2 (2^-20), the FP32 score accumulation (at
most ``D * 2^-24`` times ``|c| * sum |q[d] k[d]|`` in the exponent, so a
relative error of ``ln 2`` times that in ``p``), the FP32 tree and rescale
steps of ``l`` and ``O`` (about ``(4 + T) * 2^-24`` for ``T`` tiles) and the
reciprocal (2^-22). For inputs with ``|c| * sum |q[d] k[d]| <= 2^10`` for every
score and contexts up to 4,096 tokens, the sum stays below 2^-12 relative to
the largest output of the row, far below half a BF16 unit in the last place
(2^-9 relative). The rounded output is therefore ``bf16(o_ref)`` or one of
its two BF16 neighbours, and the tests assert:

* every output is within one BF16 unit in the last place of ``bf16(o_ref)``,
  measured at the row's largest magnitude, and
* the per-row relative L2 distance between the output and ``bf16(o_ref)`` is
  at most 2^-7,
* the LSE error is at most 2^-12 (the requirement), which the bound above
  meets with a wide margin.

The tests report the measured figures next to these bounds.
