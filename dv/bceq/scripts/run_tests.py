#!/usr/bin/env python3
"""Run the top-level tests of the equalizer slice: make each case, simulate it and judge it.

Every test runs in a simulation of its own. The registers and memories of
bceq_top start from values drawn from the test's seed, or from X where the
test's checks name x_start, and the testbench takes its random gaps and
stalls from +tb_seed.
"""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
CASE_SUMMARY = re.compile(r"^case (\S+): (\d+) passed, (\d+) failed$", re.MULTILINE)
CASE_LENGTH = re.compile(r"^case \S+ ran (\d+) cycles$", re.MULTILINE)
ERROR_LINE = re.compile(r"^(\[\d+\] )?(%Error|%Fatal|ERROR|FATAL|Error|Fatal)\b|\berror:", re.IGNORECASE)
VERDICT_LINE = re.compile(r"test failed$")
FIGURES = re.compile(r"^(?:\[\d+\] )?(latency: \d+ full.*|throughput: .*|snapshot sweep: .*|credit stall with .*)$", re.MULTILINE)
MEASURE_LINE = re.compile(r"^(float64 model: .*|settled within .*|fixed rotation .*)$", re.MULTILINE)
COVER_LINE = re.compile(r"^cover (\S+) (\d+)$", re.MULTILINE)
SIM_SEED = 1
# Datapath cover points, counted by the case generator on the windows the design matched bit for bit
MODEL_COVERS = ("ring_fallback", "error_saturated", "output_saturated", "tap_saturated", "illegal", "aborted",
                "load", "bank_invalid")


class Test:
    def __init__(self, name, lanes, seed, options, plusargs, checks):
        self.name = name
        self.lanes = lanes
        self.seed = seed
        self.options = options
        self.plusargs = plusargs
        self.checks = checks
        self.variant = 0  # tests of one name and LANES that differ in their options

    def label(self):
        suffix = f"_{self.variant}" if self.variant else ""
        return f"{self.name}_l{self.lanes}_{self.seed}{suffix}"


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 6:
                sys.exit(f"{path}:{number}: expected 6 columns, found {line}")
            name, lanes, seed, options, plusargs, checks = fields
            tests.append(Test(name, int(lanes), int(seed), options.split(), plusargs.split(), checks.split()))
    return tests


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, _, reason = line.partition("|")
                    known[name.strip()] = reason.strip()
    return known


def run(command, log, timeout):
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"timed out after {timeout} s\n")
            return None
        except OSError as error:
            handle.write(f"cannot run {command[0]}: {error}\n")
            return 127
    return result.returncode


# SIMULATOR

def sim_command(lanes, seed, args):
    if args.verilator:
        return [os.path.join(args.build, f"verilator_lanes{lanes}", "tb_top")]
    # A test without a drawn start runs four-state from X, so that the
    # checkers' tests for unknown control outputs act in it.
    start = [] if seed is None else ["--random-init", str(seed), "--random-part", "bceq_top"]
    return ["tools/sim", "--threads", str(args.threads), "--seed", str(SIM_SEED)] + start + [
            "--top", "tb_top", "-D", f"TB_LANES={lanes}", "-f", "rtl/bceq/bceq.f", "-f", "dv/bceq/tb/tb.f"]


def prepare(lanes, args):
    """Builds the testbench of one LANES; returns None or the reason it cannot run."""
    log = os.path.join(ROOT, args.build, f"compile_lanes{lanes}.log")
    if os.path.exists(log):
        os.remove(log)
    if args.verilator:
        command = ["bash", "dv/bceq/verilator/build.sh", str(lanes), os.path.join(args.build, f"verilator_lanes{lanes}")]
    else:
        command = sim_command(lanes, SIM_SEED, args) + ["+warm"]
    code = run(command, log, args.timeout)
    if code != 0:
        return f"the testbench does not build at LANES {lanes} (exit {code}), see {args.build}/compile_lanes{lanes}.log"
    return None


# ONE TEST

def run_test(test, args, broken, covers):
    started = time.time()
    case_dir = os.path.join(args.build, test.label())
    full = os.path.join(ROOT, case_dir)

    def verdict(ok, detail):
        word = "PASS" if ok else "FAIL"
        return ok, f"{word} {test.name} lanes {test.lanes} seed {test.seed}: {detail} ({time.time() - started:.0f} s)"

    if os.path.isdir(full):
        shutil.rmtree(full)
    os.makedirs(full)
    command = [sys.executable, "dv/bceq/scripts/mk_case.py", "--seed", str(test.seed), "--lanes", str(test.lanes),
               "--out", case_dir] + test.options
    if run(command, os.path.join(full, "gen.log"), args.timeout) != 0:
        return verdict(False, f"case generation failed, see {case_dir}/gen.log")
    if broken.get(test.lanes):
        return verdict(False, broken[test.lanes])

    log = os.path.join(full, "run.log")
    start_seed = None if "x_start" in test.checks else test.seed
    command = sim_command(test.lanes, start_seed, args) + [f"+case={case_dir}", f"+name={test.name}",
                                                           f"+tb_seed={test.seed}"]
    command += test.plusargs + args.plusargs.split()
    if args.verilator:
        command += [f"+verilator+seed+{test.seed}", "+verilator+rand+reset+0",
                    f"+verilator+coverage+file+{case_dir}/coverage.dat"]
    code = run(command, log, args.timeout)
    with open(log, errors="replace") as handle:
        text = handle.read()
    summary = CASE_SUMMARY.search(text)
    errors = [line for line in text.splitlines() if ERROR_LINE.search(line) and not VERDICT_LINE.search(line)]
    ended = "timed out" if code is None else f"exit {code}"
    if summary is None:
        return verdict(False, f"simulation {ended} without a result, see {case_dir}/run.log")
    passed, failed = int(summary.group(2)), int(summary.group(3))
    if failed or errors or passed == 0 or code != 0:
        return verdict(False, f"{passed} checks passed, {failed} failed, {len(errors)} simulator errors, "
                              f"{ended}, see {case_dir}/run.log")
    figures = [line.strip() for line in FIGURES.findall(text)]
    for name, hits in COVER_LINE.findall(text):
        covers[name] = covers.get(name, 0) + int(hits)
    with open(os.path.join(full, "cover.json")) as handle:
        windows = json.load(handle)
    with open(os.path.join(full, "completed.txt")) as handle:
        completed = [int(word) for word in handle.read().split()]
    for window in completed:
        for name, hits in windows[window].items():
            if name == "rings":
                for ring, count in enumerate(hits[:9]):
                    covers[f"ring_{ring}"] = covers.get(f"ring_{ring}", 0) + count
            elif name in MODEL_COVERS:
                covers[name] = covers.get(name, 0) + hits
    if "measure" in test.checks:
        measure_log = os.path.join(full, "measure.log")
        code = run([sys.executable, "dv/bceq/scripts/measure.py", "--case", case_dir], measure_log, args.timeout)
        with open(measure_log) as handle:
            figures += [line.strip() for line in MEASURE_LINE.findall(handle.read())]
        if code != 0:
            return verdict(False, f"{passed} checks passed; target missed: {'; '.join(figures)}")
    cycles = CASE_LENGTH.search(text)
    detail = f"{passed} checks, {int(cycles.group(1)):,} cycles" if cycles else f"{passed} checks"
    if figures:
        detail += "; " + "; ".join(figures)
    return verdict(True, detail)


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="dv/bceq/tests/tests.txt")
    parser.add_argument("--known", default="dv/bceq/tests/known_issues.txt")
    parser.add_argument("--test", help="run only the tests of these names, separated by commas")
    parser.add_argument("--seed", type=int, help="replace the listed seed")
    parser.add_argument("--lanes", type=int, choices=[1, 4], help="run only the tests of this LANES")
    parser.add_argument("--jobs", type=int, default=3, help="simulations at a time")
    parser.add_argument("--threads", type=int, default=2, help="threads of each simulation")
    parser.add_argument("--build", default="build/bceq_tb")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per step")
    parser.add_argument("--plusargs", default="", help="extra testbench settings for every test")
    parser.add_argument("--verilator", action="store_true", help="run under Verilator with coverage")
    args = parser.parse_args()

    tests = read_list(os.path.join(ROOT, args.list))
    if args.test:
        names = args.test.split(",")
        tests = [test for test in tests if test.name in names]
        if not tests:
            sys.exit(f"no test named {args.test}")
    if args.lanes is not None:
        tests = [test for test in tests if test.lanes == args.lanes]
    if args.seed is not None:
        for test in tests:
            test.seed = args.seed
        # repeated names keep their case folders apart
        seen = {}
        for test in tests:
            key = (test.name, test.lanes)
            test.variant = seen.get(key, 0)
            seen[key] = test.variant + 1
    labels = [test.label() for test in tests]
    if len(set(labels)) != len(labels):
        sys.exit("tests listed twice with the same LANES and seed: " +
                 ", ".join(sorted({label for label in labels if labels.count(label) > 1})))

    os.makedirs(os.path.join(ROOT, args.build), exist_ok=True)
    known = read_known(os.path.join(ROOT, args.known))
    started = time.time()
    broken = {}
    for lanes in sorted({test.lanes for test in tests}):
        reason = prepare(lanes, args)
        if reason:
            broken[lanes] = reason
            print(f"LANES {lanes}: {reason}", flush=True)

    passed = failed = known_failed = 0
    covers = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, test, args, broken, covers) for test in tests]
        for test, future in zip(tests, futures):
            ok, line = future.result()
            if ok:
                passed += 1
            elif test.name in known:
                # a listed known issue is reported but does not fail the run
                line = "KNOWN " + line + " [" + known[test.name] + "]"
                known_failed += 1
            else:
                failed += 1
            print(line, flush=True)
    if covers:
        missed = sorted(name for name, hits in covers.items() if hits == 0)
        print(f"cover points of the passing tests: {len(covers) - len(missed)} of {len(covers)} reached"
              + (", missed: " + " ".join(missed) if missed else ""))
    print(f"{len(tests)} tests, {time.time() - started:.0f} s")
    if known_failed:
        print(f"{known_failed} known issues failed as listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
