#!/usr/bin/env python3
"""Reference of the Wiener estimate, normalization and final rotation, and the bcpr_wiener unit-test vectors."""

import argparse
import math
import random
from pathlib import Path

COMPONENTS = 8
SLOTS = 5
ROWS = 32
ONE = 16384

# Descriptor fields (bcpr_defines.vh)
DESC_FIELDS = {
    "seq": (0, 4), "bank": (4, 1), "s1": (5, 1), "s2": (6, 1), "nsub": (7, 2), "p32": (9, 1),
    "nd5": (10, 1), "start": (11, 11), "len": (22, 11), "pindex": (33, 8), "phase": (41, 5),
    "aborted": (46, 1), "illegal": (47, 1), "first": (48, 11), "last": (59, 11),
    "store_slot": (70, 3), "spec_slot": (73, 2),
}


def pack_desc(**fields):
    word = 0
    for name, value in fields.items():
        low, width = DESC_FIELDS[name]
        assert 0 <= value < (1 << width), (name, value)
        word |= value << low
    return word


def desc_field(word, name):
    low, width = DESC_FIELDS[name]
    return (word >> low) & ((1 << width) - 1)


# ARITHMETIC

def rne(value, shift):
    """value / 2^shift rounded to nearest, ties to even."""
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def clamp(value, low, high):
    return max(low, min(high, value))


def sat(value, width):
    return clamp(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def rsq(index):
    return math.floor((1 << 18) / math.sqrt(index + 0.5) + 0.5)


def wiener_estimate(taps, estimates, comp):
    """taps[c][c'][slot], estimates[c'][slot] = (re, im); returns v^ of component comp."""
    acc_real = sum(taps[comp][source][slot] * estimates[source][slot][0]
                   for source in range(COMPONENTS) for slot in range(SLOTS))
    acc_imag = sum(taps[comp][source][slot] * estimates[source][slot][1]
                   for source in range(COMPONENTS) for slot in range(SLOTS))
    return (clamp(rne(acc_real, 14), -32767, 32767), clamp(rne(acc_imag, 14), -32767, 32767))


def normalize(a0, b0):
    """Spec steps 1 to 6; returns u = (u_r, u_i)."""
    if a0 == 0 and b0 == 0:
        return (ONE, 0)
    if b0 == 0:
        return (ONE if a0 > 0 else -ONE, 0)
    if a0 == 0:
        return (0, ONE if b0 > 0 else -ONE)
    largest = max(abs(a0), abs(b0))
    g = max(shift for shift in range(15) if (largest << shift) < (1 << 15))
    a = a0 << g
    b = b0 << g
    radius = a * a + b * b
    if radius >= 1 << 30:
        radius_scaled, exponent = radius // 4, 1
    else:
        radius_scaled, exponent = radius, 0
    index = radius_scaled // (1 << 22)
    assert 64 <= index <= 255
    y0 = rsq(index)
    square = y0 * y0
    h = (radius_scaled // (1 << 12)) * (square // (1 << 13))
    t = (3 * (1 << 33) - h) // (1 << 17)
    y1 = rne(y0 * t, 17)
    u_real = clamp(rne(a * y1, 15 + exponent), -ONE, ONE)
    u_imag = clamp(rne(b * y1, 15 + exponent), -ONE, ONE)
    return (u_real, u_imag)


def rotate(y, u):
    y_real, y_imag = y
    u_real, u_imag = u
    return (sat(rne(y_real * u_real + y_imag * u_imag, 14), 12),
            sat(rne(y_imag * u_real - y_real * u_imag, 14), 12))


def stage2_symbol(taps_row, estimates, y, s2, enabled):
    """One symbol: returns z per component and v^ per component."""
    z = []
    vhat = []
    for comp in range(COMPONENTS):
        v = wiener_estimate(taps_row, estimates, comp)
        vhat.append(v)
        u = normalize(*v) if (s2 and enabled) else (ONE, 0)
        z.append(rotate(y[comp], u))
    return z, vhat


# PACKING

def to_unsigned(value, width):
    assert -(1 << (width - 1)) <= value < (1 << (width - 1)), (value, width)
    return value & ((1 << width) - 1)


def pack_samples(samples):
    """samples[lane][comp] = (re, im), 12-bit each, lane 0 lowest."""
    word = 0
    for lane, symbol in enumerate(samples):
        for comp, (re, im) in enumerate(symbol):
            index = 8 * lane + comp
            word |= to_unsigned(re, 12) << (24 * index)
            word |= to_unsigned(im, 12) << (24 * index + 12)
    return word


def pack_estimates(estimates):
    """estimates[lane][c'][slot] = (re, im), 13-bit each."""
    word = 0
    for lane, per_lane in enumerate(estimates):
        for comp in range(COMPONENTS):
            for slot in range(SLOTS):
                re, im = per_lane[comp][slot]
                position = 26 * (40 * lane + 5 * comp + slot)
                word |= to_unsigned(re, 13) << position
                word |= to_unsigned(im, 13) << (position + 13)
    return word


def pack_bits(bits):
    return sum(int(bit) << index for index, bit in enumerate(bits))


def pack_rows(rows):
    return sum(row << (5 * lane) for lane, row in enumerate(rows))


def row_words(taps):
    """taps[bank][row][c][c'][slot] -> one hex row per bank x 32 + row, tap c x 40 + c' x 5 + slot."""
    lines = []
    for bank in range(2):
        for row in range(ROWS):
            word = 0
            for comp in range(COMPONENTS):
                for source in range(COMPONENTS):
                    for slot in range(SLOTS):
                        word |= to_unsigned(taps[bank][row][comp][source][slot], 16) << (
                            16 * (40 * comp + 5 * source + slot))
            lines.append(f"{word:01280x}")
    return lines


# STIMULUS

def random_taps(rng, style):
    def tap(comp, source, slot):
        if style == "identity":
            return ONE if (comp == source and slot == 2) else 0
        if style == "half":
            # multiples of 2^13 put the Wiener sum on rounding ties
            return 8192 * rng.randint(-3, 3)
        if style == "small":
            centre = ONE // 2 if comp == source and slot == 2 else 0
            return centre + rng.randint(-900, 900)
        return rng.randint(-32768, 32767)
    return [[[tap(comp, source, slot) for slot in range(SLOTS)] for source in range(COMPONENTS)]
            for comp in range(COMPONENTS)]


def random_estimates(rng, style, nd5):
    def value():
        if style == "zero":
            return (0, 0)
        if style == "axis":
            pick = rng.randrange(4)
            magnitude = rng.choice([1, 2, 3, 100, 4095, rng.randint(1, 4095)])
            sign = rng.choice([-1, 1])
            return [(sign * magnitude, 0), (0, sign * magnitude), (0, 0),
                    (rng.randint(-4096, 4095), rng.randint(-4096, 4095))][pick]
        if style == "tiny":
            return (rng.randint(-3, 3), rng.randint(-3, 3))
        return (rng.randint(-4096, 4095), rng.randint(-4096, 4095))

    estimates = [[value() for _ in range(SLOTS)] for _ in range(COMPONENTS)]
    if not nd5:
        for comp in range(COMPONENTS):
            estimates[comp][0] = (0, 0)
            estimates[comp][4] = (0, 0)
    return estimates


def random_y(rng):
    extreme = [-2048, 2047, 0]
    return [(rng.choice(extreme) if rng.random() < 0.05 else rng.randint(-2048, 2047),
             rng.choice(extreme) if rng.random() < 0.05 else rng.randint(-2048, 2047))
            for _ in range(COMPONENTS)]


def build(lanes, seed, segments):
    rng = random.Random(seed)
    styles = ["identity", "small", "full", "half", "small"]
    taps = [[random_taps(rng, styles[(bank * ROWS + row) % len(styles)]) for row in range(ROWS)]
            for bank in range(2)]
    backdoor = row_words(taps)

    def table_accesses(phase, banks, writes, reads):
        """Writes then read-backs through the table port, applied to the reference taps."""
        accesses = []
        for _ in range(writes):
            bank = rng.choice(banks)
            row, comp, source, slot = rng.randrange(ROWS), rng.randrange(8), rng.randrange(8), rng.randrange(5)
            value = rng.randint(-32768, 32767)
            upper = rng.randrange(1 << 16)
            taps[bank][row][comp][source][slot] = value
            address = row * 512 + comp * 64 + source * 8 + slot
            accesses.append((phase, 1, bank, address, (upper << 16) | to_unsigned(value, 16), 0))
        for _ in range(reads):
            bank = rng.choice(banks)
            row, comp, source, slot = rng.randrange(ROWS), rng.randrange(8), rng.randrange(8), rng.randrange(5)
            address = row * 512 + comp * 64 + source * 8 + slot
            accesses.append((phase, 0, bank, address, 0, to_unsigned(taps[bank][row][comp][source][slot], 16)))
        return accesses

    # Part 1 runs after table accesses to both banks. Part 2 reads bank 0
    # while the table port writes bank 1, which part 3 then reads.
    apb = table_accesses(0, (0, 1), 120, 40)
    parts = [segments - 2 * (segments // 3), segments // 3, segments // 3]

    cycles = []
    expected = []
    seq = 0
    for segment in range(segments):
        part = 1 if segment < parts[0] else 2 if segment < parts[0] + parts[1] else 3
        if segment == parts[0] + parts[1]:
            apb += table_accesses(1, (1,), 80, 40)
        p32 = rng.randrange(2)
        period = 32 if p32 else 16
        nd5 = rng.randrange(2)
        s2 = 0 if segment % 5 == 3 else 1
        nsub = rng.randrange(4)
        bank = rng.randrange(2) if part == 1 else part - 2
        est_style = ["random", "axis", "zero", "tiny", "random", "axis"][segment % 6]
        beats = rng.randint(1, 12)
        start = rng.randrange(2048 - beats * lanes)
        desc = pack_desc(seq=seq, bank=bank, s1=1, s2=s2, nsub=nsub, p32=p32, nd5=nd5,
                         start=start, len=4 * rng.randint(1, 387), pindex=rng.randrange(256),
                         phase=rng.randrange(period), first=rng.randrange(2048),
                         last=rng.randrange(2048), store_slot=rng.randrange(5), spec_slot=rng.randrange(3))
        seq = (seq + 1) % 16
        for beat in range(beats):
            rows = [rng.randrange(period) for _ in range(lanes)]
            if beat % 3 == 1:
                boundary = rng.randrange(lanes + 1)
                rows = [period - lanes + boundary + lane if lane < lanes - boundary else lane - (lanes - boundary)
                        for lane in range(lanes)]
                rows = [row % period for row in rows]
            enables = [1 if rng.random() < 0.85 else 0 for _ in range(lanes)]
            pilots = [rng.randrange(2) for _ in range(lanes)]
            ys = [random_y(rng) for _ in range(lanes)]
            ests = [random_estimates(rng, est_style, nd5) for _ in range(lanes)]
            zs = []
            zero = False
            for lane in range(lanes):
                z, vhat = stage2_symbol(taps[bank][rows[lane]], ests[lane], ys[lane], s2, enables[lane])
                zs.append(z)
                if s2 and enables[lane]:
                    for comp in range(COMPONENTS):
                        if comp // 2 <= nsub and vhat[comp] == (0, 0):
                            zero = True
            first = int(beat == 0)
            last = int(beat == beats - 1)
            cycles.append((part, 1, first, last, pack_bits(enables), pack_bits(pilots), pack_rows(rows), desc,
                           pack_samples(ys), pack_estimates(ests)))
            expected.append((first, last, pack_bits(enables), pack_bits(pilots), desc, pack_samples(zs),
                             int(zero)))
        for _ in range(rng.choice([0, 0, 1, 3, 30])):
            cycles.append((part, 0, 0, 0, 0, 0, 0, desc, 0, 0))
    return backdoor, apb, cycles, expected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=4, choices=[1, 4])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--segments", type=int, default=40)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    backdoor, apb, cycles, expected = build(args.lanes, args.seed, args.segments)
    (args.out / "dtable.hex").write_text("\n".join(backdoor) + "\n")
    (args.out / "apb.txt").write_text(
        "".join(f"{phase} {write} {bank} {address:x} {wdata:x} {rdata:x}\n"
                for phase, write, bank, address, wdata, rdata in apb))
    (args.out / "stimulus.txt").write_text("".join(" ".join(f"{field:x}" for field in cycle) + "\n"
                                                   for cycle in cycles))
    (args.out / "expected.txt").write_text("".join(" ".join(f"{field:x}" for field in beat) + "\n"
                                                   for beat in expected))
    print(f"{len(cycles)} cycles, {len(expected)} beats, {len(apb)} table accesses")


if __name__ == "__main__":
    main()
