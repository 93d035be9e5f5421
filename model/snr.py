"""Output SNR of a received case against the float64 model's, pilots excluded."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bcpr_model import read_output_hex  # noqa: E402
from float_model import snr_db  # noqa: E402

MARGIN_DB = 0.1


def read_meta(case_dir):
    meta = {}
    with open(os.path.join(case_dir, "meta.txt")) as handle:
        for line in handle:
            parts = line.split()
            if len(parts) >= 2:
                meta[parts[0]] = parts[1]
    return meta


def measure(case_dir, received_name="received.hex"):
    """Returns (received SNR, float SNR, symbols compared) or raises ValueError."""
    meta = read_meta(case_dir)
    stored = np.load(os.path.join(case_dir, "transmitted.npz"))
    tx, mask = stored["tx"], stored["mask"]
    samples, _ = read_output_hex(os.path.join(case_dir, received_name))
    received = samples[..., 0] + 1j * samples[..., 1]
    reference = float(meta["float_snr_db"])
    if len(received) != len(tx):
        # after a reset only the windows sent after it are complete, so compare those
        tail = int(meta.get("snr_tail_symbols", 0))
        if tail == 0 or len(received) < tail:
            raise ValueError("received %d symbols, expected %d" % (len(received), len(tx)))
        received, tx, mask = received[-tail:], tx[-tail:], mask[-tail:]
        reference = float(meta["float_snr_tail_db"])
    if not mask.any():
        raise ValueError("no data symbols to compare")
    return snr_db(received, tx, mask), reference, int(mask.sum())


def main():
    parser = argparse.ArgumentParser(description="Compare the received output SNR with the float64 model.")
    parser.add_argument("--case", required=True)
    parser.add_argument("--received", default="received.hex")
    args = parser.parse_args()
    try:
        measured, reference, count = measure(args.case, args.received)
    except (OSError, ValueError, KeyError) as error:
        print("snr: cannot compare: %s" % error)
        return 1
    verdict = "ok" if measured >= reference - MARGIN_DB else "FAIL"
    print("received %.3f dB, float model %.3f dB over %d samples: %s" % (measured, reference, count, verdict))
    return 0 if verdict == "ok" else 1


if __name__ == "__main__":
    sys.exit(main())
