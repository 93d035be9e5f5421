import math

import numpy as np

POINTS = 2048
STAGES = 11
FFT_W = 18
IFFT_W = 24
INT_MAX = 32767


def round_nearest(value):
    low = math.floor(value)
    return low + 1 if value - low > 0.5 else low


def twiddle(q):
    angle = 2.0 * math.pi * q / POINTS
    return round_nearest(16384 * math.cos(angle)), round_nearest(-16384 * math.sin(angle))


TWIDDLE = [twiddle(q) for q in range(POINTS)]


def rne(value, shift):
    """value / 2**shift rounded to nearest, ties to even (exact integers)."""
    if shift == 0:
        return value
    floor = value >> shift
    rest = value - (floor << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and floor & 1):
        floor += 1
    return floor


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def bitrev(value, bits=STAGES):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def fft_forward(points):
    """Radix-2 DIF, natural order in, bit-reversed order out, 18-bit."""
    x = [(int(r), int(i)) for r, i in points]
    for stage in range(STAGES):
        half = 1024 >> stage
        for base in range(0, POINTS, 2 * half):
            for i in range(half):
                ar, ai = x[base + i]
                cr, ci = x[base + i + half]
                wr, wi = TWIDDLE[i << stage]
                x[base + i] = (sat(rne(ar + cr, 1), FFT_W), sat(rne(ai + ci, 1), FFT_W))
                dr, di = ar - cr, ai - ci
                x[base + i + half] = (sat(rne(dr * wr - di * wi, 15), FFT_W),
                                      sat(rne(dr * wi + di * wr, 15), FFT_W))
    return x


def fft_inverse(points):
    """Radix-2 DIT inverse, bit-reversed order in, natural order out, 24-bit."""
    a = [(int(r), int(i)) for r, i in points]
    for stage in range(STAGES):
        half = 1 << stage
        for base in range(0, POINTS, 2 * half):
            for i in range(half):
                wr, wi = TWIDDLE[i * (1024 // half)]
                er, ei = wr, -wi
                cr, ci = a[base + i + half]
                tr, ti = cr * er - ci * ei, cr * ei + ci * er
                ar, ai = a[base + i]
                a[base + i] = (sat(rne((ar << 14) + tr, 15), IFFT_W),
                               sat(rne((ai << 14) + ti, 15), IFFT_W))
                a[base + i + half] = (sat(rne((ar << 14) - tr, 15), IFFT_W),
                                      sat(rne((ai << 14) - ti, 15), IFFT_W))
    return a


def intensity(xr, xi, yr, yi):
    total = xr * xr + xi * xi + yr * yr + yi * yi
    return min(total >> 4, INT_MAX), (total >> 4) > INT_MAX


def snr_db(reference, measured):
    reference = np.asarray(reference, dtype=complex)
    error = np.asarray(measured, dtype=complex) - reference
    return 10.0 * math.log10(np.sum(np.abs(reference) ** 2) / max(np.sum(np.abs(error) ** 2), 1e-30))
