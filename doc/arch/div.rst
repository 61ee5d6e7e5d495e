Divider
~~~~~~~

The divider pool (``jrt_div_pool``) holds six identical FP32 engines
(``jrt_div_engine``) and shares them between ray setup and hit commit. Every
engine computes ``q = a / b`` rounded to nearest even by digit recurrence, with
a carry-save residual and on-the-fly quotient conversion. An engine runs one and
a half radix-8 steps per cycle, needs six cycles of recurrence per divide and
takes a new divide in the last of them, so six engines sustain one divide per
cycle, which is also the pool's dispatch rate.

Engine pipeline
^^^^^^^^^^^^^^^

A divide passes through three stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - Unpack
     - Classify both operands, normalize subnormal significands, form the
       quotient exponent, look up the selection thresholds
   * - t+1, t+3, t+5
     - Recurrence
     - A whole radix-8 step and the high part of the next one
   * - t+2, t+4
     - Recurrence
     - The low part of the pending step and a whole radix-8 step
   * - t+6
     - Recurrence
     - The low part of the eighth radix-8 step and the radix-4 step
   * - t+7
     - Round
     - Sign and zero test of the final residual, alignment, rounding, packing
   * - t+8
     - Output
     - ``m_valid`` high for one cycle with the result and its tag

Cycle t is the cycle in which ``s_valid`` and ``s_ready`` are both high. The
engine is ready again in cycle t+6, so the unpack stage of the next divide
overlaps the last recurrence cycle and its first cycle overlaps the round stage
of the previous one. The latency is exactly 8 cycles for every operand class,
including the special operands that skip the recurrence.

Unpack and normalization
^^^^^^^^^^^^^^^^^^^^^^^^

Subnormal significands are normalized by ``jrt_lzc``, the fast leading-one
normalizer of "Radix-8/4/2 integer divider with fast normalizer", section
2.2.1. The 24-bit significand is split into six 4-bit subwords. Each has a
priority encoder and a nonzero flag, a high-level priority encoder over the
flags picks the first nonzero subword, and its index selects that subword's
local count. The count is ``{subword index, local count}``, so no adder is
needed. The significand is then shifted left by the count and the count is
subtracted from the exponent (a subnormal's exponent is taken as 1).

After unpacking, the dividend ``x`` and divisor ``d`` are both in [1, 2), and
the recurrence starts from ``w[0] = x / 2``, so the 26 quotient bits it
produces approximate ``x / (2d)`` in (1/4, 1).

Recurrence
^^^^^^^^^^

Each radix-8 step computes ``w[j+1] = 8 w[j] - q d`` with the digit ``q = 4
q_high + q_low``, where both parts are in {-2..2} and the digit is kept in
[-7, 7]. The split follows "Low-power radix-4 and radix-8 division", section
III. Only shifted multiples of the divisor (d, 2d, 4d, 8d) are formed, never
3d. The residual is kept in carry-save form (27 bits per vector, unit
2^-24) and obeys ``|w| < d`` after every step.

Each step is two half steps, which the engine chains three to a cycle:

1. ``q_high`` is selected from a 9-bit estimate of ``8w`` (the top bits of the
   two carry-save vectors added), and ``4 q_high d`` is subtracted with a
   carry-save adder.
2. ``q_low`` is selected from an 8-bit estimate of the intermediate residual,
   and ``q_low d`` is subtracted with a second carry-save adder.

Both estimates are truncated to eighths of the divisor unit, so each lies at
most a quarter below the true value. Each part is chosen by comparing its
estimate with four thresholds. Two of them are constants and two depend on
the divisor interval, given by the three fraction bits below the divisor's
leading one. The unpack stage looks up the interval thresholds once and holds
them in registers for the whole divide. A part is the largest value whose
threshold the estimate reaches, and -2 below all thresholds.

.. list-table:: Selection thresholds, in eighths of the divisor unit
   :header-rows: 1

   * - Divisor fraction bits
     - ``q_high`` +2 at or above
     - ``q_high`` -1 at or above
     - ``q_low`` +2 at or above
     - ``q_low`` -1 at or above
   * - 000
     - 50
     - -51
     - 12
     - -13
   * - 001
     - 56
     - -57
     - 13
     - -15
   * - 010
     - 62
     - -63
     - 15
     - -16
   * - 011
     - 68
     - -69
     - 16
     - -18
   * - 100
     - 74
     - -75
     - 18
     - -19
   * - 101
     - 80
     - -81
     - 19
     - -21
   * - 110
     - 86
     - -87
     - 21
     - -22
   * - 111
     - 92
     - -93
     - 22
     - -24

The constant thresholds are 16 (``q_high`` +1) and -20 (``q_high`` 0) for the
high part and 4 (``q_low`` +1) and -4 (``q_low`` 0) for the low part. For
example, with ``d`` in [1, 1.125) the high part must be +2 whenever ``8w >
7d`` and may be +2 once ``8w > 5d``. An estimate of 50/8 = 6.25 or more
proves ``8w >= 6.25 > 5 * 1.125``, and an estimate below it leaves ``8w <
6.25 + 1/8 <= 7d``. Every threshold was placed with that argument, with
margin on both sides, for every interval.

When ``q_high`` is +2 the residual bound forces the intermediate residual to
be negative, so ``q_low`` is capped at -1 and the digit stays at most 7. The
case of -2 is symmetric.

The ninth step is radix 4 and produces the last two bits. It reuses the same
datapath with ``q_high`` limited to {-1..1}. The intermediate residual is
then ``2 (4w - 2 q_high d)``, so the low estimate is halved before selection
and the low multiple is doubled, and the digit ``2 q_high + q_low`` is capped
to [-3, 3]. The final residual is ``2 w[9]``, which has the sign and zero of
``w[9]``.

The quotient is built by on-the-fly conversion in two registers, ``Q`` and
``QM = Q - 1``. A digit ``q`` appends ``q mod 8`` to ``Q`` (when ``q >= 0``)
or to ``QM`` (when ``q < 0``), and ``(q - 1) mod 8`` to ``Q`` (when ``q >
0``) or to ``QM`` otherwise. No carry-propagate addition on the quotient is
needed.

Because a cycle holds three half steps, an odd recurrence cycle (t+1, t+3,
t+5) ends in the middle of a step. It keeps the intermediate residual (29 bits
per vector) and the chosen ``q_high`` in registers of its own, and the next
even cycle starts with that step's low half. The even cycles write the whole
residual and the quotient. Each group of registers has its own clock gate
(``jrt_clock_gate``), enabled only in its own cycles and only while a finite
divide is in the recurrence, so the selection logic does not toggle while the engine is idle
or carries a special operand. The unpack registers have their own gate,
enabled only in the cycle a divide is accepted.

Rounding
^^^^^^^^

The round stage adds the two residual vectors once. A negative final residual
selects ``QM`` as the truncated quotient, and a nonzero residual sets the
sticky bit (the zero test uses the carry-free identity ``s + c = 0`` if and
only if ``s xor c = (s or c) << 1``). The quotient is shifted right by an
amount prepared during the first recurrence step from the exponent: 2 for a
normal result with the leading one in the top bit, 1 with it a place lower,
and ``3 - e`` for a subnormal result (``e`` is the biased exponent before the
quotient's normalization, the shift is limited to 31). The bits shifted out
give the round and sticky bits, and the significand is added to the exponent
field minus one, so the hidden bit restores the exponent, a rounding carry out
of the significand raises it, a subnormal that rounds up becomes the smallest
normal, and the largest normal that rounds up becomes infinity. A biased
exponent of 255 or more gives infinity directly.

Special operands
^^^^^^^^^^^^^^^^

Zero, infinity and NaN operands skip the recurrence and keep the 8-cycle
latency. The sign of every zero and infinity result is the exclusive OR of the
operand signs.

.. list-table::
   :header-rows: 1

   * - Operands
     - Result
   * - Either operand NaN (quiet or signalling)
     - 0x7FC00000
   * - 0 / 0, inf / inf
     - 0x7FC00000
   * - inf / finite, finite nonzero / 0
     - signed infinity
   * - 0 / nonzero finite or inf, finite / inf
     - signed zero

A subnormal operand is never flushed.

Pool
^^^^

At most one divide is accepted per cycle. When both requesters are valid the
one that was not granted last is taken, so under saturation each requester
gets exactly half of the accepted divides. A requester is ready only when at
least one engine is ready, and the accepted divide goes to the lowest-numbered
ready engine. The requester is carried through the engine as an extra tag bit
and selects the result port. Because every engine has the same latency and
dispatches are one per cycle, at most one result appears per cycle across both
result ports. With equal latencies the results in fact leave in the order the
divides were accepted, but requesters match them by tag and must not rely on
the order. The result ports have no ready, so each requester must be able to
take a result in every cycle.

Both request ports are held not ready while ``rst_n`` is low and in the cycle
in which it is first sampled high, and are ready in the following cycle. A
reset drops every divide in flight without a result.

Ports
^^^^^

.. list-table:: ``jrt_div_pool`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_setup_valid``, ``s_setup_ready``
     - in, out
     - 1 each
     - Setup request handshake
   * - ``s_setup_a``, ``s_setup_b``
     - in
     - 32 each
     - Dividend and divisor
   * - ``s_setup_tag``
     - in
     - ``JRT_DIV_TAG_W`` (12)
     - Returned with the result
   * - ``m_setup_valid``
     - out
     - 1
     - Setup result, one cycle, no ready
   * - ``m_setup_q``, ``m_setup_tag``
     - out
     - 32, 12
     - Quotient and tag
   * - ``s_commit_*``, ``m_commit_*``
     - in, out
     - as setup
     - Same for hit commit
   * - ``m_busy``
     - out
     - ``JRT_DIV_ENGINES`` (6)
     - Bit ``i`` high while engine ``i`` is in its six recurrence cycles

``jrt_div_engine`` has the same request and result signals for a single
requester (``s_valid``, ``s_ready``, ``s_a``, ``s_b``, ``s_tag``,
``m_valid``, ``m_q``, ``m_tag``) with a tag width parameter ``TAG_W``, and
one ``m_busy`` bit.

Verification
^^^^^^^^^^^^

``make test-div`` runs the Verilator testbench in ``dv/unit/div`` on the pool
with the bound checker ``jrt_div_pool_chk`` and random initial state. Expected
quotients come from softfloat (the ``softfloatpy`` package) for a vector file
generated at test time from a fixed seed. It holds about 4,500 directed cases
(every pair of special classes, reciprocals of all powers of two, exact
quotients, overflow, underflow, and the ties just below the smallest normal)
and 200,000 random pairs (uniform bits, close exponents, subnormal operands,
quotients near overflow and near underflow). The two requesters run with
random gaps and random tags, every tag must return exactly once with the
8-cycle latency, and the reset is asserted four times under traffic.

A saturation phase keeps both requesters valid for 36,000 cycles and measured
1.0000 divides per cycle, all six engines busy in every cycle, and an exact
50/50 split between the requesters.

The checker asserts the request handshakes, one accept per cycle, dispatch
only to a ready engine, the round-robin grant, the busy and ready pattern of
every engine after a dispatch, the fixed latency, and at most one result per
cycle.

Implementation
^^^^^^^^^^^^^^

``make synth UNIT=jrt_div_engine`` and ``make synth UNIT=jrt_div_pool`` run the
stock flow's synthesis with the project's one configuration and time the
netlist at the slow corner with a 3.0 ns clock, before placement.

.. list-table::
   :header-rows: 1

   * - Build
     - Area (um^2)
     - Worst setup slack to a flip-flop (ps)
   * - ``jrt_div_engine``
     - 570
     - +895.5
   * - ``jrt_div_pool``
     - 1947
     - +588.6

The pool's overall worst slack reads 0.0 ps because the clock-gate model is
a latch, and the path from ``rst_n`` to the enable latch borrows time from it.
The clock-gating check itself has +1171 ps. The flow's ASAP7 platform lists
the PDK's integrated clock gates (``ICG*``) among its cells not to use, and
``syn/config.mk`` does not change that, so the netlist keeps the wrapper's
level-low latch and AND gate, and the clock gating check times them. The
pool's layout figures are in the measurement document.
