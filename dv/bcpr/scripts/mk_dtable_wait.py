#!/usr/bin/env python3

import argparse
import random
import sys

# REGISTERS AND D TABLE
REG_CTRL = 0x04
REG_WINDOW = 0x08
REG_COMMIT = 0x0C
REG_SEG_IN = 0x20
REG_SEG_OUT = 0x24
D_BASE = 0x20000
D_ROWS = 32
D_COMPONENTS = 8
D_SLOTS = 5
TAP_MASK = 0xFFFF
EV_BANK_INVALID = 1 << 6

# MODES
S1_EN = 1 << 0
NSUB_FOUR = 3 << 2
P32 = 1 << 4
ND5 = 1 << 5
COMMIT_REQUEST = 1 << 0
WINDOW_START = 250
WINDOW_LENGTH = 1548

# SCHEDULE
# Each train of accesses starts 3,800 cycles after its segment's last beat,
# ahead of the window's first table read, and its 260 accesses outlast the
# window.
FREE_ACCESSES = 24
WINDOWS_ALONE = 7
ACCESSES_PER_WINDOW = 260
QUIET_CYCLES = 3800
HELD_WINDOWS = 3
HOLD_CYCLES = 5000
ACCESSES_AFTER_HOLD = 360
SYMBOLS = 2048
MAX_PHASE = 32
PILOT_ENTRIES = 256
UPPER_BITS_SHARE = 0.25

HEADER = """\
# D table reads and writes on the shadow bank while windows of 1,548 symbols
# pass stage 2 at LANES 1. No swap is made, so every window runs bypassed and
# still reads the table's one port on each of its symbols.
"""

ALONE = """\
# One window at a time. An access with the port free takes seven cycles, and
# the accesses start one cycle later for each window, so one of the seven
# windows meets an access on its first table read.
"""

HELD = """\
# Three segments queued behind a held sink. Once it is released the last two
# windows pass stage 2 as close together as the output credit allows, and each
# access is served in the gap after the window it met.
"""


class Case:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.lines = []
        self.shadow = {}
        self.segments = 0

    def write(self, address, data):
        self.lines.append(f"apb_write {address:05x} {data:08x} 0")

    def read(self, address, data):
        self.lines.append(f"apb_read {address:05x} {data:08x} ffffffff 0")

    def comment(self, text):
        self.lines.extend(text.splitlines())

    def blank(self):
        self.lines.append("")

    def send(self):
        pindex = self.rng.randrange(PILOT_ENTRIES)
        phase = self.rng.randrange(MAX_PHASE)
        self.lines.append(f"send {self.segments} {pindex} {phase} {SYMBOLS}")
        self.segments += 1

    def wait_sent(self):
        self.lines.append(f"wait_sent {self.segments - 1} {SYMBOLS}")

    # Half of the accesses read a word written before. A read returns the
    # tap only, because the upper half of a D word always reads as zero.
    def access(self):
        if self.shadow and self.rng.random() < 0.5:
            address = self.rng.choice(sorted(self.shadow))
            self.read(address, self.shadow[address])
            return
        row = self.rng.randrange(D_ROWS)
        component = self.rng.randrange(D_COMPONENTS)
        source = self.rng.randrange(D_COMPONENTS)
        slot = self.rng.randrange(D_SLOTS)
        address = D_BASE + 4 * (row * 512 + component * 64 + source * 8 + slot)
        data = self.rng.randrange(1 << 16)
        if self.rng.random() < UPPER_BITS_SHARE:
            data |= self.rng.randrange(1, 1 << 16) << 16
        self.write(address, data)
        self.shadow[address] = data & TAP_MASK

    def accesses(self, count):
        for _ in range(count):
            self.access()


def build(seed):
    case = Case(seed)
    case.comment(f"# Written by dv/bcpr/scripts/mk_dtable_wait.py --seed {seed}, not by hand.")
    case.comment(HEADER)
    case.blank()

    case.comment("# stage 1 alone and the longest window, legal for every phase")
    case.write(REG_CTRL, S1_EN | NSUB_FOUR | P32 | ND5)
    case.write(REG_WINDOW, (WINDOW_LENGTH << 16) | WINDOW_START)
    case.write(REG_COMMIT, COMMIT_REQUEST)
    case.blank()

    case.comment("# shadow words with the port free")
    case.accesses(FREE_ACCESSES)
    case.blank()

    case.comment(ALONE)
    for window in range(WINDOWS_ALONE):
        case.send()
        case.wait_sent()
        case.lines.append(f"cycles {QUIET_CYCLES + window}")
        case.accesses(ACCESSES_PER_WINDOW)
        case.blank()

    case.comment(HELD)
    case.lines.append("sink_hold 1")
    for _ in range(HELD_WINDOWS):
        case.send()
    case.wait_sent()
    case.lines.append(f"cycles {HOLD_CYCLES}")
    case.lines.append("sink_hold 0")
    case.accesses(ACCESSES_AFTER_HOLD)
    case.lines.append("wait_done")
    case.blank()

    case.comment("# every word read back once more")
    for address in sorted(case.shadow):
        case.read(address, case.shadow[address])

    # Every segment is admitted with BANK_VALID clear, since no swap was made.
    case.lines.append(f"check_events {EV_BANK_INVALID:x}")
    case.read(REG_SEG_IN, case.segments)
    case.read(REG_SEG_OUT, case.segments)
    return case.lines


def main():
    parser = argparse.ArgumentParser(
        description="Write the dtable_wait case: shadow D table accesses against long windows.")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="case file to write (default: standard output)")
    args = parser.parse_args()

    text = "\n".join(build(args.seed)) + "\n"
    if args.out:
        with open(args.out, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)


if __name__ == "__main__":
    main()
