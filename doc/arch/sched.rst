Ready lists and schedulers
~~~~~~~~~~~~~~~~~~~~~~~~~~

Setup, box and leaf issue each pair one ``jrt_ready_lists`` with one
``jrt_sched``. The lists hold the ready rays of each context in the order they
became ready, and the scheduler picks one context per cycle by deficit round
robin (DWRR), with an age escalation that bounds the wait of every ready ray.
The pick dequeues that context's head in the same cycle, and the slot number
goes to the issuing unit. Rays that reach a pipeline another way (the box and
leaf reissue queues, held instance records, object-space setups) wait on
paths beside the scheduler, and ``jrt_sched_paths`` decides each cycle
whether the scheduler or one of those paths issues.

Ready lists
^^^^^^^^^^^

Each family keeps sixteen FIFO lists linked through a 256-entry link array in
flops. A context has a head, a tail, a count and a cached copy of the head's
successor, so a dequeue never has to read the link array at an address that
arrives late in the cycle. After a dequeue the new head is the cached
successor, and in the next cycle we read the link array once, at the new head
of the context dequeued last, to refill the cache. When the same context is
picked again in that cycle, the value read goes straight to its head. Each link
entry also holds the cycle stamp of the slot it points to, so the new head's
age is known when it becomes the head.

Rays join the lists on two lanes per cycle. The priority lane (box writeback)
is never refused and links its ray in the cycle it is presented. Every other
source has a two-entry skid buffer (``jrt_fifo``) in front of a round-robin
arbiter that links one ray per cycle. When both lanes name the same context,
the priority ray is linked first. A ray is pickable from the cycle after it is
linked. With ``OLDEST_FIRST`` set, which only the leaf family uses, the
arbiter links the oldest skid head instead of rotating, and heads of equal
age take turns. Two sources that are each in ready order then join the lists
in ready order.

Each entry brings the age it already has (``s_prio_age``, ``s_enq_age``),
zero for a ray that has just become ready. The lists turn it into a stamp at
the skid input, so a ray's age counts from the cycle it became ready, through
the skid buffer and any queue in front of the lists. In the box family the
box queue (replays, pops and retried chained rays) feeds one skid source, and
``jrt_deep_lists`` keeps a stamp per slot for the rays in it.

A third lane returns a ray to the front of its list (``s_front_*``). Box
issue uses it for a ray it picked from a list whose lookup came back with
RETRY, or that was held for want of a staging block. That ray was the head
when it was picked, so every ray behind it is younger and the list stays in
ready order. Going to the tail instead, an old retried ray would wait behind
younger rays whose ages are below the escalation age, and the budget would
no longer hold. The front lane links the ray ahead of the list as it stands
after the cycle's other changes, and writes the old head into the link entry
of the returned ray.

Each head carries an 11-bit age that saturates at 2047. It is loaded when the
head changes and counts up every cycle. The stamps are taken modulo 2048, so a
ray that waited more than 2048 cycles behind its head before reaching the head
looks younger than it is. This can only happen to a context held back by its
eligibility mask for that long, because every other ray issues long before.
The top level ties every eligibility bit high.

DWRR
^^^^

A context is wanted when it has a ready ray and its eligibility bit is set.
Each context has a signed deficit, and a round-robin pointer names the
context of the last round-robin pick (context 0 after reset). The pick
follows these rules:

- The first wanted context with credit (deficit above zero) after the
  pointer is picked, its deficit drops by one, and the pointer moves to it.
  The search starts after the pointer, so a context with credit takes its
  next issue only after every other wanted context with credit has had one.
- When no wanted context has credit, the round ends and a new one starts:
  every context gets its weight added to its deficit, up to a credit of 15,
  and the first wanted context after the pointer whose new deficit is
  positive is picked and charged one.
- A context keeps its deficit, credit or debt, while it has no ready ray.
- Each escalation and each charge (``s_charge_valid``) takes one unit from
  its context's deficit in the cycle it arrives, down to the debt limit
  below. Box issue charges a reissued chained ray two cycles after its issue,
  when its context has been read from the control state.

A round therefore gives every saturated context its weight in issues, and
the contexts take them one each in turn. For example, with context 2 at
weight 3 and context 7 at weight 2, both always ready, the picks run 2, 7, 2,
7, 2 in the first round and 7, 2, 7, 2, 2 in every round after it, because
each round starts after context 2. With sixteen contexts at weights 1 to 15
and one more 15, a weight-15 context takes one issue in every pass of the
round, 2 to 16 cycles apart and nine on average, where it used to take
fifteen in a row and then wait about 120 cycles. Its heads then no longer
wait out most of a round. The weight-1 context still takes one issue per
round of 135.

A debt stops growing once it is worth 256 issues at the context's share,
that is once ``debt * W`` reaches ``256 * w``, where ``W`` is the weight sum
of the contexts that were wanted in the round before. An escalation or a
charge beyond that is not recorded, and a debt never passes 32 in any case.
With sixteen contexts at weights 1 to 15 and 15 the limit is 2 issues for
the weight-1 context, 4 for the weight-2 context and 29 for a weight-15
context. With weights 1 and 1 it is 32. The deficit is six bits wide, and
credit never exceeds 15.

The limit scales with the share because of the light contexts. In the
sixteen-context case the weight-1 and weight-2 contexts hold 2 and 4 slots,
and at their share each of their rays waits about 270 cycles, just under
``ESC_AGE_BOX`` (271 at reset), so a ray that falls a few cycles behind its
share escalates. They cannot pay back a debt by waiting, because escalation
then issues their rays. With a fixed limit of 32, the reissues and escalations of
the cold start left both at a debt of about 30, which then took up to
40,000 cycles to shrink, and in that time a window in which a ray of theirs
was late was never made up. A debt worth 256 issues is at most 2.6% of a
10,000-cycle window, and a short fall is made up by round-robin picks within
a round or two.

A context without a ready ray keeps its deficit and is still refilled at
every round end, so it banks the weight of the rounds it sits out, up to a
credit of 15. A wanted context has no credit at a round end, so only a
context that sat out the round can go above its weight. The light contexts
need the bank because admission, not the scheduler, decides when they have
rays. With sixteen contexts at weights 1 to 15 and 15 the weight-1 context
holds at most two slots, so it has no ray to issue whenever both of its rays
are in setup, at the divider or finished. Each round of about 135 issues it
sits out banks one issue, and once a ray is back the bank is spent at one
issue per return of a ray, within about a hundred cycles. With credit capped
at the weight, as before, those issues were lost, and a window with such a
gap was up to 13.50% short
(``measure-fairness CASE=4 SEED=1031``). The bank cannot help when the gap
ends at a window edge, because the issues are then made up in the next
window (see ``doc/arch/measure.rst``). Heavy contexts seldom have an empty
list, and for a weight-15 context the cap is its weight, so the bank changes
little for them.

Age escalation
^^^^^^^^^^^^^^

When the oldest wanted head has waited ``ESC_AGE`` cycles, it is picked ahead
of the DWRR choice, its context's deficit drops by one, and
``m_pick_escalated`` is asserted for the ESCALATIONS counter. The DWRR pointer
does not move. The candidate and its age are also given out on
``m_oldest_valid`` and ``m_oldest_age`` in every cycle, whether or not they
have reached ``ESC_AGE``, so the pipeline can compare them with its other
paths.

Finding the oldest of sixteen heads and then picking does not fit one cycle,
so a tree (``jrt_sched_oldest``) finds the two oldest wanted heads of
different contexts a cycle ahead. In the pick cycle a candidate is dropped if
its context was picked in the cycle before (its head has changed) or is no
longer wanted. In the box family a head can also change without a pick,
because ``jrt_deep_lists`` offers whichever of a context's box and deep heads
is older and only while the context has room for a staging block. So a
candidate is also dropped when its current head age differs from the age the
tree saw, and an escalated pick is always a head that has waited ``ESC_AGE``
cycles. The first remaining candidate is compared with the current head
of the context picked in the cycle before, which is the only head that the
tree could not see. The older of the two is escalated if it has waited
``ESC_AGE`` cycles.

With this, every cycle in which the oldest wanted head has waited ``ESC_AGE``
cycles issues that head, so a ray waits at most ``ESC_AGE`` cycles plus one
cycle for each older ray, which is 255 at most. There are three exceptions.
A context whose eligibility rises joins the tree a cycle late, and if both
tree candidates lose eligibility in the same cycle the escalation waits a
cycle. In the box family, a context whose head swaps between its box and deep
lists is likewise seen a cycle late. Each such event can delay an old ray by
one cycle.

Pick timing
^^^^^^^^^^^

The lists dequeue the pick in the cycle it is made, so every path from
``s_ready``, ``s_eligible``, ``s_weight``, ``s_head_age`` and
``s_esc_age`` to the pick outputs runs from one unit's port to another's.
Such a path gets 550 ps at the slow corner under the port budgets of the unit
layouts. The scheduler's registers are known about 1.1 ns before those
inputs, so we work out every term that depends on them alone first: the
credit of each context, the debt a refill must cover, the pointer, and
one-hot selects of the two tree candidates and of the context picked last,
with a candidate already dropped when its context was picked.
``jrt_sched_pick`` then holds only the same-cycle part, which is the AND with
the context inputs, a four-bit compare of each weight with its debt, three
round-robin picks (wanted contexts with credit, with credit after a refill,
and all wanted contexts) of which the first with a request wins, and the
candidate heads, selected by the one-hot selects and compared with the
candidate ages and ``ESC_AGE``. An escalated head is always wanted, so the
pick is valid exactly when some context is wanted.

Synthesis keeps ``jrt_sched_pick`` as a module of its own. ABC sees every
input at time zero, so in the whole scheduler it takes the tree as the
critical path and maps the port-to-port logic for area. The tree applies its
root choice to the four root entries aged by one cycle, so the saturating
increment of the stored ages runs beside the last compare and not behind it.

.. list-table::
   :header-rows: 1

   * - ``make synth UNIT=jrt_sched``
     - Port to port
     - Into a flip-flop
     - TNS
   * - RTL of 9744174
     - -734.3 ps
     - +33.3 ps
     - -10,035.2 ps
   * - Same-cycle pick and root aging
     - -83.0 ps
     - +133.5 ps
     - -538.5 ps

The port paths still miss their budget before placement. The worst run from
``s_eligible`` and ``s_ready`` through the round-robin picks to
``m_pick_ctx`` (-83.0 ps) and from ``s_head_age`` through the compare of the
fresh head to ``m_oldest_age`` (-45.5 ps). Both are about twelve gates deep.
Laid out (``make pnr UNIT=jrt_sched``, RTL 6a040e4 with the flow settings of
``doc/arch/layout.rst``), the same paths miss by 121.9 ps at WC with the tree
padded (TNS -1,735.9 ps, against -524.2 ps and -8,867.4 ps before the
change), paths into flip-flops meet setup with +28.4 ps, and BC, hold, DRC
and antennas are clean. Closing the rest needs either a shallower
pick or the register at the unit edge that the architecture allows, which
would move every pick a cycle later.

Paths beside the scheduler
^^^^^^^^^^^^^^^^^^^^^^^^^^

A chained ray that a fill hands back still pins its line and holds its MSHR
count, so it does not go to the tail of its list. Box issue keeps these rays
in a reissue queue beside the scheduler, which is a ``jrt_ready_lists`` with
one list, so its head carries the cycle the fill handed the ray back.
``jrt_sched_paths`` takes the scheduler's pick and the heads of up to a few
such paths and decides who issues:

- Below the escalation age the scheduler and the paths that offer a ray take
  turns in rotation, so a path's head issues within one pick and a round-robin
  pick waits at most one cycle per path.
- Once the oldest path head has waited the escalation age it issues, unless
  the scheduler's candidate (``m_oldest_age``) is older. Then the escalated
  pick goes. No turn is taken while either side escalates.
- A stall (a landing gap in box issue) leaves the cycle empty.

Every issue from a path is charged to its context, so the weights share the
issue slots actually used. For example, a context whose rays miss often gets
many reissues, and those come out of its own share rather than its
neighbours'.

A deep chained ray reserves a staging block at its reissue only when its
context has no deep ray waiting in its deep list. Otherwise it looks up, to
settle its MSHR, and then joins the box queue like any retried ray. This keeps
reissues from taking the blocks that the deep head is waiting for, which
bounds the staging pause of the deep rows in the budget.

The path turn adds a compare of two 11-bit ages and a few gates between the
pick and the dequeue. That path has not been synthesized at the top level.
Built alone (``make synth UNIT=jrt_box_ctrl``), box issue takes 4,424 um^2
and 33,700 cells. Its worst path to a flip-flop runs from ``s_oldest_age``
through the turn to the reissue queue with +1,181.8 ps, and the same compare
reaches ``s_pick_ready`` with +162.8 ps of the port budget.

Leaf issue has three paths, which ``jrt_leaf_pick`` orders (see the leaf path
in the top-level description): the leaf scheduler's pick, a first-in
first-out reissue queue with a ready cycle per entry (on a 1R1W macro, with
the head in a register or on the macro's read data), and the held instance
records with a scheduler of their own. The leaf scheduler's candidate for
escalation and its age (``m_oldest_*``) are compared with the heads of the
other two paths, and the oldest head issues once it has waited the leaf
escalation age, so an escalation burst of the lists no longer starves a
chained ray. Reissues and held records come into the leaf scheduler's
deficit on its charge port. The compare adds an age comparator and a
three-way select between the scheduler's candidate and its pick ready, a path
that has not been synthesized at the top level. Built alone (``make synth
UNIT=jrt_leaf_pick``), the leaf issue order takes 6,024 um^2 with its two
reissue macros and 41,244 cells, and its worst path to a flip-flop runs from
``s_inst_room`` through the held-record scheduler with +204.1 ps. Its held
record lists have one source and do not set ``OLDEST_FIRST``, so the resume
change leaves their logic as it was, but the build after it maps differently
(6,089 um^2, 42,582 cells), the same path has +134.7 ps, and the port path
below grows to -986.0 ps. Inside
``jrt_leaf_ctrl``, where the instance room comes from a register, the worst
path to a flip-flop is the held-record scheduler's deficit update from
``s_weight`` with +441.3 ps. From input to output both builds miss the port
budget (-917.5 ps from ``s_inst_room`` to ``m_issue_age`` alone, -179.2 ps
from ``s_weight`` to ``s_pick_ready`` in leaf control). In the whole design
the first is 1.5 ns of logic between two registers of leaf control, and the
second is 0.8 ns of logic ahead of the leaf scheduler's dequeue, which has
no figure there yet.

A resumed ray is a leaf ray like any other. The resume control keeps matched
resumes in a first-in first-out queue, so its head is its oldest ray, and
hands them to the leaf lists on a second skid source. The leaf lists link
that source's head whenever it is older than the head of the other source
(the leaf queue of box writeback, pops and replays), so the ray joins its
context's list in ready order, is picked by weight or by escalation and comes
out of its context's deficit. At issue, leaf control sees the slot marked as
resumed and sends the ray down the leaf pipeline without a lookup, so its HIT
read, culling read and commit decision use the cycles of its own slot.

The lists link one ray per cycle and a resume is matched at most once per
cycle, so a resumed ray reaches its list within one cycle for each older
resume, two for the leaf queue entries already in their skid buffer, and
three of latency from the match. With every one of the 224 held slots
resumed at once, the last one is linked within 228 cycles, below
``ESC_AGE_LEAF`` (280), so from the cycle it could escalate it is on its list
and the leaf rows of the budget hold for it. The rotating arbiter we had
before gave the resume source every other cycle while the leaf queue was
busy, which let a resume wait 446 cycles before reaching its list and held
the leaf rows only up to 140 queued resumes.

``make test-top-resume-burst`` parks all 224 held slots at weights 15 and 1
and then sends every resume on consecutive cycles, three times. The longest
wait of a resumed ray from its match to its leaf issue is 284 cycles, against
243 in ``make test-top-parked`` and ``make measure-parked`` (281 with the
rotating arbiter) and 44 in ``make test-top-resume``. The rotating arbiter
passes the first case too, with 299 cycles, because the leaf queue is nearly
idle while every slot is parked, so ``make test-leaf-lists`` below is the
test that tells the two apart.

We also considered linking resumed rays into their lists in the cycle of the
match. That needs a third lane that is never refused, so a list could take
three rays in a cycle and the link array a third write port, and the match,
which already reads the control state from the resume port, would feed the
list update in the same cycle. The age compare costs one 11-bit subtract and
compare ahead of the arbiter's select, and it keeps the lists in ready order
for the leaf queue's rays as well, so we chose it.

We synthesized the lists with the leaf family's parameters (``NUM_SRC`` 2 and
``OLDEST_FIRST`` 1, set as defaults in a scratch copy for ``make synth
UNIT=jrt_ready_lists``) at the slow corner before placement. They take
7,386 um^2 and 59,754 cells. The worst path to a flip-flop starts at the
priority lane's age input and ends in the link array with +412.0 ps, and
the worst path from the skid buffers or the cycle stamp, which is where the
age compare starts, has +1,247.4 ps. No port-to-port path misses the port
budget (+322.7 ps). The same build with the rotating arbiter takes 7,305 um^2
and 59,245 cells, with +523.7 ps to a flip-flop.

Setup has a pause of its own. Setup control feeds ``jrt_setup`` from two
queues, the four-entry world queue of picked rays and the four-entry object
queue of rays returned by the instance step, and the setup scheduler picks
only while the world queue has room. Object-space rays go first, because
their rays already hold slots, so world rays wait while object-space rays
keep setup busy. Setup control keeps the ages of the object queue entries
and compares its head with the scheduler's escalation candidate
(``m_oldest_valid``, ``m_oldest_age``). Once the world candidate has waited
ESC_AGE_SETUP and is the older one, the world queue goes first until the
candidate is picked. Once the object-space head has waited that long and is
the older one, the pick is held (``m_pick_ready`` low). Both decisions are
registered, so they act one cycle late. Every object-space setup is charged
to its context's setup deficit (``s_charge_valid``) when it is written back,
so a context's instance entries come out of its own share of setup.

The wait budget that these pauses feed into is worked out in the
specification, next to the ready-ray definition.

Wait checker
^^^^^^^^^^^^

``jrt_wait_chk`` is bound to ``jrt_top`` and runs in every top-level test. It
keeps a start cycle per slot and list family. A ray starts its wait when it is
handed to a family (a skid buffer, the priority lane, a slot queue in front of
the lists, or the reissue queue), and a resumed ray when its resume is
matched, and stops it when it issues, which is the
scheduler's taken pick or, for a reissued ray, its lookup less the three
cycles from the turn to the lookup. A ray that comes back from its lookup
with RETRY keeps its start cycle. An instance record that leaf control holds
for want of room in the instance queue has issued its lookup, and it starts a
new wait in the leaf family, which ends when it is picked from the held
record lists (``issue_hold``). Rays waiting on memory are not timed,
because they are not handed to a family until their fill or release.

Two waits sit outside the lists. An object-space ray is timed in the setup
family from the cycle it enters the object queue of ``jrt_inst_ctrl`` until
setup control takes it, and that entry counts as a setup issue. A deep ray is
timed in the box family through the deep lists like any other box ray, except
in the cycles in which its context may not reserve a staging block and holds
no block that is only reserved, so every block it holds is a staged spill.
There the ray waits on memory, and the checker moves its start cycle on by
one cycle. A chained deep ray waiting in the reissue queue is timed in full.
The checker learns each slot's context at admission and tracks open
reservations itself.

The checker asserts that no wait is above 511 cycles and that every issued
ray was timed. At the end of the simulation it prints these lines, which the
measurements read:

.. code-block:: text

   wait-check: list=setup max=<cycles> issued=<count>
   wait-check: list=box max=<cycles> issued=<count>
   wait-check: list=leaf max=<cycles> issued=<count>
   wait-check: resumed max=<cycles> issued=<count>
   wait-check: deep max=<cycles> issued=<count> staged=<cycles>
   wait-check: escalations=<count>
   wait-check: escalations pipe=<setup|box|leaf> ctx=<n> count=<count>
   wait-check: path=<box-reissue|leaf-reissue|held|object> max=<cycles> issued=<count>
   wait-check: violations=<count>

There is one escalation line for each pipeline and context that escalated,
and its counts add up to the total above. An escalated box reissue counts in
the box pipeline, and a leaf escalation of any path in the leaf pipeline. The
four path lines are always printed. They give the largest wait and the issues
of the box and leaf reissue queues, the held instance records and the
object-space queue, each of which is also in its family's figures. The
resumed line gives the largest wait of resumed rays from their match to
their leaf issue, which are also in the leaf figures. The deep
line gives the largest wait of rays picked from a deep list, which
are also in the box figures, and the ray-cycles left out while a context's
blocks were all staged. A ray still waiting at the end counts with its age so far. With
``+wait_report_only`` the bound assertion is off and violations are only
counted, so a measurement can print its figure and fail on its own. A failed
assertion names the list, slot and wait, and in a report-only run the first
ten late rays of each list are printed with their slot, wait and cycle.

The checker also asserts the pause bounds of the box rows of the budget: at
most 16 landing gaps within one box wait (``box_gaps_16``), and a deep head
kept out by reserved blocks for at most 26 cycles in a row
(``staging_pause_26``). It prints both largest values in a ``bound-check``
line. The gap bound is not enforced by box issue. A gap follows a landing
that a push meets in its first cycle, and nothing stops landings from
asking for gaps more often than 16 in 511 cycles, so the assertion is what
would show such traffic. Box issue does not refuse a 17th gap, because the
landing would then have no bound of its own and the returned block would
miss its 26 cycles to the ring.

Timing
^^^^^^

The pick is combinational from registered state: the list counts and head
ages, the eligibility mask and the deficits. The round-robin pointer is
incremented on its register output, so both choices start after the last
pick without an adder behind the requests. Its deepest path is the
round-robin choice, two trees of four-input priority encoders, in parallel
with the escalation compare of one 16-to-1 age multiplexer and two 11-bit
compares. The dequeue and the deficit update follow the pick in the same
cycle. The oldest-head tree has four levels of two-pair merges and ends in
flops.

We synthesized ``jrt_sched`` alone (``make synth UNIT=jrt_sched``) and a box
family of one ``jrt_ready_lists`` and one ``jrt_sched`` connected as in the
unit testbench, both at the ASAP7 slow corner before placement. Inputs and
outputs of ``jrt_sched`` alone are timed against the shared port budget of
40 % of the cycle on each side, which leaves 0.6 ns for a path from an input
to an output, so its port-to-port pick path is reported as failing there. The
connected pair has no such port path, and its register-to-register paths are
the ones that count. The figure of the connected pair was taken before the
pointer moved on after every issue and has not been taken again. The
oldest-head tree has the same logic in both builds of ``jrt_sched`` alone,
where it now misses its flip-flop by 1.2 ps after the input budget. In the
block its head ages come from the lists' registers instead.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Longest path
     - Slack at 3.0 ns
   * - ``jrt_sched`` (commit 2446076)
     - 7,629
     - Context inputs to ``m_pick_ctx``, 1.37 ns of logic. Head ages through
       the oldest-head tree to ``second_age_reg``, 1.69 ns after the
       1.2 ns input budget. Candidate context through the pick to the
       deficit, 1.59 ns from the clock
     - +105.9 ps from an input to a flip-flop, 1.39 ns register to register
   * - ``jrt_sched`` (commit 0e6248b, debt limit and bank)
     - 12,509
     - Head ages through the oldest-head tree to ``second_age_reg`` after the
       1.2 ns input budget. ``s_eligible`` to ``m_pick_ctx`` misses the port
       budget by 701.9 ps
     - -1.2 ps from an input to a flip-flop
   * - Lists and scheduler
     - 46,909
     - Head age through the oldest-head tree to its flops, 1.83 ns. The pick
       and dequeue loop is shorter
     - 1.15 ns

Ports of jrt_ready_lists
^^^^^^^^^^^^^^^^^^^^^^^^

Parameters are ``NUM_SRC`` (skid-buffered sources, default 3),
``OLDEST_FIRST`` (0 for a rotating enqueue arbiter, 1 to link the oldest skid
head first), ``AGE_W`` (head age width, default 11) and ``NUM_CTX`` and
``CTX_W`` (16 and 4, one list for a reissue queue).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous reset
   * - ``s_prio_valid``
     - in
     - 1
     - Priority enqueue, always accepted
   * - ``s_prio_slot``, ``s_prio_ctx``
     - in
     - 8, 4
     - Slot and context of the priority enqueue
   * - ``s_enq_valid``, ``s_enq_ready``
     - in, out
     - ``NUM_SRC``
     - Handshake per skid-buffered source
   * - ``s_prio_age``
     - in
     - ``AGE_W``
     - Age the priority ray already has
   * - ``s_front_valid``
     - in
     - 1
     - Return to the front of a list, always accepted
   * - ``s_front_slot``, ``s_front_ctx``, ``s_front_age``
     - in
     - 8, 4, ``AGE_W``
     - Slot, context and age of the returned ray
   * - ``s_enq_slot``, ``s_enq_ctx``
     - in
     - ``8*NUM_SRC``, ``4*NUM_SRC``
     - Slot and context per source
   * - ``s_enq_age``
     - in
     - ``AGE_W*NUM_SRC``
     - Age each source's ray already has
   * - ``s_deq_valid``, ``s_deq_ctx``
     - in
     - 1, 4
     - Dequeue of that context's head (the scheduler's taken pick)
   * - ``m_deq_slot``
     - out
     - 8
     - Head slot of ``s_deq_ctx``, combinational
   * - ``m_ready``
     - out
     - 16
     - Context has a ready ray
   * - ``m_head_age``
     - out
     - ``16*AGE_W``
     - Age of each head in cycles, zero for an empty list

Ports of jrt_sched
^^^^^^^^^^^^^^^^^^

The parameter ``AGE_W`` must match the lists, and ``NUM_CHARGE`` (default 1)
sets the number of charge inputs.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock and synchronous reset
   * - ``s_ready``
     - in
     - 16
     - Context has a ready ray (``m_ready`` of the lists)
   * - ``s_eligible``
     - in
     - 16
     - Context may issue this cycle. All ones at the top level
   * - ``s_weight``
     - in
     - 64
     - Weight of context ``c`` at bits ``4c+3:4c``, 1 to 15
   * - ``s_head_age``
     - in
     - ``16*AGE_W``
     - Head ages (``m_head_age`` of the lists)
   * - ``s_esc_age``
     - in
     - 10
     - ``ESC_AGE`` register
   * - ``s_charge_valid``, ``s_charge_ctx``
     - in
     - ``NUM_CHARGE``, ``4*NUM_CHARGE``
     - Issues of the pipeline from other paths, charged to the context's
       deficit like an escalated pick
   * - ``m_pick_valid``
     - out
     - 1
     - A context is picked
   * - ``m_pick_ready``
     - in
     - 1
     - The issuing unit takes the pick this cycle
   * - ``m_pick_ctx``
     - out
     - 4
     - Picked context
   * - ``m_pick_escalated``
     - out
     - 1
     - The pick is an escalation
   * - ``m_oldest_valid``, ``m_oldest_age``
     - out
     - 1, ``AGE_W``
     - Escalation candidate and its age in this cycle

Ports of jrt_sched_paths
^^^^^^^^^^^^^^^^^^^^^^^^

Parameters are ``NUM_PATH`` (paths beside the scheduler) and ``AGE_W``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``s_stall``
     - in
     - 1
     - Nobody issues this cycle
   * - ``s_esc_age``
     - in
     - 10
     - The pipeline's escalation age
   * - ``s_pick_valid``, ``s_pick_escalated``, ``s_oldest_valid``,
       ``s_oldest_age``
     - in
     - 1, 1, 1, ``AGE_W``
     - The scheduler's pick and escalation candidate
   * - ``m_pick_ready``
     - out
     - 1
     - The scheduler's pick is taken if valid
   * - ``s_path_valid``, ``s_path_age``
     - in
     - ``NUM_PATH``, ``AGE_W*NUM_PATH``
     - Head of each path and its age
   * - ``m_path_take``
     - out
     - ``NUM_PATH``
     - The path whose head issues, at most one
   * - ``m_path_escalated``
     - out
     - 1
     - The path's issue is an escalation

The lists' ``s_deq_valid`` is ``m_pick_valid & m_pick_ready`` and their
``s_deq_ctx`` is ``m_pick_ctx``. The checkers ``jrt_sched_chk`` and
``jrt_ready_lists_chk`` assert that a pick is always a wanted context, that
the scheduler picks whenever a context is wanted, that an escalated head has
waited ``ESC_AGE`` cycles, and that a slot is on at most one list of the
family. With ``OLDEST_FIRST`` the lists' checker also asserts that no waiting
skid head is older than the one linked (``oldest_head_first``).

Verification
^^^^^^^^^^^^

``make test-sched`` runs one list family with its scheduler (three skid
sources and the priority lane) in a closed loop, in which every picked ray
comes back after a random latency on a random lane. The testbench keeps its
own record of every ray and checks every pick. It takes about 25 seconds.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
     - Measured (seed 1)
   * - Shares under saturation, weight sets equal, 1 to 15 ramp, four
       contexts, 15 against 1, all 15 and random, 10,000-cycle windows every
       500 cycles
     - Within 5 % of ``weight / sum``
     - Worst 3.95 % (ramp, weight 1)
   * - Escalation, one context with 40 rays arriving one per cycle against an
       equal-weight neighbour, ``ESC_AGE`` 32
     - A head that has waited 32 cycles is the pick in that cycle, and the
       escalated context's issues match its neighbour's within 2
     - Largest wait 32, 1500 against 1499 issues
   * - Wait bound, one weight-1 context holding 150 slots, three contexts
       toggling eligibility, ``ESC_AGE`` 256, 100 and 8
     - At most ``ESC_AGE + 255``
     - Largest waits 270, 248 and 248
   * - Two contexts (weights 1 and 15) whose heads wait 2,100 cycles while
       picks are held off, with later rays joining behind them, ``ESC_AGE``
       256
     - An escalated pick is offered in every held cycle once a head is two
       cycles past ``ESC_AGE`` (a skid source links a ray a cycle or two after
       its handshake), every pick after the hold is escalated, the two heads
       that waited past 2047 cycles leave first, and each list keeps its order
     - As expected
   * - Shares with charges: weights 15 and 1 with 20 % and 3 % of cycles
       charged to them, and weights 15, 15, 15 and 1 with 10 % and 0.5 %
       charged to the second 15 and the 1. A charged cycle takes the issue
       slot from the scheduler
     - Picks and charges together within 5 % of ``weight / sum``
     - Worst 2.72 % and 1.66 %
   * - A context charged past its share (30 % and 30 % of cycles to two
       contexts at ``ESC_AGE`` 100, and 100 % to the weight-1 context of the
       two-context set at ``ESC_AGE`` 8)
     - Debt held at its limit, escalation still fires, waits counted in pick
       cycles at most ``ESC_AGE + 255``
     - Largest waits 254 and 255 pick cycles (591 and 1,217 cycles)
   * - Shares at the slot limits of admission: weights 1 to 15 and 15, each
       context with ``ceil(224 * w / 135)`` rays, a return after 20 to 28
       cycles and, every 20 to 26 issues, one of 150 to 450 cycles, the two
       lightest contexts charged at 0.5 % of cycles for the first 8,000,
       ``ESC_AGE`` 240, 10,000-cycle windows every 500 cycles after 20,000
     - Within 5 % of ``weight / sum``
     - Worst 1.45 % (weight 2), 744 of 813 issues escalated for weight 1.
       With the fixed debt limit of 32, 6.85 %
   * - The slot-limited set with every ray of the weight-1 context held out
       of the lists for 1,500 cycles from cycle 30,000
     - Weight-1 issues within 5 % of ``weight / sum`` in every window that
       holds the gap and the 1,000 cycles after it
     - Worst 1.45 %. With credit capped at the weight, 12.25 %
   * - Round-robin order in every loop above
     - Each pick that is not escalated is the pick of a model of the rules
       under DWRR, which takes the escalated picks and charges from the run
     - As expected
   * - Escalation candidate in every loop above
     - ``m_oldest_age`` is the age of a wanted head, an escalated pick is that
       head, and no head the tree saw a cycle earlier is older
     - As expected
   * - Random traffic on all lanes, stalls, eligibility changes, a reset in
       mid-traffic, then a full drain
     - FIFO order per source, no ray lost or duplicated, empty lists after
       reset and a ray accepted in the first cycle after it
     - As expected

``make test-leaf-lists`` runs the lists of the leaf family alone, with
``OLDEST_FIRST`` set. Two hundred resumes are matched one per cycle, and each
is offered two cycles after its match, as the resume queue does, against a
leaf queue that offers a fresh ray in every cycle. Every resume must be linked
within 3 cycles of its match, plus one cycle for each older resume still
waiting and two for the leaf queue's skid buffer, and each list must come out
in ready order. The longest resume takes 29 cycles from match to link. With
the rotating arbiter instead, 85 of the 200 resumes are late (53 cycles at
most) and 48 rays leave their list ahead of an older one.

A charge rate close to a light context's whole share is not in the table on
purpose. Its list picks then come rarely enough that its heads reach
``ESC_AGE``, escalation gives it more than its share, and the debt limit
drops the excess. Reissues in the block follow the context's own issues, so
they stay well below its share.

Every share set runs at an ``ESC_AGE`` of 256, the reset value of
ESC_AGE_SETUP (ESC_AGE_BOX resets to 271 and ESC_AGE_LEAF to 280). In the
ramp set (weights 1 to 15 and one more 15, a sum of 135) a weight-1 context
needs two rays to stay saturated, and its second ray waits about 270 cycles,
so it is escalated. The ramp set escalated 316 picks and its worst window was
3.95 % off (the weight-1 context), and the random set escalated 533 picks
with a worst window 0.62 % off. The all-15 set escalated 3 picks with a
worst window 0.00 % off. Its eight rays per context do not keep every list
busy through a round, and while contexts lost their credit with an empty
list it escalated 15,337 picks. Before the pointer moved on after every
issue, the ramp and random sets escalated 2,441 and 4,242 picks.

Every pick of the share, wait and random loops that is not an escalation is
compared with a model of the round-robin rules above (the ``round-robin
order`` lines), and the checker asserts that such a pick, while some wanted
context has credit, is the first wanted context with credit after the last
round-robin pick (``pick_has_credit``, ``turn_passes_on``).

The held-off case is the only one in which a second-oldest head reaches the
saturated age. In a copy of the scheduler whose second candidate age wraps
to 0 there instead of holding at 2047, the two saturated heads no longer
leave first and the case fails.

Proofs of the leaf and setup orders
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Beside the scheduler proof, ``make formal`` runs a wait proof of each of the
two other issue orders. Both harnesses follow every ray in the way the
scheduler harness does: each path is a queue of two rays, every ray keeps its
age and its wait, and the property is that no ray waits the bound or longer.
The escalation age is 2, and the units are built with 8 slots, which the
harness sets through ``JRT_NUM_SLOTS`` on the command line. Weights are free
but hold from the first cycle, and every charge goes to a context in use.

.. list-table::
   :header-rows: 1

   * - Proof
     - Units and size
     - Property
     - Assumptions
     - Depth
   * - ``leaf_pick``
     - ``jrt_leaf_pick`` behind the leaf ``jrt_sched``, one context list,
       the reissue queue and the held records of one context
     - Every ray issues within 8 counted cycles (the escalation age and one
       per ray), and at most one ray issues per cycle. Once the oldest ray
       that may issue is two cycles past the escalation age, every counted
       cycle issues a ray at most one cycle younger than it
       (``oldest_first``), the cycle being the reissue and held-record
       stamps, which start a cycle before the ray model's ages. A cycle counts when
       the line queue has room, and for a held record only when the
       instance queue has also had room in this cycle and the one before,
       because the held-record scheduler sees a context a cycle after it
       becomes eligible
     - Every reissue and held record is charged. Room of either queue is free
     - 13 cycles
   * - ``setup_order``
     - ``jrt_setup_ctrl`` behind the setup ``jrt_sched``, two context lists
       and the object-space queue
     - A world ray is picked, and an object-space ray enters setup, within
       12 counted cycles (the escalation age, one per ray and one per entry
       of the world queue). A cycle counts when setup would take an entry
     - The REQ read is granted in the cycle it is asked, whose arbitration
       is a pause of the ray buffer, and writeback always has room. Every
       object-space setup is charged as setup takes it
     - 20 cycles

Both are bounded, so they only show that no wait reaches its bound within
the depth from reset. In ``make formal`` with two proofs at a time the leaf
proof took 207 s of wall time (199 s of process time) and the setup proof
35 s (34 s). The induction of the scheduler proof does not close on
them, because the reissue queue, the held-record lists and the world queue
hold rays that the ray model would have to be tied to, and ABC's ``pdr`` was still opening frames
after 20 minutes on the setup harness and after 5 minutes on the leaf
harness (10 minutes on a larger one, with four lists and 16 slots).

Note that the depths are short against the bounds. A cover check on each
harness, run outside ``make formal``, reached no wait of 6 counted cycles
within the 13 cycles of the leaf proof, and no wait of 10 within 17 cycles
on the setup harness. So the two wait bounds cannot be reached within the
depths, and they say little. The leaf proof's ``oldest_first`` is the
property that matters there. It fails at cycle 6 on two faulty copies of
``jrt_leaf_pick``, one without escalation and one in which a held record
always wins the escalation against the reissue queue. The setup harness has
no such property, because its decisions are registered and a world ray's
pick waits for the world queue's room. An unbounded proof needs invariants
that tie the queues inside the units to the ray model.

The same bounds are asserted per head in the bound checkers, so every
simulation with the checkers checks them at full size. ``jrt_leaf_pick_chk``
counts, for the reissue head and for each context's held-record head, the
counted cycles since it became the head (``reissue_head_wait_bounded``,
``hold_head_wait_bounded``), and ``jrt_setup_ctrl_chk`` counts the cycles in
which setup is ready for the object-space head
(``object_head_wait_bounded``). Each allows the escalation age, one cycle for
each of the 256 slots and four more, and the object-space head also the four
entries of the world queue. These bounds are far above the 511 cycles of the
wait checker, so they catch a head that is passed over for good rather than
a late one. The counterpart of ``oldest_first`` in simulation is
``escalation_takes_oldest`` with ``escalation_issues`` in
``jrt_leaf_pick_chk``, which compare the issued head with the candidates of
the three paths.
