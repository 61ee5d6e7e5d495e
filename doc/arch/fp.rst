FP32 primitives
~~~~~~~~~~~~~~~

Setup, the box pipe, the triangle pipe and commit build their arithmetic from
four primitives: an adder, a multiplier, a compare and a NaN-safe minimum and
maximum. All four follow IEEE 754 binary32 with subnormal inputs and outputs
(nothing is flushed to zero), and every NaN they produce is the canonical quiet
NaN ``0x7FC00000``. No exception flags are produced.

The adder and the multiplier are pipelines of two stages that take a rounding
mode with every operation, so one instance can round down in one cycle and up
in the next. Operands presented in cycle ``n`` give ``m_y`` in cycle ``n + 2``,
and a new operation can start every cycle. They have no valid, stall or reset,
because the pipes around them never stall and carry their own valid bits.
Compare and min/max are combinational.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Module
     - Port
     - Direction
     - Width
     - Description
   * - ``jrt_fp_add``
     - ``clk``
     - in
     - 1
     - Clock
   * -
     - ``s_a``, ``s_b``
     - in
     - 32
     - Operands
   * -
     - ``s_sub``
     - in
     - 1
     - Subtract ``s_b`` instead of adding it
   * -
     - ``s_rm``
     - in
     - ``JRT_RM_W`` (2)
     - Rounding mode
   * -
     - ``m_y``
     - out
     - 32
     - ``s_a + s_b`` or ``s_a - s_b``, two cycles later
   * - ``jrt_fp_mul``
     - ``clk``
     - in
     - 1
     - Clock
   * -
     - ``s_a``, ``s_b``
     - in
     - 32
     - Operands
   * -
     - ``s_rm``
     - in
     - ``JRT_RM_W`` (2)
     - Rounding mode
   * -
     - ``m_y``
     - out
     - 32
     - ``s_a * s_b``, two cycles later
   * - ``jrt_fp_cmp``
     - ``s_a``, ``s_b``
     - in
     - 32
     - Operands
   * -
     - ``m_lt``, ``m_eq``, ``m_le``
     - out
     - 1
     - ``s_a < s_b``, ``s_a == s_b``, ``s_a <= s_b``
   * -
     - ``m_unordered``
     - out
     - 1
     - At least one operand is a NaN
   * - ``jrt_fp_minmax``
     - ``s_a``, ``s_b``
     - in
     - 32
     - Operands
   * -
     - ``m_min``, ``m_max``
     - out
     - 32
     - Minimum and maximum, NaN ignored

.. list-table:: Rounding modes
   :header-rows: 1

   * - ``s_rm``
     - Mode
   * - 0 (``JRT_RM_RNE``)
     - To nearest, ties to even
   * - 1 (``JRT_RM_RDN``)
     - Toward minus infinity
   * - 2 (``JRT_RM_RUP``)
     - Toward plus infinity
   * - 3
     - Same as 0

Adder
^^^^^

The first stage compares the two magnitudes as 31-bit integers and swaps the
operands so that the larger one comes first. This way the difference of
significands is never negative and we need no complement step after the add.
The smaller significand is shifted right by the exponent difference (clamped at
26) into a 27-bit field of 24 significand bits, a guard bit, a round bit and a
sticky bit that ORs everything shifted further. The stage ends with one 28-bit
add or subtract. A subnormal operand enters with exponent 1 and a hidden bit of
0, so it needs no special path.

The second stage counts the leading zeros of the sum with a tree of priority
encoders (``jrt_fp_lzc``) and shifts left. Before counting, we OR in a marker
bit at the position where the exponent would reach 1, so the count never takes
the result below the normal range and a tiny sum comes out as a subnormal
without a second shifter. Rounding adds the increment to the packed exponent
and fraction, so a carry out of the fraction moves the exponent up, turns a
subnormal into the smallest normal, or reaches the infinity encoding, which is
then treated as overflow.

For example, ``1.0 + 2^-24`` (``0x3F800000 + 0x33800000``) lies exactly half
way between ``1.0`` and the next float. RNE and RDN give ``0x3F800000`` and
RUP gives ``0x3F800001``.

Multiplier
^^^^^^^^^^

Both significands are normalized first. A subnormal significand is shifted
left by its own leading-zero count and the exponent is reduced by the same
amount, so the product always has its leading one in bit 46 or 47. The 24
partial products are reduced to a carry-save pair by 22 word-wide 3:2
compressors, which form a Wallace tree seven levels deep. The first stage also
adds the low 22 bits of the pair. Those bits lie below the round bit in every
case, so only their carry and their OR (part of the sticky bit) are kept.

The second stage adds the upper 26 bits with that carry, then takes the
significand from bit 47 or bit 46 for a normal result. When the exponent of the
product is at or below zero, the upper bits are instead shifted right by an
amount computed in the first stage, with everything shifted out going into the
sticky bit. Rounding and packing work as in the adder.

The split puts the input leading-zero count, the compressor tree and a 22-bit
add in the first stage, and a 26-bit add, one shifter and the rounding add in
the second. Our estimate from the figures in the specification is about
2.6 ns for each stage at the slow corner. Neither module has been through
timing yet.

Special results
^^^^^^^^^^^^^^^

Special operands bypass the datapath. Signalling and quiet NaNs are treated
alike.

.. list-table::
   :header-rows: 1

   * - Operation
     - Operands
     - Result
   * - add, mul
     - A NaN operand
     - ``0x7FC00000``
   * - add
     - ``inf - inf`` after applying ``s_sub``
     - ``0x7FC00000``
   * - add
     - One infinity
     - That infinity, negated by ``s_sub`` if it is ``s_b``
   * - add
     - Exact zero sum of operands with opposite signs
     - ``+0``, or ``-0`` in RDN
   * - add
     - ``(-0) + (-0)`` or ``(-0) - (+0)``
     - ``-0`` in every mode
   * - mul
     - ``0 * inf``
     - ``0x7FC00000``
   * - mul
     - Infinity times a nonzero number, or zero times a finite number
     - Infinity or zero with the XOR of the signs
   * - add, mul
     - Overflow
     - Infinity in RNE. In RDN a positive result gives ``0x7F7FFFFF`` and a
       negative one ``-inf``, and in RUP a positive result gives ``+inf`` and a
       negative one ``0xFF7FFFFF``
   * - cmp
     - A NaN operand
     - ``m_unordered`` set, ``m_lt``, ``m_eq`` and ``m_le`` clear
   * - cmp
     - ``-0`` and ``+0``
     - Equal
   * - minmax
     - One NaN operand
     - The other operand on both outputs
   * - minmax
     - Two NaN operands
     - ``0x7FC00000`` on both outputs
   * - minmax
     - ``-0`` and ``+0``, either order
     - ``m_min`` is ``-0`` and ``m_max`` is ``+0``

Verification
^^^^^^^^^^^^

``make test-fp`` writes vectors from fixed seeds with softfloat (the
``softfloatpy`` package) and runs them through a Verilator testbench that
holds two adders (one with ``s_sub`` inverted), the multiplier, the compare,
min/max and the box pipe's bound multiplier (``jrt_box_mul``). One vector is
applied every cycle, with the rounding mode and ``s_sub`` changing from cycle
to cycle, and the pipelined results are checked exactly two cycles later.
The expected min/max values come from softfloat's quiet compare and the rule
in the table above. Every check is bit exact, including the canonical NaN.

The vectors contain 46 special values crossed pairwise in each of the four
``s_rm`` codes, and 100,000 random pairs for each rounding mode (10,000 for
code 3). The random pairs are drawn from a mix: uniform bits, nearby
exponents, subnormal-heavy operands, near cancellation, short significands
that give exact and half-way products, and exponents that put the product or
sum near overflow or underflow.

The bound multiplier takes its bound from the low byte of ``a``, doubled when
bit 8 of ``a`` is set, and ``b`` as its step, so every vector checks it as
well. Its own vectors follow in each mode from a separate random stream: 11
bounds from 0 to 255, with and without doubling, crossed with the 46 special
values as steps, and 20,000 random pairs (2,000 for code 3). These mix
uniform bits, odd bounds with steps whose product drops exactly zero, half an
ulp or one either side of half, subnormal steps, steps within three ulps of
the largest finite product for their bound, and special steps with zero and
small bounds. The expected product is softfloat's product of the bound as an
FP32 value and the step.

Each vector checks the sum, the difference, both products, the compare and
min/max, about 2.7 million checks in about 15 s with the vector generation.
``make test-fp-sweep`` repeats the run over eight further seeds with 400,000
pairs per mode and is not part of CI.

The bound checkers ``jrt_fp_add_chk`` and ``jrt_fp_mul_chk`` assert that a NaN
result is canonical, that a NaN operand gives the canonical NaN, that ``x - x``
is a zero of the right sign, and that ``0 * inf`` and ``0 * x`` give the
expected NaN and signed zero.

A generic Yosys synthesis (``synth``) of the adder gives 1,266 cells, of which
74 are flip-flops, and of the multiplier 5,071 cells, of which 107 are
flip-flops.
