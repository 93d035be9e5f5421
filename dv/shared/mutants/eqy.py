#!/usr/bin/env python3
"""Equivalence of one mutant and the original unit with eqy."""
import argparse
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import read_table  # noqa: E402


def module_of(path):
    with open(path) as handle:
        match = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M)
    return match.group(1)


def includes(path):
    with open(path) as handle:
        return re.findall(r'^\s*`include\s+"([^"]+)"', handle.read(), re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id", help="row of the mutant table")
    parser.add_argument("--block", default="bcpr", help="the block whose table holds the row")
    parser.add_argument("--table")
    parser.add_argument("--source", help="original file to mutate, default the row's file")
    parser.add_argument("--line", type=int, help="line of the fault in --source")
    parser.add_argument("--extra", action="append", default=[],
                        help="further RTL files the unit instantiates")
    parser.add_argument("--nomatch", action="append", default=[],
                        help="signal left out of the matching, so its partition is proved sequentially")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--combinational", action="store_true",
                        help="prove with SAT on matched registers, for a fault that touches no register")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", default="build/eqy")
    args = parser.parse_args()
    if args.table is None:
        args.table = os.path.join("dv", args.block, "mutants", "mutants.tsv")

    rows = {row["id"]: row for row in read_table(args.table)}
    row = rows[args.id]
    source = args.source or row["file"]
    line = args.line or int(row["line"])
    work = os.path.abspath(os.path.join(args.build, args.block, "m" + args.id))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(os.path.join(work, "gold"))
    os.makedirs(os.path.join(work, "gate"))

    # GOLD AND GATE COPIES
    name = os.path.basename(row["file"])
    shutil.copy(source, os.path.join(work, "gold", name))
    with open(source) as handle:
        lines = handle.readlines()
    if line > len(lines) or row["old"].strip() not in lines[line - 1]:
        found = [index for index, text in enumerate(lines) if text.strip() == row["old"].strip()]
        if len(found) != 1:
            print("mutant %s: line is gone, UNDECIDED" % args.id)
            return 1
        line = found[0] + 1
    lines[line - 1] = lines[line - 1].replace(row["old"].strip(), row["new"].strip(), 1)
    with open(os.path.join(work, "gate", name), "w") as handle:
        handle.writelines(lines)
    headers = set(includes(source))
    for extra in args.extra:
        headers |= set(includes(extra))
    # A header can include another, from the block's folder or the shared one
    copied = set()
    pending = sorted(headers)
    while pending:
        header = pending.pop(0)
        if header in copied:
            continue
        copied.add(header)
        path = next(path for path in (os.path.join("rtl", folder, header) for folder in (args.block, "shared"))
                    if os.path.exists(path))
        shutil.copy(path, work)
        pending += includes(path)

    # EQY CONFIGURATION
    top = module_of(source)
    extras = " ".join(os.path.abspath(extra) for extra in args.extra)
    reader = "read_slang --single-unit -I %s %%s %s --top %s" % (work, extras, top)
    with open(os.path.join(work, "m%s.eqy" % args.id), "w") as handle:
        handle.write("[gold]\n" + reader % os.path.join(work, "gold", name) + "\nprep -top %s\n\n" % top)
        handle.write("[gate]\n" + reader % os.path.join(work, "gate", name) + "\nprep -top %s\n\n" % top)
        handle.write("[match *]\n")
        for signal in args.nomatch:
            handle.write("gold-nomatch %s\ngate-nomatch %s\n" % (signal, signal))
        # Only the solver's k-induction is used for a fault that can reach a
        # register. The built-in SAT strategy passed a reset-value mutant that
        # the solver shows is observable, because it assumes matched registers
        # equal; a fault in logic between registers leaves that true.
        if args.combinational:
            handle.write("\n[strategy sat]\nuse sat\ndepth %d\n" % args.depth)
        else:
            handle.write("\n[strategy sby]\nuse sby\ndepth %d\nengine smtbmc yices\n" % args.depth)

    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "m%s.eqy" % args.id], cwd=work,
                            capture_output=True, text=True)
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print("mutant %s (%s): %s, see %s" % (args.id, source, "EQUIVALENT" if proved else
                                          "NOT PROVED", os.path.join(work, "eqy.log")))
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
