"""Self-checks of the reference models and the generator."""

import math
import os
import random
import subprocess
import sys
import tempfile
import traceback
from dataclasses import replace

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
for unit in ("theta", "wiener"):
    sys.path.insert(0, os.path.join(os.path.dirname(HERE), "dv", "bcpr", "unit", unit))

import bcpr_model as bm  # noqa: E402
import fft_model  # noqa: E402
import float_model as fm  # noqa: E402
import gen  # noqa: E402
import theta_ref  # noqa: E402
import wiener_ref  # noqa: E402
from fixed import NFFT, rne, sat, to_signed  # noqa: E402

_CONTEXT = {}


def context(**overrides):
    key = tuple(sorted(overrides.items()))
    if key not in _CONTEXT:
        _CONTEXT[key] = gen.Context(gen.parse_args(["--%s=%s" % (k.replace("_", "-"), v) for k, v in overrides.items()]))
    return _CONTEXT[key]


# ROUNDING AND SATURATION


def test_rne_ties_to_even():
    values = np.array([5, 6, 7, -5, -6, -7, 10, -10, 2, -2])
    # v / 4: 1.25 1.5 1.75 -1.25 -1.5 -1.75 2.5 -2.5 0.5 -0.5
    assert rne(values, 2).tolist() == [1, 2, 2, -1, -2, -2, 2, -2, 0, 0]
    assert [rne(int(v), 2) for v in values] == rne(values, 2).tolist()
    assert rne(np.array([3, -3]), 0).tolist() == [3, -3]


def test_sat_bounds():
    assert sat(np.array([-600, -512, 511, 600]), 10).tolist() == [-512, -512, 511, 511]
    assert sat(1 << 40, 24) == (1 << 23) - 1


# SHARED FFT CORES
#
# The forward bound is per bin and holds while nothing saturates, the inverse
# one is on the RMS error of a block, both as the Accuracy section of "Shared
# FFT cores" states them. A block saturates nowhere when a run at the widest data width gives
# the same result.

WIDTHS = (12, 16, 18, 24, 30)


def trunc(values):
    return np.trunc(values.real) + 1j * np.trunc(values.imag)


def parts(block):
    return np.real(block).astype(np.int64), np.imag(block).astype(np.int64)


def forward(block, width):
    real, imag = fft_model.forward(*parts(block), width)
    return real + 1j * imag


def inverse(spectrum, width):
    """Natural-order spectrum in, as the inverse core takes it after the bit reversal."""
    real, imag = fft_model.inverse(*parts(np.asarray(spectrum)[fft_model.BITREV]), width)
    return real + 1j * imag


def unsaturated_forward(block, width):
    return np.array_equal(forward(block, width), forward(block, fft_model.MAX_WIDTH))


def forward_reference(block):
    return (np.fft.fft(block) / NFFT)[fft_model.BITREV]


def forward_blocks(width, rng):
    """Named blocks whose largest magnitude is within the range of the forward bound."""
    limit = fft_model.forward_input_limit(width)
    top = int(limit / math.sqrt(2))
    n = np.arange(NFFT)
    blocks = {}
    for scale in (0.01, 0.3, 1.0):
        bound = int(scale * top)
        blocks["random %.2f" % scale] = rng.integers(-bound, bound + 1, NFFT) + 1j * rng.integers(-bound, bound + 1, NFFT)
    blocks["full scale"] = rng.choice([-top, top], NFFT) + 1j * rng.choice([-top, top], NFFT)
    blocks["constant"] = np.full(NFFT, top - 1j * top)
    blocks["tone"] = trunc(limit * np.exp(2j * np.pi * 517 * n / NFFT + 0.4j))
    for position in (0, 1, 1000, 2047):
        impulse = np.zeros(NFFT, dtype=complex)
        impulse[position] = trunc(limit * np.exp(1j * rng.uniform(0, 2 * np.pi)))
        blocks["impulse %d" % position] = impulse
    return blocks


def inverse_blocks(width, rng):
    """Named natural-order spectra whose parts stay within 0.7 of full scale."""
    top = int(fft_model.inverse_input_limit(width))
    n = np.arange(NFFT)
    blocks = {}
    for scale in (0.01, 0.3, 1.0):
        bound = int(scale * top)
        blocks["random %.2f" % scale] = rng.integers(-bound, bound + 1, NFFT) + 1j * rng.integers(-bound, bound + 1, NFFT)
    blocks["full scale"] = rng.choice([-top, top], NFFT) + 1j * rng.choice([-top, top], NFFT)
    blocks["constant"] = np.full(NFFT, -top + 1j * top)
    blocks["tone"] = trunc(top * np.exp(2j * np.pi * 1500 * n / NFFT + 1.1j))
    for position in (0, 3, 1024, 2047):
        impulse = np.zeros(NFFT, dtype=complex)
        impulse[position] = top - 1j * (top // 3)
        blocks["impulse %d" % position] = impulse
    return blocks


def test_fft_constants_and_factor_errors():
    assert (fft_model.K, fft_model.C, fft_model.S) == (11585, 15137, 6270)
    q = np.arange(NFFT)
    for values in (16384 * np.cos(2 * np.pi * q / NFFT), 16384 * np.sin(2 * np.pi * q / NFFT)):
        fraction = np.abs(values - np.floor(values) - 0.5)
        assert fraction.min() > 1e-6
    for stage, (measured, stated) in enumerate(zip(fft_model.measured_stage_errors(), fft_model.STAGE_ERRORS)):
        assert measured[0] <= stated[0] and measured[1] <= stated[1] * (1 + 1e-7), (stage, measured, stated)
    assert 31 < fft_model.forward_bound(129761) < 33
    for group in (4, 8):
        assert fft_model.group_twiddle_index(group).max() < NFFT


def test_forward_fft_within_bound():
    for width in WIDTHS:
        rng = np.random.default_rng(width)
        for name, block in forward_blocks(width, rng).items():
            largest = np.abs(block).max()
            assert largest <= fft_model.forward_input_limit(width), (width, name)
            assert unsaturated_forward(block, width), (width, name)
            error = np.abs(forward(block, width) - forward_reference(block)).max()
            bound = fft_model.forward_bound(largest)
            assert error <= bound, (width, name, error, bound)


def test_forward_fft_intensity_blocks():
    rng = np.random.default_rng(1)
    for block in (2 * rng.integers(0, 32768, NFFT) + 2j * rng.integers(0, 32768, NFFT), np.full(NFFT, 65534 + 65534j)):
        largest = np.abs(block).max()
        error = np.abs(forward(block, 18) - forward_reference(block)).max()
        assert unsaturated_forward(block, 18) and error <= fft_model.forward_bound(largest)


def test_forward_fft_most_negative_code():
    for width in WIDTHS:
        low = -(1 << (width - 1))
        rng = np.random.default_rng(width + 100)
        # a constant block reaches bin 0 exactly, through rne(v / 2) of v = -2^W
        got = forward(np.full(NFFT, low + 1j * low), width)
        assert got[0] == low + 1j * low and not got[1:].any(), width
        blocks = []
        for position in (0, 5, 1536):
            impulse = np.zeros(NFFT, dtype=complex)
            impulse[position] = low + 1j * low
            blocks.append(impulse)
        sparse = rng.integers(-100, 101, NFFT) + 1j * rng.integers(-100, 101, NFFT)
        sparse[rng.choice(NFFT, 20, replace=False)] = low + 1j * low
        blocks.append(sparse)
        for block in blocks:
            assert unsaturated_forward(block, width), width
            error = np.abs(forward(block, width) - forward_reference(block)).max()
            assert error <= fft_model.forward_bound(np.abs(block).max()), (width, error)


def test_forward_fft_minus_j_reaches_full_scale():
    """-j is not saturated: after stage 0 position 1,536 holds (0, +2^(W-1))."""
    for width in (12, 18, 24):
        high = 1 << (width - 1)
        block = np.zeros(NFFT, dtype=complex)
        block[512] = -high
        block[1536] = high - 1
        # v = -2^W + 1, and rne(v / 2) = -2^(W-1) is a tie to even
        real, imag = fft_model.forward(*parts(block), width, stages=1)
        assert (real[1536], imag[1536]) == (0, high), width
        assert unsaturated_forward(block, width)
        error = np.abs(forward(block, width) - forward_reference(block)).max()
        assert error <= fft_model.forward_bound(high)


def test_forward_fft_bit_reversed_order():
    impulse = np.zeros(NFFT, dtype=np.int64)
    impulse[1] = 1 << 16
    raw = bm.fft_fwd_fixed(impulse, np.zeros(NFFT, dtype=np.int64))
    expected = np.fft.fft(impulse) / NFFT
    # element p holds bin bitrev(p)
    assert np.allclose(raw[0], expected.real[bm.BITREV], atol=2)
    assert np.allclose(raw[1], expected.imag[bm.BITREV], atol=2)


def test_inverse_fft_within_rms_bound():
    for width in WIDTHS:
        rng = np.random.default_rng(width + 200)
        for name, spectrum in inverse_blocks(width, rng).items():
            limit = fft_model.inverse_input_limit(width)
            assert np.abs(spectrum.real).max() <= limit and np.abs(spectrum.imag).max() <= limit
            reference = np.fft.ifft(spectrum)
            rms = np.sqrt(np.mean(np.abs(inverse(spectrum, width) - reference) ** 2))
            bound = fft_model.inverse_rms_bound(np.sqrt(np.mean(np.abs(reference) ** 2)))
            assert rms <= bound, (width, name, rms, bound)


def test_inverse_fft_most_negative_code():
    """Bin 0 alone gives a constant and a constant gives sample 0 alone, both exactly."""
    for width in WIDTHS:
        low = -(1 << (width - 1))
        spectrum = np.zeros(NFFT, dtype=complex)
        spectrum[0] = low + 1j * low
        step = low >> 11
        assert np.array_equal(inverse(spectrum, width), np.full(NFFT, step + 1j * step)), width
        got = inverse(np.full(NFFT, low + 1j * low), width)
        assert got[0] == low + 1j * low and not got[1:].any(), width


def test_forward_then_inverse_gives_input_over_2048():
    """RMS of the error within the inverse bound plus the forward bound carried through the inverse DFT."""
    rng = np.random.default_rng(21)
    for forward_width, inverse_width in ((18, 24), (18, 18), (24, 24), (16, 20)):
        top = int(0.5 * (1 << (forward_width - 1)))
        for block in (rng.integers(-top, top + 1, NFFT) + 1j * rng.integers(-top, top + 1, NFFT),
                      np.round(top * np.exp(2j * np.pi * 77 * np.arange(NFFT) / NFFT))):
            real, imag = fft_model.forward(*parts(block), forward_width)
            spectrum = real + 1j * imag
            limit = fft_model.inverse_input_limit(inverse_width)
            assert np.abs(real).max() <= limit and np.abs(imag).max() <= limit
            out_real, out_imag = fft_model.inverse(real, imag, inverse_width)
            expected = block / NFFT
            rms = np.sqrt(np.mean(np.abs(out_real + 1j * out_imag - expected) ** 2))
            carried = fft_model.forward_bound(np.abs(block).max()) / math.sqrt(NFFT)
            exact_rms = np.sqrt(np.mean(np.abs(np.fft.ifft(spectrum[fft_model.BITREV])) ** 2))
            bound = fft_model.inverse_rms_bound(exact_rms) + carried
            assert rms <= bound, (forward_width, inverse_width, rms, bound)


def test_fft_blocks_transform_independently():
    rng = np.random.default_rng(22)
    real = rng.integers(-(1 << 17), 1 << 17, (3, 2, NFFT))
    imag = rng.integers(-(1 << 17), 1 << 17, (3, 2, NFFT))
    for transform in (fft_model.forward, fft_model.inverse):
        batch = transform(real, imag, 18)
        for index in np.ndindex(3, 2):
            single = transform(real[index], imag[index], 18)
            assert np.array_equal(batch[0][index], single[0]) and np.array_equal(batch[1][index], single[1])


# SCALAR TRANSCRIPTION OF THE FFT ARITHMETIC
#
# A loop over blocks and butterflies, written line by line from the Arithmetic
# section of "Shared FFT cores", holds the vectorized model to the text,
# saturation included.


def scalar_w(q):
    angle = 2 * math.pi * q / NFFT
    return math.floor(16384 * math.cos(angle) + 0.5), math.floor(-16384 * math.sin(angle) + 0.5)


def scalar_e(q):
    real, imag = scalar_w(q)
    return real, -imag


def scalar_bit(value, position):
    return (value >> position) & 1


def scalar_forward_factor(stage, p):
    """A (real, imag) factor, "-j" or None for position p after stage's butterflies."""
    group = 0 if stage < 4 else 4 if stage < 8 else 8
    span = NFFT >> group
    top = span.bit_length() - 1
    r = p % span
    k1, k2, k3 = (scalar_bit(r, top - 1), scalar_bit(r, top - 2), scalar_bit(r, top - 3))
    k4 = scalar_bit(r, top - 4) if top >= 4 else 0
    if stage == group:
        return "-j" if k1 and k2 else None
    if stage == group + 1:
        return [None, scalar_w(256), "-j", scalar_w(768)][k1 + 2 * k2] if k3 else None
    if stage == group + 2 and stage != 10:
        m = k1 + 2 * k2 + 4 * k3
        return ("-j" if m == 4 else scalar_w(128 * m)) if k4 else None
    if stage == group + 3:
        return scalar_w((r % (span // 16)) * (k1 + 2 * k2 + 4 * k3 + 8 * k4) * 2**group)
    return None


def scalar_forward(points, width):
    x = [tuple(point) for point in points]
    for stage in range(11):
        h = 1024 >> stage
        v = list(x)
        for b in range(0, NFFT, 2 * h):
            for i in range(h):
                a, c = x[b + i], x[b + i + h]
                v[b + i] = (a[0] + c[0], a[1] + c[1])
                v[b + i + h] = (a[0] - c[0], a[1] - c[1])
        for p in range(NFFT):
            factor = scalar_forward_factor(stage, p)
            if factor == "-j":
                y = (sat(rne(v[p][0], 1), width), sat(rne(v[p][1], 1), width))
                x[p] = (y[1], -y[0])
                continue
            w = factor or (16384, 0)
            product = (v[p][0] * w[0] - v[p][1] * w[1], v[p][0] * w[1] + v[p][1] * w[0])
            x[p] = (sat(rne(product[0], 15), width), sat(rne(product[1], 15), width))
    return x


def scalar_inverse_factor(stage, p2):
    group = 0 if stage < 4 else 4 if stage < 8 else 8
    e0, e1, e2 = (scalar_bit(p2, group + k) for k in range(3))
    return {1: scalar_e(512 * e0), 2: scalar_e(256 * (e0 + 2 * e1)), 3: scalar_e(128 * (e0 + 2 * e1 + 4 * e2))}.get(
        stage - group, (16384, 0))


def scalar_group_q(group, p):
    n = p % 2**group
    d0, d1, d2, d3 = (scalar_bit(p, group + k) for k in range(4))
    return 8 * n * (8 * d0 + 4 * d1 + 2 * d2 + d3) if group == 4 else n * (4 * d0 + 2 * d1 + d2)


def scalar_inverse(points, width):
    a = [tuple(point) for point in points]
    for stage in range(11):
        if stage in (4, 8):
            for p in range(NFFT):
                q = scalar_group_q(stage, p)
                if q:
                    e = scalar_e(q)
                    product = (a[p][0] * e[0] - a[p][1] * e[1], a[p][0] * e[1] + a[p][1] * e[0])
                    a[p] = (sat(rne(product[0], 14), width), sat(rne(product[1], 14), width))
        h = 2**stage
        for b in range(0, NFFT, 2 * h):
            for i in range(h):
                p2 = b + i + h
                w = scalar_inverse_factor(stage, p2)
                t = (a[p2][0] * w[0] - a[p2][1] * w[1], a[p2][0] * w[1] + a[p2][1] * w[0])
                old = a[b + i]
                a[b + i] = tuple(sat(rne((old[k] << 14) + t[k], 15), width) for k in range(2))
                a[p2] = tuple(sat(rne((old[k] << 14) - t[k], 15), width) for k in range(2))
    return a


def scalar_blocks(width, rng):
    high = 1 << (width - 1)
    return [
        rng.integers(-high, high, (NFFT, 2)),
        rng.choice([-high, high - 1], (NFFT, 2)),
        rng.integers(-high // 50, high // 50, (NFFT, 2)),
    ]


def test_fft_equals_scalar_transcription():
    """Bit-exact, on random, saturating full-scale and small blocks."""
    rng = np.random.default_rng(23)
    for width in (12, 18, 24):
        for block in scalar_blocks(width, rng):
            forward_got = np.stack(fft_model.forward(block[:, 0], block[:, 1], width), axis=1)
            assert np.array_equal(forward_got, scalar_forward(block.tolist(), width)), width
            inverse_got = np.stack(fft_model.inverse(block[:, 0], block[:, 1], width), axis=1)
            assert np.array_equal(inverse_got, scalar_inverse(block.tolist(), width)), width


# MODEL AGAINST THE UNIT REFERENCES
#
# The theta and Wiener unit testbenches check their units against their own
# references in dv/bcpr/unit; these tests hold the whole-slice model bit-exact
# to them, so both follow one reading of the specification.


def test_unit_reference_self_checks():
    assert wiener_ref.self_check()


def test_inverse_fft_equals_theta_reference():
    rng = np.random.default_rng(9)
    for scale in (1 << 23, 1 << 12):
        real = rng.integers(-scale, scale, NFFT)
        imag = rng.integers(-scale, scale, NFFT)
        vector = bm.ifft_fixed(real, imag)
        theta_unit = theta_ref.ifft(real, imag)
        assert np.array_equal(vector[0], theta_unit[0]) and np.array_equal(vector[1], theta_unit[1])


def test_normalization_equals_wiener_reference():
    rng = np.random.default_rng(12)
    values = np.concatenate([rng.integers(-32767, 32768, (30000, 2)), rng.integers(-9, 10, (2000, 2))])
    for a0, b0 in values.tolist():
        assert bm.normalize_one(a0, b0) == wiener_ref.normalize(a0, b0), (a0, b0)


def test_vector_stage2_equals_scalar_transcription():
    ctx = context()
    modes = ctx.modes
    tables = {"c": ctx.c_words, "d": ctx.d_words, "pilot": ctx.pilot_words}
    seg = ctx.tile(modes, 1)[0]
    result = bm.run_segment(seg["rx"], modes, seg["pindex"], seg["phase"], False, True, tables)
    taps = bm.decode_d(ctx.d_words)
    phase, period, half = seg["phase"], modes.period, (modes.nd - 1) // 2
    rng = np.random.default_rng(10)
    for k in rng.choice(np.arange(modes.start, modes.start + modes.length), 40, replace=False):
        n = (int(k) - phase + period // 2) // period
        row = int(k) - (phase + n * period) + period // 2
        for c in range(8):
            acc = [0, 0]
            for j in range(-half, half + 1):
                for d in range(8):
                    v = result.estimates[n + j][d]
                    acc[0] += int(taps[row, c, d, j + 2]) * int(v[0])
                    acc[1] += int(taps[row, c, d, j + 2]) * int(v[1])
            vhat = [max(-32767, min(32767, rne(value, 14))) for value in acc]
            ur, ui = bm.normalize_one(*vhat)
            y = result.y[int(k) - modes.start, c]
            zr = sat(rne(int(y[0]) * ur + int(y[1]) * ui, 14), 12)
            zi = sat(rne(int(y[1]) * ur - int(y[0]) * ui, 14), 12)
            assert [zr, zi] == result.z[int(k) - modes.start, c].tolist()


# STAGE 1 AGAINST DIRECT FORMULAS


def c_words_from_spectrum(spectrum):
    """spectrum[k][s][t] complex for k 0..1024 in C units to table words."""
    real = np.round(spectrum.real).astype(np.int64)
    imag = np.round(spectrum.imag).astype(np.int64)
    words = np.zeros((1024, 4, 4), dtype=np.int64)
    words[1:] = (real[1:1024] & 0xFFFF) | (imag[1:1024] & 0xFFFF) << 16
    words[0] = (real[0] & 0xFFFF) | (real[1024] & 0xFFFF) << 16
    return words.reshape(-1)


def test_stage1_gain_and_delay():
    """C = g exp(-j 2 pi k d / N) gives theta[k] = g I16[k - d] / 2048 (circularly), for any m."""
    rng = np.random.default_rng(3)
    i16 = rng.integers(0, 32768, (NFFT, 4))
    gain = 200.0
    k = np.arange(1025)
    for delay, m in ((0, 0), (3, 0), (-7, 252), (40, 1001)):
        spectrum = np.zeros((1025, 4, 4), dtype=complex)
        for s in range(4):
            spectrum[:, s, (s + 1) % 4] = 128 * gain * np.exp(-2j * np.pi * k * delay / NFFT)
        low, high = bm.decode_c(c_words_from_spectrum(spectrum))
        angle = bm.stage1_theta(i16, low, high, m)
        samples = (np.arange(NFFT) + m) % NFFT
        for s in range(4):
            source = i16[(samples - delay) % NFFT, (s + 1) % 4]
            expected = gain * source / 2048.0
            error = (angle[:, s] - expected + 2048) % 4096 - 2048
            # forward FFT rounding is worth about 15 LSB of I16 in the time domain, 1.4 units here
            assert np.abs(error).max() <= 8, (delay, m, s, np.abs(error).max())
            assert np.sqrt(np.mean(error**2)) < 2.0
            assert abs(error.mean()) < 0.1


def test_stage1_theta_close_to_float():
    ctx = context()
    seg = ctx.tile(ctx.modes, 1)[0]
    x = seg["rx"].copy()
    i16, _ = bm.intensity(x)
    low, high = bm.decode_c(ctx.c_words)
    m = 332
    angle = bm.stage1_theta(i16, low, high, m)
    reference = fm.stage1_angle((x[..., 0] + 1j * x[..., 1]).astype(complex), fm.c_spectrum(ctx.c_words))
    reference_units = reference * 4096 / (2 * np.pi)
    samples = np.arange(250, 1798)
    error = (angle[samples - m] - reference_units[samples] + 2048) % 4096 - 2048
    assert np.abs(error).max() <= 3
    assert np.sqrt(np.mean(error**2)) < 1.0


# SINE TABLE, ROTATION, NORMALIZATION


def test_sincos_accuracy_and_zero():
    angle = np.arange(4096)
    cos, sin = bm.sincos(angle)
    assert (cos[0], sin[0]) == (16384, 0)
    assert (cos[1024], sin[1024]) == (0, 16384)
    assert (cos[2048], sin[2048]) == (-16384, 0)
    assert np.abs(cos - 16384 * np.cos(2 * np.pi * angle / 4096)).max() <= 2
    assert np.abs(sin - 16384 * np.sin(2 * np.pi * angle / 4096)).max() <= 2


def test_rotate_zero_angle_gives_four_x():
    rng = np.random.default_rng(4)
    x = rng.integers(-512, 512, (100, 8, 2))
    y = bm.rotate(x, np.zeros((100, 4), dtype=np.int64))
    assert np.array_equal(y, 4 * x)


def test_normalize_special_cases():
    assert bm.normalize_one(0, 0) == (16384, 0)
    assert bm.normalize_one(5, 0) == (16384, 0)
    assert bm.normalize_one(-5, 0) == (-16384, 0)
    assert bm.normalize_one(0, 9) == (0, 16384)
    assert bm.normalize_one(0, -9) == (0, -16384)


def test_normalize_bipartite_tables():
    assert bm.RSA.min() >= 65544 and bm.RSA.max() <= 131040
    assert np.array_equal(bm.RSA, np.array(wiener_ref.RSA)) and np.array_equal(bm.RSB, np.array(wiener_ref.RSB))


def norm_errors(values):
    units = bm.normalize(values)
    magnitude = np.abs(np.hypot(units[:, 0], units[:, 1]) / 16384 - 1)
    angle = np.abs(np.angle((units[:, 0] + 1j * units[:, 1]) * np.conj(values[:, 0] + 1j * values[:, 1])))
    return magnitude, angle


def test_normalize_bound_in_every_table_bin():
    """|u| / 16,384 within 7e-5 of one for vectors in every (o, t) bin, with e = 0 and e = 1."""
    pairs, missing = wiener_ref.bin_vectors(random.Random(13), per_bin=2)
    assert missing == 0
    magnitude, angle = norm_errors(np.array(pairs, dtype=np.int64))
    assert magnitude.max() <= 7e-5, magnitude.max()
    assert angle.max() <= 0.71 / 16384, angle.max()


def test_normalize_unit_magnitude_and_direction():
    rng = np.random.default_rng(5)
    values = rng.integers(-32767, 32768, (20000, 2))
    values = np.concatenate([values, rng.integers(-40, 41, (2000, 2)), rng.integers(-3, 4, (200, 2))])
    values = values[(values[:, 0] != 0) & (values[:, 1] != 0)]
    magnitude, angle = norm_errors(values)
    assert magnitude.max() <= 7e-5, magnitude.max()
    assert angle.max() <= 0.71 / 16384, angle.max()


def test_final_rotation_keeps_magnitude():
    """|z| equals |y| within one LSB wherever |y| <= 2,047, so the 12-bit saturation cannot act."""
    rng = np.random.default_rng(14)
    y = rng.integers(-2048, 2048, (60000, 2))
    y = y[np.hypot(y[:, 0], y[:, 1]) <= 2047]
    vhat = rng.integers(-32767, 32768, (len(y), 2))
    vhat[::3] = rng.integers(-5, 6, (len(vhat[::3]), 2))
    z = bm.final_rotate(y, bm.normalize(vhat))
    assert np.abs(np.hypot(z[:, 0], z[:, 1]) - np.hypot(y[:, 0], y[:, 1])).max() <= 1.0


# INTENSITY


def test_intensity_floor_and_saturation():
    x = np.zeros((NFFT, 8, 2), dtype=np.int64)
    x[0, 0:2] = np.array(gen.sum_of_squares(16 * 32767)).reshape(2, 2)
    x[1, 2] = [3, 4]  # S = 25
    i16, saturated = bm.intensity(x)
    assert i16[0, 0] == 32767 and i16[1, 1] == 1 and not saturated
    x[5, 4:6] = np.array(gen.sum_of_squares(16 * 32767 + 8)).reshape(2, 2)
    i16, saturated = bm.intensity(x)
    assert i16[5, 2] == 32767 and saturated


# LEGALITY


def test_legality_examples_of_the_specification():
    legal_phases = 0
    for phase in range(32):
        first = phase + 32 * (-(-(250 - phase) // 32))
        start = first + 2 * 32 - 16
        modes = bm.Modes(start=start, length=1440)
        legal = bm.legality(modes, phase)
        assert legal == (first <= 261)
        legal_phases += legal
    assert legal_phases == 12
    assert bm.legality(bm.Modes(start=1296, length=444), 28)
    assert not bm.legality(bm.Modes(p32=0), 16)
    assert bm.legality(bm.Modes(s2=0, start=250, length=1548), 31)
    assert not bm.legality(bm.Modes(s2=0, start=249, length=1548), 0)
    assert bm.legality(bm.Modes(s1=0, s2=0, start=0, length=1548), 31)


def test_reset_modes():
    """Reset CTRL 0x3F and WINDOW 0x05A0_0130: start 304, length 1,440, legal at phase 0 only."""
    modes = bm.Modes()
    assert modes.ctrl_word() == 0x3F and modes.window_word() == 0x05A00130
    assert [phase for phase in range(32) if bm.legality(modes, phase)] == [0]
    assert gen.CTRL_RESET == 0x3F and gen.WINDOW_RESET == 0x05A00130


def test_first_sample_is_lane_aligned():
    for lanes in (1, 4):
        m, e = bm.first_last(bm.Modes(start=1296, length=444), 28, True, lanes)
        assert m % lanes == 0 and m <= 28 + 38 * 32 and e == 28 + 55 * 32


# WHOLE SEGMENTS


def test_invariants_on_generated_segments():
    ctx = context()
    tables = {"c": ctx.c_words, "d": ctx.d_words, "pilot": ctx.pilot_words}
    for seg in ctx.tile(ctx.modes, 3):
        result = bm.run_segment(seg["rx"], ctx.modes, seg["pindex"], seg["phase"], False, True, tables)
        assert result.stage1 and result.stage2 and result.events == 0
        y_mag = np.hypot(result.y[..., 0], result.y[..., 1])
        z_mag = np.hypot(result.z[..., 0], result.z[..., 1])
        assert np.abs(z_mag - y_mag).max() <= 1.0
        flags = result.flags
        positions = np.arange(ctx.modes.start, ctx.modes.start + ctx.modes.length)
        assert np.array_equal(flags, seg["pilot"][positions])
        assert len(result.z) == ctx.modes.length


def test_identity_tables_give_four_x():
    ctx = context()
    tables = {"c": np.zeros(16384, dtype=np.int64), "d": gen.identity_d_words(), "pilot": ctx.pilot_words}
    rng = np.random.default_rng(6)
    modes = ctx.modes
    x = rng.integers(-300, 300, (NFFT, 8, 2))
    phase, pindex = 9, 77
    n = np.arange((NFFT - phase + 31) // 32)
    symbols = fm.pilot_symbols(ctx.pilot_words[(pindex + n) % 256])
    x[phase + 32 * n, :, 0] = 37 * symbols.real.astype(np.int64)
    x[phase + 32 * n, :, 1] = 37 * symbols.imag.astype(np.int64)
    result = bm.run_segment(x, modes, pindex, phase, False, True, tables)
    assert result.stage2
    window = slice(modes.start, modes.start + modes.length)
    assert np.array_equal(result.z, 4 * x[window])


def test_bypass_cases_pass_samples():
    ctx = context()
    tables = {"c": ctx.c_words, "d": ctx.d_words, "pilot": ctx.pilot_words}
    seg = ctx.tile(ctx.modes, 1)[0]
    window = slice(ctx.modes.start, ctx.modes.start + ctx.modes.length)
    for aborted, valid, modes in (
        (True, True, ctx.modes),
        (False, False, ctx.modes),
        (False, True, replace(ctx.modes, s1=0, s2=0)),
        (False, True, replace(ctx.modes, start=250)),
    ):
        result = bm.run_segment(seg["rx"], modes, seg["pindex"], seg["phase"], aborted, valid, tables if valid else None)
        assert not result.stage1 and not result.stage2
        assert np.array_equal(result.z, 4 * seg["rx"][slice(modes.start, modes.start + modes.length)])
    assert bm.run_segment(seg["rx"], ctx.modes, seg["pindex"], seg["phase"], False, False, None).events == 1 << bm.EV_BANK_INVALID
    assert window.start == ctx.modes.start


def test_all_zero_segment():
    ctx = context()
    tables = {"c": ctx.c_words, "d": ctx.d_words, "pilot": ctx.pilot_words}
    result = bm.run_segment(np.zeros((NFFT, 8, 2), dtype=np.int64), ctx.modes, 0, 3, False, True, tables)
    assert result.stage2 and not result.z.any()
    assert result.events == 1 << bm.EV_EST_ZERO


def test_fixed_snr_within_tenth_of_a_db_of_float():
    for snr in (12, 22):
        ctx = context(snr=snr)
        tables = {"c": ctx.c_words, "d": ctx.d_words, "pilot": ctx.pilot_words}
        window = slice(ctx.modes.start, ctx.modes.start + ctx.modes.length)
        fixed, floating, sent, masks = [], [], [], []
        for seg in ctx.tile(ctx.modes, 4):
            result = bm.run_segment(seg["rx"], ctx.modes, seg["pindex"], seg["phase"], False, True, tables)
            fixed.append(result.z[..., 0] + 1j * result.z[..., 1])
            floating.append(fm.run_segment(seg["rx"], ctx.modes, seg["pindex"], seg["phase"], False, True, tables))
            sent.append(4 * seg["tx"][window])
            masks.append(np.repeat(~result.flags[:, None], 8, axis=1))
        fixed_db = fm.snr_db(np.concatenate(fixed), np.concatenate(sent), np.concatenate(masks))
        float_db = fm.snr_db(np.concatenate(floating), np.concatenate(sent), np.concatenate(masks))
        assert fixed_db > float_db - 0.1, (snr, fixed_db, float_db)
        # the recovery must actually work: near the input SNR, far above the uncorrected one
        assert float_db > snr - 1.5, (snr, float_db)


def test_stage1_reduces_phase_error():
    ctx = context(snr=22)
    quiet = replace(ctx.channel, laser=False, ici_common=0.0, ici_own=0.0)
    modes = replace(ctx.modes, s2=0, start=252, length=1544)
    tables = {"c": ctx.c_words, "d": ctx.d_words, "pilot": ctx.pilot_words}
    window = slice(modes.start, modes.start + modes.length)
    seg = ctx.tile(modes, 1, channel=quiet)[0]
    mask = np.ones((modes.length, 8), dtype=bool)
    on = bm.run_segment(seg["rx"], modes, seg["pindex"], seg["phase"], False, True, tables)
    off = bm.run_segment(seg["rx"], replace(modes, s1=0), seg["pindex"], seg["phase"], False, True, tables)
    sent = 4 * seg["tx"][window]
    gain_db = fm.snr_db(on.z[..., 0] + 1j * on.z[..., 1], sent, mask) - fm.snr_db(off.z[..., 0] + 1j * off.z[..., 1], sent, mask)
    assert gain_db > 1.0, gain_db


# CASE DIRECTORIES


def test_hex_round_trip():
    rng = np.random.default_rng(7)
    x = rng.integers(-512, 512, (50, 8, 2))
    z = rng.integers(-2048, 2048, (50, 8, 2))
    flags = rng.random(50) < 0.3
    with tempfile.TemporaryDirectory() as tmp:
        with open(os.path.join(tmp, "in.hex"), "w") as handle:
            handle.write("\n".join(bm.pack_input(x)) + "\n")
        with open(os.path.join(tmp, "out.hex"), "w") as handle:
            handle.write("\n".join(bm.pack_output(z, flags)) + "\n")
        assert np.array_equal(bm.read_input_hex(os.path.join(tmp, "in.hex")), x)
        back, back_flags = bm.read_output_hex(os.path.join(tmp, "out.hex"))
        assert np.array_equal(back, z) and np.array_equal(back_flags[:, 0], flags)
    line = bm.pack_input(np.array([[[1, -1]] + [[0, 0]] * 7]))[0]
    assert len(line) == 40 and int(line, 16) == (0x3FF << 10) | 1
    line = bm.pack_output(np.array([[[0, 0]] * 7 + [[-1, 2]]]), np.array([True]))[0]
    assert len(line) == 50 and int(line, 16) == (0xFF << 192) | (2 << 180) | (0xFFF << 168)


def run_gen(tmp, scenario, segments=4):
    out = os.path.join(tmp, scenario)
    env = dict(os.environ, HOME=tmp)
    command = [sys.executable, os.path.join(HERE, "gen.py"), "--seed", "11", "--segments", str(segments), "--scenario", scenario, "--out", out]
    subprocess.run(command, check=True, env=env, cwd=os.path.dirname(HERE), stdout=subprocess.DEVNULL)
    return out


def read_scenario(case_dir):
    with open(os.path.join(case_dir, "scenario.txt")) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def test_case_directory_contract():
    with tempfile.TemporaryDirectory() as tmp:
        out = run_gen(tmp, "short_orphan")
        for name in ("input.hex", "scenario.txt", "windows.txt", "expected.hex", "expected_y.hex", "capture_int.hex", "capture_est.hex", "meta.txt"):
            assert os.path.exists(os.path.join(out, name)), name
        commands = read_scenario(out)
        sends = [c for c in commands if c[0] == "send"]
        with open(os.path.join(out, "input.hex")) as handle:
            lines = handle.read().split()
        assert sum(int(c[4]) for c in sends) == len(lines)
        assert all(len(line) == 40 for line in lines)
        with open(os.path.join(out, "windows.txt")) as handle:
            windows = [line.split() for line in handle if line.strip()]
        assert [w[0] for w in windows] == [c[1] for c in sends]
        with open(os.path.join(out, "expected.hex")) as handle:
            expected = handle.read().split()
        assert sum(int(w[1]) for w in windows) == len(expected)
        assert all(len(line) == 50 for line in expected)
        assert all(int(c[4]) % 4 == 0 for c in sends)
        events = [int(c[1], 16) for c in commands if c[0] == "check_events"]
        assert events[-1] == gen.EV_FRAME_SHORT | gen.EV_FRAME_ORPHAN
        meta = dict(line.split()[:2] for line in open(os.path.join(out, "meta.txt")))
        for key in ("seed", "scenario", "snr_db", "subcarriers", "pilot_period", "nd", "segments", "float_snr_db", "fixed_snr_db"):
            assert key in meta
        # the model run on its own reproduces the expected files
        for name in ("expected.hex", "expected_y.hex"):
            os.rename(os.path.join(out, name), os.path.join(out, name + ".gen"))
        subprocess.run([sys.executable, os.path.join(HERE, "bcpr_model.py"), "--case", out], check=True, stdout=subprocess.DEVNULL)
        for name in ("expected.hex", "expected_y.hex"):
            assert open(os.path.join(out, name)).read() == open(os.path.join(out, name + ".gen")).read()
        # the SNR check passes on the expected output and fails on a corrupted one
        os.link(os.path.join(out, "expected.hex"), os.path.join(out, "received.hex"))
        assert subprocess.run([sys.executable, os.path.join(HERE, "snr.py"), "--case", out], stdout=subprocess.DEVNULL).returncode == 0
        samples, flags = bm.read_output_hex(os.path.join(out, "expected.hex"))
        noisy = samples + np.random.default_rng(8).integers(-60, 61, samples.shape)
        with open(os.path.join(out, "noisy.hex"), "w") as handle:
            handle.write("\n".join(bm.pack_output(noisy, flags[:, 0])) + "\n")
        result = subprocess.run([sys.executable, os.path.join(HERE, "snr.py"), "--case", out, "--received", "noisy.hex"], stdout=subprocess.DEVNULL)
        assert result.returncode != 0


def test_scenario_events_and_capture():
    with tempfile.TemporaryDirectory() as tmp:
        expectations = {
            "all_zero": gen.EV_EST_ZERO,
            "bank_invalid": gen.EV_BANK_INVALID,
            "capture": gen.EV_FRAME_SHORT | gen.EV_CAPTURE_DONE,
            "int_sat": gen.EV_INT_SAT,
        }
        for scenario, event in expectations.items():
            out = run_gen(tmp, scenario)
            masks = [int(c[1], 16) for c in read_scenario(out) if c[0] == "check_events"]
            assert event in masks, (scenario, masks)
        with open(os.path.join(out.replace("int_sat", "capture"), "capture_int.hex")) as handle:
            words = handle.read().split()
        assert len(words) == 4096 and "xxxxxxxx" not in words
        with open(os.path.join(out.replace("int_sat", "capture"), "capture_est.hex")) as handle:
            words = handle.read().split()
        # the two filling captures leave no estimate word unknown
        assert len(words) == 1024 and "xxxxxxxx" not in words
        estimates = [to_signed(int(w, 16) & 0xFFFF, 16) for w in words if w != "xxxxxxxx"]
        assert max(abs(v) for v in estimates) < 4096


def test_every_scenario_generates():
    ctx = context()
    with tempfile.TemporaryDirectory() as tmp:
        for scenario in gen.SCENARIOS:
            args = gen.parse_args(["--scenario", scenario, "--segments", "3", "--out", os.path.join(tmp, scenario)])
            out, meta = gen.generate(args, ctx)
            assert os.path.getsize(os.path.join(out, "expected.hex")) > 0, scenario
            # scenarios whose segments no stage processes measure no SNR
            if scenario in ("pstrb", "capture_cut"):
                assert meta["float_snr_db"] == "inf", (scenario, meta)
            else:
                assert float(meta["fixed_snr_db"]) > float(meta["float_snr_db"]) - 0.1, (scenario, meta)


def main():
    tests = [(name, item) for name, item in sorted(globals().items()) if name.startswith("test_") and callable(item)]
    selected = [t for t in tests if len(sys.argv) < 2 or any(arg in t[0] for arg in sys.argv[1:])]
    failed = 0
    for name, test in selected:
        try:
            test()
            print("PASS %s" % name)
        except Exception:  # noqa: BLE001
            failed += 1
            print("FAIL %s" % name)
            traceback.print_exc()
    print("%d passed, %d failed" % (len(selected) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
