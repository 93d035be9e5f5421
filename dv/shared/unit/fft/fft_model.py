import importlib.util
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", "..", ".."))


def load_project_model():
    """The project's model of the cores, loaded by path because it shares this file's name."""
    folder = os.path.join(ROOT, "model")
    if folder not in sys.path:
        sys.path.insert(0, folder)
    spec = importlib.util.spec_from_file_location("project_fft_model", os.path.join(folder, "fft_model.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


fft_model = load_project_model()

POINTS = 2048
STAGES = 11
FFT_W = 18
IFFT_W = 24
INT_MAX = 32767
ONE = 16384


def round_nearest(value):
    low = math.floor(value)
    return low + 1 if value - low > 0.5 else low


def twiddle(q):
    angle = 2.0 * math.pi * q / POINTS
    return round_nearest(ONE * math.cos(angle)), round_nearest(-ONE * math.sin(angle))


TWIDDLE = [twiddle(q) for q in range(POINTS)]


def bitrev(value, bits=STAGES):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def intensity(xr, xi, yr, yi):
    total = xr * xr + xi * xi + yr * yr + yi * yi
    return min(total >> 4, INT_MAX), (total >> 4) > INT_MAX


def snr_db(reference, measured):
    reference = np.asarray(reference, dtype=complex)
    error = np.asarray(measured, dtype=complex) - reference
    return 10.0 * math.log10(np.sum(np.abs(reference) ** 2) / max(np.sum(np.abs(error) ** 2), 1e-30))


# BIT-EXACT RESULTS
# The cores are compared with the project's model of "Shared FFT cores",
# section "Arithmetic".

def fft_forward(points, width=FFT_W):
    """Natural order in, element p holds bin bitrev(p)."""
    block = np.asarray(points, dtype=np.int64).reshape(POINTS, 2)
    real, imag = fft_model.forward(block[:, 0], block[:, 1], width)
    return list(zip(real.tolist(), imag.tolist()))


def fft_inverse(points, width=IFFT_W):
    """Bit-reversed order in (element p holds bin bitrev(p)), natural order out."""
    block = np.asarray(points, dtype=np.int64).reshape(POINTS, 2)
    real, imag = fft_model.inverse(block[:, 0], block[:, 1], width)
    return list(zip(real.tolist(), imag.tolist()))


# NUMPY BOUNDS
# Forward: against DFT(u) / 2,048, per bin and as a complex magnitude. Each
# stage adds at most sqrt(2) / 2 from its rounding, and a factor adds its
# quantization error times the exact value, which never exceeds the largest
# input magnitude M because every exact stage is a half-sum or a rotation.
# Errors already present pass through a butterfly unchanged and through a
# factor scaled by its magnitude. The bound holds while nothing saturates,
# which M <= 0.99 x 2^(W-1) guarantees with the bound's margin. The factor
# errors are measured here from the table, not taken from the model.

K = 11585
C = 15137
S = 6270


def factor_error(factors):
    exact = [np.exp(-2j * np.pi * q / POINTS) for q, _ in factors]
    quantized = [complex(*w) / ONE for _, w in factors]
    error = max(abs(a - b) for a, b in zip(quantized, exact))
    gain = max(max(abs(w) for w in quantized), 1.0)
    return error, gain


def stage_errors():
    none = (0.0, 1.0)
    w8 = factor_error([(256, (K, -K)), (768, (-K, -K))])
    w16 = factor_error([(128 * m, TWIDDLE[128 * m]) for m in (1, 2, 3, 5, 6, 7)])
    general = factor_error([(q, TWIDDLE[q]) for q in range(POINTS)])
    return [none, w8, w16, general] * 2 + [none, w8, none]


STAGE_ERRORS = stage_errors()


def forward_bound(largest):
    error = 0.0
    for quantization, gain in STAGE_ERRORS:
        error = error * gain + largest * quantization + math.sqrt(2) / 2
    return error


def forward_input_limit(width):
    return 0.99 * (1 << (width - 1))


# Inverse: every rounding adds at most half an LSB per component, 0.71 in
# magnitude, and each later stage maps the error energy like the signal's,
# halving it. With the eleven butterfly roundings and the two twiddle
# roundings this bounds the RMS error at 2.7 LSB. The 16-bit twiddles and the
# constant factors are within 4.3e-5 and 2.1e-5 of the exact ones, which adds
# at most 2 x 4.3e-5 + 5 x 2.1e-5 = 2e-4 of the output RMS. The bound holds
# only without saturation, so blocks whose parts stay within 0.7 of full
# scale are compared, and full-scale blocks only bit for bit.

ROUNDING_RMS = 2.8
RELATIVE_RMS = 2e-4


def inverse_rms_bound(reference_rms):
    return ROUNDING_RMS + RELATIVE_RMS * reference_rms


def inverse_input_limit(width):
    return 0.7 * (1 << (width - 1))
