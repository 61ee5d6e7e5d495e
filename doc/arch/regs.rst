Registers and context table
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``jrt_regs`` is the APB3 slave. It decodes every access, applies the write
rules of the specification, holds the global registers and returns read data.
``jrt_ctx_table`` behind it holds the sixteen contexts: their configuration,
state machines, events, first-error capture, resume-drop counts and counters.
The register map, reset values and write rules are those of the
specification's register section and are not repeated here. That section's
tables, ``sw/include/jrt_regs.h`` and ``rtl/jrt_regs.vh`` (included by
``jrt_defs.vh``) are all written by ``scripts/gen_regs.py`` from one table in
the script. To add or move a register, we edit the script's table and run it,
and ``make test-regs`` fails while any of the three files differs from the
table.

APB timing
^^^^^^^^^^

Every transfer takes its setup cycle and one access cycle. ``s_apb_paddr``
and ``s_apb_pwdata`` are captured into flops in every cycle, and APB holds
them steady from the setup phase to the end of the access phase, so in the
access cycle the decode, the write checks and the read multiplexer all start
from flops. Only ``PSEL``, ``PENABLE`` and ``PWRITE`` are used combinationally.
A write takes effect at the end of its access cycle, and a read returns the
register values of that cycle, before any update at its end.

``PREADY`` is ``alive_reg & !port_hold``, where ``port_hold`` is ``!rst_n``
from the top level. It is low while ``rst_n`` is low and in the cycle in
which reset is released, and high from the first cycle after that. An access
phase that falls into the released cycle simply waits one cycle. A setup
phase in that cycle is fine as well, because the address flops load normally
at its end.

Address decode
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Addresses
     - Decode
   * - 0x000 to 0x03C
     - Global registers, decoded on the whole address (0x000 to 0x024 are
       mapped)
   * - 0x100 to 0x4FC
     - Context ``PADDR[11:6] - 4``, register ``PADDR[5:0]``
   * - 0x800 to 0x9FC
     - Counters, context ``PADDR[7:4]``, counter ``4 * PADDR[8] + PADDR[3:2]``
   * - 0xA00 to 0xAFC with ``PADDR[3]`` zero
     - Occupancy, context ``PADDR[7:4]``, MSHRS_HELD when ``PADDR[2]`` is
       zero, AXI_OUTSTANDING otherwise
   * - Everything else, and any address with ``PADDR[1:0]`` not zero
     - Unmapped: reads as zero, a write gets PSLVERR

A write gets PSLVERR when it is unmapped, read-only, or breaks one of the
specification's rules. CMD is checked against the state in the access cycle.
The minimum-slot and cap sums are kept in two registers (MIN_SUM and
CAP_SUM) that change only with accepted SLOTS and AXICAP writes, so a SLOTS
write is checked as ``MIN_SUM - min(c) + new_min <= 256`` and an AXICAP write
as ``CAP_SUM - cap(c) + new_cap <= 32``, without an adder tree. ROOT and SPILL
writes are refused outside DISABLED only when they would change the stored
bits, so software can write back the value it reads.

Context state machine
^^^^^^^^^^^^^^^^^^^^^

In one cycle, the accepted CMD write acts first, then an AXI error report,
then the end of a drain or reset, each on the state left by the step before.
A drain or reset ends only from a state already held at the start of the
cycle.

.. list-table::
   :header-rows: 1

   * - From
     - Condition
     - To, and event set
   * - DISABLED
     - CMD ENABLE
     - RUNNING
   * - RUNNING
     - CMD DRAIN
     - DRAINING
   * - RUNNING, DRAINING, ERROR
     - CMD RESET
     - RESETTING
   * - RUNNING, DRAINING
     - Error report for the context
     - ERROR, event ERROR
   * - DRAINING
     - ``slots_idle[c]``
     - DISABLED, event DRAINED
   * - RESETTING
     - ``sweep_done[c]``
     - DISABLED, event RESET_DONE, counters and error capture cleared

``sweep_req[c]`` is high while context ``c`` is RESETTING and both
``slots_idle[c]`` and ``mem_idle[c]`` are high. The cache starts its 64-cycle
sweep on it and pulses ``sweep_done[c]`` at the end. Once RESETTING and idle,
a context stays idle, because new rays are rejected.

For example, a RESET command written while a drain completes in the same
cycle wins: the context goes to RESETTING and DRAINED is not set. A DRAIN
command accepted in the same cycle as an error for its context leaves the
context in ERROR.

Events, errors and counters
^^^^^^^^^^^^^^^^^^^^^^^^^^^

An EVENT write clears the bits written as one, and an event raised in the
same cycle stays set. RSM_MISMATCH is set by ``rsm_drop[c]``, which also
increments RESUME_DROPS. IRQ_STATUS bit ``c`` is the OR of context ``c``'s
event bits, and ``irq`` is the OR of IRQ_STATUS AND IRQ_ENABLE, built from
flops. ``irq`` is also held low by ``port_hold``, because the enables are
cleared only at the first edge in reset and the interrupt must be low from
the first cycle of reset.

``port_hold`` reaches only the gates of PREADY, PSLVERR and ``irq``, so
PSLVERR has a write-access term of its own that takes ``port_hold`` in place
of ``rst_n``. ``rst_n`` itself arrives at the end of the unit's buffer tree to
every flop, which is too late for a path from port to port. The copy is
inverted, because synthesis ties two input ports on the same net into one.

An error report is captured in ERR_INFO and ERR_ADDR when its context is
RUNNING, DRAINING or ERROR and ERR_INFO still reads kind 0, so the first
error since the last reset stays. Reports for a context in RESETTING or
DISABLED belong to discarded transactions and are ignored. The capture is
cleared when the context leaves RESETTING, like the counters, and by a global
reset. RESUME_DROPS is cleared only by a global reset.

The eight counters of a context add the increments of their inputs in the
cycle (``cnt_rays_done``, ``cnt_box``, ``cnt_leaf``, ``cnt_miss``,
``cnt_spill`` and ``cnt_fill`` one bit each, ``cnt_esc`` up to 3 and
``cnt_anyhit`` up to 4), and wrap at 2^32. A counter read in the cycle of an
update returns the old value. An increment in the cycle the context leaves
RESETTING is lost, because the clear wins.

The increments that come from the block's own ports are formed by
``jrt_counters``, a combinational unit next to the register block in
``jrt_top``. ``cnt_miss`` and ``cnt_fill`` come from the AR handshake, split
by ARID (MSHR reads below 32, stack fills from 32), and ``cnt_spill`` from the
AW handshake, each for the context on AxUSER. ``cnt_anyhit`` counts the beat-0
handshakes of ANYHIT results on the four result ports by the context field of
the result. ``cnt_esc`` adds the setup scheduler's escalated picks to the
escalations reported by box and leaf issue.

The ready inputs of these ports arrive 1.2 ns into the cycle, so the
increments and the counter adders are built for a short path. Each port's
context field is decoded once into one match bit per context, and a
context's ANYHIT increment is the popcount of its four match bits. In the
counter, only the low three bits add the increment, and their carry selects
either the upper 29 bits or their increment, which is formed from the register
alone. For example, a count of 7 with an increment of 4 gives 3 in the low
bits with a carry, so the upper bits step from 0 to 1 and the count reads 11.
ABC does not keep this split, because it is given no input arrival times,
and maps the carry into a chain of about fourteen AND gates. In ``make synth
UNIT=jrt_regs`` the counter event inputs still reach the counters with
0.94 ns to spare. The two
occupancy registers read the cache's held-MSHR counts (``m_ctx_held``) and
the AXI master's outstanding counts (``m_ctx_outstanding``) directly, so a
read returns the count at the start of its access cycle.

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
     - ``!rst_n``, holds ``s_apb_pready``, ``s_apb_pslverr`` and ``irq`` low
   * - ``s_apb_*``, ``irq``
     - in/out
     - as specified
     - APB slave and interrupt
   * - ``held_count``
     - in
     - 144
     - Slots held by context ``c`` at ``9c+8:9c``, from ``jrt_intake``
       (IN_FLIGHT)
   * - ``free_slots``, ``free_mshrs``
     - in
     - 9, 6
     - FREE_SLOTS from ``jrt_intake`` and FREE_MSHRS from the cache
   * - ``slots_idle``
     - in
     - 16
     - From ``jrt_intake``: no slot held and none can be admitted
   * - ``mem_idle``
     - in
     - 16
     - Context ``c`` holds no MSHR and has no AXI transaction outstanding
   * - ``sweep_done``
     - in
     - 16
     - One-cycle pulse at the end of context ``c``'s cache sweep
   * - ``err_valid``, ``err_ctx``, ``err_kind``, ``err_write``, ``err_addr``
     - in
     - 1, 4, 2, 1, 48
     - AXI error report, at most one per cycle. Kind 1 SLVERR, 2 DECERR
   * - ``rsm_drop``
     - in
     - 16
     - Pulse per dropped resume, by the context named in the resume
   * - ``cnt_rays_done``, ``cnt_box``, ``cnt_leaf``
     - in
     - 16 each
     - Counter increments, one bit per context
   * - ``cnt_esc``
     - in
     - 32
     - Escalations of the cycle for context ``c`` at ``2c+1:2c``, 0 to 3
   * - ``cnt_miss``, ``cnt_spill``, ``cnt_fill``
     - in
     - 16 each
     - Cache line reads, spill writes and stack fills sent, one bit per
       context
   * - ``cnt_anyhit``
     - in
     - 48
     - ANYHIT records sent in the cycle for context ``c`` at ``3c+2:3c``, 0
       to 4
   * - ``mshrs_held``, ``axi_outstanding``
     - in
     - 96 each
     - MSHRS_HELD and AXI_OUTSTANDING of context ``c`` at ``6c+5:6c``
   * - ``ctx_state``, ``ctx_weight``
     - out
     - 48, 64
     - State (``3c+2:3c``) and weight (``4c+3:4c``)
   * - ``ctx_min``, ``ctx_max``
     - out
     - 144 each
     - Slot quotas, ``9c+8:9c``
   * - ``ctx_waymask``, ``ctx_cap``
     - out
     - 128, 96
     - Way mask (``8c+7:8c``) and AXI cap (``6c+5:6c``)
   * - ``ctx_root``, ``ctx_spill``
     - out
     - 768 each
     - Root pointer and spill base as 48-bit addresses at ``48c+47:48c``,
       low bits zero
   * - ``sweep_req``
     - out
     - 16
     - Start the cache sweep of context ``c``
   * - ``esc_age_setup``, ``esc_age_box``, ``esc_age_leaf``
     - out
     - 10 each
     - ESC_AGE_SETUP, ESC_AGE_BOX and ESC_AGE_LEAF, one per scheduler

``jrt_ctx_table`` takes the accepted write as ``wr_valid``, ``wr_ctx``,
``wr_offset`` and ``wr_data`` and returns events, error capture, resume drops
and counters as flat vectors for the read multiplexer.

In a synthesis of ``jrt_regs`` alone at the ASAP7 slow corner (``make synth
UNIT=jrt_regs``, before placement), all paths meet 3.0 ns. The tightest is
the IN_FLIGHT input through the read multiplexer to ``s_apb_prdata``, with
about 0.1 ns to spare between the 40% input and output delays, and the
longest register path (decode to a context register) takes about 1.1 ns.
The paths from ``port_hold`` to PREADY, PSLVERR and ``irq`` have about 0.5 ns
to spare.

``jrt_regs_chk`` asserts that PREADY is low in reset, that ``port_hold`` is
``!rst_n``, that PSLVERR comes only with a write access, that the
access-phase address equals the captured one, that MIN_SUM and CAP_SUM equal
the sums of the context fields and stay within 256 and 32, and that every
context's quotas, weight and way mask are legal.

Verification
^^^^^^^^^^^^

``make test-regs`` first runs ``scripts/gen_regs.py --check`` and then checks
the unit against a register model written from the specification. Every
address comes from ``sw/include/jrt_regs.h``, so the header is checked
against the RTL. Every APB read is compared with the model,
PSLVERR is compared on every write, and the configuration outputs, ``irq``
and ``sweep_req`` are compared in every cycle, so a refused write that changed
anything is caught in the next cycle. ``irq`` is also checked low in every
cycle of reset. The run takes about a second after a
build of about twenty seconds.

.. list-table::
   :header-rows: 1

   * - Check
     - Result (seed 1)
   * - An access in the cycle after reset is released, with the setup phase
       in the released cycle and with it in reset
     - Pass
   * - Reset value of every mapped register, unmapped and unaligned reads and
       writes
     - Pass
   * - Writes to every read-only register and counter, each escalation age
       and WEIGHT zero, empty way mask, maximum 257, minimum above maximum, minimum sum
       257 and cap sum 33, each next to an accepted boundary value, followed
       by a read-back of the whole map
     - Pass
   * - ROOT and SPILL writes in DISABLED, changed and unchanged writes while
       RUNNING
     - Pass
   * - Commands 0 to 4, 0x101, 0x80000002 and 0xFFFFFFFF in each of the five
       states
     - Pass
   * - Drain held by busy slots, reset held by slots, memory and sweep, first
       error captured, errors ignored while resetting, counters cleared
     - Pass
   * - EVENT clear with a new event in the same cycle, IRQ_STATUS and
       ``irq`` against IRQ_ENABLE, a counter read in its update cycle, and
       four ANYHIT records and a cache miss in the cycle of a read
     - Pass
   * - ANYHITS read in its update cycle and in the cycle right after an
       update, a carry out of the low three bits, and increments of three
       counters in the cycle the context leaves RESETTING, which are lost
     - Pass
   * - 20,000 random accesses with random events, counter pulses of all
       eight counters and occupancy inputs, a
       global reset every 3,000 accesses and an ENABLE in the first cycle
       after it
     - Pass
