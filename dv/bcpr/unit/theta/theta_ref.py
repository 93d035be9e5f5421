"""Bit-exact model of the inverse FFTs, theta, the sine table and the stage-1 rotation."""

import importlib.util
import math
import os
import sys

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


def load_fft_model():
    """The model of the shared FFT cores, loaded by path from model/."""
    folder = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "..",
                                           "model"))
    if folder not in sys.path:
        sys.path.insert(0, folder)
    spec = importlib.util.spec_from_file_location("shared_fft_model", os.path.join(folder, "fft_model.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


FFT_MODEL = load_fft_model()


def ifft(spectrum_real, spectrum_imag):
    """The shared inverse core at 24 bits, input Y in natural order, output a[n] in natural order."""
    order = np.array([bitrev(p) for p in range(NFFT)])
    a_real = np.array(spectrum_real, dtype=np.int64)[order]
    a_imag = np.array(spectrum_imag, dtype=np.int64)[order]
    return FFT_MODEL.inverse(a_real, a_imag, IFFT_W)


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
