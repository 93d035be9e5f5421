#!/usr/bin/env python3
"""Reference of the pilot positions, preliminary estimates and estimate slots, and the bcpr_pilot unit-test vectors."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "wiener"))
from wiener_ref import COMPONENTS, SLOTS, pack_bits, pack_desc, pack_estimates, pack_rows, pack_samples  # noqa: E402

VALID_FIRST = 250
VALID_LAST = 1797
NFFT = 2048
EST_MAX = (1 << 12) - 1


def nearest_pilot(k, phase, period):
    return (k - phase + period // 2) // period


def pilot_position(n, phase, period):
    return phase + n * period


def is_pilot(k, phase, period):
    return k >= phase and (k - phase) % period == 0


def row_of(k, phase, period):
    return k - pilot_position(nearest_pilot(k, phase, period), phase, period) + period // 2


def estimate(y, word):
    """v = y conj(q) per component. The only sum outside 13 bits, 4,096, is limited to 4,095."""
    v = []
    for comp in range(COMPONENTS):
        q_real = 1 - 2 * ((word >> (2 * comp)) & 1)
        q_imag = 1 - 2 * ((word >> (2 * comp + 1)) & 1)
        y_real, y_imag = y[comp]
        v_real = y_real * q_real + y_imag * q_imag
        v_imag = y_imag * q_real - y_real * q_imag
        v.append((min(v_real, EST_MAX), min(v_imag, EST_MAX)))
    return v


def stage_range(lanes, s2, start, length, phase, period, nd):
    half_span = (nd - 1) // 2
    if s2:
        first = pilot_position(nearest_pilot(start, phase, period) - half_span, phase, period)
        last = pilot_position(nearest_pilot(start + length - 1, phase, period) + half_span, phase, period)
        return lanes * (first // lanes), last
    return lanes * (start // lanes), start + length - 1


def legal(start, length, phase, period, nd):
    half_span = (nd - 1) // 2
    return (phase < period
            and pilot_position(nearest_pilot(start, phase, period) - half_span, phase, period) >= VALID_FIRST
            and pilot_position(nearest_pilot(start + length - 1, phase, period) + half_span, phase,
                               period) <= VALID_LAST)


def y_delay(lanes, period, nd):
    """y delay in beats: P/2 + N'_d P symbols."""
    return (period // 2 + (nd - 1) // 2 * period) // lanes


# SEGMENTS

def legal_window(rng, period, nd, phase, where, longest):
    """A legal window; where is 'first' for a first pilot at 250, 'last' for a last pilot at 1797."""
    half_span = (nd - 1) // 2
    lowest = -(-(VALID_FIRST - phase) // period)
    highest = (VALID_LAST - phase) // period
    if where == "first":
        low = lowest
    else:
        low = rng.randint(lowest, highest - 2 * half_span)
    centre = low + half_span
    for _ in range(1000):
        start = pilot_position(centre, phase, period) - period // 2 + rng.randrange(period)
        length = 4 * rng.randint(1, longest // 4)
        if where == "last":
            end_centre = highest - half_span
            last = pilot_position(end_centre, phase, period) - period // 2 + rng.randrange(period)
            length = last - start + 1
            length -= length % 4
            if length < 4 or length > 1548:
                continue
        if start + length <= NFFT and legal(start, length, phase, period, nd):
            return start, length
    raise RuntimeError("no legal window")


def segment_list(rng, lanes, count):
    cases = []
    # phases 1 to 3 at both periods and both N_d, then the valid-region edges
    for period in (16, 32):
        for nd in (3, 5):
            for phase in (1, 2, 3):
                cases.append(dict(period=period, nd=nd, phase=phase, s2=1, where="any"))
    # stage 2 off, one with a phase past P
    cases.append(dict(period=16, nd=3, phase=21, s2=0, where="any"))
    cases.append(dict(period=32, nd=5, phase=7, s2=0, where="any"))
    for period, first_phase, last_phase in ((16, 10, 5), (32, 26, 5)):
        cases.append(dict(period=period, nd=5, phase=first_phase, s2=1, where="first"))
        cases.append(dict(period=period, nd=3, phase=last_phase, s2=1, where="last"))
    while len(cases) < count:
        period = rng.choice((16, 32))
        if rng.random() < 0.2:
            cases.append(dict(period=period, nd=rng.choice((3, 5)), phase=rng.randrange(32), s2=0,
                              where="any"))
        else:
            cases.append(dict(period=period, nd=rng.choice((3, 5)), phase=rng.randrange(period), s2=1,
                              where=rng.choice(("any", "any", "first", "last"))))
    rng.shuffle(cases)
    return cases


def build(lanes, seed, count, longest):
    rng = random.Random(seed)
    table = [[rng.randrange(1 << 16) for _ in range(256)] for _ in range(2)]
    table_port = []
    for bank in range(2):
        for entry in range(256):
            table_port.append((1, bank, entry, (rng.randrange(1 << 16) << 16) | table[bank][entry], 0))
    for _ in range(32):
        bank, entry = rng.randrange(2), rng.randrange(256)
        table_port.append((0, bank, entry, 0, table[bank][entry]))

    segments = []
    seq = 0
    for case in segment_list(rng, lanes, count):
        period, nd, phase, s2 = case["period"], case["nd"], case["phase"], case["s2"]
        if s2:
            start, length = legal_window(rng, period, nd, phase, case["where"], longest)
        else:
            length = 4 * rng.randint(1, longest // 4)
            start = rng.randrange(NFFT - length)
        first, last = stage_range(lanes, s2, start, length, phase, period, nd)
        pindex = rng.randrange(256)
        bank = rng.randrange(2)
        desc = pack_desc(seq=seq, bank=bank, s1=1, s2=s2, nsub=rng.randrange(4), p32=int(period == 32),
                         nd5=int(nd == 5), start=start, len=length, pindex=pindex, phase=phase, first=first,
                         last=last, store_slot=rng.randrange(5), spec_slot=rng.randrange(3))

        # y beats from m to the beat holding e
        end = lanes * (last // lanes) + lanes - 1
        y = {k: [(rng.choice((-2048, 2047)) if rng.random() < 0.03 else rng.randint(-2048, 2047),
                  rng.choice((-2048, 2047)) if rng.random() < 0.03 else rng.randint(-2048, 2047))
                 for _ in range(COMPONENTS)] for k in range(first, end + 1)}
        pilots = {}
        for n in range(NFFT):
            position = pilot_position(n, phase, period)
            if first <= position <= last:
                if rng.random() < 0.15:
                    # full-scale negative sample, the case whose estimate leaves 13 bits
                    y[position][rng.randrange(COMPONENTS)] = (-2048, -2048)
                pilots[n] = estimate(y[position], table[bank][(pindex + n) % 256])

        beats = [(k, pack_samples([y[k + lane] for lane in range(lanes)])) for k in range(first, end + 1, lanes)]
        half_span = (nd - 1) // 2
        window_last = start + length - 1
        expected = []
        for index in range(lanes * (start // lanes), lanes * (window_last // lanes) + 1, lanes):
            enables, flags, rows, ests = [], [], [], []
            for lane in range(lanes):
                k = index + lane
                enables.append(int(start <= k <= window_last))
                flags.append(int(is_pilot(k, phase, period)))
                rows.append(row_of(k, phase, period))
                slots = [[(0, 0)] * SLOTS for _ in range(COMPONENTS)]
                if s2 and enables[-1]:
                    centre = nearest_pilot(k, phase, period)
                    for lag in range(-half_span, half_span + 1):
                        for comp in range(COMPONENTS):
                            slots[comp][lag + 2] = pilots[centre + lag][comp]
                ests.append(slots)
            compare = [enables[lane] & s2 for lane in range(lanes)]
            offset = (index - first) // lanes + y_delay(lanes, period, nd)
            expected.append((pack_bits(enables), pack_bits(flags), pack_rows(rows), pack_bits(compare),
                             pack_samples([y[index + lane] for lane in range(lanes)]), pack_estimates(ests),
                             offset))
        captures = [(n, pack_estimates([[[pilots[n][comp]] + [(0, 0)] * 4 for comp in range(COMPONENTS)]]), seq)
                    for n in sorted(pilots)]
        segments.append(dict(desc=desc, beats=beats, expected=expected, captures=captures,
                             gap=rng.choice((0, 0, 1, 5, 40))))
        seq = (seq + 1) % 16
    return table_port, segments


def cap_word(packed):
    """Capture layout: component c at [26c +: 26]; pack_estimates put it at slot 0 of lane 0."""
    word = 0
    for comp in range(COMPONENTS):
        word |= ((packed >> (26 * 5 * comp)) & ((1 << 26) - 1)) << (26 * comp)
    return word


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lanes", type=int, default=4, choices=[1, 4])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--segments", type=int, default=24)
    parser.add_argument("--longest", type=int, default=240)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    table_port, segments = build(args.lanes, args.seed, args.segments, args.longest)
    (args.out / "table.txt").write_text("".join(f"{we} {bank} {entry:x} {wdata:x} {rdata:x}\n"
                                                for we, bank, entry, wdata, rdata in table_port))
    with open(args.out / "segments.txt", "w") as out:
        for segment in segments:
            out.write(f"S {segment['desc']:x} {len(segment['beats'])} {len(segment['expected'])} "
                      f"{len(segment['captures'])} {segment['gap']:x}\n")
            for index, data in segment["beats"]:
                out.write(f"Y {index:x} {data:x}\n")
            for fields in segment["expected"]:
                out.write("W " + " ".join(f"{field:x}" for field in fields) + "\n")
            for n, packed, seq in segment["captures"]:
                out.write(f"C {n:x} {cap_word(packed):x} {seq:x}\n")
    print(f"{len(segments)} segments, {sum(len(s['expected']) for s in segments)} w beats")


if __name__ == "__main__":
    main()
