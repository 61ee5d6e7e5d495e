Jonkoping-RTU verification
==========================

The block is checked against one transaction-level reference model, written
in C++ from the specification alone, which predicts every result bit for bit.
Two independent checks back the model: softfloatpy checks every divide it
performs, and a NumPy float64 brute-force intersector checks its closest hits
within the specification's tolerance. The hardest units (FP primitives,
divider, box and triangle pipes, commit, cache, stack) also have testbenches
of their own, whose expected values come from softfloatpy, exact rational or
GMP arithmetic, or the model's kernels.

Every test runs on fixed seeds with random initial state and assertions on,
prints ``<name>: N passed, M failed`` and prints its seed and the failing case
on a failure. ``make test`` runs all of them, several at a time.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``test-fp``
     - Add, subtract, multiply, compare and min/max against softfloatpy,
       special classes crossed pairwise and 100,000 random pairs per mode
   * - ``test-div``
     - Divider pool against softfloatpy, 200,000 random pairs and every
       special class, throughput, latency and fairness between requesters
   * - ``test-setup``, ``test-inst``
     - Setup and the instance transform against the model's kernels
   * - ``test-box``
     - Box pipe against exact GMP arithmetic (no entered box culled) and bit
       for bit against the model's box test
   * - ``test-tri``
     - Closed meshes hit exactly once at shared edges and vertices, culling,
       opacity, and bit for bit against the model's triangle test
   * - ``test-commit``
     - Exact compares, ties, tmin and tmax boundaries, culling refresh,
       finish, park and resume
   * - ``test-intake``, ``test-regs``, ``test-result``
     - Admission at every quota boundary, every register and refused write
       through the C register header, result formatting and per-port
       backpressure
   * - ``test-sched``, ``test-stack``
     - DWRR shares, escalation and the wait bound; the stack with spill and
       fill against an unbounded model through the real AXI master
   * - ``test-cache``
     - Node cache and AXI master against an AXI slave model, the review
       cases and every counterexample of the protocol models
   * - ``test-model``
     - The model's soft-float against softfloatpy, its traversal against brute
       force, float64 agreement and logged divides
   * - ``test-axi-model``
     - The harness's AXI slave memory model on its own
   * - ``test-top``, ``test-top-share``, ``test-top-isolation``
     - The whole block through its ports against the model: random scenes,
       watertight meshes, axis-parallel rays, admission, backpressure, AXI
       errors, reset, registers, drain, resume, deep stacks with late write
       responses, weighted shares and isolation
   * - ``test-top-saturated``
     - Box shares of weights 1, 2, 3 and 6 on saturated cores over one
       10,000-cycle window, with every result checked against the model
   * - ``test-top-deepshare``
     - Box shares of weights 15 and 1 on saturated cores over deep chains
       that spill, in four 10,000-cycle windows
   * - ``test-top-capreset``
     - A context reset after the context's AXICAP is written to 0 with a read
       outstanding and a spill staged, while another context fills

Deliberate test bugs are listed in ``dv/mutants.tsv`` and run by ``make
mutants``. The protocol models of the cache and stack run under ``make
model``. Measurements of the requirements' targets are separate targets
outside CI, described below.

.. include:: arch/model.rst
.. include:: arch/harness.rst
.. include:: arch/measure.rst
