Result ports
~~~~~~~~~~~~

``jrt_result`` turns records from hit commit and immediate results from
intake into the two-beat results of the four result ports. A commit record
(final result or ANYHIT) is written into a record array and linked onto its
port's result list. Each cycle one list head, from a
port whose queue has room, is read, formatted and placed in that port's
two-entry queue. Intake's INVALID, REJECTED and RETRY results go into a
separate eight-entry queue per port. Each port has an output register that
holds one result for its two beats and takes from the two queues in turn.

The array has two entries per slot, one for an ANYHIT record and one for the
final result, so entry ``256f + s`` belongs to slot ``s`` with ``f`` set for a
final result. Normally a slot has one record in the unit, because a parked
ray waits for a resume that the shader sends only after it has seen the
ANYHIT record. A parked ray can however be aborted (context reset or error)
while its ANYHIT record still waits on a blocked port, and its final result
then takes the second entry behind it on the same list. The lists are singly
linked through a 512 x 9 link array in flops, with a head, a tail and a count
per port, so a record is appended and another popped in the same cycle
without a search. A ray whose port is backed up waits on its list, which
delays neither commit nor any other port.

A second ANYHIT record of one slot while the first is still listed can only
come from a resume that guessed a handle the shader had not yet received.
The new record then replaces the listed one in place, so the earlier
candidate, already decided by that resume, is not reported. This keeps a core
that stops taking results from piling up records or stalling commit. When
the new record arrives in the cycle in which the listed one is popped, the
listed one is delivered and the new one is appended as a fresh entry. Commit
is therefore never held back outside reset, and ``s_com_ready`` depends on
no input but ``rst_n``. An earlier version held commit back for that one
cycle, and the path from ``s_com_slot`` to ``s_com_ready`` missed setup in
layout.

Formatting and order
^^^^^^^^^^^^^^^^^^^^

Beat 0 is ``m_res_data[128p+127:128p]`` with ``m_res_last`` low and beat 1
follows with it high. The unit zeros the fields that the specification marks
as HIT and ANYHIT only for every other status, and fills slot and park
sequence only for ANYHIT, so commit does not have to clean them. The record
array is a ``jrt_ram_1r1w`` of 512 x 209 bits (tag, status, context,
front-facing bit, park sequence, t, primitive ID, u, v, instance ID).

A record is held in a register for a cycle before it is written into the
array, because commit's outputs reach the unit with 40% of the cycle gone
and the macros' data setup did not fit in the rest (the first layout's
clock tree step held at -365.0 ps on ``wdata_in``). A pop of the entry being
written in that cycle takes the record from the register.

Commit records of one port leave in the order they were appended, and
immediate results of one port in the order they arrived. The two kinds take
turns when both are waiting, so an immediate result can overtake a ray's
final result, as the specification allows. An ANYHIT record always leaves
before the same ray's next record.

Slot release and ray count
^^^^^^^^^^^^^^^^^^^^^^^^^^

When a final record enters its port queue, its slot is marked in a 256-bit
release set. Each cycle the lowest marked slot whose ``spill_busy`` bit is low
is released on ``m_free_*`` (one per cycle, through the same priority tree as
intake's allocation). ``spill_busy`` is an input per slot from the stack unit,
high while the slot has a spill write without its response. A final record
also pulses ``rays_done`` for its context (RAYS_DONE). Immediate results
release nothing, because their rays never held a slot.

Room toward intake
^^^^^^^^^^^^^^^^^^

``res_room[p]`` is high while port ``p``'s immediate queue holds at most four
results and fewer than eight records wait on its list. Intake decides on a
port's head ray only while the bit is high and presents a refusal on the
port's own lane in the next cycle, so at most two results can arrive after
the bit falls and the queue never overflows. The four lanes are independent,
so all four ports can get an immediate result in one cycle. The list limit closes the port of a core that stops taking
results: its request port stops after the rays already queued, its rays in
flight finish onto its list, and it cannot take every slot from the other
cores.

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
     - Clock and synchronous reset. Reset drops every waiting record
   * - ``port_hold``
     - in
     - 1
     - ``!rst_n``, holds ``m_res_valid`` low
   * - ``m_res_valid``, ``m_res_ready``, ``m_res_last``, ``m_res_data``
     - out, in, out, out
     - 4, 4, 4, 512
     - Result ports as in the specification. Valid is low in reset and in
       the cycle in which reset is released, and the data is zero from the
       first edge in reset
   * - ``s_com_valid``, ``s_com_ready``
     - in, out
     - 1
     - Commit record handshake. Ready is high outside reset
   * - ``s_com_slot``, ``s_com_port``, ``s_com_status``
     - in
     - 8, 2, 4
     - Slot, port and status (a final status or ANYHIT)
   * - ``s_com_tag``, ``s_com_ctx``, ``s_com_seq``
     - in
     - 32, 4, 8
     - Owner fields and park sequence from the ray buffer's control state
   * - ``s_com_front``, ``s_com_t``, ``s_com_prim``, ``s_com_u``,
       ``s_com_v``, ``s_com_inst``
     - in
     - 1, 32, 32, 32, 32, 32
     - Hit fields, ignored unless the status is HIT or ANYHIT
   * - ``s_imm_valid``, ``s_imm_status``, ``s_imm_tag``, ``s_imm_ctx``
     - in
     - 4, 16, 128, 16
     - Immediate results from intake, one lane per port (port ``p`` at bit
       ``p`` and fields ``4p+3:4p``, ``32p+31:32p``, ``4p+3:4p``), no ready
   * - ``res_room``
     - out
     - 4
     - Intake may pick a ray of port ``p``
   * - ``spill_busy``
     - in
     - 256
     - Slot ``s`` has a spill write outstanding
   * - ``m_free_valid``, ``m_free_slot``
     - out
     - 1, 8
     - Slot release toward intake, no ready
   * - ``rays_done``
     - out
     - 16
     - One-cycle pulse per final result of an admitted ray, by context, low
       while ``rst_n`` is low

Commit gives only the slot, status and hit fields. The top level reads the
tag, context, port and park sequence from the slot's control state in the
ray buffer and presents them with the record.

Latency
^^^^^^^

A commit record taken in cycle ``n`` can be popped in ``n + 1``, enters its
port queue at the end of ``n + 2``, and its beat 0 is on the port in ``n +
4`` at the earliest. An immediate result taken in cycle ``n`` is on the port
in ``n + 2`` at the earliest. A port delivers one result every two cycles, and
the list pop serves one record per cycle for all ports together. A final
record's slot is released in ``n + 4`` at the earliest.

``make synth UNIT=jrt_result`` builds the record array from sixteen of the
PDK's 128 x 64 register-file macros (see the README for its figures).

``jrt_result_chk`` asserts that ``port_hold`` is ``!rst_n``, that an entry is
never appended while it is on a list, that a pop takes a listed entry, that
neither queue overflows, that a beat is held while it is not taken, that beat
1 follows beat 0, and that ``rays_done`` pulses for at most one context per
cycle.

Verification
^^^^^^^^^^^^

``make test-result`` drives commit records, immediate results, spill-busy
bits and port readiness from a C++ testbench that formats every expected
result from the specification's tables and matches each delivered result on
its port. It emulates intake's rule of starting a new ray of a port only
while ``res_room`` is high. It runs in under a second after a build of about
ten seconds.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (seed 1)
   * - 20,000 cycles with each port ready 40 to 100% of the time, then
       5,000 cycles at full readiness: every result delivered once, on its
       port, in two beats, held while not taken
     - Pass
   * - ANYHIT records with their handle, followed by further ANYHIT or final
       records of the same ray after the earlier one was delivered
     - Pass
   * - A final result (abort) or a second ANYHIT record (guessed resume) of
       a ray whose ANYHIT record is still waiting: the final result never
       overtakes it, and a replaced record is either delivered before the
       replacement or not at all, which happens at least once
     - Pass
   * - A second ANYHIT record offered in each of eight cycles after the
       blocked port is released, so that one offer meets the pop of the
       waiting record: commit is not held back, and both records are
       delivered
     - Pass
   * - Every slot released once, only after its final record, never while
       its spill-busy bit was high in the cycle before
     - Pass
   * - One port never ready for 4,000 cycles: nothing delivered on it, over
       300 results on each other port, at most three of its slots released
       ahead of delivery
     - Pass
   * - One port loaded with commit records and immediate results together:
       no immediate result waits more than 48 cycles
     - Pass
   * - Immediate results only, one offered every cycle to a random port:
       over 1,800 accepted in 2,000 cycles
     - Pass
   * - Immediate results offered on all four lanes in every cycle: over 900
       accepted on each port in 2,000 cycles, then 5,000 cycles of mixed
       traffic with results on several lanes in one cycle
     - Pass
   * - ``rays_done`` pulses against the final records sent, per context
     - Pass
   * - Four global resets in mid-traffic, each followed by a record in the
       first cycle after it, with every valid output, ``s_com_ready`` and
       ``rays_done`` low in reset and in the cycle in which it is released
     - Pass
