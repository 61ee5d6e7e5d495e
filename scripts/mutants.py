#!/usr/bin/env python3
"""Draw and run the deliberate one-line RTL faults listed in dv/mutants.tsv."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile

# Each unit's share of the 30 mutants, its files and the test that must catch them
UNITS = {
    "fp": (2, [r"jrt_fp_\w+\.v"], "test-fp"),
    "div": (3, [r"jrt_lzc\.v", r"jrt_div_\w+\.v"], "test-div"),
    "box": (3, [r"jrt_box_(pipe|axis|slab|child|sort|delay)\.v"], "test-box"),
    "tri": (2, [r"jrt_tri_\w+\.v"], "test-tri"),
    "commit": (2, [r"jrt_hit_\w+\.v"], "test-commit"),
    "intake": (2, [r"jrt_intake\w*\.v"], "test-intake"),
    "regs": (2, [r"jrt_regs\w*\.v", r"jrt_ctx_table\w*\.v"], "test-regs"),
    "result": (2, [r"jrt_result\w*\.v"], "test-result"),
    "sched": (3, [r"jrt_sched\w*\.v", r"jrt_ready_lists\w*\.v"], "test-sched"),
    "stack": (2, [r"jrt_stack\w*\.v"], "test-stack"),
    "ray_buffer": (1, [r"jrt_ray_buffer\w*\.v"], "test-top"),
    "setup": (1, [r"jrt_setup(_axes|_pick)?\.v"], "test-setup"),
    "cache": (3, [r"jrt_node_cache\w*\.v", r"jrt_mshr\w*\.v"], "test-cache"),
    "axi": (1, [r"jrt_axi_\w+\.v"], "test-cache"),
    "inst": (1, [r"jrt_inst_xform\.v"], "test-inst"),
}

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("gt-to-ge", r"(?<![-=<>])>(?![>=])", ">="),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-gt", r"(?<=\s)<(?![<=])", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor-to-xnor", r"(?<=\s)\^(?=\s)", "~^"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|deficit|head|tail|free|busy|grant|pick|"
    r"empty|full|sel|enable|_en\b|pending|owner|credit|age|seq|escal|issue")
SKIP_LINE = re.compile(
    r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|`|module|endmodule|"
    r"function|endfunction|integer|genvar|\)|\.|/\*|\*)")

HEADER = (
    "# Deliberate test bugs: each row is a one-line RTL fault that is applied to a copy\n"
    "# of the design, never to the product, and must be caught by the named test.\n"
    "# Rows are drawn by scripts/mutants.py draw (shuf over each unit's logic lines)\n"
    "# and only ever added. A waiver gives its reason in the last column.\n"
    "id\tunit\tkind\tfile\tline\toperator\told\tnew\ttest\twaiver\n")


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            while len(fields) < 10:
                fields.append("")
            rows.append(dict(zip(
                ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test",
                 "waiver"], fields)))
    return rows


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row[key] for key in [
                "id", "unit", "kind", "file", "line", "operator", "old", "new", "test",
                "waiver"]) + "\n")


def unit_files(unit):
    patterns = [re.compile(p + "$") for p in UNITS[unit][1]]
    return sorted(os.path.join("rtl", name) for name in os.listdir("rtl")
                  if any(p.match(name) for p in patterns))


def candidates(unit):
    found = []
    for path in unit_files(unit):
        with open(path) as handle:
            lines = handle.read().split("\n")
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            if SKIP_LINE.match(code) or not code.strip():
                continue
            if not re.search(r"(<=|=|\bif\b|\?)", code):
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    found.append((path, number, kind))
                    break
    return found


def shuf(items, seed):
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((seed * 4096).encode())
        name = source.name
    try:
        text = "\n".join(items) + "\n"
        out = subprocess.run(["shuf", "--random-source=" + name], input=text,
                             capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(name)
    return [line for line in out.split("\n") if line]


def mutate(text, operator_index):
    code, sep, comment = text.partition("//")
    name, pattern, replacement = OPERATORS[operator_index]
    new_code, count = re.subn(pattern, replacement, code, count=1)
    if count == 0:
        return None
    return new_code + sep + comment


def draw(table, units):
    rows = read_table(table)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    unit_names = list(UNITS)
    for unit in units:
        if unit not in UNITS:
            sys.exit(f"mutants: unknown unit {unit}")
        share = UNITS[unit][0]
        extra_control = 1 if (share % 2 and unit_names.index(unit) % 2 == 0) else 0
        want = {"control": share // 2 + extra_control}
        want["data"] = share - want["control"]
        # A unit is topped up to its share; rows already drawn count and keep their lines
        used = set()
        for row in rows:
            if row["unit"] == unit:
                want[row["kind"]] = max(0, want[row["kind"]] - 1)
                used.add(f"{row['file']}:{row['line']}")
        if not any(want.values()):
            print(f"mutants: {unit} already has its share")
            continue
        pool = [(p, n, k) for p, n, k in candidates(unit) if f"{p}:{n}" not in used]
        if not pool:
            sys.exit(f"mutants: no candidate lines for {unit}")
        keyed = {f"{p}:{n}:{k}": (p, n, k) for p, n, k in pool}
        order = shuf(sorted(keyed), "jrt-mutants-" + unit)
        for key in order:
            path, number, kind = keyed[key]
            if want.get(kind, 0) == 0:
                continue
            with open(path) as handle:
                old = handle.read().split("\n")[number - 1]
            applicable = [i for i in range(len(OPERATORS)) if mutate(old, i) is not None]
            pick = int(shuf([str(i) for i in applicable], key)[0])
            new = mutate(old, pick)
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
                         "line": str(number), "operator": OPERATORS[pick][0],
                         "old": old.strip(), "new": new.strip(), "test": UNITS[unit][2],
                         "waiver": ""})
            next_id += 1
            want[kind] -= 1
            if not any(want.values()):
                break
        if any(want.values()):
            print(f"mutants: {unit} is short of {want} candidate lines")
    write_table(table, rows)


def locate(lines, row):
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def prepare(row, build):
    """Copy the repository and apply the row's fault; None if its line is gone."""
    work = os.path.abspath(os.path.join(build, row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    source = os.path.join(work, "src")
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], capture_output=True,
                           text=True, check=True).stdout.split("\n")
    for name in files:
        if not name or not os.path.isfile(name):
            continue
        target = os.path.join(source, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(name, target)
    path = os.path.join(source, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return work


def prove_one(row, build, proof):
    """Equivalence of a mutant with the design, by the row's eqy or Yosys script."""
    work = prepare(row, build)
    if work is None:
        return row, "line-gone", ""
    # The script names the mutant's copy as @MUTANT@ and runs from the repository root
    with open(proof) as handle:
        text = handle.read().replace("@MUTANT@", os.path.join(work, "src"))
    script = os.path.join(work, os.path.basename(proof))
    with open(script, "w") as handle:
        handle.write(text)
    if proof.endswith(".ys"):
        log = os.path.join(work, "proof.log")
        proc = subprocess.run(["yosys", "-q", "-l", log, "-s", script], capture_output=True,
                              text=True)
        with open(log) as handle:
            output = handle.read()
        proved = proc.returncode == 0 and "Equivalence successfully proven!" in output
    else:
        proc = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "eqy"), script],
                              capture_output=True, text=True)
        output = proc.stdout
        proved = proc.returncode == 0 and "Successfully proved designs equivalent" in output
    if proved:
        return row, "proved", ""
    return row, "not-proved", (output + proc.stderr)[-400:]


def run_one(row, build):
    work = prepare(row, build)
    if work is None:
        return row, "line-gone", ""
    source = os.path.join(work, "src")
    env = dict(os.environ, BUILD=os.path.join(work, "build"))
    try:
        proc = subprocess.run(["make", "--no-print-directory", "-C", source, row["test"],
                               "BUILD=" + os.path.join(work, "build"), "SIM_OPT=-O0"],
                              capture_output=True, text=True, timeout=900, env=env)
        output = proc.stdout + proc.stderr
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    with open(os.path.join(work, "log.txt"), "w") as handle:
        handle.write(output)
    summary = re.findall(r"^\S+: (\d+) passed, (\d+) failed", output, re.M)
    if any(int(failed) > 0 for _, failed in summary) or "Assertion failed" in output \
            or "WATCHDOG" in output:
        return row, "killed", ""
    if proc.returncode != 0 and not summary:
        return row, "no-build", output[-400:]
    return row, "survived", ""


def run(table, build, jobs, only=()):
    rows = read_table(table)
    if not rows:
        print("mutants: the table is empty")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(build, exist_ok=True)
    selected = [row for row in rows if not only or row["id"] in only]
    active = [row for row in selected if not row["waiver"]]
    proofs = {}
    for row in selected:
        for suffix in (".eqy", ".ys"):
            if row["waiver"] and os.path.exists(f"dv/mutants/{row['id']}{suffix}"):
                proofs[row["id"]] = f"dv/mutants/{row['id']}{suffix}"
    results = []
    # A waiver backed by an eqy script is a proof, so it runs like a test
    for row in selected:
        if row["id"] in proofs:
            row, status, detail = prove_one(row, build, proofs[row["id"]])
            print(f"{row['id']} {row['unit']:<10} {row['file']}:{row['line']} "
                  f"{row['operator']:<16} {status}", flush=True)
            if detail:
                print(detail)
            results.append("killed" if status == "proved" else status)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for row, status, detail in pool.map(lambda r: run_one(r, build), active):
            print(f"{row['id']} {row['unit']:<10} {row['file']}:{row['line']} "
                  f"{row['operator']:<16} {status}", flush=True)
            if detail:
                print(detail)
            results.append(status)
    for row in selected:
        if row["waiver"] and row["id"] not in proofs:
            print(f"{row['id']} {row['unit']:<10} waived: {row['waiver']}")
    killed = results.count("killed")
    print(f"mutants: {killed} passed, {len(results) - killed} failed")
    return 0 if killed == len(results) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--units", default="")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ids", default="", help="run only these rows")
    args = parser.parse_args()
    if args.action == "draw":
        draw(args.table, args.units.split())
        return 0
    return run(args.table, args.build, max(1, args.jobs // 2), args.ids.split())


if __name__ == "__main__":
    sys.exit(main())
