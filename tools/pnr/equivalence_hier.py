#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

MACROS = ["fakeram7_2048x39", "fakeram7_256x256", "fakeram7_256x32", "fakeram7_128x64", "fakeram7_64x256"]
CELL_GROUPS = [
    "AO_RVT_SS_nldm_211120.lib.gz",
    "INVBUF_RVT_SS_nldm_220122.lib.gz",
    "OA_RVT_SS_nldm_211120.lib.gz",
    "SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "SEQ_RVT_SS_nldm_220123.lib",
]

MODULE_RE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\].]*)\s*\(", re.M)
BOX_NOTE_RE = re.compile(r"^//\s*(\S+):\s*(\w+)\s*#\((.*)\)\s*$")
PARAM_RE = re.compile(r"\.(\w+)\(([^()]*)\)")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0", "supply1"}


def plain(name):
    return name[1:] if name.startswith("\\") else name


def link_or_copy(source, target):
    try:
        os.link(source, target)
    except OSError:
        shutil.copy2(source, target)


def read_modules(text):
    """Module name to its text, for every module of a netlist file."""
    modules = {}
    starts = [(match.start(), plain(match.group(1))) for match in MODULE_RE.finditer(text)]
    for start, name in starts:
        end = text.find("endmodule", start)
        modules[name] = text[start:end + len("endmodule")] + "\n"
    return modules


def instances(module_text):
    """(type, instance name) of every instance in a module's text."""
    found = []
    for match in INSTANCE_RE.finditer(module_text):
        kind = plain(match.group(1))
        if kind in KEYWORDS:
            continue
        found.append((kind, plain(match.group(2))))
    return found


def parameter_value(text):
    text = text.strip()
    match = re.fullmatch(r"(\d*)'s?([hdbo])([0-9a-fA-F_xzXZ]+)", text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        width = int(match.group(1)) if match.group(1) else 32
        if "s" in text.split("'")[1][:1] and value >= 1 << (width - 1):
            value -= 1 << width
        return str(value)
    return text


def box_notes(boxes_text):
    """Box name to (RTL module, parameters), from the comments of a .boxes file
    for a box named by its parameters."""
    notes = {plain(name): (plain(name), {}) for name in MODULE_RE.findall(boxes_text)}
    for line in boxes_text.splitlines():
        match = BOX_NOTE_RE.match(line.strip())
        if match:
            params = {name: parameter_value(value) for name, value in PARAM_RE.findall(match.group(3))}
            notes[match.group(1)] = (match.group(2), params)
    return notes


class Checker:
    def __init__(self, args):
        self.args = args
        self.repo = os.path.realpath(args.repo)
        self.work = args.work
        self.kept = args.modules.split()
        lib_dir = os.path.join(args.platform, "lib", "NLDM")
        self.libs = [os.path.join(lib_dir, "asap7sc7p5t_" + group) for group in CELL_GROUPS]
        self.libs += [os.path.join(lib_dir, macro + ".lib") for macro in MACROS]
        with open(args.netlist) as netlist_file:
            self.netlist = read_modules(netlist_file.read())
        self.from_reset = False
        ladder = os.path.join(args.synth_dir, "stages", "ladder.txt")
        if os.path.exists(ladder):
            with open(ladder) as ladder_file:
                self.from_reset = any("\tmade\t" in line for line in ladder_file)
        self.start = time.time()
        self.budget = args.budget
        self.results = []
        self.proved = {}

    def left(self):
        return int(self.budget - (time.time() - self.start))

    def reference(self, folder, rtl_name, params):
        command = ["gatesyn", "ref", "--top", rtl_name]
        for lib in self.libs:
            command += ["--lib", lib]
        command += ["-I", "rtl/shared", "-I", "rtl/bcpr", "-D", "BCPR_MACROS=1"]
        for name, value in sorted(params.items()):
            command += ["-G", f"{name}={value}"]
        for module in self.kept:
            if module != rtl_name:
                command += ["--blackbox", module]
        command += ["--boxes-by-parameters", "-f", "rtl/bcpr/bcpr.f", "-o", os.path.join(folder, "in", "ref.v"),
                    "--findings", os.path.join(folder, "in", "ref.findings")]
        with open(os.path.join(folder, "ref.log"), "w") as log:
            status = subprocess.call(command, cwd=self.repo, stdout=log, stderr=subprocess.STDOUT)
        return status == 0

    def job(self, folder, rtl_name, net_name, ports):
        lines = [
            "input_paths:",
            "  - ['in/ref.v', 'in/ref.v.boxes']",
            "  - ['in/net.v', 'in/ref.v.boxes']",
            f"verilog_design1_top: '{rtl_name}'",
            f"verilog_design2_top: '{net_name}'",
            "liberty_files:",
        ]
        lines += [f"  - '{lib}'" for lib in self.libs]
        lines += ["mode: replace", "golden_x: free", "coarse_cells: true", "clock: ['clk']"]
        if self.from_reset and "rst_n" in ports:
            lines += ["reset: {rst_n: 0}", "reset_cycles: 1"]
        if self.args.hints:
            lines.append("hints: ['in/stages']")
        lines.append(f"budget_wall_s: {max(self.left(), 1)}")
        if os.environ.get("EQ_MEM_GB"):
            lines.append(f"budget_rss_gb: {os.environ['EQ_MEM_GB']}")
        if os.environ.get("EQ_THREADS"):
            lines.append(f"threads: {os.environ['EQ_THREADS']}")
        lines.append("report_json: 'report.json'")
        with open(os.path.join(folder, "job.yaml"), "w") as job_file:
            job_file.write("\n".join(lines) + "\n")

    def prove(self, net_name, rtl_name, params, path):
        key = (net_name, rtl_name, tuple(sorted(params.items())))
        if key in self.proved:
            return self.proved[key]
        folder = os.path.realpath(os.path.join(self.work, f"{len(self.proved):02d}_{net_name}"[:120]))
        self.proved[key] = False
        os.makedirs(os.path.join(folder, "in"))
        if self.args.hints:
            shutil.copytree(os.path.join(self.args.synth_dir, "stages"), os.path.join(folder, "in", "stages"),
                            copy_function=link_or_copy)
        started = time.time()

        if net_name not in self.netlist:
            return self.record(path, net_name, rtl_name, False, "module missing from the netlist", started)
        if not self.reference(folder, rtl_name, params):
            return self.record(path, net_name, rtl_name, False, "reference not written", started)
        with open(os.path.join(folder, "in", "ref.v")) as ref_file:
            ref_instances = dict((name, kind) for kind, name in instances(ref_file.read()))
        with open(os.path.join(folder, "in", "ref.v.boxes")) as boxes_file:
            notes = box_notes(boxes_file.read())

        # The kept modules below this one are boxes on both sides, matched by
        # instance name and named as the reference names them.
        text = self.netlist[net_name]
        children = []
        for kind, name in instances(text):
            if kind not in self.netlist:
                continue
            box = ref_instances.get(name)
            if box is None or box not in notes:
                return self.record(path, net_name, rtl_name, False, f"no box in the reference for {name}", started)
            children.append((kind, name, box))
        if len(children) != len([name for name, box in ref_instances.items() if box in notes]):
            return self.record(path, net_name, rtl_name, False, "boxes differ between netlist and reference", started)
        for kind, name, box in children:
            pattern = re.compile(r"^(\s*)\\?" + re.escape(kind) + r"(\s+\\?" + re.escape(name) + r"\s)", re.M)
            text, count = pattern.subn(lambda match: match.group(1) + box + match.group(2), text)
            if count != 1:
                return self.record(path, net_name, rtl_name, False, f"instance {name} not found once", started)
        # A copy of a module that the router wrote apart has an escaped name.
        top = re.sub(r"\W", "_", net_name)
        text = MODULE_RE.sub(lambda match: f"module {top} (", text, count=1)
        with open(os.path.join(folder, "in", "net.v"), "w") as net_file:
            net_file.write(text)

        ports = set(re.findall(r"\b(?:input|output|inout)\b[^;]*?(\w+)\s*;", text))
        if self.left() <= 0:
            return self.record(path, net_name, rtl_name, False, "no budget left", started)
        self.job(folder, rtl_name, top, ports)
        with open(os.path.join(folder, "eqcheck.log"), "w") as log:
            status = subprocess.call(["eqcheck", "--config", "job.yaml"], cwd=folder, stdout=log,
                                     stderr=subprocess.STDOUT)
        verdict = ""
        with open(os.path.join(folder, "eqcheck.log")) as log:
            for line in log:
                if "Verdict:" in line:
                    verdict = line.split("Verdict:", 1)[1].strip()
        passed = status == 0
        self.record(path, net_name, rtl_name, passed, verdict or f"exit {status}", started)
        self.proved[key] = passed

        for kind, name, box in children:
            child_rtl, child_params = notes[box]
            if not self.prove(kind, child_rtl, child_params, f"{path}/{name}"):
                passed = False
        return passed

    def record(self, path, net_name, rtl_name, passed, note, started):
        line = f"{'proved' if passed else 'FAILED'} {path} ({net_name} against {rtl_name}, " \
               f"{time.time() - started:.0f} s)"
        boxes = re.search(r"boxes, compared at their pins alone: \d+", note)
        print(f"{line}: {note.split(':')[0]}{'; ' + boxes.group(0) if boxes else ''}", flush=True)
        self.results.append(f"{line}: {note}")
        return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("repo")
    parser.add_argument("platform")
    parser.add_argument("unit")
    parser.add_argument("synth_dir")
    parser.add_argument("netlist")
    parser.add_argument("work")
    parser.add_argument("--modules", required=True)
    parser.add_argument("--params", default="LANES=1")
    parser.add_argument("--budget", type=int, default=int(os.environ.get("EQ_BUDGET_S", "3600")))
    parser.add_argument("--hints", action="store_true")
    args = parser.parse_args()

    shutil.rmtree(args.work, ignore_errors=True)
    os.makedirs(args.work)
    checker = Checker(args)
    params = dict(item.split("=", 1) for item in args.params.split())
    passed = checker.prove(args.unit, args.unit, params, args.unit)
    elapsed = time.time() - checker.start
    with open(os.path.join(args.work, "summary.txt"), "w") as summary:
        summary.write("\n".join(checker.results) + "\n")
    count = len(checker.results)
    if passed and all(line.startswith("proved") for line in checker.results):
        print(f"equivalence of {args.unit}: routed netlist equal to the RTL by hierarchy, "
              f"{count} modules proved ({elapsed:.0f} s)")
        return 0
    print(f"equivalence of {args.unit} FAILED, see {args.work}/summary.txt")
    return 1


if __name__ == "__main__":
    sys.exit(main())
