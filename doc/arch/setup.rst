Ray setup
~~~~~~~~~

``jrt_setup`` takes a ray (origin and direction, with a tag that names the
slot and space) into one of eight entries. In the cycle after it is taken, the
direction is flushed and the axes are chosen (``jrt_setup_axes``), and the
entry joins a queue that sends its three reciprocal divides to the divider
pool, one per cycle. Quotients return out of order by their tag (entry and
axis). The third quotient of an entry puts it on a completion queue, from
which it takes the two shear multiplies and leaves through a four-deep output
queue. A multiply starts only when the output queue has room for it and for
every multiply already in flight, so a stalled consumer never loses a record.

With the pool's six engines, setup alone sustains 0.333 rays per cycle, which
is the pool's one divide per cycle (``make test-setup``).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_valid``, ``s_ready``
     - in, out
     - 1
     - Ray handshake
   * - ``s_tag``
     - in
     - ``TAG_W``
     - Slot and space, returned with the records
   * - ``s_org``, ``s_dir``
     - in
     - 96 each
     - Origin and direction, x in bits 31:0
   * - ``m_div_*``, ``s_div_*``
     - out, in
     -
     - Setup requester of ``jrt_div_pool``
   * - ``m_valid``, ``m_ready``, ``m_tag``
     - out, in, out
     -
     - Record handshake
   * - ``m_org``, ``m_dir``, ``m_inv``
     - out
     - 96 each
     - Origin, flushed direction and reciprocals
   * - ``m_axes``
     - out
     - 6
     - kx in 1:0, ky in 3:2, kz in 5:4
   * - ``m_shear``
     - out
     - 96
     - Sx, Sy, Sz

Instance transform
~~~~~~~~~~~~~~~~~~

``jrt_inst_xform`` takes one ray every two cycles. The origin enters the nine
multipliers in the first cycle and the direction in the second, and both pass
through the same three chains of three adders. The direction rows add -0 in
the last adder, which leaves every value unchanged, so both halves keep the
same latency. The object ray, the skip decision (mask miss, a non-finite
component, or a direction below 2^-100), the malformed flag for a bad BLAS
base, and the BLAS base, instance ID and flags leave nine cycles after the ray
is taken (``make test-inst`` compares every field with the reference model).
