Hit commit
~~~~~~~~~~

``jrt_hit_commit`` takes the triangle pipe's result for one triangle per cycle,
decides whether it beats the ray's best hit, writes HIT or parks the ray (for
a non-opaque winner) and tells the ray buffer what the ray does next. It takes
a decision in every cycle and never asks leaf issue to wait. A resume arrives
on the same input in the slot of its own leaf issue. Work that outlives
the decision is of two sorts. A culling refresh at a leaf end runs through a
fixed pipeline to the done port. A finish or an any-hit record needs three
divides, so the slot joins the commit divide list and waits there until the
divide issue stage starts its job. Finishing rays whose stack ran empty join
the same list. Only a started job holds one of the ``JOBS`` entries (32 by
default), and its results leave through the result port.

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
     - Work left
   * - Non-opaque winner
     - CAND
     - WAIT
     - any-hit job on the divide list
   * - Opaque winner under TERMINATE_ON_FIRST_HIT
     - HIT
     - WAIT
     - finish job on the divide list
   * - Last triangle of the leaf and ``improved``
     - HIT if opaque winner
     - WAIT
     - culling refresh of the new best
   * - Last triangle of the leaf
     - HIT if opaque winner
     - POP
     - none
   * - Otherwise
     - HIT if opaque winner
     - NEXT, with ``improved``
     - none

A resume decides as if it were a triangle that is opaque and wins (accept,
accept and terminate) or loses (ignore), with the CAND record as the
candidate. Accept and terminate counts as TERMINATE_ON_FIRST_HIT. The resume
control matches the resume against the slot handle, context and tag and puts
the ray on its context's leaf list, so the resume waits in the leaf wait
order like any ready ray. Leaf issue sends it down the leaf pipeline without
a lookup, through the triangle pipe as an item whose result is ignored, and it
reaches ``s_tri_*`` with ``s_tri_resume`` set, its decision on
``s_tri_decision``, and the best hit and culling distance read in the cycles
of its own slot. The compare stages carry it like a triangle, and in the
cycle before the decision it reads its CAND record, which the decision takes
in place of the compare's candidate.

That CAND read needs a cycle without a CAND write. Commit writes a parking
candidate to CAND from the compare's verdict in the cycle before its
decision, rather than from the record registers a cycle after it, so the
CAND cycle that the resume's own slot leaves free is the one it reads in.
The park itself (``m_park_valid``) still comes from flops a cycle after the
decision, and it advances the park sequence and joins the divide list. The
write enable comes straight from the last stage of the ratio compares, a
path that has not been synthesized.

The HIT write, the park, the step and the record all come from flops, 5
cycles after the triangle is presented on ``s_tri_*``. The step kinds are 0
NEXT (next triangle of the leaf), 1 POP (leaf end, no refresh, the ray goes to
the stack) and 2 WAIT (the ray stays with commit until its work leaves).

Divide list
^^^^^^^^^^^

``jrt_hit_list`` keeps the slots that wait for divides in arrival order, as a
linked list through a link array of 256 entries of 8 bits. A slot has at most
one divide job, so its own link entry is all the room it needs, and the list
never refuses a slot. Each slot also keeps one bit of job kind in flops: 0 for
a finish, whose numerators are in HIT, and 1 for an any-hit record, whose
numerators are in CAND. Two slots can join in one cycle, the decision first
and then a finishing ray.

A decision joins in the cycle of its HIT write or park, one cycle after the
decision, so the head can be read no earlier than the cycle after the write.
For example, an opaque winner under TERMINATE_ON_FIRST_HIT decided in cycle
``n`` writes HIT and joins in ``n + 1``, can be the head in ``n + 2`` and is
read at the earliest in ``n + 3``.

Jobs and divides
^^^^^^^^^^^^^^^^

The start stage takes the head whenever an entry is free and the stage is
empty or its read goes out in that cycle. The entry is the lowest free one.
A finish reads the finish copy of HIT (``m_hit_rd_*``) and an any-hit job the
job copy of CAND (``m_cand_job_rd_*``). Each copy is written with every write
of its array and has no other reader, so the read goes out in the cycle the
job reaches the start stage (the top level ties ``m_hit_rd_ready`` high).
The record arrives one cycle later and fills the entry. A finish whose HIT
record is empty becomes a MISS and is done at once without the read, because
the ray buffer returns an empty flag per slot on ``s_hit_rd_empty``. Every
other job goes into the divide queue, a FIFO of entry numbers in start order.

The copies are there because a shared read port let the head of the list
wait while the divider idled. Leaf issue reads HIT for every item of the
triangle pipe, resumes included, and when the finish lane shared that port a
finish of a ray with a hit found a free cycle only now and then (the sphere
scene of ``make measure-throughput`` kept up to 201 jobs on the list with the
divider busy in 79% of the cycles). An any-hit job's CAND read in the same
way waited for a cycle with neither a park nor a resume, and a run of parks
and resumes could hold it for hundreds of cycles.

The issue stage takes one job at a time from the divide queue and sends its
three divides in the order t, u, v. The divide tag is ``{2'b0 padding,
operand, job}`` with the operand (0 t, 1 u, 2 v) in bits ``JOB_W+1:JOB_W`` and
the job in bits ``JOB_W-1:0``. Quotients overwrite their numerators as they
come back, in any order, and one per cycle is accepted without a ready. An
entry is done when its third quotient is back.

A job's wait in the list is the time the jobs ahead of it take to start. A job
holds its entry only from its start to its result, so the list drains at
commit's share of the divider, one job per 6 cycles while setup keeps its
half of the pool busy and one per 3 cycles while it does not. The rays of a
context on the list count against its setup limit in ``jrt_intake``, so a
context whose rays wait here is admitted no faster than the list drains. The
wait budget of the specification gives the bound.

Culling bound
^^^^^^^^^^^^^

The divider is the bottleneck of hitting rays, so the culling refresh does
without it. The decision stage hands the best hit's ``T`` and ``det``, the
old culling distance and the slot to ``jrt_hit_bound``, which computes the
culling bound ``B`` of the specification (section Culling distance). The
smaller of ``B`` and the old distance goes out on the done port from a
register.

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

A refresh therefore leaves on the done port six cycles after its decision,
whatever the divider is doing. It holds no entry and has nowhere to wait, so
the done port must take it in the cycle it is offered, which the leaf side
does (``s_done_ready`` is tied high there). The bound is never below ``T / det`` and at most about
0.5% above it, and candidates are still compared exactly, so only pop and box
culling get slightly weaker and the closest hit does not change.

``jrt_hit_recip`` holds the 256 entries ``R[i] = ceil(2^20 / (256 + i))`` as a
case statement. It is generated, and its first line says so. To regenerate
it we run ``python3 scripts/jrt_recip_table.py > rtl/jrt_hit_recip.v``.

Results
^^^^^^^

A done entry waits until the result port takes it. The port picks among the
done entries round robin and holds its choice while valid is high and ready is
low. The entry is freed when the result is taken. The result unit keeps a
list per core port with room for every slot, so ``m_res_ready`` is low only
while the end queue of rays ending without commit takes its turn, and for
one more cycle when a replaced ANYHIT record leaves its port list. A result
therefore waits at most 2 cycles, and a core that stops taking results holds
no entry of commit.

Checks
^^^^^^

Commit has no ready on its triangle input, so it takes a decision in every
cycle by construction. ``jrt_hit_commit_chk`` asserts that the done port
never waits (``done_never_waits``), that a resume is never a candidate
(``resume_not_candidate``), that a resume finds its slot parked (``resume_of_parked``), that no CAND write meets a
parked slot (``parked_cand_kept``) and that every CAND write is followed by
its park two cycles later and every park by its write (``cand_write_parks``,
``park_written``). On the list it keeps a shadow ring and asserts one job
per slot (``one_job_per_decision``, ``one_job_per_finish``), that a slot
joins only while it is neither on the list nor holding an entry and that the
two joins of a cycle name different slots (``slot_on_list_once``), start in
joining order (``list_in_order``, ``list_not_lost``) and that the head starts
whenever an entry and the start stage are free (``list_head_starts``). It
also asserts that a CAND read never meets a CAND write, that a job's HIT
read never meets a write of its slot and that a finish which reads HIT finds
a hit there, as its empty flag said (``hit_flag_matches``). At the end of a simulation it prints
the longest wait from joining to start per kind and the longest list as
``commit-list: finish max=<cycles> anyhit max=<cycles> length
max=<slots>``.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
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
   * - ``s_tri_resume``, ``s_tri_decision``
     - in
     - 1, 2
     - The item is a resume, never a candidate, with its decision (0 ignore,
       1 accept, 2 accept and terminate)
   * - ``s_fin_valid``, ``s_fin_slot``
     - in
     - 1, 8
     - Ray whose stack ran empty, joins the divide list, no ready
   * - ``m_hit_rd_valid``, ``m_hit_rd_ready``, ``m_hit_rd_slot``
     - out, in, out
     - 1, 1, 8
     - HIT read of a finish job on the finish copy, ready high at the top
       level
   * - ``s_hit_rd_empty``
     - in
     - 1
     - Empty flag of the HIT record at ``m_hit_rd_slot``, valid whether or
       not the read is asked for
   * - ``s_hit_rd_valid``, ``s_hit_rd_data``
     - in
     - 1, 256
     - The HIT record, one cycle after the read is taken
   * - ``m_cand_rd_valid``, ``m_cand_rd_slot``
     - out
     - 1, 8
     - CAND read of a resume, never in a cycle of ``m_cand_valid``
   * - ``s_cand_rdata``
     - in
     - 256
     - The CAND record, one cycle after the read
   * - ``m_cand_job_rd_valid``, ``m_cand_job_rd_slot``
     - out
     - 1, 8
     - Read of an any-hit job on the job copy of CAND, no ready
   * - ``s_cand_job_rdata``
     - in
     - 256
     - The record from the job copy, one cycle after the read
   * - ``m_cand_valid``, ``m_cand_slot``, ``m_cand_record``
     - out
     - 1, 8, 193
     - Write a parking candidate to CAND, a cycle before its decision
   * - ``m_hit_valid``, ``m_park_valid``
     - out
     - 1 each
     - Write the record to HIT, or park the ray, valid only
   * - ``m_rec_slot``, ``m_rec_t`` to ``m_rec_front``
     - out
     - 8, 32 or 1
     - The record (T, det, U, V, primitive ID, instance ID, front)
   * - ``m_step_valid``, ``m_step_slot``, ``m_step_kind``,
       ``m_step_improved``
     - out
     - 1, 8, 2, 1
     - Next step of the ray, valid only, one per triangle or resume
   * - ``m_list_join_valid``
     - out
     - 1
     - A decision joins the divide list with the slot on ``m_rec_slot``
   * - ``m_list_take_valid``, ``m_list_take_slot``
     - out
     - 1, 8
     - The list head takes an entry, for the setup counts of ``jrt_intake``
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
     - Leaf end after a refresh: write the culling distance, then pop. Ready
       must be high whenever valid is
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
20-cycle path from leaf issue to ``s_tri_valid``, a divider model with random
acceptance and a latency of 9 to 20 cycles, random ready on the result port,
a HIT read lane that is always ready, as the finish copy is, random resume
decisions and one reset in mid-traffic. A ray whose ANYHIT result has been taken becomes ready again 1
to 30 cycles later and is issued as a resume in its turn. HIT and CAND are
modelled as arrays that commit writes and its jobs and resumes read back a
cycle later, and HIT starts empty for every ray. The
candidates are small rationals in both signs, some scaled into the subnormal
or the top exponent range, so equal distances, ``t`` exactly at ``tmin`` and
``tmax``, negative ``t`` and empty bests are frequent. Expected wins come from
exact ``__int128`` cross products in the testbench, and the culling refresh
from ``cull_bound.h``. The testbench counts the divides and checks that only
finishes with a hit and any-hit records ask for them, three each.

A second phase of 34 rounds with 160 to 249 rays issues a triangle or a
resume in every cycle that has a free ray while finishes keep arriving. In every
other round half of the rays have a single triangle, in the last two of every
four rounds finishing rays are held back and let in as bursts (48 cycles in
256), and in the last of every four the divider model and the result port
take one request in eight, so the entries fill and the list grows. A last
phase of four rounds with 200 to 249 rays makes every triangle a non-opaque
candidate closer than all before it on its ray, so every triangle wins and
parks, the resume decisions are ignore or accept, and leaf issue runs in
every cycle that has a free ray. The testbench checks that every triangle of
that phase won and parked and that every ray ends with its expected result.
On seed 1 it prints:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Saturated phase, cycles with a triangle or a resume
     - 52,591 of 76,362
   * - Longest wait of a finishing ray from joining to its HIT read
     - 1,318 cycles
   * - Longest wait of a ready resume for its issue
     - 195 cycles
   * - Parking phase, triangles won and parked
     - 9,929 of 9,929, in 50,772 cycles
   * - Longest list wait (checker), finish and any-hit
     - 1,317 and 1,159 cycles
   * - Longest list (checker)
     - 196 slots

These waits are those of rays that are already traversing and finish
together, with nothing in front of the module to hold them back, and in the
slow rounds with a divider that takes one divide in eight. They are the
burst row of the wait budget, not the bound of a list that admission paces.

The resume's wait in this testbench is that of the testbench's own rotation
over ready rays. Its bound in the design comes from the leaf wait order and
is checked at the top level against the wait budget of the interface document.

The testbench also checks ``jrt::compare_ratio`` of the reference model
against its own exact order. ``make test-commit-sweep`` runs eight more seeds
and is not part of CI. On seeds 2 to 9, before the finish lane had its own
copy of HIT, the longest list wait was 1,751 cycles and the longest list 246
slots.
