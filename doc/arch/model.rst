Reference model and scene generator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model predicts, bit for bit, every result the block returns for
one ray: the ANYHIT records in order and the final record. It is written from
the specification alone and follows its Traversal and Arithmetic sections step
by step, one ray at a time, with no notion of cycles, slots or caches. Timing
never changes a result, except after a context error, where the model gives
the set of allowed statuses instead of one answer.

The model sits in ``dv/model`` and has three layers. ``jrt_softfloat`` is a
small FP32 library on ``uint32_t`` bit patterns in integer arithmetic, with
add, sub, mul and div in RNE, RD and RU, subnormals, and the canonical NaN
``0x7FC00000``. ``jrt_kernels`` builds the specification's operations from it:
``setup``, ``box_test``, ``tri_test``, ``compare_ratio``, ``cull_bound``, ``cull_refresh``,
``round_entry_rd19`` and ``instance_transform``. The unit testbenches of the
box, triangle and transform pipes link these two files and nothing else.
``jrt_model`` adds the traversal. Everything is compiled with
``-ffp-contract=off``, and the host FPU takes no part in any result.

Using the model
^^^^^^^^^^^^^^^

A harness fills a ``jrt::Memory`` with 64-byte records, builds one
``jrt::Model`` on it and asks for one prediction per ray.

.. code-block:: c++

    jrt::Model model(image.memory);
    jrt::ContextConfig context;
    context.root = image.root;
    jrt::RayRequest ray = jrt::RayRequest::make(org, dir, tmin, tmax, tag, ctx, flags, mask);
    jrt::Prediction p = model.predict(context, ray,
        [](const jrt::ResultRecord &candidate, unsigned index) { return 1u; });

.. list-table:: Model interface
   :header-rows: 1

   * - Item
     - Meaning
   * - ``RayRequest``
     - The two request beats as eight 32-bit words each, word 0 at bits 31:0
   * - ``ContextConfig``
     - Root pointer, spill base and the context state seen at admission
   * - ``DecisionFn``
     - Called for every ANYHIT record with its index; returns 0 ignore, 1
       accept or 2 accept and terminate
   * - ``Prediction::anyhits``
     - ANYHIT records in the order the block must send them
   * - ``Prediction::final``
     - The final record; ``encode`` gives the two result beats
   * - ``Prediction::reads``
     - Addresses of every node, triangle and instance record the ray needs
   * - ``Prediction::spills``
     - The blocks the ray writes to spill memory in staging order, each with
       its index and eight entries in the memory format
   * - ``Prediction::allows_after_error``
     - True for the predicted record, or for MEM_ERROR or ABORTED with every
       hit field zero, which is what a ray of a context in ERROR may return
   * - ``ModelOptions``
     - Addresses that answer with an AXI error, whether an unmapped record is
       an error, and a step-by-step trace

The slot and park sequence of an ANYHIT handle depend on allocation, so the
model leaves them zero and the scoreboard compares them separately. RETRY
depends on occupancy and is not predicted either. A ray of a context that is
not RUNNING at admission is predicted REJECTED, after the validity checks.

Scenes and BVHs
^^^^^^^^^^^^^^^

``dv/scene`` generates scenes from a seed and builds their BVHs. The
generator has its own random stream and uses only IEEE-754 arithmetic and
square roots, which are correctly rounded on every host, so a seed gives the
same scene everywhere. The grid's height function is built from parabolas
instead of sines and cosines, and rotations come from random unit
quaternions, because the C library's sin and cos differ in their last bits
between hosts.

.. list-table:: Scene kinds
   :header-rows: 1

   * - Kind
     - Content
   * - ``soup``
     - Random triangles of mixed sizes
   * - ``grid``
     - A displaced 64 x 32 grid of 4,096 triangles for coherent primary rays
   * - ``closed``
     - One convex closed mesh, consistently wound, with shared vertices: a
       subdivided box for even seeds and an icosphere for odd seeds
   * - ``axis``
     - Boxes whose faces lie on coordinate planes at multiples of 0.5
   * - ``deep``
     - One wide triangle per level, built as a chain for deep stacks
   * - ``sphere``
     - A tetrahedron subdivided five times (4,096 triangles) with its
       vertices pushed onto a bumpy sphere of radius 8, closed but not convex
   * - ``instanced``
     - Three BLASes (soup, icosphere, grid patch) under 14 instances with
       random rotations, scales, mirrors, masks and flags, plus world
       triangles in the TLAS

The builder makes a four-wide tree by repeatedly splitting the child with the
largest area times count, with a 16-bin SAH on centroids, until a node has
four children. Leaves hold 1 to ``max_leaf`` triangles (at most 8), and an
instance is always a child of its own. In chain mode every node keeps the
three farthest items along z as leaves and the rest as child 0, so a ray
along +z pushes all but one of N triangles.

Each node axis gets the smallest exponent ``e`` such that
``N = floor(lo / s) * s`` (with ``s = 2^(e-127)``) is below ``2^24 * s`` in
magnitude and ``N + 255 * s`` reaches the union's upper bound. Bounds are
rounded outward, and the builder then checks exactly (every term is a
multiple of ``s`` below ``2^26 * s``, so double arithmetic is exact) that each
quantized child box contains its child, and fails the build if one does not.
Instance boxes are the BLAS box mapped to world through the inverted matrix
and padded by 0.1% of their largest coordinate.

``jrt_scene_tool --kind grid --seed 3 --out build/scene/grid`` writes the
memory image (one line per record: address and 128 hex digits, the format
``Memory::load`` reads), a record dump for debugging and a scene text for the
float64 checker.

Checks
^^^^^^

``make test-model`` runs every check below and ends with
``model: N passed, M failed``. It takes about 40 seconds on one core after
the build. ``make test-model-long`` repeats the traversal, float64 and divide
checks with four times the rays on the seeds in ``MODEL_SEEDS``.

.. list-table::
   :header-rows: 1

   * - Check
     - What must hold
   * - Soft-float (``check_softfloat.py``)
     - 100,000 operand pairs per operation and rounding mode, biased toward
       specials, subnormals, overflow and cancellation, equal softfloatpy's
       result (any NaN must be ``0x7FC00000``), and ``compare_ratio`` equals
       the exact rational compare. On 100,000 further pairs ``cull_bound``
       equals a second, integer implementation of the culling bound rule, is
       never below the exact quotient, and never exceeds it by more than the
       specification's error bound
   * - Kernels (``jrt_kernel_test``)
     - Directed setup, box, triangle, rounding and compare cases
   * - Traversal (``jrt_model_check``)
     - On 16 scene and ray mixes, the model's result equals a loop over all
       triangles and instances with the same ``tri_test`` and
       ``compare_ratio``, bit for bit in every field. Rays through edges and
       vertices of a closed convex mesh give exactly two candidates. Directed
       cases cover BVH_ERROR, MEM_ERROR, masks, validity, any-hit sequences,
       TERMINATE_ON_FIRST_HIT and the stack limit (264 pushes pass, 265
       overflow)
   * - Float64 (``check_float64.py``)
     - A NumPy brute-force intersector agrees with every closest-hit ray as
       the specification's "Checking against float64" section states. The
       disagreements it allows are printed
   * - Divides
     - Every distinct divide the model performed during the traversal run is
       checked against softfloatpy

The ray mixes include coherent primary rays, random rays aimed at triangles,
axis-parallel rays with one or two zero components, rays through edges and
vertices, origins on triangle edges and vertices with ``tmin`` zero, origins
on quantized child box faces, and random culling, opacity, mask and range
settings. The any-hit decision in these runs is a hash of the primitive and
instance IDs, so the brute-force loop can leave out the ignored candidates.

Two kinds of ray are checked against the brute-force loop but not against
float64. Rays under TERMINATE_ON_FIRST_HIT or accept and terminate need not
return the closest hit. Axis-parallel and box-face rays in scenes whose faces
lie on coordinate planes often start inside a triangle with ``tmin`` zero, where FP32 and float64 disagree
about a hit at ``t`` near zero far from any edge. The float64 section allows
no such disagreement, so these rays stay out of that check until it does.

Readings of the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Where the specification leaves a choice open, the model takes the reading
below.

.. list-table::
   :header-rows: 1

   * - Point
     - Model
   * - Children with equal entry distance
     - Sorted on the entry before the 19-bit rounding, ties by child index
   * - Max and min of zeros of both signs
     - -0 is ordered below +0, so the entry of +0 and -0 is +0
   * - Scale field 255
     - ``s`` is the exact 2^128 and the products are rounded once
   * - All plane distances NaN
     - Entry -inf and exit +inf, so the child is kept
   * - Malformed node
     - BVH_ERROR when the node is read, whether or not the bad child passes
   * - Malformed instance record
     - BVH_ERROR when the record is read, before the mask test
   * - Instance transform input
     - The request's origin and direction, before the subnormal flush
   * - Addresses
     - ``base + 64 * offset`` wraps at 48 bits
   * - Fill timing
     - A block is read back when a pop finds the ring empty
