#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file.

A line counts when a coverage point on it was reached in any instance. The
branches are both arms of every if and every case item. Cover points are read
from the coverage data by their labels and must each be hit at least once.
"""

import argparse
import collections
import re
import sys

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = RECORD.match(line.rstrip("\n"))
            if not match:
                continue
            fields = dict(FIELD.findall(match.group(1)))
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def source_lines(point):
    spans = point.get("S") or point.get("l", "0")
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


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

    points = read_points(args.data)
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    users = collections.defaultdict(int)
    elsewhere = set()
    for point in points:
        kind = point.get("t")
        if kind == "user":
            users[point.get("o", "")] += point["count"]
            continue
        name = point.get("f", "")
        if not name.startswith(args.rtl):
            # RTL named by another path would drop out of the figures unseen
            if "/" + args.rtl in name:
                elsewhere.add(name)
            continue
        for number in source_lines(point):
            lines[(name, number)] += point["count"]
        if kind == "branch" or (kind == "line" and point.get("o") == "case"):
            key = (name, int(point.get("l", 0)), int(point.get("n", 0)), point.get("o", ""))
            branches[key] += point["count"]

    status = 0
    for name in sorted(elsewhere):
        print(f"not counted, named outside {args.rtl}: {name}")
        status = 1
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        per_file[name][1] += 1
        per_file[name][0] += count > 0
    for (name, *_), count in branches.items():
        per_file[name][3] += 1
        per_file[name][2] += count > 0
    print(f"{'file':40} {'lines':>13} {'branches':>13}")
    for name in sorted(per_file):
        hit_lines, all_lines, hit_branches, all_branches = per_file[name]
        print(f"{name:40} {hit_lines:6}/{all_lines:<6} {hit_branches:6}/{all_branches:<6}")

    line_hit = sum(1 for count in lines.values() if count)
    branch_hit = sum(1 for count in branches.values() if count)
    line_pct = 100.0 * line_hit / max(1, len(lines))
    branch_pct = 100.0 * branch_hit / max(1, len(branches))
    print(f"lines {line_hit} of {len(lines)}, {line_pct:.1f}% (target {args.min_line:.0f}%)")
    print(f"branches {branch_hit} of {len(branches)}, {branch_pct:.1f}% (target {args.min_branch:.0f}%)")
    if not lines or line_pct < args.min_line:
        print("line coverage under target")
        status = 1
    if not branches or branch_pct < args.min_branch:
        print("branch coverage under target")
        status = 1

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
        with open(args.missed, "w") as handle:
            for (name, number), count in sorted(lines.items()):
                if not count:
                    handle.write(f"line {name}:{number}\n")
            for (name, number, column, kind), count in sorted(branches.items()):
                if not count:
                    handle.write(f"branch {name}:{number}:{column} {kind}\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
