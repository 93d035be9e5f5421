"""Bit-accurate model of the carrier phase recovery slice, one segment per call."""

import argparse
import json
import os
import sys
from dataclasses import dataclass

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fft_model  # noqa: E402
from fixed import (  # noqa: E402
    BITREV,
    HALF,
    LOG2_NFFT,
    NFFT,
    UNIT,
    conj_twiddle,
    rne,
    sat,
    to_signed,
    to_unsigned,
)

FFT_W = 18
IFFT_W = 24
OUT_W = 12
THETA_MOD = 4096
INT_MAX = 32767
VHAT_MAX = 32767
VALID_FIRST = 250
VALID_LAST = 1797
COMPONENTS = 8
SUBCARRIERS = 4

EV_FRAME_SHORT = 0
EV_FRAME_ORPHAN = 1
EV_WINDOW_ILLEGAL = 2
EV_INT_SAT = 3
EST_W = 13
EV_EST_ZERO = 4
EV_CAPTURE_DONE = 5
EV_BANK_INVALID = 6

SINE = np.round(UNIT * np.sin(np.pi * np.arange(257) / 512)).astype(np.int64)


@dataclass
class Modes:
    s1: int = 1
    s2: int = 1
    nsub: int = 3  # active subcarriers - 1
    p32: int = 1
    nd5: int = 1
    start: int = 304
    length: int = 1440

    @property
    def period(self):
        return 32 if self.p32 else 16

    @property
    def nd(self):
        return 5 if self.nd5 else 3

    def ctrl_word(self):
        return self.s1 | self.s2 << 1 | self.nsub << 2 | self.p32 << 4 | self.nd5 << 5

    def window_word(self):
        return self.start | self.length << 16

    @classmethod
    def from_words(cls, ctrl, window):
        return cls(
            s1=ctrl & 1,
            s2=ctrl >> 1 & 1,
            nsub=ctrl >> 2 & 3,
            p32=ctrl >> 4 & 1,
            nd5=ctrl >> 5 & 1,
            start=window & 0x7FF,
            length=window >> 16 & 0x7FF,
        )


# TABLE WORDS


def decode_c(words):
    """C words (16,384) to rows 1..1023 complex taps and the real rows of bins 0 and 1,024."""
    words = np.asarray(words, dtype=np.int64).reshape(1024, 4, 4)
    low = to_signed(words, 16)
    high = to_signed(words >> 16, 16)
    return low, high


def decode_d(words):
    """D words (16,384) to taps [r][c][c'][slot] for slots 0..4."""
    words = np.asarray(words, dtype=np.int64).reshape(32, 8, 8, 8)
    return to_signed(words[..., :5], 16)


def pilot_symbol(entry_word, component):
    bit_i = (int(entry_word) >> (2 * component)) & 1
    bit_q = (int(entry_word) >> (2 * component + 1)) & 1
    return 1 - 2 * bit_i, 1 - 2 * bit_q


# PILOT GRID AND LEGALITY


def nearest_pilot(k, phase, period):
    return (np.asarray(k) - phase + period // 2) // period


def pilot_position(n, phase, period):
    return phase + np.asarray(n) * period


def legality(modes, phase):
    period = modes.period
    half_span = (modes.nd - 1) // 2
    last = modes.start + modes.length - 1
    if modes.s2:
        if phase >= period:
            return False
        first_pilot = pilot_position(nearest_pilot(modes.start, phase, period) - half_span, phase, period)
        last_pilot = pilot_position(nearest_pilot(last, phase, period) + half_span, phase, period)
        return bool(first_pilot >= VALID_FIRST and last_pilot <= VALID_LAST)
    if modes.s1:
        return modes.start >= VALID_FIRST and last <= VALID_LAST
    return True


def first_last(modes, phase, stage2_runs, lanes):
    """First and last sample m and e that stage 1 delivers."""
    period = modes.period
    half_span = (modes.nd - 1) // 2
    last = modes.start + modes.length - 1
    if stage2_runs:
        first_pilot = int(pilot_position(nearest_pilot(modes.start, phase, period) - half_span, phase, period))
        m = lanes * (first_pilot // lanes)
        e = int(pilot_position(nearest_pilot(last, phase, period) + half_span, phase, period))
        return m, e
    return lanes * (modes.start // lanes), last


def pilot_flags(count_from, count, phase, period):
    k = np.arange(count_from, count_from + count)
    return (k >= phase) & ((k - phase) % period == 0)


# INTENSITY


def intensity(samples):
    """samples int (2048, 8, 2); returns I16 (2048, 4) and the saturation flag."""
    squares = samples.astype(np.int64) ** 2
    total = squares.reshape(NFFT, SUBCARRIERS, 4).sum(axis=2)
    i16 = np.minimum(total >> 4, INT_MAX)
    # S / 16 exceeds 32,767 as an exact value, so S > 16 x 32,767
    saturated = bool((total > 16 * INT_MAX).any())
    return i16, saturated


# FORWARD FFT


def fft_fwd_fixed(real, imag, stages=LOG2_NFFT):
    """Forward core at FFT_W; returns the raw order (element p holds bin bitrev(p))."""
    return fft_model.forward(real, imag, FFT_W, stages)


def natural_order(real, imag):
    """Raw FFT output to natural bin order."""
    return real[BITREV], imag[BITREV]


# UNPACKING


def unpack(z0, z1):
    """Natural-order spectra Z0, Z1 (real, imag) to F[t] (real, imag) for bins 0..1,024."""
    f_real = np.zeros((4, HALF + 1), dtype=np.int64)
    f_imag = np.zeros((4, HALF + 1), dtype=np.int64)
    k = np.arange(1, HALF)
    for pair, (zr, zi) in enumerate((z0, z1)):
        f_real[2 * pair, k] = rne(zr[k] + zr[NFFT - k], 1)
        f_imag[2 * pair, k] = rne(zi[k] - zi[NFFT - k], 1)
        f_real[2 * pair + 1, k] = rne(zi[k] + zi[NFFT - k], 1)
        f_imag[2 * pair + 1, k] = rne(zr[NFFT - k] - zr[k], 1)
        for edge in (0, HALF):
            f_real[2 * pair, edge] = zr[edge]
            f_real[2 * pair + 1, edge] = zi[edge]
    return f_real, f_imag


# MIMO PRODUCT AND SHIFT


def mimo(f_real, f_imag, c_low, c_high, m):
    """T'_s for bins 0..1,024; C rows decoded by decode_c."""
    t_real = np.zeros((4, HALF + 1), dtype=np.int64)
    t_imag = np.zeros((4, HALF + 1), dtype=np.int64)
    k = np.arange(1, HALF)
    coef_r = c_low[1:]  # [k][s][t]
    coef_i = c_high[1:]
    fr = f_real[:, k].T  # [k][t]
    fi = f_imag[:, k].T
    acc_r = np.einsum("kst,kt->ks", coef_r, fr) - np.einsum("kst,kt->ks", coef_i, fi)
    acc_i = np.einsum("kst,kt->ks", coef_r, fi) + np.einsum("kst,kt->ks", coef_i, fr)
    tr = sat(rne(acc_r, 7), IFFT_W)
    ti = sat(rne(acc_i, 7), IFFT_W)
    e_real, e_imag = conj_twiddle((k * m) % NFFT)
    e_real = e_real[:, None]
    e_imag = e_imag[:, None]
    t_real[:, k] = sat(rne(tr * e_real - ti * e_imag, 14), IFFT_W).T
    t_imag[:, k] = sat(rne(tr * e_imag + ti * e_real, 14), IFFT_W).T
    t_real[:, 0] = sat(rne(c_low[0] @ f_real[:, 0], 7), IFFT_W)
    nyquist = sat(rne(c_high[0] @ f_real[:, HALF], 7), IFFT_W)
    t_real[:, HALF] = nyquist if m % 2 == 0 else sat(-nyquist, IFFT_W)
    return t_real, t_imag


def repack(t_real, t_imag):
    """Two 2,048-point IFFT inputs (real, imag) in natural order."""
    spectra = []
    k = np.arange(1, HALF)
    for pair in range(2):
        ar, ai = t_real[2 * pair], t_imag[2 * pair]
        br, bi = t_real[2 * pair + 1], t_imag[2 * pair + 1]
        yr = np.zeros(NFFT, dtype=np.int64)
        yi = np.zeros(NFFT, dtype=np.int64)
        yr[k] = sat(ar[k] - bi[k], IFFT_W)
        yi[k] = sat(ai[k] + br[k], IFFT_W)
        yr[NFFT - k] = sat(ar[k] + bi[k], IFFT_W)
        yi[NFFT - k] = sat(br[k] - ai[k], IFFT_W)
        yr[0], yi[0] = ar[0], br[0]
        yr[HALF], yi[HALF] = ar[HALF], br[HALF]
        spectra.append((yr, yi))
    return spectra


# INVERSE FFT


def ifft_fixed(real, imag):
    """Inverse core at IFFT_W on a natural-order Y; returns a[n] in natural order."""
    return fft_model.inverse(np.asarray(real)[BITREV], np.asarray(imag)[BITREV], IFFT_W)


# THETA


def theta(a0, a1):
    """IFFT outputs of Y0 and Y1 to angles [n][q], unsigned 12 bits."""
    stacked = np.stack([a0[0], a0[1], a1[0], a1[1]], axis=1)
    return rne(stacked, 1) % THETA_MOD


def stage1_theta(i16, c_low, c_high, m):
    u0 = fft_fwd_fixed(2 * i16[:, 0], 2 * i16[:, 1])
    u1 = fft_fwd_fixed(2 * i16[:, 2], 2 * i16[:, 3])
    z0 = natural_order(*u0)
    z1 = natural_order(*u1)
    f_real, f_imag = unpack(z0, z1)
    t_real, t_imag = mimo(f_real, f_imag, c_low, c_high, m)
    y0, y1 = repack(t_real, t_imag)
    return theta(ifft_fixed(*y0), ifft_fixed(*y1))


# SINE TABLE AND ROTATION


def quarter(a):
    a = np.asarray(a, dtype=np.int64)
    base = a >> 2
    frac = a & 3
    upper = SINE[np.minimum(base + 1, 256)]
    return SINE[base] + np.where(frac == 0, 0, rne((upper - SINE[base]) * frac, 2))


def sincos(angle):
    angle = np.asarray(angle, dtype=np.int64)
    quadrant = angle >> 10
    phase = angle & 1023
    f_phase = quarter(phase)
    f_comp = quarter(1024 - phase)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [f_comp, -f_phase, -f_comp], f_phase)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [f_phase, f_comp, -f_phase], -f_comp)
    return cos, sin


def rotate(x, angle):
    """x int (..., 8, 2), angle [..., 4]; y = x exp(-j theta), 12-bit."""
    cos, sin = sincos(angle)
    cos = np.repeat(cos, 2, axis=-1)
    sin = np.repeat(sin, 2, axis=-1)
    xr = x[..., 0].astype(np.int64)
    xi = x[..., 1].astype(np.int64)
    yr = sat(rne(xr * cos + xi * sin, 12), OUT_W)
    yi = sat(rne(xi * cos - xr * sin, 12), OUT_W)
    return np.stack([yr, yi], axis=-1)


# PILOT ESTIMATES


def pilot_estimates(y_pilots, entries):
    """y at the pilots (npilot, 8, 2) and their table words; returns v (npilot, 8, 2)."""
    entries = np.asarray(entries, dtype=np.int64)
    comp = np.arange(COMPONENTS)
    q_real = 1 - 2 * ((entries[:, None] >> (2 * comp)) & 1)
    q_imag = 1 - 2 * ((entries[:, None] >> (2 * comp + 1)) & 1)
    yr = y_pilots[..., 0].astype(np.int64)
    yi = y_pilots[..., 1].astype(np.int64)
    return np.stack([sat(yr * q_real + yi * q_imag, EST_W), sat(yi * q_real - yr * q_imag, EST_W)], axis=-1)


# WIENER ESTIMATE


def wiener(v_by_pilot, centre, rows, taps, nd):
    """v by pilot number (array, 8, 2), each symbol's pilot n(k) and row r; returns v^ (K, 8, 2)."""
    half_span = (nd - 1) // 2
    acc = np.zeros((len(centre), COMPONENTS, 2), dtype=np.int64)
    for lag in range(-half_span, half_span + 1):
        tap = taps[rows, :, :, lag + 2]  # [K][c][c']
        est = v_by_pilot[centre + lag]  # [K][c'][2]
        acc += np.einsum("kcd,kdi->kci", tap, est)
    return np.clip(rne(acc, 14), -VHAT_MAX, VHAT_MAX)


# NORMALIZATION


def bipartite_tables():
    """RSA[o][t0][t1] and RSB[o][t0][t2], rounded half up from float64."""
    octave = np.arange(2)[:, None, None]
    t0 = np.arange(32)[None, :, None]
    t1 = np.arange(32)[None, None, :]
    t2 = np.arange(16)[None, None, :]
    x_a = 2.0**octave * (1 + (512 * t0 + 16 * t1 + 8) / 2.0**14)
    x_b = 2.0**octave * (1 + (512 * t0 + 256) / 2.0**14)
    rsa = np.floor(2.0**17 / np.sqrt(x_a) + 0.5).astype(np.int64)
    rsb = np.floor(-(2.0**16) * x_b**-1.5 * 2.0**octave * (t2 - 7.5) / 2.0**14 + 0.5).astype(np.int64)
    return rsa, rsb


RSA, RSB = bipartite_tables()


def reciprocal_root(reduced):
    """y1, about 2^31 / sqrt(R'), for R' in 2^28 to 2^30 - 1."""
    octave = int(reduced >= 1 << 29)
    t = (reduced >> (14 + octave)) - 16384
    return int(RSA[octave, t >> 9, (t >> 4) & 31] + RSB[octave, t >> 9, t & 15])


def normalize_one(a0, b0):
    if a0 == 0 and b0 == 0:
        return UNIT, 0
    if b0 == 0:
        return (UNIT, 0) if a0 > 0 else (-UNIT, 0)
    if a0 == 0:
        return (0, UNIT) if b0 > 0 else (0, -UNIT)
    peak = max(abs(a0), abs(b0))
    gain = 0
    while gain < 14 and peak << (gain + 1) < 1 << 15:
        gain += 1
    a = a0 << gain
    b = b0 << gain
    energy = a * a + b * b
    if energy >= 1 << 30:
        reduced, extra = energy >> 2, 1
    else:
        reduced, extra = energy, 0
    y1 = reciprocal_root(reduced)
    u_r = max(-UNIT, min(UNIT, rne(a * y1, 17 + extra)))
    u_i = max(-UNIT, min(UNIT, rne(b * y1, 17 + extra)))
    return u_r, u_i


def normalize(vhat):
    """v^ (..., 2) to unit vectors (..., 2); vectorized over unique values."""
    flat = vhat.reshape(-1, 2)
    unique, inverse = np.unique(flat, axis=0, return_inverse=True)
    units = np.array([normalize_one(int(a), int(b)) for a, b in unique], dtype=np.int64)
    return units[inverse.reshape(-1)].reshape(vhat.shape)


def final_rotate(y, unit):
    yr = y[..., 0].astype(np.int64)
    yi = y[..., 1].astype(np.int64)
    ur = unit[..., 0]
    ui = unit[..., 1]
    zr = sat(rne(yr * ur + yi * ui, 14), OUT_W)
    zi = sat(rne(yi * ur - yr * ui, 14), OUT_W)
    return np.stack([zr, zi], axis=-1)


# SEGMENT


@dataclass
class SegmentResult:
    z: np.ndarray  # (W, 8, 2)
    y: np.ndarray  # (W, 8, 2)
    flags: np.ndarray  # (W,) bool
    events: int
    i16: np.ndarray  # (2048, 4)
    estimates: dict  # pilot n -> (8, 2), pilots from m to e
    m: int
    e: int
    legal: bool
    stage1: bool
    stage2: bool


def active_mask(nsub):
    return np.repeat(np.arange(SUBCARRIERS) <= nsub, 2)


def run_segment(samples, modes, pindex, phase, aborted, bank_valid, tables, lanes=4):
    """samples int (2048, 8, 2) as sent (zero past a cut); tables dict c, d, pilot word arrays."""
    x = np.asarray(samples, dtype=np.int64).copy()
    x[:, ~active_mask(modes.nsub), :] = 0
    legal = legality(modes, phase)
    runnable = legal and not aborted and bank_valid
    stage1 = bool(modes.s1 and runnable)
    stage2 = bool(modes.s2 and runnable)
    period = modes.period
    nd = modes.nd
    events = 0
    if not legal:
        events |= 1 << EV_WINDOW_ILLEGAL
    if not bank_valid:
        events |= 1 << EV_BANK_INVALID

    i16, saturated = intensity(x)
    if saturated:
        events |= 1 << EV_INT_SAT

    m, e = first_last(modes, phase, stage2, lanes)
    span = np.arange(m, e + 1)
    if stage1:
        c_low, c_high = decode_c(tables["c"])
        angles = stage1_theta(i16, c_low, c_high, m)[: len(span)]
    else:
        angles = np.zeros((len(span), SUBCARRIERS), dtype=np.int64)
    y_span = rotate(x[span], angles)

    first_n = max(0, -((phase - m) // period))
    pilots = [n for n in range(first_n, NFFT) if m <= phase + n * period <= e]
    estimates = {}
    v_by_pilot = None
    if pilots and tables is not None:
        pilot_words = np.asarray(tables["pilot"], dtype=np.int64) & 0xFFFF
        pos = np.array([phase + n * period for n in pilots])
        entries = pilot_words[(pindex + np.array(pilots)) % 256]
        v = pilot_estimates(y_span[pos - m], entries)
        estimates = {n: v[i] for i, n in enumerate(pilots)}
        v_by_pilot = np.zeros((pilots[-1] + 1, COMPONENTS, 2), dtype=np.int64)
        v_by_pilot[pilots] = v

    window = np.arange(modes.start, modes.start + modes.length)
    y_win = y_span[window - m]
    if stage2:
        centre = nearest_pilot(window, phase, period)
        rows = window - pilot_position(centre, phase, period) + period // 2
        vhat = wiener(v_by_pilot, centre, rows, decode_d(tables["d"]), nd)
        zero = (vhat[..., 0] == 0) & (vhat[..., 1] == 0)
        if (zero & active_mask(modes.nsub)[None, :]).any():
            events |= 1 << EV_EST_ZERO
        unit = normalize(vhat)
        z = final_rotate(y_win, unit)
    else:
        z = y_win.copy()
    flags = pilot_flags(modes.start, modes.length, phase, period)
    return SegmentResult(z, y_win, flags, events, i16, estimates, m, e, legal, stage1, stage2)


# CASE FILES


def pack_words(samples, width, flags=None):
    """Samples (N, 8, 2) to hex lines, sample c at [2 width c + 2 width - 1 : 2 width c], I low."""
    fields = to_unsigned(samples[..., 0], width) | to_unsigned(samples[..., 1], width) << width
    words = [0] * len(samples)
    for c in range(COMPONENTS - 1, -1, -1):
        column = fields[:, c].tolist()
        words = [(w << (2 * width)) | f for w, f in zip(words, column)]
    if flags is not None:
        top = 8 * 2 * width
        words = [w | (0xFF << top if f else 0) for w, f in zip(words, flags.tolist())]
    digits = (COMPONENTS * 2 * width + (8 if flags is not None else 0)) // 4
    form = "%0" + str(digits) + "x"
    return [form % w for w in words]


def pack_output(z, flags):
    return pack_words(np.asarray(z, dtype=np.int64), 12, np.asarray(flags, dtype=bool))


def pack_input(samples):
    return pack_words(np.asarray(samples, dtype=np.int64), 10)


def read_input_hex(path):
    with open(path) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    samples = np.zeros((len(words), COMPONENTS, 2), dtype=np.int64)
    for row, word in enumerate(words):
        for c in range(COMPONENTS):
            sample = word >> (20 * c)
            samples[row, c, 0] = sample & 0x3FF
            samples[row, c, 1] = (sample >> 10) & 0x3FF
    return to_signed(samples, 10)


def read_output_hex(path):
    with open(path) as handle:
        words = [int(line, 16) for line in handle if line.strip()]
    samples = np.zeros((len(words), COMPONENTS, 2), dtype=np.int64)
    flags = np.zeros((len(words), COMPONENTS), dtype=bool)
    for row, word in enumerate(words):
        for c in range(COMPONENTS):
            sample = word >> (24 * c)
            samples[row, c, 0] = sample & 0xFFF
            samples[row, c, 1] = (sample >> 12) & 0xFFF
            flags[row, c] = (word >> (192 + c)) & 1
    return to_signed(samples, 12), flags


def load_case(case_dir):
    with open(os.path.join(case_dir, "segments.json")) as handle:
        description = json.load(handle)
    stored = np.load(os.path.join(case_dir, "tables.npz"))
    table_sets = []
    for index in range(description["table_sets"]):
        table_sets.append(
            {
                "c": stored["c%d" % index],
                "d": stored["d%d" % index],
                "pilot": stored["pilot%d" % index],
            }
        )
    samples = read_input_hex(os.path.join(case_dir, "input.hex"))
    return description, table_sets, samples


def segment_samples(samples, offset, count):
    block = np.zeros((NFFT, COMPONENTS, 2), dtype=np.int64)
    block[:count] = samples[offset : offset + count]
    return block


def run_case(case_dir):
    """Runs every segment of a case; returns the description and the segment results."""
    description, table_sets, samples = load_case(case_dir)
    lanes = description["lanes"]
    results = []
    offset = 0
    for segment in description["segments"]:
        count = segment["nsym"]
        block = segment_samples(samples, offset, count)
        offset += count
        tables = table_sets[segment["tables"]] if segment["tables"] is not None else None
        result = run_segment(
            block,
            Modes(**segment["modes"]),
            segment["pindex"],
            segment["phase"],
            segment["aborted"],
            segment["bank_valid"],
            tables,
            lanes,
        )
        results.append(result)
    return description, results


def capture_words(description, results):
    """Capture memory contents after the case, None where unknown."""
    int_words = [None] * 4096
    est_words = [None] * 1024
    for segment, result in zip(description["segments"], results):
        if not segment.get("captured"):
            continue
        i16 = result.i16
        for k in range(NFFT):
            for j in range(2):
                int_words[2 * k + j] = int(i16[k, 2 * j]) | int(i16[k, 2 * j + 1]) << 16
        for n, v in result.estimates.items():
            if n > 127:
                continue
            for c in range(COMPONENTS):
                est_words[8 * n + c] = int(to_unsigned(v[c, 0], 16)) | int(to_unsigned(v[c, 1], 16)) << 16
    return int_words, est_words


def write_expected(case_dir):
    description, results = run_case(case_dir)
    z_lines = []
    y_lines = []
    for result in results:
        z_lines += pack_output(result.z, result.flags)
        y_lines += pack_output(result.y, result.flags)
    with open(os.path.join(case_dir, "expected.hex"), "w") as handle:
        handle.write("\n".join(z_lines) + "\n")
    with open(os.path.join(case_dir, "expected_y.hex"), "w") as handle:
        handle.write("\n".join(y_lines) + "\n")
    int_words, est_words = capture_words(description, results)
    with open(os.path.join(case_dir, "capture_int.hex"), "w") as handle:
        handle.write("".join("xxxxxxxx\n" if w is None else "%08x\n" % w for w in int_words))
    with open(os.path.join(case_dir, "capture_est.hex"), "w") as handle:
        handle.write("".join("xxxxxxxx\n" if w is None else "%08x\n" % w for w in est_words))
    return description, results


def main():
    parser = argparse.ArgumentParser(description="Write the expected files of a case directory.")
    parser.add_argument("--case", required=True)
    args = parser.parse_args()
    _, results = write_expected(args.case)
    events = 0
    for result in results:
        events |= result.events
    print("segments %d, windows %d symbols, events 0x%02x" % (len(results), sum(len(r.z) for r in results), events))


if __name__ == "__main__":
    main()
