"""Dual-polarization channel and case directories for the equalizer slice."""

import argparse
import json
import math
import os
import sys
from dataclasses import asdict, dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bceq_cd_design as design  # noqa: E402
import bceq_model as bm  # noqa: E402

NFFT = 2048
INPUT_BITS = 8
MARGIN_TAIL = 512  # samples of pulse tail kept on either side of a run


@dataclass
class Settings:
    seed: int = 7
    baud: float = design.BAUD
    rolloff: float = design.ROLLOFF
    cd_psnm: float = 3400.0
    pol_rate: float = 0.0  # rad/s of the Jones rotation angle
    dgd_ps: float = 1.0
    pdl_db: float = 1.0
    crosstalk: float = -1.0  # power fraction X to Y of the fixed rotation, drawn at random when negative
    linewidth_hz: float = 100e3
    snr_db: float = 16.0
    input_rms: float = 32.0  # LSB per component
    slices: int = 36
    slice_index: int = 0
    start: int = 68
    length: int = 888
    segments: int = 40
    lanes: int = 4


# JONES MATRICES

PAULI = np.array([[[1, 0], [0, -1]], [[0, 1], [1, 0]], [[0, -1j], [1j, 0]]])


def random_unitary(rng):
    """A unitary 2 x 2 matrix drawn uniformly (Haar) with determinant one."""
    a, b, c, d = rng.standard_normal(4)
    norm = math.sqrt(a * a + b * b + c * c + d * d)
    a, b, c, d = a / norm, b / norm, c / norm, d / norm
    return np.array([[a + 1j * b, c + 1j * d], [-c + 1j * d, a - 1j * b]])


def crosstalk_unitary(rng, fraction):
    """A unitary matrix with |J_XY|^2 = fraction and random phases."""
    alpha, beta = rng.uniform(0, 2 * np.pi, 2)
    c, s = math.sqrt(1 - fraction), math.sqrt(fraction)
    return np.array([[c * np.exp(1j * alpha), -s * np.exp(-1j * beta)], [s * np.exp(1j * beta), c * np.exp(-1j * alpha)]])


def random_axis(rng):
    axis = rng.standard_normal(3)
    return axis / np.linalg.norm(axis)


def rotation(angle, axis):
    """exp(-j angle (axis . sigma)) for an array of angles: shape (n, 2, 2)."""
    generator = np.einsum("a,aij->ij", axis, PAULI)
    angle = np.asarray(angle, dtype=float)[:, None, None]
    return np.cos(angle) * np.eye(2) - 1j * np.sin(angle) * generator


class Channel:
    """Fixed part of the channel and the states that run on in channel time."""

    def __init__(self, settings):
        self.settings = settings
        rng = np.random.default_rng([settings.seed, 11])
        self.fixed = random_unitary(rng)
        self.dgd_axis = random_unitary(rng)
        self.pdl_axis = random_unitary(rng)
        self.drift_axis = random_axis(rng)
        self.drift_phase = rng.uniform(0, 2 * np.pi)
        if settings.crosstalk >= 0:
            self.fixed = crosstalk_unitary(rng, settings.crosstalk)
            self.drift_phase = 0.0
        self.rng = np.random.default_rng([settings.seed, 12])
        self.laser = rng.uniform(-np.pi, np.pi)
        self.laser_time = None
        levels, prob, level_rms = design.constellation()
        self.levels = levels
        self.prob = prob
        self.symbol_energy = 2 * level_rms**2  # E|a|^2 per polarization

    def frequency_matrix(self, omega):
        """DGD, PDL and the fixed rotation per frequency: shape (n, 2, 2)."""
        s = self.settings
        tau = s.dgd_ps * 1e-12
        dgd = np.zeros((omega.size, 2, 2), dtype=complex)
        dgd[:, 0, 0] = np.exp(-0.5j * omega * tau)
        dgd[:, 1, 1] = np.exp(0.5j * omega * tau)
        dgd = self.dgd_axis.conj().T @ dgd @ self.dgd_axis
        # power ratio 10^(PDL/10) between the axes, average power kept
        ratio = 10 ** (s.pdl_db / 10)
        gains = np.sqrt(np.array([2 * ratio / (1 + ratio), 2 / (1 + ratio)]))
        pdl = self.pdl_axis.conj().T @ np.diag(gains) @ self.pdl_axis
        return self.fixed @ pdl @ dgd

    def run(self, first, count):
        """Received complex samples (2, count) of stream samples first..first+count, both even, before quantization.

        Returns the samples, the symbols sent at the even samples (2, count/2)
        and the laser phase at those samples.
        """
        s = self.settings
        rate = 2 * s.baud
        margin = int(math.ceil(design.spread_samples(s.cd_psnm, s.baud, s.rolloff))) + 2 * MARGIN_TAIL
        margin += margin % 2
        total = count + 2 * margin
        symbols = self.rng.choice(self.levels, size=(2, total // 2, 2), p=self.prob)
        symbols = symbols[..., 0] + 1j * symbols[..., 1]
        upsampled = np.zeros((2, total), dtype=complex)
        upsampled[:, 0::2] = symbols

        # pulse, DGD, PDL, rotation and fiber dispersion
        freq = np.fft.fftfreq(total, 1.0 / rate)
        omega = 2 * np.pi * freq
        pulse = design.rrc_response(freq, s.baud, s.rolloff)
        pulse *= math.sqrt(total / np.sum(pulse**2))  # unit energy in samples
        beta2l = design.beta2_length(s.cd_psnm)
        fiber = np.exp(-0.5j * beta2l * omega**2)
        spectrum = np.fft.fft(upsampled, axis=1) * (pulse * fiber)[None, :]
        spectrum = np.einsum("kpq,qk->pk", self.frequency_matrix(omega), spectrum)
        field = np.fft.ifft(spectrum, axis=1)

        # polarization drift in channel time
        times = (first - margin + np.arange(total)) / rate
        drift = rotation(s.pol_rate * times + self.drift_phase, self.drift_axis)
        field = np.einsum("npq,qn->pn", drift, field)

        # laser phase, continued across the time between runs
        start_time = times[0]
        step_var = 2 * np.pi * s.linewidth_hz / rate
        if self.laser_time is not None:
            gap = max(0.0, start_time - self.laser_time)
            self.laser += self.rng.standard_normal() * math.sqrt(2 * np.pi * s.linewidth_hz * gap)
        phase = self.laser + np.cumsum(self.rng.standard_normal(total)) * math.sqrt(step_var)
        self.laser = phase[-1]
        self.laser_time = times[-1]
        field *= np.exp(1j * phase)[None, :]

        # noise at Es/N0 per polarization, white over the sampled band
        sigma2 = self.symbol_energy / 10 ** (s.snr_db / 10)
        noise = self.rng.standard_normal((2, total)) + 1j * self.rng.standard_normal((2, total))
        field += math.sqrt(sigma2 / 2) * noise

        keep = slice(margin, margin + count)
        return field[:, keep], symbols[:, margin // 2 : (margin + count) // 2], phase[keep][0::2]

    def scale(self):
        """Gain from the channel's units to input LSB: RMS input_rms per component on average."""
        s = self.settings
        sigma2 = self.symbol_energy / 10 ** (s.snr_db / 10)
        per_component = math.sqrt((self.symbol_energy / 2 + sigma2) / 2)
        return s.input_rms / per_component


def quantize(field, gain):
    """8-bit I and Q, rounded and clipped: shape (..., 2) int64."""
    parts = np.stack([field.real, field.imag], axis=-1) * gain
    top = (1 << (INPUT_BITS - 1)) - 1
    return np.clip(np.round(parts), -top - 1, top).astype(np.int64)


# SEGMENTS OF ONE SLICE


def segment_offsets(settings):
    """Stream sample of the first sample of each of the slice's segments."""
    step = 2 * settings.length
    return [(settings.slice_index + settings.slices * m) * step for m in range(settings.segments)]


def slice_segments(settings, channel=None):
    """The slice's segments: samples (M, 2, 2048, 2), window symbols (M, 2, W) and laser phase (M, W).

    Segments that overlap or nearly touch in channel time are cut from one
    run, so the samples they share are the same.
    """
    channel = channel or Channel(settings)
    offsets = segment_offsets(settings)
    runs = []
    for offset in offsets:
        if runs and offset <= runs[-1][1] + 2 * MARGIN_TAIL:
            runs[-1][1] = offset + NFFT
        else:
            runs.append([offset, offset + NFFT])

    gain = channel.scale()
    samples, symbols, phases = [], [], []
    for first, last in runs:
        field, sent, phase = channel.run(first, last - first)
        digital = quantize(field, gain)
        for offset in offsets:
            if first <= offset < last:
                local = offset - first
                samples.append(digital[:, local : local + NFFT])
                window = slice(local // 2 + settings.start, local // 2 + settings.start + settings.length)
                symbols.append(sent[:, window])
                phases.append(phase[window])
    return {
        "samples": np.stack(samples),
        "symbols": np.stack(symbols),
        "phase": np.stack(phases),
        "offsets": np.array(offsets, dtype=np.int64),
        "times": np.array(offsets, dtype=float) / (2 * settings.baud),
    }


# CASE DIRECTORY

STEP_CMA = 8  # 2^-13 on symbols of unit power
STEP_RDE = 5  # 2^-10
CMA_SEGMENTS = 8


def case_modes(settings, number):
    """CMA for the first segments of the slice, RDE after."""
    return bm.Modes(cd_en=1, eq_en=1, rde=int(number >= CMA_SEGMENTS), step_cma=STEP_CMA, step_rde=STEP_RDE, start=settings.start, length=settings.length)


def case_bank(settings, matched):
    real, imag = design.cd_table(settings.cd_psnm, settings.baud, matched=matched, rolloff=settings.rolloff)
    words, count, radius = design.bank_rings(settings.input_rms * design.OUTPUT_GAIN)
    return {
        "cd_words": [int(w) for w in design.table_words(real, imag)],
        "guard": design.guard(settings.cd_psnm, settings.baud, settings.rolloff),
        "ring_count": count,
        "cma_radius": radius,
        "ring_words": [int(w) for w in words],
    }


def write_case(out_dir, settings, segments, matched=False):
    os.makedirs(out_dir, exist_ok=True)
    bank = case_bank(settings, matched)
    record = {"lanes": settings.lanes, "banks": [bank], "segments": []}
    with open(os.path.join(out_dir, "input.hex"), "w") as handle:
        for number, block in enumerate(segments["samples"]):
            handle.write("".join(line + "\n" for line in bm.pack_input(block, settings.lanes)))
            modes = case_modes(settings, number)
            record["segments"].append({"index": number, "modes": asdict(modes), "bank": 0, "bank_valid": True, "aborted": False, "load": None})
    with open(os.path.join(out_dir, "segments.json"), "w") as handle:
        json.dump(record, handle, indent=1)
    with open(os.path.join(out_dir, "windows.txt"), "w") as handle:
        for number in range(len(segments["samples"])):
            handle.write("%d %d\n" % (number, settings.length))
    with open(os.path.join(out_dir, "cd_table.hex"), "w") as handle:
        handle.write("".join("%08x\n" % w for w in bank["cd_words"]))
    with open(os.path.join(out_dir, "settings.json"), "w") as handle:
        summary = asdict(settings)
        summary["matched"] = matched
        summary["segment_offsets"] = [int(v) for v in segments["offsets"]]
        json.dump(summary, handle, indent=1)
    np.savez_compressed(
        os.path.join(out_dir, "transmitted.npz"),
        symbols=segments["symbols"],
        phase=segments["phase"],
        times=segments["times"],
    )
    bm.run_case(out_dir)
    with open(os.path.join(out_dir, "meta.txt"), "w") as handle:
        handle.write("seed %d\nblock bceq\nsnr_db %s\nsegments %d\n" % (settings.seed, settings.snr_db, len(segments["samples"])))


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description="Generate a case directory for the equalizer slice testbench.")
    parser.add_argument("--block", default="bceq", choices=["bceq"])
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--baud", type=float, default=design.BAUD, help="symbol rate in Bd")
    parser.add_argument("--rolloff", type=float, default=design.ROLLOFF)
    parser.add_argument("--cd-psnm", type=float, default=3400.0)
    parser.add_argument("--pol-rate", type=float, default=0.0, help="Jones rotation rate in rad/s")
    parser.add_argument("--dgd-ps", type=float, default=1.0)
    parser.add_argument("--pdl-db", type=float, default=1.0)
    parser.add_argument("--crosstalk", type=float, default=-1.0, help="|J_XY|^2 of the fixed rotation (default: Haar random)")
    parser.add_argument("--linewidth-hz", type=float, default=100e3)
    parser.add_argument("--snr", type=float, default=16.0, help="Es/N0 per polarization in dB")
    parser.add_argument("--input-rms", type=float, default=32.0, help="input RMS per component in LSB")
    parser.add_argument("--slices", type=int, default=36)
    parser.add_argument("--slice", type=int, default=0)
    parser.add_argument("--start", type=int, default=68, help="window start s in symbols")
    parser.add_argument("--length", type=int, default=888, help="window length W in symbols")
    parser.add_argument("--segments", type=int, default=40)
    parser.add_argument("--lanes", type=int, default=4, choices=[1, 4])
    parser.add_argument("--matched", action="store_true", help="fold the matched filter into the CD table")
    parser.add_argument("--out", default=None)
    return parser.parse_args(argv)


def settings_from_args(args):
    return Settings(
        seed=args.seed,
        baud=args.baud,
        rolloff=args.rolloff,
        cd_psnm=args.cd_psnm,
        pol_rate=args.pol_rate,
        dgd_ps=args.dgd_ps,
        pdl_db=args.pdl_db,
        crosstalk=args.crosstalk,
        linewidth_hz=args.linewidth_hz,
        snr_db=args.snr,
        input_rms=args.input_rms,
        slices=args.slices,
        slice_index=args.slice,
        start=args.start,
        length=args.length,
        segments=args.segments,
        lanes=args.lanes,
    )


def generate(args):
    settings = settings_from_args(args)
    out = args.out or os.path.join("build", "model", "bceq_%d" % settings.seed)
    segments = slice_segments(settings)
    write_case(out, settings, segments, args.matched)
    return out, settings, segments


def main(argv=None):
    out, settings, segments = generate(parse_args(argv))
    print("%s: %d segments of slice %d of %d, window %d+%d" % (out, settings.segments, settings.slice_index, settings.slices, settings.start, settings.length))


if __name__ == "__main__":
    main()
