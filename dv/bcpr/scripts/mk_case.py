#!/usr/bin/env python3
"""Build a case directory from a hand-written scenario whose segments all run bypassed.

Every segment admitted before the first bank swap after reset runs with both
stages bypassed, so its window is 4x the input with the pilot flags of the
committed P. No segment may therefore be sent once a swap was requested.
"""

import argparse
import os
import random
import shutil
import sys

NFFT = 2048
CTRL_RESET = 0x3F
WINDOW_RESET = 0x05A0_0130


def strip(line):
    return line.split("#", 1)[0].split()


def bypass_window(symbols, ctrl, window, phase):
    start = window & 0x7FF
    length = (window >> 16) & 0x7FF
    period = 32 if ctrl & 0x10 else 16
    subcarriers = ((ctrl >> 2) & 3) + 1
    padded = symbols + [[(0, 0)] * 8] * (NFFT - len(symbols))
    words = []
    for k in range(start, start + length):
        flags = 0xFF if k >= phase and (k - phase) % period == 0 else 0
        word = flags
        for c in reversed(range(8)):
            re, im = padded[k][c] if c // 2 < subcarriers else (0, 0)
            word = (word << 24) | (((4 * im) & 0xFFF) << 12) | ((4 * re) & 0xFFF)
        words.append(word)
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    shutil.copyfile(args.scenario, os.path.join(args.out, "scenario.txt"))

    ctrl, window = CTRL_RESET, WINDOW_RESET
    staged_ctrl, staged_window = CTRL_RESET, WINDOW_RESET
    pending = None
    inputs, windows, expected = [], [], []

    with open(args.scenario) as handle:
        for number, line in enumerate(handle, 1):
            fields = strip(line)
            if not fields:
                continue
            command = fields[0]
            if command == "apb_write":
                addr, data, err = int(fields[1], 16), int(fields[2], 16), int(fields[3], 16)
                strobes = int(fields[4], 16) if len(fields) > 4 else 0xF
                if err or strobes != 0xF:
                    continue
                if addr == 0x04:
                    staged_ctrl = data & 0x3F
                elif addr == 0x08:
                    staged_window = data & 0x07FF_07FF
                elif addr == 0x0C and data & 1:
                    pending = (staged_ctrl, staged_window, bool(data & 2))
            elif command in ("reset", "apb_reset"):
                ctrl, window = CTRL_RESET, WINDOW_RESET
                staged_ctrl, staged_window = CTRL_RESET, WINDOW_RESET
                pending = None
            elif command == "send":
                idx, _pindex, phase, nsym = (int(v) for v in fields[1:5])
                if pending:
                    ctrl, window, swap = pending
                    pending = None
                    if swap:
                        sys.exit(f"line {number}: after a swap the segments run their stages")
                # half scale keeps S / 16 below 32,767, so INT_SAT stays clear
                symbols = [
                    [(rng.randrange(-256, 256), rng.randrange(-256, 256)) for _ in range(8)]
                    for _ in range(nsym)
                ]
                for symbol in symbols:
                    word = 0
                    for c in reversed(range(8)):
                        re, im = symbol[c]
                        word = (word << 20) | ((im & 0x3FF) << 10) | (re & 0x3FF)
                    inputs.append(word)
                block = bypass_window(symbols, ctrl, window, phase)
                windows.append((idx, len(block)))
                expected.extend(block)

    def write(name, lines):
        with open(os.path.join(args.out, name), "w") as handle:
            handle.writelines(line + "\n" for line in lines)

    write("input.hex", [f"{w:040x}" for w in inputs])
    write("windows.txt", [f"{i} {n}" for i, n in windows])
    write("expected.hex", [f"{w:050x}" for w in expected])
    write("expected_y.hex", [f"{w:050x}" for w in expected])
    write("meta.txt", [f"seed {args.seed}", f"scenario {os.path.basename(args.scenario)}",
                       f"segments {len(windows)}"])


if __name__ == "__main__":
    main()
