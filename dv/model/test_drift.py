import random

import pytest

from pmd_cal import (AIR, BAD, COEF, MAP, PILEUP, RATE, ListBuilder, air_image, bad_image,
                     coef_image, map_image, pileup_image, rate_image)
from pmd_model import Config, DriftReads, Memory, Model
from pmd_model import arith
from pmd_model.arith import log_l
from test_binning import SCALE, Reference, air_table, identity_slots, pileup_flat, window_sums

CFG = Config(PIXELS_MAX=256)
DESC, DATA = 0x1000, 0x10000
CTRL, PPV, ROW, TIMEOUT = 0x010, 0x020, 0x024, 0x028
DEGREE, FLUX_REF, SAT_LEVEL, RATE_SHIFT, MODES, DRIFT = 0x040, 0x044, 0x04C, 0x050, 0x058, 0x05C
OUT_SHIFT, ACTIVE_MODES, EDGE_GAIN, CORNER_GAIN = 0x060, 0x084, 0x0A0, 0x0C0
DESC_LO, DESC_COUNT, LOAD_CTRL, LOAD_STATUS = 0x100, 0x108, 0x10C, 0x110
DRIFT_OFFSET, DRIFT_ESTIMATE = 0x380, 0x3A0

SHARING, PILEUP_ON, BINNING, DRIFT_ON = 1, 2, 4, 8
SATURATED = 1 << 1
SUM_TRUNCATED, SUM_OVERLONG, SUM_FLUX_FAULT, SUM_ROW_WIDE = 1, 2, 8, 64
WORD = 0xFFFFFFFF
FULL = (RATE, AIR, BAD, MAP)


def reg(model, addr):
    read = model.apb_read(addr)
    assert not read.pslverr and read.mask == WORD, hex(addr)
    return read.data


def signed32(word):
    return word - (1 << 32) if word >> 31 else word


def find_count(residue):
    """A count t < 2^16 with L(t) = residue mod 256, so that v = (air << 8) - L(t) is chosen
    exactly through air."""
    for t in range(1, 1 << 16):
        if log_l(t) % 256 == residue:
            return t
    raise AssertionError(residue)


# TEST BENCH
class DriftBench:
    """A model with a flat rate gain (m is the raw count at the default gain of 1), identity
    groups and DRIFT staged; every view is closed by the idle timeout, so no view is opened
    that the test did not ask for.

    The attributes are those that test_binning.Reference reads.
    """

    def __init__(self, cfg=CFG, modes=DRIFT_ON, left=1, right=1, shift=0, bad=(), air=None,
                 sat_level=0xFFFF, gain=1 << 20, edge=None, corner=None, pileup=None,
                 flux_ref=1):
        self.cfg = cfg
        self.gain = gain
        self.memory = Memory()
        self.model = Model(cfg, self.memory.read, resp_error=self.memory.resp_error)
        self.air = air or air_table(cfg)
        self.bad = [p in set(bad) for p in range(cfg.PIXELS_MAX)]
        self.pileup = pileup
        self.edge = list(edge or [0] * cfg.BINS)
        self.corner = list(corner or [0] * cfg.BINS)
        self.sat_level = sat_level
        self.x_max = 0xFFFF
        self.flux_ref = flux_ref
        self.number = 0
        self.lists = 0
        model = self.model
        for addr, value in ((DEGREE, 1), (FLUX_REF, flux_ref), (RATE_SHIFT, 12),
                            (SAT_LEVEL, sat_level), (TIMEOUT, 100)):
            assert not model.apb_write(addr, value)
        for m in range(cfg.MATERIALS):
            assert not model.apb_write(OUT_SHIFT + 4 * m, 0)
        for b in range(cfg.BINS):
            assert not model.apb_write(EDGE_GAIN + 4 * b, self.edge[b] & 0xFFFF)
            assert not model.apb_write(CORNER_GAIN + 4 * b, self.corner[b] & 0xFFFF)
        self.commit(FULL + ((PILEUP,) if pileup else ()), modes, left, right, shift, coef=True)
        assert not model.apb_write(CTRL, 1)

    def stage(self, modes, left, right, shift):
        assert not self.model.apb_write(MODES, modes)
        assert not self.model.apb_write(DRIFT, left | right << 8 | shift << 16)

    def images(self):
        cfg = self.cfg
        images = {RATE: rate_image([(self.gain, 0, 0)] * 32), AIR: air_image(cfg, self.air),
                  BAD: bad_image(cfg, self.bad),
                  MAP: map_image(cfg, [k % 2 for k in range(cfg.PIXELS_MAX)])}
        if self.pileup:
            images[PILEUP] = pileup_image(cfg, self.pileup)
        return images

    def start(self, tables, coef=False, quiesce=False):
        self.lists += 1
        base = DESC + 0x400 * self.lists
        builder = ListBuilder(self.memory, base, DATA + 0x40000 * self.lists)
        images = self.images()
        for kind in tables:
            builder.add(kind, images[kind])
        if coef:
            slots = {g: identity_slots(self.cfg, 1 << 14) for g in (0, 1)}
            builder.add(COEF, coef_image(self.cfg, 1, slots, 0, 2), 0, 2)
        model = self.model
        assert not model.apb_write(DESC_LO, base)
        assert not model.apb_write(DESC_COUNT, builder.count)
        assert not model.apb_write(LOAD_CTRL, 3 if quiesce else 1)

    def commit(self, tables, modes, left=1, right=1, shift=0, coef=False, quiesce=False):
        """Stage the modes and DRIFT, run a list of the named tables and commit it (no view is
        active)."""
        self.stage(modes, left, right, shift)
        self.start(tables, coef, quiesce)
        model = self.model
        assert (model.apb_read(LOAD_STATUS).data >> 8) & 0xF == 0
        model.commit_observed()
        assert model.pending is None and model.quiesce is None

    def header(self, ppv, row, flux=1):
        model = self.model
        assert not model.apb_write(PPV, ppv)
        assert not model.apb_write(ROW, row)
        if self.cfg.two_beat_header:
            model.stream_beat(self.number, 1)
            model.stream_beat(flux, 0)
        else:
            model.stream_beat(self.number | flux << 32, 1)
        self.number += 1

    def send(self, counts):
        for pixel in counts:
            self.model.stream_beat(sum(int(c) << (16 * b) for b, c in enumerate(pixel)), 0)

    def view(self, counts, ppv, row, flux=1):
        """One view of the given pixels, padded when short, closed by the idle timeout."""
        self.header(ppv, row, flux)
        self.send(counts)
        self.model.stream_idle(100)
        return self.drain()

    def drain(self):
        beats = list(self.model.expected)
        for beat in beats:
            self.model.check_output(beat.tdata, beat.tlast)
        assert self.model.drained() and not self.model.errors
        assert not self.model.in_flight
        return beats


# INDEPENDENT REFERENCE
class Drift:
    """Estimates and offsets by the formulas of Air-drift tracking, kept apart from the model."""

    def __init__(self, bins):
        self.estimate = [0] * bins
        self.offset = [0] * bins
        self.updates = 0

    def start(self, clears, copies):
        if clears:
            self.estimate = [0] * len(self.estimate)
        if copies:
            self.offset = [d // (1 << 16) for d in self.estimate]

    def update(self, b, value, shift):
        difference = value * (1 << 16) - self.estimate[b]
        self.estimate[b] += difference // (1 << shift)
        self.updates += 1


def clamp16(value):
    return min(max(value, 0), 0xFFFF)


def front_end(bench, raw):
    """(m, starved, saturated) of one pixel by the count-rate rules at the bench's flat gain."""
    piled = raw
    if bench.pileup:
        fraction = bench.pileup[0][0][0]
        spill = [0] + [(fraction * raw[b - 1] + (1 << 22)) >> 23 for b in range(1, len(raw))] + [0]
        piled = [raw[b] - spill[b] + spill[b + 1] for b in range(len(raw))]
    clamped = [min(max(v, 0), 0xFFFF) for v in piled]
    corrected = [min((bench.gain * v + (1 << 19)) >> 20, (1 << 20) - 1) for v in clamped]
    starved = [n < 1 or m == 0 for n, m in zip(raw, corrected)]
    saturated = any(n >= bench.sat_level or v > 0xFFFF for n, v in zip(raw, piled))
    return corrected, starved, saturated


def expect_pixels(bench, drift, counts, ppv, row, flux=1, modes=DRIFT_ON, left=1, right=1,
                  shift=0, clears=False, sharing=False):
    """Expected (x, updated bins, v) of every pixel of a view without binning, updating
    drift; x and v are None for a pad."""
    cfg = bench.cfg
    on = bool(modes & DRIFT_ON)
    drift.start(clears, on)
    norm = log_l(max(flux, 1)) - log_l(bench.flux_ref)
    accepted = len(counts)
    rate = [front_end(bench, counts[p] if p < accepted else [0] * cfg.BINS) for p in range(ppv)]
    usable = [p < accepted and not bench.bad[p] for p in range(ppv)]
    corrected = [r[0] for r in rate]
    result = []
    for p in range(ppv):
        if p >= accepted:
            result.append((None, [], None))
            continue
        m, starved, saturated = rate[p]
        t = m
        if sharing and usable[p]:
            de, dc = window_sums(corrected, p, row, ppv, usable)
            t = [min(max(m[b] + ((bench.edge[b] * de[b] + bench.corner[b] * dc[b] + (1 << 14)) >> 15),
                         0), (1 << 22) - 1) for b in range(cfg.BINS)]
            starved = [s or v == 0 for s, v in zip(starved, t)]
        levels = [None if starved[b] else (bench.air[p][b] << 8) - log_l(t[b]) + norm
                  for b in range(cfg.BINS)]
        offsets = drift.offset if on else [0] * cfg.BINS
        x = [0xFFFF if starved[b] else clamp16((levels[b] - offsets[b] + 128) >> 8)
             for b in range(cfg.BINS)]
        column = p % row
        reference = on and (column < left or column >= row - right)
        updated = []
        if reference and not bench.bad[p] and not saturated:
            updated = [b for b in range(cfg.BINS) if not starved[b]]
        for b in updated:
            drift.update(b, levels[b], shift)
        result.append((x, updated, levels))
    return result


def expect_blocks(bench, drift, counts, ppv, row, modes, left, right, shift, clears=False):
    """Expected (x, updated bins, v) of every block of a binned view (flux 1, so N = 0)."""
    cfg = bench.cfg
    on = bool(modes & DRIFT_ON)
    drift.start(clears, on)
    reference = Reference(bench, counts, ppv, row)
    columns = reference.columns
    result = []
    for k in range(len(reference.kind)):
        if reference.kind[k] != "good":
            result.append((None, [], None))
            continue
        n, t = reference.good[k], reference.t[k]
        starved = [v == 0xFFFF for v in reference.x[k]]
        levels = [None if starved[b] else (bench.air[k][b] << 8) - (log_l(t[b]) + SCALE[n])
                  for b in range(cfg.BINS)]
        offsets = drift.offset if on else [0] * cfg.BINS
        x = [0xFFFF if starved[b] else clamp16((levels[b] - offsets[b] + 128) >> 8)
             for b in range(cfg.BINS)]
        column = k % columns
        updated = []
        if on and (column < left or column >= columns - right) and n == 4 \
                and not reference.flags[k] & SATURATED:
            updated = [b for b in range(cfg.BINS) if not starved[b]]
        for b in updated:
            drift.update(b, levels[b], shift)
        result.append((x, updated, levels))
    return result


def check_beats(bench, drift, beats, expected):
    """Compare the model's beats with the reference and its estimates and offsets after them."""
    pixels = [b for b in beats if not b.tlast]
    assert len(pixels) == len(expected)
    for k, (beat, (x, updated, levels)) in enumerate(zip(pixels, expected)):
        if x is None:
            assert not beat.info["updates"], k
            continue
        assert beat.info["levels"] == levels, k
        assert beat.info["updates"] == updated, (k, beat.info["updates"], updated)
        if not bench.bad[beat.info["index"]] or beat.info.get("binned"):
            assert beat.info["x"] == x, (k, beat.info["x"], x)
    model = bench.model
    assert model.estimates == drift.estimate
    assert list(model.offsets) == drift.offset
    for b in range(bench.cfg.BINS):
        assert signed32(reg(model, DRIFT_OFFSET + 4 * b)) == drift.offset[b]
        assert signed32(reg(model, DRIFT_ESTIMATE + 4 * b)) == drift.estimate[b] >> 11
    return pixels


def random_counts(rng, cfg, pixels, low=2000, high=9000):
    return [[rng.randint(low, high) for _ in range(cfg.BINS)] for _ in range(pixels)]


# ARITHMETIC
def test_worked_example_arithmetic():
    estimate = arith.drift_update(0, 40960, 2)
    assert estimate == 671_088_640
    assert arith.drift_offset(estimate) == 10_240
    assert arith.offset_integral(1_000_000, 10_240) == 3_866
    assert arith.offset_integral(1_000_000, 0) == 3_906
    assert arith.drift_update(0, -1, 2) == -16_384
    assert arith.drift_offset(-16_384) == -1


def test_update_at_shift_0_and_15():
    rng = random.Random(3)
    for _ in range(200):
        estimate = rng.randint(-(1 << 42) + 1, (1 << 42) - 1)
        value = rng.randint(-(1 << 26) + 1, (1 << 26) - 1)
        assert arith.drift_update(estimate, value, 0) == value << 16
    # shift 15 rounds the step down, so a small negative step is -1 and never 0
    assert arith.drift_update(0, 1, 15) == 2
    assert arith.drift_update(0, -1, 15) == -2
    assert arith.drift_update(5, 0, 15) == 4
    assert arith.drift_update(-5, 0, 15) == -5
    assert arith.drift_update(32767, 0, 15) == 32766
    assert arith.drift_update(-32768, 0, 15) == -32767


def test_update_stays_between_old_estimate_and_level():
    rng = random.Random(5)
    top_estimate, top_value = (1 << 42) - 1, (1 << 26) - 1
    cases = [(e, v) for e in (-top_estimate, 0, top_estimate) for v in (-top_value, -1, 0, top_value)]
    cases += [(rng.randint(-top_estimate, top_estimate), rng.randint(-top_value, top_value))
              for _ in range(2000)]
    for estimate, value in cases:
        for shift in range(16):
            updated = arith.drift_update(estimate, value, shift)
            low, high = sorted((estimate, value << 16))
            assert low <= updated <= high
            assert -(1 << 42) <= updated < (1 << 42)
            offset = arith.drift_offset(updated)
            assert -(1 << 26) <= offset < (1 << 26)


def test_estimate_against_float64_moving_average():
    # The update is d += (V - d) / 2^s - f with f in [0, 1 - 2^-s], so the error against the
    # exact average E obeys err' = err * (1 - 2^-s) - f and stays in (-(2^s - 1), 0].
    rng = random.Random(9)
    for shift in range(16):
        for trial in range(3):
            level = rng.randint(-(1 << 25), 1 << 25)
            estimate, average = 0, 0.0
            slack = 2.0 ** shift / 256 + 1e-6
            for _ in range(600):
                level += rng.randint(-5000, 5000) if trial else rng.randint(-(1 << 20), 1 << 20)
                level = max(min(level, (1 << 26) - 1), -(1 << 26) + 1)
                estimate = arith.drift_update(estimate, level, shift)
                average += (level * 65536.0 - average) / 2.0 ** shift
                error = estimate - average
                assert -(2 ** shift - 1) - slack <= error <= slack, (shift, error)


@pytest.mark.parametrize("shift", [0, 1, 4, 8, 12, 15])
def test_constant_level_converges_within_the_floor_bound(shift):
    for value in ((1 << 26) - 1, -(1 << 26) + 1, 40_960, -1, 0, 3):
        for estimate in (0, (1 << 42) - 1, -(1 << 42) + 1):
            steps = 0
            while True:
                updated = arith.drift_update(estimate, value, shift)
                if updated == estimate:
                    break
                estimate = updated
                steps += 1
                assert steps < 50 * (1 << shift) + 100
            # the fixed points of the floor step: 0 <= (v << 16) - d < 2^s
            assert 0 <= (value << 16) - estimate < (1 << shift)
            assert arith.drift_offset(estimate) in ((value, value - 1) if shift else (value,))


def test_reference_column_rule():
    def columns(width, left, right):
        return [c for c in range(width) if arith.reference_column(c, width, left, right)]

    assert columns(8, 0, 0) == []
    assert columns(8, 1, 1) == [0, 7]
    assert columns(8, 3, 2) == [0, 1, 2, 6, 7]
    assert columns(5, 3, 3) == [0, 1, 2, 3, 4]
    assert columns(4, 15, 0) == [0, 1, 2, 3]
    assert columns(4, 0, 15) == [0, 1, 2, 3]
    assert columns(1, 0, 0) == [] and columns(1, 1, 0) == [0] and columns(1, 0, 1) == [0]


# REGISTERS
def test_drift_registers():
    model = Model(CFG)
    assert reg(model, DRIFT) == 0 and reg(model, MODES) == 0
    assert not model.apb_write(DRIFT, 0xFFFFFFFF) and reg(model, DRIFT) == 0x0F0F0F
    assert not model.apb_write(DRIFT, 0x00020301, 0b0101) and reg(model, DRIFT) == 0x020F01
    assert not model.apb_write(DRIFT, 0) and reg(model, DRIFT) == 0
    assert not model.apb_write(MODES, DRIFT_ON) and reg(model, MODES) == DRIFT_ON
    for b in range(CFG.BINS):
        assert reg(model, DRIFT_OFFSET + 4 * b) == 0 and reg(model, DRIFT_ESTIMATE + 4 * b) == 0
        assert model.apb_write(DRIFT_OFFSET + 4 * b, 1)  # read-only
        assert model.apb_write(DRIFT_ESTIMATE + 4 * b, 1)
    for bins in (2, 4, 6):
        wide = Model(Config(BINS=bins, PIXELS_MAX=256))
        for base in (DRIFT_OFFSET, DRIFT_ESTIMATE):
            assert not wide.apb_read(base + 4 * (bins - 1)).pslverr
            assert wide.apb_read(base + 4 * bins).pslverr and wide.apb_write(base + 4 * bins, 0)
            assert wide.apb_read(base + 4 * 7).pslverr


def test_drift_parameters_are_captured_at_start_and_committed():
    bench = DriftBench(left=2, right=0, shift=3)
    model = bench.model
    assert reg(model, ACTIVE_MODES) == DRIFT_ON
    params = model.records[model.epoch].params
    assert (params.drift_left, params.drift_right, params.drift_shift) == (2, 0, 3)

    # a staged value written after the capture waits for the next list
    bench.stage(DRIFT_ON, 2, 0, 3)
    bench.start(())
    assert not model.apb_write(DRIFT, 5 | 6 << 8 | 7 << 16)
    assert not model.apb_write(MODES, 0)
    model.commit_observed()
    params = model.records[model.epoch].params
    assert (params.drift_left, params.drift_right, params.drift_shift) == (2, 0, 3)
    assert reg(model, ACTIVE_MODES) == DRIFT_ON and reg(model, DRIFT) == 0x070605


# WORKED EXAMPLE AND LIMITS
def test_worked_example_through_the_ports():
    # Bin 0 of pixel 0 has t = 1 (L = 0) and air 160, so v_0 = 160 << 8 = 40,960. Pixel 1 of
    # the next view has L(t) = 192 mod 256 and air (L(t) + 1,000,000) / 256, so v_0 = 1,000,000.
    t = find_count(192)
    air = air_table(CFG)
    air[0][0] = 160
    air[1][0] = (log_l(t) + 1_000_000) >> 8
    bench = DriftBench(left=1, right=0, shift=2, air=air)
    model = bench.model
    bench.view([[1, 3000, 3000, 3000], [4000] * 4], ppv=2, row=2)
    assert model.estimates[0] == 671_088_640
    assert reg(model, DRIFT_ESTIMATE) == 671_088_640 >> 11
    assert reg(model, DRIFT_OFFSET) == 0

    beats = bench.view([[5000] * 4, [t, 4000, 4000, 4000]], ppv=2, row=2)
    assert model.offsets[0] == 10_240 and reg(model, DRIFT_OFFSET) == 10_240
    assert beats[1].info["levels"][0] == 1_000_000
    assert beats[1].info["x"][0] == 3_866 and beats[1].info["offsets"][0] == 10_240


def test_worked_example_negative_level():
    t = find_count(1)
    air = air_table(CFG)
    air[0][0] = (log_l(t) - 1) >> 8
    bench = DriftBench(left=1, right=0, shift=2, air=air)
    beats = bench.view([[t, 3000, 3000, 3000]], ppv=1, row=1)
    assert beats[0].info["levels"][0] == -1
    assert bench.model.estimates[0] == -16_384
    assert signed32(reg(bench.model, DRIFT_ESTIMATE)) == -16_384 >> 11 == -8
    bench.view([[3000] * 4], ppv=1, row=1)
    assert bench.model.offsets[0] == -1 and reg(bench.model, DRIFT_OFFSET) == WORD


@pytest.mark.parametrize("shift", [0, 15])
def test_shift_0_and_15_through_the_ports(shift):
    rng = random.Random(shift)
    bench = DriftBench(left=1, right=1, shift=shift)
    drift = Drift(CFG.BINS)
    for number in range(4):
        counts = random_counts(rng, CFG, 24)
        beats = bench.view(counts, 24, 6)
        expected = expect_pixels(bench, drift, counts, 24, 6, left=1, right=1, shift=shift,
                                 clears=number == 0)
        check_beats(bench, drift, beats, expected)
    if shift == 0:
        # the estimate is the level of the last reference pixel, pixel 23
        assert bench.model.estimates == [v << 16 for v in beats[23].info["levels"]]


def test_estimates_at_both_ends_of_their_range():
    # Highest level: air 0xFFFF, t = 1 and a flux of 2^32 - 1 against FLUX_REF 1.
    air = [[0xFFFF] * CFG.BINS for _ in range(CFG.PIXELS_MAX)]
    bench = DriftBench(left=1, right=0, shift=0, air=air)
    model = bench.model
    bench.view([[1] * 4, [1] * 4], ppv=2, row=2, flux=WORD)
    top = (0xFFFF << 8) + log_l(WORD)
    assert top > (1 << 25)
    assert model.estimates == [top << 16] * 4
    assert reg(model, DRIFT_ESTIMATE) == (top << 16) >> 11
    beats = bench.view([[1] * 4, [1] * 4], ppv=2, row=2, flux=WORD)
    assert model.offsets == (top,) * 4 and reg(model, DRIFT_OFFSET + 12) == top
    assert beats[1].info["x"] == [0] * 4

    # Lowest level: air 0, four members at a gain of nearly 8 and FLUX_REF 2^32 - 1 against
    # a flux of 1.
    gain = (8 << 20) - 1
    air = [[0] * CFG.BINS for _ in range(CFG.PIXELS_MAX)]
    bench = DriftBench(modes=DRIFT_ON | BINNING, left=1, right=0, shift=0, air=air, gain=gain,
                       flux_ref=WORD)
    model = bench.model
    bench.view([[0xFFFE] * 4] * 4, ppv=4, row=2)
    member = (gain * 0xFFFE + (1 << 19)) >> 20
    bottom = -log_l(4 * member) - log_l(WORD)
    assert bottom < -(1 << 25)
    assert model.estimates == [bottom << 16] * 4
    assert signed32(reg(model, DRIFT_ESTIMATE)) == (bottom << 16) >> 11
    beats = bench.view([[0xFFFE] * 4] * 4, ppv=4, row=2)
    assert model.offsets == (bottom,) * 4 and signed32(reg(model, DRIFT_OFFSET)) == bottom
    assert beats[0].info["x"] == [0] * 4 and beats[0].info["levels"] == [bottom] * 4


# EXCLUSIONS
@pytest.mark.parametrize("cfg", [CFG, Config(BINS=2, MATERIALS=2, MAX_DEGREE=2, PIXELS_MAX=256),
                                 Config(BINS=6, PIXELS_MAX=256)], ids=["bins4", "bins2", "bins6"])
def test_pixel_exclusions(cfg):
    # W = 4 with DL = DR = 1: columns 0 and 3 are reference columns. Pixel 0 is bad, pixel 3
    # saturated, pixel 4 starved in bin 1 alone, pixel 7 good, and pixels 9 to 11 of the short
    # last row are pads.
    bins = cfg.BINS
    rng = random.Random(bins)
    counts = random_counts(rng, cfg, 9)
    counts[3][0] = 0xF000
    counts[4][1] = 0
    bench = DriftBench(cfg, left=1, right=1, shift=1, bad=(0, 6), sat_level=0xF000)
    drift = Drift(bins)
    beats = bench.view(counts, 12, 4)
    expected = expect_pixels(bench, drift, counts, 12, 4, left=1, right=1, shift=1, clears=True)
    pixels = check_beats(bench, drift, beats, expected)
    updates = [p.info["updates"] for p in pixels]
    assert updates[0] == [] and updates[3] == [] and updates[11] == []
    assert updates[4] == [b for b in range(bins) if b != 1]
    assert updates[7] == list(range(bins)) and updates[8] == list(range(bins))
    assert sum(len(u) for u in updates) == len(bench.model.drift_history.updates) == 3 * bins - 1
    assert (beats[-1].tdata >> 48) & SUM_TRUNCATED


def test_block_exclusions():
    # W = 7, so BW = 4 and block column 3 is a partial block of two members. DL = DR = 1 names
    # block columns 0 and 3. Block row 0: block 0 full. Block row 1: block 4 has a bad member
    # (n = 3). Block row 2: block 8 full with one bin starved in every member, block 11
    # partial. Block row 3: block 12 with a saturated member, and the view is cut short after
    # pixel 52, so block 15 has its one member 48 and a pad.
    rng = random.Random(2)
    ppv, row = 56, 7
    counts = random_counts(rng, CFG, 53)
    for p in (28, 29, 35, 36):
        counts[p][2] = 0
    counts[43][1] = 0xF000
    bench = DriftBench(modes=DRIFT_ON | BINNING, left=1, right=1, shift=2, bad=(15,),
                       sat_level=0xF000)
    drift = Drift(CFG.BINS)
    beats = bench.view(counts, ppv, row)
    expected = expect_blocks(bench, drift, counts, ppv, row, DRIFT_ON | BINNING, 1, 1, 2,
                             clears=True)
    pixels = check_beats(bench, drift, beats, expected)
    good = [p.info.get("good") for p in pixels]
    updates = [p.info["updates"] for p in pixels]
    assert good[0] == 4 and updates[0] == [0, 1, 2, 3]
    assert good[3] == 2 and updates[3] == []
    assert good[4] == 3 and updates[4] == []
    assert good[7] == 2 and updates[7] == []
    assert good[8] == 4 and updates[8] == [0, 1, 3]
    assert good[11] == 2 and updates[11] == []
    assert good[12] == 4 and pixels[12].info["flags"] & SATURATED and updates[12] == []
    assert good[13] == 4 and updates[13] == []
    assert good[15] == 1 and updates[15] == []
    assert len(bench.model.drift_history.updates) == 7


def test_block_without_good_member_and_padded_block():
    # Block 0 has every member bad, block 1 of the last block row is past the view.
    rng = random.Random(4)
    counts = random_counts(rng, CFG, 10)
    bench = DriftBench(modes=DRIFT_ON | BINNING, left=2, right=0, shift=0, bad=(0, 1, 4, 5))
    drift = Drift(CFG.BINS)
    beats = bench.view(counts, 12, 4)
    expected = expect_blocks(bench, drift, counts, 12, 4, DRIFT_ON | BINNING, 2, 0, 0, True)
    pixels = check_beats(bench, drift, beats, expected)
    assert pixels[0].info["good"] == 0 and pixels[0].info["updates"] == []
    assert pixels[1].info["good"] == 4 and pixels[1].info["updates"] == [0, 1, 2, 3]
    assert pixels[2].info["good"] == 2 and pixels[3].info["kind"] == "pad"


# REFERENCE COLUMNS
@pytest.mark.parametrize("row, left, right, columns", [
    (8, 0, 0, []),
    (8, 1, 0, [0]),
    (8, 0, 1, [7]),
    (8, 1, 1, [0, 7]),
    (8, 3, 2, [0, 1, 2, 6, 7]),
    (6, 4, 4, [0, 1, 2, 3, 4, 5]),
    (5, 2, 3, [0, 1, 2, 3, 4]),
    (4, 15, 0, [0, 1, 2, 3]),
    (4, 0, 15, [0, 1, 2, 3]),
    (3, 2, 2, [0, 1, 2]),
    (1, 0, 0, []),
    (1, 1, 0, [0]),
    (1, 1, 1, [0]),
])
def test_reference_columns(row, left, right, columns):
    # Three rows and a short fourth one of two pixels, which ends before the right columns
    rng = random.Random(row * 256 + left * 16 + right)
    ppv = 3 * row + min(2, row)
    counts = random_counts(rng, CFG, ppv)
    bench = DriftBench(left=left, right=right, shift=3)
    drift = Drift(CFG.BINS)
    beats = bench.view(counts, ppv, row)
    expected = expect_pixels(bench, drift, counts, ppv, row, left=left, right=right, shift=3,
                             clears=True)
    pixels = check_beats(bench, drift, beats, expected)
    updating = [p for p, beat in enumerate(pixels) if beat.info["updates"]]
    assert updating == [p for p in range(ppv) if p % row in columns]
    assert all(len(pixels[p].info["updates"]) == CFG.BINS for p in updating)
    assert len(bench.model.drift_history.updates) == CFG.BINS * len(updating)


@pytest.mark.parametrize("row, left, right, columns", [
    (8, 1, 1, [0, 3]),
    (7, 1, 1, [0]),  # block column 3 holds one physical column
    (7, 0, 2, [2]),
    (5, 4, 0, [0, 1]),  # block column 2 is partial
    (2, 1, 1, [0]),
    (1, 0, 1, []),  # one physical column, so every block has two members
])
def test_block_reference_columns(row, left, right, columns):
    rng = random.Random(row * 256 + left * 16 + right + 1)
    ppv = 6 * row
    counts = random_counts(rng, CFG, ppv)
    modes = DRIFT_ON | BINNING
    bench = DriftBench(modes=modes, left=left, right=right, shift=2)
    drift = Drift(CFG.BINS)
    beats = bench.view(counts, ppv, row)
    expected = expect_blocks(bench, drift, counts, ppv, row, modes, left, right, 2, True)
    pixels = check_beats(bench, drift, beats, expected)
    block_columns = -(-row // 2)
    updating = sorted({k % block_columns for k, beat in enumerate(pixels) if beat.info["updates"]})
    assert updating == columns


def test_row_wide_view_uses_the_pixel_geometry():
    cfg = Config(PIXELS_MAX=256, ROW_MAX=16)
    rng = random.Random(8)
    ppv, row = 40, 20
    counts = random_counts(rng, cfg, ppv)
    bench = DriftBench(cfg, modes=DRIFT_ON | BINNING, left=1, right=2, shift=1)
    drift = Drift(cfg.BINS)
    beats = bench.view(counts, ppv, row)
    assert (beats[-1].tdata >> 48) & SUM_ROW_WIDE and len(beats) == ppv + 1
    expected = expect_pixels(bench, drift, counts, ppv, row, modes=DRIFT_ON, left=1, right=2,
                             shift=1, clears=True)
    pixels = check_beats(bench, drift, beats, expected)
    assert [p for p, beat in enumerate(pixels) if beat.info["updates"]] == [0, 18, 19, 20, 38, 39]


# VIEW ENDS
def test_truncated_overlong_and_idle_closed_views():
    rng = random.Random(12)
    bench = DriftBench(left=1, right=1, shift=2)
    model = bench.model
    drift = Drift(CFG.BINS)

    # truncated by the next header: pixels 5 to 7 are pads, pixel 7 in a reference column
    counts = random_counts(rng, CFG, 5)
    bench.header(8, 4)
    bench.send(counts)
    first = expect_pixels(bench, drift, counts, 8, 4, left=1, right=1, shift=2, clears=True)
    # overlong: two cut beats of a far higher level follow
    counts = random_counts(rng, CFG, 8)
    bench.header(8, 4)
    bench.send(counts + [[1] * 4, [1] * 4])
    second = expect_pixels(bench, drift, counts, 8, 4, left=1, right=1, shift=2)
    model.stream_idle(100)
    beats = bench.drain()
    assert (beats[8].tdata >> 48) & SUM_TRUNCATED and (beats[17].tdata >> 48) & SUM_OVERLONG
    check_beats(bench, drift, beats[:8] + beats[9:17], first + second)

    # idle-closed short view: pads are never reference pixels that update
    counts = random_counts(rng, CFG, 3)
    beats = bench.view(counts, 8, 4)
    expected = expect_pixels(bench, drift, counts, 8, 4, left=1, right=1, shift=2)
    check_beats(bench, drift, beats, expected)
    assert [b.info["updates"] for b in beats[:8]][3:] == [[]] * 5
    assert (beats[-1].tdata >> 48) & SUM_TRUNCATED


def test_flux_fault_view_updates_with_flux_one():
    rng = random.Random(13)
    bench = DriftBench(left=1, right=0, shift=1, flux_ref=5000)
    drift = Drift(CFG.BINS)
    counts = random_counts(rng, CFG, 8)
    beats = bench.view(counts, 8, 4, flux=0)
    assert (beats[-1].tdata >> 48) & SUM_FLUX_FAULT
    expected = expect_pixels(bench, drift, counts, 8, 4, flux=1, left=1, right=0, shift=1,
                             clears=True)
    check_beats(bench, drift, beats, expected)
    assert drift.updates == 2 * CFG.BINS


# CLEAR AND COPY
def test_clear_at_the_first_view_after_an_air_commit_only():
    rng = random.Random(21)
    bench = DriftBench(left=1, right=1, shift=2)
    model = bench.model
    drift = Drift(CFG.BINS)
    history = model.drift_history

    def view(clears):
        counts = random_counts(rng, CFG, 16)
        beats = bench.view(counts, 16, 4)
        expected = expect_pixels(bench, drift, counts, 16, 4, left=1, right=1, shift=2,
                                 clears=clears)
        check_beats(bench, drift, beats, expected)
        return beats[-1].tdata & WORD

    cleared = [view(True)]
    view(False)
    bench.commit((BAD,), DRIFT_ON, 1, 1, 2)
    view(False)
    bench.commit((), DRIFT_ON, 1, 1, 2)
    view(False)
    bench.commit((RATE, AIR), DRIFT_ON, 1, 1, 2)
    kept = model.estimates
    cleared.append(view(True))
    assert kept != [0] * CFG.BINS and model.offsets == (0,) * CFG.BINS
    view(False)
    bench.commit((AIR,), DRIFT_ON, 1, 1, 2, quiesce=True)
    cleared.append(view(True))
    view(False)
    assert history.clears == cleared
    assert len(history.offsets) == 1 + 8


@pytest.mark.parametrize("lists, clears", [
    (((AIR,), (BAD,)), True),
    (((BAD,), (AIR, MAP)), True),
    (((BAD,), ()), False),
    (((AIR,), (AIR,)), True),
])
def test_two_commits_between_two_headers(lists, clears):
    rng = random.Random(len(lists[0]) + 3 * len(lists[1]))
    bench = DriftBench(left=1, right=1, shift=1)
    drift = Drift(CFG.BINS)
    counts = random_counts(rng, CFG, 12)
    check_beats(bench, drift, bench.view(counts, 12, 4),
                expect_pixels(bench, drift, counts, 12, 4, left=1, right=1, shift=1, clears=True))
    for tables in lists:
        bench.commit(tables, DRIFT_ON, 1, 1, 1)
    counts = random_counts(rng, CFG, 12)
    beats = bench.view(counts, 12, 4)
    check_beats(bench, drift, beats,
                expect_pixels(bench, drift, counts, 12, 4, left=1, right=1, shift=1,
                              clears=clears))
    assert len(bench.model.drift_history.clears) == 1 + clears


def test_commit_at_the_header_clears_that_view():
    # A list with AIR ends while a short view is active, so its commit takes effect at the
    # header that pads and closes the view, and the view of that header clears.
    rng = random.Random(31)
    bench = DriftBench(left=1, right=1, shift=0)
    model = bench.model
    drift = Drift(CFG.BINS)
    counts = random_counts(rng, CFG, 4)
    bench.header(8, 4)
    bench.send(counts)
    bench.stage(DRIFT_ON, 1, 1, 0)
    bench.start((AIR,))
    model.commit_observed()
    assert model.commit_deferred
    first = expect_pixels(bench, drift, counts, 8, 4, left=1, right=1, shift=0, clears=True)
    later = random_counts(rng, CFG, 8)
    bench.header(8, 4)
    assert not model.commit_deferred
    bench.send(later)
    model.stream_idle(100)
    beats = bench.drain()
    second = expect_pixels(bench, drift, later, 8, 4, left=1, right=1, shift=0, clears=True)
    check_beats(bench, drift, beats[:8] + beats[9:17], first + second)
    assert model.drift_history.clears == [0, 1]
    assert beats[9].info["offsets"] == (0,) * CFG.BINS
    assert any(model.drift_history.estimates[0][2:6])


def test_drift_on_off_and_on_again():
    rng = random.Random(41)
    bench = DriftBench(left=1, right=1, shift=1)
    model = bench.model
    drift = Drift(CFG.BINS)

    def view(modes, clears=False):
        counts = random_counts(rng, CFG, 16)
        beats = bench.view(counts, 16, 4)
        expected = expect_pixels(bench, drift, counts, 16, 4, modes=modes, left=1, right=1,
                                 shift=1, clears=clears)
        check_beats(bench, drift, beats, expected)
        return beats

    view(DRIFT_ON, True)
    view(DRIFT_ON)
    offsets, estimates = model.offsets, list(model.estimates)
    bench.commit((), 0, 1, 1, 1)
    beats = view(0)
    assert all(b.info["offsets"] is None and not b.info["updates"] for b in beats[:-1])
    assert model.offsets == offsets and model.estimates == estimates
    bench.commit((), DRIFT_ON, 1, 1, 1)
    beats = view(DRIFT_ON)
    assert list(beats[0].info["offsets"]) == [d >> 16 for d in estimates]

    # a clear with drift off still clears, and the next view with drift on copies zeros
    bench.commit((AIR,), 0, 1, 1, 1)
    view(0, True)
    assert model.estimates == [0] * CFG.BINS and model.offsets != (0,) * CFG.BINS
    bench.commit((), DRIFT_ON, 1, 1, 1)
    beats = view(DRIFT_ON)
    assert beats[0].info["offsets"] == (0,) * CFG.BINS


def test_reset_clears_estimates_and_offsets():
    rng = random.Random(51)
    bench = DriftBench(left=1, right=1, shift=0)
    model = bench.model
    bench.view(random_counts(rng, CFG, 8), 8, 4)
    bench.view(random_counts(rng, CFG, 8), 8, 4)
    assert model.offsets != (0,) * CFG.BINS
    history = model.drift_history
    model.reset()
    assert model.drift_history is not history
    for b in range(CFG.BINS):
        assert reg(model, DRIFT_OFFSET + 4 * b) == 0 and reg(model, DRIFT_ESTIMATE + 4 * b) == 0
    assert reg(model, DRIFT) == 0


# OTHER MODES
def test_drift_with_charge_sharing():
    rng = random.Random(61)
    edge, corner = [9000, -5000, 12000, 3000], [-4000, 2500, 6000, -1000]
    bench = DriftBench(modes=DRIFT_ON | SHARING, left=2, right=1, shift=2, edge=edge,
                       corner=corner, bad=(9,))
    drift = Drift(CFG.BINS)
    for number in range(3):
        counts = random_counts(rng, CFG, 30, 500, 20000)
        beats = bench.view(counts, 30, 6)
        expected = expect_pixels(bench, drift, counts, 30, 6, modes=DRIFT_ON | SHARING, left=2,
                                 right=1, shift=2, clears=number == 0, sharing=True)
        check_beats(bench, drift, beats, expected)


def test_drift_with_pileup():
    rng = random.Random(62)
    bench = DriftBench(modes=DRIFT_ON | PILEUP_ON, left=1, right=1, shift=3,
                       pileup=pileup_flat(CFG, 1 << 20))
    drift = Drift(CFG.BINS)
    for number in range(3):
        counts = random_counts(rng, CFG, 24, 100, 60000)
        beats = bench.view(counts, 24, 6)
        expected = expect_pixels(bench, drift, counts, 24, 6, modes=DRIFT_ON | PILEUP_ON,
                                 left=1, right=1, shift=3, clears=number == 0)
        check_beats(bench, drift, beats, expected)


def test_drift_with_every_mode():
    rng = random.Random(63)
    modes = DRIFT_ON | SHARING | PILEUP_ON | BINNING
    bench = DriftBench(modes=modes, left=1, right=1, shift=1, edge=[6000, -3000, 2000, 8000],
                       corner=[-2000, 1000, 4000, -500], pileup=pileup_flat(CFG, 1 << 19),
                       bad=(3, 30), sat_level=0xF000)
    drift = Drift(CFG.BINS)
    for number in range(3):
        ppv, row = 45, 9
        counts = random_counts(rng, CFG, ppv, 500, 30000)
        counts[rng.randrange(ppv)][0] = 0xF100
        beats = bench.view(counts, ppv, row)
        expected = expect_blocks(bench, drift, counts, ppv, row, modes, 1, 1, 1,
                                 clears=number == 0)
        check_beats(bench, drift, beats, expected)
    assert drift.updates > 0


# FLOAT64 CROSS-CHECK
def test_slow_drift_against_float64_moving_average():
    # The counts of every pixel fall by about 0.2 % a view, a drift of the air level that the
    # flux does not show. The levels of the reference pixels are fed to a float64 average,
    # which the estimate must follow within 2^s - 1 of its LSB. An AIR reload at view 15
    # restarts both.
    shift = 4
    rng = random.Random(71)
    bench = DriftBench(left=1, right=1, shift=shift)
    model = bench.model
    drift = Drift(CFG.BINS)
    average = [0.0] * CFG.BINS
    for number in range(30):
        if number == 15:
            bench.commit((AIR,), DRIFT_ON, 1, 1, shift)
            average = [0.0] * CFG.BINS
        scale = 0.998 ** number
        counts = [[int(3000 * scale) + rng.randint(-40, 40) for _ in range(CFG.BINS)]
                  for _ in range(16)]
        beats = bench.view(counts, 16, 4)
        expected = expect_pixels(bench, drift, counts, 16, 4, left=1, right=1, shift=shift,
                                 clears=number in (0, 15))
        check_beats(bench, drift, beats, expected)
        for x, updated, levels in expected:
            for b in updated:
                average[b] += (levels[b] * 65536.0 - average[b]) / 2 ** shift
        for b in range(CFG.BINS):
            error = model.estimates[b] - average[b]
            assert -(2 ** shift - 1) - 1e-3 <= error <= 1e-3, (number, b, error)


def test_constant_level_converges_through_the_ports():
    # Every pixel sees the same v, so the estimate reaches the fixed points of the floor rule
    # and the offsets of the next view are v or v - 1.
    shift = 3
    bench = DriftBench(left=2, right=2, shift=shift)
    model = bench.model
    counts = [[3000, 3100, 3200, 3300]] * 16
    air = bench.air
    level = [(air[0][b] << 8) - log_l(counts[0][b]) for b in range(CFG.BINS)]
    for p in range(16):
        air[p] = list(air[0])
    bench.commit((AIR,), DRIFT_ON, 2, 2, shift)
    for _ in range(12):
        bench.view(counts, 16, 4)
    for b in range(CFG.BINS):
        assert 0 <= (level[b] << 16) - model.estimates[b] < (1 << shift)
    beats = bench.view(counts, 16, 4)
    offsets = beats[0].info["offsets"]
    assert all(o in (v, v - 1) for o, v in zip(offsets, level))
    assert all(x == [arith.usat(arith.rnd(v - o, 8), 16) for v, o in zip(level, offsets)]
               for x in (b.info["x"] for b in beats[:-1]))
    assert all(abs(x) <= 1 for b in beats[:-1] for x in b.info["x"])


# READ HISTORY
def test_reads_during_traffic_against_the_history():
    rng = random.Random(81)
    bench = DriftBench(left=1, right=1, shift=0)
    model = bench.model
    reads = DriftReads(model)
    bench.view(random_counts(rng, CFG, 8), 8, 4)
    history = model.drift_history
    before = history.estimate_words(0)[-1]

    # a view in flight: every reference pixel has updated in the model
    bench.header(8, 4)
    bench.send(random_counts(rng, CFG, 8))
    assert model.in_flight and model.apb_read(DRIFT_ESTIMATE).mask == 0
    words = history.estimate_words(0)
    assert len(words) == 1 + 1 + 4 + 4  # reset, clear and two views of four updates
    assert reads.check(DRIFT_ESTIMATE, before) is None
    assert reads.check(DRIFT_ESTIMATE, words[-3]) is None
    assert reads.check(DRIFT_ESTIMATE, words[-3]) is None
    assert reads.check(DRIFT_ESTIMATE, before) is not None  # backwards
    assert reads.check(DRIFT_ESTIMATE, 0x12345) is not None
    assert reads.check(DRIFT_OFFSET, history.offset_words(0)[-2]) is None
    assert reads.check(DRIFT_OFFSET, history.offset_words(0)[-1]) is None
    assert reads.check(DRIFT_OFFSET + 4, history.offset_words(1)[-1]) is None
    assert reads.matched >= 2

    # nothing in flight: only the current value
    model.stream_idle(100)
    bench.drain()
    assert reads.check(DRIFT_ESTIMATE + 4, history.estimate_words(1)[-2]) is not None
    assert reads.check(DRIFT_ESTIMATE + 4, history.estimate_words(1)[-1]) is None
    assert reads.check(DRIFT_ESTIMATE, words[-1]) is None
    assert model.apb_read(DRIFT_ESTIMATE).mask == WORD

    # a reset starts the sequences again
    model.reset()
    assert reads.check(DRIFT_ESTIMATE, 0) is None and reads.check(DRIFT_OFFSET, 0) is None


def test_history_orders_updates_clears_and_copies():
    rng = random.Random(82)
    bench = DriftBench(left=1, right=0, shift=0)
    model = bench.model
    bench.view(random_counts(rng, CFG, 4), 4, 2)
    bench.commit((AIR,), DRIFT_ON, 1, 0, 0)
    bench.view(random_counts(rng, CFG, 4), 4, 2)
    history = model.drift_history
    # view 0 clears and updates twice, view 1 clears (after an AIR commit) and updates twice
    assert history.clears == [0, 1]
    for b in range(CFG.BINS):
        values = history.estimates[b]
        assert len(values) == 1 + 1 + 2 + 1 + 2 and values[0] == 0 and values[1] == 0
        assert values[4] == 0 and values[-1] == model.estimates[b]
    assert [view for view, _ in history.offsets] == [None, 0, 1]
    assert history.offsets[1][1] == (0,) * CFG.BINS and history.offsets[2][1] == (0,) * CFG.BINS
    assert len(history.updates) == 4 * CFG.BINS
