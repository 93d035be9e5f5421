#!/usr/bin/env python3
"""Compares the unit reference with the block's bit-accurate model on the
unit test's segments."""

import argparse
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "..", "..", "model"))

import bceq_model  # noqa: E402
import eq_ref  # noqa: E402


def model_bank(bank):
    return bceq_model.Bank(ring_count=bank["count"], cma_radius=bank["cma"],
                           radius2=np.array(bank["radius"], dtype=np.int64),
                           threshold=np.array(bank["threshold"], dtype=np.int64))


def compare(lanes, seed):
    rng = random.Random(seed)
    banks = eq_ref.make_banks(rng)
    segments = eq_ref.make_segments(rng, lanes)
    spans = [eq_ref.make_span(rng, seg, lanes) for seg in segments]
    cases, _ = eq_ref.make_reset_cases(seed, lanes, len(segments))
    segments += [case["seg"] for case in cases]
    spans += [case["x"] for case in cases]
    cut = [False] * (len(segments) - len(cases)) + [bool(case["reset"]) for case in cases]
    state = eq_ref.reset_state()
    mismatches = 0
    for seg, span, reset in zip(segments, spans, cut):
        x = np.zeros((2, 2048, 2), dtype=np.int64)
        for p in range(2):
            for k, value in span[p].items():
                x[p, k] = value
        bank = banks[seg["bank"]]
        symbols, new_state, epow, saturated_beats = eq_ref.equalize(seg, span, state, bank, lanes)
        ours = np.array([[beat[lane][p] for beat in symbols for lane in range(lanes)] for p in range(2)])
        modes = bceq_model.Modes(eq_en=seg["eq_en"], rde=seg["rde"], freeze=seg["freeze"], step_cma=seg["step_cma"],
                                 step_rde=seg["step_rde"], start=seg["start"], length=seg["len"])
        taps = bceq_model.words_to_taps(np.array(state, dtype=np.int64) & 0xFFFFFF)
        if seg["eq_en"]:
            y, final, error, saturated = bceq_model.equalize(x, taps, modes, model_bank(bank), eq_ref.adapts(seg),
                                                             lanes)
        else:
            centre = 2 * (seg["start"] + np.arange(seg["len"]))
            y = bceq_model.sat(x[:, centre, :], 10)
            error = bceq_model.errors(y, modes, model_bank(bank))
            final, saturated = taps, False
        model_epow = min(int(np.sum(error * error)) >> 8, 0xFFFFFFFF)
        model_state = (bceq_model.taps_to_words(final).astype(np.int64) & 0xFFFFFF).tolist()
        same = (np.array_equal(ours, y) and model_state == [v & 0xFFFFFF for v in new_state]
                and model_epow == epow and bool(saturated) == bool(saturated_beats))
        if not same:
            mismatches += 1
            print("LANES %d seed %d segment %d: reference and model differ" % (lanes, seed, seg["seq"]))
        state = eq_ref.reset_state() if reset else new_state
    return mismatches, len(segments)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seeds", default="1 2 3")
    args = parser.parse_args()
    total = 0
    for lanes in (4, 1):
        for seed in [int(v) for v in args.seeds.split()]:
            mismatches, count = compare(lanes, seed)
            total += mismatches
            print("LANES %d seed %d: %d of %d segments agree" % (lanes, seed, count - mismatches, count))
    sys.exit(1 if total else 0)


if __name__ == "__main__":
    main()
