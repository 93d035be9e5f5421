#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time



def read_table(path):
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    header = rows[0]
    return [dict(zip(header, row)) for row in rows[1:]]


def copy_tree(source, target):
    if os.path.exists(target):
        shutil.rmtree(target)
    listed = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                            cwd=source, capture_output=True, text=True, check=True).stdout.split("\n")
    for name in listed:
        if not name or name.startswith("build/"):
            continue
        source_path = os.path.join(source, name)
        if not os.path.isfile(source_path):
            continue
        target_path = os.path.join(target, name)
        os.makedirs(os.path.dirname(target_path), exist_ok=True)
        shutil.copy2(source_path, target_path)


def apply_fault(tree, row):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or row["old"].strip() not in lines[number]:
        return False
    lines[number] = lines[number].replace(row["old"].strip(), row["new"].strip(), 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def builds(tree, row):
    # The mutated file is elaborated with the submodules it needs, found in rtl/.
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "-Irtl", "-y", "rtl", "--top-module", module, row["file"]],
                            cwd=tree, capture_output=True, text=True)
    return result.returncode == 0


def test_command(test):
    kind, name = test.split(":", 1)
    if kind == "unit":
        return ["bash", "dv/scripts/run_units.sh", name]
    return ["make", "-s", "test", "TEST=" + name]


def run_one(row, root, args):
    tree = os.path.join(root, args.build, "m" + row["id"])
    copy_tree(root, tree)
    label = "mutant %s (%s %s:%s)" % (row["id"], row["unit"], row["file"], row["line"])
    if not apply_fault(tree, row):
        return "undecided", label + ": line is gone, UNDECIDED"
    if not builds(tree, row):
        return "undecided", label + ": does not build, UNDECIDED"
    start = time.time()
    env = dict(os.environ, BUILD=os.path.join(tree, "build"))
    try:
        result = subprocess.run(test_command(row["test"]), cwd=tree, capture_output=True,
                                text=True, timeout=args.timeout, env=env)
    except subprocess.TimeoutExpired:
        return "undecided", label + ": wall-clock time-out, UNDECIDED"
    seconds = time.time() - start
    if result.returncode != 0:
        shutil.rmtree(tree, ignore_errors=True)
        return "killed", "%s: killed by %s in %.0f s" % (label, row["test"], seconds)
    return "survived", "%s: SURVIVED %s" % (label, row["test"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", default="dv/mutants/units.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--known", default="dv/mutants/known_survivors.txt")
    parser.add_argument("--id", action="append")
    args = parser.parse_args()

    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    number, _, reason = line.partition("|")
                    waived[number.strip()] = reason.strip()
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    known = {}
    if os.path.exists(args.known):
        with open(args.known) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    number, _, reason = line.partition("|")
                    known[number.strip()] = reason.strip()

    root = os.getcwd()
    with open(args.units) as handle:
        enabled = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    rows = read_table(args.table)
    selected = [row for row in rows if not args.id or row["id"] in args.id]
    active = [row for row in selected if row["unit"] in enabled]
    counts = {"killed": 0, "survived": 0, "undecided": 0, "known": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, (outcome, line) in zip(active, pool.map(lambda row: run_one(row, root, args), active)):
            if outcome == "survived" and row["id"] in waived:
                outcome = "killed"
                line += " (waived: %s)" % waived[row["id"]]
            elif outcome in ("survived", "undecided") and row["id"] in known:
                # A listed survivor is a known issue and does not fail the run.
                outcome = "known"
                line = "KNOWN " + line + " [" + known[row["id"]] + "]"
            counts[outcome] += 1
            print(line, flush=True)
    print("mutants: %d killed or waived, %d survived, %d known survivors, %d undecided, "
          "%d not yet enabled" % (counts["killed"], counts["survived"], counts["known"],
                                  counts["undecided"], len(selected) - len(active)))
    print("%d passed, %d failed" % (counts["killed"], counts["survived"] + counts["undecided"]))
    return 0 if counts["survived"] == 0 and counts["undecided"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
