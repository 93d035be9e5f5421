#!/usr/bin/env python3
"""Inverse FFT core against the bit-accurate model and NumPy, at LANES 1, 2, 4 and 8."""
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
# The shared FFT checker adds the delay memory and core framing assertions.
CHECKERS = [os.path.join(ROOT, "dv", "shared", "bind", name)
            for name in ("bcpr_fft_checker.sv", "bcpr_fft_inv_checker.sv")]
LATENCY = {1: 2094, 2: 1070, 4: 558, 8: 302}
POINTS = model.POINTS
WIDTH = 24
TOP = (1 << (WIDTH - 1)) - 1
BOTTOM = -(1 << (WIDTH - 1))



def shared_sources():
    with open(os.path.join(RTL, "shared.f")) as handle:
        names = [line.strip() for line in handle if line.strip().endswith(".v")]
    return [os.path.join(ROOT, name) for name in names]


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
    """Full-scale block that brings (-2^23, -2^23) to a second operand of every j and rotation stage.

    A run of 2^k equal codes reaches the head of its run unchanged through the
    stages below k, because every factor on that path is 1 and every twiddle
    there has q = 0. The difference of a run of -2^23 and a run of 2^23 - 1
    is a rounding tie that lands on -2^23 at the head of the second run, which
    stage k + 1 then multiplies by j when the run starts where bit k + 1 is
    set. The pairs of runs below serve stages 1, 2, 3, 5, 6, 7, 9 and 10."""
    block = block_full_scale(rng)
    for k in (0, 1, 2, 4, 5, 6, 8, 9):
        length = 1 << k
        start = 2 * length
        for p in range(start, start + length):
            block[p] = (BOTTOM, BOTTOM)
        for p in range(start + length, start + 2 * length):
            block[p] = (TOP, TOP)
    return block


def spread_target(block, stage, group, value):
    """One run that reaches stage STAGE as value / 2^(STAGE - GROUP) on every second operand.

    A run of 2^GROUP equal codes at a start whose bits GROUP to STAGE - 1 are
    clear and whose bit STAGE is set reaches the head of the run unchanged.
    Every other point from the start down to the last multiple of
    2^(STAGE + 1) is zero, so the stages from GROUP on halve it onto the
    2^(STAGE - GROUP) heads that stage STAGE pairs with zero first operands,
    and those heads carry every factor of the stage."""
    base = {2: 0, 3: 16, 6: 128, 7: 256, 10: 0}[stage]
    start = base + (1 << stage)
    for p in range(base, base + (2 << stage)):
        block[p] = (0, 0)
    for p in range(start, start + (1 << group)):
        block[p] = value


def block_ties(rng):
    """Ties in the rounding after every W8 and W16 factor.

    Each second operand arrives as (16,384, 0) with a zero first operand, so
    its products with C and K are odd multiples of 2^14 and t / 2^15 is a
    tie. The sum keeps C / 2 and K / 2 at the even floor and the difference
    raises their negatives from an odd one. The rest of the block is full
    scale."""
    block = block_full_scale(rng)
    for stage, group in ((2, 0), (3, 0), (6, 4), (7, 4)):
        spread_target(block, stage, group, (16384 << (stage - group), 0))
    return block


def block_late_ties(rng):
    """The ties of stage 10, from a run of 256 points (65,536, 0) after 1,024 zeros."""
    block = [(0, 0)] * POINTS
    spread_target(block, 10, 8, (65536, 0))
    del rng
    return block


def block_twiddle_ties(rng):
    """Impulses that reach each general twiddle as (8,192 k, 0) for odd k.

    An impulse v at the start of a run of 2^G points, with every other point
    of the run zero, spreads to v / 2^G on all of them by stage G - 1 with no
    rounding, because the factors it meets there are 1 or apply to zeros.
    The twiddle before stage G then multiplies 8,192 k by E(q), whose odd
    parts give a product exactly halfway between two multiples of 2^14. The
    runs start where q is not zero, and k varies so that both the kept and
    the raised ties occur."""
    block = block_full_scale(rng)
    plan = [(256, 8, 1), (1536, 8, -3)]
    plan += [(512 + 16 * j, 4, 2 * j - 1) for j in range(1, 16)]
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
        chosen = [
            ("mostneg", lambda: block_most_negative(rng)),
            ("ties", lambda: block_ties(rng)),
            ("lateties", lambda: block_late_ties(rng)),
            ("twiddleties", lambda: block_twiddle_ties(rng)),
        ] + chosen
    return [kind for kind, _ in chosen], [make() for _, make in chosen]


def saturates(kind):
    return kind in ("fullscale", "mostneg", "ties", "lateties", "twiddleties")


def run_case(lanes, transforms, gap, block_gap, seed, blocks, workdir, directed):
    """Transform t of a run takes its own blocks, drawn with seed + 1,000 t."""
    sets = [make_blocks(random.Random(seed + 1000 * t), blocks, directed) for t in range(transforms)]
    blocks = len(sets[0][1])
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
        "--random-part", "bcpr_fft_inv", "--top", "tb_fft_inv", "-I", RTL,
        "-D", "FFT_LANES=%d" % lanes, "-D", "FFT_BLOCKS=%d" % blocks,
        "-D", "FFT_TRANSFORMS=%d" % transforms, "-D", "FFT_LATENCY=%d" % LATENCY[lanes],
        "+GAP=%d" % gap, "+BLOCK_GAP=%d" % block_gap,
    ] + shared_sources() + CHECKERS + [os.path.join(HERE, "tb_fft_inv.sv")]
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
            expected = model.fft_inverse(block, WIDTH)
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
            bound = model.inverse_rms_bound(rms_reference)
            if rms_error > bound:
                ok = False
                print("  transform %d block %d (%s): RMS error %.2f against NumPy above the bound %.2f"
                      % (t, index, kinds[index], rms_error, bound))
            notes.append("%s rms %.2f (bound %.2f)" % (kinds[index], rms_error, bound))
    print("%s %s: %d blocks" % ("PASS" if ok else "FAIL", name, blocks * transforms))
    print("  " + ", ".join(notes))
    return ok, parse_cover(result.stdout)


COVER = re.compile(r"^cover (\S+) (\S+) hits (\d+)$", re.M)
# three j stages with four quadrants and the most negative code, three W8
# stages with three factors in four quadrants, two W16 stages with seven,
# each rotation stage with the quadrants and the most negative code of its
# rotated operands, and two tie points for each of the eleven stages and two
# twiddles
COVER_POINTS = 3 * 5 + 3 * 3 * 4 + 2 * 7 * 4 + 5 * 5 + 2 * (11 + 2)


def parse_cover(text):
    hits = {}
    for scope, point, count in COVER.findall(text):
        key = re.sub(r"^.*?u_dut\.", "", scope)
        key = (re.sub(r"g_(lane|pair|path)\[\d+\]\.", "", key), point)
        hits[key] = hits.get(key, 0) + int(count)
    return hits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default=os.path.join(ROOT, os.environ.get("BUILD", "build"), "fft", "inverse"))
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--lanes", type=int, choices=(1, 2, 4, 8), action="append")
    args = parser.parse_args()
    lanes_list = args.lanes or [8, 4, 2, 1]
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
