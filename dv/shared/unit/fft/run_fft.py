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
SOURCES = [
    "bcpr_fft_fwd.v", "bcpr_fft_inv.v", "bcpr_fft_dif_stage.v", "bcpr_fft_dif_ctrl.v",
    "bcpr_fft_dif_w8.v", "bcpr_fft_dif_twiddle.v", "bcpr_fft_dit_stage.v",
    "bcpr_fft_beat_stage.v", "bcpr_fft_delay.v", "bcpr_fft_round.v",
    "bcpr_cmul3.v", "bcpr_twiddle_rom.v", "bcpr_fifo_pr.v", "bcpr_ram_sp.v",
    "bcpr_fft_inv_twiddle.v", "bcpr_fft_dit_lanes.v", "bcpr_fft_dit_w8.v", "bcpr_fft_dit_ctrl.v",
]
LATENCY = {(0, 1): 2084, (0, 4): 548, (1, 1): 2090, (1, 4): 554}
POINTS = model.POINTS
STAGES = 11
COVER = re.compile(r"^cover (\S+) (\d+)$", re.MULTILINE)

# FORWARD ERROR BOUND
# Against DFT(u) / 2,048 in float64, per bin and as a complex magnitude. Each
# stage adds at most sqrt(2) / 2 from its rounding, and a factor adds its
# quantization error times the exact value, which never exceeds the largest
# input magnitude M because every exact stage is a half-sum or a rotation.
# Errors already present pass through a butterfly unchanged and through a
# factor scaled by its magnitude. The bound holds while nothing saturates,
# which M <= BOUND_INPUT_MAX guarantees with this bound's margin.
K = 11585
BOUND_INPUT_MAX = 130000


def factor_errors():
    """Largest quantization error and magnitude, relative to 16,384, per kind."""
    twiddle_error = max(abs(complex(*model.TWIDDLE[q]) / 16384 - np.exp(-2j * np.pi * q / POINTS))
                        for q in range(POINTS))
    twiddle_gain = max(abs(complex(*model.TWIDDLE[q])) / 16384 for q in range(POINTS))
    w8_error = abs(complex(K, -K) / 16384 - np.exp(-1j * np.pi / 4))
    w8_gain = abs(complex(K, -K)) / 16384
    return {"none": (0.0, 1.0), "w8": (w8_error, max(w8_gain, 1.0)),
            "twiddle": (twiddle_error, twiddle_gain)}


FACTOR_ERRORS = factor_errors()


def forward_bound(largest):
    error = 0.0
    for stage in range(STAGES):
        phase = stage % 3
        kind = "twiddle" if phase == 2 else ("w8" if phase == 1 and stage < 9 else "none")
        quantization, gain = FACTOR_ERRORS[kind]
        error = error * gain + largest * quantization + math.sqrt(2) / 2
    return error


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# STIMULUS
def block_impulse(width, rng, position=None):
    if width == 18:
        amp_re, amp_im = 123000, -41000
    else:
        amp_re = (1 << (width - 1)) - 1
        amp_im = -amp_re // 3
    position = rng.randrange(POINTS) if position is None else position
    block = [(0, 0)] * POINTS
    block[position] = (amp_re, amp_im)
    return block


def block_tone(width, rng):
    amp = 0.45 * (1 << (width - 1))
    freq = rng.randrange(1, POINTS)
    phase = rng.random() * 2 * math.pi
    return [(int(round(amp * math.cos(2 * math.pi * freq * n / POINTS + phase))),
             int(round(amp * math.sin(2 * math.pi * freq * n / POINTS + phase)))) for n in range(POINTS)]


def block_random(width, rng, scale=0.25):
    amp = int(scale * (1 << (width - 1)))
    return [(rng.randint(-amp, amp), rng.randint(-amp, amp)) for _ in range(POINTS)]


def block_full_scale(width, rng):
    top = (1 << (width - 1)) - 1
    return [(rng.choice((-top - 1, top)), rng.choice((-top - 1, top))) for _ in range(POINTS)]


def block_intensity(rng):
    """Forward-FFT input as the intensity step makes it: 2 I16, non-negative."""
    return [(2 * rng.randint(0, 32767), 2 * rng.randint(0, 32767)) for _ in range(POINTS)]


def block_directed(group, rng):
    """Full-scale block for the radix-2^3 group starting at stage GROUP.

    The block repeats with the group's span L, so every stage before the group
    passes it on exactly. In the group it puts W8 products on exact rounding
    ties, rounded down to an even floor and up from an odd one in both parts,
    and the most negative code, itself reached through a rounding tie, into
    the -j of both following stages.
    """
    span = POINTS >> group
    top, bottom = (1 << 17) - 1, -(1 << 17)
    if span == 4:
        # -j on position 3 after the half-span 2 stage
        return [[(top, bottom), (bottom, bottom), (bottom, top), (top, top)][n % 4] for n in range(POINTS)]
    y = [(rng.randint(-60000, 60000), rng.randint(-60000, 60000)) for _ in range(span)]
    half, quarter, eighth = span // 2, span // 4, span // 8
    # W8 operand v = (a, b) with a + b = 16,384 s and b - a = 16,384 d for odd
    # s and d. K s / 2 rounds down for s = 1 mod 4 and up for s = 3 mod 4. The
    # first stage gives d1 = v / 2 and d2 with -j d2 = v / 2 (m = 1) or
    # -v / 2 (m = 3).
    for slot, s_odd, d_odd, m3 in ((0, 13, -5, False), (1, 11, -7, False), (3, 11, -7, True)):
        a, b = 8192 * (s_odd - d_odd), 8192 * (s_odd + d_odd)
        i = eighth + slot
        d2 = (b // 2, -a // 2) if m3 else (-b // 2, a // 2)
        y[i], y[i + half] = (a // 2, b // 2), (-a // 2, -b // 2)
        y[quarter + i], y[3 * quarter + i] = d2, (-d2[0], -d2[1])
    # most negative code into the -j of phase 1: (-131,072 - 131,071) / 2 is a tie
    y[quarter], y[3 * quarter] = (bottom, bottom), (top, top)
    # and into the -j that phase 1 leaves for phase 2 (m = 2)
    i = eighth + 2
    y[i], y[i + half] = (bottom, bottom), (bottom, bottom)
    y[quarter + i], y[3 * quarter + i] = (top, top), (top, top)
    return [y[n % span] for n in range(POINTS)]


def make_blocks(inverse, rng, count, directed):
    width = 24 if inverse else 18
    makers = [
        ("impulse0", lambda: block_impulse(width, rng, 0)),
        ("impulse", lambda: block_impulse(width, rng)),
        ("tone", lambda: block_tone(width, rng)),
        ("random", lambda: block_random(width, rng)),
        ("fullscale", lambda: block_full_scale(width, rng)),
    ]
    if not inverse:
        makers.append(("intensity", lambda: block_intensity(rng)))
    chosen = [makers[i % len(makers)] for i in range(count)]
    if directed:
        chosen = [("directed%d" % group, lambda group=group: block_directed(group, rng))
                  for group in (0, 3, 6, 9)] + chosen
    return [kind for kind, _ in chosen], [make() for _, make in chosen]


def run_case(inverse, lanes, gap, block_gap, seed, blocks, directed, workdir, covers):
    rng = random.Random(seed)
    width = 24 if inverse else 18
    kinds, data = make_blocks(inverse, rng, blocks, directed)
    mask = (1 << width) - 1
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "fft_in.hex"), "w") as handle:
        for block in data:
            for re_part, im_part in block:
                handle.write("%x\n" % (((im_part & mask) << width) | (re_part & mask)))
    command = [
        os.path.join(ROOT, "tools", "sim"), "--seed", str(seed), "--random-init", str(seed), "--top", "tb_fft", "-I", RTL,
        "-D", "FFT_LANES=%d" % lanes, "-D", "FFT_INVERSE=%d" % inverse,
        "-D", "FFT_BLOCKS=%d" % len(data), "-D", "FFT_LATENCY=%d" % LATENCY[(inverse, lanes)],
        "+GAP=%d" % gap, "+BLOCK_GAP=%d" % block_gap,
    ] + [os.path.join(RTL, name) for name in SOURCES] + [CHECKER, os.path.join(HERE, "tb_fft.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    name = "%s L%d gap%d blockgap%d seed%d" % ("inv" if inverse else "fwd", lanes, gap, block_gap, seed)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        print("FAIL %s: simulation failed" % name)
        return False
    for instance, count in COVER.findall(result.stdout):
        # lanes of one stage count together
        key = re.sub(r"g_lane\[\d+\]\.", "", instance)
        key = re.sub(r"^.*?u_dut\.", "", key)
        covers[key] = covers.get(key, 0) + int(count)
    with open(os.path.join(workdir, "fft_out.hex")) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    if len(words) != len(data) * POINTS:
        print("FAIL %s: %d output points, expected %d" % (name, len(words), len(data) * POINTS))
        return False
    ok = True
    notes = []
    for index, block in enumerate(data):
        got = [(to_signed(w, width), to_signed(w >> width, width))
               for w in words[index * POINTS:(index + 1) * POINTS]]
        if inverse:
            expected = model.fft_inverse(block)
            natural = np.array([complex(*block[model.bitrev(p)]) for p in range(POINTS)])
            reference = np.fft.ifft(natural)
        else:
            expected = model.fft_forward(block)
            spectrum = np.fft.fft(np.array([complex(*v) for v in block])) / POINTS
            reference = np.array([spectrum[model.bitrev(p)] for p in range(POINTS)])
        wrong = [p for p in range(POINTS) if got[p] != expected[p]]
        if wrong:
            ok = False
            p = wrong[0]
            print("  block %d (%s): %d points differ from the model, first %d got %s expected %s"
                  % (index, kinds[index], len(wrong), p, got[p], expected[p]))
        note = "%s SNR %.1f dB" % (kinds[index], model.snr_db(reference, [complex(*v) for v in got]))
        if not inverse:
            largest = max(abs(complex(*v)) for v in block)
            error = max(abs(complex(*got[p]) - reference[p]) for p in range(POINTS))
            if largest <= BOUND_INPUT_MAX:
                bound = forward_bound(largest)
                note += ", error %.2f of bound %.2f" % (error, bound)
                if error > bound:
                    ok = False
                    print("  block %d (%s): error %.2f against NumPy exceeds the bound %.2f"
                          % (index, kinds[index], error, bound))
            else:
                note += ", error %.2f, above the bound's input range" % error
        notes.append(note)
    checks = "bit-exact against the model" + ("" if inverse else ", within the NumPy bound where it applies")
    print("%s %s: %d blocks, %s" % ("PASS" if ok else "FAIL", name, len(data), checks))
    for note in notes:
        print("  " + note)
    return ok


def run_twiddle(workdir):
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "twiddle_expected.hex"), "w") as handle:
        for wr, wi in model.TWIDDLE:
            words = (wr, wi, wr + wi, wi - wr)
            handle.write("".join("%04x" % (word & 0xFFFF) for word in words) + "\n")
    command = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_twiddle_rom", "-I", RTL,
               os.path.join(RTL, "bcpr_twiddle_rom.v"), os.path.join(HERE, "tb_twiddle_rom.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    ok = result.returncode == 0 and "addresses match" in result.stdout
    if not ok:
        print(result.stdout[-2000:], result.stderr[-2000:])
    print("%s twiddle ROM with sums, all 2,048 addresses" % ("PASS" if ok else "FAIL"))
    return ok


def check_covers(lanes, covers):
    """Every forward cover point must be reached by the cases at this LANES."""
    if not covers:
        print("FAIL fwd L%d cover points: none reported" % lanes)
        return False
    missed = sorted(key for key, count in covers.items() if count == 0)
    for key in missed:
        print("  not reached: %s" % key)
    ok = not missed
    print("%s fwd L%d cover points: %d of %d reached" % ("PASS" if ok else "FAIL", lanes,
                                                         len(covers) - len(missed), len(covers)))
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "fft", "unit"))
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--only", choices=("fwd", "inv"), help="run only the forward or the inverse cases")
    parser.add_argument("--lanes", type=int, choices=(1, 4), action="append",
                        help="run only this LANES (may be given twice)")
    args = parser.parse_args()
    directions = {"fwd": (0,), "inv": (1,)}.get(args.only, (0, 1))
    lanes_list = args.lanes or [4, 1]
    cases = []
    for inverse in directions:
        for lanes in lanes_list:
            # the directed blocks run in every forward case
            directed = not inverse
            cases.append((inverse, lanes, 0, 0, 1, 6, directed))
            cases.append((inverse, lanes, 30, 0, 2, 6, directed))
            if not args.quick:
                cases.append((inverse, lanes, 10, 3000, 3, 6, directed))
                cases.append((inverse, lanes, 60, 50, 4, 6, directed))
    passed = failed = 0
    if run_twiddle(os.path.join(args.work, "twiddle")):
        passed += 1
    else:
        failed += 1
    covers = {lanes: {} for lanes in lanes_list}
    for inverse, lanes, gap, block_gap, seed, blocks, directed in cases:
        workdir = os.path.join(args.work, "%s_l%d_s%d" % ("inv" if inverse else "fwd", lanes, seed))
        if run_case(inverse, lanes, gap, block_gap, seed, blocks, directed, workdir,
                    covers[lanes] if not inverse else {}):
            passed += 1
        else:
            failed += 1
    if 0 in directions:
        for lanes in lanes_list:
            if check_covers(lanes, covers[lanes]):
                passed += 1
            else:
                failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
