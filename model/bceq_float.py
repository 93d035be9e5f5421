"""Float64 model of the dispersion compensator and the adaptive 2x2 equalizer, one segment per call."""

import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bceq_cd_design as design  # noqa: E402

NFFT = 2048
TAPS = 11
CENTRE = (TAPS - 1) // 2
LANES = 4
DELAY = 24  # blocks from a gradient to the taps it changes


@dataclass
class Mode:
    start: int = 68
    length: int = 888
    cd: bool = True
    equalizer: bool = True
    rde: bool = False
    mu: float = 0.0  # step applied to the raw gradient
    freeze: bool = False
    adapt: bool = True  # cleared for illegal and aborted segments


def reset_taps():
    taps = np.zeros((2, 2, TAPS), dtype=complex)
    taps[0, 0, CENTRE] = 1.0
    taps[1, 1, CENTRE] = 1.0
    return taps


def cd_compensate(samples, table):
    """Overlap-save block: samples (2, 2048) complex, table (2048,) complex."""
    return np.fft.ifft(np.fft.fft(samples, axis=1) * table[None, :], axis=1)


def span_index(start, length):
    """Sample index of tap i for window symbol n: 2(s+n) + CENTRE - i, shape (W, TAPS)."""
    n = np.arange(length)
    return 2 * (start + n)[:, None] + CENTRE - np.arange(TAPS)[None, :]


def errors(y, radius2, rings):
    """CMA error when rings is None, else the radius-directed error."""
    power = np.abs(y) ** 2
    if rings is None:
        return y * (radius2 - power)
    values, upper = rings
    return y * (design.ring_decide(power, values, upper) - power)


def equalize(span, taps, mode, radius2, rings, lanes=LANES, delay=DELAY):
    """Delayed block LMS over the window.

    span is (2, W, TAPS) with span[q, n, i] = x_q[2(s+n) + CENTRE - i]. The
    taps of block b are the starting taps plus the step times the gradients
    of blocks up to b - delay, so blocks are taken delay at a time with no
    loop inside a group. Gradients that would land after the last block are
    dropped, and the taps returned are those of the last block.
    """
    blocks = mode.length // lanes
    grouped = span.reshape(2, blocks, lanes, TAPS)
    y = np.zeros((2, blocks, lanes), dtype=complex)
    gradients = np.zeros((blocks, 2, 2, TAPS), dtype=complex)
    running = np.zeros((blocks + 1, 2, 2, TAPS), dtype=complex)  # running[m] = sum of gradients 0..m-1
    adapt = mode.adapt and not mode.freeze and mode.mu != 0.0
    step = mode.mu if adapt else 0.0
    for first in range(0, blocks, delay):
        last = min(first + delay, blocks)
        landed = np.clip(np.arange(first, last) - delay + 1, 0, None)
        block_taps = taps[None] + step * running[landed]
        y[:, first:last] = np.einsum("bpqi,qbli->pbl", block_taps, grouped[:, first:last])
        if adapt:
            error = errors(y[:, first:last], radius2, rings)
            gradients[first:last] = np.einsum("pbl,qbli->bpqi", error, grouped[:, first:last].conj())
            running[first + 1 : last + 1] = running[first] + np.cumsum(gradients[first:last], axis=0)
    final = taps + step * running[max(0, blocks - delay)]
    return y.reshape(2, mode.length), final


def run_segment(samples, taps, mode, table, radius2, rings, lanes=LANES, delay=DELAY):
    """One segment: samples (2, 2048) complex in input LSB. Returns y (2, W), the next taps and the mean error power."""
    filtered = cd_compensate(samples, table) if mode.cd else np.asarray(samples, dtype=complex)
    index = span_index(mode.start, mode.length)
    if not mode.equalizer:
        return filtered[:, index[:, CENTRE]], taps.copy(), 0.0
    span = filtered[:, index]
    y, final = equalize(span, taps, mode, radius2, rings if mode.rde else None, lanes, delay)
    error = errors(y, radius2, rings if mode.rde else None)
    return y, final, float(np.mean(np.abs(error) ** 2))


# SNR MEASURE


def segment_powers(y, symbols, phase):
    """Signal and error power of one window against the sent symbols.

    The known laser phase is removed per symbol, then each output is matched
    to the sent polarization it correlates with best and a complex gain per
    output is fitted by least squares.
    """
    derotated = y * np.exp(-1j * phase)[None, :]
    signal = 0.0
    noise = 0.0
    for p in range(2):
        best = None
        for q in range(2):
            reference = symbols[q]
            gain = np.vdot(reference, derotated[p]) / np.vdot(reference, reference)
            residual = np.sum(np.abs(derotated[p] - gain * reference) ** 2)
            power = np.sum(np.abs(gain * reference) ** 2)
            if best is None or power / residual > best[0] / best[1]:
                best = (power, residual)
        signal += best[0]
        noise += best[1]
    return signal, noise


def snr_db(signal, noise):
    return 10 * np.log10(np.sum(signal) / np.sum(noise))
