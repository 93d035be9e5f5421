"""Bit-accurate model of the equalizer slice, one segment per call."""

import argparse
import json
import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fft_model  # noqa: E402
from fixed import BITREV, rne, sat, to_signed  # noqa: E402

NFFT = 2048
TAPS = 11
CENTRE = 5
DELAY = 24  # beats, at both LANES
UNIT = 16384
TAP_ONE = 1 << 22
TAP_WORDS = 88

EV_SEGMENT_ABORTED = 0
EV_FRAME_ORPHAN = 1
EV_WINDOW_ILLEGAL = 2
EV_TAP_SATURATED = 3
EV_ERROR_POWER_HIGH = 4
EV_SNAPSHOT_DONE = 5
EV_LOAD_DONE = 6
EV_BANK_INVALID = 7


# FFT CORES


def fft_forward(real, imag):
    return fft_model.forward(real, imag, 18)


def fft_inverse(real, imag):
    return fft_model.inverse(real, imag, 24)


# MODES AND BANK


@dataclass
class Modes:
    cd_en: int = 0
    eq_en: int = 0
    rde: int = 0
    freeze: int = 0
    step_cma: int = 0
    step_rde: int = 0
    start: int = 68
    length: int = 888

    def ctrl_word(self):
        return self.cd_en | self.eq_en << 1 | self.rde << 2 | self.freeze << 3 | self.step_cma << 4 | self.step_rde << 9

    def window_word(self):
        return self.start | self.length << 16

    @classmethod
    def from_words(cls, ctrl, window):
        return cls(
            cd_en=ctrl & 1,
            eq_en=ctrl >> 1 & 1,
            rde=ctrl >> 2 & 1,
            freeze=ctrl >> 3 & 1,
            step_cma=ctrl >> 4 & 0x1F,
            step_rde=ctrl >> 9 & 0x1F,
            start=window & 0x3FF,
            length=window >> 16 & 0x7FF,
        )


@dataclass
class Bank:
    cd_real: np.ndarray = field(default_factory=lambda: np.full(NFFT, UNIT, dtype=np.int64))
    cd_imag: np.ndarray = field(default_factory=lambda: np.zeros(NFFT, dtype=np.int64))
    guard: int = 0
    ring_count: int = 0
    cma_radius: int = 0
    radius2: np.ndarray = field(default_factory=lambda: np.zeros(16, dtype=np.int64))
    threshold: np.ndarray = field(default_factory=lambda: np.zeros(16, dtype=np.int64))

    @classmethod
    def from_words(cls, cd_words, guard, ring_count, cma_radius, ring_words):
        cd_words = np.asarray(cd_words, dtype=np.int64)
        ring_words = np.asarray(ring_words, dtype=np.int64) & 0xFFFFF
        return cls(
            cd_real=to_signed(cd_words & 0xFFFF, 16),
            cd_imag=to_signed(cd_words >> 16 & 0xFFFF, 16),
            guard=int(guard) & 0x3FF,
            ring_count=int(ring_count),
            cma_radius=int(cma_radius) & 0xFFFFF,
            radius2=ring_words[0::2].copy(),
            threshold=ring_words[1::2].copy(),
        )


def possible(modes, lanes):
    return 4 <= modes.length <= 1024 and modes.length % lanes == 0 and modes.start >= 3 and 2 * (modes.start + modes.length - 1) + 5 <= 2047


def legal(modes, guard):
    return 2 * modes.start - CENTRE >= guard and 2 * (modes.start + modes.length - 1) + CENTRE <= 2047 - guard


def reset_taps():
    """Tap state [p][q][i][I, Q], 24-bit, 1.0 = 2^22."""
    taps = np.zeros((2, 2, TAPS, 2), dtype=np.int64)
    taps[0, 0, CENTRE, 0] = TAP_ONE
    taps[1, 1, CENTRE, 0] = TAP_ONE
    return taps


def taps_to_words(taps):
    """88 tap words at index 22 f + 2 i + c, f = 2 p + q, sign-extended to 32 bits."""
    return np.asarray(taps, dtype=np.int64).reshape(TAP_WORDS) & 0xFFFFFFFF


def words_to_taps(words):
    """Bits 31:24 of a written word are ignored."""
    return to_signed(np.asarray(words, dtype=np.int64) & 0xFFFFFF, 24).reshape(2, 2, TAPS, 2)


# DATAPATH


def equalizer_input(samples, bank, cd_applied):
    """samples (2, 2048, 2) 8-bit I and Q; returns x (2, 2048, 2), 12-bit."""
    samples = np.asarray(samples, dtype=np.int64)
    z_real, z_imag = fft_forward(samples[..., 0] << 9, samples[..., 1] << 9)
    # natural bin order for the table, then back to the order the inverse core takes
    h_real = bank.cd_real[BITREV] if cd_applied else np.full(NFFT, UNIT, dtype=np.int64)
    h_imag = bank.cd_imag[BITREV] if cd_applied else np.zeros(NFFT, dtype=np.int64)
    v_real = sat(rne(z_real * h_real - z_imag * h_imag, 6), 24)
    v_imag = sat(rne(z_real * h_imag + z_imag * h_real, 6), 24)
    a_real, a_imag = fft_inverse(v_real, v_imag)
    return np.stack([sat(rne(a_real, 4), 12), sat(rne(a_imag, 4), 12)], axis=-1)


def span(x, modes):
    """span[q, n, i, c] = x_q[2(s + n) + 5 - i], component c."""
    index = 2 * (modes.start + np.arange(modes.length))[:, None] + CENTRE - np.arange(TAPS)[None, :]
    return x[:, index, :]


def filter_outputs(block_taps, data):
    """block_taps (B, 2, 2, 11, 2) state words, data (2, B, L, 11, 2); returns y (2, B, L, 2)."""
    f = block_taps >> 8
    fr, fi = f[..., 0], f[..., 1]
    xr, xi = data[..., 0], data[..., 1]
    acc_r = np.einsum("bpqi,qbli->pbl", fr, xr) - np.einsum("bpqi,qbli->pbl", fi, xi)
    acc_i = np.einsum("bpqi,qbli->pbl", fr, xi) + np.einsum("bpqi,qbli->pbl", fi, xr)
    return np.stack([sat(rne(acc_r, 14), 10), sat(rne(acc_i, 14), 10)], axis=-1)


def errors(y, modes, bank):
    """e (..., 2), 14-bit, from y (..., 2), 10-bit."""
    power = y[..., 0] * y[..., 0] + y[..., 1] * y[..., 1]
    if modes.rde:
        count = max(1, min(bank.ring_count, 16))
        thresholds = bank.threshold[:count]
        ring = np.sum(np.cumprod(power[..., None] >= thresholds, axis=-1), axis=-1)
        radius2 = bank.radius2[np.minimum(ring, count - 1)]
    else:
        radius2 = bank.cma_radius
    d = radius2 - power
    return np.stack([sat(rne(y[..., 0] * d, 13), 14), sat(rne(y[..., 1] * d, 13), 14)], axis=-1)


def gradients(error, data):
    """Sum over a beat of e_p conj(x_q): error (2, B, L, 2), data (2, B, L, 11, 2); returns (B, 2, 2, 11, 2)."""
    er, ei = error[..., 0], error[..., 1]
    xr, xi = data[..., 0], data[..., 1]
    g_r = np.einsum("pbl,qbli->bpqi", er, xr) + np.einsum("pbl,qbli->bpqi", ei, xi)
    g_i = np.einsum("pbl,qbli->bpqi", ei, xr) - np.einsum("pbl,qbli->bpqi", er, xi)
    return np.stack([g_r, g_i], axis=-1)


def land(state, updates):
    """States after each of the updates is added in order with 24-bit saturation, and whether any saturated."""
    low, high = -(1 << 23), (1 << 23) - 1
    path = state[None] + np.cumsum(updates, axis=0)
    if path.size == 0 or (path.min() >= low and path.max() <= high):
        return path, False
    states = np.empty_like(path)
    saturated = False
    for number, update in enumerate(updates):
        total = state + update
        saturated |= bool(np.any((total < low) | (total > high)))
        state = np.clip(total, low, high)
        states[number] = state
    return states, saturated


def equalize(x, taps, modes, bank, adapt, lanes):
    """Delayed block LMS over the window; returns y (2, W, 2), the state after the window, e (2, W, 2) and the saturation flag.

    The taps of beat b are the window's starting state plus the updates of
    beats up to b - DELAY, so beats are taken DELAY at a time and every beat
    of a group has its taps before the group starts.
    """
    beats = modes.length // lanes
    data = span(x, modes).reshape(2, beats, lanes, TAPS, 2)
    y = np.zeros((2, beats, lanes, 2), dtype=np.int64)
    error = np.zeros((2, beats, lanes, 2), dtype=np.int64)
    step = modes.step_rde if modes.rde else modes.step_cma
    states = np.zeros((beats + 1, 2, 2, TAPS, 2), dtype=np.int64)  # states[m]: after updates of beats 0..m-1
    states[0] = taps
    landed = 0  # updates added to states so far
    updates = np.zeros((beats, 2, 2, TAPS, 2), dtype=np.int64)
    saturated = False
    for first in range(0, beats, DELAY):
        last = min(first + DELAY, beats)
        needed = last - DELAY  # updates of beats below this must be in
        if adapt and needed > landed:
            path, hit = land(states[landed], updates[landed:needed])
            states[landed + 1 : needed + 1] = path
            saturated |= hit
            landed = needed
        used = np.clip(np.arange(first, last) - DELAY + 1, 0, None) if adapt else np.zeros(last - first, dtype=np.int64)
        y[:, first:last] = filter_outputs(states[used], data[:, first:last])
        error[:, first:last] = errors(y[:, first:last], modes, bank)
        if adapt:
            updates[first:last] = rne(gradients(error[:, first:last], data[:, first:last]), step)
    final = states[0]
    if adapt and beats > DELAY:
        path, hit = land(states[landed], updates[landed : beats - DELAY])
        saturated |= hit
        final = path[-1] if len(path) else states[landed]
    return y.reshape(2, modes.length, 2), final, error.reshape(2, modes.length, 2), saturated


@dataclass
class Result:
    y: np.ndarray  # (2, W, 2) output I and Q
    taps: np.ndarray  # tap state after the segment
    epow: int
    events: int
    legal: bool
    adapt: bool
    cd_applied: bool


def run_segment(samples, modes, bank, taps, bank_valid=True, aborted=False, load=None, lanes=4, threshold=0xFFFFFFFF):
    """One admitted segment: samples (2, 2048, 2) as received (zeros after a cut), the committed modes and the tagged bank.

    load is the staged tap set when the segment carries a load.
    """
    events = 0
    if load is not None:
        taps = np.asarray(load, dtype=np.int64).copy()
        events |= 1 << EV_LOAD_DONE
    if aborted:
        events |= 1 << EV_SEGMENT_ABORTED
    if not bank_valid:
        events |= 1 << EV_BANK_INVALID
    window_legal = legal(modes, bank.guard)
    if not window_legal:
        events |= 1 << EV_WINDOW_ILLEGAL
    cd_applied = bool(modes.cd_en and bank_valid)
    adapt = bool(modes.eq_en and not modes.freeze and bank_valid and window_legal and not aborted)

    x = equalizer_input(samples, bank, cd_applied)
    if modes.eq_en:
        y, taps_out, error, saturated = equalize(x, taps, modes, bank, adapt, lanes)
        if saturated:
            events |= 1 << EV_TAP_SATURATED
    else:
        centre = 2 * (modes.start + np.arange(modes.length))
        y = sat(x[:, centre, :], 10)
        error = errors(y, modes, bank)
        taps_out = np.asarray(taps, dtype=np.int64).copy()
    power = int(np.sum(error * error))
    epow = min(power >> 8, 0xFFFFFFFF)
    if epow > threshold:
        events |= 1 << EV_ERROR_POWER_HIGH
    return Result(y=y, taps=taps_out, epow=epow, events=events, legal=window_legal, adapt=adapt, cd_applied=cd_applied)


# BEATS


def pack_input(samples, lanes=4):
    """One segment (2, 2048, 2) to hex beats: X samples then Y, time order, I in the low byte."""
    width = 2 * lanes
    data = np.asarray(samples, dtype=np.int64) & 0xFF
    halves = (data[..., 0] | data[..., 1] << 8).reshape(2, NFFT // width, width)
    lines = []
    for beat in range(NFFT // width):
        word = 0
        for value in reversed(np.concatenate([halves[0, beat], halves[1, beat]]).tolist()):
            word = word << 16 | value
        lines.append("%0*x" % (8 * width, word))
    return lines


def unpack_input(lines, lanes=4):
    width = 2 * lanes
    samples = np.zeros((2, NFFT, 2), dtype=np.int64)
    for beat, line in enumerate(lines):
        word = int(line, 16)
        for j in range(2 * width):
            value = word >> (16 * j) & 0xFFFF
            pol, sample = divmod(j, width)
            samples[pol, beat * width + sample] = (value & 0xFF, value >> 8)
    return to_signed(samples, 8)


def pack_output(y, lanes=4):
    """Window (2, W, 2) to hex beats: X symbols then Y, I in bits 9:0 and Q in 19:10 of each."""
    data = np.asarray(y, dtype=np.int64) & 0x3FF
    fields = (data[..., 0] | data[..., 1] << 10).reshape(2, -1, lanes)
    lines = []
    for beat in range(fields.shape[1]):
        word = 0
        for value in reversed(np.concatenate([fields[0, beat], fields[1, beat]]).tolist()):
            word = word << 20 | value
        lines.append("%0*x" % (5 * 2 * lanes, word))
    return lines


# CASE DIRECTORY


def run_case(case_dir):
    """Rewrites expected.hex, taps.hex and epow.txt of a generated case from its inputs."""
    with open(os.path.join(case_dir, "segments.json")) as handle:
        record = json.load(handle)
    lanes = record["lanes"]
    with open(os.path.join(case_dir, "input.hex")) as handle:
        lines = handle.read().split()
    banks = [Bank.from_words(**bank) for bank in record["banks"]]
    taps = reset_taps()
    beats = NFFT // (2 * lanes)
    out_lines, tap_lines, epow_lines = [], [], []
    for number, segment in enumerate(record["segments"]):
        samples = unpack_input(lines[number * beats : (number + 1) * beats], lanes)
        modes = Modes(**segment["modes"])
        load = words_to_taps(segment["load"]) if segment.get("load") else None
        result = run_segment(samples, modes, banks[segment["bank"]], taps, segment["bank_valid"], segment["aborted"], load, lanes)
        taps = result.taps
        out_lines += pack_output(result.y, lanes)
        tap_lines += ["%08x" % int(w) for w in taps_to_words(taps)]
        epow_lines.append("%d %08x %02x" % (number, result.epow, result.events))
    for name, content in (("expected.hex", out_lines), ("taps.hex", tap_lines), ("epow.txt", epow_lines)):
        with open(os.path.join(case_dir, name), "w") as handle:
            handle.write("".join(line + "\n" for line in content))
    return len(record["segments"])


def main(argv=None):
    parser = argparse.ArgumentParser(description="Rewrite the expected files of an equalizer slice case.")
    parser.add_argument("--case", required=True)
    args = parser.parse_args(argv)
    print("%s: %d segments" % (args.case, run_case(args.case)))


if __name__ == "__main__":
    main()
