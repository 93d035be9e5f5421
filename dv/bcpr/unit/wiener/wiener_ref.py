#!/usr/bin/env python3
"""Reference of the Wiener estimate, normalization and final rotation, and the bcpr_wiener unit-test vectors."""

import argparse
import math
import random
import sys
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


def wiener_estimate(taps, estimates, comp):
    """taps[c][c'][slot], estimates[c'][slot] = (re, im); returns v^ of component comp."""
    acc_real = sum(taps[comp][source][slot] * estimates[source][slot][0]
                   for source in range(COMPONENTS) for slot in range(SLOTS))
    acc_imag = sum(taps[comp][source][slot] * estimates[source][slot][1]
                   for source in range(COMPONENTS) for slot in range(SLOTS))
    return (clamp(rne(acc_real, 14), -32767, 32767), clamp(rne(acc_imag, 14), -32767, 32767))


# BIPARTITE RECIPROCAL SQUARE ROOT

def round_nearest(value):
    return math.floor(value + 0.5)


def rsa(octave, t0, t1):
    x_a = 2 ** octave * (1 + (512 * t0 + 16 * t1 + 8) / 2 ** 14)
    return round_nearest(2 ** 17 / math.sqrt(x_a))


def rsb(octave, t0, t2):
    x_b = 2 ** octave * (1 + (512 * t0 + 256) / 2 ** 14)
    return round_nearest(-(2 ** 16) * x_b ** -1.5 * 2 ** octave * (t2 - 7.5) / 2 ** 14)


RSA = [[[rsa(o, t0, t1) for t1 in range(32)] for t0 in range(32)] for o in range(2)]
RSB = [[[rsb(o, t0, t2) for t2 in range(16)] for t0 in range(32)] for o in range(2)]


def reciprocal_root(reduced):
    """y1 for R' in 2^28 to 2^30 - 1, about 2^31 / sqrt(R')."""
    octave = 1 if reduced >= 1 << 29 else 0
    t = reduced // (1 << (14 + octave)) - 16384
    t0, t1, t2 = t // 512, (t // 16) % 32, t % 16
    return RSA[octave][t0][t1] + RSB[octave][t0][t2]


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
        reduced, exponent = radius // 4, 1
    else:
        reduced, exponent = radius, 0
    assert (1 << 28) <= reduced < (1 << 30)
    y1 = reciprocal_root(reduced)
    u_real = clamp(rne(a * y1, 17 + exponent), -ONE, ONE)
    u_imag = clamp(rne(b * y1, 17 + exponent), -ONE, ONE)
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
        phase = rng.randrange(period)
        desc = pack_desc(seq=seq, bank=bank, s1=1, s2=s2, nsub=nsub, p32=p32, nd5=nd5,
                         start=start, len=4 * rng.randint(1, 387), pindex=rng.randrange(256),
                         phase=phase, first=rng.randrange(2048),
                         last=rng.randrange(2048), store_slot=rng.randrange(5), spec_slot=rng.randrange(3))
        seq = (seq + 1) % 16

        def row(k):
            return (k - phase + period // 2) % period

        # a beat holds the LANES symbols from a multiple of LANES, so its rows
        # are consecutive and wrap to row 0 at the next pilot's cell
        starts = range(0, 2048, lanes)
        wrapping = [k for k in starts if any(row(k + lane) == 0 for lane in range(lanes))]
        for beat in range(beats):
            first_symbol = rng.choice(wrapping) if beat % 3 == 1 else rng.choice(starts)
            rows = [row(first_symbol + lane) for lane in range(lanes)]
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


# SELF-CHECK OF THE NORMALIZATION
#
# The bound on |u| is relative: |u| / 16,384 lies within 7e-5 of one. The
# direction of u differs from that of v^ only by the rounding of its two
# components, at most 0.71 / 16,384 rad.

NORM_BOUND = 7e-5
ANGLE_BOUND = 0.71 / ONE


def table_check():
    errors = []
    for table, low, high in ((RSA, 65544, 131040), (RSB, None, None)):
        values = [value for octave in table for row in octave for value in row]
        if low is not None and (min(values) < low or max(values) > high):
            errors.append("RSA spans %d to %d" % (min(values), max(values)))
    for octave in range(2):
        for t0 in range(32):
            for t1 in range(32):
                x_a = 2 ** octave * (1 + (512 * t0 + 16 * t1 + 8) / 2 ** 14)
                exact = 2 ** 17 / math.sqrt(x_a)
                if abs(exact - math.floor(exact) - 0.5) < 1e-6:
                    errors.append("RSA[%d][%d][%d] is a rounding tie" % (octave, t0, t1))
            for t2 in range(16):
                x_b = 2 ** octave * (1 + (512 * t0 + 256) / 2 ** 14)
                exact = -(2 ** 16) * x_b ** -1.5 * 2 ** octave * (t2 - 7.5) / 2 ** 14
                if abs(exact - math.floor(exact) - 0.5) < 1e-6:
                    errors.append("RSB[%d][%d][%d] is a rounding tie" % (octave, t0, t2))
    return errors


def bin_vectors(rng, per_bin=3):
    """(a0, b0) pairs with g = 0 whose R' falls in every table bin, for e = 0 and e = 1.

    Returns the pairs and the number of table bins (o, t) that no pair reaches.
    With e = 1 the last bin (t = 16,383) is out of reach, because R is at most
    2 x 32,767^2.
    """
    pairs = []
    reached = set()
    for octave, exponent in ((0, 0), (1, 0), (0, 1)):
        width = 1 << (14 + octave + 2 * exponent)
        for t in range(16384):
            low = (1 << (28 + octave + 2 * exponent)) + t * width
            # b so that a can lie in 2^14 to 2^15 - 1
            b_low = max(1, math.isqrt(max(0, low - (1 << 30))))
            b_high = min((1 << 15) - 1, math.isqrt(low + width - 1 - (1 << 28)))
            found = []
            for _ in range(400):
                b = rng.randint(b_low, b_high)
                a = math.isqrt(low - b * b - 1) + 1
                if low <= a * a + b * b < low + width and (1 << 14) <= a < (1 << 15):
                    found.append((a, b))
                    if len(found) == per_bin:
                        break
            if found:
                reached.add((octave, t))
            for a, b in found:
                if rng.random() < 0.5:
                    a, b = b, a
                pairs.append((a * rng.choice((-1, 1)), b * rng.choice((-1, 1))))
    return pairs, 2 * 16384 - len(reached)


def random_vectors(rng, count):
    pairs = []
    for index in range(count):
        limit = [32767, 4095, 300, 20, 2][index % 5]
        a0, b0 = rng.randint(-limit, limit), rng.randint(-limit, limit)
        pairs.append((a0, b0))
    for value in (1, 2, 3, 16383, 16384, 32767, -32767):
        pairs += [(value, 1), (1, value), (value, value), (-value, value), (value, -1)]
    return [(a0, b0) for a0, b0 in pairs if a0 and b0]


def norm_check(pairs):
    worst_magnitude = worst_angle = 0.0
    failures = []
    for a0, b0 in pairs:
        u_real, u_imag = normalize(a0, b0)
        magnitude = abs(math.hypot(u_real, u_imag) / ONE - 1)
        angle = abs(math.remainder(math.atan2(u_imag, u_real) - math.atan2(b0, a0), 2 * math.pi))
        worst_magnitude = max(worst_magnitude, magnitude)
        worst_angle = max(worst_angle, angle)
        if magnitude > NORM_BOUND or angle > ANGLE_BOUND:
            failures.append((a0, b0, u_real, u_imag))
    return worst_magnitude, worst_angle, failures


def rotation_check(rng, count):
    """|z| against |y| for |y| up to 2,047, where the 12-bit saturation cannot act."""
    worst = 0.0
    for _ in range(count):
        while True:
            y = (rng.randint(-2048, 2047), rng.randint(-2048, 2047))
            if math.hypot(*y) <= 2047:
                break
        limit = rng.choice((32767, 300, 3))
        u = normalize(rng.randint(-limit, limit), rng.randint(-limit, limit))
        z = rotate(y, u)
        worst = max(worst, abs(math.hypot(*z) - math.hypot(*y)))
    return worst


def self_check(seed=1):
    rng = random.Random(seed)
    results = []
    errors = table_check()
    results.append(("tables: RSA in 65,544 to 131,040, no rounding ties", not errors, "; ".join(errors[:3])))
    pairs, missing = bin_vectors(rng)
    magnitude, angle, failures = norm_check(pairs)
    results.append(("every table bin (%d vectors)" % len(pairs), not failures and not missing,
                    "max |u| error %.2e, max angle %.2e rad, %d bins not reached, %d failures %s"
                    % (magnitude, angle, missing, len(failures), failures[:3])))
    pairs = random_vectors(rng, 200000)
    magnitude, angle, failures = norm_check(pairs)
    results.append(("random v^ (%d vectors)" % len(pairs), not failures,
                    "max |u| error %.2e, max angle %.2e rad, %d failures %s"
                    % (magnitude, angle, len(failures), failures[:3])))
    special = {(0, 0): (ONE, 0), (7, 0): (ONE, 0), (-7, 0): (-ONE, 0), (0, 5): (0, ONE), (0, -5): (0, -ONE)}
    wrong = [(v, normalize(*v)) for v, u in special.items() if normalize(*v) != u]
    results.append(("steps 1 and 2", not wrong, str(wrong)))
    worst = rotation_check(rng, 100000)
    results.append(("|z| against |y|", worst <= 1.0, "max difference %.3f LSB" % worst))
    failed = 0
    for name, ok, detail in results:
        failed += not ok
        print("%s %s: %s" % ("PASS" if ok else "FAIL", name, detail))
    print("%d passed, %d failed" % (len(results) - failed, failed))
    return failed == 0


# TABLE ENTRY SWEEP
# y1 is one RSA entry plus one RSB entry, so an entry one LSB off moves y1
# by one. A vector probes an entry in one direction when u changes with y1
# moved that way. The sweep walks R' up through every bin of both octaves
# and keeps the vectors that probe an entry in a direction not yet probed.

def table_indices(reduced):
    """RSA index (o, t0, t1) and RSB index (o, t0, t2) of R'."""
    octave = 1 if reduced >= 1 << 29 else 0
    t = reduced // (1 << (14 + octave)) - 16384
    return (octave, t // 512, (t // 16) % 32), (octave, t // 512, t % 16)


def normalize_parts(a0, b0):
    """a, b, e and R' of step 3 for a0, b0 both nonzero."""
    largest = max(abs(a0), abs(b0))
    g = max(shift for shift in range(15) if (largest << shift) < (1 << 15))
    a = a0 << g
    b = b0 << g
    radius = a * a + b * b
    exponent = int(radius >= 1 << 30)
    return a, b, exponent, radius >> (2 * exponent)


def unit_from_root(a, b, exponent, y1):
    return (clamp(rne(a * y1, 17 + exponent), -ONE, ONE), clamp(rne(b * y1, 17 + exponent), -ONE, ONE))


def probes(a0, b0):
    """Directions (+1, -1) in which this vector sees its two table entries."""
    a, b, exponent, reduced = normalize_parts(a0, b0)
    y1 = reciprocal_root(reduced)
    u = unit_from_root(a, b, exponent, y1)
    return [step for step in (1, -1) if unit_from_root(a, b, exponent, y1 + step) != u]


def sweep_vectors(seed, tries=200):
    rng = random.Random(seed)
    wanted = {("a", o, t0, t1, step) for o in range(2) for t0 in range(32) for t1 in range(32) for step in (1, -1)}
    wanted |= {("b", o, t0, t2, step) for o in range(2) for t0 in range(32) for t2 in range(16) for step in (1, -1)}
    pairs = []
    for octave in range(2):
        width = 1 << (14 + octave)
        for t in range(16384):
            index_a, index_b = table_indices((1 << (28 + octave)) + t * width)
            missing = {step for step in (1, -1)
                       if ("a",) + index_a + (step,) in wanted or ("b",) + index_b + (step,) in wanted}
            if not missing:
                continue
            low = (1 << (28 + octave)) + t * width
            b_low = max(1, math.isqrt(max(0, low - (1 << 30))))
            b_high = min((1 << 15) - 1, math.isqrt(low + width - 1 - (1 << 28)))
            for _ in range(tries):
                b = rng.randint(b_low, b_high)
                a = math.isqrt(low - b * b - 1) + 1
                if not (low <= a * a + b * b < low + width and (1 << 14) <= a < (1 << 15)):
                    continue
                if rng.random() < 0.5:
                    a, b = b, a
                a, b = a * rng.choice((-1, 1)), b * rng.choice((-1, 1))
                seen = set(probes(a, b)) & missing
                if seen:
                    pairs.append((a, b))
                    for step in seen:
                        wanted.discard(("a",) + index_a + (step,))
                        wanted.discard(("b",) + index_b + (step,))
                    missing -= seen
                if not missing:
                    break
    return pairs, sorted(wanted)


def faulty_normalize(a0, b0, table, index, step):
    """normalize with one table entry moved by step."""
    a, b, exponent, reduced = normalize_parts(a0, b0)
    index_a, index_b = table_indices(reduced)
    y1 = reciprocal_root(reduced)
    if (table == "a" and index_a == index) or (table == "b" and index_b == index):
        y1 += step
    return unit_from_root(a, b, exponent, y1)


def sweep_check(pairs):
    """Every entry of both tables, moved by one LSB either way, changes u for some vector; returns the faults missed."""
    by_entry = {}
    for a0, b0 in pairs:
        if a0 == 0 or b0 == 0:
            continue
        index_a, index_b = table_indices(normalize_parts(a0, b0)[3])
        by_entry.setdefault(("a", index_a), []).append((a0, b0))
        by_entry.setdefault(("b", index_b), []).append((a0, b0))
    missed = []
    entries = [("a", (o, t0, t1)) for o in range(2) for t0 in range(32) for t1 in range(32)]
    entries += [("b", (o, t0, t2)) for o in range(2) for t0 in range(32) for t2 in range(16)]
    for table, index in entries:
        for step in (1, -1):
            if not any(faulty_normalize(a0, b0, table, index, step) != normalize(a0, b0)
                       for a0, b0 in by_entry.get((table, index), [])):
                missed.append((table, index, step))
    return missed


def write_sweep_vectors(path, seed):
    """The sweep in the format of the normalization vectors, with the entry directions and faults it misses."""
    pairs, unprobed = sweep_vectors(seed)
    missed = sweep_check(pairs)
    lines = []
    for a0, b0 in pairs:
        u_real, u_imag = normalize(a0, b0)
        lines.append(" ".join(f"{to_unsigned(value, 16):04x}" for value in (a0, b0, u_real, u_imag)))
    Path(path).write_text("\n".join(lines) + "\n")
    return len(lines), unprobed, missed


def write_norm_vectors(path, seed):
    """v^ and its u, one "a0 b0 u_r u_i" line each in 16-bit hex, for every table bin and random v^."""
    rng = random.Random(seed)
    pairs, _ = bin_vectors(rng, per_bin=2)
    pairs += random_vectors(rng, 20000)
    pairs += [(0, 0), (9, 0), (-9, 0), (0, 4), (0, -4), (32767, 0), (0, -32767)]
    lines = []
    for a0, b0 in pairs:
        u_real, u_imag = normalize(a0, b0)
        lines.append(" ".join(f"{to_unsigned(value, 16):04x}" for value in (a0, b0, u_real, u_imag)))
    Path(path).write_text("\n".join(lines) + "\n")
    return len(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=4, choices=[1, 4])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--segments", type=int, default=40)
    parser.add_argument("--out", type=Path)
    parser.add_argument("--self-check", action="store_true", help="check the normalization and exit")
    parser.add_argument("--norm-vectors", type=Path, help="write normalization vectors to this file and exit")
    parser.add_argument("--sweep-vectors", type=Path,
                        help="write vectors that see a one-LSB error in every table entry to this file and exit")
    args = parser.parse_args()
    if args.self_check:
        return 0 if self_check(args.seed) else 1
    if args.norm_vectors is not None:
        print(f"{write_norm_vectors(args.norm_vectors, args.seed)} normalization vectors")
        return 0
    if args.sweep_vectors is not None:
        count, unprobed, missed = write_sweep_vectors(args.sweep_vectors, args.seed)
        print(f"{count} table sweep vectors, {len(unprobed)} entry directions unprobed, "
              f"{len(missed)} one-LSB table faults unseen {missed[:4]}")
        return 0 if not unprobed and not missed else 1
    if args.out is None:
        parser.error("--out is required")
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
    return 0


if __name__ == "__main__":
    sys.exit(main())
