#!/usr/bin/env python3
"""Draw and run the deliberate one-line RTL faults listed in dv/mutants.tsv."""

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import tempfile
import time

# Every RTL file with logic belongs to one unit and the test that must catch its faults.
# The first pattern that matches a file name decides; the RAM macro models are not ours.
# Files that only the top level reaches get one short top-level test, because the
# whole short suite runs about 20 minutes on the -O0 model.
UNITS = [
    (r"jrt_fp_\w+\.v", "fp", "test-fp"),
    (r"jrt_(lzc|div_\w+|clock_gate)\.v", "div", "test-div"),
    (r"jrt_(box_ctrl|sched_paths)\.v", "box", "top-short-random"),
    (r"jrt_box_\w+\.v", "box", "test-box"),
    (r"jrt_tri_\w+\.v", "tri", "test-tri"),
    (r"jrt_hit_\w+\.v", "commit", "test-commit"),
    (r"jrt_finish_ctrl\.v", "commit", "top-short-random"),
    (r"jrt_(resume_ctrl|slot_queue)\.v", "commit", "top-short-resume"),
    (r"jrt_intake\w*\.v", "intake", "test-intake"),
    (r"jrt_(regs|ctx_table)\.v", "regs", "test-regs"),
    (r"jrt_result\.v", "result", "test-result"),
    (r"jrt_(sched\w*|ready_lists|fifo)\.v", "sched", "test-sched"),
    (r"jrt_(stack|spill|deep_lists)\.v", "stack", "test-stack"),
    (r"jrt_pop_ctrl\.v", "stack", "top-short-random"),
    (r"jrt_(ray_\w+|ram_\w+)\.v", "ray_buffer", "test-raybuf"),
    (r"jrt_setup_ctrl\.v", "setup", "top-short-random"),
    (r"jrt_setup\w*\.v", "setup", "test-setup"),
    (r"jrt_(node_cache\w*|mshr)\.v", "cache", "test-cache"),
    (r"jrt_axi_\w+\.v", "axi", "test-cache"),
    (r"jrt_inst_ctrl\.v", "inst", "top-short-instburst"),
    (r"jrt_inst_xform\.v", "inst", "test-inst"),
    (r"jrt_leaf_\w+\.v", "leaf", "top-short-random"),
    (r"jrt_top\.v", "top", "top-short-random"),
]

# Rows wanted per file, and the wall-clock limit of one test in seconds
PER_FILE = 2
TIME_LIMIT = {"test-top": 3600}
DEFAULT_LIMIT = 1200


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
    ("swap-select", r"\?\s*([\w`']+)\s*:\s*([\w`']+)", r"? \2 : \1"),
    ("reduce-or-to-and", r"(?<=[\s(~!])\|(?=[\w(])", "&"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|deficit|head|tail|free|busy|grant|pick|"
    r"empty|full|sel|enable|_en\b|pending|owner|credit|age|seq|escal|issue")
SKIP_LINE = re.compile(
    r"^\s*(//|input|output|inout|wire|reg|localparam|parameter|`|module|endmodule|"
    r"function|endfunction|integer|genvar|\)|\.|/\*|\*)")
# A net declared with its assignment is logic like any assign
NET_ASSIGN = re.compile(r"^\s*wire\b[^;=]*[^=!<>]=[^=]")

COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "ci", "reason"]

HEADER = (
    "# Deliberate test bugs: each row is a one-line RTL fault that is applied to a copy\n"
    "# of the design, never to the product, and must be caught by the named test.\n"
    "# Rows are drawn by scripts/mutants.py draw (shuf over each file's logic lines)\n"
    "# and only ever added. Rows marked in the ci column form the sample of make\n"
    "# mutants. A reason is given for a row proved equivalent (its proof is in\n"
    "# dv/mutants/) or waived (no proof).\n"
    + "\t".join(COLUMNS) + "\n")

OUTCOMES = ["killed", "proved equivalent", "survived", "waived"]


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    columns = COLUMNS
    with open(path) as handle:
        for line in handle:
            if line.startswith("id\t"):
                columns = line.rstrip("\n").split("\t")
                continue
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            row = dict.fromkeys(COLUMNS, "")
            row.update(zip(columns, fields))
            if "waiver" in row:
                row["reason"] = row.pop("waiver")
            rows.append(row)
    return rows


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row[key] for key in COLUMNS) + "\n")


def unit_of(path):
    name = os.path.basename(path)
    for pattern, unit, test in UNITS:
        if re.match(pattern + "$", name):
            return unit, test
    return None


def candidates(path):
    found = []
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]
        if (SKIP_LINE.match(code) and not NET_ASSIGN.match(code)) or not code.strip():
            continue
        if not re.search(r"(<=|=|\bif\b|\?)", code):
            continue
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            found.append((number, kind))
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

    # Leave a for loop's step alone: a step that runs away never ends elaboration
    head, step = code, ""
    if re.match(r"\s*for\b", code) and code.count(";") >= 2:
        cut = code.rindex(";")
        head, step = code[:cut], code[cut:]
    new_head, count = re.subn(pattern, replacement, head, count=1)
    if count == 0:
        return None
    return new_head + step + sep + comment


def draw_file(path, rows, next_id):
    """Top one file up to PER_FILE rows, half of them in control logic where it has both."""
    owner = unit_of(path)
    if owner is None:
        sys.exit(f"mutants: {path} belongs to no unit")
    unit, test = owner
    mine = [row for row in rows if row["file"] == path]
    missing = PER_FILE - len(mine)
    if missing <= 0:
        return []
    lines_found = candidates(path)
    kinds = {kind for _, kind in lines_found}
    want = {"control": 0, "data": 0}
    for _ in range(missing):
        have = {kind: sum(1 for row in mine if row["kind"] == kind) + want[kind]
                for kind in want}
        kind = min(sorted(kinds), key=lambda k: have[k]) if kinds else "data"
        want[kind] += 1
    used = {(int(row["line"]), row["operator"]) for row in mine}
    with open(path) as handle:
        text = handle.read().split("\n")

    # Fresh lines first; a file with too few lines gets a second operator on one
    added = []
    keyed = {f"{path}:{number}:{kind}": (number, kind) for number, kind in lines_found}
    order = shuf(sorted(keyed), "jrt-mutants-" + os.path.basename(path))
    for fresh in (True, False):
        for key in order:
            number, kind = keyed[key]
            if want[kind] == 0:
                continue
            taken = {op for line, op in used if line == number}
            if fresh and taken:
                continue
            old = text[number - 1]
            applicable = [i for i in range(len(OPERATORS))
                          if OPERATORS[i][0] not in taken and mutate(old, i) is not None]
            if not applicable:
                continue
            pick = int(shuf([str(i) for i in applicable], key)[0])
            row = {"id": f"M{next_id + len(added):02d}", "unit": unit, "kind": kind,
                   "file": path, "line": str(number), "operator": OPERATORS[pick][0],
                   "old": old.strip(), "new": mutate(old, pick).strip(), "test": test,
                   "ci": "", "reason": ""}
            added.append(row)
            used.add((number, OPERATORS[pick][0]))
            want[kind] -= 1
    if any(want.values()):
        print(f"mutants: {path} is short of {want} candidate lines")
    return added


def draw(table, files):
    rows = read_table(table)
    if not files:
        files = sorted(os.path.join("rtl", name) for name in os.listdir("rtl")
                       if unit_of(name) is not None)
    for path in files:
        if not candidates(path):
            continue
        next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
        added = draw_file(path, rows, next_id)
        for row in added:
            print(f"{row['id']} {row['unit']:<10} {row['file']}:{row['line']} "
                  f"{row['operator']}")
        rows.extend(added)
    write_table(table, rows)


def locate(lines, row):
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number - 1
    # The line has moved since the draw; of several equal lines the nearest is taken
    matches = sorted((abs(i + 1 - number), i) for i, text in enumerate(lines)
                     if text.strip() == row["old"])
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        return None
    return matches[0][1]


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


PROOF_SUFFIXES = (".eqy", ".ys", ".sby")


def proofs_of(row):
    """The row's proof files: <id>.<suffix> and any named part, <id>.<part>.<suffix>."""
    folder = "dv/mutants"
    if not os.path.isdir(folder):
        return []
    found = []
    for name in sorted(os.listdir(folder)):
        stem, suffix = os.path.splitext(name)
        if suffix in PROOF_SUFFIXES and (stem == row["id"] or stem.startswith(row["id"] + ".")):
            found.append(os.path.join(folder, name))
    return found


def run_limited(command, limit):
    """Run a proof tool in its own process group, so a time-out stops its solvers too."""
    proc = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
                            start_new_session=True)
    try:
        stdout, stderr = proc.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        raise
    return subprocess.CompletedProcess(command, proc.returncode, stdout, stderr)


def prove_one(row, build):
    """Equivalence of a mutant with the design: every proof file of the row must pass."""
    work = prepare(row, build)
    if work is None:
        return "line gone", ""
    for proof in proofs_of(row):
        status, detail = run_proof(proof, work, TIME_LIMIT.get(row["id"], DEFAULT_LIMIT))
        if status != "proved equivalent":
            return status, os.path.basename(proof) + ": " + detail
    return "proved equivalent", ""


def run_proof(proof, work, limit):
    # The script names the mutant's copy as @MUTANT@ and runs from the repository root.
    # SymbiYosys runs in its own folder, so its script names the root as @ROOT@.
    with open(proof) as handle:
        text = handle.read().replace("@MUTANT@", os.path.join(work, "src"))
    text = text.replace("@ROOT@", os.getcwd())
    name = os.path.basename(proof)
    stem = os.path.splitext(name)[0]
    script = os.path.join(work, name)
    with open(script, "w") as handle:
        handle.write(text)
    try:
        if proof.endswith(".ys"):
            log = os.path.join(work, stem + ".log")
            proc = run_limited(["yosys", "-q", "-l", log, "-s", script], limit)
            output = open(log).read() if os.path.exists(log) else ""
            proved = proc.returncode == 0 and "Equivalence successfully proven!" in output
        elif proof.endswith(".sby"):
            proc = run_limited(["sby", "-f", "-d", os.path.join(work, stem + "-sby"), script],
                               limit)
            output = proc.stdout
            proved = proc.returncode == 0 and "DONE (PASS" in output
        else:
            proc = run_limited(["eqy", "-f", "-d", os.path.join(work, stem + "-eqy"), script],
                               limit)
            output = proc.stdout
            proved = proc.returncode == 0 and "Successfully proved designs equivalent" in output
    except subprocess.TimeoutExpired:
        return "time-out", ""
    if proved:
        return "proved equivalent", ""
    return "not proved", (output + proc.stderr)[-400:]


# A build error is never a kill, and neither is a test that stops before it checks
# anything. A kill needs the test's own word: a failed check or count, an
# assertion, the cycle watchdog or a simulator error.
BUILD_ERROR = re.compile(r"%Error: Exiting due to|^\S+\.(cpp|h|c):\d+:\d+: error:", re.M)
NO_TEST = re.compile(r"Traceback|No module named|not available|no vectors|command not found")
KILL = re.compile(r"^\S+: \d+ passed, [1-9]\d* failed|\bFAIL\b|Assertion failed|WATCHDOG|"
                  r"^%(Error|Fatal): \S+:\d+:", re.M)
FIRST_ASSERTION = re.compile(r"Assertion failed in (\S+?):?\s")


def test_one(row, build):
    work = prepare(row, build)
    if work is None:
        return "line gone", ""
    source = os.path.join(work, "src")
    env = dict(os.environ, BUILD=os.path.join(work, "build"))
    env.pop("MAKEFLAGS", None)
    # The test runs in its own process group, so a time-out stops the simulator too
    proc = subprocess.Popen(["make", "--no-print-directory", "-C", source, row["test"],
                             "BUILD=" + os.path.join(work, "build"), "SIM_OPT=-O0"],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            env=env, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=TIME_LIMIT.get(row["test"], DEFAULT_LIMIT))
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "time-out", ""
    with open(os.path.join(work, "log.txt"), "w") as handle:
        handle.write(output)
    if BUILD_ERROR.search(output):
        return "no build", output[-400:]
    if NO_TEST.search(output):
        return "no test", output[-400:]
    # A row that names a check is killed only when that assertion is the first to fail
    if row.get("check"):
        first = FIRST_ASSERTION.search(output)
        if first and first.group(1).split(".")[-1] == row["check"]:
            return "killed", ""
        stopper = first.group(1) if first else "no assertion"
        return "not stopped by " + row["check"], "first failure: " + stopper
    if KILL.search(output):
        return "killed", ""
    if proc.returncode != 0:
        return "stopped", output[-400:]
    return "survived", ""


def judge(row, build):
    started = time.time()
    if proofs_of(row):
        status, detail = prove_one(row, build)
    elif row["reason"]:
        status, detail = "waived", ""
    else:
        status, detail = test_one(row, build)
    return row, status, detail, time.time() - started


def run(table, build, jobs, only=(), sample=False):
    rows = read_table(table)
    if not rows:
        print("mutants: the table is empty")
        return 1
    os.makedirs(build, exist_ok=True)
    selected = [row for row in rows if (not only or row["id"] in only)
                and (not sample or row["ci"] == "yes")]

    # Proofs first, one at a time, because the stack proof needs 2.5 GB
    ordered = [row for row in selected if proofs_of(row)]
    ordered += [row for row in selected if not proofs_of(row)]
    results = {}
    report = open(os.path.join(build, "results.tsv"), "w")
    report.write("id\tunit\tfile\tline\toperator\ttest\toutcome\tseconds\n")

    def show(row, status, detail, seconds):
        results[row["id"]] = status
        print(f"{row['id']} {row['unit']:<10} {row['file']}:{row['line']} "
              f"{row['operator']:<16} {row['test']:<12} {status} ({seconds:.0f} s)", flush=True)
        if status == "waived":
            print(f"    {row['reason']}")
        if detail:
            print(detail)
        report.write(f"{row['id']}\t{row['unit']}\t{row['file']}\t{row['line']}\t"
                     f"{row['operator']}\t{row['test']}\t{status}\t{seconds:.0f}\n")
        report.flush()

    proofs = [row for row in ordered if proofs_of(row)]
    for row in proofs:
        show(*judge(row, build))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        for outcome in pool.map(lambda r: judge(r, build), ordered[len(proofs):]):
            show(*outcome)
    report.close()

    counts = {name: list(results.values()).count(name) for name in OUTCOMES}
    errors = len(results) - sum(counts.values())
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print("mutants: " + ", ".join(f"{counts[name]} {name}" for name in OUTCOMES)
          + f", {errors} not decided, of {len(results)} rows "
          f"({usage.ru_utime + usage.ru_stime:.0f} CPU seconds)")
    ok = counts["survived"] == 0 and errors == 0 and counts["waived"] <= 2
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--files", default="", help="draw only for these RTL files")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--sample", action="store_true", help="run only the CI sample")
    args = parser.parse_args()
    if args.action == "draw":
        draw(args.table, args.files.split())
        return 0
    return run(args.table, args.build, max(1, args.jobs // 2), args.ids.split(), args.sample)


if __name__ == "__main__":
    sys.exit(main())
