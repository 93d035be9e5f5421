#!/usr/bin/env python3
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
CHECKER = os.path.join(ROOT, "dv", "shared", "bind", "bcpr_fft_checker.sv")
LATENCY = {1: 2090, 2: 1066, 4: 554, 8: 298}
POINTS = model.POINTS
WIDTH = 18
TOP = (1 << (WIDTH - 1)) - 1
BOTTOM = -(1 << (WIDTH - 1))
COVER = re.compile(r"^cover (\S+) (\S+) hits (\d+)$", re.M)


def shared_sources():
    with open(os.path.join(RTL, "shared.f")) as handle:
        names = [line.strip() for line in handle if line.strip().endswith(".v")]
    return [os.path.join(ROOT, name) for name in names]


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# STIMULUS
def block_impulse(rng, position=None):
    position = rng.randrange(POINTS) if position is None else position
    block = [(0, 0)] * POINTS
    block[position] = (123000, -41000)
    return block


def block_tone(rng):
    amp = 0.45 * (1 << (WIDTH - 1))
    freq = rng.randrange(1, POINTS)
    phase = rng.random() * 2 * math.pi
    return [(int(round(amp * math.cos(2 * math.pi * freq * n / POINTS + phase))),
             int(round(amp * math.sin(2 * math.pi * freq * n / POINTS + phase)))) for n in range(POINTS)]


def block_random(rng, scale=0.25):
    amp = int(scale * (1 << (WIDTH - 1)))
    return [(rng.randint(-amp, amp), rng.randint(-amp, amp)) for _ in range(POINTS)]


def block_full_scale(rng, period=POINTS):
    pattern = [(rng.choice((BOTTOM, TOP)), rng.choice((BOTTOM, TOP))) for _ in range(period)]
    return [pattern[n % period] for n in range(POINTS)]


def block_intensity(rng):
    """Forward-FFT input as the CPR intensity step makes it: 2 I16, non-negative."""
    return [(2 * rng.randint(0, 32767), 2 * rng.randint(0, 32767)) for _ in range(POINTS)]


# DIRECTED BLOCKS
# A block that repeats with the span L = 2,048 / 2^G of group G reaches the
# group unchanged: every earlier stage halves a sum of two equal values, and
# its differences are zero. Inside the group, slot n (0 to L/8 - 1) is the
# eight points n + j L/8, which meet no other point before stage G + 3. With
# j = 4 k1 + 2 k2 + k3, the W16 factor of point j is m = k1 + 2 k2 + 4 k3
# when n >= L/16.

def slot_set(y, span, slot, j, value):
    y[slot + j * span // 8] = value


def directed_group(group, rng):
    """Rounding ties and the most negative code in the W8, W16 and twiddle stages of one group.

    - W8 ties: one point (32,768, 0) at j = 1 of a slot gives v = (16,384, 0)
      at stage G + 1 under (K, -K) and (-K, -K), so K v / 2^15 is a tie,
      kept for the first and raised for the second.
    - W8 and -j: -2^(W-1) and 2^(W-1) - 1 at j = 1, 5 (real) and 3, 7
      (imaginary) give rounding ties that land on -2^(W-1), and stage G + 1
      then forms v = -2^W under (K, -K), with -j folded into its operand.
    - W16 ties: one point (65,536, 0) at j = 0 gives v = (16,384, 0) at every
      point of stage G + 2, under every W16 factor.
    - W16 and -j: the same ties bring -2^(W-1) into the -j that stage G + 1
      leaves, and stage G + 2 forms v = -2^W under (K, -K).
    - The -j that stage G + 2 leaves: -2^(W-1) at even j and 2^(W-1) - 1 at odd
      j bring -2^(W-1) into it.
    - Twiddle ties: one point (65,536 s, 0) at j = 0 of a slot below L/16, with
      the slot L/16 above it zero, reaches stage G + 3 as (8,192 s, 0) on all
      sixteen points, whose twiddles with a part 2 mod 4 give ties.
    """
    span = POINTS >> group
    y = [(rng.choice((BOTTOM, TOP)), rng.choice((BOTTOM, TOP))) for _ in range(span)]
    slots = span // 8
    half = slots // 2
    zero_slots = []
    # twiddle ties on slots 1 to 3 (group 4) or 1 to 8 (group 0)
    tie_slots = list(range(1, 4 if group else 9))
    w8_slots = [half - 4, half - 3]
    w16_slots = [slots - 4, slots - 3, slots - 2]
    for slot in tie_slots + [s + half for s in tie_slots] + w8_slots + w16_slots:
        zero_slots.append(slot)
    for slot in zero_slots:
        for j in range(8):
            slot_set(y, span, slot, j, (0, 0))
    for index, slot in enumerate(tie_slots):
        slot_set(y, span, slot, 0, ((65536 if index % 2 else -65536), 0))
    # W8 ties
    slot_set(y, span, w8_slots[0], 1, (32768, 0))
    # W8 with -j and -2^W
    slot_set(y, span, w8_slots[1], 1, (BOTTOM, 0))
    slot_set(y, span, w8_slots[1], 5, (TOP, 0))
    slot_set(y, span, w8_slots[1], 3, (0, BOTTOM))
    slot_set(y, span, w8_slots[1], 7, (0, TOP))
    # W16 ties
    slot_set(y, span, w16_slots[0], 0, (65536, 0))
    # W16 with -j and -2^W
    for j, value in ((0, (BOTTOM, 0)), (4, (BOTTOM, 0)), (2, (TOP, 0)), (6, (TOP, 0)),
                     (1, (0, BOTTOM)), (5, (0, BOTTOM)), (3, (0, TOP)), (7, (0, TOP))):
        slot_set(y, span, w16_slots[1], j, value)
    # the -j of the W16 stage
    for j in range(8):
        slot_set(y, span, w16_slots[2], j, (BOTTOM if j % 2 == 0 else TOP, 0))
    return [y[n % span] for n in range(POINTS)]


def directed_last_group(kind):
    """Blocks that repeat every 8 points and so reach stages 8 to 10 unchanged."""
    y = [(0, 0)] * 8
    if kind == "w8":
        # -2^W under (K, -K) at stage 9, with -j folded into its operand
        y[1], y[5], y[3], y[7] = (BOTTOM, 0), (TOP, 0), (0, BOTTOM), (0, TOP)
    elif kind == "fold":
        # -2^(W-1) into the -j that stage 9 leaves for stage 10
        y[1], y[5], y[3], y[7] = (0, BOTTOM), (0, BOTTOM), (0, TOP), (0, TOP)
    else:
        # (16,384, 0) under (K, -K) and (-K, -K) at stage 9, both ties
        y[1] = (32768, 0)
    return [y[n % 8] for n in range(POINTS)]


def make_blocks(rng, count, directed):
    makers = [
        ("impulse0", lambda: block_impulse(rng, 0)),
        ("impulse", lambda: block_impulse(rng)),
        ("tone", lambda: block_tone(rng)),
        ("random", lambda: block_random(rng)),
        ("fullscale", lambda: block_full_scale(rng)),
        ("intensity", lambda: block_intensity(rng)),
    ]
    chosen = [makers[i % len(makers)] for i in range(count)]
    if directed:
        chosen = [
            ("group0", lambda: directed_group(0, rng)),
            ("group4", lambda: directed_group(4, rng)),
            ("fullscale128", lambda: block_full_scale(rng, 128)),
            ("fullscale8", lambda: block_full_scale(rng, 8)),
            ("last_w8", lambda: directed_last_group("w8")),
            ("last_fold", lambda: directed_last_group("fold")),
            ("last_ties", lambda: directed_last_group("ties")),
        ] + chosen
    return [kind for kind, _ in chosen], [make() for _, make in chosen]


def run_case(lanes, gap, block_gap, seed, blocks, directed, workdir):
    rng = random.Random(seed)
    kinds, data = make_blocks(rng, blocks, directed)
    mask = (1 << WIDTH) - 1
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "fft_in.hex"), "w") as handle:
        for block in data:
            for re_part, im_part in block:
                handle.write("%x\n" % (((im_part & mask) << WIDTH) | (re_part & mask)))
    command = [
        os.path.join(ROOT, "tools", "sim"), "--seed", str(seed), "--random-init", str(seed),
        "--random-part", "bcpr_fft_fwd", "--top", "tb_fft",
        "-I", RTL, "-D", "FFT_LANES=%d" % lanes, "-D", "FFT_INVERSE=0",
        "-D", "FFT_BLOCKS=%d" % len(data), "-D", "FFT_LATENCY=%d" % LATENCY[lanes],
        "+GAP=%d" % gap, "+BLOCK_GAP=%d" % block_gap,
    ] + shared_sources() + [CHECKER, os.path.join(HERE, "tb_fft.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    with open(os.path.join(workdir, "sim.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    name = "fwd L%d gap%d blockgap%d seed%d" % (lanes, gap, block_gap, seed)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        print("FAIL %s: simulation failed" % name)
        return False, {}
    with open(os.path.join(workdir, "fft_out.hex")) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    if len(words) != len(data) * POINTS:
        print("FAIL %s: %d output points, expected %d" % (name, len(words), len(data) * POINTS))
        return False, {}
    ok = True
    notes = []
    limit = model.forward_input_limit(WIDTH)
    for index, block in enumerate(data):
        got = [(to_signed(w, WIDTH), to_signed(w >> WIDTH, WIDTH))
               for w in words[index * POINTS:(index + 1) * POINTS]]
        expected = model.fft_forward(block, WIDTH)
        wrong = [p for p in range(POINTS) if got[p] != expected[p]]
        if wrong:
            ok = False
            p = wrong[0]
            print("  block %d (%s): %d points differ from the model, first %d got %s expected %s"
                  % (index, kinds[index], len(wrong), p, got[p], expected[p]))
        spectrum = np.fft.fft(np.array([complex(*v) for v in block])) / POINTS
        reference = np.array([spectrum[model.bitrev(p)] for p in range(POINTS)])
        note = "%s SNR %.1f dB" % (kinds[index], model.snr_db(reference, [complex(*v) for v in got]))
        largest = max(abs(complex(*v)) for v in block)
        error = max(abs(complex(*got[p]) - reference[p]) for p in range(POINTS))
        if largest <= limit:
            bound = model.forward_bound(largest)
            note += ", error %.2f of bound %.2f" % (error, bound)
            if error > bound:
                ok = False
                print("  block %d (%s): error %.2f against NumPy exceeds the bound %.2f"
                      % (index, kinds[index], error, bound))
        else:
            note += ", error %.2f, above the bound's input range" % error
        notes.append(note)
    print("%s %s: %d blocks, bit-exact against the model, within the NumPy bound where it applies"
          % ("PASS" if ok else "FAIL", name, len(data)))
    for note in notes:
        print("  " + note)
    return ok, parse_cover(result.stdout)


def parse_cover(text):
    hits = {}
    for scope, point, count in COVER.findall(text):
        # lanes and pairs of one stage count together
        key = re.sub(r"^.*?u_dut\.", "", scope)
        key = re.sub(r"g_(lane|pair|point)\[\d+\]\.", "", key)
        key = (key, point)
        hits[key] = hits.get(key, 0) + int(count)
    return hits


def expected_cover_points(lanes):
    """Points per stage: fold 5, halving ties 2, W8 rotation 2 x 4 + 5 + 2, W16 6 x 4 + 5 + 2, twiddle ties 2."""
    total = 0
    for stage in range(11):
        group = min(4 * (stage // 4), 8)
        phase = stage - group
        if phase != 0:
            total += 5
        if phase == 1:
            total += 2 * 4 + 5 + 2
        elif phase == 2 and group < 8:
            total += 6 * 4 + 5 + 2
        elif phase == 3:
            total += 2
        else:
            total += 2
    del lanes  # the in-beat stages count the same points
    return total


def run_twiddle(workdir):
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "twiddle_expected.hex"), "w") as handle:
        for wr, wi in model.TWIDDLE:
            words = (wr, wi, wr + wi, wi - wr)
            handle.write("".join("%04x" % (word & 0xFFFF) for word in words) + "\n")
    command = [os.path.join(ROOT, "tools", "sim"), "--random-init", "1", "--random-part", "bcpr_twiddle_rom",
               "--top", "tb_twiddle_rom", "-I", RTL,
               os.path.join(RTL, "bcpr_twiddle_rom.v"), os.path.join(HERE, "tb_twiddle_rom.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    ok = result.returncode == 0 and "addresses match" in result.stdout
    if not ok:
        print(result.stdout[-2000:], result.stderr[-2000:])
    print("%s twiddle ROM with sums, all 2,048 addresses" % ("PASS" if ok else "FAIL"))
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=os.path.join(ROOT, os.environ.get("BUILD", "build"), "fft", "unit"))
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--lanes", type=int, choices=(1, 2, 4, 8), action="append",
                        help="run only this LANES (may be given more than once)")
    args = parser.parse_args()
    lanes_list = args.lanes or [8, 4, 2, 1]
    cases = []
    for lanes in lanes_list:
        # lanes, input gap percent, longest gap between blocks, seed, blocks, directed
        cases.append((lanes, 0, 0, 1, 6, True))
        cases.append((lanes, 30, 0, 2, 6, True))
        if not args.quick:
            cases.append((lanes, 10, 3000, 3, 6, False))
            cases.append((lanes, 60, 50, 4, 6, False))
    passed = failed = 0
    if run_twiddle(os.path.join(args.work, "twiddle")):
        passed += 1
    else:
        failed += 1
    cover = {lanes: {} for lanes in lanes_list}
    for lanes, gap, block_gap, seed, blocks, directed in cases:
        workdir = os.path.join(args.work, "fwd_l%d_s%d" % (lanes, seed))
        ok, hits = run_case(lanes, gap, block_gap, seed, blocks, directed, workdir)
        for key, count in hits.items():
            cover[lanes][key] = cover[lanes].get(key, 0) + count
        passed += ok
        failed += not ok
    for lanes in lanes_list:
        points = cover[lanes]
        missed = sorted("%s %s" % key for key, count in points.items() if count == 0)
        expected = expected_cover_points(lanes)
        if len(points) != expected or missed:
            failed += 1
            print("FAIL fwd cover LANES %d: %d points of %d, %d missed" % (lanes, len(points), expected, len(missed)))
            for line in missed:
                print("  missed " + line)
        else:
            passed += 1
            print("PASS fwd cover LANES %d: all %d points hit" % (lanes, len(points)))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
