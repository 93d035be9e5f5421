#!/usr/bin/env python3
import argparse
import math
import os
import random
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))

import bceq_cd_design as design  # noqa: E402
import bceq_model as model  # noqa: E402

NFFT = 2048
UNIT = 16384
HALF_TAPS = 5
IN_SHIFT = 9
CD_SHIFT = 6
X_SHIFT = 4
SPEC_W = 24
X_W = 12
TABLE_W = 16

# descriptor fields
D_SEQ = 0
D_BANK = 8
D_BANK_VALID = 9
D_CD_EN = 10
D_START = 24
D_LEN = 34
D_ABORTED = 46

CHECKERS = ["bceq_fft_checker.sv", "bceq_cd_checker.sv", "bceq_ifft_checker.sv"]
UNITS = ["bceq_fft", "bceq_cd", "bceq_ifft"]


def shared_sources(shared_dir):
    listing = os.path.join(shared_dir, "shared.f")
    with open(listing) as handle:
        names = [line.strip() for line in handle if line.strip().startswith("rtl/shared/")]
    return [os.path.join(shared_dir, os.path.basename(name)) for name in names]


def unit_sources():
    rtl = os.path.join(ROOT, "rtl", "bceq")
    return [os.path.join(rtl, name) for name in
            ("bceq_fft.v", "bceq_cd_table.v", "bceq_cd.v", "bceq_ifft.v")]


# STIMULUS


def quadratic_table(strength):
    """Unit-magnitude quadratic phase in natural bin order, as a dispersion table is."""
    k = np.arange(NFFT)
    signed = np.where(k < NFFT // 2, k, k - NFFT)
    angle = strength * math.pi * (signed / (NFFT / 2)) ** 2
    return (np.round(UNIT * np.cos(angle)).astype(np.int64),
            np.round(UNIT * np.sin(angle)).astype(np.int64))


def random_table(rng):
    """Any 16-bit codes, the most negative included."""
    real = np.array([rng.randint(-32768, 32767) for _ in range(NFFT)], dtype=np.int64)
    imag = np.array([rng.randint(-32768, 32767) for _ in range(NFFT)], dtype=np.int64)
    real[:4] = -32768
    imag[2:6] = -32768
    return real, imag


def segment_samples(kind, rng, table):
    """X and Y of one segment as (2, NFFT, 2) int I and Q."""
    if kind == "random":
        return np.array([[[rng.randint(-128, 127), rng.randint(-128, 127)] for _ in range(NFFT)]
                         for _ in range(2)])
    if kind == "fullscale":
        return np.array([[[rng.choice((-128, 127)), rng.choice((-128, 127))] for _ in range(NFFT)]
                         for _ in range(2)])
    if kind == "negative":
        return np.full((2, NFFT, 2), -128)
    if kind == "tone":
        n = np.arange(NFFT)
        bin_index = rng.randrange(NFFT)
        tone = np.exp(2j * np.pi * bin_index * n / NFFT)
        one = np.stack([np.clip(np.round(127 * tone.real), -128, 127), np.clip(np.round(127 * tone.imag), -128, 127)], axis=-1)
        return np.stack([one, one[::-1]]).astype(np.int64)
    if kind == "zero":
        return np.zeros((2, NFFT, 2), dtype=np.int64)
    if kind == "impulse":
        samples = np.zeros((2, NFFT, 2), dtype=np.int64)
        samples[0, rng.randrange(NFFT)] = (127, -128)
        samples[1, rng.randrange(NFFT)] = (-77, 100)
        return samples
    # dispersed QPSK-like symbols that the table's inverse undoes
    symbols = np.array([rng.choice((-1, 1)) + 1j * rng.choice((-1, 1)) for _ in range(2 * NFFT)])
    signal = symbols.reshape(2, NFFT)
    response = np.conj((table[0] + 1j * table[1]) / UNIT)
    dispersed = np.fft.ifft(np.fft.fft(signal, axis=1) * response, axis=1)
    scaled = np.clip(np.round(40 * dispersed.real), -128, 127), np.clip(np.round(40 * dispersed.imag), -128, 127)
    return np.stack(scaled, axis=-1).astype(np.int64)


def window(rng, lanes, kind):
    if kind == "default":
        return 68, 888
    if kind == "largest_start":
        # the largest s of a possible window, with the shortest length
        length = max(4, lanes)
        start = (2047 - 5) // 2 - length + 1
        return start, length
    if kind == "smallest_start":
        return 3, 1019 - (1019 % lanes)
    length = rng.randrange(4 // lanes if lanes < 4 else 1, 1024 // lanes + 1) * lanes
    length = min(max(4, length), 1019 - (1019 % lanes))
    top = (2047 - 5) // 2 - length + 1
    return rng.randint(3, top), length


def descriptor(sequence, bank, bank_valid, cd_en, start, length, aborted):
    value = sequence & 0xFF
    value |= bank << D_BANK | bank_valid << D_BANK_VALID | cd_en << D_CD_EN
    value |= start << D_START | length << D_LEN | aborted << D_ABORTED
    return value


def pack_beats(samples, lanes):
    """Input beats: 2 LANES samples of X, then of Y, 16 bits each with I low."""
    points = 2 * lanes
    words = []
    for beat in range(NFFT // points):
        word = 0
        for pol in range(2):
            for lane in range(points):
                i, q = samples[pol, beat * points + lane]
                word |= ((int(i) & 0xFF) | (int(q) & 0xFF) << 8) << (16 * (pol * points + lane))
        words.append(word)
    return words


# FLOAT REFERENCE AND ITS BOUND

def forward_bound(largest):
    """Per-bin error bound of the forward core, from the shared cores' accuracy figures."""
    factors = {0: (0, 1), 4: (0, 1), 8: (0, 1), 10: (0, 1), 1: (2.05e-5, 1), 5: (2.05e-5, 1),
               9: (2.05e-5, 1), 2: (2.05e-5, 1.0000116), 6: (2.05e-5, 1.0000116),
               3: (4.26e-5, 1.0000416), 7: (4.26e-5, 1.0000416)}
    error = 0.0
    for stage in range(11):
        quantization, gain = factors[stage]
        error = gain * error + largest * quantization + math.sqrt(2) / 2
    return error


def reference(samples, h_real, h_imag):
    """Float spectrum path with the saturations of the product and of x."""
    u = (samples[..., 0] + 1j * samples[..., 1]) * (1 << IN_SHIFT)
    z = np.fft.fft(u, axis=1) / NFFT
    product = z * (h_real + 1j * h_imag) / (1 << CD_SHIFT)
    top = (1 << (SPEC_W - 1))
    v = np.clip(product.real, -top, top - 1) + 1j * np.clip(product.imag, -top, top - 1)
    a = np.fft.ifft(v, axis=1)
    top = (1 << (X_W - 1))
    x = a / (1 << X_SHIFT)
    return np.clip(x.real, -top, top - 1) + 1j * np.clip(x.imag, -top, top - 1), u, v


def rms_bound(u, v, h_real, h_imag):
    """RMS bound of x against the float path, per polarization.

    The forward error per bin is at most e_11 of the shared cores; the product
    scales it by |H| / 64 and rounds (0.71). The inverse DFT / 2,048 turns an
    RMS error e per bin into e / sqrt(2,048) per sample, the inverse core adds
    at most 2.8 + 2e-4 R, and x divides by 16 and rounds again (0.71).
    """
    largest = float(np.max(np.abs(u)))
    gain = float(np.max(np.abs(h_real + 1j * h_imag))) / (1 << CD_SHIFT)
    spectrum_error = forward_bound(largest) * gain + math.sqrt(2) / 2
    output_rms = float(np.sqrt(np.mean(np.abs(np.fft.ifft(v)) ** 2)))
    inverse_error = spectrum_error / math.sqrt(NFFT) + 2.8 + 2e-4 * output_rms
    return inverse_error / (1 << X_SHIFT) + math.sqrt(2) / 2


def count_saturated_bins(samples, h_real, h_imag):
    """Bins of V at a limit of sat_24, from the model's forward core."""
    samples = np.asarray(samples, dtype=np.int64)
    z_real, z_imag = model.fft_forward(samples[..., 0] << IN_SHIFT, samples[..., 1] << IN_SHIFT)
    order = model.BITREV
    v_real = (z_real * h_real[order] - z_imag * h_imag[order]) >> CD_SHIFT
    v_imag = (z_real * h_imag[order] + z_imag * h_real[order]) >> CD_SHIFT
    top = 1 << (SPEC_W - 1)
    outside = (v_real >= top) | (v_real < -top) | (v_imag >= top) | (v_imag < -top)
    return int(np.sum(outside))


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_span(word, lanes):
    points = 2 * lanes
    values = np.zeros((2, points), dtype=complex)
    for pol in range(2):
        for lane in range(points):
            sample = word >> (24 * (pol * points + lane))
            values[pol, lane] = complex(to_signed(sample, X_W), to_signed(sample >> X_W, X_W))
    return values


# CASE


def build_case(lanes, seed, segments, kinds, windows, rewrite_from, rewrite_until, hot=False):
    rng = random.Random(seed)
    tables = [quadratic_table(6.0), design.cd_table(3400.0), random_table(rng)]
    if hot:
        # codes far above unity in bank 0 drive the product and x into saturation
        tables[0] = random_table(rng)
    # bank 1 holds tables[1] before the rewrite and tables[2] after it
    plan = []
    for index in range(segments):
        kind = kinds[index % len(kinds)]
        start, length = window(rng, lanes, windows[index % len(windows)])
        bank = rng.randrange(2)
        bank_valid = 1 if rng.random() < 0.85 else 0
        cd_en = 1 if rng.random() < 0.75 else 0
        if rewrite_from - 2 <= index < rewrite_until:
            bank = 0 if cd_en and bank_valid else bank
        if hot:
            bank, bank_valid, cd_en = 0, 1, 1
        aborted = rng.randrange(2)
        applied = cd_en and bank_valid
        if applied and bank == 1:
            table = tables[2] if index >= rewrite_until else tables[1]
        elif applied:
            table = tables[0]
        else:
            table = (np.full(NFFT, UNIT, dtype=np.int64), np.zeros(NFFT, dtype=np.int64))
        samples = segment_samples(kind, rng, tables[1] if kind == "dispersed" else table)
        plan.append(dict(kind=kind, start=start, length=length, table=table, samples=samples,
                         desc=descriptor(index, bank, bank_valid, cd_en, start, length, aborted)))
    return tables, plan


def run_case(name, lanes, seed, segments, gap, segment_gap, kinds, windows, rewrite, reset_at,
             workdir, shared_dir, threads, macros, hot=False):
    os.makedirs(workdir, exist_ok=True)
    rewrite_from, rewrite_until = rewrite if rewrite else (segments, segments)
    tables, plan = build_case(lanes, seed, segments, kinds, windows, rewrite_from, rewrite_until, hot)
    with open(os.path.join(workdir, "dsp_in.hex"), "w") as handle:
        for segment in plan:
            for word in pack_beats(segment["samples"], lanes):
                handle.write("%x\n" % word)
    with open(os.path.join(workdir, "dsp_desc.hex"), "w") as handle:
        for segment in plan:
            handle.write("%012x\n" % segment["desc"])
    with open(os.path.join(workdir, "dsp_table.hex"), "w") as handle:
        for real, imag in tables:
            for word in design.table_words(real, imag):
                handle.write("%08x\n" % int(word))
    bind_dir = os.path.join(ROOT, "dv", "bceq", "bind")
    checkers = [os.path.join(bind_dir, name) for name in CHECKERS]
    missing = [path for path in checkers if not os.path.exists(path)]
    if missing:
        sys.exit("missing checker: " + ", ".join(missing))
    command = [os.path.join(ROOT, "tools", "sim"), "--seed", str(seed),
               "--top", "tb_dsp", "-I", shared_dir, "-I", os.path.join(ROOT, "rtl", "bceq"),
               "-D", "TB_LANES=%d" % lanes, "-D", "TB_SEGMENTS=%d" % segments,
               "+GAP=%d" % gap, "+SEGMENT_GAP=%d" % segment_gap]
    if threads:
        command += ["--threads", str(threads)]
    # The macro build starts from X, because only a four-state run carries
    # the models' X on stale read data to the checks.
    if macros:
        models = os.path.join(ROOT, "dv", "shared", "models")
        command += ["-D", "BCPR_MACROS"] + sorted(os.path.join(models, name) for name in os.listdir(models)
                                                   if name.startswith("fakeram7_") and name.endswith(".v"))
    else:
        command += ["--random-init", str(seed)]
        for unit in UNITS:
            command += ["--random-part", unit]
    if reset_at >= 0:
        command += ["+RESET_AT=%d" % reset_at]
    if rewrite:
        command += ["+REWRITE_FROM=%d" % rewrite_from, "+REWRITE_UNTIL=%d" % rewrite_until]
    command += shared_sources(shared_dir) + unit_sources() + checkers + [os.path.join(HERE, "tb_dsp.sv")]
    result = subprocess.run(command, cwd=workdir, capture_output=True, text=True)
    with open(os.path.join(workdir, "sim.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0:
        print(result.stdout[-3000:], result.stderr[-3000:])
        print("FAIL %s: simulation failed" % name)
        return False, []
    return check_output(name, lanes, plan, workdir, reset_at)


def check_output(name, lanes, plan, workdir, reset_at):
    points = 2 * lanes
    with open(os.path.join(workdir, "dsp_last.txt")) as handle:
        last_cycles = dict(tuple(int(v) for v in line.split()) for line in handle if line.strip())
    spans = []
    after_reset = False
    with open(os.path.join(workdir, "dsp_out.txt")) as handle:
        for line in handle:
            if line.strip() == "reset":
                # a span cut by the reset is dropped, and none may continue it
                if spans and not spans[-1]["complete"]:
                    spans.pop()
                after_reset = True
                continue
            cycle, first, last, desc, data = line.split()
            if int(first):
                spans.append(dict(first_cycle=int(cycle), desc=int(desc, 16), beats=[], cycles=[],
                                  complete=False, after_reset=after_reset))
            if not spans or spans[-1]["complete"] or spans[-1]["after_reset"] != after_reset:
                print("FAIL %s: span beat outside a span" % name)
                return False, []
            spans[-1]["beats"].append(int(data, 16))
            spans[-1]["cycles"].append(int(cycle))
            spans[-1]["complete"] = bool(int(last))
            if int(desc, 16) != spans[-1]["desc"]:
                print("FAIL %s: descriptor changed inside span %d" % (name, len(spans) - 1))
                return False, []
    # every segment after the reset arrives, and before it a prefix of the segments
    indices = [span["desc"] & 0xFF for span in spans]
    before = [index for index, span in zip(indices, spans) if not span["after_reset"]]
    after = [index for index, span in zip(indices, spans) if span["after_reset"]]
    expected_after = list(range(reset_at + 1, len(plan))) if reset_at >= 0 else []
    expected_before = list(range(len(before))) if reset_at >= 0 else list(range(len(plan)))
    if before != expected_before or after != expected_after:
        print("FAIL %s: spans of segments %s, then after the reset %s" % (name, before, after))
        return False, []
    if reset_at >= 0:
        print("  reset in segment %d: segments %s left before it, the rest dropped" % (reset_at, before))
    ok = True
    latencies = []
    saturated_bins = saturated_samples = 0
    for index, span in zip(indices, spans):
        segment = plan[index]
        start, length = segment["start"], segment["length"]
        low, high = 2 * start - HALF_TAPS, 2 * (start + length - 1) + HALF_TAPS
        first_beat, last_beat = low // points, high // points
        note = "segment %d (%s, s %d, W %d)" % (index, segment["kind"], start, length)
        if span["desc"] != segment["desc"]:
            print("  %s: descriptor %012x, expected %012x" % (note, span["desc"], segment["desc"]))
            ok = False
        if len(span["beats"]) != last_beat - first_beat + 1:
            print("  %s: %d span beats, expected %d" % (note, len(span["beats"]), last_beat - first_beat + 1))
            ok = False
            continue
        if span["cycles"][-1] - span["cycles"][0] != len(span["cycles"]) - 1:
            print("  %s: span not gap-free" % note)
            ok = False
        expected, u, v = reference(segment["samples"], *segment["table"])
        got = np.concatenate([unpack_span(word, lanes) for word in span["beats"]], axis=1)
        want = expected[:, first_beat * points:(last_beat + 1) * points]
        error = np.abs(got - want)
        for pol in range(2):
            bound = rms_bound(u[pol], v[pol], *segment["table"])
            rms = float(np.sqrt(np.mean(error[pol] ** 2)))
            if rms > bound:
                print("  %s pol %d: RMS error %.3f above the bound %.3f (largest %.2f)"
                      % (note, pol, rms, bound, float(error[pol].max())))
                ok = False
        bank = model.Bank(cd_real=segment["table"][0], cd_imag=segment["table"][1])
        exact = model.equalizer_input(segment["samples"], bank, True)
        exact = (exact[..., 0] + 1j * exact[..., 1])[:, first_beat * points:(last_beat + 1) * points]
        saturated_bins += count_saturated_bins(segment["samples"], *segment["table"])
        saturated_samples += int(np.sum((np.abs(exact.real) == 2048) | (np.abs(exact.imag) == 2048)
                                        | (exact.real == 2047) | (exact.imag == 2047)))
        wrong = int(np.sum(got != exact))
        if wrong:
            pol, sample = [int(v[0]) for v in np.nonzero(got != exact)]
            print("  %s: %d span samples differ from the model, first pol %d sample %d got %s expected %s"
                  % (note, wrong, pol, first_beat * points + sample, got[pol, sample], exact[pol, sample]))
            ok = False
        latencies.append((start, length, span["first_cycle"] - last_cycles[index & 0xFF]))
        print("  %s: span beats %d to %d, RMS error %.3f, largest %.2f, latency %d"
              % (note, first_beat, last_beat, float(np.sqrt(np.mean(error ** 2))),
                 float(error.max()), span["first_cycle"] - last_cycles[index & 0xFF]))
    print("  saturated in the model: %d CD product bins, %d span samples" % (saturated_bins, saturated_samples))
    print("%s %s: %d segments, bit-exact against the model and within the float path's bound"
          % ("PASS" if ok else "FAIL", name, len(plan)))
    return ok, latencies


CASES = [
    # name, segments, gap, segment gap, kinds, windows, rewrite, reset in segment
    ("gaps", 6, 20, 40, ["random", "dispersed", "impulse"], ["default", "random", "largest_start"], None, -1),
    ("back_to_back", 6, 0, 0, ["fullscale", "negative", "random", "zero"],
     ["smallest_start", "random", "default"], None, -1),
    ("rewrite", 14, 5, 3, ["dispersed", "random", "fullscale"], ["random", "default"], (3, 12), -1),
    ("reset", 7, 0, 0, ["random", "dispersed"], ["default", "largest_start", "random"], None, 3),
    ("saturation", 6, 10, 5, ["fullscale", "tone", "negative", "random"], ["smallest_start", "default"], None, -1),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "bceq_dsp", "unit"))
    parser.add_argument("--lanes", type=int, choices=(1, 4), action="append")
    parser.add_argument("--shared", default=os.path.join(ROOT, "rtl", "shared"),
                        help="folder of the shared cores and their shared.f")
    parser.add_argument("--only", help="run only the named case")
    parser.add_argument("--threads", type=int, default=0)
    parser.add_argument("--macros", action="store_true", help="RAMs as the macro models")
    args = parser.parse_args()
    passed = failed = 0
    for lanes in args.lanes or [1, 4]:
        for seed, (name, segments, gap, segment_gap, kinds, windows, rewrite, reset_at) in enumerate(CASES, 1):
            if args.only and args.only != name:
                continue
            if lanes == 4 and rewrite:
                rewrite = (3, 40)
                segments = 44
            label = "%s L%d seed %d" % (name, lanes, seed)
            ok, latencies = run_case(label, lanes, seed, segments, gap, segment_gap, kinds, windows,
                                     rewrite, reset_at, os.path.join(args.work, "%s_l%d%s" % (name, lanes, "_macros" if args.macros else "")),
                                     args.shared, args.threads, args.macros, name == "saturation")
            passed += ok
            failed += not ok
            for start, length, latency in sorted(set(latencies)):
                if (start, length) in ((68, 888), (1022 - max(4, lanes), max(4, lanes))):
                    print("  latency L%d, s %d, W %d: %d cycles from the last input beat to eq_in_first"
                          % (lanes, start, length, latency))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
