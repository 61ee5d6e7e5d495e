#!/usr/bin/env python3
"""Check the RAM macros of every array in the storage table of doc/architecture.rst, and the
read timing of the macro simulation models."""

import argparse
import collections
import json
import os
import re
import subprocess
import sys

MACROS = ["fakeram7_256x256", "fakeram_256x64", "fakeregfile_32x46", "fakeregfile_64x64",
          "fakeregfile_128x64"]

# Array, RAM wrapper instances below jrt_top, macro and macros per instance, as the
# storage table gives them. A macro of None means flops.
STORAGE = [
    ("REQ", ["u_ray_buffer.u_req"], "fakeram7_256x256", 1),
    ("WBOX, OBOX", ["u_ray_buffer.u_wbox", "u_ray_buffer.u_obox"], "fakeregfile_128x64", 8),
    ("WTRI, OTRI", ["u_ray_buffer.u_wtri", "u_ray_buffer.u_otri"], "fakeregfile_128x64", 8),
    ("HIT", ["u_ray_buffer.u_hit", "u_ray_buffer.u_hit_finish"], "fakeregfile_128x64", 8),
    ("CAND", ["u_ray_buffer.u_cand"], "fakeram7_256x256", 1),
    ("CAND job copy", ["u_ray_buffer.u_cand_job"], "fakeregfile_128x64", 8),
    ("Leaf tmin", ["u_leaf_ctrl.u_tmin"], "fakeregfile_128x64", 2),
    ("Leaf reissue queue", ["u_leaf_ctrl.u_leaf_pick.u_reissue_ram"], "fakeregfile_128x64", 2),
    ("Stack ring", [f"u_stack.g_bank[{bank}].u_bank" for bank in range(8)],
     "fakeregfile_128x64", 2),
    ("Spill staging", ["u_stack.u_spill.u_stage"], "fakeregfile_64x64", 8),
    ("Cache data", ["u_cache.u_box_data", "u_cache.u_leaf_data"], "fakeregfile_128x64", 32),
    ("Cache tags", [f"u_cache.u_{port}_port.g_tag[{way}].u_tag" for port in ("box", "leaf")
                    for way in range(8)], "fakeregfile_64x64", 1),
    ("Miss-wait lines", ["u_cache.u_lists.u_box_line", "u_cache.u_lists.u_leaf_line"],
     "fakeregfile_128x64", 2),
    ("Read first beats", ["u_axi.u_first_beat"], "fakeregfile_64x64", 4),
    ("Result records", ["u_result.u_records"], "fakeregfile_128x64", 16),
]


def elaborate(build):
    """Macro cells of every RAM wrapper instance, by instance path."""
    os.makedirs(build, exist_ok=True)
    netlist = os.path.join(build, "rams.json")
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in MACROS)
    script = (f"read_slang -f rtl/jrt_top.f --top jrt_top --keep-hierarchy {blackboxes}; "
              "hierarchy -top jrt_top; "
              "select jrt_ram_1r1w$* jrt_ram_sp$*; "
              f"write_json -selected {netlist}")
    subprocess.run(["yosys", "-q", "-l", os.path.join(build, "yosys.log"), "-p", script],
                   check=True)
    with open(netlist) as handle:
        modules = json.load(handle)["modules"]
    found = {}
    for name, module in modules.items():
        path = name.split("$jrt_top.", 1)[1]
        found[path] = collections.Counter(cell["type"] for cell in module["cells"].values()
                                          if cell["type"] in MACROS)
    return found


# Model testbench, run in both simulators. Verilator sees the inverse of the last
# word read in a clock without a read, and Icarus sees every bit unknown.
MODEL_TB = ["dv/unit/macros/tb_macros.v", "dv/unit/macros/tb_macros_regfile.v",
            "dv/unit/macros/tb_macros_ram.v"] + [f"rtl/{name}.v" for name in MACROS]
MODEL_SEED = 1


def run_models(build):
    """Failures of the model testbench in each simulator, with the lines to show."""
    verilator_dir = os.path.join(build, "verilator")
    icarus_image = os.path.join(build, "tb_macros.vvp")
    runs = [
        ("verilator",
         ["verilator", "--binary", "--timing", "-j", "2", "-Irtl", "--top-module", "tb_macros",
          "-Mdir", verilator_dir, "-o", "Vtb_macros"] + MODEL_TB,
         [os.path.join(verilator_dir, "Vtb_macros"), f"+seed={MODEL_SEED}"]),
        ("icarus",
         ["iverilog", "-g2012", "-Irtl", "-s", "tb_macros", "-o", icarus_image] + MODEL_TB,
         ["vvp", "-n", icarus_image, f"+seed={MODEL_SEED}"]),
    ]
    results = []
    for simulator, build_command, run_command in runs:
        try:
            subprocess.run(build_command, check=True, capture_output=True, text=True)
            out = subprocess.run(run_command, capture_output=True, text=True, timeout=300)
        except (OSError, subprocess.SubprocessError) as error:
            results.append((simulator, 1, [f"FAIL macro models in {simulator}: {error}"]))
            continue
        lines = [line for line in out.stdout.splitlines()
                 if line.startswith("FAIL") or line.startswith("model ")]
        summary = re.search(r"^macro models: (\d+) passed, (\d+) failed$", out.stdout, re.M)
        if out.returncode != 0 or not summary:
            lines.append(f"FAIL macro models in {simulator}: no summary (exit code {out.returncode})")
            results.append((simulator, 1, lines))
            continue
        results.append((simulator, int(summary.group(2)), lines))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/macros")
    args = parser.parse_args()

    found = elaborate(args.build)
    if not found:
        print("FAIL no RAM wrapper instance found in jrt_top")
        print("macros: 0 passed, 1 failed")
        return 1

    passed = failed = 0
    listed = set()
    for array, paths, macro, per_instance in STORAGE:
        want = collections.Counter({macro: per_instance} if macro else {})
        for path in paths:
            listed.add(path)
            got = found.get(path)
            if got == want:
                passed += 1
                continue
            failed += 1
            shown = dict(got) if got is not None else "no such instance"
            print(f"FAIL {array} ({path}): expected {dict(want) or 'flops'}, got {shown or 'flops'}")

    # A wrapper the table leaves out is a miss of the table
    for path in sorted(set(found) - listed):
        failed += 1
        print(f"FAIL not in the storage table: {path} {dict(found[path]) or 'flops'}")

    # Read timing of the models, apart from any reader
    os.makedirs(args.build, exist_ok=True)
    for simulator, model_failures, lines in run_models(args.build):
        for line in lines:
            print(f"{simulator}: {line}")
        if model_failures:
            failed += 1
        else:
            passed += 1
    print(f"macros: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
