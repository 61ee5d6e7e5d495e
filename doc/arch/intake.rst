Ray intake
~~~~~~~~~~

``jrt_intake`` takes rays from the four request ports, checks them, decides
admission and allocates ray slots. Each port (``jrt_intake_port``) collects
the two beats of a ray, computes the validity checks of the specification as
beat 1 arrives, and keeps up to two assembled rays in a small queue, so a core
can stream at one beat per cycle. One ray per cycle is taken from the port
queues in round-robin order and goes through a two-stage decision pipeline.
An admitted ray leaves through the admission queue toward the REQ array and
then joins its context's setup list. A ray that is not admitted leaves at
once with its INVALID, REJECTED or RETRY status toward ``jrt_result``, so it
never waits at the head of its port queue.

Decision pipeline
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0 (pick)
     - Round-robin choice among ports with a ray, room in the result port
       (``res_room``) and room in the admission queue for every ray still in
       the pipeline. The chosen ray is popped into stage 1
   * - 1 (stage 1)
     - Quota rules for the ray's context, evaluated twice: once on the counts
       at the start of the cycle and once assuming that the ray now in stage
       2 is admitted
   * - 2 (stage 2)
     - The variant is chosen by whether the previous ray was admitted. An
       admitted ray gets the lowest free slot and is written to the admission
       queue, and the held count, free count and bitmap are updated
   * - 3
     - Immediate result registered on ``m_imm_*``. An admission can leave the
       admission queue from this cycle

The rules are the ones of the specification's admission section. Validity is
checked first, then the context state, then the four quota conditions.
``reserved(c)`` is never negative, so the reservation compare also covers the
rule that a slot must be free. The weight-share rule is evaluated as a 9 x 8
multiply, ``held(c) * W``, compared with ``256 * weight(c)``, and the
assumed-admission variant compares the same product with ``256 * weight(c) -
W``, so no second multiply is needed.

As an example, take contexts 1 and 2 running with weights 1 and 3, so ``W =
4``, and no minimums. Context 1 is admitted while ``held(1) * 4 < 256``, that
is, up to 64 slots, and its 65th ray gets RETRY. If its minimum is then raised
to 80, rays of context 1 are admitted up to 80 slots regardless of the share,
provided the free slots still exceed the other contexts' reservations.

Counts and configuration seen by a decision
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A decision sees the held counts and free slots at the start of its stage 1
cycle, corrected for the admission made in stage 2 in that same cycle. So two
admissions in consecutive cycles see each other, as the specification
requires. A slot freed on ``s_free_*`` in cycle ``n`` counts from the
decision whose stage 1 is cycle ``n + 1``. The slot bitmap itself is updated
at the end of cycle ``n``, so the freed slot may be handed out by the stage 2
of cycle ``n + 1``.

The reserved-slot sum over sixteen contexts needs an adder tree, and it gets a
cycle of its own. We therefore register the context configuration twice on
the way in, and a decision uses the configuration (state, weight, minimum,
maximum) as it was on the ``cfg_*`` inputs two cycles before its stage 1. The
sum is formed in the cycle before stage 1 from the counts at that time, and
two flags correct it for the admission and the release of that cycle. All
quota rules of one decision see one configuration and one set of counts, so
the outcome is always that of some serial order of decisions, releases and
register writes. The fixed delay is invisible at the block's ports.

``slots_idle[c]`` tells the context table that context ``c`` holds no slot
and cannot get one: neither configuration copy shows it running and no ray
of it is in stage 1 or 2. A drain or reset therefore cannot complete while an
admission decided on the old state is still on its way.

Slots, park sequence and the admission queue
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The free bitmap is 256 flops, cleared by reset, so no initialization walk is
needed. ``jrt_intake_pick`` finds the lowest free slot with a four-way
priority tree (four levels for 256 bits). The context of every held slot is
kept in a 256 x 4 flop array, so a release on ``s_free_*`` needs only the
slot number.

The park sequence is not kept here. It lives in the ray buffer's control
state, whose sequence field advances whenever its mask bit is written, so it
has one owner for both of its updates (admission and park). The top level
writes the owner fields of ``m_adm_*`` into the control state, with the
sequence bit set, in the cycle in which the admission is taken.

The admission queue holds four rays. Its output ``m_adm_*`` is a valid/ready
stream toward the REQ write port of the ray buffer, which is shared with the
REQ reads. The setup list enqueue ``m_setup_*`` is pushed only when the REQ
write is taken, so setup never reads a request before it is written. The
pick reserves room in the admission queue, and a full setup queue holds the
admission queue back, so neither stage of the decision ever stalls.

Immediate results
^^^^^^^^^^^^^^^^^

``m_imm_*`` has no ready. Instead a port is picked only while ``res_room``
is high for it, and the result of a picked ray appears exactly three cycles
after the pick. ``jrt_result`` raises ``res_room[p]`` only while port ``p``'s
immediate queue has room for the four results that may be on their way. A
port without room is skipped by the pick, its two-ray queue fills and its
``s_ray_ready`` goes low, while the other ports go on.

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
     - Clock and synchronous reset. Reset frees every slot and empties the
       port queues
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
     - Port ``p`` may be picked
   * - ``m_imm_valid``, ``m_imm_port``, ``m_imm_status``, ``m_imm_tag``,
       ``m_imm_ctx``
     - out
     - 1, 2, 4, 32, 4
     - Immediate result, no ready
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

Latency
^^^^^^^

A ray whose beat 1 is taken in cycle ``b`` can be picked in cycle ``b + 1``,
so its immediate result is on ``m_imm_*`` in cycle ``b + 4`` at the earliest,
and an admission is on ``m_adm_*`` from the same cycle. Held counts and
``free_slots`` change in the cycle after stage 2. The pipeline decides one ray
per cycle, and each port delivers at most one ray every two cycles.

In a synthesis of ``jrt_intake`` alone at the ASAP7 slow corner (``make synth
UNIT=jrt_intake``, before placement), all paths meet 3.0 ns with the
constraint file's 40% input and output delays. The longest register path is
stage 1's quota check at about 1.2 ns, and the longest input path is a
release on ``s_free_slot`` through the slot's context to the held counts, at
about 1.1 ns after the input delay.

``jrt_intake_chk`` asserts that an admission always finds a free slot, that a
release names a held slot, that the room reserved in the admission queue is
there, that the held counts and free slots add up to 256 and match the bitmap,
and that ``s_ray_ready`` is low in reset.

Verification
^^^^^^^^^^^^

``make test-intake`` drives the unit from a C++ testbench whose model applies
the specification's validity and admission rules on its own counts. It names
each admission by the drop of ``free_slots`` and the rise of one context's
held count, then matches it to the ray that leaves the admission queue, and
evaluates it with the configuration and releases that the decision could see.
It runs in under a second after a build of about ten seconds.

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
   * - Reservation of 100 slots for a running context (156 admitted for the
       other), ignored for a draining one (256 admitted)
     - Pass
   * - Weight shares 1 of 4 (64), 3 of 4 (192), 7 of 14 (128) and 2 of 14
       (37), and a minimum of 80 above a share of 64
     - Pass
   * - All 256 slots in use: RETRY for a context below its maximum and its
       minimum
     - Pass
   * - Releases and admissions meeting at the reservation boundary, three
       contexts, 2,000 rays
     - Pass
   * - 2,000 rays over four saturated ports: every window of four decisions
       covers all four ports, 2,000 decisions in under 2,100 cycles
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
   * - 60,000 cycles of random rays, configuration changes, releases and
       backpressure, with a global reset every 5,000 cycles followed by a ray
       on every port in the first cycle after it
     - Pass
