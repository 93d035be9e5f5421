#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys

# FAULT OPERATORS, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    (">=", ">"),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
    ("<<", ">>"),
    (">>", "<<"),
]

ASSIGNMENT = re.compile(r"(?<![<>=!])<=|(?<![<>=!])=(?!=)")

CONTROL_WORDS = re.compile(
    r"valid|ready|first|last|count|credit|state|busy|idle|pending|full|empty|"
    r"start|done|release|admit|slot|ptr|abort|orphan|bank|capture|armed|"
    r"window|legal|req|ack|sel|enable|en\b|_en_|rst_n|event|evt_|irq|tlast|"
    r"tvalid|tready|pready|pslverr|phase|commit|swap|room|head|ptr|wait|_ok|index|"
    r"addr|row|select|mapped|left|lead|beats|rd_|wr_|drain|stage|seq|next = ")


def candidate_lines(path):
    lines = []
    in_block_comment = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if in_block_comment:
                if "*/" in stripped:
                    in_block_comment = False
                continue
            if stripped.startswith("/*"):
                in_block_comment = "*/" not in stripped
                continue
            if not stripped or stripped.startswith("//") or stripped.startswith("`"):
                continue
            if re.match(r"(input|output|wire|reg|localparam|parameter|integer|genvar|module|endmodule|"
                        r"end|begin|else|default|case|endcase|generate|endgenerate|\)|\.)\b", stripped):
                continue
            code = stripped.split("//")[0]
            # Faults go into the expression: the right-hand side of an
            # assignment, or the condition of an if.
            if code.startswith("for ") or code.startswith("for("):
                continue
            if re.match(r"(else\s+)?if\s*\(", code):
                start = code.index("(")
            else:
                assignment = ASSIGNMENT.search(code)
                if assignment is None:
                    continue
                start = assignment.end()
            expression = code[start:]
            operator = None
            for old, new in OPERATORS:
                if old in expression:
                    operator = (old, new)
                    break
            if operator is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "datapath"
            lines.append((path, number, code.rstrip(), operator, kind, start))
    return lines


def shuf(items, seed, count):
    if not items:
        return []
    source = os.path.join(os.environ.get("TMPDIR", "/tmp"), "bcpr_mutant_seed")
    with open(source, "wb") as handle:
        block = hashlib.sha256(seed.encode()).digest()
        for _ in range(4096):
            handle.write(block)
            block = hashlib.sha256(block).digest()
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input=text, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", default="bcpr", help="the block whose table grows, dv/BLOCK/mutants")
    parser.add_argument("--table")
    parser.add_argument("--seed", help="default BLOCK-mutants-N, N the first new row")
    parser.add_argument("--unit", action="append", required=True,
                        help="UNIT=COUNT=TEST=FILE[,FILE...][=CONTROL], CONTROL the control rows "
                        "among COUNT, half by default")
    args = parser.parse_args()
    if args.table is None:
        args.table = os.path.join("dv", args.block, "mutants", "mutants.tsv")

    # A draw only adds rows, numbered after the last one, and never takes a
    # line that is already in the table.
    header = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    if rows and rows[0] != header:
        sys.exit("%s does not start with the table header" % args.table)
    next_id = 1 + max([int(row[0]) for row in rows[1:]] or [0])
    seed = args.seed or "%s-mutants-%d" % (args.block, next_id)
    taken = {(row[3], row[5].strip()) for row in rows[1:]}

    added = []
    for spec in args.unit:
        unit, count, test, files = spec.split("=", 3)
        count = int(count)
        control_count = (count + 1) // 2
        if "=" in files:
            files, control_count = files.split("=")
            control_count = int(control_count)
        pool = []
        for path in files.split(","):
            pool.extend(line for line in candidate_lines(path) if (line[0], line[2].strip()) not in taken)
        control = [line for line in pool if line[4] == "control"]
        datapath = [line for line in pool if line[4] == "datapath"]
        drawn = shuf(control, seed + unit + "c", control_count)
        drawn += shuf(datapath, seed + unit + "d", count - len(drawn))
        if len(drawn) < count:
            sys.exit("only %d candidate lines for %s" % (len(drawn), unit))
        for path, number, code, (old, new), kind, start in drawn:
            mutated = code[:start] + code[start:].replace(old, new, 1)
            added.append([str(next_id), unit, kind, path, str(number), code, mutated, test])
            taken.add((path, code.strip()))
            next_id += 1

    with open(args.table, "a") as handle:
        if not rows:
            handle.write("\t".join(header) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
            print("added row " + " | ".join(row))


if __name__ == "__main__":
    sys.exit(main())
