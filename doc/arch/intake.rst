Ray intake
~~~~~~~~~~

``jrt_intake`` takes rays from the four request ports, refuses the ones that
cannot be admitted, decides the admissions and allocates ray slots. Each port
(``jrt_intake_port``) collects the two beats of a ray, computes the validity
checks of the specification as beat 1 arrives, and keeps up to two assembled
rays in a small queue, so a core can stream at one beat per cycle. In every
cycle each port looks at its own head ray and either refuses it at once
(INVALID, REJECTED or RETRY, on its own result lane) or offers it for
admission. One offered ray per cycle is picked and checked again in a
two-stage pipeline while it stays at its port's head. An admitted ray leaves
through the admission queue toward the REQ array and then joins its context's
setup list.

We moved the refusals out of the admission pipeline because under saturation
refused rays used to take the one decision per cycle. With four cores
resending RETRY rays, admissions ran at the rate of refusals and the weights
stopped mattering. Now a refusal costs nothing but its own port's cycle.

Refusals and the per-context view
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A port decides on its head with a registered view of every limit, one bit per
context, computed in the cycle before from the counts at its start. The view
contains the slot maximum, the reservations, the slot share, the setup list
share and the pacing credit. A port whose head is INVALID, whose context is not
RUNNING or whose context's view bit is low pops the ray and registers its
result on its lane of ``m_imm_*``. The four ports do this in parallel, so all
four lanes can carry a result in one cycle.

A stale view can only do two things. It can refuse a ray that the exact counts
would have admitted, which is allowed because RETRY is always legal. Or it can
offer a ray that the exact check then refuses, and that ray simply stays at
the head. A view is never more than two cycles behind the counts.

Admission pipeline
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0 (pick)
     - Among the offered heads (view bit high, room in the admission queue
       for every ray in the pipeline, ``res_room``), a head that lost a race
       goes first, then the context after the last one picked, then the
       port after the last one picked. The ray stays in its port queue, and
       the port is busy until stage 2
   * - 1 (stage 1)
     - Exact limit check for the picked ray's context, twice: on the counts
       at the start of the cycle and as if the ray now in stage 2 is admitted
   * - 2 (stage 2)
     - The variant is chosen by whether the previous ray was admitted. An
       admitted ray is popped from its port, gets the lowest free slot and is
       written to the admission queue, and the counts are updated. A ray
       that fails stays at its head, marked as having lost
   * - 3
     - Held counts and ``free_slots`` show the admission, which can leave
       the admission queue from this cycle

The picked ray is not copied into the pipeline. Stages 1 and 2 carry only its
port and context, and stage 2 reads the request fields from the port's head,
which cannot change while the port is busy.

Two ports racing for the last slot of a context look like this. Both heads
are offered in cycle 0 and the one on port 0 is picked. Port 1's head is
picked in cycle 1, because the view does not yet show port 0's admission. In
cycle 2 port 0's ray is admitted, and port 1's ray fails its stage 1 check
(the "after" variant sees the admission). It fails in stage 2 in cycle 3 and
stays at its head. In cycle 4 the view includes the admission, and port 1
answers RETRY. A ray that lost is picked first whenever its view bit is high
again, so it cannot be passed over for long.

Limits
^^^^^^

The rules are those of the specification's admission section. The slot share
is a 9 x 8 multiply ``held(c) * W`` against ``S * w(c)``, and the "after"
variant compares the same product with ``S * w(c) - W``. ``S = 225 - N``
(``share_slots1``) comes from a count of the contexts in ``W`` with a
nonzero effective weight, taken in the same cycle as ``W``. We register the
sixteen products ``S * w(c)`` (``share_bound2_reg``) together with ``W``,
so the multiply by ``S`` stays off the path of the stage 1 compare and of
the view. The setup list share saturates ``setup(c)`` at 16 before a
5 x 8 multiply against ``16 * w(c)``. The credit needs only compares with
``W`` and ``2 W``. The view bits and stage 1 share one reserved-slot sum over
all contexts, and each subtracts its own context's deficit to get the
reservations of the others. The reservations are compared with the slots
left below 224 held in all (``free - 32``) rather than with the free slots,
so the same compare stops every admission at 224 slots held.

``W`` counts every context that is RUNNING or holds a slot, with its
effective weight ``effective_reg``. A raised weight is taken at once. A
lowered one steps down by one in a cycle only while ``held(c) * W`` (the
product the view already forms) is at most ``S * (w' - 1)``, so when
context 1 of the specification's example drops from weight 15 to 1 while
holding 210 slots, the other contexts' limits rise as its slots are
released rather than at once. A context's own share rule still uses its
programmed weight, so its own admissions stop at once.

Per context we keep:

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Update
   * - ``held_reg``
     - 9
     - +1 at admission, -1 at a release on ``s_free_*``
   * - ``setup_reg``
     - 9
     - +1 at admission and when a ray enters the instance path, -1 at a
       setup pick on ``s_issue_*`` and when a ray leaves the instance path
   * - ``listed_count_reg``
     - 9
     - +1 when a ray joins commit's divide list, -1 when it takes a job
       entry or its slot is released
   * - ``credit_reg``
     - 10
     - -W at an admission unless ``setup_reg`` was zero, +w for every world
       ray entering setup (``s_world_valid``), at most 4 W, zero while not
       RUNNING
   * - ``effective_reg``
     - 4
     - Weight counted in ``W``, see above
   * - ``limit_reg`` (``jrt_intake_limit``)
     - 9
     - ``ceil(S * w / W)``, rewritten every 112 cycles

The weighted limits come from one restoring divider in ``jrt_intake_limit``
that works through the contexts in turn at two quotient bits per cycle (seven
cycles per context), with ``S * w`` as its numerator. Only the
configuration, ``W`` and ``S`` can change them, so a slow refresh is fine,
and the specification allows 130 cycles. The minimum of each context is
clamped to its limit on the way into the first configuration copy, so the
reservations and the sum below use the clamped value and need no change.

The credit rule has one detail worth knowing. An admission onto an empty
setup list takes no credit. If admissions took credit even then, the rays a
context has in setup plus its credit in admissions would never grow, and a
context that got going with one ray on an empty list would keep one ray in
setup forever, starving the setup pipe. With the free admission, every time a
list runs dry its context gets one more ray in flight, until the list no
longer runs dry or the setup list limit stops it.

Counts and configuration seen by a decision
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Stage 1 sees the counts at the start of its cycle, corrected for the
admission made in stage 2 in that same cycle. A release on ``s_free_*`` or a
setup pick on ``s_issue_*`` in cycle ``n`` counts from the stage 1 of cycle
``n + 1``.

The instance path events (``s_inst_enter_*``, ``s_inst_exit_*`` and
``s_obj_issue_*``) come from the leaf and instance units late in their cycle,
so we register them before they look up the slot's context, and they count
one cycle later than a release. Each slot has a bit in ``inst_reg`` while it
is on the path. An enter counts only for a slot without the bit, and an exit,
an object-space setup or a release only for a slot with it, so a ray that is
aborted on the path leaves the count when its slot is released.

Commit's divide list is counted the same way, with a bit per slot in
``listed_reg``. Up to two slots join in a cycle (``s_list_join_*``, a
decision on lane 0 and a ray whose stack ran empty on lane 1) and one leaves
when the list head takes a job entry (``s_list_take_*``). The take comes late
in commit's cycle, after the head's entry check, so all three are registered
like the instance path events. The setup share rule compares the sum of
``setup_reg`` and ``listed_count_reg`` with its limit, so a context whose
finishing rays wait for the divider is admitted no faster than the list
drains, and a scene that is bound by the divider keeps its backlog in the
cores' queues. The credit rule looks at ``setup_reg`` alone, so a context
whose setup list has run dry keeps its free admission while its rays wait on
the list. We first counted the list in both rules, and the long stack test
on seed 104 (``make test-top-staging-pause``) then held deep rays for up to
594 cycles, with 244 staging pause cycles in one wait. With the credit rule
on ``setup_reg`` alone the same run gives 310 and 40. The slot bitmap itself is updated at the end of cycle ``n``, so the
freed slot may be handed out by the stage 2 of cycle ``n + 1``.

The reserved-slot sum over sixteen contexts needs an adder tree, and it gets a
cycle of its own. We therefore register the context configuration twice on the
way in, and a decision uses the configuration (state, weight, clamped minimum,
maximum) as it was on the ``cfg_*`` inputs two cycles before its stage 1.
The credit updates use the same copy. All rules of one decision see one
configuration and one set of counts.

``slots_idle[c]`` tells the context table that context ``c`` holds no slot and
cannot get one: neither configuration copy shows it running and no ray of it
is in stage 1 or 2. A drain or reset therefore cannot complete while an
admission decided on the old state is still on its way.

Slots, park sequence and the admission queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The free bitmap is 256 flops, cleared by reset, so no initialization walk is
needed. ``jrt_intake_pick`` finds the lowest free slot with a four-way
priority tree. The context of every held slot is kept in a 256 x 4 flop
array, so a release on ``s_free_*`` needs only the slot number.

The park sequence lives in the ray buffer's control state, whose sequence
field advances whenever its mask bit is written. The top level writes the
owner fields of ``m_adm_*`` into the control state, with the sequence bit set,
in the cycle in which the admission is taken.

The admission queue holds four rays. Its output ``m_adm_*`` is a valid/ready
stream toward the REQ write port of the ray buffer, which is shared with the
REQ reads. The setup list enqueue ``m_setup_*`` is pushed only when the REQ
write is taken, so setup never reads a request before it is written. The
pick reserves room in the admission queue, and a full setup queue holds the
admission queue back, so neither stage ever stalls.

Immediate results
^^^^^^^^^^^^^^^^^

``m_imm_*`` has one lane per port and no ready. A port decides on its head
only while ``res_room`` is high for it, and the result is on its lane in the
next cycle. A port without room neither refuses nor offers its head, its
two-ray queue fills and its ``s_ray_ready`` goes low, while the other ports
go on.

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
     - Clock and synchronous reset. Reset frees every slot, clears every
       count and credit and empties the port queues
   * - ``port_hold``
     - in
     - 1
     - ``!rst_n``, holds ``s_ray_ready`` low
   * - ``s_ray_valid``, ``s_ray_ready``, ``s_ray_data``
     - in, out, in
     - 4, 4, 1024
     - Request ports as in the specification. Ready is low in reset and in
       the cycle in which reset is released
   * - ``cfg_state``, ``cfg_weight``
     - in
     - 48, 64
     - Context state and weight from ``jrt_regs``, context ``c`` at
       ``3c+2:3c`` and ``4c+3:4c``
   * - ``cfg_min``, ``cfg_max``
     - in
     - 144 each
     - Slot quotas from ``jrt_regs``, context ``c`` at ``9c+8:9c``
   * - ``s_free_valid``, ``s_free_slot``
     - in
     - 1, 8
     - Slot release from ``jrt_result``, at most one per cycle, for a held
       slot only
   * - ``s_issue_valid``, ``s_issue_ctx``
     - in
     - 1, 4
     - A ray of the context leaves its setup list (the setup scheduler's pick
       handshake), at most one per cycle
   * - ``s_world_valid``
     - in
     - 1
     - A world ray enters ``jrt_setup``, which refills the credits
   * - ``s_inst_enter_valid``, ``s_inst_enter_slot``
     - in
     - 1, 8
     - The slot's instance record has returned from its leaf lookup, held or
       not. A held record can return again
   * - ``s_inst_exit_valid``, ``s_inst_exit_slot``
     - in
     - 1, 8
     - The instance step skipped or rejected the slot's record
   * - ``s_obj_issue_valid``, ``s_obj_issue_slot``
     - in
     - 1, 8
     - The slot's object-space ray enters ``jrt_setup``
   * - ``s_list_join_valid``, ``s_list_join_slot``
     - in
     - 2, 16
     - Slots joining commit's divide list, lane ``i`` at ``8i+7:8i``
   * - ``s_list_take_valid``, ``s_list_take_slot``
     - in
     - 1, 8
     - The head of commit's divide list takes a job entry
   * - ``m_adm_valid``, ``m_adm_ready``
     - out, in
     - 1
     - Admission handshake, to the REQ write of the ray buffer
   * - ``m_adm_slot``, ``m_adm_req``
     - out
     - 8, 256
     - Allocated slot and request beat 0
   * - ``m_adm_tag``, ``m_adm_ctx``, ``m_adm_port``, ``m_adm_flags``,
       ``m_adm_mask``
     - out
     - 32, 4, 2, 8, 8
     - Owner fields for the slot's control state
   * - ``m_setup_valid``, ``m_setup_ready``, ``m_setup_slot``,
       ``m_setup_ctx``
     - out, in, out, out
     - 1, 1, 8, 4
     - Setup list enqueue, after the REQ write
   * - ``res_room``
     - in
     - 4
     - Port ``p`` may decide on its head
   * - ``m_imm_valid``, ``m_imm_status``, ``m_imm_tag``, ``m_imm_ctx``
     - out
     - 4, 16, 128, 16
     - Immediate results, lane ``p`` for port ``p``, no ready
   * - ``held_count``
     - out
     - 144
     - Slots held by context ``c`` at ``9c+8:9c`` (IN_FLIGHT)
   * - ``free_slots``
     - out
     - 9
     - Free slots (FREE_SLOTS)
   * - ``slots_idle``
     - out
     - 16
     - Context ``c`` holds no slot and none can be admitted for it
   * - ``effective_weight``
     - out
     - 64
     - Effective weight ``w'(c)`` of context ``c`` at ``4c+3:4c``, toward the
       staging limits

Latency
^^^^^^^

A ray whose beat 1 is taken in cycle ``b`` is at its port's head in ``b + 1``.
A refusal is on ``m_imm_*`` in ``b + 2``. An admission is picked in ``b + 1``
at the earliest, made in ``b + 3`` and on ``m_adm_*`` from ``b + 4``. The
pipeline admits one ray per cycle. A port is busy for three cycles per
admission, so one port alone gets one admission every three cycles, and it
takes three busy ports to use every admission cycle.

The synthesis figures for this unit were taken before the refusal lanes, the
view and the pacing credits were added, and have not been measured since. The
new paths are the view (one multiply per context, registered) and the pick
(a 16 to 1 mux of the view bit and a 7-bit compare over four ports).

``jrt_intake_chk`` asserts that ``port_hold`` is ``!rst_n``, that an admission
always finds a free slot, that a release names a held slot, that the room
reserved in the admission queue is there, that the held counts and free slots
add up to 256 and match the bitmap, that a port is never refused in the cycle
its ray is admitted, that a setup issue, a path exit or a list take names a
context with rays counted in setup, that an admission leaves at least 32 slots
free, that no context counts in ``W`` below its programmed weight, that the
weighted limits of the contexts in ``W`` add up to at most 224 once the
weights, ``W`` and ``S`` have been steady for 130 cycles, and that
``s_ray_ready`` is low in reset.

Verification
^^^^^^^^^^^^

``make test-intake`` drives the unit from a C++ testbench whose model applies
the specification's validity and admission rules on its own counts. It keeps
the held counts, free slots, setup list counts, credits, effective weights,
``W`` and ``N`` cycle by cycle from the admissions it observes (the drop of
``free_slots``), and from the releases, setup issues, instance path events
and divide list events it drives. Every admission is checked against the rules on the
counts of the cycle the specification names, with the reservations taken from
the smallest weighted limit of the last 130 cycles. Every refusal is checked
for its status against the state of the cycle the port decided on. The
testbench keeps the setup lists itself and issues them at a set rate, and it
releases only slots whose ray has been issued. In most directed cases a ray
refused with RETRY is sent again, as a saturated core would, so that the count
admitted is set by the limit under test. It runs in about three seconds after a
build of about a minute.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (seed 1)
   * - Each of 20 special words (zeros, infinities, NaNs, subnormals, values
       around 2^-100) in every beat-0 field, tmin/tmax pairs, all 343
       direction triples around 2^-100 and all 256 flag values, on a running
       and a disabled context
     - Pass
   * - REJECTED in DISABLED, DRAINING, RESETTING and ERROR, admission in
       RUNNING
     - Pass
   * - Maximum 5 (5 of 9 admitted), raised to 7 and lowered below use
     - Pass
   * - Slot shares: a lone context (224), 1 of 4 (56), 3 of 4 (168), 7 of 14
       (111), 2 of 14 (32) and 15 of 240 (14)
     - Pass
   * - 224 slots held by one context: a second context and a third below
       its minimum get RETRY. A reservation of 5 that binds with 200 slots
       held: the other context gets the 19 slots below 224 beyond it, the
       reserving context gets its 5
     - Pass
   * - Minimum clamp: minimum 80 against a share of 56 (56 admitted), an
       idle context with minimum 200 and weight 1 of 31 (both contexts of
       weight 15 reach 108, it reaches 8), and a weight change that moves
       the clamp from 112 to 14
     - Pass
   * - Sixteen contexts at weights 1 to 15 and 15, each filled to its limit
       (218 slots in all). After one slot of the weight-1 context is
       released, a ray of context 15 gets RETRY and the next ray of context
       0 is admitted
     - Pass
   * - Instance path with weights 1 and 3: four rays of context 1 on the path
       stop its admissions, two object-space setups let two world rays in,
       and an exit and a release of a slot on the path let two more in
     - Pass
   * - Weights 1 and 15 with context 1 holding 210 slots, then drained, and
       then lowered to weight 1, with both contexts sending and slots
       released at random: context 0 stays within ``ceil(223 / W)`` of the
       specification's ``W`` in every cycle (14 while context 1 drains, up
       to 112 while its weight steps down), and no more than 224 slots are
       held
     - Pass
   * - Divide list with weights 1 and 3: four rays of context 1 joining the
       list (two of them in one cycle) stop its admissions, two takes let two
       rays in, and a take and a release of a slot on the list let two more in
     - Pass
   * - Setup list limit with one list never issued, weights 1 of 4 (4), 3 of
       4 (12), 1 of 16 (1, the empty-list rule), 2 of 7 (5) and 15 of 16 (15)
     - Pass
   * - Empty lists and credits with setup stopped: one admission per context,
       then all 120 rays admitted once setup issues resume
     - Pass
   * - Credit cap: an idle context of weight 15 of 16 gets five rays in with
       setup stopped (one on its empty list, four on credit)
     - Pass
   * - Pacing: contexts of weight 1 and 3 with setup issued in proportion to
       weight at 0.25 per cycle, context 1 gets 22 to 28% of admissions
     - Pass
   * - INVALID, REJECTED and RETRY on three ports in the cycle of port 0's
       admission, and on all four ports in one cycle while an admission
       waits for its REQ write
     - Pass
   * - Two ports racing for the last slot (maximum 1), 20 rounds: one
       admission and one RETRY, decided within 12 cycles of beat 1. A race
       at the share limit with releases: no ray decided later than 40 cycles
       after beat 1
     - Pass
   * - Rotation over contexts: context 1 on two ports and contexts 2 and 3
       on one port each, with banked credit, take turns in a fixed order for
       the first nine admissions (three each)
     - Pass
   * - Releases and admissions meeting at the reservation boundary, three
       contexts, 2,000 rays
     - Pass
   * - Four saturated ports of one context with setup issuing at 0.25 per
       cycle: the setup list is empty in fewer than 5% of issue turns, every
       port decides at least 100 rays, all 2,000 rays admitted
     - Pass
   * - A port whose immediate queue is never drained stops, the other three
       ports finish their 300 rays
     - Pass
   * - REQ write refused for 200 cycles: at most four admissions decided
       meanwhile, all 400 rays admitted afterwards in order
     - Pass
   * - Admission, immediate result and setup outputs low in reset and in the
       cycle in which it is released
     - Pass
   * - 60,000 cycles of random rays, configuration changes, releases, setup
       issues, instance path and divide list events and backpressure, with
       a global reset
       every 5,000 cycles
       followed by a ray on every port in the first cycle after it
     - Pass
