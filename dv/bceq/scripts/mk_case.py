#!/usr/bin/env python3
"""Build a case directory of the equalizer slice testbench from a named scenario and the channel options."""

import argparse
import copy
import json
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "model"))

import bceq_cases as cases  # noqa: E402
import bceq_gen as gen  # noqa: E402
import bceq_model as bm  # noqa: E402
from bceq_cases import (  # noqa: E402
    CD_BASE, REG_ACTIVE_CTRL, REG_ACTIVE_GUARD, REG_ACTIVE_WINDOW, REG_CMA_RADIUS, REG_COMMIT, REG_CTRL,
    REG_EPOW_THRESHOLD, REG_ERROR_POWER, REG_EVENTS, REG_GUARD, REG_ID, REG_IRQ_EN, REG_LOAD_SEGMENT, REG_ORPHANS,
    REG_RING_COUNT, REG_SEG_IN, REG_SEG_OUT, REG_SNAPSHOT_SEGMENT, REG_STATUS, REG_TAP_CTRL, REG_WINDOW, RING_BASE,
    SNAPSHOT_BASE, STAGED_BASE)

NFFT = bm.NFFT
CMA_SEGMENTS = 8
STEP_CMA = 8
STEP_RDE = 4
REGISTER_COST = 3  # cycles of one register access, idle cycle included
TABLE_COST = 7  # a CD access with its four wait states
STATUS_TIMED = cases.ST_SHADOW_BUSY | cases.ST_SNAPSHOT_PENDING | cases.ST_SNAPSHOT_VALID


def ctrl_word(cd=1, eq=1, rde=0, freeze=0, step_cma=STEP_CMA, step_rde=STEP_RDE):
    return cd | eq << 1 | rde << 2 | freeze << 3 | step_cma << 4 | step_rde << 9


def window_word(start, length):
    return start | length << 16


class Case:
    """Scenario lines for the testbench, kept in step with the register model of the slice."""

    def __init__(self, lanes, seed):
        self.lanes = lanes
        self.beats = NFFT // (2 * lanes)
        self.rng = np.random.default_rng([seed, 31])
        self.slice = cases.Slice(lanes)
        self.lines = []
        self.segments = []  # samples of each segment index
        self.windows = []  # (epoch, seq, index, W, Window)
        self.queue = []  # (index, beats) sent but not yet known to be admitted
        self.budget = None  # cycles left before the next queued segment can be admitted
        self.epoch = 0
        self.quiet = True
        self.snapshot_outstanding = False
        self.snapshot_expected = None
        self.admitted_since_request = False

    # TIMING DISCIPLINE
    # An access that changes or reads what admission changes must happen
    # between two known admissions, so that the model applies it where the
    # slice does.

    def spend(self, cost, free):
        if free or not self.queue:
            return
        if self.budget is None or self.budget < cost:
            raise RuntimeError("scenario line %d: an access may meet an admission" % (len(self.lines) + 1))
        self.budget -= cost

    def resolve(self, index=None):
        """Admits every queued segment up to and including index, or all of them."""
        queued = [number for number, _ in self.queue]
        if index is None:
            count = len(queued)
        else:
            count = queued.index(index) + 1 if index in queued else 0
        for _ in range(count):
            number, beats = self.queue.pop(0)
            samples = self.segments[number].copy()
            aborted = beats < self.beats
            # the slice pads a cut segment with zero samples
            samples[:, beats * 2 * self.lanes:, :] = 0
            window = self.slice.admit(samples, aborted)
            self.windows.append((self.epoch, window.seq, number, window.modes.length, window))
            if self.snapshot_outstanding:
                self.admitted_since_request = True
            if self.snapshot_expected == number:
                self.slice.snapshot_taken(window)
                self.snapshot_expected = None
                self.snapshot_outstanding = False

    # APB

    def write(self, addr, data, strobes=0xF, expect=None, free=False, busy=None):
        self.spend(TABLE_COST if addr >= CD_BASE else REGISTER_COST, free)
        if busy is not None:
            self.slice.shadow_busy = busy
        err = self.slice.write(addr, data, strobes)
        if busy is not None:
            self.slice.shadow_busy = False
        if expect is not None and err != expect:
            raise RuntimeError("write %04x %08x: the model gives PSLVERR %d, the scenario expects %d" % (addr, data, err, expect))
        self.lines.append("apb_write %04x %08x %d %x" % (addr, data & 0xFFFFFFFF, err, strobes))
        return err

    def read(self, addr, mask=0xFFFFFFFF, free=False, busy=None, expect=None):
        self.spend(TABLE_COST if addr >= CD_BASE else REGISTER_COST, free)
        if busy is not None:
            self.slice.shadow_busy = busy
        value, err = self.slice.read(addr)
        if busy is not None:
            self.slice.shadow_busy = False
        if expect is not None and err != expect:
            raise RuntimeError("read %04x: the model gives PSLVERR %d, the scenario expects %d" % (addr, err, expect))
        if value is None:
            value, mask = 0, 0
        if addr == REG_STATUS and not self.quiet:
            mask &= ~STATUS_TIMED
        if addr == REG_STATUS and self.snapshot_outstanding:
            mask &= ~(cases.ST_SNAPSHOT_PENDING | cases.ST_SNAPSHOT_VALID)
        if addr == REG_EVENTS:
            mask &= ~self.slice.unknown_events
        self.lines.append("apb_read %04x %08x %08x %d" % (addr, value, mask, err))
        return value

    def poll(self, addr, mask, value, limit=2000):
        self.lines.append("apb_poll %04x %08x %08x %d" % (addr, mask, value, limit))

    def write_bank(self, words, free=False):
        for number, word in enumerate(words["cd"]):
            self.write(CD_BASE + 4 * number, word, free=free)
        self.write(REG_GUARD, words["guard"], free=free)
        self.write(REG_RING_COUNT, words["ring_count"], free=free)
        self.write(REG_CMA_RADIUS, words["cma_radius"], free=free)
        for number, word in enumerate(words["ring"]):
            self.write(RING_BASE + 4 * number, word, free=free)

    def write_rings(self, words):
        self.write(REG_GUARD, words["guard"])
        self.write(REG_RING_COUNT, words["ring_count"])
        self.write(REG_CMA_RADIUS, words["cma_radius"])
        for number, word in enumerate(words["ring"]):
            self.write(RING_BASE + 4 * number, word)

    def commit(self, ctrl=None, window=None, swap=False, expect=None):
        if ctrl is not None:
            self.write(REG_CTRL, ctrl)
        if window is not None:
            self.write(REG_WINDOW, window)
        return self.write(REG_COMMIT, 1 | (2 if swap else 0), expect=expect)

    def write_staged(self, words):
        for number, word in enumerate(words):
            self.write(STAGED_BASE + 4 * number, word)

    # SEGMENTS

    def segment(self, samples):
        self.segments.append(np.asarray(samples, dtype=np.int64))
        return len(self.segments) - 1

    def send(self, index, beats=None):
        beats = self.beats if beats is None else beats
        if not self.queue:
            self.budget = 0
        self.queue.append((index, beats))
        self.quiet = False
        self.lines.append("send %d %d" % (index, beats))

    def wait_sent(self, index, beats):
        self.lines.append("wait_sent %d %d" % (index, beats))
        self.resolve(index)
        self.budget = self.beats - beats if self.queue else None

    def wait_accept(self, index):
        self.lines.append("wait_accept %d" % index)
        self.resolve(index)
        self.budget = self.beats - 1 if self.queue else None

    def wait_done(self):
        self.lines.append("wait_done")
        self.resolve()
        self.budget = None
        self.quiet = True
        if self.snapshot_outstanding and self.admitted_since_request:
            # taken at a window the testbench finds out, so its words stay unknown here
            self.slice.snapshot_pending = False
            self.slice.snapshot_valid = True
            self.slice.snapshot_segment = None
            self.slice.snapshot_words = [None] * bm.TAP_WORDS
            self.slice.events |= 1 << bm.EV_SNAPSHOT_DONE
            self.snapshot_outstanding = False

    def orphan(self, beats):
        if not self.queue:
            self.budget = 0
        self.lines.append("orphan %d" % beats)
        self.slice.orphan(beats)
        self.quiet = False

    def cycles(self, count):
        self.lines.append("cycles %d" % count)
        if self.budget is not None:
            self.budget -= count

    def reset(self, cycles=4, line=None):
        self.resolve()
        self.lines.append(line or "reset %d" % cycles)
        self.slice.reset()
        self.queue = []
        self.budget = None
        self.epoch += 1
        self.quiet = True
        self.snapshot_outstanding = False
        self.snapshot_expected = None

    def traffic(self, gap_pct, stall_pct, stall_long=0):
        self.lines.append("traffic %d %d %d" % (gap_pct, stall_pct, stall_long))

    # SNAPSHOTS

    def snapshot_request(self, free=False):
        self.write(REG_TAP_CTRL, 2, expect=False, free=free)
        self.snapshot_outstanding = True
        self.admitted_since_request = False
        self.lines.append("snapshot_mark")

    def snapshot_next(self, index):
        """A request while nothing is in flight, so the next segment sent (index) takes it."""
        assert self.quiet and not self.queue
        self.snapshot_request()
        self.snapshot_expected = index

    def snapshot_of(self, index):
        """A request just made is taken by the open segment index, the only one in flight."""
        window = next(entry[-1] for entry in self.windows if entry[2] == index and entry[0] == self.epoch)
        self.slice.snapshot_taken(window)
        self.snapshot_outstanding = False

    def snapshot_check(self, index=-1, pace=0):
        self.lines.append("snapshot_check %d %d" % (index, pace))
        if self.snapshot_outstanding:
            # the testbench waits for it and finds its window
            self.slice.snapshot_pending = False
            self.slice.snapshot_valid = True
            self.slice.snapshot_segment = None
            self.slice.snapshot_words = [None] * bm.TAP_WORDS
            self.slice.events |= 1 << bm.EV_SNAPSHOT_DONE
            self.snapshot_outstanding = False

    # EVENTS

    def check_events(self):
        assert self.quiet, "events are read only with nothing in flight"
        self.lines.append("check_events %02x %02x" % (self.slice.events, 0xFF & ~self.slice.unknown_events))
        self.slice.events = 0
        self.slice.unknown_events = 0

    def counters(self):
        assert self.quiet
        for addr in (REG_SEG_IN, REG_SEG_OUT, REG_ORPHANS, REG_ERROR_POWER, REG_ACTIVE_CTRL, REG_ACTIVE_WINDOW, REG_STATUS):
            self.read(addr)

    # OUTPUT

    def write_files(self, out, extra=None):
        os.makedirs(out, exist_ok=True)
        if self.queue:
            raise RuntimeError("segments still queued at the end of the scenario")
        with open(os.path.join(out, "scenario.txt"), "w") as handle:
            handle.write("".join(line + "\n" for line in self.lines))
        with open(os.path.join(out, "input.hex"), "w") as handle:
            for samples in self.segments:
                handle.write("".join(line + "\n" for line in bm.pack_input(samples, self.lanes)))
        with open(os.path.join(out, "windows.txt"), "w") as handle:
            for epoch, seq, number, length, _ in self.windows:
                handle.write("%d %d %d %d\n" % (epoch, seq, number, length))
        with open(os.path.join(out, "expected.hex"), "w") as handle:
            for *_, window in self.windows:
                handle.write("".join(line + "\n" for line in window.lines))
        with open(os.path.join(out, "taps.hex"), "w") as handle:
            for *_, window in self.windows:
                handle.write("".join("%08x\n" % word for word in window.taps_words))
        with open(os.path.join(out, "epow.txt"), "w") as handle:
            for epoch, seq, number, _, window in self.windows:
                handle.write("%d %d %d %08x %02x\n" % (epoch, seq, number, window.result.epow, window.events))
        with open(os.path.join(out, "cover.json"), "w") as handle:
            json.dump(datapath_cover(self), handle, indent=1)
        if extra:
            with open(os.path.join(out, "measure.json"), "w") as handle:
                json.dump(extra, handle, indent=1)


# DATAPATH COVER FROM THE MODEL


def datapath_cover(case):
    """What the model saw on each window, in the order of windows.txt.

    The runner adds up the windows that the testbench saw leave whole, which
    the design matched bit for bit.
    """
    entries = []
    for epoch, seq, number, length, window in case.windows:
        cover = {"rings": [0] * 16, "ring_fallback": 0}
        y = window.result.y
        events = window.result.events
        cover["output_saturated"] = int(np.sum((y == 511) | (y == -512)))
        cover["tap_saturated"] = events >> bm.EV_TAP_SATURATED & 1
        cover["illegal"] = int(not window.result.legal)
        cover["aborted"] = events >> bm.EV_SEGMENT_ABORTED & 1
        cover["load"] = events >> bm.EV_LOAD_DONE & 1
        cover["bank_invalid"] = events >> bm.EV_BANK_INVALID & 1
        bank = window.bank_model
        if window.modes.rde and window.modes.eq_en:
            power = y[..., 0] ** 2 + y[..., 1] ** 2
            count = max(1, min(bank.ring_count, 16))
            ring = np.sum(np.cumprod(power[..., None] >= bank.threshold[:count], axis=-1), axis=-1)
            cover["ring_fallback"] = int(np.sum(ring >= count))
            cover["rings"] = np.bincount(np.minimum(ring, count - 1).reshape(-1), minlength=16).tolist()
        error = bm.errors(y, window.modes, bank)
        cover["error_saturated"] = int(np.sum((error == 8191) | (error == -8192)))
        entries.append(cover)
    return entries


# CHANNEL


def settings_of(args, **changes):
    values = dict(seed=args.seed, cd_psnm=args.cd_psnm, pol_rate=args.pol_rate, dgd_ps=args.dgd_ps, pdl_db=args.pdl_db,
                  crosstalk=args.crosstalk, linewidth_hz=args.linewidth_hz, snr_db=args.snr, slices=args.slices,
                  slice_index=args.slice, start=args.start, length=args.length, segments=args.segments, lanes=args.lanes)
    values.update(changes)
    return gen.Settings(**values)


def channel_segments(args, **changes):
    return gen.slice_segments(settings_of(args, **changes))


def slice_modes(args, number):
    return bm.Modes(cd_en=1, eq_en=1, rde=int(number >= CMA_SEGMENTS), step_cma=STEP_CMA, step_rde=STEP_RDE,
                    start=args.start, length=args.length)


def design_bank(args, cd_psnm=None, matched=None, guard=None):
    return cases.bank_words(args.cd_psnm if cd_psnm is None else cd_psnm, args.matched if matched is None else matched,
                            guard=args.guard if guard is None else guard)


def bring_up(case, args, words, ctrl=None, window=None):
    """Shadow bank, modes and the swap, as firmware does after reset."""
    case.write_bank(words)
    case.commit(ctrl_word() if ctrl is None else ctrl, window_word(args.start, args.length) if window is None else window,
                swap=True)


def run_slice(case, args, segments):
    """Every segment of the slice back to back, CMA for the first 8 and RDE from the 9th."""
    indices = [case.segment(block) for block in segments["samples"]]
    for index in indices:
        case.send(index)
    for number, index in enumerate(indices):
        if number + 1 == CMA_SEGMENTS and number + 1 < len(indices):
            case.wait_sent(index, 8)
            case.commit(ctrl_word(rde=1))
    case.wait_done()
    return indices


def final_checks(case):
    case.wait_done()
    case.counters()
    case.check_events()


def random_taps(case, scale=0.3):
    taps = bm.reset_taps()
    noise = case.rng.normal(0, scale * bm.TAP_ONE, size=taps.shape).astype(np.int64)
    taps = np.clip(taps + noise, -(1 << 23), (1 << 23) - 1)
    words = [int(w) for w in bm.taps_to_words(taps)]
    # bits 31:24 are ignored on a write, so some words carry junk there
    return [w ^ (int(case.rng.integers(0, 256)) << 24) if number % 7 == 3 else w for number, w in enumerate(words)]


# SCENARIOS


def scenario_smoke(case, args):
    segments = channel_segments(args)
    case.read(REG_ID)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    for index in indices[:-1]:
        case.send(index)
    case.wait_done()
    case.snapshot_next(indices[-1])
    case.send(indices[-1])
    case.wait_done()
    case.snapshot_check(indices[-1], 0)
    final_checks(case)


def scenario_slice(case, args):
    """The slice's own channel from the reset taps, for throughput, SNR, convergence and tracking."""
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    run_slice(case, args, segments)
    final_checks(case)
    extra = {"kind": args.measure, "snr_db": args.snr, "lanes": args.lanes, "length": args.length,
             "settled_limit": 24, "steady_from": args.segments - 10}
    np.savez_compressed(os.path.join(args.out, "transmitted.npz"), symbols=segments["symbols"], phase=segments["phase"])
    if args.measure == "float":
        powers = cases.float_powers(segments, words, lambda n: slice_modes(args, n), lanes=args.lanes)
        extra["float_powers"] = powers.tolist()
        extra["steady_from"] = 24
    if args.measure == "track":
        fixed = channel_segments(args, pol_rate=0.0)
        taps = bm.reset_taps()
        bank = bm.Bank.from_words(words["cd"], words["guard"], words["ring_count"], words["cma_radius"], words["ring"])
        powers = []
        for number, block in enumerate(fixed["samples"]):
            result = bm.run_segment(block, slice_modes(args, number), bank, taps, lanes=args.lanes)
            taps = result.taps
            powers.append(cases.window_powers(result.y, fixed["symbols"][number], fixed["phase"][number]))
        extra["fixed_powers"] = np.array(powers).tolist()
        extra["steady_from"] = 24
    return extra


def scenario_latency_sweep(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    if args.lanes == 4:
        windows = [(67, 888), (67, 4), (200, 600), (400, 400), (600, 300), (800, 100), (890, 68), (954, 4), (1018, 4)]
    else:
        windows = [(67, 891), (67, 4), (201, 601), (399, 401), (600, 301), (801, 99), (889, 69), (954, 4), (1018, 4)]
    indices = [case.segment(segments["samples"][n % len(segments["samples"])]) for n in range(len(windows))]
    case.send(indices[0])
    for number, (start, length) in enumerate(windows[1:], 1):
        case.wait_sent(indices[number - 1], 8)
        case.commit(ctrl_word(), window_word(start, length))
        case.send(indices[number])
    final_checks(case)


def scenario_gaps_same(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    first = []
    for half in range(2):
        if half:
            case.reset(3)
            case.traffic(30, 30, 0)
            # the bank written in the first half is kept through the reset
            case.commit(ctrl_word(), window_word(args.start, args.length), swap=True)
        else:
            bring_up(case, args, words)
        indices = [case.segment(block) for block in segments["samples"]]
        for index in indices[:-1]:
            case.send(index)
        case.wait_sent(indices[3], 8)
        case.commit(ctrl_word(rde=1))
        case.wait_done()
        case.snapshot_next(indices[-1])
        case.send(indices[-1])
        case.wait_done()
        case.snapshot_check(indices[-1], 0)
        final_checks(case)
        lines = [window.lines for *_, window in case.windows[-len(indices):]]
        if half and lines != first:
            raise RuntimeError("the model gives different windows for the same segments")
        first = lines


def scenario_load_in_flight(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    case.send(indices[0])
    case.wait_done()
    # bank 0 with other rings, whose top thresholds are lowered so that the
    # outer powers find no ring and fall back to the last one
    other = dict(words)
    ring = list(words["ring"])
    count = words["ring_count"]
    for number in range(count - 4, count):
        ring[2 * number + 1] = ring[2 * (count - 5) + 1]
    other["ring"] = ring
    other["cma_radius"] = words["cma_radius"] * 9 // 10
    case.write_bank(other)
    staged = random_taps(case, 0.05)
    case.write_staged(staged)
    for number in range(1, len(indices)):
        case.send(indices[number])
    case.wait_sent(indices[7], 8)
    case.write(REG_TAP_CTRL, 1, expect=False)
    case.commit(ctrl_word(rde=1), swap=True)
    case.read(REG_STATUS)
    case.wait_done()
    case.read(REG_LOAD_SEGMENT)
    case.read(REG_ACTIVE_GUARD)
    final_checks(case)
    last = case.segment(segments["samples"][0])
    case.snapshot_next(last)
    case.send(last)
    case.wait_done()
    case.snapshot_check(last, 0)
    final_checks(case)


def scenario_staged_write_pending(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    staged = random_taps(case, 0.1)
    case.write_staged(staged)
    indices = [case.segment(block) for block in segments["samples"]]
    case.send(indices[0])
    case.send(indices[1])
    case.wait_done()
    case.write(REG_TAP_CTRL, 1, expect=False)
    case.read(REG_STATUS)
    case.write(STAGED_BASE + 4 * 5, 0x123456, expect=True)
    case.write(STAGED_BASE + 4 * 87, 0xFFFFFF, expect=True)
    case.read(STAGED_BASE + 4 * 5)
    case.read(STAGED_BASE + 4 * 87)
    case.write(REG_TAP_CTRL, 1, expect=True)
    case.write(REG_TAP_CTRL, 3, expect=True)
    case.read(REG_STATUS)
    for number in range(0, 88, 11):
        case.read(STAGED_BASE + 4 * number)
    case.snapshot_next(indices[2])
    case.send(indices[2])
    case.wait_done()
    case.snapshot_check(indices[2], 0)
    case.read(REG_LOAD_SEGMENT)
    case.read(REG_SNAPSHOT_SEGMENT)
    case.read(REG_STATUS)
    case.write(STAGED_BASE + 4 * 5, 0x123456, expect=False)
    case.read(STAGED_BASE + 4 * 5)
    final_checks(case)

    # a load and a snapshot at the same window boundary: the snapshot holds
    # the state after the earlier window, before the load
    case.write_staged(random_taps(case, 0.1))
    case.send(indices[3])
    case.send(indices[4])
    case.wait_sent(indices[3], 8)
    case.write(REG_TAP_CTRL, 3, expect=False)
    case.lines.append("snapshot_mark")
    case.snapshot_of(indices[3])
    case.wait_done()
    case.snapshot_check(indices[3], 0)
    case.read(REG_LOAD_SEGMENT)
    final_checks(case)


def scenario_snapshot_slow(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    for index in indices:
        case.send(index)
    pace = 40 if args.lanes == 4 else 100
    case.wait_sent(indices[2], 8)
    case.snapshot_request()
    case.snapshot_check(-1, pace)
    case.lines.append("snapshot_sweep %d %d" % (indices[0], indices[-3]))
    case.wait_done()
    case.read(REG_STATUS)
    final_checks(case)


def scenario_after_adapting(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"][:8]]
    zero = case.segment(np.zeros((2, NFFT, 2), dtype=np.int64))
    tail = [case.segment(block) for block in segments["samples"][8:]]
    order = indices + [zero] + tail
    cut_beats = case.beats // 3
    # 0-4 adapt, 5 has an illegal window, 6 is cut short by 7, 8 is all zero,
    # 9 is frozen, 10 runs with the equalizer off, 11 on adapt again
    for number, index in enumerate(order):
        case.send(index, cut_beats if number == 6 else None)
    case.wait_sent(order[4], 8)
    case.commit(ctrl_word(), window_word(args.start - 8, args.length))
    case.wait_sent(order[5], 8)
    case.commit(ctrl_word(), window_word(args.start, args.length))
    case.snapshot_request()
    case.wait_sent(order[8], 8)
    case.commit(ctrl_word(freeze=1))
    case.wait_sent(order[9], 8)
    case.commit(ctrl_word(eq=0))
    case.wait_sent(order[10], 8)
    case.commit(ctrl_word(rde=1))
    case.snapshot_check(-1, 0)
    case.snapshot_request(free=True)
    case.snapshot_check(-1, 0)
    case.wait_done()
    last = case.segment(segments["samples"][0])
    case.snapshot_next(last)
    case.send(last)
    case.wait_done()
    case.snapshot_check(last, 0)
    final_checks(case)


def scenario_full_scale(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    rng = case.rng
    negative = np.full((2, NFFT, 2), -128, dtype=np.int64)
    broadband = rng.choice([-128, 127], size=(2, NFFT, 2)).astype(np.int64)
    nyquist = np.where(np.arange(NFFT)[None, :, None] % 2 == 0, 127, -128) * np.ones((2, NFFT, 2), dtype=np.int64)
    normal = [case.segment(block) for block in segments["samples"]]
    plan = [normal[0], case.segment(negative), normal[1], case.segment(broadband), case.segment(nyquist), normal[2]]
    for index in plan:
        case.send(index)
    case.wait_done()
    case.check_events()
    # bypassed CD, then step 0 on full-scale data to drive the taps into saturation
    case.commit(ctrl_word(cd=0))
    case.send(case.segment(negative))
    case.send(case.segment(broadband))
    case.wait_done()
    case.commit(ctrl_word(step_cma=0))
    hard = [case.segment(broadband), case.segment(rng.choice([-128, 127], size=(2, NFFT, 2)).astype(np.int64))]
    for index in hard:
        case.send(index)
    case.wait_done()
    case.snapshot_next(normal[3])
    case.send(normal[3])
    case.wait_done()
    case.snapshot_check(normal[3], 0)
    final_checks(case)


def scenario_sink_stalls(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    case.traffic(0, 40, 1)
    half = len(indices) // 2
    for index in indices[:half]:
        case.send(index)
    case.wait_done()
    case.lines.append("sink_hold 1")
    for index in indices[half:]:
        case.send(index)
    case.lines.append("wait_credit_stall %d" % 20000)
    case.cycles(3000)
    case.lines.append("sink_hold 0")
    final_checks(case)


def scenario_reset_mid(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    case.send(indices[0])
    case.wait_done()
    # bank 0 gets its guard and rings, so segments before the next swap are known
    case.write_rings(words)
    case.write_staged(random_taps(case, 0.05))

    # a reset in the middle of segment 3, with a load and a snapshot pending
    case.traffic(5, 10, 0)
    for index in indices[1:5]:
        case.send(index)
    case.wait_sent(indices[3], case.beats // 2)
    case.write(REG_TAP_CTRL, 3, expect=False)
    case.reset(3)
    case.send(indices[5])
    case.read(REG_ID, free=True)
    case.lines.append("check_ready_low 1")
    case.lines.append("check_accept %d 1" % indices[5])
    case.wait_done()
    case.read(REG_STATUS)
    for number in (0, 11, 43, 87):
        case.read(STAGED_BASE + 4 * number)
    case.counters()
    case.check_events()

    # the write met by the reset is cancelled
    case.reset(line="apb_reset 1 %04x %08x 1 3" % (REG_CTRL, ctrl_word()))
    case.read(REG_CTRL)
    case.commit(ctrl_word(), window_word(args.start, args.length), swap=True)
    case.send(indices[6])
    case.wait_done()

    # a reset while a cut segment is padded drops the start beat held behind it
    case.send(indices[7], case.beats // 2)
    case.send(indices[8])
    case.wait_sent(indices[8], 1)
    case.reset(2)
    case.read(REG_STATUS)
    case.counters()
    case.commit(ctrl_word(), window_word(args.start, args.length), swap=True)
    case.write(REG_TAP_CTRL, 1, expect=False)
    case.snapshot_next(indices[9])
    case.send(indices[9])
    case.wait_done()
    case.snapshot_check(indices[9], 0)
    case.read(REG_LOAD_SEGMENT)
    final_checks(case)


def scenario_bank_swap_mid(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    case.send(indices[0])
    case.wait_done()
    other = design_bank(args, matched=not args.matched)
    other["cma_radius"] = words["cma_radius"] * 11 // 10
    case.write_bank(other)
    case.write_staged(random_taps(case, 0.05))
    for index in indices[1:]:
        case.send(index)
    case.wait_sent(indices[3], case.beats // 2)
    case.commit(swap=True)
    case.read(REG_STATUS)
    case.wait_accept(indices[4])
    case.cycles(2)
    case.read(REG_STATUS)
    case.read(REG_GUARD, busy=True, expect=True)
    case.write(REG_CMA_RADIUS, 5, busy=True, expect=True)
    case.wait_accept(indices[6])
    case.commit(swap=True)
    case.wait_accept(indices[8])
    case.write(REG_TAP_CTRL, 1, expect=False)
    case.wait_done()
    case.read(REG_ACTIVE_GUARD)
    case.read(REG_LOAD_SEGMENT)
    case.read(REG_GUARD)
    final_checks(case)


def scenario_apb_errors(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    case.read(REG_ID)
    case.read(REG_WINDOW)
    case.read(REG_ACTIVE_WINDOW)
    case.read(REG_COMMIT)
    case.read(REG_TAP_CTRL)
    # map holes, misaligned addresses and partial strobes
    for addr in (0x054, 0x058, 0x0FC, 0x180, 0x3FC, 0x560, 0x7FC, 0x960, 0x1000, 0x1FFC, 0x4000, 0x8000, 0xFFFC):
        case.read(addr)
        case.write(addr, 0xFFFFFFFF)
    for addr in (0x005, 0x006, 0x007, 0x402, 0x2001):
        case.read(addr)
        case.write(addr, 0x1)
    for strobes in (0x0, 0x1, 0x7, 0xE, 0x8):
        case.write(REG_CTRL, 0x3FFF, strobes=strobes)
        case.write(STAGED_BASE, 0x7, strobes=strobes)
        case.write(CD_BASE + 8, 0x7, strobes=strobes)
    case.read(REG_CTRL)
    # read-only registers and SNAPSHOT
    for addr in (0x000, 0x010, 0x020, 0x028, 0x02C, 0x030, 0x034, 0x038, 0x03C, 0x040, 0x050, SNAPSHOT_BASE,
                 SNAPSHOT_BASE + 4 * 87):
        case.write(addr, 0x5A5A5A5A)
    case.read(SNAPSHOT_BASE)
    # fields, ring count and commit refusals
    case.write(REG_CTRL, 0xFFFFFFFF)
    case.read(REG_CTRL)
    case.write(REG_WINDOW, 0xFFFFFFFF)
    case.read(REG_WINDOW)
    case.write(REG_IRQ_EN, 0xFFFFFFFF)
    case.read(REG_IRQ_EN)
    case.write(REG_IRQ_EN, 0)
    case.write(REG_RING_COUNT, 16)
    case.write(REG_RING_COUNT, 17)
    case.write(REG_RING_COUNT, 31)
    case.read(REG_RING_COUNT)
    case.write(REG_GUARD, 0xFFFFFFFF)
    case.read(REG_GUARD)
    case.write(REG_CMA_RADIUS, 0xFFFFFFFF)
    case.read(REG_CMA_RADIUS)
    case.write(RING_BASE + 4, 0xFFFFFFFF)
    case.read(RING_BASE + 4)
    case.write(STAGED_BASE + 8, 0xAB800001)
    case.read(STAGED_BASE + 8)
    case.write(STAGED_BASE + 12, 0x127FFFFF)
    case.read(STAGED_BASE + 12)
    for start, length in ((2, 888), (68, 1025), (68, 0), (68, 2), (3, 1020), (1019, 4)):
        case.write(REG_WINDOW, window_word(start, length))
        case.write(REG_COMMIT, 1, expect=True)
    case.write(REG_WINDOW, window_word(3, 1016 if args.lanes == 4 else 1019))
    case.write(REG_COMMIT, 0)
    case.read(REG_STATUS)
    if args.lanes == 4:
        case.write(REG_WINDOW, window_word(68, 886))
        case.write(REG_COMMIT, 1, expect=True)
    # bring up, with a commit while one is pending and the shadow refused while the swap is pending
    case.write_bank(words)
    case.write(REG_CTRL, ctrl_word())
    case.write(REG_WINDOW, window_word(args.start, args.length))
    case.write(REG_COMMIT, 3, expect=False)
    case.write(REG_COMMIT, 1, expect=True)
    case.write(REG_COMMIT, 3, expect=True)
    case.read(REG_STATUS)
    case.read(REG_GUARD, expect=True)
    case.write(REG_GUARD, 0, expect=True)
    case.write(REG_RING_COUNT, 3, expect=True)
    case.read(REG_CMA_RADIUS, expect=True)
    case.write(RING_BASE, 1, expect=True)
    case.read(RING_BASE + 0x7C, expect=True)
    case.write(CD_BASE, 1, expect=True)
    case.read(CD_BASE + 4 * 2047, expect=True)
    # shadow busy behind the swap
    indices = [case.segment(block) for block in segments["samples"]]
    case.send(indices[0])
    case.send(indices[1])
    case.wait_done()
    case.write_bank(words)
    case.send(indices[2])
    case.send(indices[3])
    case.wait_sent(indices[2], case.beats // 2)
    case.commit(swap=True)
    case.wait_accept(indices[3])
    case.cycles(2)
    case.read(REG_GUARD, busy=True, expect=True)
    case.write(RING_BASE + 8, 9, busy=True, expect=True)
    case.read(CD_BASE + 12, busy=True, expect=True)
    case.wait_done()
    case.read(REG_GUARD)
    # pending load and snapshot refusals
    case.write_staged(random_taps(case, 0.02))
    case.write(REG_TAP_CTRL, 1)
    case.write(REG_TAP_CTRL, 1, expect=True)
    case.write(STAGED_BASE, 0, expect=True)
    case.snapshot_next(indices[4])
    case.write(REG_TAP_CTRL, 2, expect=True)
    case.write(REG_TAP_CTRL, 3, expect=True)
    case.read(SNAPSHOT_BASE, expect=True)
    case.read(REG_STATUS)
    case.read(REG_TAP_CTRL)
    case.read(REG_COMMIT)
    case.send(indices[4])
    case.wait_done()
    case.snapshot_check(indices[4], 0)
    case.read(SNAPSHOT_BASE + 4 * 10)
    final_checks(case)
    # LOAD with SNAPSHOT is refused while only the snapshot is pending, and no load follows
    case.write_staged(random_taps(case, 0.2))
    case.snapshot_next(indices[5])
    case.write(REG_TAP_CTRL, 3, expect=True)
    case.read(REG_STATUS)
    case.send(indices[5])
    case.wait_done()
    case.snapshot_check(indices[5], 0)
    case.read(REG_LOAD_SEGMENT)
    final_checks(case)


def scenario_frame_errors(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    case.orphan(3)
    case.send(indices[0], case.beats // 2)
    case.send(indices[1], 1)
    case.send(indices[2], case.beats - 1)
    case.send(indices[3])
    case.orphan(1)
    case.send(indices[4])
    final_checks(case)
    # an orphan that finds no credit waits like a start beat
    case.lines.append("sink_hold 1")
    for index in indices[5:9]:
        case.send(index)
    case.orphan(2)
    case.send(indices[9])
    case.lines.append("wait_credit_stall %d" % 40000)
    case.cycles(500)
    case.lines.append("sink_hold 0")
    case.send(indices[10], 5)
    case.send(indices[11])
    final_checks(case)


def scenario_irq(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    bring_up(case, args, words)
    indices = [case.segment(block) for block in segments["samples"]]
    case.lines.append("irq_check 0")
    case.orphan(2)
    case.send(indices[0])
    case.wait_done()
    case.lines.append("irq_check 0")
    case.write(REG_IRQ_EN, 1 << bm.EV_FRAME_ORPHAN)
    case.lines.append("irq_check 1")
    case.write(REG_EVENTS, 1 << bm.EV_FRAME_ORPHAN)
    case.lines.append("irq_check 0")
    case.check_events()
    # threshold between the error powers of the next segments
    probe = copy.deepcopy(case.slice)
    powers = [probe.admit(case.segments[index]).result.epow for index in indices[1:5]]
    threshold = int(np.median(powers))
    case.write(REG_EPOW_THRESHOLD, threshold)
    case.read(REG_EPOW_THRESHOLD)
    case.write(REG_IRQ_EN, 1 << bm.EV_ERROR_POWER_HIGH)
    for index in indices[1:5]:
        case.send(index)
    case.wait_done()
    high = case.slice.events >> bm.EV_ERROR_POWER_HIGH & 1
    case.lines.append("irq_check %d" % high)
    case.read(REG_ERROR_POWER)
    case.check_events()
    case.lines.append("irq_check 0")
    case.write(REG_EPOW_THRESHOLD, 0xFFFFFFFF)
    case.write(REG_IRQ_EN, 0xFF)
    case.snapshot_next(indices[5])
    case.send(indices[5])
    case.wait_done()
    case.lines.append("irq_check 1")
    case.snapshot_check(indices[5], 0)
    case.check_events()
    case.lines.append("irq_check 0")
    case.write(REG_IRQ_EN, 0)
    final_checks(case)


def scenario_cd_table(case, args):
    segments = channel_segments(args)
    words = design_bank(args)
    case.write_bank(words)
    for number in range(NFFT):
        case.read(CD_BASE + 4 * number)
    for number in range(32):
        case.read(RING_BASE + 4 * number)
    case.read(REG_GUARD)
    case.read(REG_RING_COUNT)
    case.read(REG_CMA_RADIUS)
    case.commit(ctrl_word(), window_word(args.start, args.length), swap=True)
    indices = [case.segment(block) for block in segments["samples"]]
    case.send(indices[0])
    case.send(indices[1])
    case.wait_done()
    case.read(REG_ACTIVE_GUARD)
    # the other bank with half the dispersion, then the stage bypassed
    other = design_bank(args, cd_psnm=args.cd_psnm / 2)
    case.write_bank(other)
    for number in range(0, NFFT, 7):
        case.read(CD_BASE + 4 * number)
    case.read(REG_GUARD)
    case.commit(swap=True)
    case.send(indices[2])
    case.send(indices[3])
    case.wait_done()
    case.read(REG_ACTIVE_GUARD)
    case.read(REG_GUARD)
    case.read(CD_BASE + 4 * 100)
    case.commit(ctrl_word(cd=0))
    case.send(indices[4])
    case.send(indices[5])
    case.wait_done()
    case.read(REG_ACTIVE_CTRL)
    final_checks(case)


SCENARIOS = {
    "smoke": scenario_smoke,
    "slice": scenario_slice,
    "latency_sweep": scenario_latency_sweep,
    "gaps_same": scenario_gaps_same,
    "load_in_flight": scenario_load_in_flight,
    "staged_write_pending": scenario_staged_write_pending,
    "snapshot_slow": scenario_snapshot_slow,
    "after_adapting": scenario_after_adapting,
    "full_scale": scenario_full_scale,
    "sink_stalls": scenario_sink_stalls,
    "reset_mid": scenario_reset_mid,
    "bank_swap_mid": scenario_bank_swap_mid,
    "apb_errors": scenario_apb_errors,
    "frame_errors": scenario_frame_errors,
    "irq": scenario_irq,
    "cd_table": scenario_cd_table,
}


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=4, choices=[1, 4])
    parser.add_argument("--snr", type=float, default=22.0)
    parser.add_argument("--cd-psnm", type=float, default=3400.0)
    parser.add_argument("--pol-rate", type=float, default=0.0)
    parser.add_argument("--crosstalk", type=float, default=0.0, help="|J_XY|^2 of the fixed rotation, negative for Haar random")
    parser.add_argument("--dgd-ps", type=float, default=1.0)
    parser.add_argument("--pdl-db", type=float, default=1.0)
    parser.add_argument("--linewidth-hz", type=float, default=100e3)
    parser.add_argument("--slices", type=int, default=36)
    parser.add_argument("--slice", type=int, default=0)
    parser.add_argument("--start", type=int, default=68)
    parser.add_argument("--length", type=int, default=888)
    parser.add_argument("--guard", type=int, default=None, help="guard written with the table (default: designed)")
    parser.add_argument("--segments", type=int, default=4)
    parser.add_argument("--plain", dest="matched", action="store_false", help="CD table without the matched filter")
    parser.add_argument("--measure", default="none", choices=["none", "float", "converge", "track"])
    parser.add_argument("--out", required=True)
    return parser.parse_args(argv)


def main(argv=None):
    args = parse_args(argv)
    os.makedirs(args.out, exist_ok=True)
    case = Case(args.lanes, args.seed)
    extra = SCENARIOS[args.scenario](case, args)
    case.write_files(args.out, extra)
    summary = {"scenario": args.scenario, "seed": args.seed, "lanes": args.lanes, "windows": len(case.windows),
               "segments": len(case.segments), "lines": len(case.lines)}
    with open(os.path.join(args.out, "meta.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    print("%s: %s, %d windows, %d scenario lines" % (args.out, args.scenario, len(case.windows), len(case.lines)))


if __name__ == "__main__":
    main()
