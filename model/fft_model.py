"""Bit-accurate model of the shared 2,048-point forward and inverse FFT cores."""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fixed import rne, sat  # noqa: E402

POINTS = 2048
STAGES = 11
GROUPS = (0, 4, 8)
UNIT = 16384
MAX_WIDTH = 40  # products stay well inside int64


# ORDER AND TWIDDLES


def bitrev(index, bits=STAGES):
    if isinstance(index, (int, np.integer)):
        return int(format(int(index), "0%db" % bits)[::-1], 2)
    index = np.asarray(index, dtype=np.int64)
    result = np.zeros_like(index)
    for position in range(bits):
        result |= ((index >> position) & 1) << (bits - 1 - position)
    return result


BITREV = bitrev(np.arange(POINTS))


def _round_nearest(value):
    # no table value is a tie, so the tie rule never matters
    return np.floor(np.asarray(value) + 0.5).astype(np.int64)


def twiddle(q):
    """W(q) as (real, imag) int64 arrays."""
    angle = 2.0 * np.pi * (np.asarray(q, dtype=np.int64) % POINTS) / POINTS
    return _round_nearest(UNIT * np.cos(angle)), _round_nearest(-UNIT * np.sin(angle))


def conj_twiddle(q):
    """E(q) = W(-q)."""
    real, imag = twiddle(q)
    return real, -imag


TWIDDLE_REAL, TWIDDLE_IMAG = twiddle(np.arange(POINTS))
K = int(TWIDDLE_REAL[256])
C = int(TWIDDLE_REAL[128])
S = int(-TWIDDLE_IMAG[128])


def _bit(value, position):
    return (value >> position) & 1


# FORWARD FACTORS


def forward_factors(stage):
    """Factor of every position after a stage's butterflies: (w_real, w_imag, minus_j)."""
    p = np.arange(POINTS)
    group = max(g for g in GROUPS if g <= stage)
    span = POINTS >> group
    bits = STAGES - group
    r = p % span
    k1 = _bit(r, bits - 1)
    k2 = _bit(r, bits - 2)
    k3 = _bit(r, bits - 3)
    k4 = _bit(r, bits - 4) if bits > 3 else np.zeros(POINTS, dtype=np.int64)
    q = np.zeros(POINTS, dtype=np.int64)
    marked = np.zeros(POINTS, dtype=bool)
    minus_j = np.zeros(POINTS, dtype=bool)
    phase = stage - group

    if phase == 0:
        minus_j = (k1 == 1) & (k2 == 1)
    elif phase == 1:
        m = k1 + 2 * k2
        marked = (k3 == 1) & ((m == 1) | (m == 3))
        minus_j = (k3 == 1) & (m == 2)
        q = 256 * m
    elif phase == 2 and stage < STAGES - 1:
        m = k1 + 2 * k2 + 4 * k3
        marked = (k4 == 1) & (m != 4)
        minus_j = (k4 == 1) & (m == 4)
        q = 128 * m
    elif phase == 3:
        n5 = r % (span // 16)
        marked = np.ones(POINTS, dtype=bool)
        q = (n5 * (k1 + 2 * k2 + 4 * k3 + 8 * k4)) << group

    w_real, w_imag = twiddle(q)
    w_real = np.where(marked, w_real, UNIT)
    w_imag = np.where(marked, w_imag, 0)
    return w_real, w_imag, minus_j


FORWARD_FACTORS = [forward_factors(stage) for stage in range(STAGES)]


# INVERSE FACTORS


def inverse_factors(stage):
    """Factor w of every second operand, indexed by its position p2."""
    p2 = np.arange(POINTS)
    group = max(g for g in GROUPS if g <= stage)
    e0 = _bit(p2, group)
    e1 = _bit(p2, group + 1)
    e2 = _bit(p2, group + 2)
    phase = stage - group
    if phase == 1:
        q = 512 * e0
    elif phase == 2:
        q = 256 * (e0 + 2 * e1)
    elif phase == 3:
        q = 128 * (e0 + 2 * e1 + 4 * e2)
    else:
        q = np.zeros(POINTS, dtype=np.int64)
    return conj_twiddle(q)


def group_twiddle_index(group):
    """q of the general twiddle applied to every position before the first stage of a group."""
    p = np.arange(POINTS)
    n = p % (1 << group)
    d0, d1, d2, d3 = (_bit(p, group + bit) for bit in range(4))
    if group == 4:
        return 8 * n * (8 * d0 + 4 * d1 + 2 * d2 + d3)
    return n * (4 * d0 + 2 * d1 + d2)


INVERSE_FACTORS = [inverse_factors(stage) for stage in range(STAGES)]
GROUP_TWIDDLES = {group: conj_twiddle(group_twiddle_index(group)) for group in GROUPS[1:]}


# TRANSFORMS


def _check_width(width):
    if not 2 <= width <= MAX_WIDTH:
        raise ValueError("data width %d outside 2 to %d" % (width, MAX_WIDTH))


def forward(real, imag, width, stages=STAGES):
    """DIF transform of blocks (..., 2,048) in natural order; element p of the result holds bin bitrev(p).

    With fewer stages it returns the values after that many stages.
    """
    _check_width(width)
    real = np.array(real, dtype=np.int64)
    imag = np.array(imag, dtype=np.int64)
    lead = real.shape[:-1]
    for stage in range(stages):
        half = (POINTS // 2) >> stage
        xr = real.reshape(lead + (-1, 2, half))
        xi = imag.reshape(lead + (-1, 2, half))
        vr = np.stack([xr[..., 0, :] + xr[..., 1, :], xr[..., 0, :] - xr[..., 1, :]], axis=-2).reshape(real.shape)
        vi = np.stack([xi[..., 0, :] + xi[..., 1, :], xi[..., 0, :] - xi[..., 1, :]], axis=-2).reshape(imag.shape)
        w_real, w_imag, minus_j = FORWARD_FACTORS[stage]
        out_r = sat(rne(vr * w_real - vi * w_imag, 15), width)
        out_i = sat(rne(vr * w_imag + vi * w_real, 15), width)
        # -j after the saturation, so +2^(W-1) can appear in the imaginary part
        real = np.where(minus_j, out_i, out_r)
        imag = np.where(minus_j, -out_r, out_i)
    return real, imag


def inverse(real, imag, width, stages=STAGES):
    """DIT transform of blocks (..., 2,048) in bit-reversed order (element p holds bin bitrev(p)); natural order out.

    With fewer stages it returns the values after that many stages.
    """
    _check_width(width)
    real = np.array(real, dtype=np.int64)
    imag = np.array(imag, dtype=np.int64)
    lead = real.shape[:-1]
    for stage in range(stages):
        if stage in GROUP_TWIDDLES:
            e_real, e_imag = GROUP_TWIDDLES[stage]
            real, imag = (sat(rne(real * e_real - imag * e_imag, 14), width),
                          sat(rne(real * e_imag + imag * e_real, 14), width))
        half = 1 << stage
        w_real, w_imag = INVERSE_FACTORS[stage]
        wr = w_real.reshape(-1, 2, half)[:, 1]
        wi = w_imag.reshape(-1, 2, half)[:, 1]
        xr = real.reshape(lead + (-1, 2, half))
        xi = imag.reshape(lead + (-1, 2, half))
        top_r = xr[..., 0, :] << 14
        top_i = xi[..., 0, :] << 14
        tr = xr[..., 1, :] * wr - xi[..., 1, :] * wi
        ti = xr[..., 1, :] * wi + xi[..., 1, :] * wr
        real = np.stack([sat(rne(top_r + tr, 15), width), sat(rne(top_r - tr, 15), width)], axis=-2).reshape(real.shape)
        imag = np.stack([sat(rne(top_i + ti, 15), width), sat(rne(top_i - ti, 15), width)], axis=-2).reshape(imag.shape)
    return real, imag


# ACCURACY

# d_s and g_s of each forward stage: exact -j or none, W8, W16 and general twiddles
STAGE_ERRORS = [(0.0, 1.0), (2.051e-5, 1.0), (2.051e-5, 1.0000116), (4.26e-5, 1.0000416)] * 2 + [
    (0.0, 1.0), (2.051e-5, 1.0), (0.0, 1.0)]


def measured_stage_errors():
    """Largest error and magnitude of every forward stage's factors, relative to 16,384, from the tables."""
    measured = []
    for w_real, w_imag, minus_j in FORWARD_FACTORS:
        factor = (w_real + 1j * w_imag)[~minus_j] / UNIT
        # every factor is W(q) for a multiple q of 2,048 / 16 or a general index, found from its angle
        q = np.round(-np.angle(factor) * POINTS / (2 * np.pi))
        exact = np.exp(-2j * np.pi * q / POINTS)
        measured.append((float(np.abs(factor - exact).max()), float(np.abs(factor).max())))
    return measured


def forward_bound(largest):
    """Largest bin error against DFT(u) / 2,048 for inputs up to this magnitude, while nothing saturates."""
    error = 0.0
    for quantization, gain in STAGE_ERRORS:
        error = gain * error + largest * quantization + math.sqrt(2) / 2
    return error


def forward_input_limit(width):
    """Input magnitude with 1 % headroom below full scale; the bound itself needs only that nothing saturates."""
    return 0.99 * (1 << (width - 1))


def inverse_rms_bound(reference_rms):
    """RMS error over a block against the inverse DFT / 2,048, for parts within 0.7 of full scale."""
    return 2.8 + 2e-4 * reference_rms


def inverse_input_limit(width):
    return 0.7 * (1 << (width - 1))
