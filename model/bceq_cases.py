"""Register behaviour of the equalizer slice around the bit-accurate model, for the top-level cases."""

import os
import sys
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bceq_cd_design as design  # noqa: E402
import bceq_float as flt  # noqa: E402
import bceq_model as bm  # noqa: E402

# REGISTER MAP
ID_VALUE = 0x4245_0100
CTRL_RESET = 0
WINDOW_RESET = 0x0378_0044

REG_ID = 0x000
REG_CTRL = 0x004
REG_WINDOW = 0x008
REG_COMMIT = 0x00C
REG_STATUS = 0x010
REG_EVENTS = 0x014
REG_IRQ_EN = 0x018
REG_TAP_CTRL = 0x01C
REG_ERROR_POWER = 0x020
REG_EPOW_THRESHOLD = 0x024
REG_SEG_IN = 0x028
REG_SEG_OUT = 0x02C
REG_ORPHANS = 0x030
REG_SNAPSHOT_SEGMENT = 0x034
REG_LOAD_SEGMENT = 0x038
REG_ACTIVE_CTRL = 0x03C
REG_ACTIVE_WINDOW = 0x040
REG_GUARD = 0x044
REG_RING_COUNT = 0x048
REG_CMA_RADIUS = 0x04C
REG_ACTIVE_GUARD = 0x050
RING_BASE = 0x100
STAGED_BASE = 0x400
SNAPSHOT_BASE = 0x800
CD_BASE = 0x2000

RING_WORDS = 32
READ_ONLY = {REG_ID, REG_STATUS, REG_ERROR_POWER, REG_SEG_IN, REG_SEG_OUT, REG_ORPHANS, REG_SNAPSHOT_SEGMENT,
             REG_LOAD_SEGMENT, REG_ACTIVE_CTRL, REG_ACTIVE_WINDOW, REG_ACTIVE_GUARD}
WRITE_ONLY = {REG_COMMIT, REG_TAP_CTRL}

ST_COMMIT_PENDING = 1 << 0
ST_ACTIVE_BANK = 1 << 1
ST_BANK_VALID = 1 << 2
ST_LOAD_PENDING = 1 << 3
ST_SNAPSHOT_PENDING = 1 << 4
ST_SNAPSHOT_VALID = 1 << 5
ST_SHADOW_BUSY = 1 << 6
ST_SWAP_PENDING = 1 << 7


def region(addr):
    """Name of the register or table an aligned address falls in, or None outside the map."""
    if addr <= REG_ACTIVE_GUARD:
        return "reg"
    if RING_BASE <= addr < RING_BASE + 4 * RING_WORDS:
        return "ring"
    if STAGED_BASE <= addr < STAGED_BASE + 4 * bm.TAP_WORDS:
        return "staged"
    if SNAPSHOT_BASE <= addr < SNAPSHOT_BASE + 4 * bm.TAP_WORDS:
        return "snapshot"
    if CD_BASE <= addr < CD_BASE + 4 * bm.NFFT:
        return "cd"
    return None


def sign_extend_tap(word):
    word &= 0xFFFFFF
    return word | 0xFF000000 if word & 0x800000 else word


# BANKS


@dataclass
class BankState:
    """One table bank as firmware left it; None marks what this case never wrote."""

    cd: list = field(default_factory=lambda: [None] * bm.NFFT)
    guard: int = None
    ring_count: int = None
    cma_radius: int = None
    ring: list = field(default_factory=lambda: [None] * RING_WORDS)

    def cd_known(self):
        return all(word is not None for word in self.cd)

    def rings_known(self):
        return self.ring_count is not None and self.cma_radius is not None and all(word is not None for word in self.ring)

    def model_bank(self, need_cd):
        """A bm.Bank with unknown parts as zeros; returns the bank and whether the error and legality are known."""
        if need_cd and not self.cd_known():
            raise ValueError("a segment applies the CD table of a bank this case never wrote in full")
        words = [w if w is not None else bm.UNIT for w in self.cd]
        ring = [w if w is not None else 0 for w in self.ring]
        bank = bm.Bank.from_words(words, self.guard or 0, self.ring_count or 0, self.cma_radius or 0, ring)
        return bank, self.guard is not None, self.rings_known()


# SLICE


@dataclass
class Window:
    """One admitted segment as the model runs it."""

    seq: int
    modes: bm.Modes
    bank: int
    result: bm.Result
    lines: list
    taps_words: list
    events: int
    unknown_events: int
    epow_known: bool
    bank_model: bm.Bank


class Slice:
    """Registers, banks and tap state of one slice, changed in the order the testbench makes them happen."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.banks = [BankState(), BankState()]
        self.staged = [None] * bm.TAP_WORDS
        self.snapshot_words = [None] * bm.TAP_WORDS
        self.shadow_busy = False
        self.reset()

    def reset(self):
        self.ctrl = CTRL_RESET
        self.window = WINDOW_RESET
        self.pending = None
        self.active_ctrl = CTRL_RESET
        self.active_window = WINDOW_RESET
        self.active = 0
        self.bank_valid = False
        self.load_pending = False
        self.snapshot_pending = False
        self.snapshot_valid = False
        self.snapshot_segment = 0
        self.load_segment = 0
        self.events = 0
        self.unknown_events = 0
        self.irq_en = 0
        self.threshold = 0xFFFFFFFF
        self.seg_in = 0
        self.seg_out = 0
        self.orphans = 0
        self.error_power = 0
        self.error_power_known = True
        self.seq = 0
        self.taps = bm.reset_taps()
        self.shadow_busy = False

    @property
    def shadow(self):
        return 1 - self.active

    def status(self):
        return ((ST_COMMIT_PENDING if self.pending else 0) | (ST_ACTIVE_BANK if self.active else 0)
                | (ST_BANK_VALID if self.bank_valid else 0) | (ST_LOAD_PENDING if self.load_pending else 0)
                | (ST_SNAPSHOT_PENDING if self.snapshot_pending else 0)
                | (ST_SNAPSHOT_VALID if self.snapshot_valid else 0) | (ST_SHADOW_BUSY if self.shadow_busy else 0)
                | (ST_SWAP_PENDING if self.pending and self.pending[2] else 0))

    # APB

    def write(self, addr, data, strobes=0xF):
        """Applies a write; returns True when it ends with PSLVERR."""
        data &= 0xFFFFFFFF
        kind = region(addr) if addr % 4 == 0 else None
        if kind is None or strobes != 0xF or kind == "snapshot":
            return True
        if kind == "reg" and (addr in READ_ONLY):
            return True
        shadow_access = kind in ("ring", "cd") or addr in (REG_GUARD, REG_RING_COUNT, REG_CMA_RADIUS)
        if shadow_access and (self.shadow_busy or (self.pending and self.pending[2])):
            return True
        bank = self.banks[self.shadow]
        if kind == "ring":
            bank.ring[(addr - RING_BASE) // 4] = data & 0xFFFFF
        elif kind == "cd":
            bank.cd[(addr - CD_BASE) // 4] = data
        elif kind == "staged":
            if self.load_pending:
                return True
            self.staged[(addr - STAGED_BASE) // 4] = sign_extend_tap(data)
        elif addr == REG_CTRL:
            self.ctrl = data & 0x3FFF
        elif addr == REG_WINDOW:
            self.window = data & 0x07FF03FF
        elif addr == REG_COMMIT:
            if data & 1:
                if self.pending or not bm.possible(bm.Modes.from_words(self.ctrl, self.window), self.lanes):
                    return True
                self.pending = (self.ctrl, self.window, bool(data & 2))
        elif addr == REG_EVENTS:
            self.events &= ~data
            self.unknown_events &= ~data
        elif addr == REG_IRQ_EN:
            self.irq_en = data & 0xFF
        elif addr == REG_TAP_CTRL:
            load, snapshot = data & 1, data >> 1 & 1
            if (load and self.load_pending) or (snapshot and self.snapshot_pending):
                return True
            if load:
                if any(word is None for word in self.staged):
                    raise ValueError("a tap load of a staged set this case never wrote in full")
                self.load_pending = True
            if snapshot:
                self.snapshot_pending = True
                self.snapshot_valid = False
        elif addr == REG_EPOW_THRESHOLD:
            self.threshold = data
        elif addr == REG_GUARD:
            bank.guard = data & 0x3FF
        elif addr == REG_RING_COUNT:
            if data & 0x1F > 16:
                return True
            bank.ring_count = data & 0x1F
        elif addr == REG_CMA_RADIUS:
            bank.cma_radius = data & 0xFFFFF
        return False

    def read(self, addr):
        """Returns (value, error); value None where this case cannot know it."""
        kind = region(addr) if addr % 4 == 0 else None
        if kind is None:
            return 0, True
        shadow_access = kind in ("ring", "cd") or addr in (REG_GUARD, REG_RING_COUNT, REG_CMA_RADIUS)
        if shadow_access and (self.shadow_busy or (self.pending and self.pending[2])):
            return 0, True
        bank = self.banks[self.shadow]
        if kind == "ring":
            return bank.ring[(addr - RING_BASE) // 4], False
        if kind == "cd":
            return bank.cd[(addr - CD_BASE) // 4], False
        if kind == "staged":
            return self.staged[(addr - STAGED_BASE) // 4], False
        if kind == "snapshot":
            if not self.snapshot_valid:
                return 0, True
            return self.snapshot_words[(addr - SNAPSHOT_BASE) // 4], False
        values = {
            REG_ID: ID_VALUE,
            REG_CTRL: self.ctrl,
            REG_WINDOW: self.window,
            REG_STATUS: self.status(),
            REG_EVENTS: self.events,
            REG_IRQ_EN: self.irq_en,
            REG_ERROR_POWER: self.error_power if self.error_power_known else None,
            REG_EPOW_THRESHOLD: self.threshold,
            REG_SEG_IN: self.seg_in,
            REG_SEG_OUT: self.seg_out,
            REG_ORPHANS: self.orphans,
            REG_SNAPSHOT_SEGMENT: self.snapshot_segment,
            REG_LOAD_SEGMENT: self.load_segment,
            REG_ACTIVE_CTRL: self.active_ctrl,
            REG_ACTIVE_WINDOW: self.active_window,
            REG_GUARD: bank.guard,
            REG_RING_COUNT: bank.ring_count,
            REG_CMA_RADIUS: bank.cma_radius,
            REG_ACTIVE_GUARD: self.banks[self.active].guard,
        }
        if addr in values:
            return values[addr], False
        if addr in WRITE_ONLY:
            return 0, False
        return None, False

    # SEGMENTS

    def admit(self, samples, aborted=False):
        """Admits one segment and runs it through the model."""
        if self.pending:
            self.active_ctrl, self.active_window, swap = self.pending
            self.pending = None
            if swap:
                self.active = 1 - self.active
                self.bank_valid = True
        modes = bm.Modes.from_words(self.active_ctrl, self.active_window)
        load = None
        if self.load_pending:
            load = bm.words_to_taps(self.staged)
            self.load_pending = False
            self.load_segment = self.seq
        cd_applied = bool(modes.cd_en and self.bank_valid)
        bank, guard_known, rings_known = self.banks[self.active].model_bank(cd_applied)
        if self.bank_valid and modes.eq_en and not (guard_known and rings_known):
            raise ValueError("an adapting segment reads a bank this case never wrote")
        result = bm.run_segment(samples, modes, bank, self.taps, self.bank_valid, aborted, load, self.lanes,
                                self.threshold)
        unknown = 0
        if not guard_known:
            unknown |= 1 << bm.EV_WINDOW_ILLEGAL
        if not rings_known:
            unknown |= 1 << bm.EV_ERROR_POWER_HIGH
        events = result.events & ~unknown
        window = Window(seq=self.seq, modes=modes, bank=self.active, result=result,
                        lines=bm.pack_output(result.y, self.lanes),
                        taps_words=[int(w) for w in bm.taps_to_words(result.taps)],
                        events=events, unknown_events=unknown, epow_known=rings_known, bank_model=bank)
        self.taps = result.taps
        self.events |= events
        self.unknown_events |= unknown
        self.error_power = result.epow
        self.error_power_known = rings_known
        self.seg_in = (self.seg_in + 1) & 0xFFFFFFFF
        self.seg_out = (self.seg_out + 1) & 0xFFFFFFFF
        self.seq = (self.seq + 1) & 0xFF
        return window

    def orphan(self, beats):
        self.orphans += beats
        self.events |= 1 << bm.EV_FRAME_ORPHAN

    def snapshot_taken(self, window):
        """The pending snapshot was taken at the end of window."""
        self.snapshot_pending = False
        self.snapshot_valid = True
        self.snapshot_segment = window.seq
        self.snapshot_words = list(window.taps_words)
        self.events |= 1 << bm.EV_SNAPSHOT_DONE


# BANK CONTENTS AS FIRMWARE WRITES THEM


def bank_words(cd_psnm, matched, input_rms=32.0, guard=None):
    """CD words, guard, ring count, CMA radius and ring words of a bank designed for cd_psnm."""
    real, imag = design.cd_table(cd_psnm, matched=matched)
    ring, count, radius = design.bank_rings(input_rms * design.OUTPUT_GAIN)
    return {
        "cd": [int(w) for w in design.table_words(real, imag)],
        "guard": design.guard(cd_psnm) if guard is None else guard,
        "ring_count": int(count),
        "cma_radius": int(radius),
        "ring": [int(w) for w in ring],
    }


# FLOAT REFERENCE AND SNR


def float_powers(segments, words, modes_of, lanes=4):
    """Signal and noise power per segment of the float64 model run on the same segments and bank."""
    bank = bm.Bank.from_words(words["cd"], words["guard"], words["ring_count"], words["cma_radius"], words["ring"])
    scale = design.OUTPUT_GAIN**2
    count = max(1, bank.ring_count)
    upper = np.append(bank.threshold[: count - 1] / scale, np.inf)
    table = (bank.cd_real + 1j * bank.cd_imag) / design.UNIT
    rings = (bank.radius2[:count] / scale, upper)
    taps = flt.reset_taps()
    powers = np.zeros((len(segments["samples"]), 2))
    for number, block in enumerate(segments["samples"]):
        modes = modes_of(number)
        step = modes.step_rde if modes.rde else modes.step_cma
        mode = flt.Mode(start=modes.start, length=modes.length, rde=bool(modes.rde), mu=2.0 ** -(step + 27))
        y, taps, _ = flt.run_segment(block[..., 0] + 1j * block[..., 1], taps, mode, table, bank.cma_radius / scale,
                                     rings, lanes=lanes)
        powers[number] = flt.segment_powers(y, segments["symbols"][number], segments["phase"][number])
    return powers


def window_powers(y, symbols, phase):
    """Signal and noise power of one integer window (2, W, 2)."""
    y = np.asarray(y, dtype=float)
    return flt.segment_powers(y[..., 0] + 1j * y[..., 1], symbols, phase)
