import math
import sys

import numpy as np

POINTS = 2048
STAGES = 11
FFT_W = 18
IFFT_W = 24
INT_MAX = 32767
ONE = 16384
K = 11585  # quantized 1/sqrt(2)


def round_nearest(value):
    low = math.floor(value)
    return low + 1 if value - low > 0.5 else low


def twiddle(q):
    angle = 2.0 * math.pi * q / POINTS
    return round_nearest(ONE * math.cos(angle)), round_nearest(-ONE * math.sin(angle))


TWIDDLE = [twiddle(q) for q in range(POINTS)]


def conj_twiddle(q):
    real, imag = TWIDDLE[q % POINTS]
    return real, -imag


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


def bit(value, position):
    return (value >> position) & 1


def complex_product(x, w):
    return x[0] * w[0] - x[1] * w[1], x[0] * w[1] + x[1] * w[0]


def minus_j(x):
    return x[1], -x[0]


# FORWARD FFT

MINUS_J = "-j"


def forward_factor(stage, p):
    """Factor of position p after the butterflies of a stage: a twiddle pair or MINUS_J."""
    group = 3 * (stage // 3)
    length = POINTS >> group
    bits = STAGES - group
    r = p % length
    k1 = bit(r, bits - 1)
    k2 = bit(r, bits - 2)
    if stage == group:
        return MINUS_J if r >= 3 * length // 4 else (ONE, 0)
    if stage == group + 1:
        if group == 9 or not bit(r, bits - 3):
            return (ONE, 0)
        return [(ONE, 0), (K, -K), MINUS_J, (-K, -K)][k1 + 2 * k2]
    k3 = bit(r, bits - 3)
    n4 = r % (length // 8)
    return TWIDDLE[n4 * (k1 + 2 * k2 + 4 * k3) << group]


def fft_forward(points):
    """Radix-2^3 DIF, 18-bit; natural order in, element p holds bin bitrev(p)."""
    x = [(int(r), int(i)) for r, i in points]
    for stage in range(STAGES):
        half = 1024 >> stage
        sums = list(x)
        for base in range(0, POINTS, 2 * half):
            for i in range(half):
                a, c = x[base + i], x[base + i + half]
                sums[base + i] = (a[0] + c[0], a[1] + c[1])
                sums[base + i + half] = (a[0] - c[0], a[1] - c[1])
        for p in range(POINTS):
            factor = forward_factor(stage, p)
            if factor == MINUS_J:
                v = sums[p]
                x[p] = minus_j((sat(rne(v[0], 1), FFT_W), sat(rne(v[1], 1), FFT_W)))
            else:
                product = complex_product(sums[p], factor)
                x[p] = (sat(rne(product[0], 15), FFT_W), sat(rne(product[1], 15), FFT_W))
    return x


# INVERSE FFT

J = (0, ONE)


def inverse_factor(stage, p2):
    """Factor w of the second operand at position p2."""
    if stage < 2:
        return J if stage == 1 and bit(p2, 0) else (ONE, 0)
    group = 2 + 3 * ((stage - 2) // 3)
    m3 = bit(p2, group)
    m2 = bit(p2, group + 1)
    if stage == group + 1:
        return J if m3 else (ONE, 0)
    if stage == group + 2:
        return [(ONE, 0), (K, K), J, (-K, K)][2 * m2 + m3]
    return (ONE, 0)


def group_twiddle_index(group, p):
    """q of the general twiddle applied to position p before the first stage of a group."""
    n4 = p % (1 << group)
    m1 = bit(p, group + 2)
    m2 = bit(p, group + 1)
    m3 = bit(p, group)
    return n4 * (m1 + 2 * m2 + 4 * m3) * (POINTS >> (group + 3))


def fft_inverse(points):
    """Radix-2^3 DIT inverse, 24-bit; bit-reversed order in (a[p] = Y[bitrev(p)]), natural order out."""
    a = [(int(r), int(i)) for r, i in points]
    for stage in range(STAGES):
        if stage in (2, 5, 8):
            for p in range(POINTS):
                q = group_twiddle_index(stage, p)
                if q:
                    product = complex_product(a[p], conj_twiddle(q))
                    a[p] = (sat(rne(product[0], 14), IFFT_W), sat(rne(product[1], 14), IFFT_W))
        half = 1 << stage
        for base in range(0, POINTS, 2 * half):
            for i in range(half):
                top, p2 = base + i, base + i + half
                t = complex_product(a[p2], inverse_factor(stage, p2))
                old = a[top]
                a[top] = (sat(rne((old[0] << 14) + t[0], 15), IFFT_W), sat(rne((old[1] << 14) + t[1], 15), IFFT_W))
                a[p2] = (sat(rne((old[0] << 14) - t[0], 15), IFFT_W), sat(rne((old[1] << 14) - t[1], 15), IFFT_W))
    return a


def intensity(xr, xi, yr, yi):
    total = xr * xr + xi * xi + yr * yr + yi * yi
    return min(total >> 4, INT_MAX), (total >> 4) > INT_MAX


def snr_db(reference, measured):
    reference = np.asarray(reference, dtype=complex)
    error = np.asarray(measured, dtype=complex) - reference
    return 10.0 * math.log10(np.sum(np.abs(reference) ** 2) / max(np.sum(np.abs(error) ** 2), 1e-30))


# SELF-CHECK AGAINST NUMPY
#
# Every rounding step adds at most 0.5 per component (0.71 in magnitude), and
# no step grows the largest magnitude of its input, so an error entering a
# stage leaves it no larger. The forward FFT rounds 11 times, the inverse 14
# times (its three group twiddles round apart). The quantized factors (W(q),
# K) are within 4.4e-5 of their exact values relative to 16,384, and six steps
# of either transform carry one. Without saturation every output is therefore
# within 0.71 R + 6 x 4.4e-5 A of the exact transform, R being the number of
# roundings and A the largest input magnitude. Rounding errors are close to
# independent and later stages average them, so their RMS error stays near
# 0.6. The factor errors are 2.5e-5 RMS, and we allow twice the RMS that six
# independent ones would add.

FACTOR_ERROR = 4.4e-5
FACTOR_RMS = 2.5e-5
ROUNDING_RMS = 0.8


def error_bound(block, inverse):
    roundings = STAGES + (3 if inverse else 0)
    peak = max(abs(complex(*v)) for v in block)
    return 1.001 * (roundings * math.sqrt(0.5) + 6 * FACTOR_ERROR * peak)


def check_block(name, block, inverse):
    if inverse:
        got = fft_inverse(block)
        natural = np.array([complex(*block[bitrev(p)]) for p in range(POINTS)])
        reference = np.fft.ifft(natural)
    else:
        got = fft_forward(block)
        spectrum = np.fft.fft(np.array([complex(*v) for v in block])) / POINTS
        reference = np.array([spectrum[bitrev(p)] for p in range(POINTS)])
    error = np.abs(np.array([complex(*v) for v in got]) - reference)
    bound = error_bound(block, inverse)
    rms = float(np.sqrt(np.mean(error**2)))
    rms_bound = ROUNDING_RMS + 2 * math.sqrt(6) * FACTOR_RMS * float(np.sqrt(np.mean(np.abs(reference) ** 2)))
    ok = error.max() <= bound and rms <= rms_bound
    print("%s %s %s: max error %.2f (bound %.2f), RMS %.3f (bound %.2f)"
          % ("PASS" if ok else "FAIL", "inverse" if inverse else "forward", name, error.max(), bound, rms, rms_bound))
    return ok


def self_check(seed=1):
    rng = np.random.default_rng(seed)
    n = np.arange(POINTS)
    blocks = []
    for width, inverse in ((FFT_W, False), (IFFT_W, True)):
        # inputs stay below the level at which a rotation could saturate
        top = int((1 << (width - 1)) / math.sqrt(2)) - 1
        impulse = [(0, 0)] * POINTS
        impulse[37] = (top, -top // 3)
        blocks.append(("impulse", impulse, inverse))
        dc = [(top, top)] * POINTS
        blocks.append(("constant", dc, inverse))
        for freq in (1, 255, 1023, 1365):
            tone = 0.9 * top * np.exp(2j * np.pi * freq * n / POINTS + 0.3j)
            blocks.append(("tone %d" % freq, list(zip(np.round(tone.real).astype(int), np.round(tone.imag).astype(int))), inverse))
        for scale in (0.02, 0.5):
            values = rng.integers(-int(scale * top), int(scale * top) + 1, (POINTS, 2))
            blocks.append(("random %.2f" % scale, [tuple(v) for v in values.tolist()], inverse))
        signs = rng.choice([-top, top], (POINTS, 2))
        blocks.append(("full scale", [tuple(v) for v in signs.tolist()], inverse))
    # the forward unit's own input: 2 I16, 0 to 65,534 in both parts
    intensity_block = (2 * rng.integers(0, INT_MAX + 1, (POINTS, 2))).tolist()
    blocks.append(("intensity", [tuple(v) for v in intensity_block], False))
    blocks.append(("intensity full scale", [(2 * INT_MAX, 2 * INT_MAX)] * POINTS, False))
    failed = sum(not check_block(name, block, inverse) for name, block, inverse in blocks)
    print("%d passed, %d failed" % (len(blocks) - failed, failed))
    return failed == 0


if __name__ == "__main__":
    sys.exit(0 if self_check() else 1)
