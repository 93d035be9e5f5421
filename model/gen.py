"""Stimulus, channel, coefficient design and case directories for the slice testbench."""

import argparse
import json
import os
import sys
from dataclasses import asdict, dataclass, field, replace

# Small least-squares problems run far slower with a thread pool on a loaded host
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402
import scipy.linalg  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bcpr_model as fixed_model  # noqa: E402
import float_model  # noqa: E402
from bcpr_model import COMPONENTS, NFFT, SUBCARRIERS, Modes  # noqa: E402
from fixed import to_unsigned  # noqa: E402

# REGISTER MAP
REG_ID = 0x00
REG_CTRL = 0x04
REG_WINDOW = 0x08
REG_COMMIT = 0x0C
REG_STATUS = 0x10
REG_EVENTS = 0x14
REG_IRQ_EN = 0x18
REG_CAPTURE = 0x1C
REG_SEG_IN = 0x20
REG_SEG_OUT = 0x24
REG_ACTIVE_CTRL = 0x28
REG_ACTIVE_WINDOW = 0x2C
ID_VALUE = 0x42500100
CTRL_RESET = Modes().ctrl_word()
WINDOW_RESET = Modes().window_word()
C_BASE = 0x10000
D_BASE = 0x20000
P_BASE = 0x30000
CAP_INT_BASE = 0x40000
CAP_EST_BASE = 0x48000

ST_SWAP_PENDING = 1 << 0
ST_SHADOW_BUSY = 1 << 1
ST_ACTIVE_BANK = 1 << 2
ST_BANK_VALID = 1 << 3
ST_CAPTURE_ARMED = 1 << 4
ST_CAPTURE_BUSY = 1 << 5
ST_COMMIT_PENDING = 1 << 6

EV_FRAME_SHORT = 1 << fixed_model.EV_FRAME_SHORT
EV_FRAME_ORPHAN = 1 << fixed_model.EV_FRAME_ORPHAN
EV_WINDOW_ILLEGAL = 1 << fixed_model.EV_WINDOW_ILLEGAL
EV_INT_SAT = 1 << fixed_model.EV_INT_SAT
EV_EST_ZERO = 1 << fixed_model.EV_EST_ZERO
EV_CAPTURE_DONE = 1 << fixed_model.EV_CAPTURE_DONE
EV_BANK_INVALID = 1 << fixed_model.EV_BANK_INVALID

SCENARIOS = [
    "default",
    "stage1_only",
    "stage2_only",
    "back_to_back",
    "short_orphan",
    "int_sat",
    "phases",
    "window_sweep",
    "latency_late",
    "identity",
    "pi_cross",
    "pilot_edges",
    "all_zero",
    "commit_mid",
    "capture",
    "reset_mid",
    "bank_invalid",
    "stale_window",
    "commit_twice",
    "mode_change",
    "random_modes",
    "reset_modes",
    "pstrb",
    "capture_cut",
    "capture_stall",
    "soak",
    "dtable_wait",
]

LAG_SPAN = 250
KNOT_STEP = 5
BAUD = 45e9
LINEWIDTH = 100e3
NLI_RMS = 0.07  # radians


# CONSTELLATION


def maxwell_boltzmann(entropy_bits=2.0):
    """Probabilities of the 8-PAM levels with the requested entropy per dimension."""
    levels = np.arange(-7, 8, 2, dtype=float)
    low, high = 0.0, 1.0
    for _ in range(100):
        rate = 0.5 * (low + high)
        prob = np.exp(-rate * levels**2)
        prob /= prob.sum()
        entropy = -np.sum(prob * np.log2(prob))
        if entropy > entropy_bits:
            low = rate
        else:
            high = rate
    return levels, prob


LEVELS, LEVEL_PROB = maxwell_boltzmann()
LEVEL_RMS = float(np.sqrt(np.sum(LEVEL_PROB * LEVELS**2)))


# CHANNEL


@dataclass
class Channel:
    kernel: np.ndarray  # [s][q][lag + 250], radians per unit of |x|^2 (x = sample / 512)
    rms: float = 115.0  # input units per dimension
    snr_db: float = 16.0
    ici_common: float = 0.06
    ici_own: float = 0.03
    ici_time: float = 300.0
    laser: bool = True
    offset: float = 0.0  # constant phase added to every component
    ramp: float = 0.0  # phase change over 2,048 symbols
    noise: bool = True


def make_kernel(rng, target_rms):
    """Intensity-to-phase response over lags -250..250, 4 x 4, with a reduced DC gain."""
    lags = np.arange(-LAG_SPAN, LAG_SPAN + 1)
    taper = 0.5 + 0.5 * np.cos(np.pi * lags / (LAG_SPAN + 1))
    kernel = np.zeros((SUBCARRIERS, SUBCARRIERS, lags.size))
    for s in range(SUBCARRIERS):
        for q in range(SUBCARRIERS):
            walk = 40.0 * (q - s)
            if s == q:
                width, weight = rng.uniform(3.0, 8.0), 1.0
            else:
                width, weight = rng.uniform(8.0, 25.0), rng.uniform(0.3, 0.6) * rng.choice([-1.0, 1.0])
            near = np.exp(-np.abs(lags - walk) / width)
            broad = np.exp(-np.abs(lags - walk) / 80.0)
            # Most of the mean phase is taken out so that C stays inside its 16-bit range
            kernel[s, q] = weight * (near - 0.7 * broad * near.sum() / broad.sum()) * taper
    quiet = Channel(kernel=kernel, noise=False, laser=False, ici_common=0, ici_own=0)
    probe = make_stream(rng, quiet, 8192, 32, 0, 0, np.zeros(256, dtype=np.int64))
    rms = np.std(probe["phase_nli"], axis=0).mean()
    return kernel * (target_rms / rms)


def lowpass_noise(rng, length, columns, time_constant):
    pole = np.exp(-1.0 / time_constant)
    white = rng.standard_normal((length, columns)) * np.sqrt(1 - pole**2)
    out = np.zeros_like(white)
    state = rng.standard_normal(columns)
    for t in range(length):
        state = pole * state + white[t]
        out[t] = state
    return out


def pilot_table_symbols(entries):
    """Pilot symbols (len, 8) complex unit-amplitude per dimension from table words."""
    return float_model.pilot_symbols(entries)


def make_stream(rng, channel, length, period, first_pilot, pindex, pilot_words, nsub=3, scale_rms=None):
    """Transmit and receive a continuous stream; the pilot grid starts at first_pilot with table entry pindex."""
    rms = channel.rms if scale_rms is None else scale_rms
    amplitude = rms / LEVEL_RMS
    margin = LAG_SPAN
    total = length + 2 * margin
    data = rng.choice(LEVELS, size=(total, COMPONENTS, 2), p=LEVEL_PROB)
    tx = amplitude * (data[..., 0] + 1j * data[..., 1])
    times = np.arange(total) - margin
    pilot = (times >= first_pilot) & ((times - first_pilot) % period == 0)
    numbers = (times[pilot] - first_pilot) // period
    entries = np.asarray(pilot_words, dtype=np.int64)[(pindex + numbers) % 256] & 0xFFFF
    tx[pilot] = rms * pilot_table_symbols(entries)
    tx[:, ~fixed_model.active_mask(nsub)] = 0

    power = np.abs(tx / 512.0) ** 2
    intensity = power[:, 0::2] + power[:, 1::2]
    phase_nli = np.zeros((length, SUBCARRIERS))
    for s in range(SUBCARRIERS):
        for q in range(SUBCARRIERS):
            phase_nli[:, s] += np.convolve(intensity[:, q], channel.kernel[s, q], mode="valid")
    phase = phase_nli.copy()
    if channel.ici_common or channel.ici_own:
        common = lowpass_noise(rng, length, 1, channel.ici_time) * channel.ici_common
        own = lowpass_noise(rng, length, SUBCARRIERS, channel.ici_time) * channel.ici_own
        phase += common + own
    if channel.laser:
        step = np.sqrt(2 * np.pi * LINEWIDTH / BAUD)
        phase += np.cumsum(rng.standard_normal(length) * step)[:, None] + rng.uniform(-np.pi, np.pi)
    phase += channel.offset + channel.ramp * np.arange(length)[:, None] / NFFT

    tx = tx[margin : margin + length]
    pilot = pilot[margin : margin + length]
    rx = tx * np.exp(1j * np.repeat(phase, 2, axis=1))
    if channel.noise:
        signal = np.mean(np.abs(tx[:, fixed_model.active_mask(nsub)]) ** 2)
        sigma = np.sqrt(signal / 10 ** (channel.snr_db / 10) / 2)
        rx = rx + sigma * (rng.standard_normal(rx.shape) + 1j * rng.standard_normal(rx.shape))
    samples = np.stack([np.round(rx.real), np.round(rx.imag)], axis=-1)
    samples = np.clip(samples, -512, 511).astype(np.int64)
    samples[:, ~fixed_model.active_mask(nsub)] = 0
    return {"tx": tx, "rx": samples, "pilot": pilot, "phase": phase, "phase_nli": phase_nli}


def cut_segment(stream, offset, first_pilot, pindex, period):
    """Segment of a stream at offset; returns samples, tx, pilot mask, PHASE and PINDEX."""
    phase = (first_pilot - offset) % period
    number = (offset + phase - first_pilot) // period
    return {
        "rx": stream["rx"][offset : offset + NFFT],
        "tx": stream["tx"][offset : offset + NFFT],
        "pilot": stream["pilot"][offset : offset + NFFT],
        "phase_true": stream["phase"][offset : offset + NFFT],
        "phase": int(phase),
        "pindex": int((pindex + number) % 256),
    }


# COEFFICIENT DESIGN


def knot_basis():
    """Piecewise-linear hat functions over the lags, one every KNOT_STEP."""
    lags = np.arange(-LAG_SPAN, LAG_SPAN + 1)
    knots = np.arange(-LAG_SPAN, LAG_SPAN + 1, KNOT_STEP)
    return np.maximum(0.0, 1.0 - np.abs(lags[None, :] - knots[:, None]) / KNOT_STEP)


def design_c(rng, channel, nsub, rows=12000):
    """Least-squares time-domain response per output subcarrier, returned as C table words."""
    stream = make_stream(rng, channel, rows + 2 * LAG_SPAN, 32, 0, 0, rng.integers(0, 1 << 16, 256), nsub)
    samples = stream["rx"].astype(float) / 512.0
    power = samples[..., 0] ** 2 + samples[..., 1] ** 2
    intensity = power[:, 0::2] + power[:, 1::2]
    basis = knot_basis()
    columns = []
    for q in range(SUBCARRIERS):
        for hat in basis:
            columns.append(np.convolve(intensity[:, q], hat, mode="valid"))
    matrix = np.stack(columns, axis=1)
    target = stream["phase_nli"][LAG_SPAN : LAG_SPAN + matrix.shape[0]]
    weights, *_ = scipy.linalg.lstsq(matrix, target, lapack_driver="gelsy")
    weights = weights.reshape(SUBCARRIERS, basis.shape[0], SUBCARRIERS)  # [t][knot][s]
    response = np.einsum("tjs,jl->stl", weights, basis)  # radians per unit intensity
    return c_words_from_response(response)


def c_words_from_response(response):
    """Time response [s][t][lag] in radians per unit intensity to table words."""
    # theta in radians is pi / 256 times the response applied to the intensity
    scaled = response * 256.0 / np.pi
    circular = np.zeros((SUBCARRIERS, SUBCARRIERS, NFFT))
    lags = np.arange(-LAG_SPAN, LAG_SPAN + 1)
    circular[:, :, lags % NFFT] = scaled
    spectrum = np.fft.fft(circular, axis=2)  # [s][t][k]
    coef = np.clip(np.round(spectrum * 128.0), -32768, 32767)
    words = np.zeros((1024, 4, 4), dtype=np.int64)
    real = to_unsigned(coef.real.astype(np.int64), 16)
    imag = to_unsigned(coef.imag.astype(np.int64), 16)
    for k in range(1, 1024):
        words[k] = real[:, :, k] | imag[:, :, k] << 16
    words[0] = real[:, :, 0] | real[:, :, 1024] << 16
    return words.reshape(-1)


def window_for(modes_period, nd, stage1=True, stage2=True):
    """Start and length legal for every phase, used for tiled streams."""
    if stage2:
        half = (nd - 1) // 2
        start = -(-(250 + half * modes_period + modes_period // 2 - 1) // 4) * 4
        last = 1797 - modes_period // 2 - half * modes_period
        return start, (last - start + 1) // 4 * 4
    return 252, 1544


def design_d(rng, channel, modes, c_words, pilot_words, segments=16, gain=8192.0):
    """Least-squares Wiener taps per offset row and output component, returned as D words."""
    period = modes.period
    half = (modes.nd - 1) // 2
    step = modes.length
    first_pilot = int(rng.integers(0, period))
    stream = make_stream(rng, channel, step * segments + NFFT, period, first_pilot, 0, pilot_words, modes.nsub)
    spectrum = float_model.c_spectrum(c_words)
    rows_v = [[] for _ in range(period)]
    rows_t = [[] for _ in range(period)]
    for index in range(segments):
        seg = cut_segment(stream, index * step, first_pilot, 0, period)
        x = (seg["rx"][..., 0] + 1j * seg["rx"][..., 1]).astype(complex)
        if modes.s1:
            angle = float_model.stage1_angle(x, spectrum)
        else:
            angle = np.zeros((NFFT, SUBCARRIERS))
        y = 4.0 * x * np.exp(-1j * np.repeat(angle, 2, axis=1))
        residual = np.repeat(seg["phase_true"] - angle, 2, axis=1)
        phase = seg["phase"]
        last_n = (NFFT - 1 - phase) // period
        pilots = np.arange(0, last_n + 1)
        entries = np.asarray(pilot_words)[(seg["pindex"] + pilots) % 256] & 0xFFFF
        v = y[phase + pilots * period] * np.conj(pilot_table_symbols(entries))
        window = np.arange(modes.start, modes.start + modes.length)
        centre = fixed_model.nearest_pilot(window, phase, period)
        row = window - fixed_model.pilot_position(centre, phase, period) + period // 2
        for r in range(period):
            pick = row == r
            gathered = np.stack([v[centre[pick] + j] for j in range(-half, half + 1)], axis=2)  # [K][c'][j]
            rows_v[r].append(gathered.reshape(gathered.shape[0], -1))
            rows_t[r].append(gain * np.exp(1j * residual[window[pick]]))
    taps = np.zeros((32, COMPONENTS, COMPONENTS, 5))
    for r in range(period):
        regress = np.concatenate(rows_v[r])
        target = np.concatenate(rows_t[r])
        matrix = np.concatenate([regress.real, regress.imag])
        rhs = np.concatenate([target.real, target.imag])
        solution, *_ = scipy.linalg.lstsq(matrix, rhs, lapack_driver="gelsy")
        taps[r, :, :, 2 - half : 3 + half] = solution.reshape(COMPONENTS, 2 * half + 1, COMPONENTS).transpose(2, 0, 1)
    return d_words_from_taps(taps)


def d_words_from_taps(taps):
    coef = np.clip(np.round(taps * 16384.0), -32768, 32767).astype(np.int64)
    words = np.zeros((32, 8, 8, 8), dtype=np.int64)
    words[..., :5] = to_unsigned(coef, 16)
    return words.reshape(-1)


def identity_d_words():
    taps = np.zeros((32, COMPONENTS, COMPONENTS, 5))
    for c in range(COMPONENTS):
        taps[:, c, c, 2] = 1.0
    return d_words_from_taps(taps)


# CASE BUILDER


@dataclass
class Bank:
    c: np.ndarray = field(default_factory=lambda: np.zeros(16384, dtype=np.int64))
    d: np.ndarray = field(default_factory=lambda: np.zeros(16384, dtype=np.int64))
    pilot: np.ndarray = field(default_factory=lambda: np.zeros(256, dtype=np.int64))
    known_c: np.ndarray = field(default_factory=lambda: np.zeros(16384, dtype=bool))
    known_d: np.ndarray = field(default_factory=lambda: np.zeros(16384, dtype=bool))
    known_pilot: np.ndarray = field(default_factory=lambda: np.zeros(256, dtype=bool))


class CaseBuilder:
    """Keeps the scenario commands and the register, bank and capture state the specification implies."""

    def __init__(self, lanes, rng):
        self.lanes = lanes
        self.rng = rng
        self.commands = []
        self.inputs = []
        self.segments = []
        self.results = []
        self.float_z = []
        self.tx = []
        self.mask = []
        self.table_sets = []
        self.banks = [Bank(), Bank()]
        self.preloaded = False
        self.tail_from = None
        self.reset_state()

    # CONTROL STATE

    def reset_state(self):
        self.staged = Modes()
        self.committed = Modes()
        self.pending = None
        self.active = 0
        self.bank_valid = False
        self.current_set = None
        self.events = 0
        self.capture_armed = False
        self.in_flight = False
        self.unadmitted = None
        self.open_short = False
        self.seg_in = 0

    def comment(self, text):
        self.commands.append("# " + text)

    def status(self):
        value = self.active * ST_ACTIVE_BANK
        value |= ST_BANK_VALID if self.bank_valid else 0
        value |= ST_CAPTURE_ARMED if self.capture_armed else 0
        if self.pending is not None:
            value |= ST_COMMIT_PENDING
            value |= ST_SWAP_PENDING if self.pending[1] else 0
        return value

    # APB

    def write(self, address, data, error=0, strobes=0xF):
        line = "apb_write %05x %08x %d" % (address, data & 0xFFFFFFFF, error)
        self.commands.append(line if strobes == 0xF else line + " %x" % strobes)

    def read(self, address, data, mask=0xFFFFFFFF, error=0):
        self.commands.append("apb_read %05x %08x %08x %d" % (address, data & mask, mask, error))

    def stage(self, modes, ctrl_extra=0, window_extra=0):
        self.write(REG_CTRL, modes.ctrl_word() | ctrl_extra)
        self.write(REG_WINDOW, modes.window_word() | window_extra)
        self.staged = replace(modes)

    def settle_admission(self):
        """Block until the last queued segment was admitted so that a commit lands after it."""
        if self.unadmitted is not None:
            self.commands.append("wait_sent %d 4" % self.unadmitted)
            self.unadmitted = None

    def commit(self, swap, expect_error=None):
        self.settle_admission()
        window_ok = (
            4 <= self.staged.length <= 1548 and self.staged.length % 4 == 0 and self.staged.start + self.staged.length <= 2048
        )
        refused = not window_ok or self.pending is not None
        if expect_error is not None:
            assert expect_error == refused
        self.write(REG_COMMIT, 1 | (2 if swap else 0), 1 if refused else 0)
        if not refused:
            self.pending = (replace(self.staged), swap)
        return refused

    def apply(self, modes):
        """Stage and commit modes for the next segment unless exactly these are already pending."""
        if self.pending is not None:
            assert self.pending[0] == modes, "a different commit is still pending"
            return
        self.stage(modes)
        self.commit(swap=False, expect_error=False)

    def wait_done(self):
        self.commands.append("wait_done")
        self.in_flight = False
        self.unadmitted = None

    def check_events(self):
        self.commands.append("check_events %02x" % self.events)
        self.events = 0

    def check_status(self, mask=0x7F):
        self.read(REG_STATUS, self.status(), mask)

    def check_counters(self):
        self.read(REG_SEG_IN, self.seg_in)
        self.read(REG_SEG_OUT, self.seg_in)

    # TABLES

    def load_tables(self, c_words, d_words, pilot_words, d_rows=32, upper_noise=False, verify=8):
        if self.in_flight:
            self.wait_done()
        assert self.pending is None or not self.pending[1]
        bank = self.banks[1 - self.active]
        # The first load of a case leaves out words that the bank already holds
        # from an earlier case of the same simulation, except the writes with
        # noise in the upper half, which check that it is ignored.
        held = self.preloaded
        self.preloaded = False
        for index, word in enumerate(c_words):
            if not (held and bank.known_c[index] and bank.c[index] == int(word)):
                self.write(C_BASE + 4 * index, int(word))
        bank.c[:] = c_words
        bank.known_c[:] = True
        d_index = np.arange(16384).reshape(32, 8, 8, 8)[:d_rows, :, :, :5].reshape(-1)
        for index in d_index:
            extra = int(self.rng.integers(1, 1 << 16)) << 16 if upper_noise and index % 7 == 0 else 0
            value = int(d_words[index]) & 0xFFFF
            if extra or not (held and bank.known_d[index] and bank.d[index] == value):
                self.write(D_BASE + 4 * int(index), int(d_words[index]) | extra)
        bank.d[d_index] = np.asarray(d_words)[d_index] & 0xFFFF
        bank.known_d[d_index] = True
        for index, word in enumerate(pilot_words):
            extra = int(self.rng.integers(1, 1 << 16)) << 16 if upper_noise else 0
            value = int(word) & 0xFFFF
            if extra or not (held and bank.known_pilot[index] and bank.pilot[index] == value):
                self.write(P_BASE + 4 * index, value | extra)
        bank.pilot[:] = np.asarray(pilot_words) & 0xFFFF
        bank.known_pilot[:] = True
        self.verify_shadow(verify)

    def verify_shadow(self, count):
        bank = self.banks[1 - self.active]
        for index in self.rng.choice(np.flatnonzero(bank.known_c), min(count, bank.known_c.sum()), replace=False):
            self.read(C_BASE + 4 * int(index), int(bank.c[index]))
        for index in self.rng.choice(np.flatnonzero(bank.known_d), min(count, bank.known_d.sum()), replace=False):
            self.read(D_BASE + 4 * int(index), int(bank.d[index]))
        for index in self.rng.choice(np.flatnonzero(bank.known_pilot), min(count, bank.known_pilot.sum()), replace=False):
            self.read(P_BASE + 4 * int(index), int(bank.pilot[index]))

    # SEGMENTS

    def admit(self):
        if self.pending is not None:
            modes, swap = self.pending
            self.committed = modes
            if swap:
                self.active ^= 1
                self.bank_valid = True
                bank = self.banks[self.active]
                self.table_sets.append({"c": bank.c.copy(), "d": bank.d.copy(), "pilot": bank.pilot.copy()})
                self.current_set = len(self.table_sets) - 1
            self.pending = None
        return self.committed

    def send(self, seg, nsym=NFFT, phase=None, pindex=None, measured=True):
        """Queue a segment; seg holds rx (2048, 8, 2), tx (2048, 8) and the pilot mask."""
        index = len(self.segments)
        phase = seg["phase"] if phase is None else phase
        pindex = seg["pindex"] if pindex is None else pindex
        if self.open_short:
            self.events |= EV_FRAME_SHORT
        modes = self.admit()
        aborted = nsym < NFFT
        block = np.zeros((NFFT, COMPONENTS, 2), dtype=np.int64)
        block[:nsym] = seg["rx"][:nsym]
        tables = self.table_sets[self.current_set] if self.bank_valid else None
        result = fixed_model.run_segment(block, modes, pindex, phase, aborted, self.bank_valid, tables, self.lanes)
        z_float = float_model.run_segment(block, modes, pindex, phase, aborted, self.bank_valid, tables, self.lanes)
        self.events |= result.events
        captured = False
        if self.capture_armed and not aborted:
            captured = True
            self.capture_armed = False
            self.events |= EV_CAPTURE_DONE
        window = slice(modes.start, modes.start + modes.length)
        mask = np.repeat(~result.flags[:, None], COMPONENTS, axis=1) & ~seg["pilot"][window][:, None]
        mask &= fixed_model.active_mask(modes.nsub)[None, :]
        # only segments that some stage processed measure the accuracy
        if aborted or not (result.stage1 or result.stage2) or not measured:
            mask[:] = False
        self.segments.append(
            {
                "index": index,
                "nsym": nsym,
                "pindex": int(pindex),
                "phase": int(phase),
                "modes": asdict(modes),
                "aborted": aborted,
                "bank_valid": self.bank_valid,
                "tables": self.current_set if self.bank_valid else None,
                "captured": captured,
                "legal": result.legal,
                "stage1": result.stage1,
                "stage2": result.stage2,
            }
        )
        self.results.append(result)
        self.float_z.append(z_float)
        self.tx.append(4.0 * seg["tx"][window])
        self.mask.append(mask)
        self.inputs.append(block[:nsym])
        self.commands.append("send %d %d %d %d" % (index, pindex, phase, nsym))
        self.seg_in += 1
        self.unadmitted = index
        self.in_flight = True
        self.open_short = aborted
        return result

    def orphan(self, beats):
        assert not self.open_short
        self.commands.append("orphan %d" % beats)
        self.events |= EV_FRAME_ORPHAN

    def reset(self, cycles=4):
        self.commands.append("reset %d" % cycles)
        self.reset_state()
        self.tail_from = len(self.segments)

    # BANKS ACROSS CASES
    # Reset keeps the tables, so a case that follows another in one simulation
    # starts from the banks that one left.

    def save_banks(self, path):
        arrays = {}
        for number, bank in enumerate(self.banks):
            for name in ("c", "d", "pilot", "known_c", "known_d", "known_pilot"):
                arrays["%s%d" % (name, number)] = getattr(bank, name)
        np.savez_compressed(path, **arrays)

    def load_banks(self, path):
        with np.load(path) as arrays:
            for number, bank in enumerate(self.banks):
                for name in ("c", "d", "pilot", "known_c", "known_d", "known_pilot"):
                    setattr(bank, name, arrays["%s%d" % (name, number)].copy())
        self.preloaded = True

    # OUTPUT

    def write_case(self, out_dir, meta):
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, "scenario.txt"), "w") as handle:
            handle.write("\n".join(self.commands) + "\n")
        lines = []
        for block in self.inputs:
            lines += fixed_model.pack_input(block)
        with open(os.path.join(out_dir, "input.hex"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        with open(os.path.join(out_dir, "windows.txt"), "w") as handle:
            for segment in self.segments:
                handle.write("%d %d\n" % (segment["index"], segment["modes"]["length"]))
        with open(os.path.join(out_dir, "segments.json"), "w") as handle:
            json.dump({"lanes": self.lanes, "table_sets": len(self.table_sets), "segments": self.segments}, handle, indent=1)
        arrays = {}
        for index, tables in enumerate(self.table_sets):
            for name in ("c", "d", "pilot"):
                arrays["%s%d" % (name, index)] = tables[name]
        np.savez_compressed(os.path.join(out_dir, "tables.npz"), **arrays)
        self.save_banks(os.path.join(out_dir, "banks.npz"))
        tx = np.concatenate(self.tx) if self.tx else np.zeros((0, COMPONENTS), dtype=complex)
        mask = np.concatenate(self.mask) if self.mask else np.zeros((0, COMPONENTS), dtype=bool)
        np.savez_compressed(os.path.join(out_dir, "transmitted.npz"), tx=tx, mask=mask)

        z_lines = []
        y_lines = []
        for result in self.results:
            z_lines += fixed_model.pack_output(result.z, result.flags)
            y_lines += fixed_model.pack_output(result.y, result.flags)
        with open(os.path.join(out_dir, "expected.hex"), "w") as handle:
            handle.write("".join(line + "\n" for line in z_lines))
        with open(os.path.join(out_dir, "expected_y.hex"), "w") as handle:
            handle.write("".join(line + "\n" for line in y_lines))
        int_words, est_words = fixed_model.capture_words({"segments": self.segments}, self.results)
        with open(os.path.join(out_dir, "capture_int.hex"), "w") as handle:
            handle.write("".join("xxxxxxxx\n" if w is None else "%08x\n" % w for w in int_words))
        with open(os.path.join(out_dir, "capture_est.hex"), "w") as handle:
            handle.write("".join("xxxxxxxx\n" if w is None else "%08x\n" % w for w in est_words))

        fixed_z = np.concatenate([r.z[..., 0] + 1j * r.z[..., 1] for r in self.results]) if self.results else tx
        float_z = np.concatenate(self.float_z) if self.float_z else tx
        meta = dict(meta)
        meta["lanes"] = self.lanes
        meta["float_snr_db"] = "%.4f" % float_model.snr_db(float_z, tx, mask)
        meta["fixed_snr_db"] = "%.4f" % float_model.snr_db(fixed_z.astype(complex), tx, mask)
        meta["symbols"] = len(z_lines)
        if self.tail_from is not None:
            tail = sum(len(r.z) for r in self.results[self.tail_from :])
            meta["snr_tail_symbols"] = tail
            meta["float_snr_tail_db"] = "%.4f" % float_model.snr_db(float_z[-tail:], tx[-tail:], mask[-tail:])
        with open(os.path.join(out_dir, "meta.txt"), "w") as handle:
            for key, value in meta.items():
                handle.write("%s %s\n" % (key, value))
        return meta


# SCENARIOS


class Context:
    """Channel, tables and segment sources shared by the scenario builders."""

    def __init__(self, args):
        self.args = args
        self.period = args.pilot_period
        self.nd = args.nd
        self.nsub = args.subcarriers - 1
        start, length = window_for(self.period, self.nd)
        self.modes = Modes(s1=1, s2=1, nsub=self.nsub, p32=int(self.period == 32), nd5=int(self.nd == 5), start=start, length=length)
        self.data_rng = np.random.default_rng([args.seed, 4])
        # The channel and the tables designed for it follow the table seed, so
        # that tests sharing it can share one table load.
        self.table_seed = args.seed if args.table_seed is None else args.table_seed
        channel_rng = np.random.default_rng([self.table_seed, 1])
        self.channel = Channel(kernel=make_kernel(channel_rng, NLI_RMS), snr_db=args.snr)
        cached = None
        if args.table_cache:
            cached = os.path.join(
                args.table_cache,
                "tables_%d_%d_%d_%d_%s.npz" % (self.table_seed, args.subcarriers, self.period, self.nd, repr(float(args.snr))),
            )
        if cached and os.path.exists(cached):
            with np.load(cached) as arrays:
                self.pilot_words = arrays["pilot"]
                self.c_words = arrays["c"]
                self.d_words = arrays["d"]
            return
        table_rng = np.random.default_rng([self.table_seed, 3])
        self.pilot_words = table_rng.integers(0, 1 << 16, 256)
        design_rng = np.random.default_rng([self.table_seed, 2])
        self.c_words = design_c(design_rng, self.channel, self.nsub)
        self.d_words = design_d(design_rng, self.channel, self.modes, self.c_words, self.pilot_words)
        if cached:
            os.makedirs(args.table_cache, exist_ok=True)
            partial = "%s.%d.npz" % (cached[: -len(".npz")], os.getpid())
            np.savez(partial, pilot=self.pilot_words, c=self.c_words, d=self.d_words)
            os.replace(partial, cached)

    def tile(self, modes, count, channel=None, scale_rms=None):
        """Consecutive segments of one stream whose windows tile it."""
        channel = channel or self.channel
        period = modes.period
        first_pilot = int(self.data_rng.integers(0, period))
        pindex = int(self.data_rng.integers(0, 256))
        length = modes.length * (count - 1) + NFFT
        stream = make_stream(self.data_rng, channel, length, period, first_pilot, pindex, self.pilot_words, modes.nsub, scale_rms)
        return [cut_segment(stream, j * modes.length, first_pilot, pindex, period) for j in range(count)]

    def single(self, modes, phase, pindex=None, channel=None):
        """An independent segment whose first pilot sits at PHASE."""
        channel = channel or self.channel
        pindex = int(self.data_rng.integers(0, 256)) if pindex is None else pindex
        stream = make_stream(self.data_rng, channel, NFFT, modes.period, phase, pindex, self.pilot_words, modes.nsub)
        return {
            "rx": stream["rx"],
            "tx": stream["tx"],
            "pilot": stream["pilot"],
            "phase_true": stream["phase"],
            "phase": int(phase),
            "pindex": pindex,
        }


def reset_checks(b):
    b.comment("reset values")
    b.read(REG_ID, ID_VALUE)
    b.read(REG_STATUS, 0)
    b.read(REG_CTRL, CTRL_RESET)
    b.read(REG_WINDOW, WINDOW_RESET)
    b.read(REG_ACTIVE_CTRL, CTRL_RESET)
    b.read(REG_ACTIVE_WINDOW, WINDOW_RESET)
    b.read(REG_EVENTS, 0)
    b.read(REG_IRQ_EN, 0)
    b.read(REG_SEG_IN, 0)
    b.read(REG_SEG_OUT, 0)


def prologue(b, ctx, modes, c_words=None, d_words=None, upper_noise=False):
    reset_checks(b)
    b.comment("tables into the shadow bank, then a swap")
    b.load_tables(ctx.c_words if c_words is None else c_words, ctx.d_words if d_words is None else d_words, ctx.pilot_words, upper_noise=upper_noise)
    b.stage(modes)
    b.commit(swap=True, expect_error=False)
    b.check_status()


def finish(b):
    b.wait_done()
    b.check_events()
    b.check_status()
    b.check_counters()


def apb_checks(b, modes):
    b.comment("address map and access errors")
    for address in (0x00030, 0x0FFFC, 0x20014, 0x2001C, 0x30400, 0x44000, 0x47FFC, 0x49000, 0x50000, 0xFFFFC):
        b.read(address, 0, 0xFFFFFFFF, 1)
        b.write(address, 0x12345678, 1)
    for address in (REG_ID, REG_STATUS, REG_SEG_IN, REG_SEG_OUT, REG_ACTIVE_CTRL, REG_ACTIVE_WINDOW, CAP_INT_BASE, CAP_EST_BASE + 4):
        b.write(address, 0xFFFFFFFF, 1)
    b.read(REG_ID, ID_VALUE)
    b.read(REG_COMMIT, 0)
    b.read(REG_CAPTURE, 0)
    b.write(REG_IRQ_EN, 0xFFFFFFFF)
    b.read(REG_IRQ_EN, 0x7F)
    b.write(REG_IRQ_EN, 0)
    b.read(REG_IRQ_EN, 0)
    b.write(REG_CTRL, 0xFFFFFFC0 | modes.ctrl_word())
    b.read(REG_CTRL, modes.ctrl_word())
    b.write(REG_WINDOW, 0xF800F800 | modes.window_word())
    b.read(REG_WINDOW, modes.window_word())
    b.staged = replace(modes)
    b.write(REG_EVENTS, 0)
    b.comment("refused commits")
    for start, length in ((250, 0), (250, 1552), (250, 6), (1000, 1052), (2047, 4)):
        b.stage(replace(modes, start=start, length=length))
        b.commit(swap=False, expect_error=True)
    b.stage(modes)
    b.check_status()


def scenario_default(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes, upper_noise=True)
    for seg in ctx.tile(modes, count):
        b.send(seg)
    b.settle_admission()
    b.read(REG_ACTIVE_CTRL, modes.ctrl_word())
    b.read(REG_ACTIVE_WINDOW, modes.window_word())
    finish(b)
    b.verify_shadow(4)
    apb_checks(b, modes)


def scenario_stages(b, ctx, count, stage1, stage2):
    start, length = window_for(ctx.period, ctx.nd, stage1, stage2)
    modes = replace(ctx.modes, s1=stage1, s2=stage2, start=start, length=length)
    d_words = ctx.d_words
    if not stage1:
        # the Wiener taps are trained on what stage 2 will see, here the raw phase
        d_words = design_d(np.random.default_rng([ctx.table_seed, 6]), ctx.channel, modes, ctx.c_words, ctx.pilot_words)
    prologue(b, ctx, modes, d_words=d_words)
    channel = ctx.channel
    if not stage2:
        # without stage 2 nothing tracks the laser or the slow phase, so the stream has neither
        channel = replace(channel, laser=False, ici_common=0.0, ici_own=0.0)
    for seg in ctx.tile(modes, count, channel=channel):
        b.send(seg)
    finish(b)


def scenario_back_to_back(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    for seg in ctx.tile(modes, max(count, 24)):
        b.send(seg)
    finish(b)


def scenario_short_orphan(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    cuts = [NFFT, 1024, NFFT, "orphan", 4, NFFT, 2044, NFFT, 8, 4, NFFT, "orphan", NFFT]
    segs = iter(ctx.tile(modes, sum(1 for c in cuts if c != "orphan")))
    for cut in cuts:
        if cut == "orphan":
            b.orphan(int(ctx.data_rng.integers(1, 9)))
        else:
            b.send(next(segs), nsym=cut)
    finish(b)


def sum_of_squares(total):
    """Four samples in the 10-bit range whose squares add up to total."""
    for a in range(511, 300, -1):
        for b in range(a, 300, -1):
            for c in range(b, 250, -1):
                rest = total - a * a - b * b - c * c
                if rest < 0:
                    continue
                d = int(round(np.sqrt(rest)))
                if d * d == rest and d <= 511:
                    return [a, -b, c, -d]
    raise ValueError(total)


def scenario_int_sat(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    b.comment("full-scale input")
    # Output saturation makes these differ from the float model by design, so they are not measured
    for seg in ctx.tile(modes, max(2, count // 2), scale_rms=330.0):
        b.send(seg, measured=False)
    b.wait_done()
    b.check_events()
    b.comment("intensity just at the limit, then just past it")
    for total in (16 * 32767, 16 * 32767 + 8):
        seg = ctx.tile(modes, 1)[0]
        block = seg["rx"].copy()
        power = (block.astype(np.int64) ** 2).reshape(NFFT, SUBCARRIERS, 4).sum(axis=2)
        if power.max() > 16 * 32767:
            block = block // 2
        values = sum_of_squares(total)
        block[100, 0:2, :] = np.array(values).reshape(2, 2)
        seg = dict(seg, rx=block)
        b.send(seg)
        b.wait_done()
        b.check_events()


def scenario_phases(b, ctx, count):
    prologue(b, ctx, replace(ctx.modes, start=300, length=1440))
    for period, phases in ((ctx.period, range(32)), (48 - ctx.period, range(0, 32, 3))):
        modes = replace(ctx.modes, p32=int(period == 32), start=300, length=1440)
        b.apply(modes)
        for phase in phases:
            b.send(ctx.single(modes, phase))
        b.wait_done()
        b.check_events()
    b.check_status()


def scenario_window_sweep(b, ctx, count):
    windows = [(250, 4), (250, 1548), (1794, 4), (1796, 4), (400, 1000), (1000, 800), (300, 1440), (500, 1548), (0, 1548), (333, 1388), (2044, 4), (0, 4)]
    sweep = []
    for index, (start, length) in enumerate(windows):
        stage1, stage2 = (1, 1) if index % 3 else (1, 0)
        sweep.append(replace(ctx.modes, start=start, length=length, s1=stage1, s2=stage2))
    prologue(b, ctx, sweep[0])
    for current in sweep:
        b.apply(current)
        b.send(ctx.single(current, int(ctx.data_rng.integers(0, current.period))))
        b.settle_admission()
        b.read(REG_ACTIVE_WINDOW, current.window_word())
        b.read(REG_ACTIVE_CTRL, current.ctrl_word())
    finish(b)


def scenario_latency_late(b, ctx, count):
    modes = replace(ctx.modes, p32=1, nd5=1, start=1296, length=444)
    prologue(b, ctx, modes)
    for _ in range(max(4, count // 4)):
        b.send(ctx.single(modes, 28))
    finish(b)


def scenario_identity(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes, c_words=np.zeros(16384, dtype=np.int64), d_words=identity_d_words())
    quiet = replace(ctx.channel, kernel=np.zeros_like(ctx.channel.kernel), ici_common=0, ici_own=0, laser=False)
    for seg in ctx.tile(modes, count, channel=quiet):
        rx = seg["rx"].copy()
        scale = int(ctx.data_rng.integers(20, 200))
        symbols = np.round(seg["tx"][seg["pilot"]] / (np.abs(seg["tx"][seg["pilot"]].real).max() + 1e-9))
        rx[seg["pilot"], :, 0] = scale * symbols.real.astype(np.int64)
        rx[seg["pilot"], :, 1] = scale * symbols.imag.astype(np.int64)
        rx[:, ~fixed_model.active_mask(modes.nsub)] = 0
        result = b.send(dict(seg, rx=rx))
        window = slice(modes.start, modes.start + modes.length)
        assert np.array_equal(result.z, 4 * rx[window]), "identity tables must give 4x"
    finish(b)


def scenario_pi_cross(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    crossing = replace(ctx.channel, offset=np.pi - 1.0, ramp=0.6)
    for seg in ctx.tile(modes, max(6, count // 2), channel=crossing):
        b.send(seg)
    finish(b)


def scenario_pilot_edges(b, ctx, count):
    cases = [
        (32, 5, 26, 300, True),
        (32, 5, 26, 296, False),
        (32, 5, 5, 348, True),
        (32, 5, 5, 352, False),
        (16, 3, 10, 260, True),
        (16, 3, 10, 256, False),
        (16, 3, 5, 388, True),
        (16, 3, 5, 392, False),
    ]
    prologue(b, ctx, replace(ctx.modes, p32=1, nd5=1, start=300, length=1400))
    for period, nd, phase, start, legal in cases:
        modes = replace(ctx.modes, p32=int(period == 32), nd5=int(nd == 5), start=start, length=1400)
        assert fixed_model.legality(modes, phase) == legal
        b.apply(modes)
        b.send(ctx.single(modes, phase))
    b.comment("stage 1 alone over the whole valid region")
    modes = replace(ctx.modes, s2=0, start=250, length=1548)
    b.apply(modes)
    for phase in (26, 5):
        b.send(ctx.single(modes, phase))
    finish(b)


def scenario_all_zero(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    segs = ctx.tile(modes, 4)
    b.send(segs[0])
    b.send(segs[1])
    b.wait_done()
    b.check_events()
    b.write(REG_IRQ_EN, EV_EST_ZERO)
    b.commands.append("irq_check 0")
    zero = dict(segs[2], rx=np.zeros_like(segs[2]["rx"]), tx=np.zeros_like(segs[2]["tx"]))
    result = b.send(zero)
    assert not result.z.any() and result.events & EV_EST_ZERO
    b.wait_done()
    b.commands.append("irq_check 1")
    b.check_events()
    b.commands.append("irq_check 0")
    b.send(segs[3])
    finish(b)


def modified_c(c_words):
    """A second C table: the same response at three quarters of the gain."""
    words = np.asarray(c_words, dtype=np.int64)
    low = fixed_model.to_signed(words, 16) * 3 // 4
    high = fixed_model.to_signed(words >> 16, 16) * 3 // 4
    return to_unsigned(low, 16) | to_unsigned(high, 16) << 16


def scenario_commit_mid(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    segs = ctx.tile(modes, 5)
    b.send(segs[0])
    b.comment("the other bank gets a second C table while idle")
    second = modified_c(ctx.c_words)
    b.load_tables(second, ctx.d_words, ctx.pilot_words)
    bank = b.banks[1 - b.active]
    b.send(segs[1])
    b.commands.append("wait_sent 1 1024")
    b.unadmitted = None
    b.comment("shadow writes mid-segment are accepted")
    for index in (17, 4000, 16383):
        value = int(ctx.c_words[index])
        b.write(C_BASE + 4 * index, value)
        bank.c[index] = value
        b.read(C_BASE + 4 * index, value)
    b.commit(swap=True, expect_error=False)
    b.comment("refused while the swap is pending")
    b.write(C_BASE + 4 * 18, 0x5A5A5A5A, 1)
    b.write(D_BASE, 0x1234, 1)
    b.write(P_BASE + 4, 0x1234, 1)
    b.read(C_BASE + 4 * 17, 0, 0xFFFFFFFF, 1)
    b.read(REG_STATUS, ST_SWAP_PENDING | ST_COMMIT_PENDING | ST_ACTIVE_BANK | ST_BANK_VALID, 0x4D)
    b.send(segs[2])
    b.settle_admission()
    b.comment("the old bank still holds segment 1")
    b.read(REG_STATUS, ST_SHADOW_BUSY | ST_BANK_VALID, 0x4F)
    b.write(C_BASE + 4 * 18, 0x5A5A5A5A, 1)
    b.send(segs[3])
    b.wait_done()
    b.check_status()
    b.comment("the old bank is writable again once idle")
    shadow = b.banks[1 - b.active]
    b.write(C_BASE + 4 * 18, 0x5A5A5A5A)
    shadow.c[18] = 0x5A5A5A5A
    b.read(C_BASE + 4 * 18, 0x5A5A5A5A)
    b.write(C_BASE + 4 * 18, int(ctx.c_words[18]))
    shadow.c[18] = int(ctx.c_words[18])
    b.send(segs[4])
    finish(b)


def scenario_capture(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    segs = ctx.tile(modes, 3)
    b.send(segs[0])
    b.wait_done()
    b.check_events()
    b.comment("two bypassed captures at P 16 fill every estimate word")
    for start, phase in ((0, 0), (500, 15)):
        fill = replace(modes, s1=0, s2=0, p32=0, start=start, length=1548)
        b.apply(fill)
        b.write(REG_CAPTURE, 1)
        b.capture_armed = True
        b.send(ctx.single(fill, phase))
        b.wait_done()
        b.commands.append("cycles 64")
        b.check_events()
    b.apply(modes)
    b.write(REG_IRQ_EN, EV_CAPTURE_DONE)
    b.write(REG_CAPTURE, 1)
    b.capture_armed = True
    b.read(REG_STATUS, ST_CAPTURE_ARMED, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.write(REG_CAPTURE, 1)
    b.read(CAP_INT_BASE, 0, 0xFFFFFFFF, 1)
    b.read(CAP_EST_BASE, 0, 0xFFFFFFFF, 1)
    b.comment("a cut segment leaves the capture armed")
    b.send(segs[1], nsym=1024)
    b.send(segs[2])
    b.wait_done()
    b.commands.append("cycles 64")
    b.commands.append("irq_check 1")
    b.check_events()
    b.commands.append("irq_check 0")
    b.read(REG_STATUS, 0, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.comment("a second capture over a shorter window keeps the other estimates")
    short = replace(modes, start=600, length=400)
    b.stage(short)
    b.commit(swap=False)
    b.write(REG_CAPTURE, 1)
    b.capture_armed = True
    b.send(ctx.single(short, int(ctx.data_rng.integers(0, short.period))))
    b.wait_done()
    b.commands.append("cycles 64")
    b.check_events()
    b.read(REG_STATUS, 0, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.commands.append("capture_check")
    finish(b)


def scenario_reset_mid(b, ctx, count):
    modes = ctx.modes
    prologue(b, ctx, modes)
    segs = ctx.tile(modes, 8)
    b.write(REG_IRQ_EN, 0x7F)
    b.send(segs[0])
    b.settle_admission()
    # The capture is armed behind the builder's back because the reset cuts it short
    b.write(REG_CAPTURE, 1)
    for seg in segs[1:3]:
        b.send(seg)
    b.commands.append("wait_sent 1 1024")
    b.reset(5)
    b.comment("first cycle after reset")
    b.send(segs[3])
    b.read(REG_STATUS, 0)
    b.read(REG_CTRL, CTRL_RESET)
    b.read(REG_WINDOW, WINDOW_RESET)
    b.read(REG_IRQ_EN, 0)
    b.commands.append("irq_check 0")
    b.read(REG_ACTIVE_CTRL, CTRL_RESET)
    b.read(REG_ACTIVE_WINDOW, WINDOW_RESET)
    b.wait_done()
    b.check_events()
    b.check_counters()
    b.comment("tables survive the reset")
    b.verify_shadow(4)
    b.comment("reprogram and swap")
    b.load_tables(ctx.c_words, ctx.d_words, ctx.pilot_words)
    b.stage(modes)
    b.commit(swap=True, expect_error=False)
    for seg in segs[4:]:
        b.send(seg)
    finish(b)


def scenario_bank_invalid(b, ctx, count):
    modes = ctx.modes
    reset_checks(b)
    b.stage(modes)
    b.commit(swap=False, expect_error=False)
    b.check_status()
    segs = ctx.tile(modes, 6)
    for seg in segs[:3]:
        result = b.send(seg)
        window = slice(modes.start, modes.start + modes.length)
        assert np.array_equal(result.z, 4 * seg["rx"][window])
    finish(b)
    b.comment("first swap after reset sets BANK_VALID")
    b.load_tables(ctx.c_words, ctx.d_words, ctx.pilot_words)
    b.commit(swap=True, expect_error=False)
    for seg in segs[3:]:
        b.send(seg)
    finish(b)


def scenario_stale_window(b, ctx, count):
    first = replace(ctx.modes, start=400, length=1200)
    second = replace(ctx.modes, start=500, length=1000, nsub=max(0, ctx.nsub - 1))
    prologue(b, ctx, first)
    b.comment("staged values rewritten after the accepted commit")
    b.write(REG_WINDOW, second.window_word())
    b.write(REG_CTRL, second.ctrl_word())
    b.staged = replace(second)
    b.send(ctx.single(first, int(ctx.data_rng.integers(0, first.period))))
    b.settle_admission()
    b.read(REG_ACTIVE_WINDOW, first.window_word())
    b.read(REG_ACTIVE_CTRL, first.ctrl_word())
    b.read(REG_WINDOW, second.window_word())
    b.send(ctx.single(first, int(ctx.data_rng.integers(0, first.period))))
    b.commit(swap=False, expect_error=False)
    b.send(ctx.single(second, int(ctx.data_rng.integers(0, second.period))))
    b.settle_admission()
    b.read(REG_ACTIVE_WINDOW, second.window_word())
    b.read(REG_ACTIVE_CTRL, second.ctrl_word())
    finish(b)


def scenario_commit_twice(b, ctx, count):
    first = ctx.modes
    second = replace(ctx.modes, start=600, length=800, p32=1 - ctx.modes.p32)
    prologue(b, ctx, first)
    b.comment("second request while one is pending")
    b.stage(second)
    b.commit(swap=False, expect_error=True)
    b.commit(swap=True, expect_error=True)
    b.read(REG_STATUS, ST_COMMIT_PENDING | ST_SWAP_PENDING, 0x4F)
    b.read(REG_STATUS, 0, ST_ACTIVE_BANK)
    b.send(ctx.single(first, int(ctx.data_rng.integers(0, first.period))))
    b.settle_admission()
    b.read(REG_STATUS, ST_ACTIVE_BANK | ST_BANK_VALID, 0x4D)
    b.read(REG_ACTIVE_CTRL, first.ctrl_word())
    b.commit(swap=False, expect_error=False)
    b.commit(swap=False, expect_error=True)
    b.send(ctx.single(second, int(ctx.data_rng.integers(0, second.period))))
    b.settle_admission()
    b.read(REG_ACTIVE_CTRL, second.ctrl_word())
    b.read(REG_ACTIVE_WINDOW, second.window_word())
    finish(b)


def scenario_mode_change(b, ctx, count):
    sequence = []
    for index in range(max(8, count // 2)):
        period = (32, 16)[index % 2]
        nd = (5, 3, 3, 5)[index % 4]
        start, length = window_for(period, nd)
        sequence.append(replace(ctx.modes, p32=int(period == 32), nd5=int(nd == 5), start=start, length=length))
    prologue(b, ctx, sequence[0])
    for modes in sequence:
        b.apply(modes)
        b.send(ctx.single(modes, int(ctx.data_rng.integers(0, modes.period))))
    finish(b)


def scenario_random_modes(b, ctx, count):
    rng = ctx.data_rng
    sequence = []
    for _ in range(count):
        period = int(rng.choice([16, 32]))
        nd = int(rng.choice([3, 5]))
        if rng.random() < 0.7:
            start, length = window_for(period, nd)
            span = length
            length = int(rng.integers(1, span // 4 + 1)) * 4
            start += int(rng.integers(0, (span - length) // 4 + 1)) * 4
        else:
            length = int(rng.integers(1, 388)) * 4
            start = int(rng.integers(0, 2048 - length + 1))
        sequence.append(
            Modes(
                s1=int(rng.random() < 0.8),
                s2=int(rng.random() < 0.8),
                nsub=int(rng.integers(0, 4)),
                p32=int(period == 32),
                nd5=int(nd == 5),
                start=start,
                length=length,
            )
        )
    prologue(b, ctx, sequence[0])
    for modes in sequence:
        b.apply(modes)
        phase = int(rng.integers(0, 32 if rng.random() < 0.2 else modes.period))
        b.send(ctx.single(modes, phase))
    finish(b)


def scenario_reset_modes(b, ctx, count):
    """Segments on the modes of reset: CTRL and WINDOW never written, tables loaded and a swap."""
    modes = Modes()
    assert (ctx.modes.period, ctx.modes.nd, ctx.modes.nsub) == (modes.period, modes.nd, modes.nsub), "run at P 32, N_d 5, 4 subcarriers"
    reset_checks(b)
    b.comment("tables into the shadow bank, then a commit with SWAP of the staged reset values")
    b.load_tables(ctx.c_words, ctx.d_words, ctx.pilot_words)
    b.commit(swap=True, expect_error=False)
    b.check_status()
    for _ in range(max(2, count)):
        result = b.send(ctx.single(modes, 0))
        assert result.legal and result.stage1 and result.stage2
    b.settle_admission()
    b.read(REG_ACTIVE_CTRL, CTRL_RESET)
    b.read(REG_ACTIVE_WINDOW, WINDOW_RESET)
    assert b.events == 0
    finish(b)
    b.comment("after a reset the tables are kept, so a commit with SWAP is all it takes")
    b.reset(3)
    reset_checks(b)
    b.commit(swap=True, expect_error=False)
    b.check_status()
    for _ in range(2):
        result = b.send(ctx.single(modes, 0))
        assert result.legal and result.stage1 and result.stage2
    assert b.events == 0
    finish(b)


def scenario_pstrb(b, ctx, count):
    """Writes with PSTRB other than 0xF to registers, tables and the capture memory."""
    reset_checks(b)
    b.comment("known words in the shadow bank")
    shadow = b.banks[1 - b.active]
    d_index = 31 * 512 + 7 * 64 + 7 * 8 + 4
    table_words = [(C_BASE, 5, 0x12345678, shadow.c), (C_BASE, 16383, 0x9ABCDEF0, shadow.c), (D_BASE, 0, 0x00008001, shadow.d), (D_BASE, d_index, 0x00007FFE, shadow.d), (P_BASE, 255, 0x0000A5A5, shadow.pilot)]
    for base, index, value, table in table_words:
        b.write(base + 4 * index, value)
        table[index] = value
    b.comment("a captured segment on the reset modes")
    b.write(REG_CAPTURE, 1)
    b.capture_armed = True
    b.send(ctx.single(Modes(), 0))
    b.wait_done()
    b.commands.append("cycles 64")
    b.orphan(2)
    b.commands.append("cycles 64")
    events = b.events
    b.read(REG_EVENTS, events)
    b.write(REG_IRQ_EN, EV_FRAME_ORPHAN)
    b.stage(replace(Modes(), nsub=1, p32=0, start=400, length=1000))
    staged = b.staged
    for strobes in (0x0, 0x1, 0x7, 0xB, 0xE):
        b.comment("strobes %x" % strobes)
        b.write(REG_CTRL, 0x3F ^ staged.ctrl_word(), 1, strobes)
        b.read(REG_CTRL, staged.ctrl_word())
        b.write(REG_WINDOW, 0x00040000, 1, strobes)
        b.read(REG_WINDOW, staged.window_word())
        b.write(REG_IRQ_EN, 0x7F, 1, strobes)
        b.read(REG_IRQ_EN, EV_FRAME_ORPHAN)
        b.write(REG_EVENTS, 0x7F, 1, strobes)
        b.read(REG_EVENTS, events)
        b.commands.append("irq_check 1")
        b.write(REG_COMMIT, 3, 1, strobes)
        b.write(REG_CAPTURE, 1, 1, strobes)
        b.check_status()
        b.write(REG_ID, 0, 1, strobes)
        b.read(REG_ID, ID_VALUE)
        for base, index, value, _ in table_words:
            b.write(base + 4 * index, ~value, 1, strobes)
            b.read(base + 4 * index, value)
        for address in (CAP_INT_BASE, CAP_INT_BASE + 4 * 4095, CAP_EST_BASE, CAP_EST_BASE + 4 * 1023):
            b.write(address, 0x5A5A5A5A, 1, strobes)
        b.write(0x00030, 0, 1, strobes)
    b.comment("capture memory unchanged")
    b.commands.append("capture_check")
    b.comment("the same writes with all strobes")
    b.write(REG_EVENTS, events)
    b.events = 0
    b.write(REG_IRQ_EN, 0)
    b.read(REG_EVENTS, 0)
    b.commands.append("irq_check 0")
    for base, index, value, table in table_words:
        b.write(base + 4 * index, ~value & (0xFFFFFFFF if base == C_BASE else 0xFFFF))
        table[index] = ~value & (0xFFFFFFFF if base == C_BASE else 0xFFFF)
        b.read(base + 4 * index, int(table[index]))
    b.stage(Modes())
    b.read(REG_CTRL, CTRL_RESET)
    b.read(REG_WINDOW, WINDOW_RESET)
    b.commit(swap=False, expect_error=False)
    b.check_status()
    b.send(ctx.single(Modes(), 0))
    finish(b)


def scenario_capture_cut(b, ctx, count):
    """A captured segment cut short: the capture stays armed and records the next admission."""
    # stage 1 bypassed, so that the captured estimates follow the input exactly
    modes = replace(ctx.modes, s1=0, s2=0)
    prologue(b, ctx, modes)
    segs = ctx.tile(modes, 4)
    b.send(segs[0])
    b.wait_done()
    b.check_events()
    b.write(REG_CAPTURE, 1)
    b.capture_armed = True
    b.read(REG_STATUS, ST_CAPTURE_ARMED, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.comment("the captured segment stops halfway")
    b.send(segs[1], nsym=1024)
    b.commands.append("wait_sent %d 1024" % (len(b.segments) - 1))
    b.read(REG_SEG_IN, b.seg_in)
    b.read(REG_STATUS, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.comment("the next start cuts it; status between the cut and the next admission")
    seg_in = b.seg_in
    b.send(segs[2])
    b.unadmitted = None
    b.commands.append("wait_offered %d" % (len(b.segments) - 1))
    b.commands.append("cycles 8")
    # The cut segment is known to be aborted only at its last intensity,
    # which follows its padding, and the held start beat is admitted after
    # the padding too. Until then the capture stays busy with the cut segment.
    b.read(REG_SEG_IN, seg_in)
    b.read(REG_STATUS, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.read(CAP_INT_BASE, 0, 0xFFFFFFFF, 1)
    b.read(REG_SEG_IN, seg_in)
    b.comment("the next segment is captured")
    b.commands.append("wait_sent %d 8" % (len(b.segments) - 1))
    b.read(REG_SEG_IN, seg_in + 1)
    b.read(REG_STATUS, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.wait_done()
    b.commands.append("cycles 64")
    assert b.events & EV_CAPTURE_DONE and b.events & EV_FRAME_SHORT
    b.check_events()
    b.read(REG_STATUS, 0, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.commands.append("capture_check")
    b.send(segs[3])
    finish(b)


def scenario_capture_stall(b, ctx, count):
    """A chain of cut segments under a held sink, so that the held start beat waits past the last intensity."""
    modes = ctx.modes
    prologue(b, ctx, modes)
    cuts = max(12, count - 1)
    segs = ctx.tile(modes, cuts + 1)
    b.comment("the sink is held, so admissions stop once the buffers are full")
    b.commands.append("sink_hold 1")
    b.write(REG_CAPTURE, 1)
    b.capture_armed = True
    b.read(REG_STATUS, ST_CAPTURE_ARMED, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    # Every segment but the last is cut by the next start. The capture passes
    # along the cut segments that were admitted, and the start beat held
    # behind the last of them waits for a store slot, so that segment's last
    # intensity comes first and CAPTURE_BUSY clears while ARMED stays set.
    for seg in segs[:cuts]:
        b.send(seg, nsym=int(ctx.data_rng.integers(1, 512)) * 4)
    b.send(segs[cuts])
    b.unadmitted = None
    b.comment("busy from the first admission")
    b.commands.append("wait_sent 0 4")
    b.read(REG_STATUS, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.commands.append("cycles %d" % (cuts * (NFFT // b.lanes) * 5 // 2))
    b.comment("between the last intensity of the cut segment and the next admission")
    b.read(REG_STATUS, ST_CAPTURE_ARMED, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.read(CAP_INT_BASE, 0, 0xFFFFFFFF, 1)
    b.read(CAP_EST_BASE + 4, 0, 0xFFFFFFFF, 1)
    b.write(REG_CAPTURE, 1)
    b.read(REG_STATUS, ST_CAPTURE_ARMED, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.comment("the sink is released and the last segment is captured")
    b.commands.append("sink_hold 0")
    b.wait_done()
    b.commands.append("cycles 64")
    assert b.events & EV_CAPTURE_DONE and b.events & EV_FRAME_SHORT
    assert [segment["captured"] for segment in b.segments] == [False] * cuts + [True]
    b.check_events()
    b.read(REG_STATUS, 0, ST_CAPTURE_ARMED | ST_CAPTURE_BUSY)
    b.commands.append("capture_check")
    finish(b)


def soak_modes(rng):
    """Random modes, most of them with a window that is legal for a pilot phase below P."""
    period = int(rng.choice([16, 32]))
    nd = int(rng.choice([3, 5]))
    stage1 = int(rng.random() < 0.8)
    stage2 = int(rng.random() < 0.8)
    if rng.random() < 0.75:
        start, span = window_for(period, nd, stage1, stage2)
        length = int(rng.integers(1, span // 4 + 1)) * 4
        start += int(rng.integers(0, (span - length) // 4 + 1)) * 4
    else:
        length = int(rng.integers(1, 388)) * 4
        start = int(rng.integers(0, 2048 - length + 1))
    return Modes(s1=stage1, s2=stage2, nsub=int(rng.integers(0, 4)), p32=int(period == 32), nd5=int(nd == 5), start=start, length=length)


def shadow_writes(b, rng, c_words, d_words, pilot_words):
    """Writes the shadow bank where it differs from these words, with no wait for the datapath."""
    bank = b.banks[1 - b.active]
    for index in np.flatnonzero(~bank.known_c | (bank.c != c_words)):
        b.write(C_BASE + 4 * int(index), int(c_words[index]))
    bank.c[:] = c_words
    bank.known_c[:] = True
    d_index = np.arange(16384).reshape(32, 8, 8, 8)[:, :, :, :5].reshape(-1)
    for index in d_index[~bank.known_d[d_index] | (bank.d[d_index] != d_words[d_index])]:
        upper = int(rng.integers(1, 1 << 16)) << 16 if rng.random() < 0.1 else 0
        b.write(D_BASE + 4 * int(index), int(d_words[index]) | upper)
    bank.d[d_index] = d_words[d_index]
    bank.known_d[d_index] = True
    for index in np.flatnonzero(~bank.known_pilot | (bank.pilot != pilot_words)):
        b.write(P_BASE + 4 * int(index), int(pilot_words[index]))
    bank.pilot[:] = pilot_words
    bank.known_pilot[:] = True


def perturbed(rng, words, count, spread, fields):
    """A copy of table words with count entries moved by up to spread in each 16-bit field."""
    words = np.asarray(words, dtype=np.int64).copy()
    for index in rng.choice(len(words), count, replace=False):
        word = 0
        for field_number in range(fields):
            value = fixed_model.to_signed((int(words[index]) >> (16 * field_number)) & 0xFFFF, 16)
            value = int(np.clip(value + int(rng.integers(-spread, spread + 1)), -32768, 32767))
            word |= int(to_unsigned(value, 16)) << (16 * field_number)
        words[index] = word
    return words


def scenario_soak(b, ctx, count):
    """Cut segments, orphans, idle gaps, mode changes, shadow table writes and bank swaps while data flows."""
    rng = ctx.data_rng
    prologue(b, ctx, ctx.modes)
    c_words = modified_c(ctx.c_words)
    d_words = np.asarray(ctx.d_words, dtype=np.int64) & 0xFFFF
    pilot_words = np.asarray(ctx.pilot_words, dtype=np.int64) & 0xFFFF
    d_slots = np.arange(16384).reshape(32, 8, 8, 8)[:, :, :, :5].reshape(-1)
    sent = 0
    epoch = 0
    streaming = False  # the last segment was sent with no pause after it

    def send_one(whole=False, pause=True):
        nonlocal sent, streaming
        # a pending swap brings modes of its own
        swap = b.pending is not None and b.pending[1]
        if b.pending is None:
            b.apply(soak_modes(rng))
        modes = b.pending[0]
        phase = int(rng.integers(0, 32 if rng.random() < 0.15 else modes.period))
        nsym = NFFT if whole or rng.random() < 0.7 else int(rng.integers(2, 512)) * 4
        after_cut = b.open_short
        b.send(ctx.single(modes, phase), nsym=nsym)
        sent += 1
        if after_cut:
            # A start beat that cuts a segment is taken at once but admitted
            # only after the padding, so the next commit waits for its second beat.
            b.commands.append("wait_sent %d %d" % (len(b.segments) - 1, 2 * b.lanes))
            b.unadmitted = None
        if swap and streaming:
            # The segment before the swap ended its input just now, so it
            # cannot have left stage 2 and the bank given up is busy.
            b.settle_admission()
            b.read(REG_STATUS, ST_SHADOW_BUSY, ST_SHADOW_BUSY | ST_SWAP_PENDING | ST_COMMIT_PENDING)
            b.write(D_BASE + 4 * int(rng.choice(d_slots)), 0x1234, 1)
        streaming = not pause
        if pause:
            if nsym == NFFT and rng.random() < 0.2:
                b.orphan(int(rng.integers(1, 6)))
            if rng.random() < 0.3:
                b.commands.append("cycles %d" % int(rng.integers(20, 1500)))

    while sent < count:
        b.comment("epoch %d: segments on the active bank while the shadow bank is written" % epoch)
        for _ in range(int(rng.integers(1, 3))):
            send_one()
        # SWAP_PENDING refuses table access until the segment that takes the
        # swap is admitted, and the first one after the prologue takes one
        b.settle_admission()
        shadow_writes(b, rng, c_words, d_words, pilot_words)
        b.verify_shadow(3)
        b.comment("the last segment on this bank, and a swap with new modes while it streams")
        send_one(pause=False)
        b.stage(soak_modes(rng))
        b.commit(swap=True, expect_error=False)
        b.read(REG_STATUS, ST_SWAP_PENDING | ST_COMMIT_PENDING, ST_SWAP_PENDING | ST_COMMIT_PENDING)
        b.write(C_BASE + 4 * int(rng.integers(0, 16384)), 0x5A5A5A5A, 1)
        # a cut segment ends only at the next start, so the batch before the drain ends with a whole one
        number = int(rng.integers(2, 4))
        for index in range(number):
            send_one(whole=index == number - 1)
        # The bank given up holds segments until they leave stage 2, and
        # SHADOW_BUSY refuses table access until then.
        b.wait_done()
        b.check_events()
        b.check_status()
        # The next words change part of what the shadow bank holds
        shadow = b.banks[1 - b.active]
        c_words = perturbed(rng, shadow.c, 48, 300, 2)
        d_words = shadow.d.copy()
        d_words[d_slots] = perturbed(rng, d_words[d_slots], 48, 2000, 1)
        pilot_words = shadow.pilot.copy()
        pilot_words[rng.choice(256, 4, replace=False)] = rng.integers(0, 1 << 16, 4)
        epoch += 1
    finish(b)

def longest_legal_window(modes):
    """The longest window with both stages legal for some phase, and those phases."""
    for length in range(1548, 0, -4):
        for start in range(250, 2048 - length + 1):
            trial = replace(modes, start=start, length=length)
            phases = [phase for phase in range(modes.period) if fixed_model.legality(trial, phase)]
            if phases:
                return trial, phases
    raise ValueError(modes)


def d_table_train(b, count):
    """Shadow D writes and reads of words written before, one access at a time."""
    bank = b.banks[1 - b.active]
    for _ in range(count):
        written = np.flatnonzero(bank.known_d)
        if written.size and b.rng.random() < 0.5:
            index = int(b.rng.choice(written))
            b.read(D_BASE + 4 * index, int(bank.d[index]))
        else:
            row, comp, source, slot = (int(v) for v in b.rng.integers(0, (32, 8, 8, 5)))
            index = row * 512 + comp * 64 + source * 8 + slot
            value = int(b.rng.integers(0, 1 << 16))
            b.write(D_BASE + 4 * index, value)
            bank.d[index] = value
            bank.known_d[index] = True


def scenario_dtable_wait(b, ctx, count):
    """Shadow D accesses while the longest legal window is in stage 2, run at LANES 1."""
    modes, phases = longest_legal_window(ctx.modes)
    prologue(b, ctx, modes)
    # A free D access takes seven cycles, so seven windows with the accesses
    # started one cycle later each time put one access on a window's first read.
    for number in range(max(7, count)):
        result = b.send(ctx.single(modes, phases[number % len(phases)]))
        assert result.stage1 and result.stage2
        b.commands.append("wait_sent %d %d" % (len(b.segments) - 1, NFFT))
        b.unadmitted = None
        b.commands.append("cycles %d" % (3800 + number % 7))
        d_table_train(b, 260)
    finish(b)
    b.verify_shadow(8)


BUILDERS = {
    "default": scenario_default,
    "stage1_only": lambda b, ctx, n: scenario_stages(b, ctx, n, 1, 0),
    "stage2_only": lambda b, ctx, n: scenario_stages(b, ctx, n, 0, 1),
    "back_to_back": scenario_back_to_back,
    "short_orphan": scenario_short_orphan,
    "int_sat": scenario_int_sat,
    "phases": scenario_phases,
    "window_sweep": scenario_window_sweep,
    "latency_late": scenario_latency_late,
    "identity": scenario_identity,
    "pi_cross": scenario_pi_cross,
    "pilot_edges": scenario_pilot_edges,
    "all_zero": scenario_all_zero,
    "commit_mid": scenario_commit_mid,
    "capture": scenario_capture,
    "reset_mid": scenario_reset_mid,
    "bank_invalid": scenario_bank_invalid,
    "stale_window": scenario_stale_window,
    "commit_twice": scenario_commit_twice,
    "mode_change": scenario_mode_change,
    "random_modes": scenario_random_modes,
    "reset_modes": scenario_reset_modes,
    "pstrb": scenario_pstrb,
    "capture_cut": scenario_capture_cut,
    "dtable_wait": scenario_dtable_wait,
    "capture_stall": scenario_capture_stall,
    "soak": scenario_soak,
}


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description="Generate a case directory for the slice testbench.")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--subcarriers", type=int, default=4, choices=[1, 2, 3, 4])
    parser.add_argument("--pilot-period", type=int, default=32, choices=[16, 32])
    parser.add_argument("--nd", type=int, default=5, choices=[3, 5])
    parser.add_argument("--snr", type=float, default=16.0)
    parser.add_argument("--segments", type=int, default=24)
    parser.add_argument("--scenario", default="default", choices=SCENARIOS)
    parser.add_argument("--lanes", type=int, default=4, choices=[1, 4])
    parser.add_argument("--out", default=None)
    parser.add_argument("--table-seed", type=int, default=None, help="seed of the channel and its tables (default: --seed)")
    parser.add_argument("--table-cache", default=None, help="folder that keeps designed tables for reuse")
    parser.add_argument("--banks", default=None, help="banks.npz of the case that runs before this one in the same simulation")
    return parser.parse_args(argv)


def generate(args, ctx=None):
    """Writes one case; a Context built from the same arguments can be passed in to skip the design."""
    out = args.out or os.path.join("build", "model", "%s_%d" % (args.scenario, args.seed))
    if ctx is None:
        ctx = Context(args)
    ctx.data_rng = np.random.default_rng([args.seed, 4])
    builder = CaseBuilder(args.lanes, np.random.default_rng([args.seed, 5]))
    if args.banks:
        builder.load_banks(args.banks)
    BUILDERS[args.scenario](builder, ctx, args.segments)
    meta = {
        "seed": args.seed,
        "scenario": args.scenario,
        "snr_db": args.snr,
        "subcarriers": args.subcarriers,
        "pilot_period": args.pilot_period,
        "nd": args.nd,
        "segments": len(builder.segments),
    }
    meta = builder.write_case(out, meta)
    return out, meta


def main(argv=None):
    # the equalizer slice has a generator of its own behind --block bceq
    chooser = argparse.ArgumentParser(add_help=False)
    chooser.add_argument("--block", default="bcpr", choices=["bcpr", "bceq"])
    block, rest = chooser.parse_known_args(sys.argv[1:] if argv is None else argv)
    if block.block == "bceq":
        import bceq_gen

        return bceq_gen.main(rest)
    args = parse_args(rest)
    out, meta = generate(args)
    print("%s: %s segments, %s symbols, float %s dB, fixed %s dB" % (out, meta["segments"], meta["symbols"], meta["float_snr_db"], meta["fixed_snr_db"]))


if __name__ == "__main__":
    main()
