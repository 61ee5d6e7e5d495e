#!/usr/bin/env python3
"""Sign-off figures of routed builds, read from the flow's final reports."""

import argparse
import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(
    r"corner (\w+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+) flop_setup_ws (\S+)")
INSERTION_LINE = re.compile(r"insertion (\w+) min (\S+) max (\S+) target (\S+) skew (\S+)")
PADDED_LINE = re.compile(
    r"padded (\w+) padding (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+) flop_setup_ws (\S+)")
ELAPSED_LINE = re.compile(r"Elapsed time: (\S+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text(errors="replace")


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def number(text, path, line):
    # An infinite slack means that nothing was timed
    try:
        value = float(text)
    except ValueError:
        raise ReportError(f"{path}: cannot parse '{line}'") from None
    if not math.isfinite(value):
        raise ReportError(f"{path}: no figure in '{line}'")
    return value


def seconds(text, path, line):
    parts = text.split(":")
    if not 2 <= len(parts) <= 3:
        raise ReportError(f"{path}: cannot parse '{line}'")
    total = 0.0
    for part in parts:
        total = total * 60 + number(part, path, line)
    return total


def last_count(text, pattern, path):
    found = re.findall(pattern, text)
    if not found:
        raise ReportError(f"{path}: no line matching '{pattern}'")
    return int(found[-1])


def unit_figures(work):
    unit = work.name
    reports = work / "reports" / PLATFORM / unit / "base"
    logs = work / "logs" / PLATFORM / unit / "base"
    figures = {"unit": unit}

    # Size after routing and filling
    path = logs / "6_report.json"
    try:
        metrics = json.loads(read(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None
    figures["cells"] = int(metric(metrics, "finish__design__instance__count__stdcell", path))
    figures["macros"] = int(metric(metrics, "finish__design__instance__count__macros", path))
    figures["area"] = float(metric(metrics, "finish__design__instance__area", path))
    figures["utilization"] = 100.0 * float(metric(metrics, "finish__design__instance__utilization", path))

    # Timing at each corner with extracted parasitics
    path = reports / "6_corners.rpt"
    corners = {}
    insertion = {}
    padded = {}
    for line in read(path).splitlines():
        if not line.strip():
            continue
        match = INSERTION_LINE.fullmatch(line.strip())
        if match:
            insertion[match.group(1)] = [number(text, path, line) for text in match.groups()[1:]]
            continue
        match = PADDED_LINE.fullmatch(line.strip())
        if match:
            values = [number(text, path, line) for text in match.groups()[1:6]]
            flop = match.group(7)
            values.append(None if flop == "none" else number(flop, path, line))
            padded[match.group(1)] = values
            continue
        match = CORNER_LINE.fullmatch(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        values = [number(text, path, line) for text in match.groups()[1:5]]
        flop = match.group(6)
        values.append(None if flop == "none" else number(flop, path, line))
        corners[match.group(1)] = values
    for corner in CORNERS:
        if corner not in corners:
            raise ReportError(f"{path}: no line for corner {corner}")
        if corner not in insertion:
            raise ReportError(f"{path}: no insertion delay for corner {corner}")
        if corner not in padded:
            raise ReportError(f"{path}: no padded timing for corner {corner}")
    figures["corners"] = corners
    figures["insertion"] = insertion
    figures["padded"] = padded

    # Router violations after the last detailed routing pass, then antennas
    path = logs / "5_2_route.log"
    text = read(path)
    figures["drc"] = last_count(text, r"Number of violations = (\d+)", path)
    if "Complete detail routing" not in text:
        raise ReportError(f"{path}: detailed routing did not complete")
    figures["antenna_nets"] = last_count(text, r"Found (\d+) net violations", path)
    figures["antenna_pins"] = last_count(text, r"Found (\d+) pin violations", path)

    # Run time and peak memory over every step of the flow
    total = 0.0
    peak = 0
    steps = 0
    for path in sorted(logs.glob("*.log")):
        for line in read(path).splitlines():
            if line.startswith("Elapsed time:"):
                match = ELAPSED_LINE.search(line)
                if not match:
                    raise ReportError(f"{path}: cannot parse '{line}'")
                total += seconds(match.group(1), path, line)
                peak = max(peak, int(match.group(2)))
                steps += 1
    if steps == 0:
        raise ReportError(f"{logs}: no step times")
    figures["minutes"] = total / 60.0
    figures["peak_gb"] = peak / 1024.0 / 1024.0
    return figures


def problems(figures):
    # The flow's own view (an unpadded tree against partners on the target)
    # is printed but not judged. It is optimistic for input hold and output
    # setup, and the padded view replaces it.
    found = []
    for corner, (padding, setup_ws, setup_tns, hold_ws, hold_tns, _) in figures["padded"].items():
        if setup_ws < 0 or setup_tns < 0:
            found.append(f"setup slack {setup_ws} ps at {corner} with the tree padded by {padding} ps")
        if hold_ws < 0 or hold_tns < 0:
            found.append(f"hold slack {hold_ws} ps at {corner} with the tree padded by {padding} ps")
    # A shorter tree is padded where the units are joined, so only a tree
    # longer than the target at either corner fails
    # Partners are timed on the target, so the spread below it must fit the
    # skew figure
    for corner in CORNERS:
        earliest, latest, target, skew = figures["insertion"][corner]
        if latest > target:
            found.append(f"clock insertion {latest} ps over the {target:g} ps target at {corner}")
        if latest - earliest > skew:
            found.append(f"clock spread {latest - earliest:.1f} ps over the {skew:g} ps skew at {corner}")
    if figures["drc"]:
        found.append(f"{figures['drc']} router DRC violations")
    if figures["antenna_nets"] or figures["antenna_pins"]:
        found.append(f"{figures['antenna_nets']} nets and {figures['antenna_pins']} pins with antenna violations")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", nargs="+", type=Path, help="flow work folder of a unit (WORK_HOME)")
    args = parser.parse_args()

    header = ("unit", "cells", "macros", "area um^2", "util %",
              "WC padding", "WC setup ws/tns", "WC flop ws", "WC hold ws/tns",
              "BC padding", "BC setup ws/tns", "BC flop ws", "BC hold ws/tns",
              "WC insertion min/max (target)", "BC insertion min/max (target)",
              "WC unpadded setup/hold", "BC unpadded setup/hold")
    header += ("DRC", "antenna nets/pins", "minutes", "peak GB")
    print(" | ".join(header))
    status = 0
    for work in args.work:
        try:
            figures = unit_figures(work)
        except ReportError as error:
            print(f"pnr: {work.name}: {error}")
            status = 1
            continue
        row = [figures["unit"], str(figures["cells"]), str(figures["macros"]),
               f"{figures['area']:.0f}", f"{figures['utilization']:.1f}"]
        for corner in CORNERS:
            padding, setup_ws, setup_tns, hold_ws, hold_tns, flop = figures["padded"][corner]
            row.append(f"{padding:.1f}")
            row.append(f"{setup_ws:.1f}/{setup_tns:.1f}")
            row.append("none" if flop is None else f"{flop:.1f}")
            row.append(f"{hold_ws:.1f}/{hold_tns:.1f}")
        for corner in CORNERS:
            earliest, latest, target, _ = figures["insertion"][corner]
            row.append(f"{earliest:.1f}/{latest:.1f} ({target:g})")
        for corner in CORNERS:
            setup_ws, _, hold_ws, _, _ = figures["corners"][corner]
            row.append(f"{setup_ws:.1f}/{hold_ws:.1f}")
        row += [str(figures["drc"]), f"{figures['antenna_nets']}/{figures['antenna_pins']}",
                f"{figures['minutes']:.1f}", f"{figures['peak_gb']:.2f}"]
        print(" | ".join(row))
        for problem in problems(figures):
            print(f"pnr: {figures['unit']}: {problem}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
