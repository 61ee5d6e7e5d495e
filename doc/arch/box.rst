Box test pipeline
~~~~~~~~~~~~~~~~~

``jrt_box_pipe`` tests the four children of one node against one ray per
cycle, exactly in the operation order of the specification's box test, and
returns the passing children sorted nearest first with their stack code, child
offset and stack-format entry distance. It never stalls and has a fixed
latency of 13 cycles, so a node presented in cycle ``n`` leaves in cycle
``n + 13``. The only reset state on the way through is the valid bit, which
travels with the data.

The work splits into a per-axis part that is shared by the children and a
per-child part. Per axis (``jrt_box_axis``) we form the offsets ``Dl`` and
``Dh``, widen them by ``delta`` into ``P`` and ``Q`` (already swapped for a
negative direction) and scale them by ``inv`` into ``An`` and ``Af``, while the
steps ``Bn`` and ``Bf`` are formed alongside. Per child and axis
(``jrt_box_slab``) the bound times the step (``jrt_box_mul``) is added to the
base, giving the near and far plane distances. Per child (``jrt_box_child``)
the entry and exit are taken, the pass decision is made and the entry is
rounded to the stack format. ``jrt_box_sort`` orders the passing children.

Pipeline
^^^^^^^^

Cycle ``k`` below is the cycle in which a value is in flops, counted from the
cycle in which the node is presented (cycle 0). Every FP add and multiply uses
the two-stage primitives.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
   * - 0
     - Operand preparation (step scale, reciprocal substitutions, near and
       far bound selection, stack codes, malformed flag), input register
   * - 1-2
     - ``Dl = sub_rd(N, o)``, ``Dh = sub_ru(N, o)``, ``Bn = mul_rd(s, inv)``,
       ``Bf = mul_ru(s, inv)``
   * - 3
     - ``delta`` from the exponents of ``Dh`` and ``e``, and ``P``/``Q``
       selection
   * - 4-5
     - ``P``, ``Q`` = ``Dl`` or ``Dh`` widened by ``delta``
   * - 6-7
     - ``An = mul_rd(P, inv)``, ``Af = mul_ru(Q, inv)``, and per child
       ``mul_rd(qn, Bn)``, ``mul_ru(qf, Bf)`` in the bound multiplier
   * - 8-9
     - ``near = add_rd(An, ...)``, ``far = add_ru(Af, ...)``
   * - 10
     - Axis checks for infinite ``inv``, NaN substitution, entry and exit
       (two levels of ``jrt_fp_minmax``)
   * - 11
     - Pass compares, rounding of the entry to 19 mantissa bits, and the six
       pairwise entry compares of the sort
   * - 12
     - Pass flags, ranks and lane steering
   * - 13
     - Outputs in flops

The max/min, the compares and the sort each have a cycle of their own. In a
synthesis of ``jrt_box_child`` alone at the ASAP7 slow corner (before
placement), the cycle-10 path is the longest of this unit's own logic, at
about 2.2 ns.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous active-low reset
   * - ``s_valid``
     - in
     - 1
     - A node and ray are presented, one per cycle at most
   * - ``s_tag``
     - in
     - ``TAG_W`` (16)
     - Returned with the result
   * - ``s_node``
     - in
     - ``JRT_LINE_W`` (512)
     - The 64-byte node record, byte ``b`` at bits ``8b+7:8b``
   * - ``s_org``
     - in
     - 96
     - Ray origin, x in bits 31:0
   * - ``s_inv``
     - in
     - 96
     - Reciprocal direction from setup, x in bits 31:0
   * - ``s_tmin``, ``s_tcull``
     - in
     - 32
     - tmin and the culling distance
   * - ``s_object``
     - in
     - 1
     - The ray is in object space, so an instance child is malformed
   * - ``m_valid``
     - out
     - 1
     - Result of the node presented 13 cycles earlier
   * - ``m_tag``
     - out
     - ``TAG_W``
     - Tag of that node
   * - ``m_child_valid``
     - out
     - 4
     - One bit per lane, contiguous from lane 0, one lane per passing child
   * - ``m_child_code``
     - out
     - 4 x ``JRT_CODE_W``
     - Stack code per lane: 0 internal node, 1 to 8 triangle leaf with that
       many triangles, 9 instance
   * - ``m_child_offset``
     - out
     - 4 x ``JRT_OFFSET_W``
     - Child offset per lane
   * - ``m_child_dist``
     - out
     - 4 x ``JRT_STK_DIST_W``
     - Entry distance per lane in the stack format (sign, exponent and 19
       mantissa bits, rounded toward minus infinity)
   * - ``m_malformed``
     - out
     - 1
     - A meta byte has bits 7:5 set, or an instance child was met with
       ``s_object`` high

Lane 0 holds the nearest child. Lanes above the passing count read as zero in
every field. A malformed node still has its children tested, and box writeback
decides what to do with the flag. The inputs are registered at the entry,
after the operand preparation of cycle 0, so they can come straight from a RAM
macro's output.

Notes
^^^^^

An axis whose reciprocal is infinite is fed 1.0 in its place. The multiplies
by 1.0 are exact, so ``An = Wl``, ``Af = Wh`` and ``Bn = Bf = s`` as the
specification asks, with the near bound ``qlo`` and the far bound ``qhi``,
and no mux is needed after the multipliers. Such an axis checks
``near <= 0`` and ``far >= 0`` and is then neutral in the max and min.

A scale field of 255 stands for ``2^128``, which is not a binary32 value. The
specification forms ``Bn`` and ``Bf`` with two multiplies there. We double
``inv`` on its bit pattern in cycle 0 instead (exact, except in the top
binade, where it saturates the way each rounding direction would) and
multiply by ``2^127``. Both give the correctly rounded ``2^128 * inv``, so the
results are the same and one multiplier serves every scale. On an axis with
infinite ``inv`` the bound is doubled and the step held as ``2^127``, as the
specification states. A scale field of 0 gives the subnormal ``2^-127``.

A NaN plane distance (``0 * inf`` when a step overflowed for a zero bound) is
replaced by minus infinity for the entry and plus infinity for the exit
before the max and min, so a child whose near planes are all NaN gets an entry
of minus infinity rather than NaN and is not culled. ``jrt_fp_minmax`` orders
-0 below +0, so an entry made of both zeros is +0.

``delta`` has ``k = max(m_x, m_y, m_z) - 16`` clamped below at 1. The largest
possible ``m`` is 264, so the upper clamp at 254 never binds and is not built.

The sort compares the six pairs of entries with ``jrt_fp_cmp`` (less or
equal, which gives ties to the lower child index) in cycle 11. In cycle 12
each passing child counts the passing children ahead of it and is steered to
the lane of that rank.

Bound multiplier
^^^^^^^^^^^^^^^^

Each of the 24 slab products multiplies a quantized bound, an 8-bit integer,
by a step. A general FP32 multiplier would normalize the bound as a 24-bit
significand and build a 24-row tree, although only eight rows can be nonzero.
We give these products a multiplier of their own, ``jrt_box_mul``. It
normalizes the bound by its own leading-zero count, so the tree has eight rows
of 32 bits, reduced to a carry-save pair by six 3:2 compressors in four
levels. The step is normalized as in ``jrt_fp_mul``, the low six bits of the
pair only feed the sticky bit, and the second stage (subnormal shift,
rounding, overflow and packing) is the same logic as in ``jrt_fp_mul`` on the
upper 26 bits.

The result is bit for bit that of ``jrt_fp_mul`` with the bound converted to
FP32 and doubled when ``s_double`` is set, in every rounding mode. A zero
bound gives a zero with the sign of the step, or the canonical NaN for an
infinite step. For example, bound 3 times step ``0x3F800001`` (1 + 2^-23) is
3 + 3 * 2^-23, which needs 25 significand bits and lies half way between two
floats. RDN gives ``0x40400001``, and RUP and RNE give ``0x40400002``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``s_bound``
     - in
     - 8
     - Quantized bound, an unsigned integer
   * - ``s_double``
     - in
     - 1
     - Use twice the bound
   * - ``s_step``
     - in
     - 32
     - FP32 step
   * - ``s_rm``
     - in
     - ``JRT_RM_W`` (2)
     - Rounding mode, as for ``jrt_fp_mul``
   * - ``m_y``
     - out
     - 32
     - The rounded product, two cycles later

Alone, ``jrt_box_mul`` synthesizes to 322 um^2 in 2,640 cells with 776 ps of
setup slack (``make synth UNIT=jrt_box_mul``), against 558 um^2, 4,629 cells
and 322 ps for ``jrt_fp_mul`` (``make synth UNIT=jrt_fp_mul``). Inside the
pipe the saving is much smaller, 19,067 um^2 against 19,734 um^2 with
``jrt_fp_mul`` (``make synth UNIT=jrt_box_pipe``). The old bound operand had
its low 16 significand bits tied to zero, and a left shift keeps them zero,
so synthesis could already remove those rows. What the new multiplier saves
is the second normalizer and the wider exponent path.

Verification
^^^^^^^^^^^^

``make test-box`` builds the pipe with its bound checker
(``jrt_box_pipe_chk``: fixed latency, tag, contiguous lanes, codes in range,
nondecreasing distances) and runs a C++ testbench from random initial state.
It sends about 730 directed cases and 100,000 random ones, with idle cycles
between nodes and a reset in mid-traffic now and then. Nodes presented during
a reset must vanish, and a node always follows in the first cycle after it.
Every result is checked three ways:

- Conservativeness in exact rational arithmetic (GMP). Every non-empty child
  whose exact box is met by the exact ray (exact ``1/d``) within
  ``[tmin, tcull]`` must pass. The testbench also reports how many passing
  children the exact test rejects. On random nodes without extreme fields
  that is about 7% of the exactly entered ones. A scale field near 255 makes
  ``delta`` huge on every axis, and with those nodes included it is about
  22%. It also counts, without failing, the children culled
  although the exact ray meets their box widened by ``delta``, which is the
  stronger form the specification states. None has been seen.
- Bit-exact agreement with the reference model's ``setup`` (the reciprocal
  fed to the pipe) and ``box_test`` (pass flags, order, codes, offsets and
  entry distances). A build without
  the model kernels fails with "model kernels not available".
- Codes and the malformed flag against the record format.

Note that an origin on a child's stored face never gives that child an entry
distance of zero. Every offset is widened by ``delta`` before it is scaled, so
the near plane of the face axis lies at or below ``-delta * |inv|``
(``-2^-11`` for the unit node and a direction of 1), and the other axes, with
the origin between their planes, are negative as well. An entry of exactly
zero needs the origin ``delta`` outside the face and an exact reciprocal on
the face axis. The testbench checks that those cases give a lane with a zero
distance.

The bound multiplier is also checked on its own against softfloat in
``make test-fp``, as ``doc/arch/fp.rst`` describes. Its bound checker
(``jrt_box_mul_chk``, compiled into that testbench and the top-level model)
asserts that a NaN result is canonical, that a NaN step gives the canonical
NaN, and the results of a zero bound and of an infinite step.

The directed cases cover axis-parallel rays with zero components of either
sign, origins on faces (stored and widened by ``delta``), edges and corners,
rays that graze an edge or corner exactly (also with tmin or the culling
distance at the touching point, and along an edge of the box widened by
``delta``), an entry made of -0 and +0, step overflow with zero bounds on one
to three axes, scale fields 0, 1, 254 and 255, zero-extent boxes, empty
children, every leaf count, malformed meta on each child, instance children
in both spaces and equal entry distances.
Random cases use node scales from ``2^-110`` to ``2^110``, now and then a
scale field of 0, 1, 254 or 255 or a node origin of the largest magnitude,
coherent and random directions with an occasional subnormal component,
origins inside and outside, and aim at points, faces and corners of a child
box. ``make test-box-sweep`` runs a million random cases outside
CI. A failure prints the case seed, the node and ray, and what was expected;
``+case=<seed>`` reruns one case.
