#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file.

A line counts when a coverage point on it was reached in any instance. The
branches are both arms of every if and every case item. Cover points are read
from the coverage data by their labels and must each be hit at least once.
"""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "shared", "verilator"))
import coverage_data  # noqa: E402


def cover_points_of_plan(path):
    names = []
    section = False
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, line in enumerate(lines):
        if number + 1 < len(lines) and set(lines[number + 1]) == {"-"} and line.strip():
            section = line.strip() == "Cover points"
            continue
        if section:
            names += re.findall(r"``(c_\w+)``", line)
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", help="merged coverage.dat")
    parser.add_argument("--rtl", default="rtl/", help="prefix of the files measured")
    parser.add_argument("--min-line", type=float, default=90.0)
    parser.add_argument("--min-branch", type=float, default=90.0)
    parser.add_argument("--plan", default="doc/bcpr/testplan.rst")
    parser.add_argument("--missed", help="write the unreached lines and branches here")
    parser.add_argument("--skip", default="dv/bcpr/verilator/coverage_skip.txt",
                        help="tests and cover points left out of the coverage run, with reasons")
    args = parser.parse_args()

    tally = coverage_data.Tally(coverage_data.read_points(args.data), args.rtl)
    status = tally.report(args.min_line, args.min_branch)
    users = tally.users

    planned = cover_points_of_plan(args.plan)
    if not planned:
        print(f"no cover points found in {args.plan}")
        status = 1
    skipped = {}
    with open(args.skip) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition("|")
                skipped[name.strip()] = reason.strip()
    for name in planned:
        if name in skipped and not users.get(name):
            # Reached only by a test that this run leaves out; printed, never silent.
            print(f"SKIP {name}: {skipped[name]}")
        elif name not in users:
            print(f"MISSING {name}: not in the coverage data")
            status = 1
        elif users[name] == 0:
            print(f"MISS {name}")
            status = 1
        else:
            print(f"hit  {name} {users[name]}")
    for name in sorted(set(users) - set(planned)):
        print(f"note {name} {users[name]}: cover point not in the test plan")

    if args.missed:
        tally.write_missed(args.missed)
    return status


if __name__ == "__main__":
    sys.exit(main())
