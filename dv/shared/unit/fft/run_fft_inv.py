#!/usr/bin/env python3
"""Inverse FFT core against the bit-accurate model and NumPy, at LANES 1 and 4."""
import argparse
import math
import os
import random
import re
import subprocess
import sys

import numpy as np

import fft_model as model

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", "..", ".."))
RTL = os.path.join(ROOT, "rtl", "shared")
SOURCES = [
    "bcpr_fft_inv.v", "bcpr_fft_inv_twiddle.v", "bcpr_fft_dit_lanes.v", "bcpr_fft_dit_stage.v",
    "bcpr_fft_dit_w8.v", "bcpr_fft_dit_ctrl.v", "bcpr_fft_delay.v", "bcpr_fft_round.v",
    "bcpr_cmul3.v", "bcpr_twiddle_rom.v", "bcpr_fifo_pr.v", "bcpr_ram_sp.v",
]
# The shared FFT checker adds the delay memory and core framing assertions.
CHECKERS = [os.path.join(ROOT, "dv", "shared", "bind", name)
            for name in ("bcpr_fft_checker.sv", "bcpr_fft_inv_checker.sv")]
LATENCY = {1: 2090, 4: 554}
POINTS = model.POINTS
WIDTH = 24
TOP = (1 << (WIDTH - 1)) - 1
BOTTOM = -(1 << (WIDTH - 1))

# NUMPY BOUND
# Every rounding adds at most half an LSB per component, 0.71 in magnitude,
# and each later stage maps the error energy like the signal's, halving it.
# With the eleven butterfly roundings and the three twiddle roundings this
# bounds the RMS error at 0.71 (sum over stages of 2^(-k/2)) = 2.7 LSB. The
# 16-bit twiddles and K are within 4.4e-5 and 2.1e-5 of the exact factors,
# which adds at most 3 x 4.4e-5 + 3 x 2.1e-5 = 2e-4 of the output RMS. The
# bound holds only without saturation. No stage raises the largest magnitude
# beyond rounding, so blocks whose parts stay within 0.7 of full scale
# (magnitude below 0.99) are compared, and full-scale blocks only bit for
# bit.
ROUNDING_RMS = 2.8
RELATIVE_RMS = 2e-4


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def block_impulse(rng, position=None):
    position = rng.randrange(POINTS) if position is None else position
    block = [(0, 0)] * POINTS
    block[position] = (TOP, -TOP // 3)
    return block


def block_tone(rng):
    """A tone across the spectrum, given in the core's bit-reversed input order."""
    amp = 0.45 * (1 << (WIDTH - 1))
    freq = rng.randrange(1, POINTS)
    phase = rng.random() * 2 * math.pi
    natural = [(int(round(amp * math.cos(2 * math.pi * freq * k / POINTS + phase))),
                int(round(amp * math.sin(2 * math.pi * freq * k / POINTS + phase)))) for k in range(POINTS)]
    return [natural[model.bitrev(p)] for p in range(POINTS)]


def block_random(rng, scale=0.25):
    amp = int(scale * (1 << (WIDTH - 1)))
    return [(rng.randint(-amp, amp), rng.randint(-amp, amp)) for _ in range(POINTS)]


def block_full_scale(rng):
    return [(rng.choice((BOTTOM, TOP)), rng.choice((BOTTOM, TOP))) for _ in range(POINTS)]


def block_most_negative(rng):
    """Full-scale block that brings (-2^23, -2^23) to a j operand of every j stage.

    A run of 2^k equal codes reaches the head of its run unchanged through the
    stages below k, because every factor on that path is 1 and every twiddle
    there has q = 0. The difference of a run of -2^23 and a run of 2^23 - 1 is
    a rounding tie that lands on -2^23, at a position that the next stage
    multiplies by j. Each pair of runs below targets one j stage (stages 1,
    3, 6 and 9) or the j factor of one W8 stage (4, 7 and 10)."""
    block = block_full_scale(rng)
    runs = [(2, 1), (24, 4), (48, 8), (128, 64), (448, 32), (512, 256), (1024, 512)]
    for start, length in runs:
        for p in range(start, start + length):
            block[p] = (BOTTOM, BOTTOM)
        for p in range(start + length, start + 2 * length):
            block[p] = (TOP, TOP)
    return block


def block_ties(rng):
    """Impulses that reach each general twiddle as (8,192 k, 0) for odd k.

    An impulse v at the start of a run of 2^G points, with every other point
    of the run zero, spreads to v / 2^G on all of them by stage G - 1 with no
    rounding, because the factors it meets there are 1 or apply to zeros.
    The twiddle before stage G then multiplies 8,192 k by E(q), whose odd
    parts give a product exactly halfway between two multiples of 2^14. The
    runs start where q is not zero, and k varies so that both the kept and
    the raised ties occur. The rest of the block is full scale."""
    block = block_full_scale(rng)
    plan = [(256, 8, 1), (512, 8, 3)]
    plan += [(32 * j, 5, 2 * j - 1) for j in range(1, 8)]
    plan += [(768 + 4 * j, 2, 2 * j + 1) for j in range(64) if (768 + 4 * j) & 0x1C]
    for start, group, odd in plan:
        for p in range(start, start + (1 << group)):
            block[p] = (0, 0)
        block[start] = ((odd << 13) << group, 0)
    return block


def make_blocks(rng, count, directed):
    makers = [
        ("impulse0", lambda: block_impulse(rng, 0)),
        ("impulse", lambda: block_impulse(rng)),
        ("tone", lambda: block_tone(rng)),
        ("random", lambda: block_random(rng)),
        ("fullscale", lambda: block_full_scale(rng)),
        ("random", lambda: block_random(rng, 0.7)),
    ]
    chosen = [makers[i % len(makers)] for i in range(count)]
    if directed:
        chosen[1] = ("mostneg", lambda: block_most_negative(rng))
        chosen[2] = ("ties", lambda: block_ties(rng))
    return [kind for kind, _ in chosen], [make() for _, make in chosen]


def saturates(kind):
    return kind in ("fullscale", "mostneg", "ties")


def run_case(lanes, transforms, gap, block_gap, seed, blocks, workdir, directed):
    """Transform t of a run takes its own blocks, drawn with seed + 1,000 t."""
    sets = [make_blocks(random.Random(seed + 1000 * t), blocks, directed) for t in range(transforms)]
    mask = (1 << WIDTH) - 1
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "fft_in.hex"), "w") as handle:
        for index in range(blocks):
            for p in range(POINTS):
                word = 0
                for t, (_, data) in enumerate(sets):
                    re_part, im_part = data[index][p]
                    word |= (((im_part & mask) << WIDTH) | (re_part & mask)) << (2 * WIDTH * t)
                handle.write("%x\n" % word)
    command = [
        os.path.join(ROOT, "tools", "sim"), "--seed", str(seed), "--random-init", str(seed),
        "--top", "tb_fft_inv", "-I", RTL,
        "-D", "FFT_LANES=%d" % lanes, "-D", "FFT_BLOCKS=%d" % blocks,
        "-D", "FFT_TRANSFORMS=%d" % transforms, "-D", "FFT_LATENCY=%d" % LATENCY[lanes],
        "+GAP=%d" % gap, "+BLOCK_GAP=%d" % block_gap,
    ] + [os.path.join(RTL, name) for name in SOURCES] + CHECKERS + [os.path.join(HERE, "tb_fft_inv.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    with open(os.path.join(workdir, "sim.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    name = "inv L%d T%d gap%d blockgap%d seed%d" % (lanes, transforms, gap, block_gap, seed)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        print("FAIL %s: simulation failed" % name)
        return False, {}
    with open(os.path.join(workdir, "fft_out.hex")) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    if len(words) != blocks * POINTS:
        print("FAIL %s: %d output points, expected %d" % (name, len(words), blocks * POINTS))
        return False, {}
    ok = True
    notes = []
    for t, (kinds, data) in enumerate(sets):
        for index, block in enumerate(data):
            got = [(to_signed(w >> (2 * WIDTH * t), WIDTH), to_signed(w >> (2 * WIDTH * t + WIDTH), WIDTH))
                   for w in words[index * POINTS:(index + 1) * POINTS]]
            expected = model.fft_inverse(block)
            wrong = [p for p in range(POINTS) if tuple(got[p]) != tuple(expected[p])]
            if wrong:
                ok = False
                p = wrong[0]
                print("  transform %d block %d (%s): %d points differ from the model, first %d got %s "
                      "expected %s" % (t, index, kinds[index], len(wrong), p, got[p], tuple(expected[p])))
            if saturates(kinds[index]):
                notes.append("%s bit-exact only" % kinds[index])
                continue
            natural = np.array([complex(*block[model.bitrev(p)]) for p in range(POINTS)])
            reference = np.fft.ifft(natural)
            error = np.array([complex(*v) for v in got]) - reference
            rms_error = math.sqrt(np.mean(np.abs(error) ** 2))
            rms_reference = math.sqrt(np.mean(np.abs(reference) ** 2))
            bound = ROUNDING_RMS + RELATIVE_RMS * rms_reference
            if rms_error > bound:
                ok = False
                print("  transform %d block %d (%s): RMS error %.2f against NumPy above the bound %.2f"
                      % (t, index, kinds[index], rms_error, bound))
            notes.append("%s rms %.2f (bound %.2f)" % (kinds[index], rms_error, bound))
    print("%s %s: %d blocks" % ("PASS" if ok else "FAIL", name, blocks * transforms))
    print("  " + ", ".join(notes))
    return ok, parse_cover(result.stdout)


COVER = re.compile(r"^cover (\S+) (\S+) hits (\d+)$", re.M)
# four j stages with four quadrants and the most negative code, three W8
# stages with three factors in four quadrants and the most negative code
# under j, and two tie points for each of the eleven stages and three twiddles
COVER_POINTS = 4 * 5 + 3 * (3 * 4 + 1) + 2 * (11 + 3)


def parse_cover(text):
    hits = {}
    for scope, point, count in COVER.findall(text):
        key = (re.sub(r"^.*?u_dut\.", "", scope), point)
        hits[key] = hits.get(key, 0) + int(count)
    return hits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "fft", "inverse"))
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--lanes", type=int, choices=(1, 4), action="append")
    args = parser.parse_args()
    lanes_list = args.lanes or [4, 1]
    cases = []
    for lanes in lanes_list:
        # lanes, transforms, input gap percent, longest gap between blocks, seed, blocks, directed
        cases.append((lanes, 1, 0, 0, 1, 6, True))
        cases.append((lanes, 2, 30, 0, 2, 6, False))
        if not args.quick:
            cases.append((lanes, 2, 10, 3000, 3, 6, True))
            cases.append((lanes, 1, 60, 50, 4, 6, False))
    passed = failed = 0
    cover = {lanes: {} for lanes in lanes_list}
    for lanes, transforms, gap, block_gap, seed, blocks, directed in cases:
        workdir = os.path.join(args.work, "l%d_s%d" % (lanes, seed))
        ok, hits = run_case(lanes, transforms, gap, block_gap, seed, blocks, workdir, directed)
        for key, count in hits.items():
            cover[lanes][key] = cover[lanes].get(key, 0) + count
        passed += ok
        failed += not ok
    for lanes in lanes_list:
        points = cover[lanes]
        missed = sorted("%s %s" % key for key, count in points.items() if count == 0)
        if len(points) != COVER_POINTS or missed:
            failed += 1
            print("FAIL cover LANES %d: %d points of %d, %d missed"
                  % (lanes, len(points), COVER_POINTS, len(missed)))
            for line in missed:
                print("  missed " + line)
        else:
            passed += 1
            print("PASS cover LANES %d: all %d points hit" % (lanes, len(points)))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
