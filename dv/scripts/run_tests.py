#!/usr/bin/env python3
"""Run top-level tests: make each case directory, simulate it and check the results."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)


class Test:
    def __init__(self, name, lanes, seed, source, plusargs, checks):
        self.name = name
        self.lanes = lanes
        self.seed = seed
        self.source = source
        self.plusargs = plusargs
        self.checks = checks


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 6:
                sys.exit(f"{path}:{number}: expected 6 columns, found {len(fields)}")
            name, lanes, seed, source, plusargs, checks = fields
            tests.append(Test(name, int(lanes), int(seed), source.split(), plusargs.split(),
                              checks.split()))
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
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"timed out after {timeout} s\n")
            return None
        except OSError as error:
            handle.write(f"cannot run {command[0]}: {error}\n")
            return 127
    return result.returncode


def make_case(test, case_dir, log, timeout):
    kind, options = test.source[0], test.source[1:]
    if kind == "hand":
        scenario = os.path.join("dv", "tests", "cases", options[0] + ".txt")
        command = [sys.executable, "dv/scripts/mk_case.py", "--scenario", scenario,
                   "--seed", str(test.seed), "--out", case_dir]
        return run(command, log, timeout) == 0
    if kind != "gen":
        return False
    command = [sys.executable, "model/gen.py", "--seed", str(test.seed), "--lanes",
               str(test.lanes)] + options + ["--out", case_dir]
    if run(command, log, timeout) != 0:
        return False
    if not os.path.exists(os.path.join(case_dir, "expected.hex")):
        command = [sys.executable, "model/bcpr_model.py", "--case", case_dir]
        return run(command, log, timeout) == 0
    return True


def dut_files(args):
    if args.loopback:
        return ["dv/tb/selftest/bcpr_top_loopback.sv"]
    return ["-f", "rtl/bcpr.f"]


BUILDS = {}
BUILD_LOCK = threading.Lock()


def verilator_build(lanes, args):
    """Build the testbench once per LANES with line, branch and cover-point coverage."""
    with BUILD_LOCK:
        if lanes in BUILDS:
            return BUILDS[lanes]
        directory = os.path.join(args.build, f"verilator_lanes{lanes}")
        log = os.path.join(ROOT, args.build, f"verilator_lanes{lanes}.log")
        os.makedirs(os.path.join(ROOT, directory), exist_ok=True)
        if os.path.exists(log):
            os.remove(log)
        command = (["verilator", "--binary", "--timing", "--assert", "--coverage-line",
                    "--coverage-user", "-j", "2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                    "-f", "dv/verilator/verilator.f", "--top-module", "tb_top",
                    f"-DTB_LANES={lanes}", "-Mdir", directory, "-o", "tb_top"] +
                   dut_files(args) + ["-f", "dv/tb/tb.f"])
        ok = run(command, log, args.timeout) == 0
        BUILDS[lanes] = os.path.join(ROOT, directory, "tb_top") if ok else None
        return BUILDS[lanes]


def run_test(test, args):
    started = time.time()
    case_dir = os.path.join(args.build, f"{test.name}_{test.seed}")
    if os.path.isdir(os.path.join(ROOT, case_dir)):
        shutil.rmtree(os.path.join(ROOT, case_dir))
    os.makedirs(os.path.join(ROOT, case_dir))
    log = os.path.join(ROOT, case_dir, "run.log")

    def verdict(ok, detail):
        seconds = time.time() - started
        word = "PASS" if ok else "FAIL"
        return ok, f"{word} {test.name} seed {test.seed} lanes {test.lanes}: {detail} ({seconds:.0f} s)"

    if not make_case(test, case_dir, log, args.timeout):
        return verdict(False, f"case generation failed, see {case_dir}/run.log")

    if args.verilator:
        binary = verilator_build(test.lanes, args)
        if binary is None:
            return verdict(False, f"Verilator build failed, see {args.build}/verilator_lanes{test.lanes}.log")
        command = ([binary, f"+case={case_dir}", f"+verilator+seed+{test.seed}",
                    "+verilator+rand+reset+2", "+verilator+error+limit+100000",
                    f"+verilator+coverage+file+{case_dir}/coverage.dat"] + test.plusargs)
    else:
        command = (["tools/sim", "--seed", str(test.seed), "--random-init", str(test.seed),
                    "--top", "tb_top", "-D", f"TB_LANES={test.lanes}"] + dut_files(args) +
                   ["-f", "dv/tb/tb.f", f"+case={case_dir}"] + test.plusargs)
    code = run(command, log, args.timeout)
    with open(log) as handle:
        text = handle.read()
    counts = SUMMARY.findall(text)
    if code is None:
        return verdict(False, f"simulation timed out, see {case_dir}/run.log")
    if not counts:
        return verdict(False, f"simulation exit {code} without a summary, see {case_dir}/run.log")
    passed, failed = (int(value) for value in counts[-1])
    if code != 0 or failed != 0 or passed == 0:
        return verdict(False, f"{passed} checks passed, {failed} failed, exit {code}, "
                              f"see {case_dir}/run.log")

    if "snr" in test.checks:
        if run([sys.executable, "model/snr.py", "--case", case_dir], log, args.timeout) != 0:
            return verdict(False, f"output SNR short of the float model, see {case_dir}/run.log")
    return verdict(True, f"{passed} checks")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests/tests.txt")
    parser.add_argument("--test", help="run only the tests of these names, separated by commas")
    parser.add_argument("--seed", type=int, help="replace the listed seed")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per step")
    parser.add_argument("--loopback", action="store_true",
                        help="simulate the testbench self-test stand-in instead of the RTL")
    parser.add_argument("--verilator", action="store_true",
                        help="run under Verilator with coverage instead of the simulator")
    parser.add_argument("--plusargs", default="", help="extra testbench plusargs for every test")
    parser.add_argument("--known", default="dv/tests/known_issues.txt",
                        help="tests whose failure is a listed known issue")
    args = parser.parse_args()

    tests = read_list(os.path.join(ROOT, args.list))
    if args.test:
        names = args.test.split(",")
        tests = [test for test in tests if test.name in names]
        if not tests:
            sys.exit(f"no test named {args.test}")
    for test in tests:
        test.plusargs += args.plusargs.split()
    if args.seed is not None:
        for test in tests:
            test.seed = args.seed
        unique = {}
        for test in tests:
            unique.setdefault((test.name, test.lanes, test.seed), test)
        tests = list(unique.values())

    known = read_known(os.path.join(ROOT, args.known))
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for test, (ok, line) in zip(tests, pool.map(lambda test: run_test(test, args), tests)):
            if ok:
                passed += 1
            elif test.name in known:
                # A listed known issue is reported but does not fail the run.
                line = "KNOWN " + line + " [" + known[test.name] + "]"
                known_failed += 1
            else:
                failed += 1
            print(line, flush=True)
    if known_failed:
        print(f"{known_failed} known issues failed as listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
