"""Dispersion table, guard and RDE rings of the equalizer slice, designed as firmware does."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

NFFT = 2048
UNIT = 16384
SPEED_OF_LIGHT = 299792458.0
WAVELENGTH = 1550e-9
BAUD = 45e9
ROLLOFF = 0.1
GUARD_STEP = 8
MAX_RINGS = 16
OUTPUT_GAIN = 4  # equalizer output units per input LSB at unit taps


# DISPERSION


def beta2_length(cd_psnm):
    """Accumulated beta2 L in s^2 for a dispersion of cd_psnm ps/nm at 1,550 nm (negative for D > 0)."""
    dispersion = cd_psnm * 1e-12 / 1e-9
    return -dispersion * WAVELENGTH**2 / (2 * math.pi * SPEED_OF_LIGHT)


def bin_omega(baud=BAUD, nfft=NFFT):
    """Angular frequency of each bin in natural order at two samples per symbol."""
    k = np.arange(nfft)
    signed = np.where(k < nfft // 2, k, k - nfft)
    return 2 * math.pi * signed * (2 * baud) / nfft


def cd_response(cd_psnm, baud=BAUD, nfft=NFFT):
    """Fiber response exp(-j beta2 L omega^2 / 2) per bin; the table holds its inverse."""
    return np.exp(-0.5j * beta2_length(cd_psnm) * bin_omega(baud, nfft) ** 2)


def rrc_response(freq, baud=BAUD, rolloff=ROLLOFF):
    """Root-raised-cosine amplitude at freq in Hz, one in the flat band."""
    f = np.abs(freq) / baud
    low, high = (1 - rolloff) / 2, (1 + rolloff) / 2
    edge = np.clip((f - low) / (high - low), 0.0, 1.0)
    return np.sqrt(0.5 * (1 + np.cos(np.pi * edge)))


def rrc_amplitude(baud=BAUD, rolloff=ROLLOFF, nfft=NFFT):
    return rrc_response(bin_omega(baud, nfft) / (2 * math.pi), baud, rolloff)


def cd_table(cd_psnm, baud=BAUD, nfft=NFFT, matched=False, rolloff=ROLLOFF):
    """Table entries (I, Q) as int64 arrays, 1.0 = 16,384, optionally with the matched filter folded in."""
    angle = 0.5 * beta2_length(cd_psnm) * bin_omega(baud, nfft) ** 2
    gain = rrc_amplitude(baud, rolloff, nfft) if matched else 1.0
    real = np.round(UNIT * gain * np.cos(angle)).astype(np.int64)
    imag = np.round(UNIT * gain * np.sin(angle)).astype(np.int64)
    return real, imag


def table_words(real, imag):
    """32-bit words with I in the low half and Q in the high half."""
    return (np.asarray(real, dtype=np.int64) & 0xFFFF) | (np.asarray(imag, dtype=np.int64) & 0xFFFF) << 16


def spread_samples(cd_psnm, baud=BAUD, rolloff=ROLLOFF):
    """Time spread 2 pi |beta2 L| B of the signal band, in samples at two samples per symbol."""
    band = baud * (1 + rolloff)
    return 2 * math.pi * abs(beta2_length(cd_psnm)) * band * 2 * baud


def guard(cd_psnm, baud=BAUD, rolloff=ROLLOFF):
    spread = spread_samples(cd_psnm, baud, rolloff)
    return max(GUARD_STEP, int(math.ceil(spread / GUARD_STEP)) * GUARD_STEP)


# CONSTELLATION AND RINGS


def constellation():
    """Shaped 8-PAM levels and probabilities of the generator, and their RMS."""
    import gen

    return gen.LEVELS, gen.LEVEL_PROB, gen.LEVEL_RMS


def ring_levels(rms):
    """Radius squared of every 64-QAM ring and the probability of each, for a constellation of rms per component."""
    levels, prob, level_rms = constellation()
    amplitude = rms / level_rms
    radius2 = (levels[:, None] ** 2 + levels[None, :] ** 2) * amplitude**2
    weight = prob[:, None] * prob[None, :]
    values, inverse = np.unique(np.round(radius2.reshape(-1), 9), return_inverse=True)
    return values, np.bincount(inverse, weights=weight.reshape(-1))


def cma_radius2(rms):
    """R^2 = E|a|^4 / E|a|^2 of the shaped constellation."""
    radius2, prob = ring_levels(rms)
    return float(np.sum(prob * radius2**2) / np.sum(prob * radius2))


def rings(rms):
    """Radius squared and upper threshold of each ring, float; the last threshold is open (inf)."""
    radius2, _ = ring_levels(rms)
    assert radius2.size <= MAX_RINGS
    upper = np.append(0.5 * (radius2[:-1] + radius2[1:]), np.inf)
    return radius2, upper


def ring_decide(power, radius2, upper):
    """R_d^2 for each |y|^2: the first ring whose upper threshold is above it, else the last."""
    index = np.searchsorted(upper, power, side="right")
    return radius2[np.minimum(index, radius2.size - 1)]


def bank_rings(rms):
    """Integer ring table for output units of rms per component: R2 and TH words, ring count and CMA radius.

    The last ring's threshold is the largest 20-bit value, so no power is above it.
    """
    radius2, upper = rings(rms)
    values = np.round(radius2).astype(np.int64)
    limits = np.append(np.round(upper[:-1]).astype(np.int64), (1 << 20) - 1)
    assert values.max() < (1 << 20)
    words = np.zeros(2 * MAX_RINGS, dtype=np.int64)
    words[0 : 2 * values.size : 2] = values
    words[1 : 2 * values.size : 2] = limits
    return words, values.size, int(round(cma_radius2(rms)))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Design the dispersion table, guard and rings.")
    parser.add_argument("--cd-psnm", type=float, default=3400.0)
    parser.add_argument("--baud", type=float, default=BAUD)
    parser.add_argument("--rolloff", type=float, default=ROLLOFF)
    parser.add_argument("--rms", type=float, default=32.0, help="constellation RMS per component in input LSB (the input level)")
    parser.add_argument("--matched", action="store_true", help="fold the root-raised-cosine matched filter into the table")
    parser.add_argument("--out", default=None, help="file for the 2,048 table words, one per line")
    args = parser.parse_args(argv)

    real, imag = cd_table(args.cd_psnm, args.baud, matched=args.matched, rolloff=args.rolloff)
    words = table_words(real, imag)
    if args.out:
        with open(args.out, "w") as handle:
            handle.write("".join("%08x\n" % int(w) for w in words))
    radius2, upper = rings(args.rms)
    words_ring, count, radius = bank_rings(args.rms * OUTPUT_GAIN)
    print("beta2 L %.1f ps^2, spread %.1f samples, guard %d" % (beta2_length(args.cd_psnm) * 1e24, spread_samples(args.cd_psnm, args.baud, args.rolloff), guard(args.cd_psnm, args.baud, args.rolloff)))
    print("CMA R^2 %.2f input LSB^2, CMA_RADIUS %d, RING_COUNT %d" % (cma_radius2(args.rms), radius, count))
    print("ring  radius^2     upper      R2      TH")
    for number, (value, limit) in enumerate(zip(radius2, upper)):
        print("%4d  %8.2f  %8.2f  %6d  %6d" % (number, value, limit, words_ring[2 * number], words_ring[2 * number + 1]))
    if not args.out:
        print("words[0:4] " + " ".join("%08x" % int(w) for w in words[:4]))


if __name__ == "__main__":
    main()
