"""Self-checks of the equalizer slice models and its generator."""

import os
import sys
import tempfile
import traceback

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import bceq_cd_design as design  # noqa: E402
import bceq_float as flt  # noqa: E402
import bceq_gen as gen  # noqa: E402
import bceq_model as bm  # noqa: E402
from fixed import rne, sat  # noqa: E402

_CACHE = {}


def segments(snr=22.0, count=12, seed=3):
    key = (snr, count, seed)
    if key not in _CACHE:
        _CACHE[key] = gen.slice_segments(gen.Settings(seed=seed, snr_db=snr, segments=count, crosstalk=0.0))
    return _CACHE[key]


def design_bank(matched=True, cd_psnm=3400.0):
    real, imag = design.cd_table(cd_psnm, matched=matched)
    words, count, radius = design.bank_rings(32.0 * design.OUTPUT_GAIN)
    bank = bm.Bank.from_words(design.table_words(real, imag), design.guard(cd_psnm), count, radius, words)
    return bank, (real + 1j * imag) / design.UNIT


def float_rings(bank):
    """The bank's rings and CMA radius in input LSB^2, the float model's units."""
    count = max(1, bank.ring_count)
    scale = design.OUTPUT_GAIN**2
    upper = np.append(bank.threshold[: count - 1] / scale, np.inf)
    return bank.cma_radius / scale, (bank.radius2[:count] / scale, upper)


def complex_of(pairs):
    pairs = np.asarray(pairs)
    return pairs[..., 0] + 1j * pairs[..., 1]


# REFERENCE LOOP
#
# A plain beat-by-beat reading of the Adaptation section, against which the
# grouped loop of the model is held bit for bit.


def reference_equalize(x, taps, modes, bank, adapt, lanes):
    beats = modes.length // lanes
    data = bm.span(x, modes)
    step = modes.step_rde if modes.rde else modes.step_cma
    state = np.asarray(taps, dtype=np.int64).copy()
    pending = []
    ys = []
    saturated = False
    for beat in range(beats):
        block = data[:, beat * lanes : (beat + 1) * lanes][:, None]
        y = bm.filter_outputs(state[None], block)
        e = bm.errors(y, modes, bank)
        ys.append(y[:, 0])
        if adapt:
            pending.append(rne(bm.gradients(e, block)[0], step))
            if beat + 1 >= bm.DELAY and beat + 1 < beats:
                total = state + pending[beat + 1 - bm.DELAY]
                saturated |= bool(np.any((total < -(1 << 23)) | (total >= 1 << 23)))
                state = sat(total, 24)
    return np.concatenate(ys, axis=1), state, saturated


def test_grouped_loop_matches_reference():
    rng = np.random.default_rng(5)
    bank, _ = design_bank()
    for lanes, length, rde, step in ((4, 200, 0, 6), (4, 96, 1, 3), (1, 60, 1, 2), (4, 104, 0, 0)):
        x = rng.integers(-700, 700, size=(2, bm.NFFT, 2))
        taps = bm.reset_taps() + rng.integers(-20000, 20000, size=(2, 2, bm.TAPS, 2))
        if step == 0:
            taps[0, 0, bm.CENTRE, 0] = (1 << 23) - 100  # a tap at the edge of its range
        modes = bm.Modes(cd_en=1, eq_en=1, rde=rde, step_cma=step, step_rde=step, start=70, length=length)
        y, final, _, saturated = bm.equalize(x, taps, modes, bank, True, lanes)
        y_ref, final_ref, saturated_ref = reference_equalize(x, taps, modes, bank, True, lanes)
        assert np.array_equal(y, y_ref), (lanes, length)
        assert np.array_equal(final, final_ref), (lanes, length)
        assert saturated == saturated_ref, (lanes, length)
    assert saturated, "the last case must saturate a tap"


# AGAINST THE FLOAT64 MODEL
#
# Both models run the same segments with the same table, rings and steps
# (step 2^-k in the integer model is 2^-(k + 27) on the float model's raw
# gradient in input LSB). The bit-accurate output must stay within 2.5 LSB RMS
# of 4 times the float output in every segment, its SNR within 0.1 dB, and
# the taps within 0.01.


def test_against_float():
    data = segments()
    bank, table = design_bank()
    radius2, rings = float_rings(bank)
    taps_int, taps_float = bm.reset_taps(), flt.reset_taps()
    for number in range(len(data["samples"])):
        rde = number >= 4
        modes = bm.Modes(cd_en=1, eq_en=1, rde=int(rde), step_cma=8, step_rde=5)
        result = bm.run_segment(data["samples"][number], modes, bank, taps_int)
        taps_int = result.taps
        mode = flt.Mode(rde=rde, mu=2.0 ** -((5 if rde else 8) + 27))
        y, taps_float, _ = flt.run_segment(complex_of(data["samples"][number]), taps_float, mode, table, radius2, rings)
        y_int = complex_of(result.y)
        difference = np.sqrt(np.mean(np.abs(y_int - design.OUTPUT_GAIN * y) ** 2))
        assert difference < 2.5, (number, difference)
        snr_int = flt.snr_db(*flt.segment_powers(y_int, data["symbols"][number], data["phase"][number]))
        snr_float = flt.snr_db(*flt.segment_powers(y, data["symbols"][number], data["phase"][number]))
        assert abs(snr_int - snr_float) < 0.1, (number, snr_int, snr_float)
        assert np.abs(complex_of(taps_int) / bm.TAP_ONE - taps_float).max() < 0.01, number
        assert result.events == 0


def test_frozen_output_against_float():
    data = segments()
    bank, table = design_bank(matched=False)
    radius2, rings = float_rings(bank)
    modes = bm.Modes(cd_en=1, eq_en=1, freeze=1)
    result = bm.run_segment(data["samples"][0], modes, bank, bm.reset_taps())
    y, _, _ = flt.run_segment(complex_of(data["samples"][0]), flt.reset_taps(), flt.Mode(freeze=True), table, radius2, rings)
    difference = np.abs(complex_of(result.y) - design.OUTPUT_GAIN * y)
    assert np.sqrt(np.mean(difference**2)) < 0.8 and difference.max() < 4, difference.max()
    assert np.array_equal(result.taps, bm.reset_taps())


# SPECIAL CASES


def test_zero_input():
    bank, _ = design_bank()
    rng = np.random.default_rng(2)
    taps = bm.reset_taps() + rng.integers(-3000, 3000, size=(2, 2, bm.TAPS, 2))
    for rde in (0, 1):
        modes = bm.Modes(cd_en=1, eq_en=1, rde=rde, step_cma=0, step_rde=0)
        result = bm.run_segment(np.zeros((2, bm.NFFT, 2), dtype=np.int64), modes, bank, taps)
        assert not result.y.any()
        assert np.array_equal(result.taps, taps)
        assert result.epow == 0 and result.events == 0 and result.adapt


def test_bypass_passes_centre_sample():
    # A constant segment goes through both FFTs without a rounding, so
    # the equalizer input is exactly 4 times the sample.
    bank, _ = design_bank()
    taps = bm.reset_taps()
    for value in (-64, -37, 0, 5, 63):
        samples = np.zeros((2, bm.NFFT, 2), dtype=np.int64)
        samples[0, :, 0] = value
        samples[1, :, 1] = -value
        for modes in (bm.Modes(eq_en=0), bm.Modes(eq_en=1, freeze=1)):
            result = bm.run_segment(samples, modes, bank, taps)
            assert np.all(result.y[0, :, 0] == 4 * value) and np.all(result.y[1, :, 1] == -4 * value), value
            assert not result.y[0, :, 1].any() and not result.y[1, :, 0].any()
            assert np.array_equal(result.taps, taps)


def test_bypass_close_to_four_times_input():
    rng = np.random.default_rng(3)
    samples = rng.integers(-128, 128, size=(2, bm.NFFT, 2))
    bank, _ = design_bank()
    modes = bm.Modes(cd_en=0, eq_en=0, start=40, length=960)
    result = bm.run_segment(samples, modes, bank, bm.reset_taps())
    centre = samples[:, 2 * (modes.start + np.arange(modes.length))]
    assert np.abs(result.y - np.clip(4 * centre, -512, 511)).max() <= 1


def test_equalizer_disabled_keeps_taps():
    data = segments()
    bank, _ = design_bank()
    taps = bm.reset_taps()
    taps[0, 1, 3] = (1234, -567)
    modes = bm.Modes(cd_en=1, eq_en=0, step_cma=0)
    result = bm.run_segment(data["samples"][0], modes, bank, taps)
    x = bm.equalizer_input(data["samples"][0], bank, True)
    assert np.array_equal(result.y, sat(x[:, 2 * (modes.start + np.arange(modes.length))], 10))
    assert np.array_equal(result.taps, taps) and not result.adapt
    assert result.epow > 0


def test_full_scale_saturation():
    bank, _ = design_bank()
    # a constant full-scale segment saturates the CD product: V[0] = sat_24(-2^24)
    samples = np.full((2, bm.NFFT, 2), -128, dtype=np.int64)
    result = bm.run_segment(samples, bm.Modes(eq_en=0), bank, bm.reset_taps())
    assert np.all(result.y == -256)
    # broadband full scale through taps of 1.99 saturates the output at 10 bits
    rng = np.random.default_rng(4)
    samples = rng.choice(np.array([-128, 127]), size=(2, bm.NFFT, 2))
    taps = np.zeros((2, 2, bm.TAPS, 2), dtype=np.int64)
    taps[0, 0, bm.CENTRE, 0] = taps[1, 1, bm.CENTRE, 0] = int(1.99 * bm.TAP_ONE)
    result = bm.run_segment(samples, bm.Modes(eq_en=1, freeze=1), bank, taps)
    assert result.y.max() == 511 and result.y.min() == -512
    centre = samples[:, 2 * (68 + np.arange(888))]
    clipped = (np.abs(4 * centre * 1.99) > 520)
    assert np.all(np.abs(result.y[clipped]) >= 511)
    # an update at k = 0 drives taps into their 24-bit limit
    result = bm.run_segment(samples, bm.Modes(eq_en=1, step_cma=0), bank, bm.reset_taps())
    assert result.events & 1 << bm.EV_TAP_SATURATED
    assert result.taps.max() == (1 << 23) - 1 or result.taps.min() == -(1 << 23)


def test_illegal_aborted_and_invalid_do_not_adapt():
    data = segments()
    bank, _ = design_bank()
    adapting = bm.Modes(cd_en=1, eq_en=1, step_cma=8)
    taps = bm.reset_taps()
    cases = [
        (bm.Modes(cd_en=1, eq_en=1, step_cma=8, start=60), True, False, bm.EV_WINDOW_ILLEGAL),
        (adapting, True, True, bm.EV_SEGMENT_ABORTED),
        (adapting, False, False, bm.EV_BANK_INVALID),
    ]
    for modes, valid, aborted, event in cases:
        result = bm.run_segment(data["samples"][0], modes, bank, taps, bank_valid=valid, aborted=aborted)
        assert np.array_equal(result.taps, taps) and not result.adapt
        assert result.events & 1 << event
    frozen = bm.run_segment(data["samples"][0], bm.Modes(cd_en=1, eq_en=1, freeze=1, step_cma=8), bank, taps)
    moving = bm.run_segment(data["samples"][0], adapting, bank, taps)
    assert np.array_equal(frozen.taps, taps) and not np.array_equal(moving.taps, taps)
    # the first DELAY beats of a window use the taps it started with
    assert np.array_equal(frozen.y[:, : bm.DELAY * 4], moving.y[:, : bm.DELAY * 4])


def test_bank_invalid_bypasses_cd():
    data = segments()
    bank, _ = design_bank()
    modes = bm.Modes(cd_en=1, eq_en=0)
    invalid = bm.run_segment(data["samples"][0], modes, bank, bm.reset_taps(), bank_valid=False)
    bypassed = bm.run_segment(data["samples"][0], bm.Modes(cd_en=0, eq_en=0), bank, bm.reset_taps())
    assert np.array_equal(invalid.y, bypassed.y) and not invalid.cd_applied


def test_tap_load():
    data = segments()
    bank, _ = design_bank()
    staged = bm.reset_taps()
    staged[1, 0, 2] = (4000, -4000)
    result = bm.run_segment(data["samples"][0], bm.Modes(cd_en=1, eq_en=1, freeze=1), bank, bm.reset_taps(), load=staged)
    assert np.array_equal(result.taps, staged) and result.events & 1 << bm.EV_LOAD_DONE
    result = bm.run_segment(data["samples"][0], bm.Modes(eq_en=0), bank, bm.reset_taps(), load=staged)
    assert np.array_equal(result.taps, staged)


def test_error_power_threshold():
    data = segments()
    bank, _ = design_bank()
    modes = bm.Modes(cd_en=1, eq_en=1, freeze=1)
    result = bm.run_segment(data["samples"][0], modes, bank, bm.reset_taps())
    assert not result.events & 1 << bm.EV_ERROR_POWER_HIGH
    high = bm.run_segment(data["samples"][0], modes, bank, bm.reset_taps(), threshold=result.epow - 1)
    same = bm.run_segment(data["samples"][0], modes, bank, bm.reset_taps(), threshold=result.epow)
    assert high.events & 1 << bm.EV_ERROR_POWER_HIGH and not same.events & 1 << bm.EV_ERROR_POWER_HIGH


def test_ring_decision():
    bank = bm.Bank(ring_count=3, radius2=np.array([10, 50, 90] + [0] * 13), threshold=np.array([30, 70, 5] + [0] * 13))
    y = np.array([[0, 0], [5, 0], [0, 6], [8, 0], [9, 0], [20, 0]])  # E = 0, 25, 36, 64, 81, 400
    e = bm.errors(y, bm.Modes(rde=1), bank)
    # E < 30 gives ring 0, E < 70 ring 1, and no lower threshold above E gives the last ring
    d = np.array([10, 10 - 25, 50 - 36, 50 - 64, 90 - 81, 90 - 400])
    assert np.array_equal(e[:, 0], sat(rne(y[:, 0] * d, 13), 14)) and np.array_equal(e[:, 1], sat(rne(y[:, 1] * d, 13), 14))
    empty = bm.Bank(ring_count=0, radius2=np.array([77] + [0] * 15), threshold=np.zeros(16, dtype=np.int64))
    assert np.array_equal(bm.errors(y, bm.Modes(rde=1), empty)[:, 0], sat(rne(y[:, 0] * (77 - (y**2).sum(1)), 13), 14))


# FORMATS


def test_beat_packing_round_trip():
    rng = np.random.default_rng(6)
    samples = rng.integers(-128, 128, size=(2, bm.NFFT, 2))
    for lanes in (1, 4):
        lines = bm.pack_input(samples, lanes)
        assert len(lines) == bm.NFFT // (2 * lanes) and len(lines[0]) == 16 * lanes
        assert np.array_equal(bm.unpack_input(lines, lanes), samples)
    # sample 0 of X in bits 15:0, I low; the first Y sample follows the 8 X samples
    word = int(bm.pack_input(samples, 4)[0], 16)
    assert word & 0xFF == samples[0, 0, 0] & 0xFF and word >> 8 & 0xFF == samples[0, 0, 1] & 0xFF
    assert word >> 128 & 0xFF == samples[1, 0, 0] & 0xFF
    y = rng.integers(-512, 512, size=(2, 8, 2))
    word = int(bm.pack_output(y, 4)[0], 16)
    assert word & 0x3FF == y[0, 0, 0] & 0x3FF and word >> 10 & 0x3FF == y[0, 0, 1] & 0x3FF
    assert word >> 80 & 0x3FF == y[1, 0, 0] & 0x3FF


def test_tap_words_round_trip():
    rng = np.random.default_rng(7)
    taps = rng.integers(-(1 << 23), 1 << 23, size=(2, 2, bm.TAPS, 2))
    words = bm.taps_to_words(taps)
    assert np.array_equal(bm.words_to_taps(words | (0x5A << 24) * (words < 1 << 23)), taps)
    # word 22 f + 2 i + c with f = 2 p + q
    assert words[22 * 2 + 2 * 3 + 1] == taps[1, 0, 3, 1] & 0xFFFFFFFF


def test_modes_words():
    modes = bm.Modes(cd_en=1, eq_en=1, rde=1, freeze=0, step_cma=8, step_rde=5, start=68, length=888)
    assert bm.Modes.from_words(modes.ctrl_word(), modes.window_word()) == modes
    assert bm.Modes().window_word() == 0x0378_0044
    assert bm.legal(bm.Modes(), 128) and not bm.legal(bm.Modes(), 136)
    assert bm.possible(bm.Modes(start=3, length=1016), 4) and not bm.possible(bm.Modes(start=3, length=1020), 4)
    assert not bm.possible(bm.Modes(length=890), 4) and bm.possible(bm.Modes(length=890), 1)


# GENERATOR AND DESIGN


def test_cd_table_inverts_channel():
    response = design.cd_response(3400.0)
    real, imag = design.cd_table(3400.0)
    assert np.abs((real + 1j * imag) / design.UNIT * response - 1).max() < 1e-4
    assert design.guard(3400.0) == 128 and design.guard(0.0) == 8


def test_generator_reproducible_and_scaled():
    settings = gen.Settings(seed=11, segments=3, snr_db=16.0)
    first = gen.slice_segments(settings)
    second = gen.slice_segments(settings)
    assert np.array_equal(first["samples"], second["samples"])
    rms = np.sqrt(np.mean(first["samples"].astype(float) ** 2))
    assert abs(rms - 32.0) < 1.5, rms
    # segments 36 windows apart
    assert np.diff(first["offsets"]).tolist() == [2 * 888 * 36] * 2


def test_overlapping_segments_share_samples():
    settings = gen.Settings(seed=12, segments=3, slices=1)
    data = gen.slice_segments(settings)
    step = 2 * settings.length
    assert np.array_equal(data["samples"][0][:, step:], data["samples"][1][:, : bm.NFFT - step])


def test_case_runs():
    with tempfile.TemporaryDirectory() as tmp:
        out, _, _ = gen.generate(gen.parse_args(["--segments", "3", "--out", tmp]))
        with open(os.path.join(out, "expected.hex")) as handle:
            expected = handle.read()
        assert bm.run_case(out) == 3
        with open(os.path.join(out, "expected.hex")) as handle:
            assert handle.read() == expected
        assert len(expected.split()) == 3 * 888 // 4


def main():
    tests = [(name, item) for name, item in sorted(globals().items()) if name.startswith("test_") and callable(item)]
    selected = [t for t in tests if len(sys.argv) < 2 or any(arg in t[0] for arg in sys.argv[1:])]
    failed = 0
    for name, test in selected:
        try:
            test()
            print("PASS %s" % name)
        except Exception:  # noqa: BLE001
            failed += 1
            print("FAIL %s" % name)
            traceback.print_exc()
    print("%d passed, %d failed" % (len(selected) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
