.. Written by scripts/gen_regs.py from its register table. Do not edit.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4A525430
     - Block identifier
   * - 0x004
     - ESC_AGE_SETUP
     - RW
     - 256
     - Escalation age of the setup scheduler in cycles, bits 9:0. A write of zero is refused
   * - 0x008
     - IRQ_STATUS
     - RO
     - 0
     - Bit c: context c has an event
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - Bit c enables context c's interrupt
   * - 0x010
     - MIN_SUM
     - RO
     - 0
     - Sum of the minimum slot quotas
   * - 0x014
     - CAP_SUM
     - RO
     - 32
     - Sum of the AXI caps
   * - 0x018
     - FREE_SLOTS
     - RO
     - 256
     - Free ray slots
   * - 0x01C
     - FREE_MSHRS
     - RO
     - 32
     - Free MSHRs
   * - 0x020
     - ESC_AGE_BOX
     - RW
     - 271
     - Escalation age of the box scheduler in cycles, bits 9:0. A write of zero is refused
   * - 0x024
     - ESC_AGE_LEAF
     - RW
     - 280
     - Escalation age of the leaf scheduler in cycles, bits 9:0. A write of zero is refused

Context ``c``'s registers sit at ``0x100 + 0x40 * c``.

.. list-table:: Context registers (offsets)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - CMD
     - WO
     - \-
     - 1 ENABLE, 2 DRAIN, 3 RESET. Reads as zero
   * - 0x04
     - STATE
     - RO
     - 0
     - Bits 2:0: state code
   * - 0x08
     - EVENT
     - W1C
     - 0
     - Bit 0 ERROR, bit 1 DRAINED, bit 2 RSM_MISMATCH, bit 3 RESET_DONE
   * - 0x0C
     - ROOT_LO
     - RW
     - 0
     - Root pointer bits 31:6 (bits 5:0 read as zero)
   * - 0x10
     - ROOT_HI
     - RW
     - 0
     - Root pointer bits 47:32 in bits 15:0
   * - 0x14
     - SPILL_LO
     - RW
     - 0
     - Spill base bits 31:11 (bits 10:0 read as zero)
   * - 0x18
     - SPILL_HI
     - RW
     - 0
     - Spill base bits 47:32 in bits 15:0
   * - 0x1C
     - WEIGHT
     - RW
     - 1
     - Bits 3:0, 1 to 15. A write of zero is refused
   * - 0x20
     - SLOTS
     - RW
     - max 256
     - Minimum slots in bits 8:0, maximum slots in bits 24:16
   * - 0x24
     - WAYMASK
     - RW
     - 0xFF
     - Bits 7:0, cache ways the context may allocate in
   * - 0x28
     - AXICAP
     - RW
     - 2
     - Bits 5:0, cap on held MSHRs and on outstanding transactions
   * - 0x2C
     - ERR_INFO
     - RO
     - 0
     - Bits 1:0 kind (0 none, 1 SLVERR, 2 DECERR), bit 2 set for a spill write
   * - 0x30
     - ERR_ADDR_LO
     - RO
     - 0
     - Address of the first error, bits 31:0
   * - 0x34
     - ERR_ADDR_HI
     - RO
     - 0
     - Address bits 47:32 in bits 15:0
   * - 0x38
     - IN_FLIGHT
     - RO
     - 0
     - Slots held by the context
   * - 0x3C
     - RESUME_DROPS
     - RO
     - 0
     - Resumes dropped for the context, wrapping at 2^32

.. list-table:: Context counters
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Increment
   * - ``0x800 + 0x10 * c + 0x0``
     - RAYS_DONE
     - RO
     - 0
     - Final results of admitted rays, counted when the result enters the port's result queue
   * - ``0x800 + 0x10 * c + 0x4``
     - BOX_ISSUES
     - RO
     - 0
     - Box issue slots given to the context, counted in the cycle the lookup is sent to the node cache, whether the node hits or misses
   * - ``0x800 + 0x10 * c + 0x8``
     - LEAF_ISSUES
     - RO
     - 0
     - Leaf issue slots (triangles and instances), counted the same way. A resumed ray's issue sends no lookup and is not counted
   * - ``0x800 + 0x10 * c + 0xC``
     - ESCALATIONS
     - RO
     - 0
     - Issues by age escalation in all three schedulers, counted in the cycle of the pick
   * - ``0x900 + 0x10 * c + 0x0``
     - CACHE_MISSES
     - RO
     - 0
     - Line reads of the node cache (nodes, triangles and instances), counted in the cycle of the AR handshake of a read whose ARID is an MSHR (0 to 31) and whose ARUSER is the context
   * - ``0x900 + 0x10 * c + 0x4``
     - SPILLS
     - RO
     - 0
     - Stack spill writes, counted in the cycle of the AW handshake whose AWUSER is the context
   * - ``0x900 + 0x10 * c + 0x8``
     - FILLS
     - RO
     - 0
     - Stack fill reads, counted in the cycle of the AR handshake of a read whose ARID is a fill tracker (32 to 39) and whose ARUSER is the context
   * - ``0x900 + 0x10 * c + 0xC``
     - ANYHITS
     - RO
     - 0
     - ANYHIT records sent, counted in the cycle of the handshake of beat 0 of a result with status ANYHIT whose context field is the context, on any of the four result ports (up to four in one cycle)

.. list-table:: Context occupancy
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Value
   * - ``0xA00 + 0x10 * c + 0x0``
     - MSHRS_HELD
     - RO
     - 0
     - MSHRs held by the context, from the allocation until the MSHR is freed, bits 5:0
   * - ``0xA00 + 0x10 * c + 0x4``
     - AXI_OUTSTANDING
     - RO
     - 0
     - AXI transactions of the context outstanding (node reads, stack fills and spill writes), bits 5:0. A transaction counts from its address handshake until its last read beat or its write response is taken
