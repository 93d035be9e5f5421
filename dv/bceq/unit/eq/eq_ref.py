#!/usr/bin/env python3
"""Reference of the equalizer, error, adaptation and error power, and the
vector writer of the bceq_mimo and bceq_adapt unit test."""

import argparse
import os
import random

TAPS = 11
CENTRE = 5
DELAY = 24
WORDS = 88
TAP_ONE = 1 << 22
RINGS = 16

# saturations met, to show that the vectors reach them
COUNTS = {"y": 0, "e": 0, "tap": 0}

# Cycles from a span's last beat on eq_in to the cycle in which the window
# counts as equalized. A snapshot request before that cycle takes the window.
WINDOW_END_LATENCY = 3

# UNIT TIMING
# Edges counted from the edge that samples a beat on eq_in. A beat's taps
# are taken one edge before its window end would be, and an event made at
# edge X is seen on its output in cycle X + 2.
TAPS_TAKEN = WINDOW_END_LATENCY - 1
FILTER_STAGES = 6
ERROR_STAGES = 6
POWER_STAGES = 5
LOAD_EDGE = 2
REPORT = 2
OUTPUT_SEEN = TAPS_TAKEN + FILTER_STAGES + 1


def input_pad(lanes):
    # the loop is D - 1 edges: filter, pad, error, 3 gradient products, the
    # lane sum, rounding and the tap write
    return DELAY - 1 - FILTER_STAGES - ERROR_STAGES - 3 - (lanes.bit_length() - 1) - 2


def power_seen(lanes):
    return TAPS_TAKEN + FILTER_STAGES + input_pad(lanes) + ERROR_STAGES + POWER_STAGES + REPORT


def saturation_seen():
    return TAPS_TAKEN + DELAY - 1 + REPORT

# DESCRIPTOR FIELDS
D_SEQ = 0
D_BANK = 8
D_BANK_VALID = 9
D_CD_EN = 10
D_EQ_EN = 11
D_RDE = 12
D_FREEZE = 13
D_STEP_CMA = 14
D_STEP_RDE = 19
D_START = 24
D_LEN = 34
D_LOAD_TAPS = 45
D_ABORTED = 46
D_ILLEGAL = 47


def rne(value, shift):
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return high if value > high else low if value < low else value


def word_index(p, q, i, c):
    return 22 * (2 * p + q) + 2 * i + c


def reset_state():
    state = [0] * WORDS
    state[word_index(0, 0, CENTRE, 0)] = TAP_ONE
    state[word_index(1, 1, CENTRE, 0)] = TAP_ONE
    return state


def adapts(seg):
    return seg["eq_en"] and not seg["freeze"] and seg["bank_valid"] and not seg["illegal"] and not seg["aborted"]


def ring_radius2(energy, rde, bank):
    if not rde:
        return bank["cma"]
    count = max(1, bank["count"])
    for ring in range(count):
        if energy < bank["threshold"][ring]:
            return bank["radius"][ring]
    return bank["radius"][count - 1]


def equalize(seg, x, state, bank, lanes, hits=None):
    """One window. x[p][k] is sample k of polarization p (I, Q). Returns the
    symbols, the state carried to the next segment, EPOW and the number of
    beats whose update saturated. Those beats are added to hits."""
    start, length = seg["start"], seg["len"]
    beats = length // lanes
    adapt = adapts(seg)
    step = seg["step_rde"] if seg["rde"] else seg["step_cma"]
    state = list(state)
    updates = []
    symbols = []
    power = 0
    saturated_beats = 0
    for beat in range(beats):
        # updates of beats up to beat - DELAY are in the state
        if adapt and beat >= DELAY:
            hit = False
            for word, update in enumerate(updates[beat - DELAY]):
                total = state[word] + update
                if sat(total, 24) != total:
                    hit = True
                state[word] = sat(total, 24)
            saturated_beats += hit
            COUNTS["tap"] += hit
            if hit and hits is not None:
                hits.append(beat - DELAY)
        taps = [v >> 8 for v in state]
        gradient = [0] * WORDS
        beat_symbols = []
        for lane in range(lanes):
            n = beat * lanes + lane
            centre = 2 * (start + n)
            ys = []
            for p in range(2):
                if seg["eq_en"]:
                    acc_re = acc_im = 0
                    for q in range(2):
                        for i in range(TAPS):
                            f_re = taps[word_index(p, q, i, 0)]
                            f_im = taps[word_index(p, q, i, 1)]
                            x_re, x_im = x[q][centre + 5 - i]
                            acc_re += f_re * x_re - f_im * x_im
                            acc_im += f_re * x_im + f_im * x_re
                    y = (sat(rne(acc_re, 14), 10), sat(rne(acc_im, 14), 10))
                    COUNTS["y"] += y != (rne(acc_re, 14), rne(acc_im, 14))
                else:
                    y = (sat(x[p][centre][0], 10), sat(x[p][centre][1], 10))
                ys.append(y)
            for p in range(2):
                y_re, y_im = ys[p]
                energy = y_re * y_re + y_im * y_im
                distance = ring_radius2(energy, seg["rde"], bank) - energy
                e_re = sat(rne(y_re * distance, 13), 14)
                e_im = sat(rne(y_im * distance, 13), 14)
                COUNTS["e"] += (e_re, e_im) != (rne(y_re * distance, 13), rne(y_im * distance, 13))
                power += e_re * e_re + e_im * e_im
                for q in range(2):
                    for i in range(TAPS):
                        x_re, x_im = x[q][centre + 5 - i]
                        gradient[word_index(p, q, i, 0)] += e_re * x_re + e_im * x_im
                        gradient[word_index(p, q, i, 1)] += e_im * x_re - e_re * x_im
            beat_symbols.append(ys)
        symbols.append(beat_symbols)
        updates.append([rne(g, step) for g in gradient])
    epow = min(power >> 8, (1 << 32) - 1)
    return symbols, state, epow, saturated_beats


# SCENARIO


def span_limits(seg, lanes):
    first = (2 * seg["start"] - 5) // (2 * lanes)
    last = (2 * (seg["start"] + seg["len"] - 1) + 5) // (2 * lanes)
    return first, last


def descriptor(seg):
    word = seg["seq"] << D_SEQ
    word |= seg["bank"] << D_BANK | seg["bank_valid"] << D_BANK_VALID | seg["eq_en"] << D_EQ_EN
    word |= seg["rde"] << D_RDE | seg["freeze"] << D_FREEZE
    word |= seg["step_cma"] << D_STEP_CMA | seg["step_rde"] << D_STEP_RDE
    word |= seg["start"] << D_START | seg["len"] << D_LEN
    word |= seg["load"] << D_LOAD_TAPS | seg["aborted"] << D_ABORTED | seg["illegal"] << D_ILLEGAL
    return word


def random_window(rng, lanes, short=False, longest=False):
    if longest:
        start = 3
        length = (1019 // lanes) * lanes
        return start, length
    while True:
        length = lanes * rng.randint(1, 12) if short else lanes * rng.randint(DELAY + 2, 400 // lanes)
        start = rng.randint(3, 1021 - length)
        if 2 * (start + length - 1) + 5 <= 2047:
            return start, length


def make_banks(rng):
    banks = []
    for number in range(2):
        count = [9, 0][number]
        radius = sorted(rng.randint(2000, 200000) for _ in range(RINGS))
        threshold = sorted(rng.randint(2000, 260000) for _ in range(RINGS))
        banks.append({"count": count, "radius": radius, "threshold": threshold, "cma": rng.randint(20000, 90000)})
    return banks


def make_segments(rng, lanes):
    plan = [
        dict(eq_en=1, step_cma=14),
        dict(eq_en=1, step_cma=9),
        dict(eq_en=1, rde=1, step_rde=10, bank=0),
        dict(eq_en=1, freeze=1, step_cma=6),
        dict(eq_en=0, step_cma=6),
        dict(eq_en=1, illegal=1, step_cma=6),
        dict(eq_en=1, aborted=1, step_cma=6),
        dict(eq_en=1, bank_valid=0, step_cma=6),
        dict(eq_en=1, load=1, step_cma=11, loud=1),
        dict(eq_en=1, step_cma=0, loud=1),
        dict(eq_en=1, rde=1, step_rde=3, bank=1, loud=1),
        dict(eq_en=1, step_cma=12, short=1),
        dict(eq_en=1, step_cma=12, beats=DELAY),
        dict(eq_en=1, step_cma=12, beats=DELAY + 1),
        dict(eq_en=1, load=1, step_cma=13),
        dict(eq_en=1, step_cma=12, longest=1),
        dict(eq_en=1, rde=1, step_rde=31, step_cma=2, bank=0),
        dict(eq_en=1, step_cma=7),
    ]
    segments = []
    for number, item in enumerate(plan):
        seg = dict(eq_en=0, rde=0, freeze=0, step_cma=0, step_rde=0, bank=0, bank_valid=1, load=0, aborted=0,
                   illegal=0, loud=0)
        seg.update({key: value for key, value in item.items() if key in seg})
        if "beats" in item:
            length = item["beats"] * lanes
            start = rng.randint(3, 1021 - length)
        else:
            start, length = random_window(rng, lanes, short=item.get("short"), longest=item.get("longest"))
        seg["start"], seg["len"], seg["seq"] = start, length, number % 256
        segments.append(seg)
    return segments


def make_span(rng, seg, lanes):
    first, last = span_limits(seg, lanes)
    x = [dict(), dict()]
    scale = 2047 if seg["loud"] else 160
    for p in range(2):
        for k in range(2 * lanes * first, 2 * lanes * (last + 1)):
            x[p][k] = (sat(int(rng.gauss(0, scale)), 12), sat(int(rng.gauss(0, scale)), 12))
    return x


def pack_beat(x, beat, lanes):
    word = 0
    position = 0
    for p in range(2):
        for j in range(2 * lanes):
            x_re, x_im = x[p][2 * lanes * beat + j]
            word |= ((x_re & 0xFFF) | (x_im & 0xFFF) << 12) << position
            position += 24
    return word


def make_reset_cases(seed, lanes, first_seq):
    """Segments cut by a reset 1 to 20 cycles after their last beat, with the
    reset one cycle long and several, and whole segments between them."""
    rng = random.Random(seed + 5000)
    load = [rng.randint(-(1 << 23), (1 << 23) - 1) >> rng.choice([0, 4, 8]) for _ in range(WORDS)]
    cases = []

    def add(short, reset=None, after=0, gap=0, snap=None, **modes):
        seg = dict(eq_en=1, rde=0, freeze=0, step_cma=rng.randint(9, 13), step_rde=0, bank=0, bank_valid=1, load=0,
                   aborted=0, illegal=0, loud=0)
        seg.update(modes)
        seg["len"] = lanes * (rng.randint(1, 12) if short else rng.randint(DELAY + 2, DELAY + 12))
        seg["start"] = rng.randint(3, 1021 - seg["len"])
        seg["seq"] = (first_seq + len(cases)) % 256
        cases.append(dict(seg=seg, x=make_span(rng, seg, lanes), reset=reset, after=after, gap=gap, snap=snap))

    for delay in range(1, 21):
        for low in (1, 2 + delay % 4):
            modes = {}
            if (delay, low) == (2, 1):
                modes = dict(load=1)
            elif delay % 5 == 3:
                modes = dict(rde=1, step_rde=rng.randint(9, 12))
            snap = "mid" if (delay, low) in ((2, 4), (12, 1)) else None
            add((delay + low) % 3 == 0, reset=(delay, low), after=rng.choice([0, 0, 1, 3]), snap=snap, **modes)
        if delay % 3 == 0:
            add(delay % 2 == 0, gap=rng.choice([0, 0, 4, 40]))
    add(False, gap=10)
    add(False, gap=10, snap="mid")
    return cases, load


def write_vectors(out_dir, lanes, seed, gap_seed):
    rng = random.Random(seed)
    gap_rng = random.Random(gap_seed)
    banks = make_banks(rng)
    segments = make_segments(rng, lanes)
    spans = [make_span(rng, seg, lanes) for seg in segments]
    loads = [[rng.randint(-(1 << 23), (1 << 23) - 1) >> rng.choice([0, 4, 8]) for _ in range(WORDS)]
             for seg in segments if seg["load"]]
    # snapshot requests, by segment: 'mid' during the span, 'edge' in the
    # window's end cycle (takes the next window), 'before' one cycle earlier
    snap_plan = {2: "mid", 6: "before", 7: "edge", 10: "mid", 13: "before", 16: "mid"}
    gaps = []
    for number in range(len(segments)):
        choice = gap_rng.random()
        gaps.append(0 if choice < 0.2 else 1 if choice < 0.35 else gap_rng.randint(2, 100))
    if gap_seed < 100:
        gaps[13] = 0  # snapshot of window 13 and load of segment 14 at one boundary

    # The reset cases follow with fixed gaps, so that their events do not
    # depend on the gap seed.
    runs = [dict(seg=seg, x=x, reset=None, after=0, gap=gap, snap=snap_plan.get(number))
            for number, (seg, x, gap) in enumerate(zip(segments, spans, gaps))]
    runs[-1]["gap"] += 60
    reset_runs, reset_load = make_reset_cases(seed, lanes, len(segments))
    runs += reset_runs
    loads.append(reset_load)

    # REFERENCE
    state = reset_state()
    staged = [0] * WORDS
    load_number = 0
    for run in runs:
        seg = run["seg"]
        if seg["load"]:
            staged = [v & 0xFFFFFF for v in loads[load_number]]
            state = list(loads[load_number])
            load_number += 1
        run["hits"] = []
        run["symbols"], state, run["epow"], run["saturated"] = equalize(seg, run["x"], state, banks[seg["bank"]],
                                                                         lanes, run["hits"])
        run["final"] = list(state)
        if run["reset"]:
            state = reset_state()

    # TIMELINE
    cycles = []
    resets = set()

    def idle():
        return {"rst": 0, "valid": 0, "first": 0, "last": 0, "desc": 0, "data": 0, "we": 0, "addr": 0, "wdata": 0,
                "snap": 0}

    def hold_reset(count):
        for _ in range(count):
            resets.add(len(cycles))
            cycles.append(dict(idle(), rst=1))

    hold_reset(6)
    for _ in range(4):
        cycles.append(idle())
    # the staged set of a load is written while earlier segments run, from
    # the span after the previous load on, so that a load can follow a
    # window end at once. Reset cycles carry no write.
    pending_writes = []
    load_number = 0
    snap_cycles = []

    def append(cycle):
        if pending_writes:
            word, value = pending_writes.pop(0)
            cycle = dict(cycle, we=1, addr=word, wdata=value & 0xFFFFFF)
        cycles.append(cycle)

    pending_writes.extend(enumerate(loads[0]))
    for run in runs:
        seg = run["seg"]
        if seg["load"]:
            while pending_writes:
                append(idle())
        first, last = span_limits(seg, lanes)
        desc = descriptor(seg)
        run["open"] = len(cycles)
        for beat in range(first, last + 1):
            append(dict(idle(), valid=1, first=int(beat == first), last=int(beat == last), desc=desc,
                        data=pack_beat(run["x"], beat, lanes)))
        if seg["load"]:
            load_number += 1
            if load_number < len(loads):
                pending_writes.extend(enumerate(loads[load_number]))
        # a window beat is equalized in the cycle its last sample arrives
        run["beat_cycles"] = [run["open"] + (2 * (seg["start"] + (beat + 1) * lanes - 1) + 5) // (2 * lanes) - first
                              for beat in range(seg["len"] // lanes)]
        run["last"] = run["open"] + last - first
        run["end"] = run["last"] + WINDOW_END_LATENCY
        if run["snap"] == "mid":
            snap_cycles.append(run["open"] + (last - first) // 2)
        elif run["snap"] == "before":
            snap_cycles.append(run["end"] - 1)
        elif run["snap"] == "edge":
            snap_cycles.append(run["end"])
        if run["reset"]:
            delay, low = run["reset"]
            for _ in range(delay - 1):
                append(idle())
            hold_reset(low)
            for _ in range(run["after"]):
                append(idle())
        else:
            for _ in range(run["gap"]):
                append(idle())
    for _ in range(400):
        cycles.append(idle())
    if pending_writes:
        raise SystemExit("staged writes left over")

    # EXPECTED
    # A reset drops every segment in flight, with whatever it has not yet
    # shown at the unit's outputs.
    for run in runs:
        run["cut"] = min([cycle for cycle in resets if cycle >= run["open"]], default=len(cycles))
    expected_out = []
    closes = []
    events = []
    masks = {}
    for run in runs:
        seg = run["seg"]
        beats = len(run["symbols"])
        for beat, beat_symbols in enumerate(run["symbols"]):
            if run["beat_cycles"][beat] + OUTPUT_SEEN >= run["cut"]:
                break
            word = 0
            for p in range(2):
                for lane in range(lanes):
                    y_re, y_im = beat_symbols[lane][p]
                    word |= ((y_re & 0x3FF) | (y_im & 0x3FF) << 10) << (20 * (p * lanes + lane))
            expected_out.append((int(beat == beats - 1), word))
        for beat in run["hits"]:
            seen = run["beat_cycles"][beat] + saturation_seen()
            if seen < run["cut"]:
                masks[seen] = masks.get(seen, 0) | 1
        run["closed"] = run["end"] < run["cut"]
        if run["closed"]:
            closes.append((seg["seq"], seg["bank"], run["epow"], run["saturated"], run["final"]))
        seen = run["last"] + power_seen(lanes)
        if seen < run["cut"]:
            events.append((seen, 2, "seg", (seg["seq"], seg["bank"], run["epow"])))
        seen = run["open"] + LOAD_EDGE + REPORT
        if seg["load"] and seen < run["cut"]:
            events.append((seen, 1, "load", seg["seq"]))

    # the first window whose end cycle is later than the request, unless a
    # reset cancels the request first; a request while one is pending would
    # be refused by the registers, so none is made
    taken = []
    for at in snap_cycles:
        run = next(run for run in runs if run["end"] > at)
        if any(at < cycle <= run["end"] for cycle in resets):
            continue
        if taken and taken[-1] is run:
            raise SystemExit("snapshot requests %d cycles apart share window %02x" % (at, run["seg"]["seq"]))
        cycles[at]["snap"] = 1
        taken.append(run)
        seen = run["end"] + REPORT
        if seen < run["cut"]:
            events.append((seen, 0, "snap", (run["seg"]["seq"], run["final"])))

    # one event a cycle, snapshot before load before window end, and a reset
    # clears those still waiting
    waiting = []
    seg_events = []
    load_seqs = []
    snapshots = []
    events.sort(key=lambda event: event[0])
    cycle = events[0][0] if events else 0
    while events or waiting:
        while events and events[0][0] == cycle:
            waiting.append(events.pop(0))
        if cycle in resets:
            waiting = []
        elif waiting:
            event = min(waiting, key=lambda item: item[1])
            waiting.remove(event)
            masks[cycle] = masks.get(cycle, 0) | {"seg": 8, "snap": 4, "load": 2}[event[2]]
            if event[2] == "seg":
                seg_events.append(event[3])
            elif event[2] == "load":
                load_seqs.append(event[3])
            else:
                snapshots.append(event[3])
        cycle += 1
    if max(masks, default=0) >= len(cycles):
        raise SystemExit("events after the last stimulus cycle")

    os.makedirs(out_dir, exist_ok=True)
    beat_digits = (96 * lanes + 3) // 4
    with open(os.path.join(out_dir, "stim.txt"), "w") as handle:
        for cycle in cycles:
            handle.write("%x %x %x %x %012x %0*x %x %02x %06x %x\n" % (
                cycle["rst"], cycle["valid"], cycle["first"], cycle["last"], cycle["desc"], beat_digits,
                cycle["data"], cycle["we"], cycle["addr"], cycle["wdata"], cycle["snap"]))
    with open(os.path.join(out_dir, "exp_out.txt"), "w") as handle:
        for last, word in expected_out:
            handle.write("%x %0*x\n" % (last, (40 * lanes + 3) // 4, word))
    with open(os.path.join(out_dir, "exp_close.txt"), "w") as handle:
        for seq, bank, epow, saturated_beats, taps in closes:
            handle.write("%02x %x %08x %04x %s\n" % (seq, bank, epow, saturated_beats,
                                                    "".join("%06x" % (v & 0xFFFFFF) for v in reversed(taps))))
    with open(os.path.join(out_dir, "exp_seg.txt"), "w") as handle:
        for seq, bank, epow in seg_events:
            handle.write("%02x %x %08x\n" % (seq, bank, epow))
    with open(os.path.join(out_dir, "exp_load.txt"), "w") as handle:
        for seq in load_seqs:
            handle.write("%02x\n" % seq)
    with open(os.path.join(out_dir, "exp_snap.txt"), "w") as handle:
        for seq, taps in snapshots:
            handle.write("%02x %s\n" % (seq, "".join("%06x" % (v & 0xFFFFFF) for v in reversed(taps))))
    with open(os.path.join(out_dir, "exp_staged.txt"), "w") as handle:
        handle.write("%s\n" % "".join("%06x" % (v & 0xFFFFFF) for v in reversed(staged)))
    # seen in cycle: bit 3 seg_done, 2 snap_done, 1 load_done, 0 tap_saturated
    with open(os.path.join(out_dir, "exp_events.txt"), "w") as handle:
        for cycle in sorted(masks):
            handle.write("%d %x\n" % (cycle, masks[cycle]))
    radius = threshold = count = cma = 0
    for number, bank in enumerate(banks):
        for ring in range(RINGS):
            radius |= bank["radius"][ring] << (20 * (RINGS * number + ring))
            threshold |= bank["threshold"][ring] << (20 * (RINGS * number + ring))
        count |= bank["count"] << (5 * number)
        cma |= bank["cma"] << (20 * number)
    with open(os.path.join(out_dir, "tables.txt"), "w") as handle:
        handle.write("%0160x\n%0160x\n%03x\n%010x\n" % (radius, threshold, count, cma))
    summary = dict(segments=len(runs), saturating=sum(1 for run in runs if run["saturated"]),
                   resets=sum(1 for run in runs if run["reset"]), dropped=sum(1 for run in runs if not run["closed"]),
                   pulses=sum(bin(mask).count("1") for mask in masks.values()))
    return summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gap-seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    summary = write_vectors(args.out, args.lanes, args.seed, args.gap_seed)
    print("%d segments, %d with saturated updates, %d cut by a reset (%d windows dropped), %d event pulses, "
          "saturations: %d y, %d e, %d tap updates" % (
              summary["segments"], summary["saturating"], summary["resets"], summary["dropped"], summary["pulses"],
              COUNTS["y"], COUNTS["e"], COUNTS["tap"]))


if __name__ == "__main__":
    main()
