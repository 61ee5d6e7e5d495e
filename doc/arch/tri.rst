Triangle test pipeline
~~~~~~~~~~~~~~~~~~~~~~

``jrt_tri_pipe`` runs the specification's watertight triangle test on one
triangle per cycle. It never stalls and has a fixed latency of 18 cycles, so a
triangle presented in cycle ``n`` leaves in cycle ``n + 18``. The valid bit is
the only reset state, and it travels with the data. The tag is carried
through unchanged, so the leaf path can send whatever it needs to find the ray
again (slot, leaf position, the HIT fields for commit) through ``s_tag``.

We permute the vertices and the origin into the ray's ``(kx, ky, kz)`` frame at
the input register. After that every lane has a fixed meaning and no later
stage needs a multiplexer. Each FP32 operation of the specification is one
``jrt_fp_add`` or ``jrt_fp_mul`` in round-to-nearest-even, in the
specification's order, and nothing is fused or reassociated. This is what
makes the output bit-identical to the reference model.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_valid``
     - in
     - 1
     - A triangle is presented
   * - ``s_tag``
     - in
     - ``TAG_W``
     - Carried to ``m_tag``
   * - ``s_tri``
     - in
     - 512
     - The 64-byte triangle record
   * - ``s_org``
     - in
     - 96
     - Ray origin, x in bits 31:0, y in 63:32, z in 95:64
   * - ``s_axes``
     - in
     - 6
     - ``kx`` in bits 1:0, ``ky`` in 3:2, ``kz`` in 5:4
   * - ``s_shear``
     - in
     - 96
     - ``Sx`` in bits 31:0, ``Sy`` in 63:32, ``Sz`` in 95:64
   * - ``s_ray_flags``
     - in
     - 8
     - Ray flags as in the request
   * - ``s_inst_flags``
     - in
     - 8
     - Instance flags of the current instance, zero in world space
   * - ``m_valid``
     - out
     - 1
     - Result of the triangle presented 18 cycles earlier
   * - ``m_tag``
     - out
     - ``TAG_W``
     - Tag of that triangle
   * - ``m_candidate``
     - out
     - 1
     - Neither missed nor skipped
   * - ``m_t``, ``m_det``, ``m_u``, ``m_v``
     - out
     - 32 each
     - ``T``, ``det``, ``U`` and ``V``
   * - ``m_prim``
     - out
     - 32
     - Primitive ID from the record
   * - ``m_front``
     - out
     - 1
     - Front-facing after the instance flip flag
   * - ``m_opaque``
     - out
     - 1
     - Opacity by the rule order of the specification

``m_t``, ``m_det``, ``m_u``, ``m_v`` and ``m_front`` are meaningful only when
``m_candidate`` is high. ``m_prim`` and ``m_opaque`` are always valid. A
candidate always has finite ``T``, ``U``, ``V`` and a finite nonzero ``det``,
which is what the exact compare in commit relies on.

Pipeline
^^^^^^^^

Cycle ``k`` is the cycle in which a value sits in flops, counted from the
cycle in which the triangle is presented.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Work
   * - 0
     - Frame permutation of v0, v1, v2 and the origin, opacity and the culling
       enables, input register
   * - 1-2
     - ``A, B, C = v - o`` (nine subtractions)
   * - 3-4
     - ``Sx * A[kz]``, ``Sy * A[kz]`` and ``Sz * A[kz]`` for each vertex (nine
       multiplies)
   * - 5-6
     - Sheared ``Ax, Ay, Bx, By, Cx, Cy``
   * - 7-8
     - Edge ownership compares on the sheared points, the six edge products
   * - 9-10
     - ``U``, ``V``, ``W``
   * - 11-12
     - Edge rule (zero on an unowned edge, mixed signs, non-finite),
       ``U + V`` and the three terms of ``T``
   * - 13-14
     - ``det = (U + V) + W`` and ``U*Az + V*Bz``
   * - 15-16
     - ``T``, the ``det`` rule and the facing bit
   * - 17
     - Face and opacity culling, output register

The tie-break compares use ``jrt_fp_cmp``, so ``+0`` and ``-0`` are equal and
a NaN coordinate owns nothing (its edge function is NaN and the triangle is
missed anyway).

Verification
^^^^^^^^^^^^

``make test-tri`` streams about 780,000 triangles with random bubbles and one
mid-stream reset. It checks three things:

- Closed and open meshes are hit exactly once. The meshes are a subdivided
  cube with integer vertices, a level-2 icosphere of radius 3 and an 8 by 8
  heightfield. Rays aim at vertices, edge midpoints and face centres. Many of
  them have a power-of-two major direction component, so the shear is exact
  and edge functions come out exactly zero. Some rays start on the extension
  of a mesh edge. The line of a ray through a convex mesh must enter through
  exactly one front face and leave through exactly one back face (fewer under
  CULL_BACK or CULL_FRONT), each at the float64 distance within ``2^-14 * (1 +
  t)``. Rays that graze an edge or face in float64 are not used.
- The opacity, face culling and NaN or infinity rules hold for every output.
- Every output matches ``jrt::tri_test`` of the reference model bit for bit,
  with the ray records from ``jrt::setup``. If the model's kernels are not
  built in, this check fails with "model kernels not available".

``make test-tri-sweep`` runs eight more seeds with more random rays and is not
part of CI.
