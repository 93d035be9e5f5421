#!/usr/bin/env python3
"""Line, branch and cover-point figures of the equalizer slice from a merged Verilator coverage file.

The cover points are those of the test plan's "Cover points" table. Those
that are cover properties of the checker or the testbench are read from the
coverage data. The others are summed over the passing tests as the test
runner sums them. The EVENTS bits come from the testbench's own counts,
because Verilator gives the cover property in its generate loop one point for
all eight bits. The datapath points come from the counts of mk_case.py on the
windows that the design matched bit for bit.
"""

import argparse
import json
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "shared", "verilator"))
sys.path.insert(0, os.path.join(ROOT, "dv", "bceq", "scripts"))

import coverage_data  # noqa: E402
from run_tests import MODEL_COVERS  # noqa: E402

PASS_LINE = re.compile(r"^PASS (\S+) lanes (\d+) seed (\d+):", re.MULTILINE)
COVER_LINE = re.compile(r"^cover (event_\w+) (\d+)$", re.MULTILINE)
RANGE = re.compile(r"``(\w*?)(\d+)`` to ``\1(\d+)``")
NAME = re.compile(r"``(\w+\*?)``")

# Cover properties whose label differs from the plan's name
LABELS = {"credit_stall_checked": "c_credit_stall"}


def cover_points_of_plan(path):
    """Names in the first column of the table under the heading "Cover points"."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    names = []
    section = first_column = False
    for number, line in enumerate(lines):
        if number + 1 < len(lines) and lines[number + 1].strip() and set(lines[number + 1]) == {"-"}:
            section = line.strip() == "Cover points"
            continue
        if not section:
            continue
        text = line.strip()
        if text.startswith("* - "):
            first_column = True
            text = text[4:]
        elif text.startswith("- "):
            first_column = False
        if first_column:
            for stem, low, high in RANGE.findall(text):
                names += [f"{stem}{index}" for index in range(int(low), int(high) + 1)]
            names += NAME.findall(RANGE.sub("", text))
    return names


def runner_hits(runs):
    """EVENTS bits and datapath points of the passing tests."""
    hits = {}
    for run in runs:
        with open(run + ".log", errors="replace") as handle:
            passed = PASS_LINE.findall(handle.read())
        for name, lanes, seed in passed:
            case = os.path.join(run, f"{name}_l{lanes}_{seed}")
            with open(os.path.join(case, "run.log"), errors="replace") as handle:
                for point, count in COVER_LINE.findall(handle.read()):
                    hits[point] = hits.get(point, 0) + int(count)
            with open(os.path.join(case, "cover.json")) as handle:
                windows = json.load(handle)
            with open(os.path.join(case, "completed.txt")) as handle:
                completed = [int(word) for word in handle.read().split()]
            for window in completed:
                for point, count in windows[window].items():
                    if point == "rings":
                        for ring, ring_count in enumerate(count[:9]):
                            hits[f"ring_{ring}"] = hits.get(f"ring_{ring}", 0) + ring_count
                    elif point in MODEL_COVERS:
                        hits[point] = hits.get(point, 0) + count
    return hits


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("data", help="merged coverage.dat")
    parser.add_argument("--rtl", default="rtl/", help="prefix of the files measured")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--plan", default="doc/bceq/testplan.rst")
    parser.add_argument("--runs", nargs="*", default=[],
                        help="build folders of the test runner, each with its output in FOLDER.log")
    parser.add_argument("--missed", help="write the unreached lines and branches here")
    args = parser.parse_args()

    tally = coverage_data.Tally(coverage_data.read_points(args.data), args.rtl)
    status = tally.report(args.min_line, args.min_branch)

    planned = cover_points_of_plan(args.plan)
    if not planned:
        print(f"no cover points found in {args.plan}")
        status = 1
    counted = runner_hits(args.runs)
    for name in planned:
        if name.endswith("*"):
            found = [(point, counted[point]) for point in sorted(counted) if point.startswith(name[:-1])]
            found = found or [(name, None)]
        elif LABELS.get(name, "c_" + name) in tally.users:
            found = [(name, tally.users[LABELS.get(name, "c_" + name)])]
        else:
            found = [(name, counted.get(name))]
        for label, hits in found:
            if hits is None:
                print(f"MISSING {label}: neither in the coverage data nor counted by the passing tests")
                status = 1
            elif hits == 0:
                print(f"MISS {label}")
                status = 1
            else:
                print(f"hit  {label} {hits}")

    if args.missed:
        tally.write_missed(args.missed)
    return status


if __name__ == "__main__":
    sys.exit(main())
