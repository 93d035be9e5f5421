#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import signal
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
        # A line that moved is still the drawn line when its text occurs
        # exactly once in the file.
        found = [index for index, text in enumerate(lines) if text.strip() == row["old"].strip()]
        if len(found) != 1:
            return False
        number = found[0]
    lines[number] = lines[number].replace(row["old"].strip(), row["new"].strip(), 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def builds(tree, row, block):
    # The mutated module and the unit's top are elaborated with the
    # submodules they need, found in the block's folder and rtl/shared.
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    folder = "rtl/" + block
    unit_top = "%s_%s" % (block, row["unit"])
    for top, source in ((module, row["file"]), (unit_top, "%s/%s.v" % (folder, unit_top))):
        if not os.path.exists(os.path.join(tree, source)):
            continue
        result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                                 "-Irtl/shared", "-I" + folder, "-y", "rtl/shared", "-y", folder,
                                 "--top-module", top, source],
                                cwd=tree, capture_output=True, text=True)
        if result.returncode != 0:
            return False
    return True


def run_test(tree, test, timeout, block):
    # The test runs in its own process group, so that a time-out also ends
    # the simulators it started.
    env = dict(os.environ, BUILD=os.path.join(tree, "build"))
    process = subprocess.Popen(test_command(test, block), cwd=tree, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, env=env,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return None, ""
    return process.returncode, output


def test_command(test, block):
    kind, name = test.split(":", 1)
    if kind == "unit":
        return ["bash", "dv/%s/scripts/run_units.sh" % block, name]
    return ["make", "-s", "test", "BLOCK=" + block, "TEST=" + name]


def run_baseline(test, root, args):
    # Every test must pass on the unmutated tree, or a failure would count
    # as a kill without the fault having been seen.
    tree = os.path.join(root, args.build, "base_" + test.replace(":", "_"))
    copy_tree(root, tree)
    returncode, _ = run_test(tree, test, args.timeout, args.block)
    if returncode == 0:
        shutil.rmtree(tree, ignore_errors=True)
    return returncode == 0


def run_one(row, root, args, baseline):
    label = "mutant %s (%s %s:%s)" % (row["id"], row["unit"], row["file"], row["line"])
    if not baseline[row["test"]]:
        return "undecided", label + ": %s fails without the fault, UNDECIDED" % row["test"]
    tree = os.path.join(root, args.build, "m" + row["id"])
    copy_tree(root, tree)
    if not apply_fault(tree, row):
        return "unbuilt", label + ": line is gone, LEAVES THE TABLE"
    if not builds(tree, row, args.block):
        return "unbuilt", label + ": does not build, LEAVES THE TABLE"
    start = time.time()
    # A watchdog expiry fails the test and counts as a kill. A wall-clock
    # time-out is neither a kill nor a survival.
    returncode, _ = run_test(tree, row["test"], args.timeout, args.block)
    seconds = time.time() - start
    if returncode is None:
        return "undecided", "%s: wall-clock time-out after %d s, UNDECIDED" % (label, args.timeout)
    if returncode != 0:
        shutil.rmtree(tree, ignore_errors=True)
        return "killed", "%s: killed by %s in %.0f s" % (label, row["test"], seconds)
    return "survived", "%s: SURVIVED %s" % (label, row["test"])


def read_reasons(path):
    reasons = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    number, _, reason = line.partition("|")
                    reasons[number.strip()] = reason.strip()
    return reasons


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", default="bcpr", help="the block whose table runs, dv/BLOCK/mutants")
    parser.add_argument("--table")
    parser.add_argument("--units")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--waivers")
    parser.add_argument("--known")
    parser.add_argument("--equivalent")
    parser.add_argument("--id", action="append")
    args = parser.parse_args()
    folder = os.path.join("dv", args.block, "mutants")
    for option, name in (("table", "mutants.tsv"), ("units", "units.txt"), ("waivers", "waivers.txt"),
                         ("known", "known_survivors.txt"), ("equivalent", "equivalent.txt")):
        if getattr(args, option) is None:
            setattr(args, option, os.path.join(folder, name))

    waived = read_reasons(args.waivers)
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    known = read_reasons(args.known)
    equivalent = read_reasons(args.equivalent)

    root = os.getcwd()
    with open(args.units) as handle:
        enabled = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    rows = read_table(args.table)
    selected = [row for row in rows if not args.id or row["id"] in args.id]
    active = [row for row in selected if row["unit"] in enabled]
    counts = {"killed": 0, "survived": 0, "undecided": 0, "known": 0, "unbuilt": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        tests = sorted({row["test"] for row in active})
        baseline = dict(zip(tests, pool.map(lambda test: run_baseline(test, root, args), tests)))
        for test in tests:
            if not baseline[test]:
                print("%s fails on the unmutated tree" % test, flush=True)
        runs = pool.map(lambda row: run_one(row, root, args, baseline), active)
        for row, (outcome, line) in zip(active, runs):
            if outcome == "survived" and row["id"] in equivalent:
                outcome = "killed"
                line += " (proved equivalent: %s)" % equivalent[row["id"]]
            elif outcome == "survived" and row["id"] in waived:
                outcome = "killed"
                line += " (waived: %s)" % waived[row["id"]]
            elif outcome == "survived" and row["id"] in known:
                # A listed survivor is a known issue and does not fail the run.
                outcome = "known"
                line = "KNOWN " + line + " [" + known[row["id"]] + "]"
            counts[outcome] += 1
            print(line, flush=True)
    failed = counts["survived"] + counts["undecided"] + counts["unbuilt"]
    print("mutants: %d killed, waived or proved equivalent, %d survived, %d known survivors, %d undecided, "
          "%d gone or not building, %d not yet enabled" %
          (counts["killed"], counts["survived"], counts["known"], counts["undecided"],
           counts["unbuilt"], len(selected) - len(active)))
    print("%d passed, %d failed" % (counts["killed"], failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
