"""Reference of unpacking, MIMO product and shift, and the vector writer for tb_fd_mimo."""

import argparse
import os

import numpy as np

N = 2048
HALF = N // 2
FFT_W = 18
IFFT_W = 24
COEF_W = 16
DESC_W = 75


def rne(value, shift):
    value = np.asarray(value, dtype=np.int64)
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = np.int64(1) << (shift - 1)
    bump = (remainder > half) | ((remainder == half) & ((quotient & 1) == 1))
    return quotient + bump.astype(np.int64)


def sat(value, width):
    return np.clip(np.asarray(value, dtype=np.int64), -(1 << (width - 1)), (1 << (width - 1)) - 1)


def bitrev(index, bits):
    index = np.asarray(index, dtype=np.int64)
    result = np.zeros_like(index)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result


def twiddle(q):
    angle = 2.0 * np.pi * (np.asarray(q, dtype=np.int64) % N) / N
    real = np.floor(16384.0 * np.cos(angle) + 0.5).astype(np.int64)
    imag = np.floor(-16384.0 * np.sin(angle) + 0.5).astype(np.int64)
    return real, imag


def mimo(z0, z1, c_real, c_imag, m):
    """Y0 and Y1 from Z0 and Z1.

    z0, z1: (N, 2) int arrays of (real, imag) in natural bin order.
    c_real, c_imag: (1024, 4, 4) indexed [row][s][t]; row 0 holds c0 and c1024.
    Returns y0, y1 as (N, 2) int arrays.
    """
    k = np.arange(1, HALF)
    mirror = N - k
    spectra = []
    for z in (z0, z1):
        a_real = rne(z[k, 0] + z[mirror, 0], 1)
        a_imag = rne(z[k, 1] - z[mirror, 1], 1)
        b_real = rne(z[k, 1] + z[mirror, 1], 1)
        b_imag = rne(z[mirror, 0] - z[k, 0], 1)
        spectra.append((a_real, a_imag))
        spectra.append((b_real, b_imag))

    q = (k * m) % N
    w_real, w_imag = twiddle(q)
    e_real, e_imag = w_real, -w_imag
    shifted = []
    for s in range(4):
        acc_real = np.zeros(k.size, dtype=np.int64)
        acc_imag = np.zeros(k.size, dtype=np.int64)
        for t in range(4):
            cr = c_real[k, s, t]
            ci = c_imag[k, s, t]
            fr, fi = spectra[t]
            acc_real += cr * fr - ci * fi
            acc_imag += cr * fi + ci * fr
        t_real = sat(rne(acc_real, 7), IFFT_W)
        t_imag = sat(rne(acc_imag, 7), IFFT_W)
        p_real = t_real * e_real - t_imag * e_imag
        p_imag = t_real * e_imag + t_imag * e_real
        shifted.append((sat(rne(p_real, 14), IFFT_W), sat(rne(p_imag, 14), IFFT_W)))

    # Bins 0 and 1,024
    special = []
    for bin_index in (0, HALF):
        f = [z0[bin_index, 0], z0[bin_index, 1], z1[bin_index, 0], z1[bin_index, 1]]
        coef = c_real[0] if bin_index == 0 else c_imag[0]
        values = []
        for s in range(4):
            acc = sum(int(coef[s, t]) * int(f[t]) for t in range(4))
            value = int(sat(rne(acc, 7), IFFT_W))
            if bin_index == HALF and m % 2 == 1:
                value = int(sat(-value, IFFT_W))
            values.append(value)
        special.append(values)

    outputs = []
    for even, odd in ((0, 1), (2, 3)):
        y = np.zeros((N, 2), dtype=np.int64)
        er, ei = shifted[even]
        orr, oi = shifted[odd]
        y[k, 0] = sat(er - oi, IFFT_W)
        y[k, 1] = sat(ei + orr, IFFT_W)
        y[mirror, 0] = sat(er + oi, IFFT_W)
        y[mirror, 1] = sat(orr - ei, IFFT_W)
        y[0] = (special[0][even], special[0][odd])
        y[HALF] = (special[1][even], special[1][odd])
        outputs.append(y)
    return outputs[0], outputs[1]


# VECTORS


def pack(values, width):
    """Little-endian concatenation of two's complement fields into one integer."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def spectrum_random(rng, scale):
    return rng.integers(-scale, scale, size=(N, 2), endpoint=True)


def spectrum_extreme(rng):
    lo, hi = -(1 << (FFT_W - 1)), (1 << (FFT_W - 1)) - 1
    return rng.choice([lo, hi, lo + 1, hi - 1, 0, 1, -1], size=(N, 2))


def spectrum_corner(rng):
    """Bin pairs that drive one unpacked spectrum to its most negative or most positive codes.

    A pair (k, N - k) either gives A = (lo, lo) and B = (0, 0), B = (lo, lo) and
    A = (0, 0), or A = (hi + 1, hi + 1), or random corner codes.
    """
    lo, hi = -(1 << (FFT_W - 1)), (1 << (FFT_W - 1)) - 1
    z = rng.choice([lo, hi], size=(N, 2))
    k = np.arange(1, HALF)
    pattern = rng.integers(0, 4, size=k.size)
    a_low = k[pattern == 0]
    z[a_low, 0], z[N - a_low, 0], z[a_low, 1], z[N - a_low, 1] = lo, lo, lo, hi
    b_low = k[pattern == 1]
    z[b_low, 1], z[N - b_low, 1], z[N - b_low, 0], z[b_low, 0] = lo, lo, lo, hi
    a_high = k[pattern == 2]
    z[a_high, 0], z[N - a_high, 0], z[a_high, 1], z[N - a_high, 1] = hi, hi, hi, lo
    return z


def spectra_packed(rng):
    """Z0, Z1 as a forward FFT of two-for-one packed intensities would give them."""
    intensity = rng.integers(0, 32767, size=(4, N), endpoint=True)
    smooth = np.cumsum(rng.normal(0, 400, size=(4, N)), axis=1)
    intensity = np.clip(intensity // 4 + 8000 + smooth, 0, 32767).astype(np.int64)
    result = []
    for pair in (0, 1):
        u = 2 * intensity[2 * pair] + 2j * intensity[2 * pair + 1]
        spectrum = np.fft.fft(u) / N
        z = np.stack([np.round(spectrum.real), np.round(spectrum.imag)], axis=1)
        result.append(sat(z.astype(np.int64), FFT_W))
    return result


def coefficients(rng, mode):
    if mode == "small":
        real = rng.integers(-600, 600, size=(HALF, 4, 4), endpoint=True)
        imag = rng.integers(-600, 600, size=(HALF, 4, 4), endpoint=True)
        wide = rng.random(HALF) < 0.05
        real[wide] = rng.integers(-32768, 32767, size=(int(wide.sum()), 4, 4), endpoint=True)
        imag[wide] = rng.integers(-32768, 32767, size=(int(wide.sum()), 4, 4), endpoint=True)
    else:
        real = rng.integers(-32768, 32767, size=(HALF, 4, 4), endpoint=True)
        imag = rng.integers(-32768, 32767, size=(HALF, 4, 4), endpoint=True)
        real[::7] >>= 6
        imag[::7] >>= 6
        # Largest codes, so that c_re + c_im reaches -65,536 and 65,534, on
        # every fifth row and on the rows where m = 1, 2 or 2,047 puts the
        # linear phase on a quadrant boundary
        corner = np.zeros(HALF, dtype=bool)
        corner[2::5] = True
        corner[[0, 1, 255, 256, 257, 511, 512, 513, 767, 768, 769, 1023]] = True
        real[corner] = rng.choice([-32768, 32767], size=(int(corner.sum()), 4, 4))
        imag[corner] = rng.choice([-32768, 32767], size=(int(corner.sum()), 4, 4))
    return real.astype(np.int64), imag.astype(np.int64)


def table_words(real, imag):
    """Word row * 16 + s * 4 + t as {imag, real}."""
    words = np.zeros(HALF * 16, dtype=np.int64)
    for s in range(4):
        for t in range(4):
            index = np.arange(HALF) * 16 + s * 4 + t
            words[index] = ((imag[:, s, t] & 0xFFFF) << 16) | (real[:, s, t] & 0xFFFF)
    return words


def descriptor(rng, seq, bank, slot, first):
    desc = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 13)) << 62)
    fields = ((0, 4, seq), (4, 1, bank), (48, 11, first), (73, 2, slot))
    for low, width, value in fields:
        desc &= ~(((1 << width) - 1) << low)
        desc |= (value & ((1 << width) - 1)) << low
    return desc


def write_hex(path, words, width):
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        for word in words:
            handle.write(format(int(word) & ((1 << width) - 1), "0%dx" % digits) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    lanes = args.lanes
    beats = N // lanes
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    tables = [coefficients(rng, "small"), coefficients(rng, "wide")]
    initial = [table_words(*table) for table in tables]

    # Words of bank 1 rewritten while bank 0 is in use
    update_index = rng.choice(HALF * 16, size=48, replace=False)
    update_index[:4] = [0, 5, 16 * 1023 + 15, 16 * 512 + 3]
    update_value = rng.integers(0, 1 << 32, size=update_index.size)
    updated_real = tables[1][0].copy()
    updated_imag = tables[1][1].copy()
    for index, value in zip(update_index, update_value):
        row, s, t = index // 16, (index // 4) % 4, index % 4
        real = int(value) & 0xFFFF
        imag = (int(value) >> 16) & 0xFFFF
        updated_real[row, s, t] = real - 0x10000 if real & 0x8000 else real
        updated_imag[row, s, t] = imag - 0x10000 if imag & 0x8000 else imag

    # Segments: (spectra, bank, m, gap percent, idle cycles before). Bank 0
    # runs first, then bank 1 from BANK1_FIRST, then bank 0 again from
    # BANK0_AGAIN. The corner segments meet the largest C codes of bank 1
    # with the linear phase on and beside each quadrant boundary.
    plan = [
        ("random", 0, 250, 0, 0),
        ("packed", 0, 1797 - 1547, 0, 0),
        ("extreme", 0, 1, 30, 0),
        ("random", 1, 0, 0, 40),
        ("packed", 1, 2047, 10, 0),
        ("random", 1, 517, 0, 0),
        ("corner", 1, 1, 0, 0),
        ("corner", 1, 2047, 0, 0),
        ("corner", 1, 2, 0, 0),
        ("corner", 1, 1024, 0, 0),
        ("packed", 0, 1024, 0, 0),
        ("random", 0, 333, 0, 0),
        ("packed", 0, 4, 0, 0),
        ("extreme", 0, 1999, 0, 0),
    ]
    data0, data1, descs, configs, expect0, expect1 = [], [], [], [], [], []
    for number, (kind, bank, first, gap, idle) in enumerate(plan):
        if kind == "random":
            scale = (1 << (FFT_W - 1)) - 1 if number == 0 else 20000
            z0, z1 = spectrum_random(rng, scale), spectrum_random(rng, scale)
        elif kind == "extreme":
            z0, z1 = spectrum_extreme(rng), spectrum_extreme(rng)
        elif kind == "corner":
            z0, z1 = spectrum_corner(rng), spectrum_corner(rng)
        else:
            z0, z1 = spectra_packed(rng)
        c_real, c_imag = tables[bank]
        if bank == 1:
            c_real, c_imag = updated_real, updated_imag
        y0, y1 = mimo(z0, z1, c_real, c_imag, first)
        order = bitrev(np.arange(N), 11)
        for beat in range(beats):
            bins = order[beat * lanes:(beat + 1) * lanes]
            data0.append(pack(np.stack([z0[bins, 0], z0[bins, 1]], axis=1).ravel(), FFT_W))
            data1.append(pack(np.stack([z1[bins, 0], z1[bins, 1]], axis=1).ravel(), FFT_W))
            expect0.append(pack(np.stack([y0[bins, 0], y0[bins, 1]], axis=1).ravel(), IFFT_W))
            expect1.append(pack(np.stack([y1[bins, 0], y1[bins, 1]], axis=1).ravel(), IFFT_W))
        descs.append(descriptor(rng, number, bank, number % 3, first))
        configs.append(gap | (idle << 8))

    write_hex(os.path.join(args.out, "bin_data0.hex"), data0, lanes * 2 * FFT_W)
    write_hex(os.path.join(args.out, "bin_data1.hex"), data1, lanes * 2 * FFT_W)
    write_hex(os.path.join(args.out, "expect0.hex"), expect0, lanes * 2 * IFFT_W)
    write_hex(os.path.join(args.out, "expect1.hex"), expect1, lanes * 2 * IFFT_W)
    write_hex(os.path.join(args.out, "desc.hex"), descs, DESC_W)
    write_hex(os.path.join(args.out, "segment.hex"), configs, 32)
    write_hex(os.path.join(args.out, "table0.hex"), initial[0], 32)
    write_hex(os.path.join(args.out, "table1.hex"), initial[1], 32)
    write_hex(os.path.join(args.out, "update.hex"),
              [(int(i) << 32) | int(v) for i, v in zip(update_index, update_value)], 46)
    with open(os.path.join(args.out, "count.vh"), "w") as handle:
        handle.write("`define TB_SEGMENTS %d\n`define TB_UPDATES %d\n" % (len(plan), update_index.size))
        banks = [entry[1] for entry in plan]
        bank1_first = banks.index(1)
        bank0_again = bank1_first + banks[bank1_first:].index(0)
        if 1 in banks[bank0_again:]:
            raise ValueError("bank 1 segments must be consecutive")
        handle.write("`define TB_BANK1_FIRST %d\n`define TB_BANK0_AGAIN %d\n" % (bank1_first, bank0_again))


if __name__ == "__main__":
    main()
