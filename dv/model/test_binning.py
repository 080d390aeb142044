import math

import numpy as np
import pytest

from pmd_cal import (AIR, BAD, COEF, MAP, PILEUP, RATE, ListBuilder, air_image, bad_image,
                     coef_image, map_image, pileup_image, rate_image)
from pmd_model import Config, Memory, Model
from pmd_model import arith
from pmd_model.arith import log_l
from pmd_model.block import IRQ_LOAD_ERROR, IRQ_ROW_WIDE

CFG = Config(PIXELS_MAX=256)
DESC, DATA = 0x1000, 0x10000
CTRL, STATUS, PPV, ROW = 0x010, 0x014, 0x020, 0x024
DEGREE, FLUX_REF, STARVE_MIN, SAT_LEVEL, RATE_SHIFT, X_MAX, MODES = range(0x040, 0x05C, 4)
OUT_SHIFT, ACTIVE_MODES, EDGE_GAIN, CORNER_GAIN = 0x060, 0x084, 0x0A0, 0x0C0
DESC_LO, DESC_COUNT, LOAD_CTRL, LOAD_STATUS = 0x100, 0x108, 0x10C, 0x110
PIXEL_COUNT, STAT_SUMMARY, STAT_FLAG = 0x214, 0x304, 0x310

SHARING, PILEUP_ON, BINNING = 1, 2, 4
STARVED, SATURATED, REPLACED, UNREPLACEABLE, RANGE, PADDED, CLIPPED = (1 << f for f in range(7))
ERR_CRC, ERR_MODE_TABLE = 2, 12

# S[n] of the specification's table
SCALE = {1: 1_453_635, 2: 726_817, 3: 301_657, 4: 0}
GROUP_SCALE = (1 << 14, 1 << 13)  # material m = scale * u_m in group g


# TEST BENCH
def reg(model, addr):
    read = model.apb_read(addr)
    assert not read.pslverr
    return read.data


def load_status(model):
    value = reg(model, LOAD_STATUS)
    return (value >> 8) & 0xF, (value >> 16) & 0xFF


def identity_slots(cfg, scale):
    """Degree 1: node (j,) sits at post-order index j, so slot G * j + j carries u_j."""
    slots = [0] * cfg.slots(1)
    for j in range(min(cfg.BINS, cfg.MATERIALS)):
        slots[cfg.slot_groups * j + j] = scale
    return slots


def air_table(cfg, base=0xB000):
    return [[base + 4 * (k % 1024) + b for b in range(cfg.BINS)] for k in range(cfg.PIXELS_MAX)]


def pileup_flat(cfg, fraction):
    return [[(fraction, 0)] * (cfg.BINS - 1) for _ in range(32)]


class Bench:
    """A model with a flat rate gain (1 unless given, so m = raw count), FLUX_REF 1 and identity
    groups.

    Block k reads group k mod 2 and AIR entry air[k]; the flux of every view is 1, so N = 0.
    """

    def __init__(self, cfg=CFG, modes=BINNING, bad=(), air=None, edge=None, corner=None,
                 pileup=None, sat_level=0xFFFF, x_max=0xFFFF, gain=1 << 20):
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
        self.x_max = x_max
        self.number = 0
        model = self.model
        for addr, value in ((DEGREE, 1), (FLUX_REF, 1), (RATE_SHIFT, 12),
                            (SAT_LEVEL, sat_level), (X_MAX, x_max), (MODES, modes)):
            assert not model.apb_write(addr, value)
        for m in range(cfg.MATERIALS):
            assert not model.apb_write(OUT_SHIFT + 4 * m, 0)
        for b in range(cfg.BINS):
            assert not model.apb_write(EDGE_GAIN + 4 * b, self.edge[b] & 0xFFFF)
            assert not model.apb_write(CORNER_GAIN + 4 * b, self.corner[b] & 0xFFFF)
        tables = (RATE, AIR, BAD, MAP) + ((PILEUP,) if pileup else ())
        self.run_list(tables, coef=True)
        assert load_status(model) == (0, 0)
        model.commit_observed()
        assert not model.apb_write(CTRL, 1)

    def images(self):
        cfg = self.cfg
        images = {RATE: rate_image([(self.gain, 0, 0)] * 32), AIR: air_image(cfg, self.air),
                  BAD: bad_image(cfg, self.bad),
                  MAP: map_image(cfg, [k % 2 for k in range(cfg.PIXELS_MAX)])}
        if self.pileup:
            images[PILEUP] = pileup_image(cfg, self.pileup)
        return images

    def run_list(self, tables, coef=False, quiesce=False, base=DESC, corrupt=()):
        """Place and start a list of the named tables; corrupt names tables given a bad CRC."""
        builder = ListBuilder(self.memory, base, DATA + (base - DESC) * 64)
        images = self.images()
        for kind in tables:
            builder.add(kind, images[kind], crc=0 if kind in corrupt else None)
        if coef:
            slots = {g: identity_slots(self.cfg, GROUP_SCALE[g]) for g in (0, 1)}
            builder.add(COEF, coef_image(self.cfg, 1, slots, 0, 2), 0, 2)
        model = self.model
        assert not model.apb_write(DESC_LO, base)
        assert not model.apb_write(DESC_COUNT, builder.count)
        assert not model.apb_write(LOAD_CTRL, 3 if quiesce else 1)
        return builder.count

    def header(self, ppv, row):
        model = self.model
        assert not model.apb_write(PPV, ppv)
        assert not model.apb_write(ROW, row)
        if self.cfg.two_beat_header:
            model.stream_beat(self.number, 1)
            model.stream_beat(1, 0)
        else:
            model.stream_beat(self.number | 1 << 32, 1)
        self.number += 1

    def view(self, counts, ppv, row):
        """Send a view of the given pixels (fewer than ppv are padded) and close it."""
        self.header(ppv, row)
        for pixel in counts:
            self.model.stream_beat(sum(int(c) << (16 * b) for b, c in enumerate(pixel)), 0)
        self.header(ppv, row)  # closes the view, so that its trailer is predicted
        return self.drain()

    def drain(self):
        beats = list(self.model.expected)
        for beat in beats:
            self.model.check_output(beat.tdata, beat.tlast)
        assert self.model.drained() and not self.model.errors
        return beats


def flags_of(cfg, beat):
    return (beat.tdata >> (16 * cfg.MATERIALS)) & 0xFF


# INDEPENDENT REFERENCE
def window_sums(counts, p, row, ppv, usable):
    """(De, Dc) of pixel p by the charge-sharing rule, per bin."""
    r, c = divmod(p, row)
    centre = counts[p]

    def value(dr, dc):
        q = p + dr * row + dc
        inside = 0 <= c + dc < row and r + dr >= 0 and q < ppv
        return counts[q] if inside and usable[q] else centre

    edge = [value(0, -1), value(0, 1), value(-1, 0), value(1, 0)]
    corner = [value(-1, -1), value(-1, 1), value(1, -1), value(1, 1)]
    de = [sum(v[b] for v in edge) - 4 * centre[b] for b in range(len(centre))]
    dc = [sum(v[b] for v in corner) - 4 * centre[b] for b in range(len(centre))]
    return de, dc


def pileup_counts(raw, fraction):
    """r of one pixel with every spill fraction equal to fraction / 2^23."""
    spill = [0] + [(fraction * raw[b - 1] + (1 << 22)) >> 23 for b in range(1, len(raw))] + [0]
    return [raw[b] - spill[b] + spill[b + 1] for b in range(len(raw))]


class Reference:
    """Expected beats of a binned view from the rules of the specification, written apart
    from the model. The flat rate gain makes m the raw count (or the pile-up count)."""

    def __init__(self, bench, counts, ppv, row):
        cfg = self.cfg = bench.cfg
        bins = cfg.BINS
        accepted = len(counts)
        width, rows = row, -(-ppv // row)
        self.columns, self.rows = -(-width // 2), -(-rows // 2)
        sharing = any(bench.edge) or any(bench.corner)

        corrected, starved, saturated = [], [], []
        for p in range(ppv):
            raw = list(counts[p]) if p < accepted else [0] * bins
            piled = pileup_counts(raw, bench.pileup[0][0][0]) if bench.pileup else raw
            clamped = [min(max(v, 0), 0xFFFF) for v in piled]
            corrected.append([min((bench.gain * v + (1 << 19)) >> 20, (1 << 20) - 1)
                              for v in clamped])
            starved.append([n < 1 or m == 0 for n, m in zip(raw, corrected[p])])
            saturated.append(any(n >= bench.sat_level or v > 0xFFFF for n, v in zip(raw, piled)))
        usable = [p < accepted and not bench.bad[p] for p in range(ppv)]

        self.good, self.t, self.x, self.flags, self.kind = [], [], [], [], []
        for k in range(self.columns * self.rows):
            block_row, block_column = divmod(k, self.columns)
            members = [(2 * block_row + i) * width + 2 * block_column + j
                       for i in (0, 1) for j in (0, 1)
                       if 2 * block_row + i < rows and 2 * block_column + j < width]
            good = [p for p in members if p < ppv and usable[p]]
            n = len(good)
            self.good.append(n)
            if n == 0:
                padded = all(p >= accepted for p in members)
                self.kind.append("padded" if padded else "bad")
                self.t.append(None)
                self.x.append([0] * bins if padded else [0xFFFF] * bins)
                self.flags.append(PADDED if padded else 0)
                continue
            total = [sum(corrected[p][b] for p in good) for b in range(bins)]
            if sharing:
                de = [0] * bins
                dc = [0] * bins
                for p in good:
                    e, c = window_sums(corrected, p, width, ppv, usable)
                    de = [a + v for a, v in zip(de, e)]
                    dc = [a + v for a, v in zip(dc, c)]
                t = [min(max(total[b] + ((bench.edge[b] * de[b] + bench.corner[b] * dc[b]
                                          + (1 << 14)) >> 15), 0), (1 << 24) - 1)
                     for b in range(bins)]
            else:
                t = total
            bin_starved = [all(starved[p][b] for p in good) or t[b] == 0 for b in range(bins)]
            air = bench.air[k]
            x = []
            for b in range(bins):
                if bin_starved[b]:
                    x.append(0xFFFF)
                    continue
                v = (air[b] << 8) - (log_l(t[b]) + SCALE[n])
                x.append(min(max((v + 128) >> 8, 0), 0xFFFF))
            flags = (STARVED if any(bin_starved) else 0)
            flags |= SATURATED if any(saturated[p] for p in good) else 0
            flags |= REPLACED if n < 4 else 0
            self.kind.append("good")
            self.t.append(t)
            self.x.append(x)
            self.flags.append(flags)
        self.replace()
        self.beats = [self.beat(k, bench.x_max) for k in range(len(self.x))]

    def replace(self):
        """Bad-pixel replacement along each block row, candidates taken before replacement."""
        source = [list(x) for x in self.x]
        for start in range(0, len(source), self.columns):
            left = None
            for k in range(start, start + self.columns):
                if self.kind[k] == "good":
                    left = source[k]
                    continue
                if self.kind[k] == "padded":
                    continue
                right = None
                if k + 1 < start + self.columns and self.kind[k + 1] == "good":
                    right = source[k + 1]
                if left and right:
                    self.x[k] = [(a + b + 1) >> 1 for a, b in zip(left, right)]
                elif left or right:
                    self.x[k] = list(left or right)
                if left or right:
                    self.flags[k] |= REPLACED
                else:
                    self.flags[k] |= UNREPLACEABLE

    def beat(self, k, x_max):
        cfg = self.cfg
        if self.kind[k] == "padded":
            return PADDED << (16 * cfg.MATERIALS)
        flags = self.flags[k] | (RANGE if any(v > x_max for v in self.x[k]) else 0)
        word = 0
        for m in range(min(cfg.BINS, cfg.MATERIALS)):
            word |= ((GROUP_SCALE[k % 2] * self.x[k][m] + (1 << 15)) >> 16) << (16 * m)
        return word | flags << (16 * cfg.MATERIALS)


def check_view(bench, counts, ppv, row):
    """Run one view through the model and compare every beat with the reference."""
    beats = bench.view(counts, ppv, row)
    reference = Reference(bench, counts, ppv, row)
    pixels, trailer = beats[:-1], beats[-1]
    assert trailer.tlast and not any(b.tlast for b in pixels)
    assert len(pixels) == len(reference.beats)
    for k, (beat, expected) in enumerate(zip(pixels, reference.beats)):
        assert beat.info["index"] == k
        if reference.kind[k] != "padded":
            assert beat.info["x"] == reference.x[k], k
        assert beat.tdata == expected, (k, hex(beat.tdata), hex(expected), beat.info)
    assert (trailer.tdata >> 32) & 0xFFFF == min(len(counts), ppv)
    assert not bench.model.in_flight and not reg(bench.model, STATUS) >> 3 & 1
    return pixels, trailer, reference


def random_counts(rng, cfg, pixels, low=200, high=9000):
    return rng.integers(low, high, size=(pixels, cfg.BINS)).tolist()


# WORKED EXAMPLE
def test_worked_example_bins2_w3_ppv7():
    cfg = Config(BINS=2, MATERIALS=2, MAX_DEGREE=2, PIXELS_MAX=256)
    air = [[0xC000 + 0x100 * (k % 4)] * 2 for k in range(256)]
    bench = Bench(cfg, air=air)
    beats = bench.view([[1024, 512]] * 7, ppv=7, row=3)
    assert len(beats) == 5  # four blocks and the trailer

    # L' is E[12] = 8,721,810 for bin 0 of every block: block 1 sums 2048 for E[11] plus
    # S[2] = E[1] (7,994,992 + 726,817 = 8,721,809), block 2 sums 1024 for E[10] plus S[1]
    # (7,268,175 + 1,453,635).  Bin 1 is E[11] = 7,994,992 likewise (E[9] = 6,541,357).
    # x0 = rnd(0xC000 * 256 + 0x10000 * k - L', 8) = 15,082 + 256k and x1 = 17,922 + 256k.
    assert [b.info["x"] for b in beats[:3]] == [[15082, 17922], [15338, 18178], [15594, 18434]]
    assert [b.info["good"] for b in beats[:3]] == [4, 2, 1]
    assert [b.info["log_input"] for b in beats[:3]] == [[4096, 2048], [2048, 1024], [1024, 512]]
    # group 0 outputs rnd(x / 4), group 1 rnd(x / 8), OUT_SHIFT 0
    materials = [(15082 + 2) // 4, (17922 + 2) // 4, (15338 + 4) // 8, (18178 + 4) // 8,
                 (15594 + 2) // 4, (18434 + 2) // 4]
    expected = [materials[0] | materials[1] << 16,
                materials[2] | materials[3] << 16 | REPLACED << 32,
                materials[4] | materials[5] << 16 | REPLACED << 32,
                PADDED << 32]
    assert [b.tdata for b in beats[:4]] == expected
    trailer = beats[4]
    assert trailer.tlast and (trailer.tdata >> 32) & 0xFFFF == 7
    assert (trailer.tdata >> 48) & 0xFF == 0x30  # NEW_CALIBRATION, PIXEL_FLAGS (REPLACED)
    model = bench.model
    assert reg(model, PIXEL_COUNT) == 4
    assert reg(model, STAT_SUMMARY) >> 16 == 7
    assert [reg(model, STAT_FLAG + 4 * f) for f in range(7)] == [0, 0, 2, 0, 0, 1, 0]


def test_worked_example_against_reference():
    cfg = Config(BINS=2, MATERIALS=2, MAX_DEGREE=2, PIXELS_MAX=256)
    rng = np.random.default_rng(11)
    check_view(Bench(cfg), random_counts(rng, cfg, 7), ppv=7, row=3)


# MISSING MEMBERS
# Each case is (ppv, row, pixels sent, bad pixels, the block under test) for one cause and
# one n.  Where the cause alone cannot remove enough members, bad members make up the rest.
# A block with a member past the row end or below the last row has at most two members, so
# those two causes cannot give n = 3 or 4.
MISSING = {
    ("bad", 4): (16, 4, 16, (), 0),
    ("bad", 3): (16, 4, 16, (0,), 0),
    ("bad", 2): (16, 4, 16, (0, 5), 0),
    ("bad", 1): (16, 4, 16, (0, 1, 4), 0),
    ("bad", 0): (16, 4, 16, (0, 1, 4, 5), 0),
    ("pad", 4): (16, 4, 16, (), 2),
    ("pad", 3): (16, 4, 13, (), 2),
    ("pad", 2): (16, 4, 12, (), 2),
    ("pad", 1): (16, 4, 9, (), 2),
    ("pad", 0): (16, 4, 8, (), 2),
    ("pad", "0 bad"): (16, 4, 10, (8, 9), 2),
    ("past the view", 4): (16, 4, 16, (), 3),
    ("past the view", 3): (15, 4, 15, (), 3),
    ("past the view", 2): (14, 4, 14, (), 3),
    ("past the view", 1): (14, 4, 14, (10,), 3),
    ("past the view", 0): (14, 4, 14, (10, 11), 3),
    ("past the row end", 2): (20, 5, 20, (), 2),
    ("past the row end", 1): (20, 5, 20, (14,), 5),
    ("past the row end", 0): (20, 5, 20, (4, 9), 2),
    ("below the last row", 2): (12, 4, 12, (), 2),
    ("below the last row", 1): (12, 4, 12, (9,), 2),
    ("below the last row", 0): (12, 4, 12, (10, 11), 3),
}
EXPECTED_KIND = {("pad", 0): "padded", ("pad", "0 bad"): "bad"}


@pytest.mark.parametrize("case", list(MISSING), ids=[f"{c}-{n}" for c, n in MISSING])
def test_missing_members(case):
    cause, n = case
    ppv, row, sent, bad, block = MISSING[case]
    bench = Bench(bad=bad, x_max=0xF000)
    rng = np.random.default_rng(len(bad) * 16 + sent)
    pixels, _, reference = check_view(bench, random_counts(rng, CFG, sent), ppv, row)
    beat = pixels[block]
    flags = flags_of(CFG, beat)
    good = 0 if isinstance(n, str) else n
    kind = EXPECTED_KIND.get(case, "bad" if good == 0 else "good")
    assert reference.good[block] == good and reference.kind[block] == kind
    if kind == "padded":
        assert flags == PADDED and beat.info["kind"] == "pad"
        return
    assert beat.info["good"] == good
    if kind == "bad":
        assert not flags & (STARVED | SATURATED | PADDED)
        assert flags & (REPLACED | UNREPLACEABLE)
        return
    assert bool(flags & REPLACED) == (good < 4)
    assert beat.info["log_input"] == reference.t[block]


def test_bad_block_keeps_ffff_without_candidates():
    # a one-block row of bad members has no candidate, so x stays 0xFFFF and sets RANGE
    bench = Bench(bad=(0, 1, 2, 3), x_max=0xFFFE)
    pixels, _, _ = check_view(bench, [[3000] * 4] * 6, ppv=6, row=2)
    assert pixels[0].info["x"] == [0xFFFF] * 4
    assert flags_of(CFG, pixels[0]) == UNREPLACEABLE | RANGE
    assert pixels[1].info["good"] == 2 and flags_of(CFG, pixels[1]) == REPLACED
    assert len(pixels) == 2


# GEOMETRY
@pytest.mark.parametrize("ppv, row", [(35, 5), (33, 7), (21, 3), (24, 6), (64, 16)])
def test_odd_and_even_frames(ppv, row):
    rng = np.random.default_rng(ppv * 100 + row)
    bad = tuple(int(p) for p in rng.choice(ppv, size=3, replace=False))
    pixels, _, reference = check_view(Bench(bad=bad), random_counts(rng, CFG, ppv), ppv, row)
    width, rows = row, -(-ppv // row)
    assert len(pixels) == -(-width // 2) * -(-rows // 2)


@pytest.mark.parametrize("ppv, row, blocks, good", [
    (8, 8, 4, [2, 2, 2, 2]),
    (7, 7, 4, [2, 2, 2, 1]),
    (1, 1, 1, [1]),
    (1, 4, 2, [1, 0]),
    (5, 1, 3, [2, 2, 1]),
    (2, 1, 1, [2]),
])
def test_one_row_one_column_and_one_pixel_views(ppv, row, blocks, good):
    rng = np.random.default_rng(ppv + 7 * row)
    pixels, trailer, reference = check_view(Bench(), random_counts(rng, CFG, ppv), ppv, row)
    assert len(pixels) == blocks and reference.good == good
    assert [b.info.get("good", 0) for b in pixels] == good
    assert [flags_of(CFG, b) & (REPLACED | PADDED) for b in pixels] == [
        REPLACED if n else PADDED for n in good]


# IN-FLIGHT ACCOUNTING
def members_inside(k, ppv, row):
    width = -(-row // 2)
    block_row, block_column = divmod(k, width)
    return [(2 * block_row + i) * row + 2 * block_column + j for i in (0, 1) for j in (0, 1)
            if 2 * block_column + j < row and (2 * block_row + i) * row + 2 * block_column + j < ppv]


@pytest.mark.parametrize("ppv, row, absorbed", [
    (7, 3, [4, 2, 0, 1]),
    (1, 4, [0, 1]),
    (9, 4, [4, 4, 0, 1]),
    (5, 4, [3, 2]),
    (6, 4, [4, 2]),
    (8, 4, [4, 4]),
    (6, 3, [4, 2]),
    (5, 1, [2, 2, 1]),
])
def test_last_pixel_absorbed_by_last_block(ppv, row, absorbed):
    bench = Bench()
    beats = bench.view(random_counts(np.random.default_rng(ppv * row), CFG, ppv), ppv, row)
    assert [b.info["absorbed"] for b in beats[:-1]] == absorbed
    assert sum(absorbed) == ppv and absorbed[-1] >= 1


def test_every_view_keeps_a_pixel_until_its_last_block():
    """Every shape up to rows of 16: the blocks absorb exactly the view's pixels, each at most
    its members inside the view plus one, and the last block at least one. Where no block lacks
    a pixel of the view, each block absorbs exactly its own."""
    for row in range(1, 17):
        for ppv in range(1, 4 * row + 1):
            columns = -(-row // 2)
            blocks = columns * -(-(-(-ppv // row)) // 2)
            own = [len(members_inside(k, ppv, row)) for k in range(blocks)]
            absorbed = [arith.block_absorbed(k, ppv, row) for k in range(blocks)]
            assert sum(absorbed) == ppv, (ppv, row)
            assert absorbed[-1] >= 1, (ppv, row)
            assert all(0 <= a <= 4 and a <= n + 1 for a, n in zip(absorbed, own)), (ppv, row)
            if min(own) > 0:
                assert absorbed == own, (ppv, row)
            else:
                assert own[-1] == 0 and sum(a != n for a, n in zip(absorbed, own)) == 2


def test_blocks_past_a_view_of_row_max_keep_it_in_flight():
    """ROW_PIXELS = ROW_MAX and one pixel in the last even row: ROW_MAX / 2 - 1 blocks past the
    view, and the model stays in flight until the last of them is reported."""
    row = CFG.ROW_MAX
    ppv = 2 * row + 1
    bench = Bench()
    model = bench.model
    rng = np.random.default_rng(5)
    bench.header(ppv, row)
    for pixel in random_counts(rng, CFG, ppv):
        model.stream_beat(sum(int(c) << (16 * b) for b, c in enumerate(pixel)), 0)
    beats = [b for b in model.expected if not b.tlast]
    columns = row // 2
    assert len(beats) == 2 * columns
    assert [b.info["absorbed"] for b in beats[columns:]] == [0] * (columns - 1) + [1]
    assert [b.info["kind"] for b in beats[columns:]] == ["pixel"] + ["pad"] * (columns - 1)
    for beat in beats[:-1]:
        model.check_output(beat.tdata, beat.tlast)
        assert model.in_flight and reg(model, STATUS) >> 3 & 1
    model.check_output(beats[-1].tdata, beats[-1].tlast)
    assert not model.in_flight and not model.errors


def test_l5_long_view_with_padded_blocks():
    cfg = Config()
    bench = Bench(cfg, bad=(5, 700, 2000))
    rng = np.random.default_rng(5)
    counts = random_counts(rng, cfg, 4000)
    model = bench.model
    bench.header(4000, 64)

    # the first row forms no block, yet its pixels are in flight
    for pixel in counts[:64]:
        model.stream_beat(sum(int(c) << (16 * b) for b, c in enumerate(pixel)), 0)
    assert not model.expected and model.in_flight and reg(model, STATUS) >> 3 & 1
    for pixel in counts[64:]:
        model.stream_beat(sum(int(c) << (16 * b) for b, c in enumerate(pixel)), 0)
    assert len(model.expected) == 1024
    bench.header(4000, 64)
    beats = bench.drain()
    assert not model.in_flight and not reg(model, STATUS) >> 3 & 1

    reference = Reference(bench, counts, 4000, 64)
    pixels = beats[:-1]
    assert len(pixels) == 1024 and [b.tdata for b in pixels] == reference.beats
    assert [flags_of(cfg, b) for b in pixels[-16:]] == [PADDED] * 16
    assert all(b.info["good"] == 2 for b in pixels[-32:-16])
    assert sum(flags_of(cfg, b) == PADDED for b in pixels) == 16
    assert (beats[-1].tdata >> 32) & 0xFFFF == 4000
    assert reg(model, PIXEL_COUNT) == 1024 and reg(model, STAT_FLAG + 4 * 5) == 16


# LOG INPUT AND SCALE
def test_block_scales_against_math_log():
    scales = arith.block_scales()
    assert scales[1:] == (SCALE[1], SCALE[2], SCALE[3], SCALE[4])
    for n in range(1, 5):
        exact = math.log(4 / n) * (1 << 20)
        assert abs(scales[n] - exact) <= 0.5
        assert scales[n] == math.floor(exact + 0.5)
    e = arith.log_tables()[2]
    assert scales[1] == e[2] and scales[2] == e[1]


def test_block_log_input_clamps():
    # with the gains at their extremes the clamp of usat24 is met at both ends
    top = (1 << 24) - 1
    assert arith.block_log_input([(1 << 22) - 1], [(1 << 24) - 1], [(1 << 24) - 1], [32767],
                                 [32767], True) == [top]
    assert arith.block_log_input([4000], [-(1 << 24) + 1], [0], [32767], [0], True) == [0]
    assert arith.block_log_input([4000], [4], [0], [16384], [0], True) == [4002]
    assert arith.block_log_input([4000], [3], [0], [16384], [0], True) == [4002]  # 1.5 up
    assert arith.block_log_input([4000], [-3], [0], [16384], [0], True) == [3999]  # -1.5 up
    assert arith.block_log_input([4000], [1 << 20], [1], [32767], [1], False) == [4000]


def test_block_log_input_clamped_at_zero_through_the_ports():
    # Block 4 of a 6 x 6 frame is hot (s = 20000) in a ring of 1.  Member 14 has
    # De = 2 - 2s and Dc = 3 - 3s, and so has every member by symmetry, so DE = 8 - 8s,
    # DC = 12 - 12s and t = 4s + rnd(32767 * (20 - 20s), 15) = 80000 - 399968 clamps to 0.
    ring, hot = 1, 20000
    bench = Bench(modes=BINNING | SHARING, edge=[32767] * 4, corner=[32767] * 4)
    counts = [[hot] * 4 if p in (14, 15, 20, 21) else [ring] * 4 for p in range(36)]
    pixels, _, _ = check_view(bench, counts, 36, 6)
    assert pixels[4].info["log_input"] == [0] * 4 and pixels[4].info["x"] == [0xFFFF] * 4
    assert flags_of(CFG, pixels[4]) == STARVED


def test_block_log_input_above_22_bits_through_the_ports():
    # A rate gain of 7.99 makes the ring 7.99 * 65535 = 523,622 (rounded) and a cold block of
    # 1 gives members De = 2H - 2m and Dc = 3H - 3m, so t = 4m + rnd(32767 * 20 * (H - m), 15)
    # lies above 2^22 and below 2^24, where a 22-bit clamp would have cut it.
    gain = (8 << 20) - (1 << 14)
    ring = (gain * 65535 + (1 << 19)) >> 20
    m = (gain * 1 + (1 << 19)) >> 20
    bench = Bench(modes=BINNING | SHARING, edge=[32767] * 4, corner=[32767] * 4, gain=gain)
    counts = [[1] * 4 if p in (14, 15, 20, 21) else [65535] * 4 for p in range(36)]
    pixels, _, _ = check_view(bench, counts, 36, 6)
    t = 4 * m + ((32767 * 20 * (ring - m) + (1 << 14)) >> 15)
    assert (1 << 22) < t < (1 << 24)
    assert pixels[4].info["log_input"] == [t] * 4


def test_log_input_and_line_integral_against_float64():
    rng = np.random.default_rng(23)
    edge = [int(v) for v in rng.integers(-4000, 4000, size=4)]
    corner = [int(v) for v in rng.integers(-2000, 2000, size=4)]
    for sharing in (False, True):
        modes = BINNING | (SHARING if sharing else 0)
        bench = Bench(modes=modes, edge=edge if sharing else None, air=air_table(CFG, 0xF000),
                      corner=corner if sharing else None, bad=(3, 17, 18, 40, 41, 52, 53))
        counts = random_counts(rng, CFG, 60, low=500, high=30000)
        pixels, _, _ = check_view(bench, counts, 60, 6)
        worst_t = worst_x = 0.0
        checked = 0
        for k, beat in enumerate(pixels):
            info = beat.info
            if info["kind"] != "pixel" or not info["good"]:
                continue
            members = [p for p in arith.block_members(k, 60, 6) if p < 60 and not bench.bad[p]]
            assert len(members) == info["good"]
            for b in range(4):
                total = float(sum(counts[p][b] for p in members))
                if sharing:
                    usable = [not bench.bad[p] for p in range(60)]
                    de = dc = 0.0
                    for p in members:
                        e, c = window_sums(counts, p, 6, 60, usable)
                        de += e[b]
                        dc += c[b]
                    total += edge[b] / 32768.0 * de + corner[b] / 32768.0 * dc
                t = info["log_input"][b]
                assert t > 0
                worst_t = max(worst_t, abs(t - total))
                exact = bench.air[k][b] - 4096.0 * math.log(t * 4.0 / info["good"])
                assert 0 < exact < 0xFFFF
                worst_x = max(worst_x, abs(info["x"][b] - exact))
                checked += 1
        assert checked >= 4 * 12
        assert worst_t <= 0.5
        assert worst_x <= 0.52


# BAD BLOCKS AND REPLACEMENT
def test_bad_blocks_at_row_ends_and_adjacent():
    # W 8 gives four blocks a row.  Row 0: blocks 0 and 3 bad (both ends), block 2 bad next to
    # it.  Row 1: block 4 binning-REPLACED (two bad members), blocks 5 and 6 bad (adjacent).
    # Row 2 is cut by pads: block 8 good, block 9 bad, blocks 10 and 11 PADDED.
    row0 = [0, 1, 8, 9, 4, 5, 12, 13, 6, 7, 14, 15]
    row1 = [16, 17, 18, 19, 20, 21, 26, 27, 28, 29]
    row2 = [34, 35]
    bench = Bench(bad=row0 + row1 + row2)
    rng = np.random.default_rng(3)
    counts = random_counts(rng, CFG, 36)
    pixels, _, reference = check_view(bench, counts, 48, 8)
    flags = [flags_of(CFG, b) for b in pixels]
    x = [b.info.get("x") for b in pixels]
    src = reference.x  # after replacement; the sources below are good blocks
    assert reference.kind == ["bad", "good", "bad", "bad", "good", "bad", "bad", "good",
                              "good", "bad", "padded", "padded"]
    assert x[0] == x[1] and x[2] == x[1] and x[3] == x[1]
    assert x[5] == x[4]
    assert x[6] == [(a + b + 1) >> 1 for a, b in zip(x[4], x[7])]
    assert x[9] == x[8]
    assert flags[4] & REPLACED and pixels[4].info["good"] == 2
    assert all(flags[k] & REPLACED and not flags[k] & UNREPLACEABLE for k in (0, 2, 3, 5, 6, 9))
    assert flags[10] == flags[11] == PADDED
    assert src[1] == x[1]


def test_padded_block_is_no_candidate():
    # W 6 and 14 of 24 pixels sent: block 3 has bad members 12 and 13 and pads 18 and 19, so
    # it is bad, not PADDED.  Its right neighbour, block 4, is PADDED and no candidate.
    bench = Bench(bad=(12, 13), x_max=0xF000)
    rng = np.random.default_rng(9)
    pixels, _, reference = check_view(bench, random_counts(rng, CFG, 14), 24, 6)
    assert reference.kind[3:] == ["bad", "padded", "padded"]
    assert pixels[3].info["x"] == [0xFFFF] * 4
    assert flags_of(CFG, pixels[3]) == UNREPLACEABLE | RANGE
    assert [flags_of(CFG, b) for b in pixels[4:]] == [PADDED, PADDED]


def test_aux_geometry_helpers():
    assert arith.block_geometry(7, 3) == (3, 3, 2, 2)
    assert arith.block_members(0, 7, 3) == [0, 1, 3, 4]
    assert arith.block_members(1, 7, 3) == [2, 5]
    assert arith.block_members(2, 7, 3) == [6, 7]
    assert arith.block_members(3, 7, 3) == [8]
    assert [arith.block_of(p, 3) for p in range(9)] == [0, 0, 1, 0, 0, 1, 2, 2, 3]


# OTHER MODES
def test_binning_with_charge_sharing_hand_example():
    # W 3, PPV 6, column 2 hot (h = 3000) and the rest a = 1000, KE 0.25 and KC 0.125.
    # Members 1 and 4 see h - a in De and in Dc, members 0 and 3 nothing: DE = DC = 4000 and
    # t = 4000 + rnd(8192 * 4000 + 4096 * 4000, 15) = 5500.  Members 2 and 5 see a - h:
    # DE = DC = -4000 and t = 6000 - 1500 = 4500.
    a, h = 1000, 3000
    bench = Bench(modes=BINNING | SHARING, edge=[8192] * 4, corner=[4096] * 4)
    counts = [[a] * 4, [a] * 4, [h] * 4, [a] * 4, [a] * 4, [h] * 4]
    pixels, _, _ = check_view(bench, counts, 6, 3)
    assert pixels[0].info["log_input"] == [5500] * 4
    assert pixels[1].info["log_input"] == [4500] * 4 and pixels[1].info["good"] == 2


def test_binning_with_charge_sharing_against_reference():
    rng = np.random.default_rng(8)
    edge = [int(v) for v in rng.integers(-16000, 16000, size=4)]
    corner = [int(v) for v in rng.integers(-8000, 8000, size=4)]
    bench = Bench(modes=BINNING | SHARING, edge=edge, corner=corner, bad=(0, 7, 8, 20, 33))
    counts = random_counts(rng, CFG, 40)
    for p in rng.choice(40, size=6, replace=False):
        counts[p] = [int(v) for v in rng.integers(20000, 60000, size=4)]
    counts[11] = [0, 3, 0, 5]
    check_view(bench, counts, 42, 6)  # two pads


def test_binning_with_pileup():
    # every spill fraction 0.25: r = [1250, 2250, 3250, 3250] for raw [1000, 2000, 3000, 4000]
    fraction = 1 << 21
    bench = Bench(modes=BINNING | PILEUP_ON, pileup=pileup_flat(CFG, fraction))
    counts = [[1000, 2000, 3000, 4000]] * 16
    counts[15] = [65535, 65535, 0, 0]  # bin 0 clamps at the top after the correction
    pixels, _, reference = check_view(bench, counts, 16, 4)
    assert pixels[0].info["log_input"] == [5000, 9000, 13000, 13000]
    assert not flags_of(CFG, pixels[0]) & SATURATED
    assert flags_of(CFG, pixels[3]) & SATURATED
    # member 15: spills 16384 into bins 1 and 2, so r = [65535 (clamped), 65535, 0, 0]
    assert pixels[3].info["log_input"] == [3 * 1250 + 65535, 3 * 2250 + 65535, 3 * 3250,
                                            3 * 3250]


def test_row_wide_binning_runs_per_pixel():
    bench = Bench()
    beats = bench.view([[3000] * 4] * 80, 80, 80)  # ROW_PIXELS above ROW_MAX 64
    assert len(beats) == 81 and not any(b.info.get("binned") for b in beats[:-1])
    assert (beats[-1].tdata >> 48) >> 6 & 1
    assert bench.model.irq_status >> IRQ_ROW_WIDE & 1


def test_overlong_binned_view_counts_physical_beats():
    bench = Bench()
    bench.header(8, 4)
    for _ in range(11):
        bench.model.stream_beat(3000 * 0x0001_0001_0001_0001, 0)
    bench.header(8, 4)
    beats = bench.drain()
    assert len(beats) == 3 and (beats[-1].tdata >> 32) & 0xFFFF == 11
    assert (beats[-1].tdata >> 48) >> 1 & 1  # OVERLONG
    assert reg(bench.model, PIXEL_COUNT) == 2


def test_mode_change_between_views():
    bench = Bench()
    rng = np.random.default_rng(4)
    check_view(bench, random_counts(rng, CFG, 16), 16, 4)
    # keep the tables, turn binning off and reload AIR and MAP
    assert not bench.model.apb_write(MODES, 0)
    count = bench.run_list((AIR, MAP))
    assert load_status(bench.model) == (0, 0)
    bench.model.commit_observed()
    beats = bench.view(random_counts(rng, CFG, 16), 16, 4)
    assert count == 2

    # the view opened by the closing header was still binned and is padded in full
    assert [b.info["kind"] for b in beats[:5]] == ["pad"] * 4 + ["trailer"]
    assert all(b.info["binned"] for b in beats[:4])
    assert len(beats) == 22 and beats[-1].tlast
    assert not any(b.info.get("binned") for b in beats[5:-1])


# MODE_TABLE
def refused(bench, tables, modes, quiesce=False, corrupt=()):
    model = bench.model
    errors = sum(1 for _, result in model.lists if not result.ok)
    assert not model.apb_write(MODES, modes)
    active = reg(model, ACTIVE_MODES)
    count = bench.run_list(tables, quiesce=quiesce, corrupt=corrupt)
    code, index = load_status(model)
    if code:
        assert model.pending is None and model.quiesce is None
        assert reg(model, ACTIVE_MODES) == active
        assert sum(1 for _, result in model.lists if not result.ok) == errors + 1
        assert model.irq_status >> IRQ_LOAD_ERROR & 1
    return code, index, count


@pytest.mark.parametrize("tables", [(), (AIR,), (MAP,), (RATE, BAD), (RATE, AIR, BAD)])
def test_binning_change_without_air_and_map_is_refused(tables):
    for start, change in ((0, BINNING), (BINNING, 0)):
        bench = Bench(modes=start)
        code, index, count = refused(bench, tables, change)
        assert (code, index) == (ERR_MODE_TABLE, count)


def test_binning_change_with_air_and_map_commits():
    bench = Bench(modes=0)
    code, _, _ = refused(bench, (MAP, AIR), BINNING)
    assert code == 0
    bench.model.commit_observed()
    assert reg(bench.model, ACTIVE_MODES) == BINNING


def test_binning_kept_needs_no_tables():
    bench = Bench(modes=BINNING)
    assert refused(bench, (), BINNING)[0] == 0
    bench.model.commit_observed()
    assert refused(bench, (RATE,), BINNING | SHARING)[0] == 0


def test_first_list_may_set_binning():
    bench = Bench(modes=BINNING)
    assert reg(bench.model, ACTIVE_MODES) == BINNING


def test_quiesced_list_verify_pass_counts_air_and_map():
    bench = Bench(modes=0)
    code, _, _ = refused(bench, (AIR, MAP), BINNING, quiesce=True)
    assert code == 0 and bench.model.quiesce is not None
    bench.model.commit_observed()
    assert reg(bench.model, ACTIVE_MODES) == BINNING and load_status(bench.model) == (0, 0)

    code, index, count = refused(bench, (AIR,), 0, quiesce=True)
    assert (code, index) == (ERR_MODE_TABLE, count)


def test_crc_error_comes_before_mode_table():
    bench = Bench(modes=0)
    assert refused(bench, (AIR, MAP), BINNING, corrupt=(AIR,))[:2] == (ERR_CRC, 0)


def test_both_reasons_give_one_mode_table():
    bench = Bench(modes=0)
    code, index, count = refused(bench, (AIR,), BINNING | PILEUP_ON)
    assert (code, index) == (ERR_MODE_TABLE, count)
    assert [result.code for _, result in bench.model.lists] == [0, ERR_MODE_TABLE]


def test_timeout_close_pads_and_in_flight_returns_to_zero():
    bench = Bench()
    model = bench.model
    bench.header(16, 4)
    for _ in range(6):
        model.stream_beat(2000 * 0x0001_0001_0001_0001, 0)
    assert len(model.expected) == 1 and model.in_flight  # block 0 formed, pixels 2 and 3 held
    model.stream_idle(reg(model, 0x028))
    assert model.view is not None and not model.view.open
    assert [b.info["kind"] for b in model.expected] == ["pixel", "pixel", "pad", "pad", "trailer"]
    assert model.in_flight
    bench.drain()
    assert not model.in_flight and reg(model, STATUS) & 0xC == 0
