#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the make test suite."""

import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def run_tests(build, jobs, python, tests):
    data = os.path.join(build, "data")
    shutil.rmtree(data, ignore_errors=True)
    os.makedirs(data)
    os.makedirs(os.path.join(build, "bin"), exist_ok=True)

    real = shutil.which("verilator")
    if real is None:
        sys.exit("coverage: verilator is not installed")
    shim = os.path.join(build, "bin", "verilator")
    if os.path.lexists(shim):
        os.unlink(shim)
    os.symlink(os.path.abspath("scripts/verilator-coverage"), shim)

    # The same tests and seeds as make test, built with coverage counters
    env = dict(os.environ,
               PATH=os.path.abspath(os.path.join(build, "bin")) + os.pathsep + os.environ["PATH"],
               JRT_VERILATOR=real, JRT_COVERAGE_DIR=os.path.abspath(build))
    with open(os.path.join(build, "test.log"), "w") as log:
        targets = ["test"] if not tests else ["-k"] + tests.split()
        proc = subprocess.run(["make", "--no-print-directory"] + targets + ["BUILD=" + build,
                               "TEST_JOBS=" + str(jobs), "PYTHON=" + python, "SIM_OPT="],
                              stdout=log, stderr=subprocess.STDOUT, env=env)
    with open(os.path.join(build, "test.log")) as log:
        summary = [line.strip() for line in log if re.match(r"^\d+ passed, \d+ failed", line)]
    if tests:
        print(f"coverage: tests {tests} returned {proc.returncode}")
        return proc.returncode == 0
    print("coverage: tests " + (summary[-1] if summary else "gave no summary"))
    return proc.returncode == 0 and bool(summary)


def read_points(build, root, merge):
    """Sum every point's count over all models, keyed by its place in the source."""
    points = collections.Counter()
    files = sorted(glob.glob(os.path.join(build, "data", "*.dat")))
    for other in merge:
        files += sorted(glob.glob(os.path.join(other, "*.dat")))
    for name in files:
        with open(name, encoding="latin-1") as handle:
            for line in handle:
                match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
                if not match:
                    continue
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                              if "\x02" in item)
                path = os.path.relpath(os.path.abspath(fields.get("f", "")), root)
                # Data merged from another checkout names its own copy of the sources
                if "/rtl/" in "/" + path:
                    path = "rtl/" + ("/" + path).rsplit("/rtl/", 1)[1]
                # A module built with other parameters gets a page of its own (jrt_sched__N1),
                # and its lines are the same source lines
                page = re.sub(r"__\w+$", "", fields.get("page", "").split("/")[-1])
                key = (path, int(fields.get("l", 0)), int(fields.get("n", 0)), fields.get("t", ""),
                       fields.get("o", ""), page)
                points[key] += int(match.group(2))
    return points, len(files)


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2 or len(parts[1]) < 10:
                sys.exit(f"coverage: {path}:{number} gives no reason")
            place = parts[0]
            match = re.match(r"^(rtl/[\w.]+\.v):(\d+)(?:-(\d+))?$", place)
            if match:
                first = int(match.group(2))
                rules.append((match.group(1), first, int(match.group(3) or first), text))
            elif re.match(r"^jrt_\w+$", place):
                rules.append((f"rtl/{place}.v", 1, 10**9, text))
            else:
                sys.exit(f"coverage: {path}:{number} names neither file:line nor a module")
    return rules


def excluded(rules, path, line):
    return any(path == rule[0] and rule[1] <= line <= rule[2] for rule in rules)


def report(build, exclusions, required, merge):
    root = os.getcwd()
    points, models = read_points(build, root, merge)
    if not points:
        print(f"coverage: no coverage data in {build}/data")
        return False
    print(f"coverage: {models} model runs")
    rules = read_exclusions(exclusions)
    used = set()

    totals = {"line": [0, 0], "branch": [0, 0]}
    missed = collections.defaultdict(list)
    cover = {}
    for (path, line, column, kind, comment, page), count in sorted(points.items()):
        if kind == "user":
            name = comment or f"{path}:{line}"
            cover[name] = cover.get(name, 0) + count
            continue
        if kind not in totals or not re.match(r"^rtl/jrt_\w+\.v$", path):
            continue
        hit = [rule[3] for rule in rules if path == rule[0] and rule[1] <= line <= rule[2]]
        if hit:
            used.update(hit)
            continue
        totals[kind][0] += 1 if count else 0
        totals[kind][1] += 1
        if not count:
            missed[path].append(f"{line}{'' if kind == 'line' else ':' + comment}")

    with open(os.path.join(build, "missed.txt"), "w") as handle:
        for path in sorted(missed):
            handle.write(f"{path}: {' '.join(missed[path])}\n")

    ok = True
    for kind, label, target in (("line", "lines", LINE_TARGET), ("branch", "branches", BRANCH_TARGET)):
        hit, total = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        print(f"coverage: {label} {hit}/{total} = {percent:.2f}% (target {target:.0f}%)")
        ok = ok and total > 0 and percent >= target
    unused = [rule[3] for rule in rules if rule[3] not in used]
    print(f"coverage: {len(rules)} exclusions, {len(unused)} of them matched nothing")
    for text in unused:
        print(f"coverage: unused exclusion: {text}")
    print(f"coverage: uncovered points per file are in {build}/missed.txt")

    # Cover points: every cover property seen, and every one the plan requires
    with open(required) as handle:
        wanted = [line.split()[0] for line in handle if line.strip() and not line.startswith("#")]
    absent = [name for name in wanted if name not in cover]
    unhit = [name for name in sorted(cover) if cover[name] == 0]
    print(f"coverage: cover points {len(cover) - len(unhit)}/{len(cover)} hit, "
          f"{len(wanted) - len(absent)}/{len(wanted)} of the plan's present")
    for name in unhit:
        print(f"coverage: cover point missed: {name}")
    for name in absent:
        print(f"coverage: cover point not in any model: {name}")
    return ok and not unhit and not absent and not unused


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--python", default=sys.executable)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    parser.add_argument("--report-only", action="store_true")
    parser.add_argument("--tests", default="", help="run these make targets instead of make test")
    parser.add_argument("--merge", action="append", default=[], help="another data folder to add")
    args = parser.parse_args()

    tests_ok = True
    if not args.report_only:
        tests_ok = run_tests(args.build, args.jobs, args.python, args.tests)
    covered = report(args.build, args.exclusions, args.cover_points, args.merge)
    if not tests_ok:
        print(f"coverage: the test run failed, see {args.build}/test.log")
        return 1
    print(f"coverage: {'1 passed, 0 failed' if covered else '0 passed, 1 failed'}")
    # A coverage miss with every test passing has its own code, so CI can tell them apart
    return 0 if covered else 3


if __name__ == "__main__":
    sys.exit(main())
