#!/usr/bin/env python3
"""Run by hand, not in CI: prove a module unchanged between two commits.

Every flip-flop of the flattened module is cut into an input for its value
and an output for its next value, and the registers of the old version are
paired with those of the new one by name, one part of a name having gained
_reg at most. Equal next values and outputs from equal inputs and register
values make the two designs equal from any common start, reset included.
The macros of the macro build are cut the same way, as black boxes.

   python3 dv/bcpr/scripts/prove_rewrite.py b789c29 bcpr_fft_dit_w8 \
       LANES=4 STAGE=10 TRANSFORMS=2 --new 7cc7565 --macros
"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time

STATE_TYPES = re.compile(
    r"^\$(_DFF|_SDFF|_ALDFF|_DLATCH|_SR|dffe|adff|adffe|sdff|sdffe|sdffce|dffsr|dffsre|"
    r"aldff|aldffe|ff|dlatch|adlatch|dlatchsr|sr|mem|mem_v2|memrd|memrd_v2|memwr|"
    r"memwr_v2|meminit|meminit_v2|anyinit|anyconst|anyseq|allconst|allseq)$")
IDENTIFIER = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")
# The file list and the macro models, kept as black boxes, in the block
# layout and in the flat one of earlier commits
FILE_LISTS = (os.path.join("rtl", "bcpr", "bcpr.f"), os.path.join("rtl", "bcpr.f"))
MODEL_FOLDERS = (os.path.join("dv", "shared", "models"), os.path.join("dv", "models"))
SHOWN = 8  # differing outputs listed


def run(command, log, cwd):
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode


# SOURCE TREES
def extract(commit, target):
    os.makedirs(target)
    models = [folder for folder in MODEL_FOLDERS
              if subprocess.run(["git", "cat-file", "-e", "%s:%s" % (commit, folder)],
                                capture_output=True).returncode == 0]
    archive = subprocess.run(["git", "archive", commit, "rtl"] + models[:1], check=True,
                             capture_output=True).stdout
    subprocess.run(["tar", "-x", "-C", target], input=archive, check=True)


def plant(root, fault):
    path, old, new = fault
    full = os.path.join(root, path)
    with open(full) as handle:
        text = handle.read()
    if text.count(old) != 1:
        sys.exit("fault text occurs %d times in %s, not once" % (text.count(old), path))
    with open(full, "w") as handle:
        handle.write(text.replace(old, new))


def read_script(root, module, params, macros, frontend, netlist):
    file_list = next(path for path in FILE_LISTS if os.path.exists(os.path.join(root, path)))
    with open(os.path.join(root, file_list)) as handle:
        lines = [line.strip() for line in handle if line.strip()]
    files = [os.path.join(root, line) for line in lines if not line.startswith("+")]
    folders = [line[len("+incdir+"):] for line in lines if line.startswith("+incdir+")]
    models = []
    model_folder = next(folder for folder in MODEL_FOLDERS if os.path.isdir(os.path.join(root, folder)))
    if macros:
        models = [os.path.join(root, model_folder, name)
                  for name in sorted(os.listdir(os.path.join(root, model_folder)))]
    includes = ["-I" + os.path.join(root, folder) for folder in folders]
    define = ["-DBCPR_MACROS"] if macros else []
    if frontend == "slang":
        options = ["--single-unit"] + includes + define + files + models + ["--top", module]
        for model in models:
            options += ["--blackboxed-module", os.path.splitext(os.path.basename(model))[0]]
        for param in params:
            options += ["-G", param]
        read = ["read_slang " + " ".join(options), "hierarchy -top " + module]
    else:
        # Yosys's own Verilog frontend, for a module whose elaboration by
        # slang does not fit the memory.
        read = ["read_verilog -sv -defer %s" % " ".join(includes + define + files)]
        if models:
            read.append("read_verilog -lib " + " ".join(models))
        read.append("hierarchy -top %s%s" % (module, "".join(
            " -chparam %s %s" % tuple(param.split("=", 1)) for param in params)))
    return "\n".join(read + [
        "proc",
        "flatten",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        "async2sync",
        "dffunmap",
        "opt_clean",
        "tee -o %s.stat stat" % netlist,
        "write_rtlil %s.il" % netlist,
    ]) + "\n"


# SIGNAL SPECIFICATIONS
def sig_bits(text, widths):
    """Bits of an RTLIL signal, least significant first."""
    tokens = text.replace("{", " { ").replace("}", " } ").split()
    chunks = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        index += 1
        if token in ("{", "}"):
            continue
        if token[0] in "\\$":
            select = None
            if index < len(tokens) and tokens[index].startswith("["):
                select = tokens[index][1:-1]
                index += 1
            if select is None:
                bits = ["%s [%d]" % (token, bit) for bit in range(widths[token])]
            elif ":" in select:
                high, low = (int(value) for value in select.split(":"))
                bits = ["%s [%d]" % (token, bit) for bit in range(low, high + 1)]
            else:
                bits = ["%s [%s]" % (token, select)]
            chunks.append(bits)
        else:
            size, value = token.split("'", 1)
            chunks.append(["1'" + value[len(value) - 1 - bit] for bit in range(int(size))])
    bits = []
    for chunk in reversed(chunks):
        bits += chunk
    return bits


# REGISTER CUT
def parse_module(path):
    """The flattened module's lines, wire widths and port count, and the black boxes' ports."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    modules = {}
    boxes = set()
    name = None
    for number, line in enumerate(lines):
        if line.startswith("module "):
            name = line.split()[1]
            modules[name] = [number, number]
            before = number - 1
            while lines[before].startswith("attribute "):
                if lines[before].startswith("attribute \\blackbox "):
                    boxes.add(name)
                before -= 1
        elif line == "end":
            modules[name][1] = number
    tops = [name for name in modules if name not in boxes]
    if len(tops) != 1:
        sys.exit("%s holds %d modules after flattening" % (path, len(tops)))
    widths = {}
    ports = {}
    for name, (first, last) in modules.items():
        widths[name] = {}
        ports[name] = {}
        for line in lines[first:last]:
            words = line.split()
            if line.startswith("  wire "):
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                widths[name][words[-1]] = width
                for key in ("input", "output", "inout"):
                    if key in words:
                        ports[name][words[-1]] = (key, int(words[words.index(key) + 1]))
    first, last = modules[tops[0]]
    count = max([number for _, number in ports[tops[0]].values()] + [0])
    boxes = dict((name, dict((port, (kind, widths[name][port]))
                             for port, (kind, _) in ports[name].items())) for name in boxes)
    return lines[first:last + 1], widths[tops[0]], count, boxes


def find_registers(lines, widths, boxes, path):
    """Each flip-flop and black box as (first line, last line, parts).

    A part is a key, the signal its input q drives, the signal its output d
    takes and a width. A black box keeps its state, so its inputs are
    compared and its outputs are shared, like a register's.
    """
    registers = []
    number = 0
    while number < len(lines):
        line = lines[number]
        if not line.startswith("  cell "):
            number += 1
            continue
        kind = line.split()[1]
        end = lines.index("  end", number)
        first = number
        while lines[first - 1].startswith("  attribute "):
            first -= 1
        if kind in boxes:
            parts = []
            for text in lines[number + 1:end]:
                words = text.split(None, 2)
                if words[0] != "connect":
                    continue
                direction, width = boxes[kind][words[1]]
                key = "%s(%s).%s" % (line.split()[2][1:], kind[1:], words[1][1:])
                if direction == "input":
                    parts.append((key, None, words[2], width))
                else:
                    parts.append((key, words[2], None, width))
            registers.append((first, end, parts))
            number = end + 1
            continue
        if not kind.startswith("$"):
            sys.exit("%s: instance of %s left after flattening" % (path, kind))
        if STATE_TYPES.match(kind):
            sys.exit("%s: state cell %s left after the register mapping" % (path, kind))
        if kind == "$dff":
            body = {}
            for text in lines[number + 1:end]:
                words = text.split(None, 2)
                if words[0] in ("connect", "parameter"):
                    body[words[1]] = words[2]
            if body["\\CLK"] != "\\clk" or body["\\CLK_POLARITY"] not in ("1", "1'1"):
                sys.exit("%s: register clocked by %s" % (path, body["\\CLK"]))
            q_text = body["\\Q"]
            width = int(body["\\WIDTH"])
            if q_text.split()[0] == q_text and widths.get(q_text) == width:
                parts = [(q_text[1:], q_text, body["\\D"], width)]
            else:
                q_bits = sig_bits(q_text, widths)
                d_bits = sig_bits(body["\\D"], widths)
                parts = []
                for q_bit, d_bit in zip(q_bits, d_bits):
                    name, bit = q_bit.split()
                    parts.append(("%s:%s" % (name[1:], bit[1:-1]), q_bit, d_bit, 1))
            registers.append((first, end, parts))
        number = end + 1
    return registers


def renamed(key):
    """Keys of the new version that an old key may have become."""
    name, colon, bit = key.partition(":")
    results = []
    for match in IDENTIFIER.finditer(name):
        if not match.group().endswith("_reg"):
            results.append(name[:match.end()] + "_reg" + name[match.end():] + colon + bit)
    return results


def match_registers(old_parts, new_parts):
    new_left = dict(new_parts)
    pairs = {}
    by_rule = 0
    for key, width in old_parts.items():
        if key in new_left:
            target = key
        else:
            found = [name for name in renamed(key) if name in new_left]
            if len(found) != 1:
                continue
            target = found[0]
            by_rule += 1
        if new_left.pop(target) != width:
            sys.exit("register %s changed width" % key)
        pairs[target] = key
    old_left = sorted(set(old_parts) - set(pairs.values()))
    return pairs, old_left, sorted(new_left), by_rule


def write_cut(lines, registers, ports, numbers, module, path):
    """The module with every register cut into ports q_N and d_N, N its number."""
    drop = set()
    extra = []
    for first, last, parts in registers:
        drop.update(range(first, last + 1))
        for key, q_text, d_text, width in parts:
            number = numbers[key]
            if q_text:
                ports += 1
                extra.append("  wire width %d input %d \\q_%d" % (width, ports, number))
                extra.append("  connect %s \\q_%d" % (q_text, number))
            if d_text:
                ports += 1
                extra.append("  wire width %d output %d \\d_%d" % (width, ports, number))
                extra.append("  connect \\d_%d %s" % (number, d_text))
    output = []
    for number, line in enumerate(lines):
        if number in drop:
            continue
        if line.startswith("module "):
            line = "module \\" + module
        if line == "end":
            output += extra
        output.append(line)
    with open(path, "w") as handle:
        handle.write("\n".join(output))


# COUNTEREXAMPLE
def read_trace(path):
    """Values in the first step, by name below the miter."""
    codes = {}
    scopes = []
    with open(path) as handle:
        head, body = handle.read().split("$enddefinitions", 1)
    for words in (line.split() for line in head.split("\n")):
        if words[:1] == ["$scope"]:
            scopes.append(words[2])
        elif words[:1] == ["$upscope"]:
            scopes.pop()
        elif words[:1] == ["$var"]:
            codes[words[3]] = ".".join(scopes[1:] + [words[4]])
    values = {}
    for line in body.split("\n#")[1].split("\n")[1:]:
        words = line.split()
        if len(words) == 2 and words[0].startswith("b"):
            value, code = words[0][1:], words[1]
        elif len(words) == 1 and words[0][0] in "01xz":
            value, code = words[0][0], words[0][1:]
        else:
            continue
        if code in codes:
            values[codes[code]] = value
    return values


def show_trace(path, work, outputs):
    with open(os.path.join(work, "registers.txt")) as handle:
        keys = dict(line.split() for line in handle)
    values = read_trace(path)

    def label(port):
        kind, _, number = port.partition("_")
        if kind in ("q", "d") and number in keys:
            return ("next " if kind == "d" else "") + keys[number]
        return port

    def show(value):
        if "x" in value or len(value) < 5:
            return "%d'b%s" % (len(value), value)
        text = hex(int(value, 2))
        return text if len(text) <= 34 else "%s... (%d bits)" % (text[:34], len(value))

    print("counterexample, from %s:" % path)
    differing = []
    for name in outputs:
        old = values.get("gold." + name)
        new = values.get("gate." + name)
        if old is not None and new is not None and old != new:
            differing.append(name)
            if len(differing) <= SHOWN:
                print("  differs %s: old %s, new %s" % (label(name), show(old), show(new)))
    if len(differing) > SHOWN:
        print("  and %d more outputs differ" % (len(differing) - SHOWN))
    if not differing:
        return

    # inputs and register values in the cone of the first difference
    cone = os.path.join(work, "cone.txt")
    select = "w:gold.%s w:gate.%s %%u %%ci* i:* %%i" % (differing[0], differing[0])
    run(["yosys", "-q", "-p", "read_rtlil named.il; select -write %s %s" % (cone, select)],
        os.path.join(work, "cone.log"), work)
    with open(cone) as handle:
        inputs = sorted(line.strip().split("/", 1)[1] for line in handle if line.strip())
    print("  the inputs and registers that %s depends on:" % label(differing[0]))
    for name in inputs:
        if name in values:
            print("    %s = %s" % (label(name[3:]), show(values[name])))


def prove(work, name, engine, timeout):
    with open(os.path.join(work, name + ".sby"), "w") as handle:
        handle.write("\n".join([
            "[options]", "mode prove", "depth 1", "timeout %d" % timeout, "",
            "[engines]", engine, "",
            "[script]", "read_rtlil %s.il" % name, "prep -top miter", "",
            "[files]", os.path.join(work, name + ".il"), "",
        ]))
    run(["sby", "-f", name + ".sby"], os.path.join(work, name + "_sby.log"), work)
    try:
        with open(os.path.join(work, name, "status")) as handle:
            return handle.read().split()[0]
    except (OSError, IndexError):
        return "ERROR"


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("base", help="commit of the old version")
    parser.add_argument("module")
    parser.add_argument("params", nargs="*", help="NAME=VALUE of the module")
    parser.add_argument("--new", help="commit of the new version, default this checkout")
    parser.add_argument("--macros", action="store_true",
                        help="the macro build, with the macros as black boxes")
    parser.add_argument("--fault", nargs=3, metavar=("FILE", "OLD", "NEW"),
                        help="plant a fault in the copy of the new version")
    parser.add_argument("--frontend", choices=("slang", "verilog"), default="slang")
    parser.add_argument("--engine", default="smtbmc yices")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds of the solver")
    parser.add_argument("--build", default="build/rewrite")
    args = parser.parse_args()

    tag = "_".join([args.module] + [param.replace("=", "") for param in args.params])
    if args.macros:
        tag += "_macros"
    if args.frontend != "slang":
        tag += "_" + args.frontend
    if args.fault:
        tag += "_fault"
    work = os.path.abspath(os.path.join(args.build, tag))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    started = time.time()

    # OLD AND NEW VERSIONS
    extract(args.base, os.path.join(work, "old"))
    if args.new:
        extract(args.new, os.path.join(work, "new"))
    else:
        shutil.copytree("rtl", os.path.join(work, "new", "rtl"))
        shutil.copytree(MODEL_FOLDERS[0], os.path.join(work, "new", MODEL_FOLDERS[0]))
    if args.fault:
        plant(os.path.join(work, "new"), args.fault)

    # FLATTENED NETLISTS
    netlists = {}
    for side in ("old", "new"):
        script = os.path.join(work, side + ".ys")
        with open(script, "w") as handle:
            handle.write(read_script(os.path.join(work, side), args.module, args.params,
                                     args.macros, args.frontend, os.path.join(work, side)))
        if run(["yosys", "-q", "-s", script], os.path.join(work, side + ".log"), work) != 0:
            print("%s: reading the %s version failed, see %s.log" % (tag, side, side))
            return 1
        netlists[side] = parse_module(os.path.join(work, side + ".il"))

    # REGISTER MATCHING
    found = {}
    for side, (lines, widths, _, boxes) in netlists.items():
        found[side] = find_registers(lines, widths, boxes, side)
    parts = {side: dict((key, width) for _, _, chunk in found[side] for key, _, _, width in chunk)
             for side in found}
    pairs, old_left, new_left, by_rule = match_registers(parts["old"], parts["new"])
    if old_left or new_left:
        print("%s: registers without a partner, old %s, new %s, NOT PROVED"
              % (tag, old_left[:10], new_left[:10]))
        return 1
    bits = sum(width for key, width in parts["old"].items() if "(" not in key)
    macro_ports = len([key for key in parts["old"] if "(" in key])
    print("%s: %d register bits and %d macro ports matched in %d groups, %d by the _reg rule"
          % (tag, bits, macro_ports, len(pairs), by_rule))

    # MITER
    numbers = dict((key, number) for number, key in enumerate(sorted(parts["old"])))
    with open(os.path.join(work, "registers.txt"), "w") as handle:
        for key in sorted(numbers, key=numbers.get):
            handle.write("%d %s\n" % (numbers[key], key))
    for side in ("old", "new"):
        lines, _, ports, _ = netlists[side]
        if side == "new":
            numbers = dict((new, numbers[old]) for new, old in pairs.items())
        write_cut(lines, found[side], ports, numbers, side, os.path.join(work, side + "_cut.il"))
    with open(os.path.join(work, "miter.ys"), "w") as handle:
        handle.write("\n".join([
            "read_rtlil old_cut.il",
            "read_rtlil new_cut.il",
            "miter -equiv -flatten -make_assert old new miter",
            "hierarchy -top miter",
            "tee -o miter_full.stat stat",
            "opt -fast -keepdc",
            "write_rtlil named.il",
            "opt_expr -fine -keepdc",
            "opt_clean -purge",
            "tee -o miter.stat stat",
            "write_rtlil miter.il",
        ]) + "\n")
    if run(["yosys", "-q", "-s", "miter.ys"], os.path.join(work, "miter.log"), work) != 0:
        print("%s: the miter was not built (ports differ?), see miter.log" % tag)
        return 1
    sizes = []
    for name in ("miter_full.stat", "miter.stat"):
        with open(os.path.join(work, name)) as handle:
            sizes.append(re.findall(r"^\s+(\d+) cells$", handle.read(), re.M)[0])
    print("%s: miter of %s cells, %s after merging equal logic" % (tag, sizes[0], sizes[1]))

    # PROOF
    status = prove(work, "miter", args.engine, args.timeout)
    if status == "FAIL":
        # The proof ran on the miter without its internal names, so the
        # counterexample is found again on the named one.
        prove(work, "named", args.engine, args.timeout)
        outputs = [line.split()[-1][1:] for line in netlists["old"][0] if " output " in line]
        outputs += ["d_%d" % number for number in range(len(parts["old"]))]
        show_trace(os.path.join(work, "named", "engine_0", "trace.vcd"), work, outputs)
    elapsed = time.time() - started
    verdict = "PROVED EQUAL" if status == "PASS" else "NOT PROVED (%s)" % status
    print("%s: %s in %.0f s, see %s" % (tag, verdict, elapsed, work))
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
