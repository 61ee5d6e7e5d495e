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
import threading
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

# Rows wanted per file, and the wall-clock limit of one test or proof in seconds.
# A row may also take five times its test's clean run. The limit only stops a run
# that hangs, and a row that reaches it is not decided.
PER_FILE = 2
TIME_LIMIT = {"test-top": 3600}
DEFAULT_LIMIT = 1200
CLEAN_FACTOR = 5


# Every model compiles at -O0. A fault in a unit model changes one or two of its
# small split files, and ccache compiles only those. The top-level model is
# flattened, so a fault there renumbers temporaries and changes most of its
# files, and every top-level row compiles it nearly in full. Its split is
# coarser, which compiles it in 100 s of CPU time at -O0 against 136 s with
# the evaluation code at -O1, and its rows name short tests.
TOP_SPLIT = "20000"


# Every top-level test builds the same model, and a unit target builds its own
def model_of(test):
    return "top" if test.startswith(("top-", "test-top")) else test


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
    "# and only ever added. make mutants runs every row. The ci column marked the\n"
    "# rows of an earlier CI sample and is no longer read. A reason is given for a\n"
    "# row proved equivalent (its proof is in dv/mutants/) or waived (no proof).\n"
    + "\t".join(COLUMNS) + "\n")

OUTCOMES = ["killed", "proved equivalent", "survived", "survived (known)", "waived"]
MAX_WAIVED = 2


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


def prepare(row, build, fault=True):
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
    if not fault:
        return work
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


def compile_cache(build):
    """Environment that sends the model compiles through ccache, or {} without it."""
    if shutil.which("ccache") is None:
        return {}
    root = os.path.abspath(build)
    # Every copy lies under the build folder, so the base folder makes their paths
    # relative and the copies share one cache. A generated header can be only
    # seconds older than its compile, which the mtime sloppiness allows.
    return {"OBJCACHE": "ccache", "CCACHE_DIR": os.path.join(root, "ccache"),
            "CCACHE_BASEDIR": root, "CCACHE_NOHASHDIR": "1",
            "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}


def split_models(build, test=""):
    """Environment that puts scripts/verilator-mutant in front of verilator on PATH."""
    real = shutil.which("verilator")
    if real is None or os.environ.get("JRT_SPLIT") == "0":
        return {}
    split = {"JRT_SPLIT": os.environ.get("JRT_SPLIT", TOP_SPLIT)} if model_of(test) == "top" else {}
    shim_dir = os.path.abspath(os.path.join(build, "bin"))
    os.makedirs(shim_dir, exist_ok=True)
    shim = os.path.join(shim_dir, "verilator")
    try:
        os.symlink(os.path.abspath("scripts/verilator-mutant"), shim)
    except FileExistsError:
        pass
    return {"PATH": shim_dir + os.pathsep + os.environ["PATH"], "JRT_VERILATOR": real, **split}


def test_one(row, build, limit=None, fault=True):
    work = prepare(row, build, fault)
    if work is None:
        return "line gone", ""
    source = os.path.join(work, "src")
    env = dict(os.environ, BUILD=os.path.join(work, "build"), **compile_cache(build),
               **split_models(build, row["test"]))
    env.pop("MAKEFLAGS", None)
    if limit is None:
        limit = TIME_LIMIT.get(row["test"], DEFAULT_LIMIT)

    # The test runs in its own process group, so a time-out stops the simulator too
    proc = subprocess.Popen(["make", "--no-print-directory", "-C", source, row["test"],
                             "BUILD=" + os.path.join(work, "build"), "SIM_OPT=-O0"],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            env=env, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "time-out", f"stopped after {limit:.0f} s"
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
        return "killed", output[-400:] if not fault else ""
    if proc.returncode != 0:
        return "stopped", output[-400:]
    return "survived", ""


def tidy(work):
    """Drop a finished row's copy and model, keeping the logs at its top level.

    Each copy with its model takes up to a quarter of a gigabyte, and the whole
    table would otherwise leave about 18 GB behind it.
    """
    if os.environ.get("MUTANT_KEEP") or not os.path.isdir(work):
        return
    for name in os.listdir(work):
        path = os.path.join(work, name)
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path, ignore_errors=True)


def clean_run(test, build):
    """The named test on the unchanged design, which must pass before any row counts."""
    started = time.time()
    row = {"id": "clean-" + test, "test": test}
    status, detail = test_one(row, build, fault=False)
    tidy(os.path.abspath(os.path.join(build, row["id"])))
    status = "passes" if status == "survived" else "fails (" + status + ")"
    return test, status, detail, time.time() - started


def earlier_verdict(test, logs, newest):
    """The test's result in make coverage, or None if it has none newer than the sources.

    A short top-level test (top-short-random) also runs inside the short suite of
    test-top, with the same seed, and its own summary line there stands for it.
    """
    if not logs:
        return None
    short = re.match(r"top-short-([\w-]+)$", test)
    name = "test-top" if short else test
    path = os.path.join(logs, name + (".log" if short else ".rc"))
    if not os.path.exists(path) or os.path.getmtime(path) < newest:
        return None
    with open(path) as handle:
        text = handle.read()
    if short:
        line = re.compile(rf"^top-{short.group(1)}: [1-9]\d* passed, 0 failed$", re.M)
        return "passes" if line.search(text) else None
    code = text.strip()
    return "passes" if code == "0" else f"fails (exit {code or 'missing'} in make coverage)"


def newest_source():
    # Tracked files only: the --binary coverage models write coverage.dat in the root
    files = subprocess.run(["git", "ls-files"], capture_output=True,
                           text=True, check=True).stdout.split("\n")
    return max([os.path.getmtime(name) for name in files if name and os.path.isfile(name)] + [0])


def judge(row, build, limit=None):
    started = time.time()
    if proofs_of(row):
        status, detail = prove_one(row, build)
    elif row["reason"]:
        status, detail = "waived", ""
    else:
        status, detail = test_one(row, build, limit)
    tidy(os.path.abspath(os.path.join(build, row["id"])))
    return row, status, detail, time.time() - started


def read_known(path):
    """Survivors accepted as known issues: id, then a one-line reason."""
    known = {}
    if not path:
        return known
    if not os.path.exists(path):
        sys.exit(f"mutants: {path} is missing")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.split(None, 1)
            if not re.match(r"M\d+$", fields[0]) or len(fields) < 2:
                sys.exit(f"mutants: {path}:{number} needs an id and a reason")
            known[fields[0]] = fields[1].strip()
    return known


def run(table, build, jobs, only=(), known_path="dv/mutants_known.txt", passed_logs=""):
    started = time.time()
    rows = read_table(table)
    if not rows:
        print("mutants: the table is empty")
        return 1
    known = read_known(known_path)
    ids = {row["id"] for row in rows}
    stray = sorted(set(known) - ids) + sorted(set(only) - ids)
    if stray:
        print("mutants: not in the table: " + " ".join(stray))
        return 1
    os.makedirs(build, exist_ok=True)
    selected = [row for row in rows if not only or row["id"] in only]
    if not compile_cache(build):
        print("mutants: ccache is not installed, so every model compiles in full")

    results = {}
    lock = threading.Lock()
    report = open(os.path.join(build, "results.tsv"), "w")
    report.write("id\tunit\tfile\tline\toperator\ttest\toutcome\tseconds\n")

    def show(row, status, detail, seconds):
        if status == "survived" and row["id"] in known:
            status = "survived (known)"
        with lock:
            results[row["id"]] = status
            print(f"{row['id']} {row['unit']:<10} {row['file']}:{row['line']} "
                  f"{row['operator']:<16} {row['test']:<12} {status} ({seconds:.0f} s)", flush=True)
            if status == "waived":
                print(f"    {row['reason']}")
            elif status == "survived (known)":
                print(f"    {known[row['id']]}")
            if detail:
                print(detail, flush=True)
            report.write(f"{row['id']}\t{row['unit']}\t{row['file']}\t{row['line']}\t"
                         f"{row['operator']}\t{row['test']}\t{status}\t{seconds:.0f}\n")
            report.flush()

    # Proofs run one after another beside the tests, because the stack proof needs 2.5 GB
    proofs = [row for row in selected if proofs_of(row)]
    waived = [row for row in selected if not proofs_of(row) and row["reason"]]
    tested = [row for row in selected if not proofs_of(row) and not row["reason"]]

    def prove_all():
        for row in proofs:
            show(*judge(row, build))

    for row in waived:
        show(*judge(row, build))

    # A test counts only once it has passed on the unchanged design. make coverage
    # runs the make test targets just before, so their results are taken from its
    # logs, and any other named test (the short top-level forms) runs clean here.
    # Rows run on plain models, and the tests that build one model form a group.
    # A group's first row runs alone and fills the cache with every file that its
    # fault leaves alone, and the other rows of the group start when it ends. The
    # top-level group takes longest, so it goes first.
    newest = newest_source() if passed_logs else 0
    groups = {}
    for row in tested:
        groups.setdefault(model_of(row["test"]), []).append(row)
    order = sorted(groups, key=lambda model: (model != "top", -len(groups[model]), model))
    futures = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:

        def lead(model):
            limits = {}
            for target in sorted({row["test"] for row in groups[model]}):
                status = earlier_verdict(target, passed_logs, newest)
                if status is None:
                    target, status, detail, seconds = clean_run(target, build)
                    limits[target] = max(TIME_LIMIT.get(target, DEFAULT_LIMIT),
                                         CLEAN_FACTOR * seconds)
                    source = f"({seconds:.0f} s)"
                else:
                    detail, source = "", "(in make coverage)"
                with lock:
                    print(f"clean {target:<22} {status} {source}", flush=True)
                    if detail:
                        print(detail, flush=True)
                limits.setdefault(target, TIME_LIMIT.get(target, DEFAULT_LIMIT))
                if status != "passes":
                    limits[target] = None
            ready = []
            for row in groups[model]:
                if limits[row["test"]] is None:
                    show(row, "test fails clean", "", 0.0)
                else:
                    ready.append(row)
            if ready:
                show(*judge(ready[0], build, limits[ready[0]["test"]]))
            for row in ready[1:]:
                with lock:
                    futures.append(pool.submit(judge, row, build, limits[row["test"]]))

        chain = pool.submit(prove_all)
        leads = [pool.submit(lead, model) for model in order]
        for future in leads:
            future.result()

        # Rows are shown as they finish, so a long row holds back no others
        for future in concurrent.futures.as_completed(list(futures)):
            show(*future.result())
        chain.result()
    report.close()

    # Counts, and what fails the target
    statuses = list(results.values())
    counts = {name: statuses.count(name) for name in OUTCOMES}
    undecided = sorted((row_id for row_id, status in results.items() if status not in OUTCOMES),
                       key=lambda row_id: int(row_id[1:]))
    unlisted = [row["id"] for row in selected if results[row["id"]] == "survived"]
    shrink = [row["id"] for row in selected
              if row["id"] in known and results[row["id"]] in ("killed", "proved equivalent")]
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print("mutants: " + ", ".join(f"{counts[name]} {name}" for name in OUTCOMES)
          + f", {len(undecided)} not decided, of {len(results)} rows "
          f"({usage.ru_utime + usage.ru_stime:.0f} CPU seconds, "
          f"{time.time() - started:.0f} s wall with {jobs} jobs)")
    if undecided:
        print("mutants: not decided: " + " ".join(
            f"{row_id} ({results[row_id]})" for row_id in undecided))
    if unlisted:
        print("mutants: survived and not listed in " + known_path + ": " + " ".join(unlisted))
    if shrink:
        print("mutants: listed in " + known_path + " but now decided, so the list can "
              "lose them: " + " ".join(shrink))
    if counts["waived"] > MAX_WAIVED:
        print(f"mutants: {counts['waived']} rows are waived, and at most {MAX_WAIVED} may be")
    ok = not undecided and not unlisted and counts["waived"] <= MAX_WAIVED
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--files", default="", help="draw only for these RTL files")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2, help="rows at once")
    parser.add_argument("--ids", default="", help="run only these rows")
    parser.add_argument("--known", default="dv/mutants_known.txt",
                        help="survivors accepted as known issues")
    parser.add_argument("--passed", default="",
                        help="make test logs of the unchanged design (rc files) to take clean results from")
    args = parser.parse_args()
    if args.action == "draw":
        draw(args.table, args.files.split())
        return 0
    return run(args.table, args.build, max(1, args.jobs), args.ids.split(), args.known, args.passed)


if __name__ == "__main__":
    sys.exit(main())
