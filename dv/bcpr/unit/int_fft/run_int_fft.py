#!/usr/bin/env python3
import argparse
import os
import random
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "shared", "unit", "fft"))
import fft_model as model  # noqa: E402

RTL = os.path.join(ROOT, "rtl", "bcpr")
SHARED_RTL = os.path.join(ROOT, "rtl", "shared")
CHECKER = os.path.join(ROOT, "dv", "shared", "bind", "bcpr_fft_checker.sv")
with open(os.path.join(SHARED_RTL, "shared.f")) as handle:
    SHARED_SOURCES = [os.path.join(ROOT, line.strip()) for line in handle if line.strip().endswith(".v")]
SOURCES = [os.path.join(RTL, "bcpr_int_fft.v")] + SHARED_SOURCES
POINTS = model.POINTS
# intensity pipeline, forward FFT and bin register
BIN_LATENCY = {1: 3 + 2090 + 1, 4: 3 + 554 + 1}
DESC_W = 75


def threshold_pool():
    """Four 10-bit values whose squares add up to S near 16 x 32,767."""
    pool = {}
    for a in range(300, 512):
        for b in range(a, 512):
            for c in range(0, 300, 7):
                rest = 524272 - a * a - b * b - c * c
                for target in range(-1, 17):
                    left = rest + target
                    if left < 0:
                        continue
                    d = int(round(left ** 0.5))
                    if d * d == left and d <= 511 and target not in pool:
                        pool[target] = (a, -b, c, -d)
            if len(pool) == 18:
                return list(pool.values())
    return list(pool.values())


THRESHOLD = threshold_pool()


def make_block(kind, rng):
    """Samples [k][c] = (I, Q) for 2,048 symbols and eight components."""
    block = []
    for _ in range(POINTS):
        if kind == "random":
            symbol = [(rng.randint(-512, 511), rng.randint(-512, 511)) for _ in range(8)]
        elif kind == "small":
            symbol = [(rng.randint(-200, 200), rng.randint(-200, 200)) for _ in range(8)]
        elif kind == "threshold":
            symbol = []
            for _ in range(4):
                xr, xi, yr, yi = rng.choice(THRESHOLD)
                symbol += [(xr, xi), (yr, yi)]
        elif kind == "full":
            symbol = [(-512, -512)] * 8
        else:
            symbol = [(0, 0)] * 8
        block.append(symbol)
    return block


def run(lanes, gap, seed, workdir):
    rng = random.Random(seed)
    kinds = ["random", "threshold", "small", "full", "zero"]
    blocks = [make_block(kind, rng) for kind in kinds]
    descs = [rng.getrandbits(DESC_W) for _ in blocks]
    beats = POINTS // lanes
    os.makedirs(workdir, exist_ok=True)
    with open(os.path.join(workdir, "int_in.hex"), "w") as handle:
        for block in blocks:
            for beat in range(beats):
                word = 0
                for lane in range(lanes):
                    for c, (i, q) in enumerate(block[beat * lanes + lane]):
                        sample = ((q & 0x3FF) << 10) | (i & 0x3FF)
                        word |= sample << (20 * (8 * lane + c))
                handle.write("%x\n" % word)
    with open(os.path.join(workdir, "int_desc.hex"), "w") as handle:
        for desc in descs:
            handle.write("%x\n" % desc)
    command = [
        os.path.join(ROOT, "tools", "sim"), "--seed", str(seed), "--random-init", str(seed),
        "--random-part", "bcpr_int_fft", "--top", "tb_int_fft", "-I", RTL, "-I", SHARED_RTL,
        "-D", "INT_LANES=%d" % lanes, "-D", "BIN_LATENCY=%d" % BIN_LATENCY[lanes], "-D", "INT_BLOCKS=%d" % len(blocks), "+GAP=%d" % gap,
    ] + SOURCES + [CHECKER, os.path.join(HERE, "tb_int_fft.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    name = "int_fft L%d gap%d seed%d" % (lanes, gap, seed)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        print("FAIL %s: simulation failed" % name)
        return False

    errors = []
    int_lines = open(os.path.join(workdir, "int_out.txt")).read().split("\n")[:-1]
    bin_lines = open(os.path.join(workdir, "bin_out.txt")).read().split("\n")[:-1]
    if len(int_lines) != len(blocks) * beats or len(bin_lines) != len(blocks) * beats:
        print("FAIL %s: %d int and %d bin beats" % (name, len(int_lines), len(bin_lines)))
        return False
    sat_beats = 0
    for index, block in enumerate(blocks):
        intensities = []
        for beat in range(beats):
            fields = int_lines[index * beats + beat].split()
            data, first, last, event = int(fields[0], 16), int(fields[1]), int(fields[2]), int(fields[3])
            any_sat = False
            for lane in range(lanes):
                symbol = block[beat * lanes + lane]
                row = []
                for q in range(4):
                    (xr, xi), (yr, yi) = symbol[2 * q], symbol[2 * q + 1]
                    value, sat = model.intensity(xr, xi, yr, yi)
                    # the event follows S / 16 > 32,767, which includes a fraction
                    total = xr * xr + xi * xi + yr * yr + yi * yi
                    any_sat |= total > 16 * model.INT_MAX
                    row.append(value)
                    got = (data >> (16 * (4 * lane + q))) & 0xFFFF
                    if got != value:
                        errors.append("block %d beat %d lane %d sub %d: I16 %d expected %d"
                                      % (index, beat, lane, q, got, value))
                intensities.append(row)
            sat_beats += any_sat
            if event != int(any_sat):
                errors.append("block %d beat %d: evt_int_sat %d expected %d" % (index, beat, event, any_sat))
            if first != (beat == 0) or last != (beat == beats - 1):
                errors.append("block %d beat %d: int_first/int_last wrong" % (index, beat))
            if last and int(fields[4], 16) != descs[index]:
                errors.append("block %d: int_desc wrong" % index)
        u0 = [(2 * row[0], 2 * row[1]) for row in intensities]
        u1 = [(2 * row[2], 2 * row[3]) for row in intensities]
        z0 = model.fft_forward(u0)
        z1 = model.fft_forward(u1)
        for beat in range(beats):
            fields = bin_lines[index * beats + beat].split()
            data0, data1 = int(fields[0], 16), int(fields[1], 16)
            first, last = int(fields[2]), int(fields[3])
            for lane in range(lanes):
                p = beat * lanes + lane
                for data, expected, label in ((data0, z0, 0), (data1, z1, 1)):
                    word = data >> (36 * lane)
                    got = (model_signed(word, 18), model_signed(word >> 18, 18))
                    if got != expected[p]:
                        errors.append("block %d bin position %d FFT%d: %s expected %s"
                                      % (index, p, label, got, expected[p]))
            if first != (beat == 0) or last != (beat == beats - 1):
                errors.append("block %d bin beat %d: bin_first/bin_last wrong" % (index, beat))
            if first and int(fields[4], 16) != descs[index]:
                errors.append("block %d: bin_desc wrong" % index)
    if sat_beats == 0:
        errors.append("no saturating beat was driven")
    for line in errors[:10]:
        print("  " + line)
    ok = not errors
    print("%s %s: %d blocks, %d saturating beats, %d errors" % ("PASS" if ok else "FAIL", name,
                                                                 len(blocks), sat_beats, len(errors)))
    return ok


def model_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def main():
    parser = argparse.ArgumentParser()
    build = os.path.join(ROOT, os.environ.get("BUILD", "build"))
    parser.add_argument("--work", default=os.path.join(build, "fft", "unit"))
    args = parser.parse_args()
    passed = failed = 0
    for lanes, gap, seed in ((4, 0, 11), (4, 40, 12), (1, 0, 13), (1, 25, 14)):
        if run(lanes, gap, seed, os.path.join(args.work, "int_l%d_s%d" % (lanes, seed))):
            passed += 1
        else:
            failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
