AXI master
~~~~~~~~~~

``jrt_axi_master`` carries every memory access of the block on one AXI4
master: node, triangle and instance reads for the 32 MSHRs of the node cache,
stack fills for eight fill trackers, and stack spills. Every transaction is an
INCR burst of two 256-bit beats at a 64-byte aligned address, with
``AxCACHE`` 0b0011, ``AxPROT`` 0b010, ``AxUSER`` set to the context and
``WSTRB`` all ones. The spill write path is in ``jrt_axi_write`` and the error
report merge in ``jrt_axi_error``. The module list is
``rtl/jrt_axi_master.f``.

IDs
^^^

.. list-table::
   :header-rows: 1

   * - ID
     - Owner
     - Outstanding per ID
   * - 0 to 31
     - Read of the MSHR with that number
     - One
   * - 32 to 39
     - Read of stack-fill tracker ``ID - 32``, taken when the master accepts
       the read
     - One
   * - 0 to 31 (write)
     - Spills of every slot ``s`` with ``s mod 32`` equal to the ID
     - Any number, responses in order

Taking requests
^^^^^^^^^^^^^^^

Cache reads, stack fills and spill writes are taken one per cycle in
round-robin order. A request is taken only while its context is below its cap
(``s_ctx_cap``), and only its own ready depends on its context, so a context
at its cap holds back only itself. A read also leaves one unit of the cap to
a staged spill: while ``s_ctx_staged[c]`` is high, a read of context ``c`` is
taken only while its count plus one is below the cap. A staged spill
therefore leaves as soon as one transaction of its context completes. For
example, with a cap of 1, one read outstanding and a staged spill, the next
transaction of the context is the spill write, even if a fill is waiting. A read also needs the read address
register to be free or leaving, and a write needs the staging buffer and one
of 32 write trackers.

The turn starts after the request taken last, in the order cache read, stack
fill, spill write. A write taken while the read address register is busy
leaves the turn where it was, because the reads could not compete in that
cycle. Otherwise a slow ``ARREADY`` would let every such write hand the turn
back to the cache reads, and a fill could wait forever. A request that is
offered and whose context has room is therefore passed over at most twice
before it is taken. Only the cycles in which it could be taken count, so a
read does not count the cycles in which the address register waits for
``ARREADY``. For example, with the address register busy and ``ARREADY``
high one cycle in three, a fill is taken at the latest in the third
``ARREADY`` cycle after it is offered, which is eight cycles later.

Each context has two counts. Its reservation rises when a request is taken
and falls when the read's line or the write's response is passed on, and the
cap and the room outputs are judged on it. Its bus count rises at the address
handshake and falls when the last read beat or the write response is taken,
and it is what ``m_ctx_outstanding`` shows and AXI_OUTSTANDING reads. The
specification charges the cap from the take, as the reservation does, so that
requests waiting for the address handshake cannot put more than the cap on
the bus. A transaction holds its reservation for its whole time on the bus,
so the bus count never exceeds the reservation. For example, a
read taken in cycle n puts up ``ARVALID`` in cycle n+1 and counts on the bus
from its handshake, but its unit of the cap is held from cycle n, and that
unit returns two cycles after the last beat, when the line has been passed
on.

The bus count finds a read's context from its ID. A write response finds its
context through the head tracker of ``BID``. That head moves a cycle after the
response, so when the same ID was answered in the cycle before, the tracker
behind the head is used.

``m_ctx_room[c]`` tells the cache and the stack's fills which contexts may
offer a read now, ``m_ctx_wroom[c]`` tells the stack which may offer a spill
write, and ``m_ctx_idle[c]`` is high when context ``c`` has nothing
outstanding.

Reads
^^^^^

The read address register holds ``ARVALID`` and its payload until
``ARREADY``. ``RREADY`` is high in every cycle outside reset. Beats of
different IDs may interleave, so the first beat of every read is written to a
40 x 256 ``jrt_ram_1r1w`` at its ID together with its response. The second
beat reads that entry back, and two cycles after the second beat the whole
line goes to the cache (``m_cfill_*``, IDs 0 to 31) or to the stack
(``m_sfill_*``, IDs 32 to 39). A read fails when either beat carries SLVERR or DECERR, and a
DECERR on either beat makes the kind DECERR.

We use a macro for the first beats rather than flops because 10 Kbit of flops
would cost more area than the one cycle of latency that the macro adds.

A first beat is held in a register for a cycle before it is written into the
macro. The port's input budget leaves 1.8 ns of the cycle, and the macro's
data setup and the fanout of 256 data bits did not fit in it. In the first
layout the worst slack stayed at -325.9 ps on the macro's ``wdata_in`` for
over 5,000 repair iterations of the clock tree step. When the
last beat of the same ID follows at once, the macro has not been written yet,
so the line takes its first half from the register.

Writes
^^^^^^

A spill is staged whole (address, context and 512 bits). Its address and its
two data beats leave as the slave takes them, the data possibly ahead of the
address, and the staging is free in the cycle after both the address and the
last beat have been taken. A tracker keeps the slot, context and address of
every write until its response. Trackers of one ID form a list in issue order,
and a response of that ID completes the head of the list, because AXI returns
responses of one ID in order. The response reaches the stack two cycles after
the handshake as ``m_wresp_slot`` and ``m_wresp_error``. ``BREADY`` is high in
every cycle outside reset.

Errors
^^^^^^

A failed read or write is reported on ``m_err_*`` with its context, its kind
(1 SLVERR, 2 DECERR), whether it was a write, and its address, at most one
report per cycle. Each context keeps one pending report, and pending reports
leave in round-robin order, so a report leaves at most 16 cycles after its
response. An error of a context that already has a report pending is dropped.
That context has already been sent to ERROR by the pending report, and the
register block captures only the first error after a reset. A read and a write
of one context that fail in the same cycle report the read.

The failed read's line itself goes to the cache or the stack with its error
flag set, which is how the waiting rays learn of it.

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
     - Clock and synchronous reset
   * - ``port_hold``
     - in
     - 1
     - ``!rst_n``, holds ``m_axi_arvalid``, ``m_axi_awvalid``,
       ``m_axi_wvalid``, ``m_axi_rready`` and ``m_axi_bready`` low
   * - ``s_ctx_cap``
     - in
     - 96
     - AXICAP of context ``c`` at ``6c+5:6c``
   * - ``s_ctx_staged``
     - in
     - 16
     - Contexts with a staged spill (the stack's ``m_ctx_staged``)
   * - ``s_crd_valid``, ``s_crd_ready``, ``s_crd_id``, ``s_crd_ctx``,
       ``s_crd_addr``
     - in, out, in, in, in
     - 1, 1, 5, 4, 48
     - Cache read of an MSHR. Ready is combinational from the request
   * - ``s_frd_valid``, ``s_frd_ready``, ``s_frd_id``, ``s_frd_ctx``,
       ``s_frd_addr``
     - in, out, in, in, in
     - 1, 1, 3, 4, 48
     - Stack fill of a tracker. Each tracker has at most one fill
       outstanding
   * - ``s_wr_valid``, ``s_wr_ready``, ``s_wr_slot``, ``s_wr_ctx``,
       ``s_wr_addr``, ``s_wr_data``
     - in, out, in, in, in, in
     - 1, 1, 8, 4, 48, 512
     - Spill write. Bytes 0 to 31 of the block are in bits 255:0
   * - ``m_cfill_next``, ``m_cfill_next_id``
     - out
     - 1, 5
     - Cache read completing in the next cycle, and its ID
   * - ``m_cfill_valid``, ``m_cfill_id``, ``m_cfill_data``,
       ``m_cfill_error``
     - out
     - 1, 5, 512, 1
     - Completed cache read, never held back
   * - ``m_sfill_valid``, ``m_sfill_id``, ``m_sfill_data``,
       ``m_sfill_error``
     - out
     - 1, 3, 512, 1
     - Completed stack fill, never held back
   * - ``m_wresp_valid``, ``m_wresp_slot``, ``m_wresp_error``
     - out
     - 1, 8, 1
     - Write response for the slot, never held back
   * - ``m_err_valid``, ``m_err_ctx``, ``m_err_kind``, ``m_err_write``,
       ``m_err_addr``
     - out
     - 1, 4, 2, 1, 48
     - Error report for the register block
   * - ``m_ctx_room``, ``m_ctx_wroom``, ``m_ctx_idle``
     - out
     - 16, 16, 16
     - Context with read room, context below its cap, and context with
       nothing outstanding
   * - ``m_ctx_outstanding``
     - out
     - 96
     - Bus count of context ``c`` at ``6c+5:6c``, from the address handshake
       to the last response
   * - ``m_axi_*``
     - in/out
     - as specified
     - AXI4 master

Reset
^^^^^

``ARVALID``, ``AWVALID``, ``WVALID``, ``RREADY`` and ``BREADY`` are low in
every cycle in which ``rst_n`` is low, and ``RREADY`` and ``BREADY`` stay low
until the first edge at which ``rst_n`` is high. The read address, ID and
AxUSER registers and the write staging registers clear to zero in reset, so
the AXI payload outputs are known from the first edge in reset. Every request
port can be taken in the first cycle after reset.

Checker
^^^^^^^

``jrt_axi_master_chk`` asserts that ``port_hold`` is ``!rst_n``, that the
address and data channels hold their payload until taken, that addresses are
64-byte aligned, that ``RREADY`` and ``BREADY`` are high outside reset, that a
transaction is taken only below its context's reservation is below its cap,
that a read leaves one unit of the cap to a staged spill, that no request is
passed over more than twice, that no bus count exceeds its reservation, that
no read ID is used twice while outstanding, and that read data arrives only
for an outstanding ID. The AXI master is tested
together with the node cache by ``make test-cache`` (see the node cache
section), with random spills and fills on the stack side whose responses,
slots and data are checked against the testbench's memory. Its ``fill-turn``
case offers node misses, fills and spill writes in every cycle with
``ARREADY`` high one cycle in three, and ``make test-top-fill-turn`` runs the
same kind of load at the top level with spilling chain rays beside contexts
that miss on nearly every lookup. The checker prints the longest wait of each
request as an ``axi-turns`` line at the end of a run.
