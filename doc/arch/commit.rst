Hit commit
~~~~~~~~~~

``jrt_hit_commit`` takes the triangle pipe's result for one triangle per cycle,
decides whether it beats the ray's best hit, writes HIT (or CAND for a
non-opaque winner) and tells the ray buffer what the ray does next. Work that
outlives the decision becomes a job: the culling refresh at a leaf end, the
finish of a ray and the any-hit record of a parked ray. Jobs wait in a table
of ``JOBS`` entries (32 by default). A refresh gets its culling bound from a
short pipeline, and the other jobs wait while the divider pool computes their
quotients. Refreshes leave through the done port and the others through the
result port.

Compare
^^^^^^^

``jrt_hit_cmp`` compares ``T/det`` with the best hit's ``T/det`` (or with
``tmax/1`` when the best is empty) and with ``tmin/1``. Each compare is a
``jrt_hit_ratio``, which normalizes the four significands (subnormals
included), forms the two cross products of 24 by 24 bits as two 24 by 12
halves, adds the halves and compares the products with the exponent sums. The
products of normalized significands lie in ``[2^46, 2^48)``, so an exponent
gap of two or more decides without looking at the products. Zero and infinity
are ranked separately and the signs are applied last, so ``+0`` and ``-0``
are equal. The candidate wins when it is a candidate, is not below ``tmin``,
and is either at most ``tmax`` (empty best) or below the best, or equal with a
lower primitive ID, or equal with the same primitive ID and a lower instance
ID. ``jrt_hit_cmp`` has a latency of 4 cycles and no state other than its
valid chain, so consecutive items may belong to different rays.

Decision
^^^^^^^^

In the cycle after the compare, the decision stage picks one of these
outcomes. ``improved`` is the ray's best-improved-in-leaf bit or-ed with an
opaque win.

.. list-table::
   :header-rows: 1

   * - Case, first match
     - HIT or CAND write
     - Step
     - Job
   * - Non-opaque winner
     - CAND
     - WAIT
     - ANYHIT (t, u, v)
   * - Opaque winner under TERMINATE_ON_FIRST_HIT
     - HIT
     - WAIT
     - FINISH (t, u, v)
   * - Last triangle of the leaf and ``improved``
     - HIT if opaque winner
     - WAIT
     - REFRESH (culling bound of the new best)
   * - Last triangle of the leaf
     - HIT if opaque winner
     - POP
     - none
   * - Otherwise
     - HIT if opaque winner
     - NEXT, with ``improved``
     - none

A resume enters the same decision stage as if it were a triangle that is
opaque and wins (accept, accept and terminate) or loses (ignore), with the
CAND record as the candidate. Accept and terminate counts as
TERMINATE_ON_FIRST_HIT. The ray buffer matches the resume against the slot
handle, context and tag before it reaches commit.

The HIT and CAND writes, the step and the record all come from flops, 5
cycles after the triangle is presented on ``s_tri_*``. The step kinds are 0
NEXT (next triangle of the leaf), 1 POP (leaf end, no refresh, the ray goes to
the stack) and 2 WAIT (the ray stays with commit until its job leaves).

Jobs and divides
^^^^^^^^^^^^^^^^

A job holds the slot, the three numerators, ``det``, the IDs, the facing bit
and the old culling distance. Quotients overwrite their numerators as they
come back. Decision jobs take the lowest free entry and finish requests the
highest, and each kind of job is queued once in its own FIFO. The issue stage
takes one job at a time, alternating between the two FIFOs, and sends its
three divides in the order t, u, v. REFRESH jobs never enter these FIFOs. The divide
tag is ``{2'b0 padding, operand, job}`` with the operand (0 t, 1 u, 2 v) in
bits ``JOB_W+1:JOB_W`` and the job in bits ``JOB_W-1:0``. Quotients may come
back in any order and one per cycle is accepted without a ready.

A finish request with an empty best is a MISS job that needs no divide.

Culling bound
^^^^^^^^^^^^^

The divider is the bottleneck of hitting rays, so the culling refresh does
without it. The decision stage hands the best hit's ``T`` and ``det``, the
old culling distance and the job number to ``jrt_hit_bound``, which computes
the culling bound ``B`` of the specification (section Culling distance) and
writes the smaller of ``B`` and the old distance into the job's ``t`` field.
The job is then finished and leaves through the done port like before.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Unpack ``T`` and ``det`` with ``jrt_hit_unpack`` (subnormals
       normalized), classify the special operands, subtract the exponents
   * - 2
     - Look up ``R[i]`` in ``jrt_hit_recip`` and round ``MT`` up to ``A``
   * - 3
     - Multiply ``A * R[i]``, 13 by 13 bits
   * - 4
     - Place the product's leading one (bit 22, 23 or 24), shift a subnormal
       result right and round it up, overflow to +inf, special results
   * - 5
     - FP32 compare with the old culling distance, write the smaller

A refresh job is therefore finished six cycles after its decision, whatever
the divider is doing. The bound is never below ``T / det`` and at most about
0.5% above it, and candidates are still compared exactly, so only pop and box
culling get slightly weaker and the closest hit does not change.

``jrt_hit_recip`` holds the 256 entries ``R[i] = ceil(2^20 / (256 + i))`` as a
case statement. It is generated, and its first line says so. To regenerate
it we run ``python3 scripts/jrt_recip_table.py > rtl/jrt_hit_recip.v``.

Results
^^^^^^^

A finished job waits until its output port takes it. Each port picks among
its finished jobs round robin and holds its choice while valid is high and
ready is low.

Room and turns
^^^^^^^^^^^^^^

A triangle in the tri pipe cannot wait, so leaf issue must reserve a job entry
for it. ``s_issue`` takes a reservation in the cycle a triangle is issued. The
reservation is returned when the triangle reaches the decision stage, and
turns into the job if the triangle needs one. Issue at the full rate of one
triangle per cycle therefore needs ``JOBS`` above the issue-to-decision
latency (about 25 cycles with the leaf read, the tri pipe and the compare).

Finish requests and resumes come first, so that a stream of triangles can
never hold them off. We count ``spare``, the entries that are neither busy nor
reserved, and give them out in this order:

1. A finish request takes an entry whenever ``spare`` is nonzero.
2. A resume that has no entry yet books one when an entry is left after the
   finish. Booking takes a reservation like a triangle does and holds
   ``m_room`` low in that cycle.
3. ``m_room`` is high only when two entries would still be spare after the
   finish, and no resume books.

The cycle in which the resume booked has no triangle issued, so it reaches
the decision stage as a cycle without a compare result one issue-to-decision
latency later. A booked resume is taken in the first cycle without a compare
result, which is never later than that. If the resume is withdrawn before it
is taken, the booking is returned.

The bounds that follow, and that the specification states, are:

- a finish request is taken in every cycle in which ``spare`` is nonzero,
- a resume books in every cycle in which ``spare`` exceeds the finish's need,
- a booked resume is taken within 32 cycles (the issue-to-decision latency is
  24 cycles in the unit testbench),
- leaf issue leaves two entries spare, so a finish or a resume has to wait
  for an entry only when two others arrived within one issue-to-decision
  latency, or when every entry holds a job that waits for its divides or its
  output port.

``jrt_hit_commit_chk`` asserts the first three as ``finish_takes_free_entry``,
``leaf_yields_to_resume`` with ``leaf_keeps_two_spare``, and
``resume_turn_bound`` (parameter ``RSM_TURN``, 32). At the end of a
simulation it prints the longest waits as ``commit-turn: finish max=<cycles>
resume max=<cycles> booked max=<cycles>``.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_room``
     - out
     - 1
     - Leaf issue may issue a triangle this cycle
   * - ``s_issue``
     - in
     - 1
     - A triangle was issued (only when ``m_room`` is high)
   * - ``s_tri_valid``
     - in
     - 1
     - Triangle result, valid only
   * - ``s_tri_slot``
     - in
     - 8
     - Slot of the ray
   * - ``s_tri_candidate``, ``s_tri_t``, ``s_tri_det``, ``s_tri_u``,
       ``s_tri_v``, ``s_tri_prim``, ``s_tri_front``, ``s_tri_opaque``
     - in
     - 1 or 32
     - The tri pipe outputs
   * - ``s_tri_inst``
     - in
     - 32
     - Instance ID, 0xFFFFFFFF outside any instance
   * - ``s_tri_best_empty``, ``s_tri_best_t``, ``s_tri_best_det``,
       ``s_tri_best_prim``, ``s_tri_best_inst``
     - in
     - 1 or 32
     - The ray's best hit as read from HIT at leaf issue
   * - ``s_tri_tmin``, ``s_tri_tmax``, ``s_tri_cull``
     - in
     - 32 each
     - Ray distances and the current culling distance
   * - ``s_tri_flags``
     - in
     - 8
     - Ray flags (only TERMINATE_ON_FIRST_HIT is used)
   * - ``s_tri_last``, ``s_tri_improved``
     - in
     - 1 each
     - Last triangle of the leaf, best improved earlier in the leaf
   * - ``s_rsm_valid``, ``s_rsm_ready``
     - in, out
     - 1 each
     - Matched resume
   * - ``s_rsm_slot``, ``s_rsm_decision``
     - in
     - 8, 2
     - Slot and decision (0 ignore, 1 accept, 2 accept and terminate)
   * - ``s_rsm_t`` to ``s_rsm_front``
     - in
     - 32 or 1
     - The CAND record (T, det, U, V, primitive ID, instance ID, front)
   * - ``s_rsm_best_t``, ``s_rsm_best_det``, ``s_rsm_cull``, ``s_rsm_flags``,
       ``s_rsm_last``, ``s_rsm_improved``
     - in
     - 32, 8 or 1
     - Ray state as for a triangle, with ``last`` for the parked triangle
   * - ``s_fin_valid``, ``s_fin_ready``
     - in, out
     - 1 each
     - Finish request from the stack
   * - ``s_fin_slot``, ``s_fin_empty``, ``s_fin_t`` to ``s_fin_front``
     - in
     - 8, 1, 32 or 1
     - Slot and the ray's HIT record
   * - ``m_hit_valid``, ``m_cand_valid``
     - out
     - 1 each
     - Write the record to HIT or to CAND, valid only
   * - ``m_rec_slot``, ``m_rec_t`` to ``m_rec_front``
     - out
     - 8, 32 or 1
     - The record (T, det, U, V, primitive ID, instance ID, front)
   * - ``m_step_valid``, ``m_step_slot``, ``m_step_kind``,
       ``m_step_improved``
     - out
     - 1, 8, 2, 1
     - Next step of the ray, valid only, one per triangle or resume
   * - ``m_div_valid``, ``m_div_ready``, ``m_div_a``, ``m_div_b``,
       ``m_div_tag``
     - out, in, out
     - 1, 1, 32, 32, 12
     - To ``s_commit_*`` of ``jrt_div_pool``
   * - ``s_div_valid``, ``s_div_q``, ``s_div_tag``
     - in
     - 1, 32, 12
     - From ``m_commit_*`` of ``jrt_div_pool``, no ready
   * - ``m_done_valid``, ``m_done_ready``, ``m_done_slot``, ``m_done_cull``
     - out, in, out
     - 1, 1, 8, 32
     - Leaf end after a refresh: write the culling distance, then pop
   * - ``m_res_valid``, ``m_res_ready``, ``m_res_slot``, ``m_res_status``
     - out, in, out
     - 1, 1, 8, 4
     - Result toward the result unit, status HIT, MISS or ANYHIT
   * - ``m_res_t``, ``m_res_u``, ``m_res_v``, ``m_res_prim``, ``m_res_inst``,
       ``m_res_front``
     - out
     - 32 or 1
     - Result fields, zero for MISS

An ANYHIT result means that the ray is parked. The result unit adds the tag,
context and slot handle from the ray's control state.

Verification
^^^^^^^^^^^^

``make test-commit`` first runs the culling bound on its own build of
``jrt_hit_bound``. It sends 1,001,393 pairs (``T``, ``det``) with random gaps:
1,393 directed pairs (a grid of 24 special values against each other, the
example of the specification, the overflow boundary and every table index at
both edges) and a million random pairs from twelve classes. The classes are
random bit patterns, random finite values, positive values, ``det`` near the
smallest normal, subnormal ``T`` and ``det``, zero ``T``, results near the
overflow and the subnormal boundary, equal significands, significands at the
table and rounding edges, and very large and very small ratios. Every bound
must equal an independent integer implementation of the rule in
``dv/unit/commit/cull_bound.h``, must not be below ``T / det`` and must
meet the stated error bound, both checked exactly with GMP. The run prints
the largest excess of a normal bound (4.66 * 2^-10 on seed 1, against the
proven 5 * 2^-10).

It then runs 1,500 rounds of 8 to 47 rays. Each ray walks one to
four leaves of one to eight crafted candidates through the module, with a fixed
20-cycle path from ``s_issue`` to ``s_tri_valid``, a divider model with random
acceptance and a latency of 9 to 20 cycles, random ready on the result and
done ports, random resume decisions and one reset in mid-traffic. The
candidates are small rationals in both signs, some scaled into the subnormal
or the top exponent range, so equal distances, ``t`` exactly at ``tmin`` and
``tmax``, negative ``t`` and empty bests are frequent. Expected wins come from
exact ``__int128`` cross products in the testbench, and the culling refresh
from ``cull_bound.h``. The testbench counts the divides and checks that only
finishes with a hit and any-hit records ask for them, three each. A last
phase of 34 rounds with 160 to 249 rays issues a triangle in every cycle
that has room while finishes and resumes keep arriving. In every other round
half of the rays have a single triangle, in the last two of every four rounds
finishes are held back and offered in bursts (48 cycles in 256), and in the
last of every four the divider model and the result port take one request in
eight, so the table fills with jobs. On seed 1 the longest waits are 31 cycles
for a finish, 59 for a resume and 23 for a booked resume. The testbench also
checks ``jrt::compare_ratio`` of the reference model against its own exact
order. ``make test-commit-sweep`` runs eight more seeds and is not part of
CI.
