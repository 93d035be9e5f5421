#!/usr/bin/env python3
"""Output SNR of the design from a case's received.hex, against the targets of the equalizer slice."""

import argparse
import json
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "model"))

import bceq_cases as cases  # noqa: E402
import bceq_study as study  # noqa: E402

FLOAT_LIMIT_DB = 0.2
SETTLED_DB = 0.5
TRACK_LIMIT_DB = 0.5
FLOOR_DB = 6.0  # a reference more than this below the input SNR has not converged, as in the model study


def received_windows(case_dir, lanes, length, count):
    """The design's windows (count, 2, W, 2) from the beats the scoreboard wrote."""
    with open(os.path.join(case_dir, "received.hex")) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    per_window = length // lanes
    if len(words) != per_window * count:
        raise SystemExit("received.hex holds %d beats, expected %d windows of %d" % (len(words), count, per_window))
    y = np.zeros((count, 2, length, 2), dtype=np.int64)
    for beat, word in enumerate(words):
        window, position = divmod(beat, per_window)
        for c in range(2 * lanes):
            field = word >> (20 * c) & 0xFFFFF
            pol, lane = divmod(c, lanes)
            n = position * lanes + lane
            y[window, pol, n, 0] = field & 0x3FF
            y[window, pol, n, 1] = field >> 10 & 0x3FF
    return np.where(y >= 512, y - 1024, y)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    args = parser.parse_args(argv)

    with open(os.path.join(args.case, "measure.json")) as handle:
        settings = json.load(handle)
    sent = np.load(os.path.join(args.case, "transmitted.npz"))
    symbols, phase = sent["symbols"], sent["phase"]
    count = len(symbols)
    y = received_windows(args.case, settings["lanes"], settings["length"], count)
    powers = np.array([cases.window_powers(y[m], symbols[m], phase[m]) for m in range(count)])
    per_segment = study.per_segment_db(powers)
    first = settings["steady_from"]
    steady = study.steady_db(powers, first)
    print("design SNR per segment: " + " ".join("%.2f" % v for v in per_segment))
    print("design steady SNR over segments %d-%d: %.2f dB (input %.1f dB)" % (first + 1, count, steady, settings["snr_db"]))

    kind = settings["kind"]
    ok = True
    if kind == "float":
        reference = np.array(settings["float_powers"])
        level = study.steady_db(reference, first)
        difference = steady - level
        converged = level >= settings["snr_db"] - FLOOR_DB
        ok = converged and abs(difference) <= FLOAT_LIMIT_DB
        print("float64 model: %.2f dB%s, design minus model %.2f dB, limit %.1f dB"
              % (level, "" if converged else " (not converged)", difference, FLOAT_LIMIT_DB))
    elif kind == "converge":
        settled = study.settled_segment(powers, first, settings["snr_db"] - 6)
        limit = settings["settled_limit"]
        ok = settled is not None and settled <= limit
        print("segments 1, 8, 16, 24: %s dB" % ", ".join("%.2f" % per_segment[n] for n in (0, 7, 15, 23) if n < count))
        print("settled within %.1f dB of steady state at segment %s, limit %d" % (SETTLED_DB, settled, limit))
    elif kind == "track":
        reference = np.array(settings["fixed_powers"])
        level = study.steady_db(reference, first)
        loss = level - steady
        converged = level >= settings["snr_db"] - FLOOR_DB
        ok = converged and loss <= TRACK_LIMIT_DB
        print("fixed rotation (bit-accurate model): %.2f dB%s, loss at the drift %.2f dB, limit %.1f dB"
              % (level, "" if converged else " (not converged)", loss, TRACK_LIMIT_DB))
    print("measure %s: %s" % (kind, "pass" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
