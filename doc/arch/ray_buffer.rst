Ray buffer
~~~~~~~~~~

``jrt_ray_buffer`` holds every per-slot record that is not a list link or a
stack entry: the request, the box and triangle records of both spaces, the
best hit, the parked candidate, the culling distance and the control state.
It has no behaviour of its own beyond port sharing. Each array is one macro
behind ``jrt_ram_sp`` or ``jrt_ram_1r1w``, with one named port per user, and
read data appears in the cycle after the read.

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
     - Leaf issue (``s_hit_leaf_*``), finish (``s_hit_finish_*``)
     - Commit and leaf issue always win. Setup's write and finish's read
       wait, with ready low, in a cycle where the other user of the port is
       active
   * - CAND
     - 256 x 256, one port
     - Commit (``s_cand_*``)
     - Commit
     - None
   * - Culling distance
     - 256 x 32 flops
     - Setup (``s_cull_init_*``), commit (``s_cull_wr_*``)
     - Box issue, leaf issue, stack (``s_cull_*_slot`` to ``m_cull_*``,
       combinational)
     - Both writes in one cycle are allowed on different slots

The REQ read data ``m_req_data`` is shared, and ``m_req_setup_valid`` or
``m_req_xform_valid`` says whose read it is. ``m_hit_data`` is shared the same
way by ``m_hit_leaf_valid`` and ``m_hit_finish_valid``. The box and triangle
reads select the world or object macro with ``s_*_rd_object``, and the result
is multiplexed by the registered selection. The contents of the records are
defined by their writers.

Control state
^^^^^^^^^^^^^

The control state of a slot is a 148-bit record in flops. Writers use
``NUM_CTL_WR`` generic ports (default 4). Each carries a slot, a full record
and a seven-bit field mask, and only the fields named in the mask are
written. The park sequence field advances by one when its mask bit is set,
whatever the data. When two ports write the same field of one slot in a
cycle, the higher port number wins. ``NUM_CTL_RD`` read ports (default 4)
return a slot's whole record combinationally.

.. list-table:: Control record
   :header-rows: 1

   * - Bits
     - Field
     - Mask bit
     - Reset
   * - 3:0
     - State, coded by the users
     - 0
     - 0
   * - 57:4
     - Owner: context (7:4), port (9:8), tag (41:10), ray flags (49:42),
       instance mask (57:50)
     - 1
     - \-
   * - 58
     - Space, 1 for object space
     - 2
     - 0
   * - 94:59
     - Next node: child offset (90:59), stack code (94:91)
     - 3
     - \-
   * - 97:95
     - Leaf position, index of the next triangle in the leaf
     - 4
     - \-
   * - 139:98
     - BLAS base address bits 47:6
     - 5
     - \-
   * - 147:140
     - Park sequence
     - 6
     - 0

Fields without a reset value are written at admission or before their first
reader, like the record arrays. The stack depth and the instance boundary live
in ``jrt_stack``, next to the logic that updates them, and are not repeated
here.

Ports
^^^^^

The table groups the ports of one user. Record ports are 256 bits wide, slot
ports 8 bits.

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
   * - ``s_hit_finish_valid``, ``s_hit_finish_ready``, ``s_hit_finish_slot``
     - in, out, in
     - Finish read
   * - ``m_hit_leaf_valid``, ``m_hit_finish_valid``, ``m_hit_data``
     - out
     - HIT read data, one cycle after the read
   * - ``s_cand_valid``, ``s_cand_write``, ``s_cand_slot``, ``s_cand_wdata``,
       ``m_cand_rdata``
     - in, in, in, in, out
     - CAND access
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
   * - ``s_ctl_wr_valid``, ``s_ctl_wr_slot``, ``s_ctl_wr_fields``,
       ``s_ctl_wr_data``
     - in
     - Control writes, one lane per port (1, 8, 7 and 148 bits each)
   * - ``s_ctl_rd_slot``, ``m_ctl_rd_data``
     - in, out
     - Control reads, one lane per port (8 and 148 bits each)

Notes
^^^^^

The finish read of HIT waits while leaf issue reads in every cycle. Leaf issue
runs at about 0.3 per cycle in the throughput budget, so the wait is short in
practice, but it is not bounded by the ray buffer itself. The ray buffer has
no unit test of its own. It passes lint and elaboration, and it is exercised
once the block is assembled.
