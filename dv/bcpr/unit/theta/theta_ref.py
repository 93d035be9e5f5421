"""Bit-exact model of the inverse FFTs, theta, the sine table and the stage-1 rotation."""

import math

import numpy as np

NFFT = 2048
LOG2_NFFT = 11
IFFT_W = 24
OUT_W = 12
THETA_MOD = 4096
ONE = 16384


def rne(value, shift):
    """value / 2^shift rounded to nearest, ties to even; works on ints and int64 arrays."""
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    up = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + up


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.clip(value, low, high)
    return min(max(value, low), high)


def bitrev(value, bits=LOG2_NFFT):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def round_half_up(value):
    return int(math.floor(value + 0.5))


def conj_twiddle(q):
    """E(q) = (W_r(q), -W_i(q)) of the 16-bit twiddle W(q)."""
    angle = 2 * math.pi * q / NFFT
    return round_half_up(ONE * math.cos(angle)), round_half_up(ONE * math.sin(angle))


K = 11585  # quantized 1/sqrt(2)
J = (0, ONE)
EIGHTH = [(ONE, 0), (K, K), J, (-K, K)]  # conjugate eighth-turns by m = 2 m2 + m3


def bit(value, position):
    return (value >> position) & 1


def butterfly_factor(stage, p2):
    """Factor w of the second operand at position p2."""
    if stage < 2:
        return J if stage == 1 and bit(p2, 0) else (ONE, 0)
    group = 2 + 3 * ((stage - 2) // 3)
    m3 = bit(p2, group)
    m2 = bit(p2, group + 1)
    if stage == group + 1:
        return J if m3 else (ONE, 0)
    if stage == group + 2:
        return EIGHTH[2 * m2 + m3]
    return (ONE, 0)


def group_twiddle(group, p):
    """E(q) applied to position p before the first stage of a group, q = 0 giving None."""
    n4 = p % (1 << group)
    m1 = bit(p, group + 2)
    m2 = bit(p, group + 1)
    m3 = bit(p, group)
    q = n4 * (m1 + 2 * m2 + 4 * m3) * (NFFT >> (group + 3))
    return conj_twiddle(q) if q else None


def ifft(spectrum_real, spectrum_imag):
    """Radix-2^3 DIT inverse FFT, 24-bit, input Y in natural order, output a[n] in natural order."""
    order = np.array([bitrev(p) for p in range(NFFT)])
    a_real = np.array(spectrum_real, dtype=np.int64)[order]
    a_imag = np.array(spectrum_imag, dtype=np.int64)[order]
    for stage in range(LOG2_NFFT):
        if stage in (2, 5, 8):
            factors = [group_twiddle(stage, p) for p in range(NFFT)]
            turned = np.array([f is not None for f in factors])
            e = np.array([f if f is not None else (ONE, 0) for f in factors], dtype=np.int64)
            product_real = a_real * e[:, 0] - a_imag * e[:, 1]
            product_imag = a_real * e[:, 1] + a_imag * e[:, 0]
            a_real = np.where(turned, sat(rne(product_real, 14), IFFT_W), a_real)
            a_imag = np.where(turned, sat(rne(product_imag, 14), IFFT_W), a_imag)
        half = 1 << stage
        blocks = np.arange(0, NFFT, 2 * half)
        top = (blocks[:, None] + np.arange(half)[None, :]).ravel()
        bottom = top + half
        w = np.array([butterfly_factor(stage, int(p2)) for p2 in bottom], dtype=np.int64)
        t_real = a_real[bottom] * w[:, 0] - a_imag[bottom] * w[:, 1]
        t_imag = a_real[bottom] * w[:, 1] + a_imag[bottom] * w[:, 0]
        old_real = a_real[top] << 14
        old_imag = a_imag[top] << 14
        a_real[top] = sat(rne(old_real + t_real, 15), IFFT_W)
        a_imag[top] = sat(rne(old_imag + t_imag, 15), IFFT_W)
        a_real[bottom] = sat(rne(old_real - t_real, 15), IFFT_W)
        a_imag[bottom] = sat(rne(old_imag - t_imag, 15), IFFT_W)
    return a_real, a_imag


def theta_of(value):
    return rne(value, 1) % THETA_MOD


def sine_table():
    return [round_half_up(ONE * math.sin(math.pi * j / 512)) for j in range(257)]


SINE = sine_table()


def interpolate(a):
    """f(a) for a = 0 to 1,024."""
    index = a // 4
    fraction = a % 4
    if fraction == 0:
        return SINE[index]
    return SINE[index] + rne((SINE[index + 1] - SINE[index]) * fraction, 2)


def cos_sin(theta):
    quadrant = theta // 1024
    phase = theta % 1024
    low = interpolate(phase)
    high = interpolate(1024 - phase)
    return [(high, low), (-low, high), (-high, -low), (low, -high)][quadrant]


def rotate(x_real, x_imag, cos, sin):
    y_real = sat(rne(x_real * cos + x_imag * sin, 12), OUT_W)
    y_imag = sat(rne(x_imag * cos - x_real * sin, 12), OUT_W)
    return y_real, y_imag
