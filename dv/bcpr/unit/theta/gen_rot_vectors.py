#!/usr/bin/env python3
"""Vectors for the sine/cosine and rotation test: every angle with random and extreme samples.

The last four passes hold every angle with x at one corner of the input range,
so that the quadrant boundaries and the widest sums x_re + x_im and cos +/- sin
of the three-multiplication rotation meet the largest codes.
"""

import argparse
from pathlib import Path

import numpy as np

import theta_ref

PASSES = 8
EXTREMES = [-512, -511, -1, 0, 1, 511]
CORNERS = [(-512, -512), (-512, 511), (511, -512), (511, 511)]


def pack_sample(real, imag, width):
    mask = (1 << width) - 1
    return ((imag & mask) << width) | (real & mask)


def vector(angle, x_real, x_imag):
    cos, sin = theta_ref.cos_sin(angle)
    y_real, y_imag = theta_ref.rotate(x_real, x_imag, cos, sin)
    return (
        f"{angle:03x} {pack_sample(x_real, x_imag, 10):05x} "
        f"{cos & 0xFFFF:04x} {sin & 0xFFFF:04x} {pack_sample(y_real, y_imag, 12):06x}"
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    for pass_index in range(PASSES):
        angles = rng.permutation(theta_ref.THETA_MOD) if pass_index else np.arange(theta_ref.THETA_MOD)
        for angle in angles:
            angle = int(angle)
            if pass_index < 2:
                x_real, x_imag = (int(v) for v in rng.choice(EXTREMES, 2))
            else:
                x_real, x_imag = (int(v) for v in rng.integers(-512, 512, 2))
            lines.append(vector(angle, x_real, x_imag))
    for x_real, x_imag in CORNERS:
        for angle in range(theta_ref.THETA_MOD):
            lines.append(vector(angle, x_real, x_imag))
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines) + "\n")
    print(f"{len(lines)} vectors")


if __name__ == "__main__":
    main()
