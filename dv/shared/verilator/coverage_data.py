"""Line and branch figures from a merged Verilator coverage file."""

import collections
import re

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


class Tally:
    """Counts per source line and per branch arm of the files under one prefix.

    A line counts when a coverage point on it was reached in any instance. The
    branches are both arms of every if and every case item. User points (the
    cover properties) are kept apart by label, summed over their instances.
    """

    def __init__(self, points, prefix):
        self.prefix = prefix
        self.lines = collections.defaultdict(int)
        self.branches = collections.defaultdict(int)
        self.users = collections.defaultdict(int)
        self.elsewhere = set()
        for point in points:
            kind = point.get("t")
            if kind == "user":
                self.users[point.get("o", "")] += point["count"]
                continue
            name = point.get("f", "")
            if not name.startswith(prefix):
                # RTL named by another path would drop out of the figures unseen
                if "/" + prefix in name:
                    self.elsewhere.add(name)
                continue
            for number in source_lines(point):
                self.lines[(name, number)] += point["count"]
            if kind == "branch" or (kind == "line" and point.get("o") == "case"):
                key = (name, int(point.get("l", 0)), int(point.get("n", 0)), point.get("o", ""))
                self.branches[key] += point["count"]

    def report(self, min_line, min_branch):
        status = 0
        for name in sorted(self.elsewhere):
            print(f"not counted, named outside {self.prefix}: {name}")
            status = 1
        per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
        for (name, _), count in self.lines.items():
            per_file[name][1] += 1
            per_file[name][0] += count > 0
        for (name, *_), count in self.branches.items():
            per_file[name][3] += 1
            per_file[name][2] += count > 0
        print(f"{'file':40} {'lines':>13} {'branches':>13}")
        for name in sorted(per_file):
            hit_lines, all_lines, hit_branches, all_branches = per_file[name]
            print(f"{name:40} {hit_lines:6}/{all_lines:<6} {hit_branches:6}/{all_branches:<6}")

        line_hit = sum(1 for count in self.lines.values() if count)
        branch_hit = sum(1 for count in self.branches.values() if count)
        line_pct = 100.0 * line_hit / max(1, len(self.lines))
        branch_pct = 100.0 * branch_hit / max(1, len(self.branches))
        print(f"lines {line_hit} of {len(self.lines)}, {line_pct:.1f}% (target {min_line:.0f}%)")
        print(f"branches {branch_hit} of {len(self.branches)}, {branch_pct:.1f}% (target {min_branch:.0f}%)")
        if not self.lines or line_pct < min_line:
            print("line coverage under target")
            status = 1
        if not self.branches or branch_pct < min_branch:
            print("branch coverage under target")
            status = 1
        return status

    def write_missed(self, path):
        with open(path, "w") as handle:
            for (name, number), count in sorted(self.lines.items()):
                if not count:
                    handle.write(f"line {name}:{number}\n")
            for (name, number, column, kind), count in sorted(self.branches.items()):
                if not count:
                    handle.write(f"branch {name}:{number}:{column} {kind}\n")
