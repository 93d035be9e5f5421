"""Convergence, tracking and accuracy of the equalizer slice on generated PS-64QAM channels."""

import argparse
import os
import sys
from multiprocessing import Pool

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bceq_cd_design as design  # noqa: E402
import bceq_float as flt  # noqa: E402
import bceq_gen as gen  # noqa: E402
import bceq_model as bm  # noqa: E402

# Steps are the integer model's k (step 2^-k). On symbols normalized to
# E|a|^2 = 1 at the input and output of the equalizer, k is a step of
# 2^-(k + 5), and on the float model's raw gradient in input LSB 2^-(k + 27).
STEP_CMA = 8
STEP_RDE = 5
CMA_SEGMENTS = 8
RATE = 50e3
SETTLED_DB = 0.5


def bank_for(settings, matched):
    real, imag = design.cd_table(settings.cd_psnm, settings.baud, matched=matched, rolloff=settings.rolloff)
    words, count, radius = design.bank_rings(settings.input_rms * design.OUTPUT_GAIN)
    guard = design.guard(settings.cd_psnm, settings.baud, settings.rolloff)
    return bm.Bank.from_words(design.table_words(real, imag), guard, count, radius, words)


def float_quantities(bank):
    """Table, CMA radius and rings of a bank in the float model's units (input LSB)."""
    scale = design.OUTPUT_GAIN**2
    count = max(1, bank.ring_count)
    upper = np.append(bank.threshold[: count - 1] / scale, np.inf)
    table = (bank.cd_real + 1j * bank.cd_imag) / design.UNIT
    return table, bank.cma_radius / scale, (bank.radius2[:count] / scale, upper)


def run_slice(settings, matched=False, step_cma=STEP_CMA, step_rde=STEP_RDE, delay=flt.DELAY, models=("float",)):
    """Per-segment signal and noise powers of one slice from the reset taps, for each model: {model: (segments, 2)}."""
    segments = gen.slice_segments(settings)
    bank = bank_for(settings, matched)
    table, radius2, rings = float_quantities(bank)
    taps = {"float": flt.reset_taps(), "bit": bm.reset_taps()}
    powers = {model: np.zeros((settings.segments, 2)) for model in models}
    for number in range(settings.segments):
        rde = number >= CMA_SEGMENTS
        step = step_rde if rde else step_cma
        block = segments["samples"][number]
        symbols, phase = segments["symbols"][number], segments["phase"][number]
        if "float" in models:
            mode = flt.Mode(start=settings.start, length=settings.length, rde=rde, mu=2.0 ** -(step + 27))
            y, taps["float"], _ = flt.run_segment(block[..., 0] + 1j * block[..., 1], taps["float"], mode, table, radius2, rings, delay=delay)
            powers["float"][number] = flt.segment_powers(y, symbols, phase)
        if "bit" in models:
            modes = bm.Modes(cd_en=1, eq_en=1, rde=int(rde), step_cma=step_cma, step_rde=step_rde, start=settings.start, length=settings.length)
            result = bm.run_segment(block, modes, bank, taps["bit"], lanes=settings.lanes)
            taps["bit"] = result.taps
            powers["bit"][number] = flt.segment_powers(result.y[..., 0] + 1j * result.y[..., 1], symbols, phase)
    return powers


def per_segment_db(powers):
    return 10 * np.log10(powers[:, 0] / powers[:, 1])


def steady_db(powers, first):
    return float(flt.snr_db(powers[first:, 0], powers[first:, 1]))


def settled_segment(powers, first, floor_db):
    """First segment (counted from 1) from which every segment is within SETTLED_DB of the steady state.

    A steady state below floor_db is not a converged one and gives None.
    """
    level = steady_db(powers, first)
    if level < floor_db:
        return None
    values = per_segment_db(powers)
    for number in range(len(values)):
        if np.all(np.abs(values[number:] - level) <= SETTLED_DB):
            return number + 1
    return None


def job(arguments):
    settings, options = arguments
    result = run_slice(settings, **options)
    return result if len(result) > 1 else next(iter(result.values()))


def pool_map(jobs, workers):
    if workers <= 1:
        return [job(item) for item in jobs]
    with Pool(workers) as pool:
        return pool.map(job, jobs)


# TABLES


def convergence(args):
    rows = []
    for matched in (False, True):
        for snr in (16.0, 22.0):
            for seed in args.seeds:
                rows.append((matched, snr, "random", seed))
            for fraction in (0.0, 0.05, 0.1, 0.2, 0.5):
                rows.append((matched, snr, fraction, args.seeds[0]))
    jobs = []
    for matched, snr, fraction, seed in rows:
        crosstalk = -1.0 if fraction == "random" else fraction
        settings = gen.Settings(seed=seed, snr_db=snr, segments=40, crosstalk=crosstalk)
        jobs.append((settings, {"matched": matched}))
    results = pool_map(jobs, args.workers)

    print("Convergence: 40 segments 36 apart, CMA for segments 1-8 then RDE, DGD 1 ps, PDL 1 dB, 100 kHz")
    print("steady state over segments 31-40; settled = first segment within %.1f dB of it" % SETTLED_DB)
    print("%-9s %5s %-10s %6s %7s %7s %7s %7s %7s %7s" % ("table", "SNR", "Jones", "XT", "seg1", "seg8", "seg16", "seg24", "steady", "settled"))
    for (matched, snr, fraction, seed), (settings, _), powers in zip(rows, jobs, results):
        values = per_segment_db(powers)
        channel = gen.Channel(settings)
        label = "seed %d" % seed if fraction == "random" else "XT %.2f" % fraction
        print(
            "%-9s %5.1f %-10s %6.3f %7.2f %7.2f %7.2f %7.2f %7.2f %7s"
            % ("CD+RRC" if matched else "CD", snr, label, start_crosstalk(channel), values[0], values[7], values[15], values[23], steady_db(powers, 30), settled_segment(powers, 30, snr - 6))
        )


def start_crosstalk(channel):
    """|J_XY|^2 of the whole channel at zero frequency and time zero, rows normalized."""
    matrix = gen.rotation([channel.drift_phase], channel.drift_axis)[0] @ channel.frequency_matrix(np.zeros(1))[0]
    return float(np.abs(matrix[0, 1]) ** 2 / np.sum(np.abs(matrix[0]) ** 2))


def tracking(args):
    rows = []
    for matched in (False, True):
        for delay in (flt.DELAY, 6):
            for step in (STEP_RDE, STEP_RDE - 1):
                for snr in (12.0, 16.0, 22.0):
                    rows.append((matched, delay, step, snr))
    jobs = []
    for matched, delay, step, snr in rows:
        for rate in (0.0, RATE):
            settings = gen.Settings(seed=args.seeds[0], snr_db=snr, segments=64, crosstalk=0.0, pol_rate=rate)
            jobs.append((settings, {"matched": matched, "delay": delay, "step_rde": step}))
    results = pool_map(jobs, args.workers)

    print()
    print("Tracking: 64 segments 36 apart from the reset taps, rotation from XT 0 at 0 or %.0f krad/s, steady state over segments 25-64" % (RATE / 1e3))
    print("%-9s %5s %8s %5s %8s %8s %6s" % ("table", "D", "STEP_RDE", "SNR", "fixed", "rotating", "loss"))
    for number, (matched, delay, step, snr) in enumerate(rows):
        fixed = steady_db(results[2 * number], 24)
        moving = steady_db(results[2 * number + 1], 24)
        print("%-9s %5d %8s %5.1f %8.2f %8.2f %6.2f" % ("CD+RRC" if matched else "CD", delay, "%d" % step, snr, fixed, moving, fixed - moving))


def accuracy(args):
    rows = [(matched, snr) for matched in (False, True) for snr in (12.0, 16.0, 22.0)]
    jobs = []
    for matched, snr in rows:
        settings = gen.Settings(seed=args.seeds[0], snr_db=snr, segments=40, crosstalk=0.0)
        jobs.append((settings, {"matched": matched, "models": ("float", "bit")}))
    results = pool_map(jobs, args.workers)

    print()
    print("Accuracy: bit-accurate against float64 on the same 40 segments, fixed rotation from XT 0, SNR over segments 25-40")
    print("%-9s %5s %8s %8s %7s" % ("table", "SNR", "float", "bit", "diff"))
    for (matched, snr), powers in zip(rows, results):
        value_float = steady_db(powers["float"], 24)
        value_bit = steady_db(powers["bit"], 24)
        print("%-9s %5.1f %8.2f %8.2f %7.2f" % ("CD+RRC" if matched else "CD", snr, value_float, value_bit, value_bit - value_float))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Equalizer slice study.")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--only", choices=["convergence", "tracking", "accuracy"], default=None)
    args = parser.parse_args(argv)
    print("STEP_CMA %d, STEP_RDE %d, D %d beats of %d symbols, CD 3,400 ps/nm, W 888 from s 68" % (STEP_CMA, STEP_RDE, flt.DELAY, flt.LANES))
    if args.only in (None, "convergence"):
        convergence(args)
    if args.only in (None, "tracking"):
        tracking(args)
    if args.only in (None, "accuracy"):
        accuracy(args)


if __name__ == "__main__":
    main()
