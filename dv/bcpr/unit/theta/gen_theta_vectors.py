#!/usr/bin/env python3
"""Segments, spectra, stored samples and expected theta and y beats for the bcpr_theta test."""

import argparse
from pathlib import Path

import numpy as np

import theta_ref

NFFT = theta_ref.NFFT
MAX_WINDOW = 1548

# Descriptor field positions (low bit, width)
FIELDS = {
    "SEQ": (0, 4),
    "S1": (5, 1),
    "S2": (6, 1),
    "START": (11, 11),
    "LEN": (22, 11),
    "FIRST": (48, 11),
    "LAST": (59, 11),
    "STORE_SLOT": (70, 3),
    "SPEC_SLOT": (73, 2),
}


def make_desc(**values):
    desc = 0
    for name, value in values.items():
        low, width = FIELDS[name]
        assert 0 <= value < (1 << width), name
        desc |= value << (low + 0)
    return desc


def window_plan(rng, lanes, count):
    """(m, e, W, s1) for each segment: full spans first, then edge cases, then random ones."""
    plans = [
        (0, NFFT - 1, MAX_WINDOW, 1),
        (0, NFFT - 1, 1440, 1),
        (lanes * 3, lanes * 3, 4, 1),
        (248, 1801, 1440, 0),
    ]
    while len(plans) < count:
        first = lanes * int(rng.integers(0, NFFT // lanes))
        last = int(rng.integers(first, min(NFFT, first + 1800)))
        length = 4 * int(rng.integers(1, MAX_WINDOW // 4 + 1))
        plans.append((first, last, length, int(rng.random() < 0.8)))
    return plans[:count]


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, choices=(1, 4), required=True)
    parser.add_argument("--segments", type=int, default=10)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    lanes = args.lanes
    beats = NFFT // lanes
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    order = np.array([theta_ref.bitrev(p) for p in range(NFFT)])

    files = {name: [] for name in ("desc", "span", "spec0", "spec1", "store", "theta", "y")}
    for segment, (first, last, length, s1) in enumerate(window_plan(rng, lanes, args.segments)):
        desc = make_desc(
            SEQ=segment % 16,
            S1=s1,
            S2=int(rng.integers(0, 2)),
            START=min(first, NFFT - length),
            LEN=length,
            FIRST=first,
            LAST=last,
            STORE_SLOT=segment % 5,
            SPEC_SLOT=segment % 3,
        )
        last_beat = (last - first) // lanes
        files["desc"].append(f"{desc:019x}")
        files["span"].append(f"{last_beat:03x}")

        # Spectra, from small to saturating
        scale = [1 << 18, 1 << 20, 1 << 22, (1 << 23) - 1][segment % 4]
        spectra = []
        for _ in range(2):
            real = rng.integers(-scale, scale + 1, NFFT)
            imag = rng.integers(-scale, scale + 1, NFFT)
            spectra.append((real, imag))
            for beat in range(beats):
                lanes_values = []
                for lane in range(lanes):
                    bin_index = order[lanes * beat + lane]
                    lanes_values += [real[bin_index], imag[bin_index]]
                files["spec0" if len(spectra) == 1 else "spec1"].append(f"{pack(lanes_values, 24):x}")

        # Theta per subcarrier and element n
        theta = np.zeros((4, NFFT), dtype=np.int64)
        for index, (real, imag) in enumerate(spectra):
            out_real, out_imag = theta_ref.ifft(real, imag)
            theta[2 * index] = theta_ref.theta_of(out_real)
            theta[2 * index + 1] = theta_ref.theta_of(out_imag)

        samples = rng.integers(-512, 512, (beats, lanes, 8, 2))
        for beat in range(beats):
            files["store"].append(f"{pack(np.ravel([pack(s, 10) for s in samples[beat].reshape(-1, 2)]), 20):x}")

        for beat in range(beats):
            if beat > last_beat:
                files["theta"].append("0")
                files["y"].append("0")
                continue
            theta_values = []
            y_values = []
            for lane in range(lanes):
                element = lanes * beat + lane
                theta_values += [theta[q][element] for q in range(4)]
                for component in range(8):
                    angle = int(theta[component // 2][element]) if s1 else 0
                    cos, sin = theta_ref.cos_sin(angle)
                    x_real, x_imag = samples[first // lanes + beat][lane][component]
                    y_values.append(pack(theta_ref.rotate(int(x_real), int(x_imag), cos, sin), 12))
            files["theta"].append(f"{pack(theta_values, 12):x}")
            files["y"].append(f"{pack(y_values, 24):x}")

    for name, lines in files.items():
        (args.out / f"{name}.hex").write_text("\n".join(lines) + "\n")
    print(f"{args.segments} segments at LANES {lanes}")


if __name__ == "__main__":
    main()
