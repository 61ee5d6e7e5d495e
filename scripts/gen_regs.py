#!/usr/bin/env python3
"""Write the register map of Jonkoping-RTU from the one table below.

Generates sw/include/jrt_regs.h, rtl/jrt_regs.vh and doc/regs_tables.rst.
With --check it writes nothing and fails if any of them differs from what the
table gives.
"""

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

ID_VALUE = 0x4A525430
NUM_CTX = 16

# Global registers: address, name, access, reset, description
GLOBAL = [
    (0x000, "ID", "RO", "0x4A525430", "Block identifier"),
    (0x004, "ESC_AGE_SETUP", "RW", "256", "Escalation age of the setup scheduler in cycles, bits 9:0. A write "
     "of zero is refused"),
    (0x008, "IRQ_STATUS", "RO", "0", "Bit c: context c has an event"),
    (0x00C, "IRQ_ENABLE", "RW", "0", "Bit c enables context c's interrupt"),
    (0x010, "MIN_SUM", "RO", "0", "Sum of the minimum slot quotas"),
    (0x014, "CAP_SUM", "RO", "32", "Sum of the AXI caps"),
    (0x018, "FREE_SLOTS", "RO", "256", "Free ray slots"),
    (0x01C, "FREE_MSHRS", "RO", "32", "Free MSHRs"),
    (0x020, "ESC_AGE_BOX", "RW", "271", "Escalation age of the box scheduler in cycles, bits 9:0. A write of "
     "zero is refused"),
    (0x024, "ESC_AGE_LEAF", "RW", "280", "Escalation age of the leaf scheduler in cycles, bits 9:0. A write of "
     "zero is refused"),
]

# Reset values of the escalation ages, also given to the RTL
ESC_AGES = ["ESC_AGE_SETUP", "ESC_AGE_BOX", "ESC_AGE_LEAF"]

# Context registers at CTX_BASE + CTX_STRIDE * c: offset, name, RTL name, access, reset, description
CTX_BASE = 0x100
CTX_STRIDE = 0x40
CONTEXT = [
    (0x00, "CMD", "CMD", "WO", "\\-", "1 ENABLE, 2 DRAIN, 3 RESET. Reads as zero"),
    (0x04, "STATE", "STATE", "RO", "0", "Bits 2:0: state code"),
    (0x08, "EVENT", "EVENT", "W1C", "0", "Bit 0 ERROR, bit 1 DRAINED, bit 2 RSM_MISMATCH, bit 3 RESET_DONE"),
    (0x0C, "ROOT_LO", "ROOT_LO", "RW", "0", "Root pointer bits 31:6 (bits 5:0 read as zero)"),
    (0x10, "ROOT_HI", "ROOT_HI", "RW", "0", "Root pointer bits 47:32 in bits 15:0"),
    (0x14, "SPILL_LO", "SPILL_LO", "RW", "0", "Spill base bits 31:11 (bits 10:0 read as zero)"),
    (0x18, "SPILL_HI", "SPILL_HI", "RW", "0", "Spill base bits 47:32 in bits 15:0"),
    (0x1C, "WEIGHT", "WEIGHT", "RW", "1", "Bits 3:0, 1 to 15. A write of zero is refused"),
    (0x20, "SLOTS", "SLOTS", "RW", "max 256", "Minimum slots in bits 8:0, maximum slots in bits 24:16"),
    (0x24, "WAYMASK", "WAYMASK", "RW", "0xFF", "Bits 7:0, cache ways the context may allocate in"),
    (0x28, "AXICAP", "AXICAP", "RW", "2", "Bits 5:0, cap on held MSHRs and on outstanding transactions"),
    (0x2C, "ERR_INFO", "ERR_INFO", "RO", "0", "Bits 1:0 kind (0 none, 1 SLVERR, 2 DECERR), bit 2 set for a spill write"),
    (0x30, "ERR_ADDR_LO", "ERR_ADDR_LO", "RO", "0", "Address of the first error, bits 31:0"),
    (0x34, "ERR_ADDR_HI", "ERR_ADDR_HI", "RO", "0", "Address bits 47:32 in bits 15:0"),
    (0x38, "IN_FLIGHT", "IN_FLIGHT", "RO", "0", "Slots held by the context"),
    (0x3C, "RESUME_DROPS", "RSM_DROPS", "RO", "0", "Resumes dropped for the context, wrapping at 2^32"),
]

# Context counters. Counter k of context c sits at CNT_BASE[k // 4] + CNT_STRIDE * c + 4 * (k % 4).
CNT_BASE = [0x800, 0x900]
CNT_STRIDE = 0x10
COUNTERS = [
    ("RAYS_DONE", "Final results of admitted rays, counted when the result enters the port's result "
     "queue"),
    ("BOX_ISSUES", "Box issue slots given to the context, counted in the cycle the lookup is sent to "
     "the node cache, whether the node hits or misses"),
    ("LEAF_ISSUES", "Leaf issue slots (triangles and instances), counted the same way. "
                    "A resumed ray's issue sends no lookup and is not counted"),
    ("ESCALATIONS", "Issues by age escalation in all three schedulers, counted in the cycle of the "
     "pick"),
    ("CACHE_MISSES", "Line reads of the node cache (nodes, triangles and instances), counted in the "
     "cycle of the AR handshake of a read whose ARID is an MSHR (0 to 31) and whose ARUSER is the "
     "context"),
    ("SPILLS", "Stack spill writes, counted in the cycle of the AW handshake whose AWUSER is the "
     "context"),
    ("FILLS", "Stack fill reads, counted in the cycle of the AR handshake of a read whose ARID is a "
     "fill tracker (32 to 39) and whose ARUSER is the context"),
    ("ANYHITS", "ANYHIT records sent, counted in the cycle of the handshake of beat 0 of a result with "
     "status ANYHIT whose context field is the context, on any of the four result ports (up to "
     "four in one cycle)"),
]

# Occupancy registers at OCC_BASE + OCC_STRIDE * c: offset, name, description
OCC_BASE = 0xA00
OCC_STRIDE = 0x10
OCCUPANCY = [
    (0x0, "MSHRS_HELD", "MSHRs held by the context, from the allocation until the MSHR is freed, "
     "bits 5:0"),
    (0x4, "AXI_OUTSTANDING", "AXI transactions of the context outstanding (node reads, stack fills "
     "and spill writes), bits 5:0. A transaction counts from its address handshake until its last "
     "read beat or its write response is taken"),
]

HEADER_TAIL = """
/* CMD values */
#define JRT_CMD_ENABLE          1u
#define JRT_CMD_DRAIN           2u
#define JRT_CMD_RESET           3u

/* STATE values */
#define JRT_STATE_DISABLED      0u
#define JRT_STATE_RUNNING       1u
#define JRT_STATE_DRAINING      2u
#define JRT_STATE_RESETTING     3u
#define JRT_STATE_ERROR         4u

/* EVENT bits */
#define JRT_EVENT_ERROR         (1u << 0)
#define JRT_EVENT_DRAINED       (1u << 1)
#define JRT_EVENT_RSM_MISMATCH  (1u << 2)
#define JRT_EVENT_RESET_DONE    (1u << 3)

/* Field helpers */
#define JRT_SLOTS_MIN(v)        ((unsigned)(v) & 0x1FFu)
#define JRT_SLOTS_MAX(v)        (((unsigned)(v) >> 16) & 0x1FFu)
#define JRT_SLOTS(min, max)     ((((unsigned)(max) & 0x1FFu) << 16) | ((unsigned)(min) & 0x1FFu))
#define JRT_ERR_KIND(v)         ((unsigned)(v) & 0x3u)
#define JRT_ERR_IS_WRITE(v)     (((unsigned)(v) >> 2) & 0x1u)
#define JRT_ERR_NONE            0u
#define JRT_ERR_SLVERR          1u
#define JRT_ERR_DECERR          2u

/* Result status codes */
#define JRT_ST_HIT              0u
#define JRT_ST_MISS             1u
#define JRT_ST_ANYHIT           2u
#define JRT_ST_RETRY            3u
#define JRT_ST_REJECTED         4u
#define JRT_ST_INVALID          5u
#define JRT_ST_MEM_ERROR        6u
#define JRT_ST_STACK_OVERFLOW   7u
#define JRT_ST_BVH_ERROR        8u
#define JRT_ST_ABORTED          9u

/* Ray flags */
#define JRT_RAY_FORCE_OPAQUE      (1u << 0)
#define JRT_RAY_FORCE_NON_OPAQUE  (1u << 1)
#define JRT_RAY_TERMINATE         (1u << 2)
#define JRT_RAY_CULL_BACK         (1u << 3)
#define JRT_RAY_CULL_FRONT        (1u << 4)
#define JRT_RAY_CULL_OPAQUE       (1u << 5)
#define JRT_RAY_CULL_NON_OPAQUE   (1u << 6)

/* Instance flags */
#define JRT_INST_FORCE_OPAQUE     (1u << 0)
#define JRT_INST_FORCE_NON_OPAQUE (1u << 1)
#define JRT_INST_NO_CULL          (1u << 2)
#define JRT_INST_FLIP             (1u << 3)

/* Resume decisions */
#define JRT_DECISION_IGNORE       0u
#define JRT_DECISION_ACCEPT       1u
#define JRT_DECISION_ACCEPT_TERM  2u

#endif
"""


def define(name, value, width=24):
    return f"#define {name:<{width}}{value}"


def header():
    lines = ["/* Jonkoping-RTU register map, written by scripts/gen_regs.py from its table. Do not edit. */",
             "#ifndef JRT_REGS_H", "#define JRT_REGS_H", "",
             define("JRT_ID_VALUE", f"0x{ID_VALUE:08X}u"), "", "/* Global registers */"]
    for address, name, _, _, _ in GLOBAL:
        lines.append(define(f"JRT_REG_{name}", f"0x{address:03X}u"))
    lines += ["", "/* Context registers */", define("JRT_NUM_CTX", f"{NUM_CTX}u"),
              define("JRT_CTX_BASE(c)", f"(0x{CTX_BASE:03X}u + 0x{CTX_STRIDE:02X}u * (unsigned)(c))")]
    for offset, name, _, _, _, _ in CONTEXT:
        lines.append(define(f"JRT_CREG_{name}", f"0x{offset:02X}u"))
    lines += [define("JRT_CTX_REG(c, off)", "(JRT_CTX_BASE(c) + (off))"), "",
              "/* Context counters: the offset names the block and the word */",
              define("JRT_CNT_BASE(c)", f"(0x{CNT_BASE[0]:03X}u + 0x{CNT_STRIDE:02X}u * (unsigned)(c))")]
    for k, (name, _) in enumerate(COUNTERS):
        offset = CNT_BASE[k // 4] - CNT_BASE[0] + 4 * (k % 4)
        lines.append(define(f"JRT_CNT_{name}", f"0x{offset:03X}u"))
    lines += [define("JRT_CNT_REG(c, off)", "(JRT_CNT_BASE(c) + (off))"), "", "/* Context occupancy */",
              define("JRT_OCC_BASE(c)", f"(0x{OCC_BASE:03X}u + 0x{OCC_STRIDE:02X}u * (unsigned)(c))")]
    for offset, name, _ in OCCUPANCY:
        lines.append(define(f"JRT_OCC_{name}", f"0x{offset:01X}u"))
    lines.append(define("JRT_OCC_REG(c, off)", "(JRT_OCC_BASE(c) + (off))"))
    return "\n".join(lines) + "\n" + HEADER_TAIL


def vdefine(name, value):
    return f"`define {name:<23} {value}"


def verilog():
    lines = ["// Register map, written by scripts/gen_regs.py from its table. Do not edit.",
             "`ifndef JRT_REGS_VH", "`define JRT_REGS_VH", "", "// Context commands",
             vdefine("JRT_CMD_ENABLE", "32'd1"), vdefine("JRT_CMD_DRAIN", "32'd2"),
             vdefine("JRT_CMD_RESET", "32'd3"), "", "// Global registers"]
    for address, name, _, _, _ in GLOBAL:
        lines.append(vdefine(f"JRT_REG_{name}", f"12'h{address:03x}"))
    lines.append(vdefine("JRT_ID_VALUE", f"32'h{ID_VALUE:08x}"))
    for _, name, _, reset, _ in GLOBAL:
        if name in ESC_AGES:
            lines.append(vdefine(f"JRT_{name}_RESET", f"10'd{reset}"))
    lines += ["", "// Context registers",
              vdefine("JRT_REG_CTX_BASE", f"12'h{CTX_BASE:03x}"),
              vdefine("JRT_REG_CTX_STRIDE", f"12'h{CTX_STRIDE:03x}")]
    for offset, _, rtl_name, _, _, _ in CONTEXT:
        lines.append(vdefine(f"JRT_CREG_{rtl_name}", f"6'h{offset:02x}"))
    lines += ["", "// Context counters, four words per context in each block",
              vdefine("JRT_NUM_CNT", str(len(COUNTERS)))]
    for block, base in enumerate(CNT_BASE):
        lines.append(vdefine(f"JRT_REG_CNT{block}_BASE", f"12'h{base:03x}"))
    lines.append(vdefine("JRT_REG_CNT_STRIDE", f"12'h{CNT_STRIDE:03x}"))
    for k, (name, _) in enumerate(COUNTERS):
        lines.append(vdefine(f"JRT_CNT_{name}", str(k)))
    lines += ["", "// Context occupancy", vdefine("JRT_REG_OCC_BASE", f"12'h{OCC_BASE:03x}"),
              vdefine("JRT_REG_OCC_STRIDE", f"12'h{OCC_STRIDE:03x}")]
    for offset, name, _ in OCCUPANCY:
        lines.append(vdefine(f"JRT_OCC_{name}", f"4'h{offset:x}"))
    lines += ["", "`endif"]
    return "\n".join(lines) + "\n"


def table(title, columns, rows):
    lines = [f".. list-table:: {title}", "   :header-rows: 1", ""]
    for row in [columns] + rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}" for cell in row[1:]]
    return "\n".join(lines) + "\n"


def rst():
    parts = [".. Written by scripts/gen_regs.py from its register table. Do not edit.\n"]
    parts.append(table("Global registers", ["Address", "Name", "Access", "Reset", "Description"],
                       [[f"0x{a:03X}", n, acc, r, d] for a, n, acc, r, d in GLOBAL]))
    parts.append(f"Context ``c``'s registers sit at ``0x{CTX_BASE:03X} + 0x{CTX_STRIDE:02X} * c``.\n")
    parts.append(table("Context registers (offsets)", ["Offset", "Name", "Access", "Reset", "Description"],
                       [[f"0x{o:02X}", n, acc, r, d] for o, n, _, acc, r, d in CONTEXT]))
    rows = []
    for k, (name, text) in enumerate(COUNTERS):
        rows.append([f"``0x{CNT_BASE[k // 4]:03X} + 0x{CNT_STRIDE:02X} * c + 0x{4 * (k % 4):X}``", name, "RO", "0",
                     text])
    parts.append(table("Context counters", ["Address", "Name", "Access", "Reset", "Increment"], rows))
    rows = [[f"``0x{OCC_BASE:03X} + 0x{OCC_STRIDE:02X} * c + 0x{o:X}``", n, "RO", "0", d] for o, n, d in OCCUPANCY]
    parts.append(table("Context occupancy", ["Address", "Name", "Access", "Reset", "Value"], rows))
    return "\n".join(parts)


OUTPUTS = {
    "sw/include/jrt_regs.h": header,
    "rtl/jrt_regs.vh": verilog,
    "doc/regs_tables.rst": rst,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="fail if a generated file is out of date")
    args = parser.parse_args()
    stale = []
    for path, make in OUTPUTS.items():
        text = make()
        full = os.path.join(ROOT, path)
        if args.check:
            try:
                with open(full) as handle:
                    same = handle.read() == text
            except OSError:
                same = False
            if not same:
                stale.append(path)
        else:
            with open(full, "w") as handle:
                handle.write(text)
    if stale:
        print("register map out of date, run scripts/gen_regs.py: " + " ".join(stale))
        return 1
    if args.check:
        print("register map: " + ", ".join(OUTPUTS) + " match scripts/gen_regs.py")
    return 0


if __name__ == "__main__":
    sys.exit(main())
