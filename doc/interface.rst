Jonkoping-RTU interface specification
=====================================

Jonkoping-RTU traverses two-level bounding volume hierarchies for four shader
cores. A core sends a ray on its request port, the block walks the BVH that the
ray's context points to, and the closest hit (or a miss) comes back on the
core's result port. Rays from up to sixteen contexts are in flight at once, 256
in total, and each context has its own configuration, quotas, cache ways and
error state. Everything the block reads (nodes, triangles, instances and the
spilled traversal stack) lives in system memory behind one AXI4 master.

This document defines what is seen at the ports and in the registers. It is
written so that a testbench and a reference model can be built from it alone.
Where a rule says that an order is free, a test must accept every order.

Ports
-----

The block has one clock and one synchronous active-low reset. Every input is
sampled on the rising edge of ``clk``.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 333 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``irq``
     - out
     - 1
     - Level interrupt, see `Interrupt`_

Ray request ports
~~~~~~~~~~~~~~~~~

There are four request ports, one per core, packed into vectors. Port ``p``
uses bit ``p`` of the valid and ready vectors and bits ``256p+255:256p`` of the
data vector. A ray is two consecutive beats on one port. The block counts beats
per port, so the first accepted beat after reset is beat 0 and beats alternate
from then on.

.. list-table:: Request ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_ray_valid``
     - in
     - 4
     - Beat valid, one bit per port
   * - ``s_ray_ready``
     - out
     - 4
     - Beat accepted when valid and ready are both high
   * - ``s_ray_data``
     - in
     - 1024
     - Beat data, 256 bits per port

.. list-table:: Request beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0, 63:32, 95:64
     - Origin x, y, z (FP32)
   * - 127:96, 159:128, 191:160
     - Direction x, y, z (FP32)
   * - 223:192
     - tmin (FP32)
   * - 255:224
     - tmax (FP32)

.. list-table:: Request beat 1
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Tag, returned unchanged in every result of the ray
   * - 35:32
     - Context
   * - 39:36
     - Reserved, ignored
   * - 47:40
     - Ray flags
   * - 55:48
     - Instance mask
   * - 255:56
     - Reserved, ignored

.. list-table:: Ray flags
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 0
     - FORCE_OPAQUE
     - Every triangle is treated as opaque
   * - 1
     - FORCE_NON_OPAQUE
     - Every triangle is treated as non-opaque
   * - 2
     - TERMINATE_ON_FIRST_HIT
     - The first accepted hit finishes the ray
   * - 3
     - CULL_BACK
     - Back-facing triangles are skipped
   * - 4
     - CULL_FRONT
     - Front-facing triangles are skipped
   * - 5
     - CULL_OPAQUE
     - Opaque triangles are skipped
   * - 6
     - CULL_NON_OPAQUE
     - Non-opaque triangles are skipped
   * - 7
     - Reserved
     - Must be zero

Result ports
~~~~~~~~~~~~

There are four result ports, one per core. A result is two 128-bit beats, and
``m_res_last`` is high on beat 1. The block holds a beat's data stable while
valid is high and ready is low, and never withdraws valid.

.. list-table:: Result ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_res_valid``
     - out
     - 4
     - Beat valid, one bit per port
   * - ``m_res_ready``
     - in
     - 4
     - Beat taken when valid and ready are both high
   * - ``m_res_last``
     - out
     - 4
     - High on beat 1
   * - ``m_res_data``
     - out
     - 512
     - Beat data, 128 bits per port at ``128p+127:128p``

.. list-table:: Result beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - Tag of the ray
   * - 35:32
     - Status, see `Status codes`_
   * - 39:36
     - Context of the ray
   * - 40
     - Front-facing (HIT and ANYHIT only)
   * - 47:41
     - Zero
   * - 55:48
     - Slot of the handle (ANYHIT only, zero otherwise)
   * - 63:56
     - Park sequence of the handle (ANYHIT only, zero otherwise)
   * - 95:64
     - t (FP32, HIT and ANYHIT only)
   * - 127:96
     - Primitive ID (HIT and ANYHIT only)

.. list-table:: Result beat 1
   :header-rows: 1

   * - Bits
     - Field
   * - 31:0
     - u (FP32, HIT and ANYHIT only)
   * - 63:32
     - v (FP32, HIT and ANYHIT only)
   * - 95:64
     - Instance ID (HIT and ANYHIT only, 0xFFFFFFFF outside any instance)
   * - 127:96
     - Zero

Fields marked as HIT and ANYHIT only are zero in every other result.

Resume port
~~~~~~~~~~~

The resume port carries the shader's decision on an any-hit candidate. It is
one 64-bit beat per resume.

.. list-table:: Resume port
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_resume_valid``
     - in
     - 1
     - Resume valid
   * - ``s_resume_ready``
     - out
     - 1
     - Resume accepted when valid and ready are both high
   * - ``s_resume_data``
     - in
     - 64
     - Resume word

.. list-table:: Resume word
   :header-rows: 1

   * - Bits
     - Field
   * - 7:0
     - Slot of the handle
   * - 15:8
     - Park sequence of the handle
   * - 19:16
     - Context
   * - 21:20
     - Decision: 0 ignore, 1 accept, 2 accept and terminate, 3 reserved
   * - 31:22
     - Reserved, ignored
   * - 63:32
     - Tag

AXI master
~~~~~~~~~~

The AXI4 master has a 48-bit address, 256-bit data, a 6-bit ID and a 4-bit
AxUSER that carries the context. Every transaction is one 64-byte record or
stack block: ``AxLEN`` = 1, ``AxSIZE`` = 5, ``AxBURST`` = INCR, the address is
64-byte aligned, ``AxLOCK`` = 0, ``AxCACHE`` = 0b0011, ``AxPROT`` = 0b010,
``AxQOS`` = 0 and ``WSTRB`` is all ones. Beat 0 carries bytes 0 to 31 of the
record.

.. list-table:: AXI master
   :header-rows: 1

   * - Signals
     - Description
   * - ``m_axi_awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot``, ``awqos``, ``awuser``, ``awvalid``, ``awready``
     - Write address (stack spills)
   * - ``m_axi_wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``
     - Write data
   * - ``m_axi_bid``, ``bresp``, ``bvalid``, ``bready``
     - Write response
   * - ``m_axi_arid``, ``araddr``, ``arlen``, ``arsize``, ``arburst``, ``arlock``, ``arcache``, ``arprot``, ``arqos``, ``aruser``, ``arvalid``, ``arready``
     - Read address (nodes, triangles, instances, stack fills)
   * - ``m_axi_rid``, ``rdata``, ``rresp``, ``rlast``, ``rvalid``, ``rready``
     - Read data

Read IDs 0 to 31 belong to the 32 miss-status holding registers (MSHRs) of the
node cache and IDs 32 to 39 to the eight stack-fill trackers. Each read ID has
at most one read outstanding. Write IDs are the slot number modulo 32, so all
spills of one slot use one ID, and one ID can have several writes
outstanding. The slave may return responses of different IDs in any order and
may interleave read beats of different IDs. Responses of one ID return in
order, as AXI4 requires. ``m_axi_rready`` and ``m_axi_bready`` are high in
every cycle outside reset, so the block never holds back a response.

Write data of a spill follows its address in order. The block may present
``WVALID`` before, with or after ``AWVALID``, as AXI4 allows.

APB slave
~~~~~~~~~

The register port is APB3 with a 12-bit byte address and 32-bit data. Every
access completes with zero wait states, so ``PREADY`` is high in every cycle
outside reset, whatever ``PSEL`` and ``PENABLE`` are. Registers are 32-bit words at addresses that are
multiples of four.

.. list-table:: APB slave
   :header-rows: 1

   * - Port
     - Dir
     - Width
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
   * - ``s_apb_paddr``
     - in
     - 12
   * - ``s_apb_pwdata``
     - in
     - 32
   * - ``s_apb_prdata``
     - out
     - 32
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1 each

Reset
~~~~~

Reset ends at the first rising edge of ``clk`` at which ``rst_n`` is high.
While ``rst_n`` is low, and in the cycle in which it is sampled high again,
``s_ray_ready``, ``s_resume_ready``, ``s_apb_pready``, ``m_axi_rready`` and
``m_axi_bready`` are low and every valid output (``m_res_valid``,
``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``) and ``irq`` are low. In the first
cycle after reset ends, every request port, the resume port and APB are ready.

A global reset returns every context to DISABLED with its registers at their
reset values, drops every ray in flight without a result, and empties the
cache. Outstanding AXI transactions are forgotten, so the system must reset
the AXI interconnect together with the block. There is no other clock or reset
domain.

Rays and results
----------------

Every ray accepted on a request port returns exactly one final result on the
same port with its tag. The final statuses are every status except ANYHIT. A
ray whose any-hit candidate is reported gets one ANYHIT record per candidate
before its final result.

Results of different rays, on one port or on different ports, may return in
any order. In particular an immediate result (INVALID, REJECTED, RETRY) can
overtake the result of a ray accepted earlier on the same port.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Returned when
   * - 0
     - HIT
     - Traversal finished with a closest hit
   * - 1
     - MISS
     - Traversal finished without a hit
   * - 2
     - ANYHIT
     - A non-opaque candidate needs the shader's decision (not final)
   * - 3
     - RETRY
     - The ray was not admitted for lack of room, see `Admission`_
   * - 4
     - REJECTED
     - The ray's context is not RUNNING
   * - 5
     - INVALID
     - The ray failed the checks of `Ray validity`_
   * - 6
     - MEM_ERROR
     - A read that the ray waited for returned SLVERR or DECERR
   * - 7
     - STACK_OVERFLOW
     - The ray's stack needed more than 32 spilled blocks
   * - 8
     - BVH_ERROR
     - The ray reached a malformed node or instance
   * - 9
     - ABORTED
     - The ray's context entered ERROR or was reset

Ray validity
~~~~~~~~~~~~

A ray is INVALID when any of these holds:

- an origin or direction component is infinite or NaN,
- tmin or tmax is NaN,
- tmin is below zero (-0 counts as zero),
- tmin is greater than tmax,
- the largest direction component magnitude is below 2^-100, which includes
  a zero direction,
- both FORCE_OPAQUE and FORCE_NON_OPAQUE are set, or flag bit 7 is set.

tmax may be +inf. The validity checks come before the context checks, so an
INVALID ray of a disabled context gets INVALID.

Admission
~~~~~~~~~

Each request port decides on its own head ray in every cycle, in parallel with
the other ports. The ray is INVALID if it breaks a validity rule, REJECTED if
its context ``c`` is not RUNNING, and RETRY if ``c`` is at any of the limits
below. A head that passes every rule competes for the one admission of the
cycle. Among those heads the admission rotates over contexts, starting after
the context admitted last, and among heads of one context it rotates over
ports. The admission checks the limits again on the exact counts, so that two
ports racing for the last slot of a context get one admission. The other ray
stays at the head of its port and is decided again in a later cycle, where it
goes ahead of rays that have not lost such a race.

A ray of context ``c`` is admitted only when all of these hold:

- ``held(c) < max(c)``, where ``held(c)`` counts the slots that ``c`` holds,
- ``held + reserved(c) < JRT_SLOT_SHARE``, with ``JRT_SLOT_SHARE = 224``,
  ``held`` the slots held by all contexts together and ``reserved(c)`` the
  sum over every other RUNNING context ``c'`` of ``max(0, min'(c') -
  held(c'))``,
- ``held(c) * W < S * w(c)``, with ``w(c)`` the weight of ``c``, ``W`` the
  weight sum defined below and ``S = JRT_SLOT_SHARE + 1 - N``, where ``N``
  counts the contexts in ``W`` whose effective weight is nonzero,
- ``setup(c) == 0``, or ``setup(c) * W < JRT_SETUP_SHARE * w(c)`` with
  ``JRT_SETUP_SHARE = 16``, where ``setup(c)`` counts the rays of ``c``
  admitted and not yet picked by the setup scheduler, together with its rays
  on the instance path and its rays on commit's divide list,
- ``wait(c) == 0``, or ``credit(c) >= W``, where ``wait(c)`` is ``setup(c)``
  without the rays on commit's divide list.

``reserved(c)`` is never negative, so the second rule stops every admission
while 224 slots are held, and 32 slots always stay free. A ray is on the
instance path from the cycle its instance record returns from the leaf
lookup (a held record included) until the cycle its object-space ray enters
setup, or until the instance step skips or rejects the record, or until its
slot is released. A ray is on commit's divide list from the cycle its finish
or any-hit record joins the list until the cycle its job takes an entry (see
`Wait budget`_). Counting these rays lets admission follow the divides the
block achieves, so the backlog of a scene bound by the divider waits in the
cores' queues rather than on the list. ``min'(c) = min(min(c), L(c))`` is the
minimum clamped to the context's weighted limit ``L(c) = ceil(S * w(c) /
W)``, which is the number of slots the share rule lets ``c`` reach. A
minimum above the weighted share therefore reserves only the slots that its
context can take, and never lets a context hold more than its share, so the
fairness and wait bounds hold for every setting of the registers. ``L(c)`` is
computed in turn for every context and may follow the weights and states of
up to 130 cycles earlier, and for 130 cycles after a global reset it may be
zero.

``W`` sums the effective weights ``w'(c)`` of the contexts that are RUNNING
or hold a slot, so a context that is DRAINING, RESETTING or in ERROR stays in
``W`` until its last slot is released. The effective weight follows the
programmed weight, except that a lowered weight comes down one step at a
time: in every cycle in which ``held(c) > 0`` and ``w(c) < w'(c)``, ``w'(c)``
drops by one if ``held(c) * W <= S * (w'(c) - 1)`` and stays otherwise. A
raised weight, and any weight of a context that holds no slot, counts at
once. The context's own share rule uses its programmed weight, so a lowered
weight stops its admissions at once, while the other contexts' limits rise
only as its slots are released. An admission uses the ``W`` and ``S`` of the
cycle before the one whose counts it uses, computed from that cycle's counts
and effective weights and from the states and weights of the cycle before it.

The share rule divides ``S`` slots rather than 224 so that the limits fit
the second rule. Because ``ceil(y) < y + 1``, the limits of the contexts in
``W`` add up to less than ``S + N = 225``, that is to at most 224. While
every context is within its limit, the second rule therefore never refuses a
context that is below its own. This holds once the weights and states have
been steady for 130 cycles. Until then ``L(c)`` and the minimums it clamps
may be those of the earlier weights, and ``W`` lags a raised weight by a
cycle, so a context that has just been enabled or raised, or one below its
limit beside it, can be answered RETRY in that time. A context running alone
still reaches 224 slots. With sixteen contexts at weights 1 to 15 and 15 (``W = 135``), ``S``
is 209, the weight-1 context has a limit of 2 and the limits add up to 218.

For example, take context 0 with weight 1 and context 1 with weight 15 (``W``
= 16 and ``S`` = 223). Context 1 holds 210 slots and context 0 holds 14. If
context 1 is drained, ``W`` stays 16 and context 0 stays at 14 slots until
context 1 has released all 210. If context 1's weight is lowered to 1
instead, ``w'(1)`` steps down as its slots are released (to 14 at 195 slots
held, to 13 at 193, and so on), and context 0's limit ``ceil(223 / W)`` grows
with each step. In both cases no more than 224 slots are held at any time.

The pacing credit keeps each context's admissions at its weighted share of the
world setups actually achieved. Every world ray that enters setup, of any
context, adds ``w(c)`` to ``credit(c)`` of every RUNNING context, and the
credit is limited to ``4 * W``, so an idle context banks at most four
admissions. An admission
takes ``W`` from its context's credit (down to zero) unless ``wait(c)`` was
zero, in which case it takes nothing. A context that is not RUNNING has no
credit. Because a context with ``wait(c)`` at zero is admitted without
credit, the block never stalls with every credit empty, and a context whose
list runs dry gets one more ray in setup. Rays on commit's divide list are
left out of this rule, so a context whose finished rays wait for the divider
is held back by the setup share rule alone and not also by an empty credit.

As an example, take contexts 1 and 2 running with weights 1 and 3, so ``W =
4`` and ``S = 223``. Context 1 can hold 56 slots (its 56th admission sees
``55 * 4 < 223``) and have 4 rays in its setup list (``4 * 4 = 16``), and
context 2 can hold 168 slots and 12 rays in setup. Each world setup adds 1 to
context 1's credit and 3 to context 2's, and each admission beyond an empty
list costs 4, so with both lists busy the two contexts are admitted in the
ratio 1 to 3. If context 1's minimum is 80, it is clamped to 56, and context
2 is still admitted up to 168 slots.

A slot is held from admission until the ray's final result has been accepted
into the port's result queue and the slot has no spill write outstanding.

The limits of the admission are evaluated on the counts at the start of the
cycle before the admission, as if the admission of that cycle had already
been made, so two admissions in consecutive cycles see each other. A release,
a setup pick or a world ray entering setup in cycle ``n`` counts for the
admissions from cycle ``n + 2`` on, and a ray entering or leaving the
instance path or commit's divide list from cycle ``n + 3`` on. The port's own
decision uses counts that can be one or two cycles older, so it may answer
RETRY where the exact counts would have admitted the ray. A port answers
RETRY only when ``c`` is at one of these limits on counts up to two cycles
old, with ``L(c)`` and ``W`` as late as stated above.

A refused ray never waits at the head of its port's queue. Its RETRY,
REJECTED or INVALID result is placed in the port's result queue. A port whose
result queue is full stops taking request beats until a result is taken, so a
core that stops taking results delays only its own port.

Slot handles and any-hit
~~~~~~~~~~~~~~~~~~~~~~~~

A slot handle is the slot number and an 8-bit park sequence. Each slot's
sequence advances by one (modulo 256) at every admission into the slot and at
every park, so an ANYHIT record's handle names one park of one ray.

When a non-opaque triangle wins the compare (see `Hit commit`_), the ray is
parked and an ANYHIT record is sent with the candidate's t, u, v, primitive
ID, instance ID, front-facing bit and the handle. The ray does nothing more
until a resume arrives. A resume matches when its slot holds a parked ray
whose park sequence, context and tag equal the resume's. A resume that does
not match, or carries the reserved decision 3, is dropped: the context named
in the resume gets its RESUME_DROPS counter incremented and its RSM_MISMATCH
event set. A matching resume acts as follows:

.. list-table::
   :header-rows: 1

   * - Decision
     - Effect
   * - Ignore
     - The candidate is discarded and the ray continues with the next triangle
       of its leaf
   * - Accept
     - The candidate becomes the ray's best hit and the ray continues with the
       next triangle. Under TERMINATE_ON_FIRST_HIT it acts as accept and
       terminate
   * - Accept and terminate
     - The candidate becomes the ray's best hit and the ray finishes with HIT

A resume that is accepted on the port is matched against the state of the
slot in the cycle it is taken. A second resume for the same handle finds the
ray no longer parked and is dropped. The resume port accepts one resume per
cycle outside reset.

Memory formats
--------------

All records are 64 bytes, 64-byte aligned and little-endian. A BVH is a set of
records addressed by 32-bit offsets in 64-byte units from the BVH's base
address. The sum of base and ``64 * offset`` wraps at 48 bits. The top-level BVH (TLAS) base is the context's root pointer, and a
bottom-level BVH (BLAS) base comes from an instance record. The root node of a
BVH sits at offset 0.

Node
~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-11
     - Origin x, y, z (FP32)
   * - 12-14
     - Scale exponents ex, ey, ez (8-bit, biased by 127)
   * - 15
     - Reserved
   * - 16 + 6c to 21 + 6c
     - Child c bounds: qlo x, y, z, qhi x, y, z (unsigned 8-bit)
   * - 40 + c
     - Child c meta: type in bits 1:0, triangle count minus one in bits 4:2,
       bits 7:5 zero
   * - 44-47
     - Reserved
   * - 48 + 4c
     - Child c offset (32-bit)

Child ``c``'s box on axis ``a`` is ``[N_a + qlo_a * 2^(e_a-127), N_a + qhi_a *
2^(e_a-127)]``. The builder rounds the bounds outward, so the box contains
everything below the child. The child types are 0 empty, 1 internal node, 2
triangle leaf and 3 instance. A triangle leaf's offset names the first of its
1 to 8 consecutive triangle records, and an instance child's offset names an
instance record.

Triangle
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-11
     - v0 x, y, z (FP32)
   * - 12-23
     - v1
   * - 24-35
     - v2
   * - 36-39
     - Primitive ID
   * - 40
     - Geometry flags: bit 0 opaque
   * - 41-63
     - Reserved

Instance
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-47
     - World-to-object matrix, 12 FP32 words in row-major order, word ``4r+k``
       is ``M[r][k]``
   * - 48-55
     - BLAS base address (64-bit, bits 5:0 and 63:48 zero)
   * - 56-59
     - Instance ID
   * - 60
     - Instance mask
   * - 61
     - Instance flags: bit 0 force opaque, bit 1 force non-opaque, bit 2
       disable face culling, bit 3 flip facing
   * - 62-63
     - Reserved

A node is malformed when a child meta byte has bits 7:5 set, or when a node in
a BLAS has an instance child. An instance record is malformed when bits 5:0 or
63:48 of its BLAS base are set. A ray that reaches a malformed record finishes
with BVH_ERROR and its context keeps running.

Stack entries and spill memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stack entry is 64 bits: the child offset in bits 31:0, a code in bits 35:32
(0 internal node, 1 to 8 triangle leaf with that many triangles, 9 instance)
and the entry distance in bits 63:36. The entry distance is an FP32 value
rounded toward minus infinity to 19 mantissa bits and kept as sign, exponent
and those 19 bits. It reads back as the FP32 value with the low four mantissa
bits zero, which is never above the distance computed by the box test.

Each ray keeps the top eight entries of its stack on chip. Deeper entries are
spilled to memory in blocks of eight at ``spill base + slot * 2048 + block *
64``, where block 0 holds the eight entries nearest the bottom of the stack and
entry ``i`` of a block sits at byte ``8i``. A ray may spill at most 32 blocks.
A push that would need block 33 finishes the ray with STACK_OVERFLOW. A block
is written whole when the on-chip ring would overflow and read back whole when
the ring is empty and blocks remain. The fill of a block is issued only when
every spill write of the slot has received its response, so a fill never
returns data older than the last spill of that block. All writes of a slot
use one AXI ID, and a slot is not freed for a new ray until every spill write
of its previous ray has received its response or been dropped.

A spilled block waits in a staging pool of 40 blocks shared by all contexts
until its write is accepted. A ray whose on-chip ring holds six or more
entries is deep, because its next box step may spill, and it is issued to the
box pipe only with a block reserved for it. Each context has a share of
``floor(24 * w / W) + 1`` blocks, where ``w`` is its effective weight
``w'(c)`` of `Admission`_ and ``W`` the weight sum below. The shares leave
the rest of the pool idle, and the idle blocks are lent by an exact weighted
partition: each context gets ``floor(idle * w / W)`` of them, and the blocks
left over go one each to the contexts with the largest remainders ``idle * w
mod W``, the lower context number first on a tie. A context's limit is its
share plus its part of the loans, and the limits add up to exactly 40. A
context may reserve another block while it holds fewer blocks than its
limit, counting its reserved and staged blocks once each. No context can therefore take the
blocks that another context's limit needs. For example, weights 15 and 1 give
shares of 23 and 2, and the 15 idle blocks split 14.06 to 0.94, so the limits
are 37 and 3.

Because the limits use ``w'(c)``, a lowered weight comes down in the pool
only as the context's slots are released. The context keeps the limit of its
effective weight while the rays it holds, and their deep rays, run out. If the
weight 15 of the example is lowered to 1, that context keeps its limit of 37
blocks until its held slots have come down to what ``w'(c) = 14`` allows,
and its limit then comes down with each later step of ``w'(c)``.

``W`` sums the staging weights of the contexts that are RUNNING or DRAINING
or hold a block. A context's staging weight follows ``w'(c)``. A raised
``w'(c)``, and any ``w'(c)`` of a context that holds no block, counts at
once. A lowered ``w'(c)`` stays in ``W`` until the context's blocks fit under
the limit worked out for it, while the context's own limit follows
``w'(c)`` at once. The other contexts' limits therefore grow only as its
blocks leave. After a context is enabled or its weight is raised, its limit
grows only from free blocks, and the other contexts keep the blocks they hold
above their new limits until those are released or written. Until then the
newly entitled context can find the pool held by those blocks, and its deep
rays wait on another context's writes, which is a wait on memory of the mode
change. The limits follow the states up to 42 cycles late and ``w'(c)`` up
to 43 cycles late, which is up to 45 cycles after a raised weight is
written.

A context that holds its whole limit with at least half of it staged
reserves again only once all of its blocks have left the pool, so its deep
rays leave together. Once its open reservations have ended, every block it
holds is staged and it may not reserve another, so the rest of that wait is
on memory.

A deep ray that cannot reserve a block waits in its context's deep list, which
is first-in first-out and is served by the box scheduler together with the
context's box list, the older head first. It never holds back the context's
other rays. A reserved block is released at most 24 cycles after the ray is
picked, unless the ray spilled, and a staged block is free once its write is
accepted. The wait for a block counts against the wait bound, except while
every block the context holds is a staged spill and the context may not
reserve another, and while it waits for other contexts' blocks after a
change of weights or states (see `Scheduling`_).

Staged writes leave by weighted rotation over the contexts. The context whose
turn it is sends up to its weight in writes while it has a staged block and
write room under its cap, and it gives the turn to the next such context as
soon as it has none. A staged block therefore waits for the blocks of its own
context staged before it and for at most one turn of every other context.
With weights 1 and 15, a block of the weight-1 context waits behind at most 15
writes of the other context.

A staged spill keeps one unit of its context's ``AXICAP``. A read of the
context is issued only while its transactions charged to the cap plus one
for a staged spill are below the cap, and a spill write while its charged
transactions are below the cap, so a staged spill leaves once one transaction
of its context completes, unless the cap has been lowered below the charged
count. A stack fill tracker is taken only in the cycle the
fill's read is accepted for issue, so a context whose cap is reached or
lowered holds no tracker. A returned block is written into the ray's on-chip
ring within 26 cycles, whatever the traffic of other rays.

Traversal
---------

Each ray is traversed on its own. The result of a ray depends only on the ray,
its context's BVH and any-hit decisions, never on other rays or on memory
timing, except for the statuses allowed after a context error (see
`Errors`_). The reference model follows the steps below exactly.

A ray holds a current node, a stack, a best hit, a culling distance and a
space (world or object). After setup (see `Ray setup`_) the best hit is
empty, the culling distance is tmax and the current node is the TLAS root.

1. Box step. The current node's four children are box-tested (see `Box
   test`_). Passing children are sorted by entry distance, ties by lower child
   index. The sort uses the entry distance before its rounding to the stack
   format. A node with a malformed child meta byte finishes the ray with
   BVH_ERROR when it is tested, whichever children pass. If none passes, go
   to the pop step. Otherwise the nearest becomes
   the next item and the others are pushed, farthest first, each with its
   type code and entry distance. The next item is processed by its type:
   internal node (box step), triangle leaf (leaf step) or instance (instance
   step).
2. Leaf step. The leaf's triangles are taken in order of their records. Each
   is tested (see `Triangle test`_) and committed (see `Hit commit`_). When a
   committed hit finishes the ray (TERMINATE_ON_FIRST_HIT, or accept and
   terminate), the ray finishes at once. After the last triangle, if the best
   hit changed during the leaf, the culling distance is refreshed (see
   `Culling distance`_). Then go to the pop step.
3. Instance step (world space only). The instance record is read. A
   malformed record finishes the ray with BVH_ERROR before the mask is
   tested. If the ray's instance mask AND the instance mask is zero, the instance is skipped
   and the pop step follows. Otherwise the ray is transformed (see `Instance
   transform`_), set up again in object space, the current stack depth is
   recorded as the instance boundary, and the box step runs on the BLAS root.
4. Pop step. Entries are popped from the top of the stack. An entry whose
   entry distance is above the culling distance is dropped. The first entry
   that is not dropped is processed by its type. In object space, a pop that
   would go below the instance boundary first returns the ray to world space
   (the world-space records are unchanged). When the stack is empty the ray
   finishes.

A ray finishes with HIT and the best hit's t, u, v (see `Finish`_), or with
MISS when the best hit is empty.

Arithmetic
----------

All arithmetic is IEEE 754 binary32 with subnormal inputs and outputs. There
are no fused operations. Every NaN produced is the quiet NaN 0x7FC00000. The
rounding modes are RNE (to nearest, ties to even), RD (toward minus infinity)
and RU (toward plus infinity). Below, ``add``, ``sub``, ``mul`` and ``div``
take the rounding mode as a suffix, ``mul_rd(a, b)`` for example, and every
operation is one IEEE operation on the values shown. ``+-0`` compare equal.

Ray setup
~~~~~~~~~

Setup runs once in world space and again in object space at each instance.
Let ``o`` and ``d`` be the ray's origin and direction in that space.

1. Each direction component that is subnormal is replaced by a zero of the
   same sign. The flushed ``d`` is used everywhere below and in the box and
   triangle tests.
2. ``kz`` is the axis of the largest ``|d|`` (comparing the magnitudes'
   bit patterns), the lowest index on ties. ``kx = (kz + 1) mod 3`` and ``ky =
   (kx + 1) mod 3``. If ``d[kz]`` is negative, ``kx`` and ``ky`` are swapped.
3. ``inv[i] = div_rne(1.0, d[i])`` for each axis, so a zero component gives
   an infinity of the same sign.
4. ``Sz = inv[kz]``, ``Sx = mul_rne(d[kx], Sz)``, ``Sy = mul_rne(d[ky], Sz)``.

The box test uses ``o``, ``inv`` and tmin. The triangle test uses ``o``,
``kx``, ``ky``, ``kz``, ``Sx``, ``Sy`` and ``Sz``.

Box test
~~~~~~~~

The box test is conservative: it never drops a child whose box, widened by
``delta`` below, is entered by the exact ray within ``[tmin, culling
distance]``. Widening covers the error of ``inv`` and the error of the
triangle test, so a triangle that the FP32 triangle test hits is never in a
culled box.

Per node and axis ``a`` (``s_a = 2^(e_a-127)``, exact):

A scale field of 255 stands for ``2^128``, which has no FP32 value. For such an
axis ``Bn_a = mul_rd(mul_rd(inv_a, 2^127), 2)`` and ``Bf_a = mul_ru(mul_ru(inv_a,
2^127), 2)``, and on an axis with infinite ``inv_a`` the bound products of step
6 are ``mul_rd(2q, 2^127)`` and ``mul_ru(2q, 2^127)``, where ``2q`` is exact.
The builder never needs this scale, but the test is defined for every node.

1. ``Dl_a = sub_rd(N_a, o_a)``, ``Dh_a = sub_ru(N_a, o_a)``.
2. The widening ``delta`` is a power of two. For each axis let ``x_a`` be the
   biased exponent field of ``Dh_a`` (taken as 1 when it is 0) and ``m_a =
   max(x_a + 2, e_a + 9)``, so that ``|N_a - o_a| + 255 * s_a < 2^(m_a-127)``.
   ``delta = 2^(k-127)`` with ``k = clamp(max(m_x, m_y, m_z) - 16, 1, 254)``.
3. ``Wl_a = sub_rd(Dl_a, delta)``, ``Wh_a = add_ru(Dh_a, delta)``.
4. If ``inv_a`` is finite: with ``P = Wl_a, Q = Wh_a`` when ``inv_a`` is
   positive and ``P = Wh_a, Q = Wl_a`` when it is negative,
   ``An_a = mul_rd(P, inv_a)``, ``Af_a = mul_ru(Q, inv_a)``,
   ``Bn_a = mul_rd(s_a, inv_a)``, ``Bf_a = mul_ru(s_a, inv_a)``. The near
   bound is ``qlo`` and the far bound ``qhi`` when ``inv_a`` is positive, and
   the other way round when it is negative.
5. If ``inv_a`` is infinite (``d_a`` is zero): ``An_a = Wl_a``,
   ``Af_a = Wh_a``, ``Bn_a = Bf_a = s_a``, the near bound is ``qlo`` and the
   far bound ``qhi``.

Per child and axis, with ``qn`` and ``qf`` the near and far bounds converted
exactly to FP32:

6. ``near_a = add_rd(An_a, mul_rd(qn, Bn_a))``,
   ``far_a = add_ru(Af_a, mul_ru(qf, Bf_a))``.
7. For an axis with infinite ``inv_a``, the values are positions relative to
   the origin. The axis fails the child unless ``near_a <= 0`` and
   ``far_a >= 0``, and it then contributes ``near_a = -inf``,
   ``far_a = +inf``.
8. ``entry = max(near_x, near_y, near_z)`` and ``exit = min(far_x, far_y,
   far_z)``, where a NaN operand is ignored by max and min (NaN arises from
   ``0 * inf`` when ``Bn`` or ``Bf`` overflowed), and -0 orders below +0, as
   in the maximum and minimum operations of IEEE 754-2019. If every operand
   of the max is NaN, entry is -inf, and if every operand of the min is NaN,
   exit is +inf.
9. The child passes when its type is not empty, no infinite axis failed it,
   ``entry <= exit``, ``exit >= tmin`` and ``entry <= culling distance``.

The entry distance pushed on the stack is ``entry`` rounded toward minus
infinity to 19 mantissa bits.

Triangle test
~~~~~~~~~~~~~

The triangle test is the watertight test of Woop, Benthin and Wald
("Watertight Ray/Triangle Intersection", section 3) in FP32 without a
double-precision fallback, with the tie-break below.

1. ``A = v0 - o``, ``B = v1 - o``, ``C = v2 - o``, each component by
   ``sub_rne``.
2. ``Ax = sub_rne(A[kx], mul_rne(Sx, A[kz]))`` and ``Ay = sub_rne(A[ky],
   mul_rne(Sy, A[kz]))``, and the same for ``B`` and ``C``.
3. ``U = sub_rne(mul_rne(Cx, By), mul_rne(Cy, Bx))``,
   ``V = sub_rne(mul_rne(Ax, Cy), mul_rne(Ay, Cx))``,
   ``W = sub_rne(mul_rne(Bx, Ay), mul_rne(By, Ax))``.
4. Tie-break. ``U`` belongs to the edge from ``v1`` to ``v2``, ``V`` to the
   edge from ``v2`` to ``v0`` and ``W`` to the edge from ``v0`` to ``v1``. An
   edge from ``P`` to ``Q`` (sheared 2D coordinates) is owned when ``Py <
   Qy``, or ``Py == Qy`` and ``Qx < Px``. An edge function that is zero (of
   either sign) counts as inside only if its edge is owned, and is then
   compatible with either sign.
5. The triangle is missed if an edge function is zero on an edge that is not
   owned, or if one edge function is positive and another negative.
6. ``det = add_rne(add_rne(U, V), W)``. The triangle is missed if ``det`` is
   zero.
7. ``Az = mul_rne(Sz, A[kz])``, ``Bz = mul_rne(Sz, B[kz])``,
   ``Cz = mul_rne(Sz, C[kz])``, and
   ``T = add_rne(add_rne(mul_rne(U, Az), mul_rne(V, Bz)), mul_rne(W, Cz))``.
8. The triangle is missed if any of ``U``, ``V``, ``W``, ``det`` or ``T`` is
   infinite or NaN.
9. The triangle is front-facing when ``det > 0``, inverted by the instance's
   flip facing flag. ``det > 0`` means that the ray travels against the normal
   ``(v1 - v0) x (v2 - v0)``. The triangle is opaque by the first rule that
   applies: ray FORCE_OPAQUE, ray FORCE_NON_OPAQUE, instance force opaque,
   instance force non-opaque, and otherwise the geometry opaque flag.
10. The triangle is skipped if CULL_BACK is set and it is back-facing, or
    CULL_FRONT is set and it is front-facing, unless the instance disables
    face culling. It is skipped if CULL_OPAQUE is set and it is opaque, or
    CULL_NON_OPAQUE is set and it is not.

A triangle that is not missed or skipped is a candidate ``(T, det, U, V)``.

Why a closed mesh is hit once. The sheared coordinates of a vertex depend
only on the vertex and the ray, so two triangles that share an edge compute
bit-identical 2D end points for it, and an edge function that is exactly zero
in one is exactly zero in the other. In a consistently wound mesh the shared
edge runs from ``P`` to ``Q`` in one triangle and from ``Q`` to ``P`` in the
other, and exactly one of the two directions is owned, because the rule
compares the end points and does not round. A ray through the edge therefore
counts as inside exactly one of them. At a shared vertex, take the edges
around it in angular order. The owned directions form a half-open half plane
of directions, so going around the vertex exactly one triangle has its
incoming edge outside that half plane and its outgoing edge inside it, and
only that triangle has both of its zero edges owned. This holds for
front-facing and back-facing triangles alike. An edge whose end points
coincide after shearing is owned by neither triangle.

Hit commit
~~~~~~~~~~

A candidate's distance is ``t = T / det`` taken exactly. Commit compares
candidates without dividing, by cross-multiplying the full 24-bit significands
with signs and exponents handled separately, so every comparison below is
exact:

- the candidate is rejected if ``t < tmin``,
- with an empty best hit, the candidate wins if ``t <= tmax``,
- otherwise it wins if ``t`` is below the best hit's distance, or equal to it
  with a lower primitive ID, or equal with the same primitive ID and a lower
  instance ID. A triangle outside any instance has instance ID 0xFFFFFFFF.

An opaque winner becomes the best hit ``(T, det, U, V, primitive ID, instance
ID, front-facing)``. A non-opaque winner parks the ray and is reported as
ANYHIT (see `Slot handles and any-hit`_), with ``t = div_rne(T, det)``,
``u = div_rne(U, det)`` and ``v = div_rne(V, det)``. Under
TERMINATE_ON_FIRST_HIT an opaque winner finishes the ray at once.

Commit takes a triangle's decision in every cycle and never holds leaf issue
back. A matched resume makes its ray ready in its context's leaf list, and
leaf issue sends it to commit in the slot of its own issue, where it is
decided in place of a triangle. A decision that leaves divides to do (an
any-hit record, or a finish under TERMINATE_ON_FIRST_HIT or accept and
terminate) writes HIT or parks the ray at once and puts the slot on the
commit divide list with the kind of its job. A parking candidate is written
to CAND a cycle before its decision. A ray whose stack ran empty joins the
same list. The list is first in, first out, and its head starts when one of
32 job entries is free, reading the numerators from HIT for a finish or from
CAND for an any-hit record, each from a copy that only these reads use. The
entry is held until the job's result has been taken. A finish that reads an
empty HIT record ends as MISS without a divide. A culling refresh at a leaf
end needs no divide and no entry (see `Culling distance`_).

The divider serves exactly three reciprocals per ray at setup and per
instance entry, three quotients at the finish of a ray with a hit and three
per any-hit candidate.

Culling distance
~~~~~~~~~~~~~~~~

The culling distance starts at tmax. At the end of a leaf in which the best
hit changed, it becomes the smaller of its old value and the culling bound
``B`` of the best hit's ``T`` and ``det`` by an FP32 compare. ``B`` is an FP32
value that is never below the exact quotient ``T / det``. It is found with a
256-entry reciprocal table and one integer multiply, so the refresh does not
use the divider.

Reciprocal table. Entry ``i`` (0 to 255) is the integer ``R[i] = ceil(2^20 /
(256 + i))``, so ``R[i] / 4096`` is the reciprocal of ``1 + i / 256`` rounded
up to 12 fraction bits. The entries run from ``R[0] = 4096`` and ``R[1] =
4081`` down to ``R[255] = 2053`` and fit in 13 bits.

Positive quotients. When ``T`` and ``det`` are finite, nonzero and of the same
sign, let ``|T| = MT * 2^(ET - 23)`` and ``|det| = MD * 2^(ED - 23)`` with the
integers ``MT`` and ``MD`` in ``[2^23, 2^24)``. A subnormal operand is
normalized first, so its exponent is below -126 (the smallest subnormal has
``M = 2^23`` and ``E = -149``). Then:

1. ``i = floor(MD / 2^15) - 256``, the eight bits below the leading one of
   ``MD``,
2. ``A = ceil(MT / 2^12)``, an integer in ``[2048, 4096]``,
3. ``P = A * R[i]``, an exact integer in ``(2^22, 2^24]``,
4. ``B`` is ``P * 2^(ET - ED - 23)`` rounded toward plus infinity to FP32.

``P`` has at most 24 significant bits, so step 4 is exact whenever ``B`` is
normal. It rounds up only when the value is below ``2^-126`` (``B`` is then a
subnormal, at least ``2^-149``) or above the largest finite value (``B`` is
then +inf, which is a legal bound).

For example, ``T = 1.0`` and ``det = 3.0`` give ``i = 128``, ``R[i] = 2731``,
``A = 2048``, ``P = 5593088`` and ``B = P * 2^-24 = 0.3333740234375``
(0x3EAAB000), which is ``1/3`` times ``1.000122``.

Other operands. The first matching row applies.

.. list-table::
   :header-rows: 1

   * - ``T`` and ``det``
     - ``B``
   * - Either is NaN
     - +inf
   * - ``det`` is zero
     - +inf
   * - ``T`` is infinite
     - +inf
   * - ``det`` is infinite
     - +0
   * - ``T`` is zero
     - +0
   * - Signs differ
     - +0

A triangle with a NaN or infinite ``T`` or ``det``, or a zero ``det``, is
missed, and the best hit's ``t`` is never negative because tmin is not, so a
refresh only meets positive quotients and ``T = +-0``. The other rows make ``B`` defined
for every pair of bit patterns.

Error bound. ``B >= T / det`` for every pair. For a positive quotient ``q``,
``B <= q * (1 + 3 * 2^-9) + 2^-149``, where +inf counts as ``2^128``. The
proof has three steps.

- ``A / 2048`` is at least ``MT / 2^23`` and exceeds it by less than
  ``2^-11``, which is a relative error below ``2^-11`` because ``MT / 2^23
  >= 1``.
- With ``m = MD / 2^23`` in ``[1 + i/256, 1 + (i+1)/256)``, ``R[i] / 4096 >=
  1 / (1 + i/256) >= 1 / m``, and ``m * R[i] / 4096 < (1 + (i+1)/256) * (1 /
  (1 + i/256) + 2^-12) <= 1 + 1/(256 + i) + 2^-11 <= 1 + 2^-8 + 2^-11``.
- So ``q <= P * 2^(ET - ED - 23) < q * (1 + 2^-11) * (1 + 2^-8 + 2^-11) < q
  * (1 + 5 * 2^-10 + 2^-18)``. The final rounding adds nothing in the normal
  range, less than ``2^-149`` below it, and gives +inf only when the value
  is at least ``2^128``.

No margin is added to ``B``. The culling distance only has to stay at or
above the best hit's exact distance, because the box test's widening already
covers the error of the triangle test. Take a triangle whose computed
candidate would beat or tie the best hit. The triangle lies inside its
child's box, and the FP32 triangle test behaves like an exact test on a ray
and triangle perturbed by at most about ``2^-20 * M``, where ``M`` bounds the
coordinate distance between the origin and the box (the shear's cancellation
dominates). The box test widens the box by ``delta >= 2^-16 * M`` and rounds
outward, so the box's computed entry is at most the candidate's ``t``, which
is at most the best hit's exact distance, which is at most ``B``. Because the
stored entry distance is also rounded down, pop culling can only keep more
than needed. A margin of a few units in the last place, which a rounded
quotient would need, is therefore not added on top of ``B``.

Finish
~~~~~~

A ray that finishes with a best hit returns HIT with ``t = div_rne(T, det)``,
``u = div_rne(U, det)``, ``v = div_rne(V, det)``, its primitive ID, instance ID
and front-facing bit. ``u`` is the barycentric weight of ``v0`` and ``v`` the
weight of ``v1``, so the hit point is ``u * v0 + v * v1 + (1 - u - v) * v2``.

Instance transform
~~~~~~~~~~~~~~~~~~

With ``M`` the instance's matrix and ``o``, ``d`` the world-space ray as the
request gave it (before the subnormal flush of setup):

- ``o'[r] = add_rne(add_rne(add_rne(mul_rne(M[r][0], o[0]),
  mul_rne(M[r][1], o[1])), mul_rne(M[r][2], o[2])), M[r][3])``,
- ``d'[r] = add_rne(add_rne(mul_rne(M[r][0], d[0]), mul_rne(M[r][1], d[1])),
  mul_rne(M[r][2], d[2]))``.

``d'`` is not normalized, so t means the same in both spaces, and tmin, tmax,
the culling distance and the best hit carry over unchanged. The instance is
skipped if a component of ``o'`` or ``d'`` is infinite or NaN, or if the
largest component magnitude of ``d'`` is below 2^-100.

Checking against float64
~~~~~~~~~~~~~~~~~~~~~~~~

A float64 brute-force intersector over all triangles agrees with the block
for a ray when both miss, or both hit with ``|t - t64| <= 2^-14 * (1 +
|t64|)``, or both hit the same triangle with ``|t - t64| <= 2^-18 * E / |d .
n|``, where ``n`` is the triangle's unit normal. Let ``E`` be the largest
coordinate magnitude of the scene and of the ray's origin. The last term is
the perturbation bound of `Culling distance`_ (about ``2^-20 * M`` with ``M``
at most ``2 * E``) with a factor of two to spare, because the error of ``t``
grows as ``1 / |d . n|`` on a grazing ray. A disagreement is allowed only
when the float64 hit point lies within ``2^-14 * E`` of an edge of either
triangle involved, or within ``2^-14 * E`` of the ray's origin (a ray that
starts on a surface). Every other disagreement fails.

Scheduling
----------

Setup, box and leaf issue each have a scheduler over the sixteen contexts.
Each context has a first-in first-out list of ready rays for each, and the
schedulers use deficit round robin with the context weights (1 to 15) as
quanta. Every issue slot a context uses costs one unit of its deficit, whether
the ray came from the scheduler's pick or from another path into the same
pipeline (a reissue, a held instance record or an object-space setup).

A ray is ready when its next step needs only a pipeline: setup, a box test,
or a leaf test of one triangle or instance record. A ray that waits on memory
is not ready. This covers a miss waiting for its fill (on an MSHR or on its
context's miss-wait list), a spill or stack fill held back by its own
context's AXI cap, and a deep ray while every staging block that its context
holds is a staged spill and the context may not reserve another. After a
change of weights or states, a deep ray whose context is below its staging
limit but finds the pool held by other contexts' blocks above their limits
also waits on memory (see `Stack entries and spill memory`_). Every other
wait counts. This includes time in the queues in front of the lists, a staging
block that is only reserved (from a deep ray's pick to its writeback), and a
lookup answered with RETRY, because a ray that returns from its lookup with
RETRY has not issued and its wait continues from where it started. A chained
ray handed back by a fill is ready from that cycle.

The guarantees that tests check are these:

- Under saturation, where every active context always has a ready ray, each
  context's share of box issue slots over every 10,000-cycle window is within
  5% of ``weight(c) / W`` of the active weights.
- A ready ray of a context with a nonzero weight issues within 511 cycles of
  becoming ready, whichever pipeline and path it waits on.

Apart from these guarantees the interleaving of contexts is free.

Paths and escalation
~~~~~~~~~~~~~~~~~~~~

A ray reaches a pipeline on one of several paths, and each path keeps its
rays in the order they became ready, with the head carrying that cycle:

.. list-table::
   :header-rows: 1

   * - Pipeline
     - Paths
   * - Setup
     - Context setup lists, object-space queue
   * - Box
     - Context box lists, context deep lists, reissue queue
   * - Leaf
     - Context leaf lists, reissue queue, held instance records

Normal picks are deficit round robin over the context lists. A context's box
and deep lists count as one list, whose head is the older of the two heads.
The other paths take turns with the scheduler: when a path and the scheduler
both offer a ray, the one that did not issue last time goes first.

Each pipeline has its own escalation age (ESC_AGE_SETUP, ESC_AGE_BOX and
ESC_AGE_LEAF). Once the oldest head over every path
of a pipeline has waited that age, it issues, whatever its path, and the
ESCALATIONS counter of its context advances. No path gives way to another
path's escalated issue without its own head's age being compared. An
escalated issue is charged like any other, and escalation is never refused for
debt. A context keeps its deficit while its lists are empty, and at the end of
a round every context is refilled by its weight up to a credit of 15, so a
context that sat out rounds with no ready ray makes up their weight later.
A debt stops growing once ``debt * W`` reaches ``256 * w(c)``, where ``W`` is
the sum of the weights of the contexts wanted in the round before, and it
never exceeds 32 issues. Issues charged beyond the limit are not recorded.

For example, with weights 1 and 15 a weight-1 context gets one box issue slot
in 16. If that context also has chained rays reissued at one slot in 40, its
list picks fall to about one slot in 27 (one in 16 less one in 40), so its
total stays at its share.

Wait budget
~~~~~~~~~~~

The bound rests on admission and escalation. The slot limits of `Admission`_
keep every context's lists short enough to drain at its weighted share in
about the escalation age, so the weights decide the order. When a ray has
waited the escalation age, every issue of its pipeline is a ray at least as
old as it, one per issue, until it issues. A ready ray therefore issues
within the escalation age, plus one issue for each ray older than it on all
paths of its pipeline, plus the cycles in which its pipeline cannot issue at
all (pauses). Each sum below must be at most 511 cycles.

The table gives each pipeline and path for the worst weight sets: 1 and 15
(``W`` = 16), 15, 15, 15 and 1 (``W`` = 46), and sixteen contexts with
weights 1 to 15 and one more 15 (``W`` = 135). The drain is that of the
weight-1 context's longest list at its share. The older rays are the most
that the admission limits allow on the pipeline's paths at once, less the
waiting ray, and admission stops at 224 slots held in all. Box and leaf issue
one ray per cycle, and a setup entry takes at most 9 cycles. Rows that do not
depend on the weights are given once.

.. list-table::
   :header-rows: 1

   * - Pipeline and path
     - Weights
     - Drain at share
     - Escalation age
     - Older rays
     - Pauses
     - Sum
   * - Setup lists
     - 1, 15
     - 16 issues, 144
     - 256
     - 15 and itself at 9 cycles, 144
     - Object-space entries, 36
     - 436
   * - Setup lists
     - 1 to 15, 15
     - 135 issues, 1,215
     - 256
     - 23 and itself at 9 cycles, 216
     - Object-space entries, 36
     - 508
   * - Object-space queue
     - 1, 15
     - None
     - None
     - 18 and itself at 9 cycles, 171
     - None
     - 171
   * - Object-space queue
     - 1 to 15, 15
     - None
     - None
     - 26 and itself at 9 cycles, 243
     - None
     - 243
   * - Box lists
     - 1, 15
     - 14 rays, 224
     - 271
     - 223
     - Landing gaps, 16
     - 510
   * - Box lists
     - 15, 15, 15, 1
     - 5 rays, 230
     - 271
     - 223
     - Landing gaps, 16
     - 510
   * - Box lists
     - 1 to 15, 15
     - 2 rays, 270
     - 271
     - 223
     - Landing gaps, 16
     - 510
   * - Deep lists
     - 1, 15
     - 14 rays, 224
     - 271
     - 223
     - Landing gaps 16, staging 146
     - 656, a miss (see the pauses below)
   * - Deep lists
     - 15, 15, 15, 1
     - 5 rays, 230
     - 271
     - 223
     - Landing gaps 16, staging 146
     - 656, a miss (see the pauses below)
   * - Deep lists
     - 1 to 15, 15
     - 2 rays, 270
     - 271
     - 223
     - Landing gaps 16, staging 170
     - 680, a miss (see the pauses below)
   * - Box reissue queue
     - Any
     - 2 cycles per ray ahead
     - 271
     - 223
     - Landing gaps, 16
     - 510
   * - Leaf lists, reissue queue
     - 1, 15
     - 14 rays, 224
     - 280
     - 223
     - None
     - 503
   * - Leaf lists, reissue queue
     - 1 to 15, 15
     - 2 rays, 270
     - 280
     - 229
     - None
     - 509
   * - Held record
     - 1, 15
     - 16 records, 96
     - 280
     - 15 at 6 cycles, 90
     - Instance step, 204
     - 574, a miss (see the instance step below)
   * - Held record
     - 1 to 15, 15
     - 24 records, 144
     - 280
     - 23 at 6 cycles, 138
     - Instance step, 276
     - 694, a miss (see the instance step below)
   * - Commit divide list
     - 1, 15
     - None
     - None
     - 15 on the list and 32 in entries at 6 cycles, 282
     - A free entry, 12
     - 294
   * - Commit divide list
     - 15, 15, 15, 1
     - None
     - None
     - 18 on the list and 32 in entries at 6 cycles, 300
     - A free entry, 12
     - 312
   * - Commit divide list
     - 1 to 15, 15
     - None
     - None
     - 23 on the list and 32 in entries at 6 cycles, 330
     - A free entry, 12
     - 342
   * - Commit divide list, rays finishing together
     - Any
     - None
     - None
     - 223 at 3 cycles, 669
     - Setup divides of 24 rays, 72, a free entry, 12
     - 753 at one divide per cycle, a miss by capacity. The commit
       testbench reaches 1,317 (196 jobs), because its divider takes a
       divide in two cycles of three, and one in eight in its slow rounds
   * - Resumed ray, 224 resumes queued
     - 1, 15
     - 14 rays, 224
     - 280
     - 223
     - None
     - 503
   * - Resumed ray, 224 resumes queued
     - 1 to 15, 15
     - 2 rays, 270
     - 280
     - 229
     - None
     - 509

The escalation ages in the table are the reset values. Escalation fires in
normal operation where a weighted share cannot meet the bound by itself.
With sixteen contexts the weight-1 context may hold two slots, and at one
box issue in 135 its second ray waits about 270 cycles, just under
``ESC_AGE_BOX`` (271 at reset). The box rows therefore escalate in normal
operation only where such a wait is stretched: by a landing gap, by a round
that credit banked by other contexts makes longer, or in the reissue queue,
which drains at one ray in two cycles outside escalation, so that a fill
handing back more than 136 chained rays at once makes the last of them
escalate. An escalated pick is charged, but the weight-1 context's two rays
would escalate every ``(ESC_AGE_BOX + L) / 2`` cycles, with ``L`` the cycles
from a box issue to the ray's return to its list, which is more often than
its share of one issue in 135 whenever ``ESC_AGE_BOX + L`` is below 270, and
the debt limit then drops what it cannot charge. The age is set above that
wait for this reason. ``ESC_AGE_LEAF`` is 280 at reset, which keeps the leaf
case of the second ray away. The weight-1 setup list drains at its share in
1,215 cycles with sixteen contexts, so setup escalates in normal operation
whenever all sixteen contexts keep their setup lists busy, and also whenever
object-space rays keep setup busy for ``ESC_AGE_SETUP`` cycles, which an
instanced scene can do. In each of these cases the sum holds.

The deep rows sum past 511 because a deep ray's staging pause comes on top
of the box row, so every deep row is a miss of the specification's own rows
(see the pauses below). No escalation age closes them: the staging pause of
the sixteen-context row alone is 170 cycles, and an ``ESC_AGE_BOX`` of 246 or
less would also make the weight-1 context's rays escalate above its share as
described above.

The pauses of the box pipeline are these:

- Box issue leaves its pick empty for one cycle when a returned stack block,
  in its first landing cycle, may not find each bank of the ring free in one
  of the next 12 box writebacks after the older returned blocks that still
  need that bank. The empty pick reaches box writeback as a cycle without a
  push, in which the block has every bank of the ring. Returned blocks land
  side by side, so no block waits for the gap of another. This happens at
  most once per stack fill. The rows count 16 gaps in one ray's box wait,
  which nothing enforces: fills can return at any rate, and while the rays
  in the box pipe push one bank in each of the next 12 writebacks, every
  fill that needs that bank takes a gap. No test has reached that load.
- A deep ray at the head of its deep list is kept out while its context may
  not reserve a staging block and some block of the context is only reserved.
  A reserved block is released within 24 cycles of its pick unless the ray
  spilled, and a reissued chained deep ray reserves only when its context has
  no deep ray waiting, so the deep head gets a block within 26 cycles. In the
  deep rows the staging pause of a ray is a cycle after it has waited
  ``ESC_AGE_BOX`` (271 at reset) in which no ray at least as old as it
  issues to the box pipe while its context is kept out in this way. The
  head's own wait for a block holds at most 26 such cycles, but a deep ray
  also counts the reservation window of every deep ray of its own context
  that is picked ahead of it, and those windows cannot overlap beyond the
  context's staging limit. With ``n`` such rays ahead and a limit of ``B``
  blocks, one deep wait can hold ``ceil(n / B)`` windows of 24 cycles and 2
  more. The rows take the context with the most windows. With sixteen
  contexts the weight-1 context holds two slots and one block, which gives
  26 cycles, but the weight-5 context holds 8 slots and also one block (7
  windows, 170 cycles). With weights 1 and 15 the weight-15 context holds
  210 slots and 37 blocks (6 windows, 146 cycles, against 5 windows for the
  weight-1 context's 14 slots and 3 blocks), and with 15, 15, 15 and 1 each
  weight-15 context holds 73 slots and 13 blocks (6 windows, 146 cycles).
  The wait checker asserts 26 (``deep_row_pause_26``), the weight-1
  context's figure with sixteen contexts, so a test in which a deep ray
  counts more windows stops on it.

Turns between a path and the scheduler are not pauses of the budget. A normal
pick waits at most one cycle per ray of another path, and those rays are
issues of the pipeline. Once escalation runs, turns are not taken.

A deep head needs room for one staging block whatever ray is at box issue,
because a reissued ray reserves only for a context with no deep ray waiting,
and room for two only in the cycle after a deep pick of its own context. When
a normal pick of the head waits for a reissue, the reissue path has taken its
turn and the next cycle is the scheduler's, in which the head is offered
again. Reissues therefore delay a deep head that its context can take a block
for by at most one cycle in two, at every age. The wait checker counts a cycle
as lost to reissues when the head's normal pick waits for a reissue (outside
landing gaps and escalated reissues), or when the head needs room for one
block and is kept out although its context may reserve one. It asserts that no
head loses two such cycles in a row (``deep_reissue_pause_1``), so the bound
is 1.

The deep rows assume that a context's deep rays can issue as fast as its
share. A context's staging limit is at least ``floor(24 * w / W) + 1``
blocks, more than the ``24 * w / W`` that its share needs when each block
turns over in 24 cycles, so while none of its blocks is staged its
reservations keep up with its share, and its part of the idle blocks adds to
that margin while some of its blocks wait for their writes. The rays that
hold the context's reservations were picked ahead of the waiting one, so each
block comes back within 24 cycles and goes to the oldest deep head. Once
half of the limit is staged at the limit, the context refills only when all
its blocks have left, and after its last reservation ends its deep rays wait
on memory. Its waiting deep rays then issue together and share one
reservation window of at most 24 cycles, instead of one window for each
block that a write frees, which every ray behind would count.

The setup family has two paths into ``jrt_setup``: the setup lists of world
rays, and a four-entry queue of object-space rays returned by the instance
step. An object-space ray does not join a setup list, and its wait counts from
the cycle it enters that queue until setup takes it. Object-space rays go into
setup ahead of world rays, because they already hold slots. When the oldest
setup list head has waited ``ESC_AGE`` and is older than the object-space
head, world rays go first until it is picked, and when the object-space head
has waited ``ESC_AGE`` and is the older one, the setup scheduler stops
picking. While the oldest setup list head is older than a queued object-space
ray, the setup scheduler makes only escalated picks, so a world ray goes into
setup ahead of an object-space ray only if it became ready before it. Each
setup entry takes at most 9 cycles, because the divider gives setup at least
every other divide, one per 3 cycles, and a ray needs three. The setup
scheduler picks only while the four-entry world queue in front of setup has
room, so a pick waits for one setup entry after the queue is full.

In the setup rows the weight-1 context may have one ray in setup and a
weight-15 context 15 (``W`` = 16) or 2 (``W`` = 135), which gives the rays put
ahead. Rays on the instance path count in ``setup(c)``, so these also bound
the object-space rays that can be older than a world ray. While object-space
rays keep setup busy, world rays wait for escalation, and then a world ray
waits for ``ESC_AGE``, one setup entry for each older ray and for itself, and
up to four object-space entries that pass while the world queue is empty
(36 cycles). An object-space ray waits for at most its three queue
neighbours, the older world rays that escalation puts ahead and itself, one
setup entry each: 19 entries or 171 cycles with weights 1 and 15, and 27
entries or 243 cycles with sixteen contexts.

Leaf issue has no pause. It takes a ray from one of three paths in every
cycle in which one offers: the leaf lists, the reissue queue of chained rays
handed back by fills (first in first out), and the held instance records.
The paths take turns, and each head carries the cycle at which its ray became
ready. Once the oldest head of the three has waited ``ESC_AGE_LEAF``
(280 at reset), it issues, whatever its path. So a leaf ray waits at most
``ESC_AGE_LEAF`` and one issue for each older ray on any of the three paths.
A lookup answered with RETRY does not restart the wait. The ray goes back in
front of its context's leaf list and keeps the cycle at which it first became
ready.
Every reissue and held record is charged to its context's leaf deficit like
an escalated pick, so chained rays and instance records come out of their own
context's share. The line queue has room for every lookup from the pick to the
cycle its room comes back (11 credits), and commit takes a triangle in every
cycle, so the line queue never stops leaf issue.

Instance records have a two-entry queue toward the instance step. A record
that finds it full is looked up and then held, so it never holds a triangle
back. Its leaf wait ends with that lookup, and its wait as a held record
starts. Held records wait in lists per context and are picked by a deficit
round-robin scheduler with the context weights whenever the instance queue
has room, with ``ESC_AGE_LEAF`` as the backstop. A held record is
looked up again when it is picked. A ray counts against its context's setup
limit from the return of its instance record to its object-space setup, and
the held-record rows take the records ahead of a held record to be those of
the setup rows (15 and 23). The count stops only admission, though. Rays that
were admitted before the instance path filled still reach their instance
leaves, so a context that holds many slots can have far more records held
at once (``make test-top-inst-alone``, a known miss). Object-space setups go ahead of world setups and take 6 cycles
each, and the instance step passes one record per object-space setup.

The instance step pause is a run of cycles in which a record is held and the
instance queue is full. It ends 2 cycles after an object-space ray enters
setup, because the instance step then has room for its next record and takes
it from the instance queue. Escalation can put ahead of the object-space head
every world ray that became ready before it. The setup limits allow 24 rays on
the setup lists with sixteen contexts and 16 with weights 1 and 15. The head's
own ray does not reduce them, because it may join the instance path after its
context's list has filled. Up to 4 more rays may already be picked into the
world queue. With the head itself that is 29 setup entries of 9 cycles. When
the pause starts with the object-space queue empty, the next object-space ray
is at most 4 cycles of instance step and 9 cycles of transform away. The pause
therefore lasts at most 4 + 9 + 261 + 2 = 276 cycles with sixteen contexts,
and 204 cycles with weights 1 and 15. The held-record rows count the records
ahead at one object-space setup each, and a pause of this length takes them
past 511 (574 and 694 with one pause), which is a miss of those rows. The
wait checker asserts the rows without the pause (``hold_row_370``,
``hold_row_418``) and the pause on its own. For example, with an escalation age of
12 and world rays that wait about 40 cycles on their lists, an object-space
ray that arrives while seven older world rays are escalated waits for all
seven.

A deep ray waits in its context's deep list until the context may reserve a
staging block, and its head is served with the box list head of its context,
the older first. The wait for a block is short next to ``ESC_AGE``. A reserved
block is released within 24 cycles of its pick unless the ray spilled, and a
staged block waits for the blocks of its context staged before it and one turn
of each other context (see `Stack entries and spill memory`_). Its age runs
while it waits, so once it may reserve it is the oldest head of its context.
The cycles in which every block the context holds is staged and it may not
reserve another are a wait on memory and do not count, and so are the cycles
in which it waits for other contexts' blocks after a change of weights or
states.

The commit divide list is one first-in first-out list for all contexts, so
weights and ``ESC_AGE`` do not enter its rows. A job's wait counts from the
cycle it joins the list to the cycle it takes one of the 32 job entries. A
job holds its entry from then until its result leaves, and each job takes
three divides, so the jobs ahead of a waiting one start no slower than one
per 6 cycles while setup takes every other divide and one per 3 cycles once
setup has nothing to divide. A job without a hit takes no divides, and
results leave at least one in 3 cycles (see the pauses below), so it turns
its entry over faster than a job with a hit.

A context's rays on the list count in ``setup(c)``, so admission stops while
they fill its setup limit. Once the rays that finish are ones admitted under
that rule, the jobs on the list are those the setup limits allow (15, 18 and
23 besides the waiting one for the three weight sets, the same counts as the
setup rows), and up to 32 more hold entries. The last of them frees an entry
at most 12 cycles after its third divide is accepted: 8 cycles for the
quotient, a cycle to mark the entry done, up to 2 cycles for its result to be
taken and a cycle for the head to start. These are the three ordinary rows.

No read of a job pauses the list. A finish reads HIT from a copy that only
the finish lane reads, and an any-hit job reads CAND from a copy that only
job starts read, so neither waits for leaf issue, a park or a resume. The
list pauses only while every entry is busy, and an entry is freed when its
result is taken. The result unit takes commit's result in every cycle except
while the end queue of rays that end without commit takes its turn and, once
per result, when the result replaces an ANYHIT record that leaves its port
list in that cycle. A result therefore waits at most 2 cycles. The result
unit keeps a list per port with room for every slot, so no pause of the list
depends on a core taking results.

One case cannot meet the bound under any order. Rays that are already
traversing can finish together whatever admission does, and up to 224 of
them need 672 divides at the divider's one per cycle. Admission has stopped
by then, so setup divides only for the rays already in its lists, at most 24
of them. That burst is the last row of the commit divide list, 753 cycles,
and it is a miss of the 511-cycle bound by capacity. The design reaches 1,317
cycles with 196 jobs on the list in the commit testbench (``make
test-commit``, seed 1), where bursts of finishing rays meet a divider that
takes a divide in two cycles of three, and one in eight in the slow rounds.

The wait checker times every job from its join to its entry and asserts
511 cycles in every top-level test, and every measurement counts the late
jobs with its violations. The bound checker asserts that a result of commit
waits at most 2 cycles (``commit_result_wait_2``).

A resumed ray is ready from the cycle its resume is matched. It waits in the
resume queue of ``jrt_resume_ctrl``, which is first in first out, and then in
its context's leaf list, and once picked it goes down the triangle pipe as an
issue without a lookup, so its HIT read, culling read and decision take the
cycles of its own issue slot. The leaf lists link one ray per cycle from the
resume queue and the leaf queue, and they take the resume queue's head
whenever it is older than the leaf queue's head. A resume is matched at most
once per cycle, so a resumed ray is linked at most 3 cycles after its match
plus one cycle for each older resume and one for each of the two leaf queue
rays that can be waiting in their skid buffer from before its match. With
every one of the 224 held slots parked and resumed at once, the last resumed
ray is linked within 3 + 223 + 2 = 228 cycles, below ``ESC_AGE_LEAF`` (280
at reset). It joins its list with the age it has from the match, so once it
has waited ``ESC_AGE_LEAF`` it is on its list and the leaf rows hold for it,
as the two resume rows of the table give. An ``ESC_AGE_LEAF`` below 229
would add the rest of the queue wait to those rows. The wait checker times a resumed ray from its
match and asserts 511 cycles in every top-level test, and ``make
test-top-resume-all`` parks every held slot and then sends all 224 resumes on
consecutive cycles.

A minimum slot quota above the weighted share adds its extra rays to the
older rays of every row. The held record rows hold only while no more rays
of a context are on the instance path than its setup limit allows, and
admission alone does not keep them there, because a context can have every
ray it holds on the instance path at once.

Node cache and memory traffic
-----------------------------

The node cache holds 512 lines of 64 bytes in 64 sets of 8 ways. A line is
tagged with its context and address, so two contexts never share a line even
at equal addresses. A context allocates lines only in the ways of its way
mask. The cache is non-blocking. A miss allocates one of 32 MSHRs, and later
misses to the same line wait on that MSHR without another read. The cache
never writes memory.

Each context may hold at most ``AXICAP`` MSHRs (counted from allocation until
the MSHR is freed) and, separately, at most ``AXICAP`` AXI transactions (reads
and spill writes). A transaction is charged to the cap from the cycle the AXI
master takes its request until its line or write response has been passed
on, which is up to two cycles after the last response. The charge starts
before the address handshake because a taken request waits for ``ARREADY`` or
``AWREADY``, which the block does not control, and a charge from the handshake
would let several taken requests of a context wait at once and put more than
``AXICAP`` of them on the bus. AXI_OUTSTANDING shows the bus count, from the
address handshake to the last read beat or the write response, so it is
never above the charge and never above the cap. A ray whose miss cannot get an MSHR, an evictable way of
its context or room under its cap waits on its context's miss-wait list.
Waiters are woken one per freed resource, oldest first within a context: a
waiter returns to its ready list only while a free MSHR, room under its cap
and, if it found no evictable way, a way freed since are left over after the
rays already woken and not yet looked up again. A released MSHR frees one
MSHR, one unit of its context's cap and one way, so no ray may look up, fail
for lack of a resource and return to its list more than once per freed
resource. A waiter whose line has gone pending in the meantime waits on that
line's MSHR instead and is not returned to its ready list until the fill.
Spill staging, fills and their share of the cap are described under
`Stack entries and spill memory`_.

Every AXI transaction carries the context it serves on AxUSER. Node, triangle
and instance reads of a context are within that context's BVHs, and spill
traffic is within its spill area. The order in which the block issues reads is
free, and so is whether two rays that miss on one line cause one read or two,
except that at most one read of a line is outstanding per context.

Contexts
--------

Each context is in one of five states.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Behaviour
   * - DISABLED
     - 0
     - New rays get REJECTED. Root pointer and spill base may be written
   * - RUNNING
     - 1
     - Rays are admitted under the quotas
   * - DRAINING
     - 2
     - New rays get REJECTED, rays in flight (parked ones included) finish
       normally. When none is left the context becomes DISABLED and the
       DRAINED event is set
   * - RESETTING
     - 3
     - New rays get REJECTED, every ray of the context finishes with ABORTED
       at its next scheduling point and parked rays at once. Node fills that
       return for the context install nothing and finish their waiting rays
       with ABORTED. When the context
       holds no slot, no MSHR and no outstanding transaction, its cache lines
       are invalidated by a 64-cycle sweep, then it becomes DISABLED and the
       RESET_DONE event is set. EVENT bits stay set through a RESET until
       they are written to clear
   * - ERROR
     - 4
     - Entered from RUNNING or DRAINING on an AXI error. New rays get
       REJECTED, and rays in flight finish as `Errors`_ describes. Left only
       by the RESET command

Commands are written to the context's CMD register. ENABLE moves DISABLED to
RUNNING. DRAIN moves RUNNING to DRAINING. RESET moves RUNNING, DRAINING or
ERROR to RESETTING. Any other command, or a command not allowed in the current
state, is refused with PSLVERR and changes nothing. A drained context keeps
its cache lines. Only RESET and a global reset invalidate a context's lines,
so a context is reset before the memory it has read changes or before it is
given to another tenant.

Weight, slot quotas, way mask and cap may be written in any state and take
effect at the next decision that uses them. Lowering a quota below the current
use takes nothing away, it only stops new allocations, so outstanding
transactions can exceed a lowered cap until they complete. A cap of zero is
allowed, and a context with a cap of zero keeps its missing rays waiting until
the cap is raised. It also keeps its staged spill blocks until its cap is
raised or it is reset, and they count against its staging limit and hold
their part of the pool. A driver should therefore drain or reset a context
before it writes the context's cap to zero.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - SLVERR or DECERR on a node, triangle or instance read
     - Rays waiting on that line finish with MEM_ERROR. The line is not
       installed. The context enters ERROR and its ERROR event is set
   * - SLVERR or DECERR on a stack fill
     - The ray finishes with MEM_ERROR. The context enters ERROR
   * - SLVERR or DECERR on a spill write
     - The context enters ERROR
   * - Malformed node or instance
     - The ray finishes with BVH_ERROR. The context keeps running

An error response on either beat of a read fails the whole read. A context
enters ERROR at most 20 cycles after the handshake of the failing response
(the last beat of a read): up to two cycles pass the response on, each
context keeps one pending report and the reports leave one per cycle in
rotation over the contexts, and the state is updated in the cycle after.
A RESET accepted before then wins, and the error is ignored.

A stack fill is issued only while the ray's context is RUNNING or DRAINING.
Fill data that returns after the context has entered ERROR or RESETTING is
discarded and the ray finishes with ABORTED.

A context in RESETTING or ERROR drops its staged spill writes, which are
never issued. A ray that spilled such a block never reads it back and
finishes with ABORTED at the latest when it would need it.
The heads of its deep lists and its rays waiting for a fill are aborted
whatever their staging or cap. A node read that a RESETTING context has not
yet sent is never sent. Its MSHR is closed as a discarded fill, so the rays
chained on it finish with ABORTED and the MSHR is freed. A reset therefore
completes whatever ``AXICAP`` was lowered to. For example, take a context with
``AXICAP`` 1, one read outstanding and a staged spill. Software writes
``AXICAP`` = 0 and then RESET. The staged spill is dropped without a write, a
node read held back by the cap is dropped with its MSHR, the outstanding
read's response closes its transaction, every ray of the context finishes
with ABORTED and the context becomes DISABLED, while the fills of other
contexts complete as before.

The first AXI error of a context since its last reset is captured in
ERR_INFO and ERR_ADDR (the transaction's address). Errors reported while the
context is RESETTING or DISABLED are ignored, and ERR_INFO and ERR_ADDR are
cleared when the context leaves RESETTING. RESUME_DROPS is cleared only by a
global reset. Once a context is in ERROR,
each of its rays in flight finishes with exactly one of: the result it would
have had without the error, MEM_ERROR, or ABORTED. Which one depends on timing
and is free. No other context sees the error, and no other context's rays or
registers change.

Interrupt
~~~~~~~~~

``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.
``IRQ_STATUS`` bit ``c`` is set while any bit of context ``c``'s EVENT
register is set.

Registers
---------

Unmapped addresses, which include every address with ``PADDR[1:0]`` not
zero, read as zero and a write to them, or to a read-only register, is
refused with PSLVERR. A refused write changes nothing. Reads
never fail.

.. include:: regs_tables.rst

A write is refused with PSLVERR when it would make ROOT or SPILL change while
the context is not DISABLED, make the minimum slots of all contexts sum over
256, make the caps sum over 32, set a minimum above the maximum or a maximum
above 256, set an empty way mask, or set a weight or an escalation age of
zero. Writes of reserved bits are ignored.

The counters and occupancy registers are read-only. Every counter wraps at
2^32 and is cleared by a global reset and when its context leaves RESETTING.
An increment in the cycle the context leaves RESETTING is lost. A counter is
written at the end of the cycle named in its table, so a read whose access
phase falls in that cycle returns the value before the increment and a read
in any later cycle includes it. An occupancy register returns the count held
at the start of the access cycle. The counts of AXI handshakes and result
beats can be taken from the block's own ports, for example CACHE_MISSES of
context 3 is the number of AR handshakes with ARID below 32 and ARUSER 3
since the context last left RESETTING.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - Rays on several ports in one cycle
     - Every port can be refused in the same cycle. One ray is admitted per
       cycle, rotating over contexts. The order of admissions among contexts
       and ports is otherwise free
   * - Two ports racing for the last slot of a context
     - One ray is admitted and the other gets RETRY, or is admitted later if
       room appears before it is decided again
   * - Admission and a slot being freed in one cycle
     - The freed slot counts for admissions from the cycle after next
   * - Admission and a setup issue in one cycle
     - The issue counts for setup lists and credits from the cycle after next
   * - A quota or weight write and an admission in one cycle
     - The admission uses the old value. A weighted limit used for the
       reservations can follow the old weights for up to 130 cycles
   * - A command and a ray of that context
     - The ray sees the state at its admission decision, which can come some
       cycles after its last beat was taken, so a ray sent before a DRAIN,
       RESET or an error can still get REJECTED
   * - Two resumes for one handle
     - The first matching one acts, the second is dropped
   * - A resume and the context's reset
     - A resume taken after the ray was aborted is dropped
   * - Two rays missing on one line of one context
     - At most one read of the line is outstanding for the context. The
       second ray waits on the first one's MSHR, and whether a ray that misses
       while the fill lands waits or reads again is free
   * - Equal addresses in two contexts
     - Separate lines and separate reads, never shared
   * - Spill and fill of one block of one slot
     - The fill is issued only after every spill write of the slot has
       responded
   * - Write to EVENT and a new event in one cycle
     - The new event stays set
   * - An APB access and an internal counter update in one cycle
     - The read returns the value before the update
   * - A command, an AXI error and a drain or reset completion of one
       context in one cycle
     - The command acts first, then the error, then the completion
   * - A resume that matches before its ANYHIT record has been taken by the
       core
     - The ray continues. If it parks again before the record is taken, the
       new ANYHIT record either replaces the waiting one or follows it, which
       is free. A record on the port is never changed.

Protocol models
---------------

.. include:: protocol_models.rst
