"""Float64 model of the same two-stage phase recovery, used to bound the fixed-point error."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from bcpr_model import (  # noqa: E402
    COMPONENTS,
    NFFT,
    SUBCARRIERS,
    active_mask,
    decode_c,
    decode_d,
    first_last,
    legality,
    nearest_pilot,
    pilot_position,
)

THETA_UNITS = 4096


def c_spectrum(c_words):
    """Full 2,048-bin complex C[k][s][t] from the table words."""
    low, high = decode_c(c_words)
    spectrum = np.zeros((NFFT, SUBCARRIERS, SUBCARRIERS), dtype=complex)
    spectrum[1:1024] = (low[1:] + 1j * high[1:]) / 128.0
    spectrum[1025:] = np.conj(spectrum[1:1024][::-1])
    spectrum[0] = low[0] / 128.0
    spectrum[1024] = high[0] / 128.0
    return spectrum


def d_taps(d_words):
    return decode_d(d_words) / 16384.0


def stage1_angle(x, spectrum):
    """x complex (2048, 8) in input units; returns theta in radians (2048, 4)."""
    power = np.abs(x) ** 2
    intensity = (power[:, 0::2] + power[:, 1::2]) / 16.0
    spectra = np.fft.fft(intensity, axis=0)
    mixed = np.einsum("kst,kt->ks", spectrum, spectra)
    units = np.real(np.fft.ifft(mixed, axis=0)) / 2048.0
    return units * 2.0 * np.pi / THETA_UNITS


def pilot_symbols(entries):
    entries = np.asarray(entries, dtype=np.int64)
    comp = np.arange(COMPONENTS)
    q_real = 1 - 2 * ((entries[:, None] >> (2 * comp)) & 1)
    q_imag = 1 - 2 * ((entries[:, None] >> (2 * comp + 1)) & 1)
    return q_real + 1j * q_imag


def stage2_units(y_span, m, e, modes, phase, pindex, pilot_words, taps):
    """Unit vectors of the window symbols from the pilots between m and e."""
    period = modes.period
    half_span = (modes.nd - 1) // 2
    first_n = max(0, -((phase - m) // period))
    last_n = (e - phase) // period
    pilots = np.arange(first_n, last_n + 1)
    entries = np.asarray(pilot_words, dtype=np.int64)[(pindex + pilots) % 256] & 0xFFFF
    v = y_span[phase + pilots * period - m] * np.conj(pilot_symbols(entries))
    v_by_pilot = np.zeros((last_n + 1, COMPONENTS), dtype=complex)
    v_by_pilot[pilots] = v
    window = np.arange(modes.start, modes.start + modes.length)
    centre = nearest_pilot(window, phase, period)
    rows = window - pilot_position(centre, phase, period) + period // 2
    vhat = np.zeros((len(window), COMPONENTS), dtype=complex)
    for lag in range(-half_span, half_span + 1):
        vhat += np.einsum("kcd,kd->kc", taps[rows, :, :, lag + 2], v_by_pilot[centre + lag])
    magnitude = np.abs(vhat)
    unit = np.where(magnitude > 0, vhat / np.where(magnitude > 0, magnitude, 1.0), 1.0)
    return unit


def run_segment(samples, modes, pindex, phase, aborted, bank_valid, tables, lanes=4):
    """Same arguments as the bit-accurate model; returns z (W, 8) complex in output units."""
    x = samples[..., 0] + 1j * samples[..., 1]
    x = x.astype(complex)
    x[:, ~active_mask(modes.nsub)] = 0
    legal = legality(modes, phase)
    runnable = legal and not aborted and bank_valid
    stage1 = bool(modes.s1 and runnable)
    stage2 = bool(modes.s2 and runnable)
    m, e = first_last(modes, phase, stage2, lanes)
    if stage1:
        angle = stage1_angle(x, c_spectrum(tables["c"]))
        y = 4.0 * x * np.exp(-1j * np.repeat(angle, 2, axis=1))
    else:
        y = 4.0 * x
    window = slice(modes.start, modes.start + modes.length)
    if stage2:
        unit = stage2_units(y[m : e + 1], m, e, modes, phase, pindex, tables["pilot"], d_taps(tables["d"]))
        return y[window] * np.conj(unit)
    return y[window]


def snr_db(received, transmitted, mask):
    """Output SNR over the masked samples, complex arrays in output units."""
    signal = np.sum(np.abs(transmitted[mask]) ** 2)
    noise = np.sum(np.abs(received[mask] - transmitted[mask]) ** 2)
    if noise == 0:
        return float("inf")
    return float(10.0 * np.log10(signal / noise))

