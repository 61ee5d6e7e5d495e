Ray buffer
~~~~~~~~~~

``jrt_ray_buffer`` holds every per-slot record that is not a list link or a
stack entry: the request, the box and triangle records of both spaces, the
best hit, the parked candidate, the culling distance and the control state.
It has no behaviour of its own beyond port sharing. Each record array is one
macro behind ``jrt_ram_sp`` or ``jrt_ram_1r1w``, with one named port per user,
and read data is valid in the cycle after the read only. HIT and CAND each have a
second copy that takes every write and serves one reader of commit's divide
list, so that reader never waits. The culling distance and
the control state are flops, read in the cycle the slot is presented.

Arrays and users
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Array
     - Macro
     - Writers
     - Readers
     - Sharing
   * - REQ (beat 0 of the request)
     - 256 x 256, one port
     - Intake (``s_req_wr_*``)
     - Setup (``s_req_setup_*``), instance transform (``s_req_xform_*``)
     - Round robin over the three, each with valid and ready
   * - WBOX, OBOX
     - 2 x 256 x 256, 1R1W
     - Setup (``s_box_wr_*``, ``s_box_wr_object`` selects OBOX)
     - Box issue (``s_box_rd_*``)
     - None
   * - WTRI, OTRI
     - 2 x 256 x 256, 1R1W
     - Setup (``s_tri_wr_*``)
     - Leaf issue (``s_tri_rd_*``)
     - None
   * - HIT
     - 256 x 256, 1R1W
     - Commit (``s_hit_commit_*``), setup initialization (``s_hit_init_*``)
     - Leaf issue (``s_hit_leaf_*``)
     - Commit always wins. Setup's write waits, with ready low, in a cycle
       with a commit write
   * - HIT finish copy
     - 256 x 256, 1R1W
     - The writes of HIT
     - Finish (``s_hit_finish_*``)
     - None
   * - CAND
     - 256 x 256, one port
     - Commit (``s_cand_*``)
     - Commit, for a resume
     - None
   * - CAND job copy
     - 256 x 256, 1R1W
     - The writes of CAND
     - Commit, for an any-hit job (``s_cand_job_*``)
     - None
   * - Culling distance
     - 256 x 32 flops
     - Setup (``s_cull_init_*``), commit (``s_cull_wr_*``)
     - Box issue, leaf issue, stack (``s_cull_*_slot`` to ``m_cull_*``,
       combinational)
     - Both writes in one cycle are allowed on different slots

The REQ read data ``m_req_data`` is shared, and ``m_req_setup_valid`` or
``m_req_xform_valid`` says whose read it is. Leaf issue's HIT read returns on
``m_hit_data`` and the finish read on ``m_hit_finish_data``. The box and triangle
reads select the world or object macro with ``s_*_rd_object``, and the result
is multiplexed by the registered selection. The contents of the records are
defined by their writers.

Control state
^^^^^^^^^^^^^

The control state of a slot is the 148-bit record of ``jrt_defs.vh``, kept in
flops as field groups. Each group is its own array
(``jrt_ray_field``, or ``jrt_ray_seq`` for the park sequence) with only the
write lanes of the units that write it and only the read lanes of the units
that read it. A group splits off wherever its set of writers or readers
differs from its neighbour's, so the owner field is five groups and the next
node two. Each read lane returns its slot's value in the same cycle, and a
write lands at the clock edge, so a read of a slot that is written in the same
cycle returns the old value.

.. list-table:: Field groups
   :header-rows: 1

   * - Group
     - Bits
     - Write lanes, in rising priority
     - Read lanes
     - Reset
   * - Context
     - 7:4
     - Admission
     - Box issue, leaf issue, leaf step, box queue, leaf queue, setup
       writeback, finish, park
     - \-
   * - Port
     - 9:8
     - Admission
     - Finish
     - \-
   * - Tag
     - 41:10
     - Admission
     - Finish, resume match
     - \-
   * - Ray flags
     - 49:42
     - Admission
     - Leaf issue
     - \-
   * - Instance mask
     - 57:50
     - Admission
     - Leaf issue
     - \-
   * - Space (1 for object space)
     - 58
     - Admission, pop, instance entry
     - Box issue, leaf issue
     - 0
   * - Next offset
     - 90:59
     - Admission, box writeback, pop, instance entry
     - Box issue, leaf issue
     - \-
   * - Next code
     - 94:91
     - Admission, box writeback, pop, instance entry
     - Leaf issue
     - \-
   * - Leaf position (next triangle)
     - 97:95
     - Admission, box writeback, pop, leaf step, instance entry
     - Leaf issue, leaf step
     - \-
   * - BLAS base (address bits 47:6)
     - 139:98
     - Instance entry
     - Box issue, leaf issue
     - \-
   * - Park sequence
     - 147:140
     - Admission, commit
     - Finish, resume match
     - 0

The five owner groups share one write lane, and so do the two next node
groups. Lanes are numbered in the order of the table, from 0. When two lanes
write one group of a slot in the same cycle, the higher lane wins, so the
units rank as admission, box writeback, pop, leaf step, instance entry and
commit on every group they share. The park sequence ignores data and
advances by one when any of its lanes is valid, and two lanes on one slot
advance it by one in all. A lane whose valid is low never changes its slot,
whatever its data. The pop lane relies on that, because the stack leaves its
pop entry undefined when nothing was found.

The state field (bits 3:0) has no storage. Admission writes it as zero, and
no unit reads it, so it reads as zero. Groups without a reset value are
written at admission, or before their first reader in the case of the BLAS
base, so only space and the park sequence are reset. The stack depth and the
instance boundary live in ``jrt_stack``, next to the logic that updates them,
and are not repeated here.

``jrt_top`` does the wiring. It gives each unit's write lane, with its field
mask, to the groups that the mask can name, and it builds each reader's
148-bit record from the groups that reader uses, with every other field at
zero. For example, the resume match gets the tag and the park sequence, and
its record has zeros in the other 108 bits.

No group is on a macro. The ones over 4,096 bits (tag, next offset and BLAS
base) each have two readers, and every reader takes its data in the cycle it
presents the slot, which the one-cycle read of ``jrt_ram_1r1w`` cannot give.
A macro would need a copy per reader and readers that present their slot a
cycle earlier, and those readers' ports are fixed.

Ports
^^^^^

The table groups the ports of one user. Record ports are 256 bits wide, slot
ports 8 bits. Each group's lanes are packed with lane 0 at the bottom, and the
lane counts are parameters (``NUM_CTX_RD``, ``NUM_NEXT_WR`` and so on) whose
defaults are the top level's.

.. list-table::
   :header-rows: 1

   * - Ports
     - Direction
     - Description
   * - ``s_req_wr_valid``, ``s_req_wr_ready``, ``s_req_wr_slot``,
       ``s_req_wr_data``
     - in, out, in, in
     - Intake write of beat 0
   * - ``s_req_setup_valid``, ``s_req_setup_ready``, ``s_req_setup_slot``
     - in, out, in
     - Setup read
   * - ``s_req_xform_valid``, ``s_req_xform_ready``, ``s_req_xform_slot``
     - in, out, in
     - Instance transform read
   * - ``m_req_setup_valid``, ``m_req_xform_valid``, ``m_req_data``
     - out
     - REQ read data, one cycle after the granted read
   * - ``s_box_wr_valid``, ``s_box_wr_object``, ``s_box_wr_slot``,
       ``s_box_wr_data``
     - in
     - Box record write
   * - ``s_box_rd_valid``, ``s_box_rd_object``, ``s_box_rd_slot``,
       ``m_box_rd_data``
     - in, in, in, out
     - Box record read
   * - ``s_tri_wr_valid``, ``s_tri_wr_object``, ``s_tri_wr_slot``,
       ``s_tri_wr_data``
     - in
     - Triangle record write
   * - ``s_tri_rd_valid``, ``s_tri_rd_object``, ``s_tri_rd_slot``,
       ``m_tri_rd_data``
     - in, in, in, out
     - Triangle record read
   * - ``s_hit_commit_valid``, ``s_hit_commit_slot``, ``s_hit_commit_data``
     - in
     - Commit write of the best hit, never refused
   * - ``s_hit_init_valid``, ``s_hit_init_ready``, ``s_hit_init_slot``,
       ``s_hit_init_data``
     - in, out, in, in
     - Setup's initial best hit
   * - ``s_hit_leaf_valid``, ``s_hit_leaf_slot``
     - in
     - Leaf issue read, never refused
   * - ``s_hit_finish_valid``, ``s_hit_finish_slot``
     - in
     - Finish read of the finish copy, never refused
   * - ``m_hit_leaf_valid``, ``m_hit_data``
     - out
     - Leaf issue's HIT read data, one cycle after the read
   * - ``m_hit_finish_valid``, ``m_hit_finish_data``
     - out
     - The finish read data, one cycle after the read
   * - ``m_hit_finish_empty``
     - out
     - Empty flag of the HIT record at ``s_hit_finish_slot``, combinational
   * - ``s_cand_valid``, ``s_cand_write``, ``s_cand_slot``, ``s_cand_wdata``,
       ``m_cand_rdata``
     - in, in, in, in, out
     - CAND access. A write also goes to the job copy
   * - ``s_cand_job_valid``, ``s_cand_job_slot``, ``m_cand_job_rdata``
     - in, in, out
     - Any-hit job read of the job copy, never refused
   * - ``s_cull_init_valid``, ``s_cull_init_slot``, ``s_cull_init_data``
     - in
     - Culling distance set to tmax at setup
   * - ``s_cull_wr_valid``, ``s_cull_wr_slot``, ``s_cull_wr_data``
     - in
     - Culling distance refresh by commit
   * - ``s_cull_box_slot``, ``m_cull_box``, ``s_cull_leaf_slot``,
       ``m_cull_leaf``, ``s_cull_stack_slot``, ``m_cull_stack``
     - in, out
     - Culling distance reads, 32 bits each
   * - ``s_owner_wr_valid``, ``s_owner_wr_slot``, ``s_owner_wr_ctx``,
       ``s_owner_wr_port``, ``s_owner_wr_tag``, ``s_owner_wr_flags``,
       ``s_owner_wr_mask``
     - in
     - Owner write by admission
   * - ``s_space_wr_*``, ``s_next_wr_*``, ``s_leaf_wr_*``
     - in
     - Group writes, one lane per writer (valid, slot and data, and for the
       next node an offset and a code)
   * - ``s_blas_wr_valid``, ``s_blas_wr_slot``, ``s_blas_wr_data``
     - in
     - BLAS base write by instance entry
   * - ``s_seq_wr_valid``, ``s_seq_wr_slot``
     - in
     - Park sequence steps
   * - ``s_<group>_rd_slot``, ``m_<group>_rd_data``
     - in, out
     - Group reads, one lane per reader, for the groups ``ctx``, ``port``,
       ``tag``, ``flags``, ``mask``, ``space``, ``offset``, ``code``,
       ``leaf``, ``blas`` and ``seq``

Synthesis
^^^^^^^^^

``make synth UNIT=jrt_ray_buffer`` keeps each field group as a module of its
own, so the flow reports each one. The figures are at the slow corner before
placement, with the top level's lane counts. Slack is the worst setup slack
into the group's flip-flops.

.. list-table::
   :header-rows: 1

   * - Group
     - Lanes (write, read)
     - Flip-flops
     - Cells
     - Area (um^2)
     - Slack (ps)
   * - Context
     - 1, 8
     - 1,024
     - 20,638
     - 2,355
     - +1,478.7
   * - Port
     - 1, 1
     - 512
     - 3,076
     - 426
     - +1,497.4
   * - Tag
     - 1, 2
     - 8,192
     - 63,872
     - 8,158
     - +1,443.7
   * - Ray flags
     - 1, 2
     - 2,048
     - 16,061
     - 2,063
     - +1,473.0
   * - Instance mask
     - 1, 1
     - 2,048
     - 11,571
     - 1,634
     - +1,460.8
   * - Space
     - 3, 2
     - 256
     - 3,733
     - 431
     - +1,489.3
   * - Next offset
     - 4, 2
     - 8,192
     - 112,446
     - 12,974
     - +1,353.7
   * - Next code
     - 4, 2
     - 1,024
     - 15,549
     - 1,740
     - +1,399.3
   * - Leaf position
     - 5, 3
     - 768
     - 15,592
     - 1,688
     - +1,428.3
   * - BLAS base
     - 1, 2
     - 10,752
     - 83,928
     - 10,658
     - +1,443.4
   * - Park sequence
     - 2, 2
     - 2,048
     - 28,922
     - 3,318
     - +1,151.8
   * - Rest of the unit
     - \-
     - 8,205
     - 100,520
     - 28,211 with 42 macros
     - \-

These figures were taken before the HIT finish copy and the CAND job copy,
which add 16 macros. The whole unit was then 73,655 um^2 and 475,908 cells. Its worst path is from a
read slot port to a read data port of the park sequence, at +108.6 ps under
the port budgets. The groups' write lanes carry data in this build even where
the top level drives a constant (admission writes the root node, leaf
position 0 and world space), so the whole design can trim more.

Notes
^^^^^

Leaf issue reads HIT for every item of the triangle pipe, so a finish that
shared its read port found a free cycle only now and then, and a busy
triangle pipe held the head of commit's divide list while the divider idled.
The finish lane therefore reads a copy of its own, written in the same cycle
as HIT by the same writer. CAND is read for a resume in the cycle that the
resume's own slot leaves free, and an any-hit job used to wait for a cycle
with neither a park nor a resume, which a run of parks and resumes could put
off for hundreds of cycles. Its job copy removes that wait in the same way.
We also keep one empty flag per slot in flops (``hit_empty_reg``), written
with every HIT write from bit 193 of the record, so that commit finishes a
ray without a hit without reading its record.

The unit test (``make test-raybuf``) covers the control groups, HIT and
CAND. It writes HIT through both writers and reads it on both lanes, in one
cycle on one slot and on different slots, and reads the CAND job copy beside
CAND writes and resume reads. For the control groups it drives
the six writers and nine readers through the group lanes the way ``jrt_top``
does and compares every read with a model of the record. The directed cases
keep every lane busy on different slots, put each pair of writers and then
all six on one slot, and reset in mid-traffic. The other record arrays are
exercised at the top level.
