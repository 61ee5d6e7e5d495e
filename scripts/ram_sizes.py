#!/usr/bin/env python3
"""Write dv/mutants/jrt_ram_1r1w_sizes.v from the RAM sizes that jrt_top builds."""

import argparse
import json
import os
import subprocess
import sys
import tempfile

PARAMETERS = ("DEPTH", "WIDTH", "ADDR_W", "MACRO_SHAPE")


def instance_sizes(module_name):
    """Elaborate jrt_top with the RAM wrappers as black boxes and read their parameters."""
    with tempfile.TemporaryDirectory() as folder:
        netlist = os.path.join(folder, "top.json")
        script = (f"read_slang -f rtl/jrt_top.f --top jrt_top --blackboxed-module jrt_ram_1r1w "
                  f"--blackboxed-module jrt_ram_sp\nwrite_json {netlist}\n")
        subprocess.run(["yosys", "-q", "-p", script], check=True)
        with open(netlist) as handle:
            design = json.load(handle)
    sizes = {}
    for module in design["modules"].values():
        for cell in module.get("cells", {}).values():
            if cell["type"] != module_name:
                continue
            values = {key: int(value, 2) for key, value in cell["parameters"].items()
                      if key in PARAMETERS}
            key = tuple(values.get(name, 0) for name in PARAMETERS)
            sizes[key] = sizes.get(key, 0) + 1
    return sizes


def wrapper(sizes):
    total = sum(width for _, width, _, _ in sizes)
    address = max(address_w for _, _, address_w, _ in sizes)
    data = max(width for _, width, _, _ in sizes)
    text = ["// Written by scripts/ram_sizes.py from the instances of jrt_top. jrt_ram_1r1w",
            "// at every size the design builds, side by side on shared inputs, for the",
            "// equivalence proof of mutant M92",
            "module jrt_ram_1r1w_sizes (",
            "    input clk,",
            "    input s_we,",
            f"    input [{address - 1}:0] s_waddr,",
            f"    input [{data - 1}:0] s_wdata,",
            "    input s_re,",
            f"    input [{address - 1}:0] s_raddr,",
            f"    output [{total - 1}:0] m_rdata",
            ");",
            ""]
    low = 0
    for depth, width, address_w, shape in sizes:
        text += [
            "  jrt_ram_1r1w #(",
            f"      .DEPTH      ({depth}),",
            f"      .WIDTH      ({width}),",
            f"      .ADDR_W     ({address_w}),",
            f"      .MACRO_SHAPE({shape})",
            f"  ) u_ram_{depth}x{width} (",
            "      .clk    (clk),",
            "      .s_we   (s_we),",
            f"      .s_waddr(s_waddr[{address_w - 1}:0]),",
            f"      .s_wdata(s_wdata[{width - 1}:0]),",
            "      .s_re   (s_re),",
            f"      .s_raddr(s_raddr[{address_w - 1}:0]),",
            f"      .m_rdata(m_rdata[{low + width - 1}:{low}])",
            "  );",
            ""]
        low += width
    text.append("endmodule")
    return "\n".join(text) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/mutants/jrt_ram_1r1w_sizes.v")
    args = parser.parse_args()

    sizes = instance_sizes("jrt_ram_1r1w")
    if not sizes:
        sys.exit("ram_sizes: no jrt_ram_1r1w instance found in jrt_top")
    for key, count in sorted(sizes.items()):
        print("jrt_ram_1r1w " + " ".join(f"{name}={value}" for name, value in zip(PARAMETERS, key))
              + f" ({count} instances)")

    # M94 and M95 are proved at the one size of jrt_ram_sp, so another size is an error
    single_port = instance_sizes("jrt_ram_sp")
    if set(key[:3] for key in single_port) != {(256, 256, 8)}:
        sys.exit(f"ram_sizes: jrt_ram_sp is built at {sorted(single_port)}, "
                 "and the proofs of M94 and M95 cover only 256 words of 256 bits")

    with open(args.out, "w") as handle:
        handle.write(wrapper(sorted(sizes)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
