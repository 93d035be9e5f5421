#!/usr/bin/env python3
"""Run top-level tests: make each case directory, simulate it and check the results.

Tests of one LANES whose tables are designed from the same options run one
after another in a single simulation, with a reset between them. Reset keeps
the tables, so only the first case of such a chain loads them in full. Each
test keeps its own verdict.

In the simulator every simulation of the flip-flop build starts bcpr_top
from register and memory values drawn from its seed. On the macro build it
starts from X instead, because a two-state part would turn the unknown read
data of the macro models into a constant and hide a stale read from the
scoreboard. Under Verilator every variable without an initial value, the
testbench's included, starts from a random value.

With --alone every test runs in a simulation of its own, loads its tables in
full and starts from that state, at the price of one compile and one table
load per test.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
CASE_SUMMARY = re.compile(r"^case (\S+): (\d+) passed, (\d+) failed$", re.MULTILINE)
CASE_BEGIN = re.compile(r"case (\S+) begins")
# The testbench's own closing error, which repeats the failures of the cases
RUN_VERDICT = re.compile(r"tb_top\.sv:\d+: (Assertion failed in tb_top: )?test failed$")
CASE_LENGTH = re.compile(r"^case (\S+) ran (\d+) cycles$", re.MULTILINE)
ERROR_LINE = re.compile(r"^(\[\d+\] )?(%Error|%Fatal|ERROR|FATAL|Error|Fatal)\b")

# Options of model/gen.py that decide the designed tables, with their defaults
TABLE_OPTIONS = {"--subcarriers": "4", "--pilot-period": "32", "--nd": "5", "--snr": "16"}

# Scenarios that load tables of their own go last in a chain, so that the
# cases after them need not rewrite the shared tables.
OWN_TABLES = {"identity", "stage2_only"}

# Memory of one LANES 4 simulation, with room for the rest of the machine
SIM_MEMORY_GB = 4

# Estimated cost in simulated cycles, used only to balance the chains
FULL_LOAD_CYCLES = 190000
CASE_CYCLES = 6000
LONG_STALL_CYCLES = 20000


class Test:
    def __init__(self, name, lanes, seed, source, plusargs, checks, macros=False):
        self.name = name
        self.lanes = lanes
        self.seed = seed
        self.source = source
        self.plusargs = plusargs
        self.checks = checks
        self.macros = macros
        self.table_seed = None
        self.case_dir = None

    def label(self):
        return f"{self.name}_{self.seed}"

    def option(self, name, default=None):
        words = self.source[1:]
        for index, word in enumerate(words):
            if word == name and index + 1 < len(words):
                return words[index + 1]
            if word.startswith(name + "="):
                return word.split("=", 1)[1]
        return default

    def setting(self, name):
        for word in self.plusargs:
            if word.startswith("+" + name + "="):
                return int(word.split("=", 1)[1])
        return 0

    def table_key(self):
        """Tests with equal keys can share one table load in one simulation."""
        if self.source[0] == "hand":
            return None
        values = tuple(self.option(name, default) for name, default in TABLE_OPTIONS.items())
        return ((self.lanes, self.macros),) + tuple(
            str(float(value)) if name == "--snr" else value
            for (name, _), value in zip(TABLE_OPTIONS.items(), values))

    def cost(self):
        segments = int(self.option("--segments", "4"))
        cycles = CASE_CYCLES + segments * 2048 // self.lanes
        cycles *= 1 + (self.setting("stall_pct") + self.setting("gap_pct")) / 100.0
        if self.setting("stall_long"):
            cycles += LONG_STALL_CYCLES
        return cycles


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [field.strip() for field in line.split("|")]
            # an optional seventh column names the build, "macros" or empty
            if len(fields) == 6:
                fields.append("")
            if len(fields) != 7 or fields[6] not in ("", "macros"):
                sys.exit(f"{path}:{number}: expected 6 columns and an optional build, found {line}")
            name, lanes, seed, source, plusargs, checks, build = fields
            tests.append(Test(name, int(lanes), int(seed), source.split(), plusargs.split(),
                              checks.split(), build == "macros"))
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


def run_streamed(command, log, timeout):
    """Like run, with the output copied to the log line by line as the simulation writes it."""
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, text=True, errors="replace")
        except OSError as error:
            handle.write(f"cannot run {command[0]}: {error}\n")
            return 127
        timer = threading.Timer(timeout, process.kill)
        timer.start()
        for line in process.stdout:
            handle.write(line)
        code = process.wait()
        expired = not timer.is_alive()
        timer.cancel()
        if expired:
            handle.write(f"timed out after {timeout} s\n")
            return None
    return code


# CHAINS


def table_seed(key):
    """A fixed seed per set of table options, the same alone or in the list."""
    return 1000 + zlib.crc32(repr(key[1:]).encode()) % 9000


def make_chains(tests, jobs, alone=False):
    """Split the tests into chains, one simulation each, of about equal cost."""
    if alone:
        chains = [[test] for test in tests]
        chains.sort(key=lambda chain: -chain[0].cost())
        return chains
    groups = {}
    hand = {}
    for test in tests:
        key = test.table_key()
        if key is None:
            hand.setdefault((test.lanes, test.macros), []).append(test)
        else:
            groups.setdefault(key, []).append(test)

    load_total = sum(FULL_LOAD_CYCLES for _ in groups)
    work_total = sum(test.cost() for test in tests)
    target = max((load_total + work_total) / max(1, jobs), 1.0)

    chains = []
    for key, members in groups.items():
        work = sum(test.cost() for test in members)
        count = max(1, min(len(members), round(work / max(target - FULL_LOAD_CYCLES, target / 4))))
        bins = [[] for _ in range(count)]
        loads = [0.0] * count
        for test in sorted(members, key=lambda t: -t.cost()):
            index = loads.index(min(loads))
            bins[index].append(test)
            loads[index] += test.cost()
        for members_of_chain in bins:
            order = {id(test): number for number, test in enumerate(tests)}
            members_of_chain.sort(key=lambda t: (t.option("--scenario") in OWN_TABLES, order[id(t)]))
            chains.append(members_of_chain)

    # Hand-written cases neither read nor rely on the tables, so they run at
    # the end of the lightest chain of their LANES.
    for build, members in hand.items():
        same = [chain for chain in chains if (chain[0].lanes, chain[0].macros) == build]
        if same:
            min(same, key=lambda chain: sum(t.cost() for t in chain)).extend(members)
        else:
            chains.append(list(members))
    chains.sort(key=lambda chain: -(FULL_LOAD_CYCLES + sum(t.cost() for t in chain)))
    return chains


def make_case(test, previous, args, log):
    kind, options = test.source[0], test.source[1:]
    if kind == "hand":
        scenario = os.path.join("dv", "bcpr", "tests", "cases", options[0] + ".txt")
        command = [sys.executable, "dv/bcpr/scripts/mk_case.py", "--scenario", scenario,
                   "--seed", str(test.seed), "--out", test.case_dir]
        return run(command, log, args.timeout) == 0
    if kind != "gen":
        return False
    command = [sys.executable, "model/gen.py", "--seed", str(test.seed), "--lanes",
               str(test.lanes)] + options + [
                   "--table-seed", str(test.table_seed),
                   "--table-cache", os.path.join(args.build, "tables"),
                   "--out", test.case_dir]
    if previous is not None:
        command += ["--banks", os.path.join(previous.case_dir, "banks.npz")]
    if run(command, log, args.timeout) != 0:
        return False
    if not os.path.exists(os.path.join(ROOT, test.case_dir, "expected.hex")):
        command = [sys.executable, "model/bcpr_model.py", "--case", test.case_dir]
        return run(command, log, args.timeout) == 0
    return True


# VERILATOR BUILD FOR COVERAGE

BUILDS = {}
BUILD_LOCK = threading.Lock()


def verilator_build(lanes, args):
    """Build the testbench once per LANES with line, branch and cover-point coverage."""
    with BUILD_LOCK:
        if lanes in BUILDS:
            return BUILDS[lanes]
        directory = os.path.join(args.build, f"verilator_lanes{lanes}")
        log = os.path.join(ROOT, args.build, f"verilator_lanes{lanes}.log")
        binary = os.path.join(ROOT, directory, "tb_top")
        if os.path.exists(log):
            os.remove(log)
        command = ["bash", "dv/bcpr/verilator/build.sh", str(lanes), directory]
        ok = run(command, log, args.timeout) == 0 and os.path.exists(binary)
        BUILDS[lanes] = binary if ok else None
        return BUILDS[lanes]


# ONE CHAIN


def run_chain(number, chain, args, retry=True):
    """Generate the chain's cases in order, simulate them together and judge each test.

    When the simulation ends early, the tests it did not reach run once more
    as a chain of their own, so that each still gets a verdict of its own.
    """
    started = time.time()
    chain_dir = os.path.join(args.build, f"chain{number}")
    os.makedirs(os.path.join(ROOT, chain_dir), exist_ok=True)
    log = os.path.join(ROOT, chain_dir, "run.log")
    if os.path.exists(log):
        os.remove(log)
    results = {}

    def verdict(test, ok, detail):
        seconds = time.time() - started
        word = "PASS" if ok else "FAIL"
        results[id(test)] = (ok, f"{word} {test.name} seed {test.seed} lanes {test.lanes}: {detail} "
                                 f"(chain {number}, {seconds:.0f} s)")

    # CASES
    runnable = []
    previous = None
    for test in chain:
        test.case_dir = os.path.join(args.build, f"{test.name}_{test.seed}")
        if os.path.isdir(os.path.join(ROOT, test.case_dir)):
            shutil.rmtree(os.path.join(ROOT, test.case_dir))
        os.makedirs(os.path.join(ROOT, test.case_dir))
        case_log = os.path.join(ROOT, test.case_dir, "gen.log")
        if make_case(test, previous, args, case_log):
            runnable.append(test)
            if test.source[0] == "gen":
                previous = test
        else:
            verdict(test, False, f"case generation failed, see {test.case_dir}/gen.log")
            # the banks the next case would start from are unknown now
            previous = None
            break
    for test in chain:
        if id(test) not in results and test not in runnable:
            verdict(test, False, "not run, an earlier case of its chain could not be generated")

    # SIMULATION
    if runnable:
        list_path = os.path.join(ROOT, chain_dir, "cases.txt")
        with open(list_path, "w") as handle:
            for test in runnable:
                handle.write(" ".join([test.label(), test.case_dir] + test.plusargs) + "\n")
        seed = runnable[0].seed
        if args.verilator:
            binary = verilator_build(runnable[0].lanes, args)
            if binary is None:
                for test in runnable:
                    verdict(test, False, f"Verilator build failed, see {args.build}/verilator_lanes{test.lanes}.log")
                return [results[id(test)] for test in chain]
            command = [binary, f"+cases={chain_dir}/cases.txt", f"+verilator+seed+{seed}",
                       "+verilator+rand+reset+2", "+verilator+error+limit+100000",
                       f"+verilator+coverage+file+{chain_dir}/coverage.dat"]
        else:
            command = ["tools/sim", "--threads", str(args.threads), "--seed", str(seed),
                       "--top", "tb_top", "-D", f"TB_LANES={runnable[0].lanes}",
                       "-f", "rtl/bcpr/bcpr.f", "-f", "dv/bcpr/tb/tb.f", f"+cases={chain_dir}/cases.txt"]
            if runnable[0].macros:
                models = sorted(name for name in os.listdir(os.path.join(ROOT, "dv", "shared", "models"))
                                if name.endswith(".v"))
                command += ["-D", "BCPR_MACROS"] + [os.path.join("dv", "shared", "models", name) for name in models]
            else:
                command += ["--random-init", str(seed), "--random-part", "bcpr_top"]
        code = run_streamed(command, log, args.timeout)
        unreached = judge(runnable, code, log, chain_dir, args, verdict)
        if unreached and retry:
            for test, result in zip(unreached, run_chain(f"{number}_rest", unreached, args, False)):
                results[id(test)] = result
    return [results[id(test)] for test in chain]


def judge(runnable, code, log, chain_dir, args, verdict):
    """Give each case its verdict from its own summary line and the errors printed inside it."""
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    summaries = {}
    errors = {}
    current = None
    outside = 0
    previous = None
    for line in lines:
        begin = CASE_BEGIN.search(line)
        if begin:
            current = begin.group(1)
            errors[current] = outside
            outside = 0
            continue
        summary = CASE_SUMMARY.match(line)
        if summary:
            summaries[summary.group(1)] = (int(summary.group(2)), int(summary.group(3)))
            previous = current
            current = None
            continue
        if ERROR_LINE.match(line) and not RUN_VERDICT.search(line):
            if current is None:
                # errors between cases count against the next case, after the last one against it
                outside += 1
            else:
                errors[current] += 1
    if outside and previous is not None:
        errors[previous] += outside
    lengths = dict(CASE_LENGTH.findall("\n".join(lines)))
    failing = [test for test in runnable if test.label() not in summaries or summaries[test.label()][1]]
    ended = "timed out" if code is None else f"exit {code}"
    last = None
    unreached = []
    for test in runnable:
        if test.label() not in summaries:
            if last is None:
                verdict(test, False, f"simulation {ended} in this case, see {chain_dir}/run.log")
            else:
                verdict(test, False, f"not reached, the simulation ended ({ended}) in {last}")
                unreached.append(test)
            last = last or test.label()
            continue
        passed, failed = summaries[test.label()]
        if failed or errors.get(test.label()) or passed == 0:
            verdict(test, False, f"{passed} checks passed, {failed} failed, "
                                 f"{errors.get(test.label(), 0)} simulator errors, see {chain_dir}/run.log")
            continue
        if code != 0 and not failing:
            verdict(test, False, f"simulation {ended} with no failing case, see {chain_dir}/run.log")
            continue
        if "snr" in test.checks:
            snr_log = os.path.join(ROOT, test.case_dir, "snr.log")
            if run([sys.executable, "model/snr.py", "--case", test.case_dir], snr_log, args.timeout) != 0:
                verdict(test, False, f"output SNR short of the float model, see {test.case_dir}/snr.log")
                continue
        spent = f", {int(lengths[test.label()]):,} cycles" if test.label() in lengths else ""
        verdict(test, True, f"{passed} checks{spent}")
    return unreached


def default_jobs(args):
    """Fill the cores, but keep every simulation within the machine's memory."""
    cores = os.cpu_count() or 1
    by_cores = cores if args.verilator else cores // args.threads
    try:
        with open("/proc/meminfo") as handle:
            total_kb = int(re.search(r"MemTotal:\s+(\d+)", handle.read()).group(1))
        by_memory = int(total_kb / 1024 / 1024 / SIM_MEMORY_GB)
    except (OSError, AttributeError):
        by_memory = by_cores
    return max(1, min(by_cores, by_memory))


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="dv/bcpr/tests/tests.txt")
    parser.add_argument("--test", help="run only the tests of these names, separated by commas")
    parser.add_argument("--seed", type=int, help="replace the listed seed and the table seed")
    parser.add_argument("--jobs", type=int, default=None,
                        help="simulations at a time (default: cores divided by --threads)")
    parser.add_argument("--threads", type=int, default=2, help="threads of each simulation")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--timeout", type=int, default=5400, help="seconds per step")
    parser.add_argument("--verilator", action="store_true",
                        help="run under Verilator with coverage instead of the simulator")
    parser.add_argument("--lanes", type=int, choices=[1, 4], help="run every test at this LANES")
    parser.add_argument("--macros", action="store_true",
                        help="run every test on the build with RAM macros and their models")
    parser.add_argument("--alone", action="store_true",
                        help="run every test in a simulation of its own, each from a fresh start state")
    parser.add_argument("--dry-run", action="store_true", help="print the chains and stop")
    parser.add_argument("--plusargs", default="", help="extra testbench settings for every test")
    parser.add_argument("--known", default="dv/bcpr/tests/known_issues.txt",
                        help="tests whose failure is a listed known issue")
    parser.add_argument("--skip", help="file of tests left out of this run, each with its reason")
    args = parser.parse_args()
    if args.jobs is None:
        args.jobs = default_jobs(args)

    tests = read_list(os.path.join(ROOT, args.list))
    if args.test:
        names = args.test.split(",")
        tests = [test for test in tests if test.name in names]
        if not tests:
            sys.exit(f"no test named {args.test}")
    if args.skip:
        # A skipped test is printed with its reason, never dropped silently.
        if not os.path.exists(os.path.join(ROOT, args.skip)):
            sys.exit(f"missing file: {args.skip}")
        skipped = read_known(os.path.join(ROOT, args.skip))
        for test in tests:
            if test.name in skipped:
                print(f"SKIP {test.name} seed {test.seed}: {skipped[test.name]}", flush=True)
        tests = [test for test in tests if test.name not in skipped]
    for test in tests:
        test.plusargs += args.plusargs.split()
        if args.lanes is not None:
            test.lanes = args.lanes
        test.macros = test.macros or args.macros
    if args.verilator:
        # The macro models drive unknown read data, which Verilator does not have.
        for test in tests:
            if test.macros:
                print(f"SKIP {test.name} seed {test.seed}: the macro build runs in the simulator only",
                      flush=True)
        tests = [test for test in tests if not test.macros]
    if args.seed is not None:
        for test in tests:
            test.seed = args.seed
        unique = {}
        for test in tests:
            unique.setdefault((test.name, test.lanes, test.seed), test)
        tests = list(unique.values())
    for test in tests:
        key = test.table_key()
        if key is not None:
            test.table_seed = args.seed if args.seed is not None else table_seed(key)

    # one case directory per name and seed
    names = {}
    for test in tests:
        names.setdefault((test.name, test.seed), []).append(test)
    clashes = [name for name, members in names.items() if len(members) > 1]
    if clashes:
        sys.exit(f"tests listed twice with the same seed: {clashes}")

    chains = make_chains(tests, args.jobs, args.alone)
    if args.dry_run:
        for number, chain in enumerate(chains):
            cost = FULL_LOAD_CYCLES + sum(test.cost() for test in chain)
            print(f"chain {number}, about {cost / 1000:.0f}k cycles: " +
                  " ".join(f"{test.name}/{test.seed}" for test in chain))
        return 0
    os.makedirs(os.path.join(ROOT, args.build), exist_ok=True)
    known = read_known(os.path.join(ROOT, args.known))
    passed = failed = known_failed = 0
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_chain, number, chain, args) for number, chain in enumerate(chains)]
        outcome = {}
        for future, chain in zip(futures, chains):
            for test, result in zip(chain, future.result()):
                outcome[id(test)] = result
    for test in tests:
        ok, line = outcome[id(test)]
        if ok:
            passed += 1
        elif test.name in known:
            # A listed known issue is reported but does not fail the run.
            line = "KNOWN " + line + " [" + known[test.name] + "]"
            known_failed += 1
        else:
            failed += 1
        print(line, flush=True)
    print(f"{len(tests)} tests in {len(chains)} simulations, {time.time() - started:.0f} s")
    if known_failed:
        print(f"{known_failed} known issues failed as listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
