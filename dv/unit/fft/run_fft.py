#!/usr/bin/env python3
import argparse
import math
import os
import random
import subprocess
import sys

import numpy as np

import fft_model as model

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
RTL = os.path.join(ROOT, "rtl")
CHECKER = os.path.join(ROOT, "dv", "bind", "bcpr_fft_checker.sv")
SOURCES = [
    "bcpr_fft_fwd.v", "bcpr_fft_inv.v", "bcpr_fft_dif_stage.v", "bcpr_fft_dit_stage.v",
    "bcpr_fft_beat_stage.v", "bcpr_fft_sdf_ctrl.v", "bcpr_fft_delay.v", "bcpr_fft_round.v",
    "bcpr_cmul.v", "bcpr_twiddle_rom.v", "bcpr_fifo_pr.v", "bcpr_ram_sp.v",
    "bcpr_fft_inv_twiddle.v", "bcpr_fft_dit_lanes.v", "bcpr_fft_dit_w8.v", "bcpr_fft_dit_ctrl.v",
    "bcpr_cmul3.v",
]
LATENCY = {(0, 1): 2091, (0, 4): 551, (1, 1): 2090, (1, 4): 554}
POINTS = model.POINTS


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def block_impulse(width, rng, position=None):
    amp = (1 << (width - 1)) - 1
    position = rng.randrange(POINTS) if position is None else position
    block = [(0, 0)] * POINTS
    block[position] = (amp, -amp // 3)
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


def make_blocks(inverse, rng, count):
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
    return [kind for kind, _ in chosen], [make() for _, make in chosen]


def run_case(inverse, lanes, gap, block_gap, seed, blocks, workdir):
    rng = random.Random(seed)
    width = 24 if inverse else 18
    kinds, data = make_blocks(inverse, rng, blocks)
    mask = (1 << width) - 1
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "fft_in.hex"), "w") as handle:
        for block in data:
            for re, im in block:
                handle.write("%x\n" % (((im & mask) << width) | (re & mask)))
    command = [
        os.path.join(ROOT, "tools", "sim"), "--seed", str(seed), "--random-init", str(seed), "--top", "tb_fft", "-I", RTL,
        "-D", "FFT_LANES=%d" % lanes, "-D", "FFT_INVERSE=%d" % inverse,
        "-D", "FFT_BLOCKS=%d" % blocks, "-D", "FFT_LATENCY=%d" % LATENCY[(inverse, lanes)],
        "+GAP=%d" % gap, "+BLOCK_GAP=%d" % block_gap,
    ] + [os.path.join(RTL, name) for name in SOURCES] + [CHECKER, os.path.join(HERE, "tb_fft.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    name = "%s L%d gap%d blockgap%d seed%d" % ("inv" if inverse else "fwd", lanes, gap, block_gap, seed)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        print("FAIL %s: simulation failed" % name)
        return False
    with open(os.path.join(workdir, "fft_out.hex")) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    if len(words) != blocks * POINTS:
        print("FAIL %s: %d output points, expected %d" % (name, len(words), blocks * POINTS))
        return False
    ok = True
    snrs = []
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
            print("  block %d: %d points differ, first %d got %s expected %s"
                  % (index, len(wrong), p, got[p], expected[p]))
        snrs.append("%s %.1f" % (kinds[index], model.snr_db(reference, [complex(*v) for v in got])))
    detail = "SNR dB vs numpy: " + ", ".join(snrs)
    print("%s %s: %d blocks bit-exact=%s" % ("PASS" if ok else "FAIL", name, blocks, ok))
    print("  " + detail)
    return ok


def run_twiddle(workdir):
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "twiddle_expected.hex"), "w") as handle:
        for wr, wi in model.TWIDDLE:
            handle.write("%04x%04x\n" % (wr & 0xFFFF, wi & 0xFFFF))
    command = [os.path.join(ROOT, "tools", "sim"), "--top", "tb_twiddle_rom", "-I", RTL,
               os.path.join(RTL, "bcpr_twiddle_rom.v"), os.path.join(HERE, "tb_twiddle_rom.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    ok = result.returncode == 0 and "addresses match" in result.stdout
    if not ok:
        print(result.stdout[-2000:], result.stderr[-2000:])
    print("%s twiddle ROM, all 2,048 addresses" % ("PASS" if ok else "FAIL"))
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "fft", "unit"))
    parser.add_argument("--quick", action="store_true")
    args = parser.parse_args()
    cases = []
    for inverse in (0, 1):
        for lanes in (4, 1):
            cases.append((inverse, lanes, 0, 0, 1, 6))
            cases.append((inverse, lanes, 30, 0, 2, 6))
            if not args.quick:
                cases.append((inverse, lanes, 10, 3000, 3, 6))
                cases.append((inverse, lanes, 60, 50, 4, 6))
    passed = failed = 0
    if run_twiddle(os.path.join(args.work, "twiddle")):
        passed += 1
    else:
        failed += 1
    for inverse, lanes, gap, block_gap, seed, blocks in cases:
        workdir = os.path.join(args.work, "%s_l%d_s%d" % ("inv" if inverse else "fwd", lanes, seed))
        if run_case(inverse, lanes, gap, block_gap, seed, blocks, workdir):
            passed += 1
        else:
            failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
