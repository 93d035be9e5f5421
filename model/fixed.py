"""Integer helpers shared by the bit-accurate model and the generator."""

import numpy as np

NFFT = 2048
LOG2_NFFT = 11
HALF = NFFT // 2
UNIT = 16384


def rne(value, shift):
    """Divide by 2**shift, rounding to nearest with ties to even (int64 arrays or ints)."""
    if shift == 0:
        return value
    if isinstance(value, (int, np.integer)):
        quotient = int(value) >> shift
        remainder = int(value) - (quotient << shift)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and quotient & 1):
            quotient += 1
        return quotient
    value = np.asarray(value, dtype=np.int64)
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = np.int64(1) << (shift - 1)
    bump = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + bump.astype(np.int64)


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    if isinstance(value, (int, np.integer)):
        return max(low, min(high, int(value)))
    return np.clip(np.asarray(value, dtype=np.int64), low, high)


def bitrev(index, bits=LOG2_NFFT):
    index = np.asarray(index, dtype=np.int64)
    result = np.zeros_like(index)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result


BITREV = bitrev(np.arange(NFFT))


def twiddle(q):
    """W(q) = (round(16384 cos(2 pi q / N)), round(-16384 sin(2 pi q / N)))."""
    q = np.asarray(q, dtype=np.int64) % NFFT
    angle = 2.0 * np.pi * q / NFFT
    real = np.round(UNIT * np.cos(angle)).astype(np.int64)
    imag = np.round(-UNIT * np.sin(angle)).astype(np.int64)
    return real, imag


def conj_twiddle(q):
    """E(q) = conj(W(q))."""
    real, imag = twiddle(q)
    return real, -imag


def to_signed(word, width):
    word = np.asarray(word, dtype=np.int64) & ((1 << width) - 1)
    return np.where(word >= (1 << (width - 1)), word - (1 << width), word)


def to_unsigned(value, width):
    return np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
