import functools

import numpy as np
import pytest

from pmd_cal import AIR, BAD, COEF, MAP, PILEUP, RATE, ListBuilder, make_calibration
from pmd_model import Config, Memory, Model, ModelError
from pmd_model import arith
from pmd_model.arith import FLAG_PADDED, FLAG_SATURATED, FLAG_STARVED, MODE_PILEUP
from pmd_model.block import IRQ_LOAD_DONE, IRQ_LOAD_ERROR
from pmd_model.loader import (ERR_CRC, ERR_INCOMPLETE, ERR_INVALID, ERR_LENGTH, ERR_LOST,
                              ERR_MODE_TABLE, ERR_TYPE)
from test_charge_sharing import random_counts, reference_view, send, stage_modes
from test_model import (CTRL, DATA, DEGREE, DESC, IRQ_STATUS, PPV, ROW, STATUS, drain, flags_of,
                        load_status, program, reg)

CFG = Config(PIXELS_MAX=256)
MODES, ACTIVE_MODES, LOADED = 0x058, 0x084, 0x114
PILEUP_ON = 1 << MODE_PILEUP
TABLE_BITS = sum(1 << t for t in (RATE, AIR, BAD, MAP))
ONE = 1 << 23


def copy_bits(copy, *tables):
    return sum(1 << (8 * copy + t) for t in tables)


def flat_pileup(cfg, pairs):
    """The same (p0, p1) pairs in every segment."""
    assert len(pairs) == cfg.BINS - 1
    return [list(pairs)] * 32


@functools.lru_cache(maxsize=None)
def calibration(cfg=CFG, kind="plausible"):
    if kind == "hand":
        kind = flat_pileup(cfg, [(ONE // 10, 0), (ONE // 50, 0), (0, 0)])
    return make_calibration(cfg, degree=2, group_count=2, seed=9, pileup=kind,
                            bad=[False] * cfg.PIXELS_MAX)


class Bench:
    """A model with its memory; every list goes to addresses of its own."""

    def __init__(self, cfg=CFG, kind="plausible"):
        self.cfg = cfg
        self.cal = calibration(cfg, kind)
        self.memory = Memory()
        self.model = Model(cfg, self.memory.read, resp_error=self.memory.resp_error)
        self.count = 0

    def builder(self):
        self.count += 1
        return ListBuilder(self.memory, DESC + 0x800 * self.count, DATA + 0x100000 * self.count)

    def place(self, tables, coef_groups=()):
        builder = self.builder()
        images = self.cal.images()
        for kind in tables:
            builder.add(kind, images[kind])
        for g in coef_groups:
            builder.add(COEF, self.cal.coef_image(g, 1), g, 1)
        return builder

    def start(self, builder, modes=0, quiesce=False, edge_gains=None, corner_gains=None):
        stage_modes(self.model, modes, edge_gains, corner_gains)
        program(self.model, self.cal, builder, quiesce)
        return load_status(self.model)

    def run(self, tables, modes=0, coef_groups=(), quiesce=False):
        return self.start(self.place(tables, coef_groups), modes, quiesce)

    def calibrate(self, tables=(RATE, AIR, BAD, MAP), modes=0, ppv=16, row=8):
        assert self.run(tables, modes, sorted(set(self.cal.groups))) == (0, 0)
        self.model.commit_observed()
        for addr, value in ((PPV, ppv), (ROW, row), (CTRL, 1)):
            assert not self.model.apb_write(addr, value)

    def loaded(self):
        read = self.model.apb_read(LOADED)
        assert not read.pslverr
        return read.data, read.mask

    def view(self, number, counts, ppv):
        """Send a whole view, close it by the timeout, and return its pixel beats."""
        assert not self.model.apb_write(PPV, ppv)
        send(self.model, number, counts, self.cal.flux_ref)
        self.model.stream_idle(0x10000)
        beats = drain(self.model)
        assert len(beats) == ppv + 1 and beats[-1].tlast
        return beats[:-1]

    def expected(self, counts, ppv, row=8, pileup=None, sharing=False, edge=None, corner=None):
        bins = self.cfg.BINS
        return reference_view(self.cfg, self.cal, counts, ppv, row, sharing, edge or [0] * bins,
                              corner or [0] * bins, self.cal.flux_ref, pileup)


# REGISTERS
def test_modes_loaded_and_active_modes_registers():
    bench = Bench()
    model = bench.model
    assert bench.loaded() == (0, 0xFFFFFFFF)
    assert model.apb_write(LOADED, 0x3F3F)  # read-only
    assert not model.apb_write(MODES, PILEUP_ON) and reg(model, MODES) == PILEUP_ON
    assert not model.apb_write(MODES, 0xFFFFFFE0) and reg(model, MODES) == 0

    bench.calibrate(tables=(RATE, AIR, BAD, MAP, PILEUP), modes=3)
    assert reg(model, ACTIVE_MODES) == 3
    # a reset selects copy 0 again, so copy 1 was written; COEF never has a loaded bit
    assert bench.loaded() == (copy_bits(1, RATE, AIR, BAD, MAP, PILEUP), 0xFFFFFFFF)
    model.reset()
    assert bench.loaded()[0] == 0 and reg(model, ACTIVE_MODES) == 0 and reg(model, MODES) == 0


# DESCRIPTOR TYPE 5
@pytest.mark.parametrize("cfg", [Config(BINS=2, PIXELS_MAX=256), CFG,
                                 Config(BINS=6, PIXELS_MAX=256, ROW_MAX=128)])
def test_pileup_descriptor_length(cfg):
    bench = Bench(cfg)
    image = bench.cal.images()[PILEUP]
    assert len(image) == 256 * (cfg.BINS - 1)
    bench.calibrate()
    for length in (len(image) - 8, len(image) + 8, 512, 0):
        builder = bench.builder()
        builder.add(AIR, bench.cal.images()[AIR])
        builder.add(PILEUP, image, length=length)
        assert bench.start(builder) == (ERR_LENGTH, 1)
    builder = bench.builder()
    builder.add(PILEUP, image)
    assert bench.start(builder) == (0, 0)


def test_pileup_descriptor_type_rules():
    bench = Bench()
    bench.calibrate()
    image = bench.cal.images()[PILEUP]

    # the group fields of word 0 are ignored for PILEUP, reserved bits are not
    builder = bench.builder()
    builder.add(PILEUP, image, first=200, count=255)
    assert bench.start(builder) == (0, 0)
    bench.model.commit_observed()
    for word0 in (6, 7, PILEUP | 0x08, PILEUP | 1 << 24):
        builder = bench.builder()
        builder.add(PILEUP, image)
        raw = bytearray(builder.entries[0])
        raw[0:4] = word0.to_bytes(4, "little")
        builder.memory.write(builder.desc_base, bytes(raw))
        assert bench.start(builder) == (ERR_TYPE, 0), hex(word0)


# LOADED BITS
def test_loaded_bits_through_good_and_aborted_lists():
    bench = Bench()
    model = bench.model
    cal = bench.cal
    image = cal.images()[PILEUP]
    full = copy_bits(1, RATE, AIR, BAD, MAP)

    # first list: every table into copy 1
    bench.calibrate(tables=(RATE, AIR, BAD, MAP, PILEUP))
    assert bench.loaded()[0] == full | copy_bits(1, PILEUP)

    # a PILEUP reload writes copy 0 and flips its select
    assert bench.run((PILEUP,)) == (0, 0)
    model.commit_observed()
    assert model.records[model.epoch].select[PILEUP] == 0
    assert bench.loaded()[0] == full | copy_bits(1, PILEUP) | copy_bits(0, PILEUP)

    # a CRC failure leaves copy 1 written and not loaded
    builder = bench.builder()
    builder.add(PILEUP, image, crc=0)
    assert bench.start(builder) == (ERR_CRC, 0)
    assert bench.loaded() == (full | copy_bits(0, PILEUP), 0xFFFFFFFF)

    # pile-up can still be enabled: the new epoch keeps the loaded copy 0
    assert bench.start(bench.builder(), modes=PILEUP_ON) == (0, 0)
    model.commit_observed()
    assert reg(model, ACTIVE_MODES) == PILEUP_ON

    # an AXI error inside the image, after its first entry, clears the bit as well
    assert bench.run((PILEUP,), modes=PILEUP_ON) == (0, 0)
    model.commit_observed()
    assert bench.loaded()[0] == full | copy_bits(0, PILEUP) | copy_bits(1, PILEUP)
    builder = bench.builder()
    builder.add(AIR, cal.images()[AIR])
    source = builder.add(PILEUP, image)
    bench.memory.error_beats.add(source + 8 * 5)
    assert bench.start(builder, modes=PILEUP_ON) == (1, 1)
    assert bench.loaded() == (full | copy_bits(0, AIR) | copy_bits(1, PILEUP), 0xFFFFFFFF)

    # an error on the first beat comes after the checks, so it clears the bit too
    builder = bench.builder()
    source = builder.add(PILEUP, image)
    bench.memory.error_beats.add(source)
    assert bench.start(builder, modes=PILEUP_ON) == (1, 0)
    assert bench.loaded() == (full | copy_bits(0, AIR) | copy_bits(1, PILEUP), 0xFFFFFFFF)

    # a LENGTH failure comes before the image read and leaves the bit as it was
    bench.run((PILEUP,), modes=PILEUP_ON)
    assert bench.loaded() == (full | copy_bits(0, AIR, PILEUP) | copy_bits(1, PILEUP), 0xFFFFFFFF)
    model.commit_observed()
    builder = bench.builder()
    builder.add(PILEUP, image, length=8)
    assert bench.start(builder) == (ERR_LENGTH, 0)
    assert bench.loaded() == (full | copy_bits(0, AIR, PILEUP) | copy_bits(1, PILEUP), 0xFFFFFFFF)

    model.reset()
    assert bench.loaded() == (0, 0xFFFFFFFF)


# MODE_TABLE
def test_first_list_without_pileup_then_refused_then_good():
    bench = Bench()
    model = bench.model
    rng = np.random.default_rng(31)

    # the first list loads every table but PILEUP with pile-up off and commits
    bench.calibrate()
    epoch = model.epoch
    assert bench.loaded()[0] == copy_bits(1, RATE, AIR, BAD, MAP)
    counts = random_counts(rng, CFG, 16)
    assert [b.tdata for b in bench.view(1, counts, 16)] == bench.expected(counts, 16)

    # pile-up on with AIR alone: refused at the end of the list
    model.clock(0)
    assert not model.apb_write(IRQ_STATUS, 0x1FF)
    model.clock(2)
    assert bench.run((AIR,), modes=PILEUP_ON) == (ERR_MODE_TABLE, 1)
    assert model.irq_status == 1 << IRQ_LOAD_ERROR
    assert model.pending is None and model.epoch == epoch and reg(model, ACTIVE_MODES) == 0
    with pytest.raises(ModelError):
        model.commit_observed()
    # the AIR copy was still written and is loaded
    assert bench.loaded()[0] == copy_bits(1, RATE, AIR, BAD, MAP) | copy_bits(0, AIR)

    # views keep the old epoch, its tables and its mode
    counts = random_counts(rng, CFG, 16)
    assert [b.tdata for b in bench.view(2, counts, 16)] == bench.expected(counts, 16)

    # a list that loads PILEUP with the mode on commits
    assert bench.run((AIR, PILEUP), modes=PILEUP_ON) == (0, 0)
    assert model.irq_status & 1 << IRQ_LOAD_DONE
    model.commit_observed()
    assert model.epoch != epoch and reg(model, ACTIVE_MODES) == PILEUP_ON
    # PILEUP has never been loaded, so select 0 and the write to copy 1 as for the first list
    assert bench.loaded()[0] == copy_bits(1, RATE, AIR, BAD, MAP, PILEUP) | copy_bits(0, AIR)
    counts = random_counts(rng, CFG, 16)
    beats = [b.tdata for b in bench.view(3, counts, 16)]
    assert beats == bench.expected(counts, 16, pileup=bench.cal.pileup)
    assert beats != bench.expected(counts, 16)


def test_mode_table_comes_after_incomplete_and_invalid():
    bench = Bench()
    model = bench.model
    # first list without BAD: INCOMPLETE, not MODE_TABLE
    assert bench.run((RATE, AIR, MAP), PILEUP_ON, sorted(set(bench.cal.groups))) == \
        (ERR_INCOMPLETE, 5)
    bench.calibrate()
    # a degree whose groups are not loaded: INVALID
    assert not model.apb_write(MODES, PILEUP_ON)
    builder = bench.builder()
    assert not model.apb_write(DEGREE, 1)
    assert not model.apb_write(0x100, builder.desc_base)
    assert not model.apb_write(0x108, 0)
    assert not model.apb_write(0x10C, 1)
    assert load_status(model) == (ERR_INVALID, 0)
    # the same with the right degree: MODE_TABLE at DESC_COUNT 0
    assert bench.start(builder, modes=PILEUP_ON) == (ERR_MODE_TABLE, 0)
    # pile-up off never needs PILEUP, and loading it with the mode off is allowed
    assert bench.start(bench.builder()) == (0, 0)
    model.commit_observed()
    assert bench.run((PILEUP,)) == (0, 0)
    model.commit_observed()
    assert reg(model, ACTIVE_MODES) == 0
    assert bench.start(bench.builder(), modes=PILEUP_ON) == (0, 0)


# QUIESCED LIST
def test_quiesced_verify_pass_counts_a_good_pileup_descriptor():
    bench = Bench()
    model = bench.model
    used = sorted(set(bench.cal.groups))
    bench.calibrate()
    before = bench.loaded()

    # without PILEUP the verify pass refuses the mode, and nothing is held
    assert bench.run((), PILEUP_ON, used[:1], quiesce=True) == (ERR_MODE_TABLE, 1)
    assert model.quiesce is None and not reg(model, STATUS) & 0x10

    # with it the verify pass counts the copy as loaded but changes no bit
    assert bench.run((PILEUP,), PILEUP_ON, used[:1], quiesce=True) == (0, 0)
    assert model.quiesce is not None and reg(model, STATUS) & 0x10
    assert bench.loaded() == before
    model.commit_observed()  # the write pass
    assert bench.loaded()[0] == before[0] | copy_bits(1, PILEUP)
    assert reg(model, ACTIVE_MODES) == PILEUP_ON

    # a quiesced list whose PILEUP image changes between the passes: LOST, copy 0 not loaded
    assert bench.run((PILEUP,), PILEUP_ON) == (0, 0)
    model.commit_observed()
    assert bench.loaded()[0] == before[0] | copy_bits(1, PILEUP) | copy_bits(0, PILEUP)
    builder = bench.builder()
    source = builder.add(PILEUP, bench.cal.images()[PILEUP])
    builder.add(COEF, bench.cal.coef_image(used[0], 1), used[0], 1)
    assert bench.start(builder, PILEUP_ON, quiesce=True) == (0, 0)
    bench.memory.write(source + 20, b"\x55")
    model.load_end_observed()
    assert load_status(model) == (ERR_LOST, 0) and not model.calibrated
    assert bench.loaded()[0] == before[0] | copy_bits(0, PILEUP)


# PIXEL PATH
def test_pixel_flags_with_pileup():
    bench = Bench(kind="hand")
    bench.calibrate(tables=(RATE, AIR, BAD, MAP, PILEUP), modes=PILEUP_ON)
    # k1 = 0.1, k2 = 0.02, k3 = 0 in every segment
    counts = [
        [1000, 65000, 2000, 500],  # r1 = 65000 - 100 + 1300 clamps at the top
        [40000, 300, 50, 10],  # r1 = 300 - 4000 + 6 gives 0
        [5000, 4000, 3000, 2000],
    ]
    beats = bench.view(1, counts, 4)  # pixel 3 is a pad
    flags = [flags_of(b) for b in beats]
    mask = 1 << FLAG_STARVED | 1 << FLAG_SATURATED
    assert [f & mask for f in flags[:3]] == [1 << FLAG_SATURATED, 1 << FLAG_STARVED, 0]
    assert flags[3] == 1 << FLAG_PADDED
    assert [b.tdata for b in beats] == bench.expected(counts, 4, pileup=bench.cal.pileup)

    # the x values follow the corrected counts through the log
    norm = arith.flux_norm(bench.cal.flux_ref, bench.cal.flux_ref)
    for p in range(3):
        corrected, starved, _ = arith.rate_correct(counts[p], bench.cal.rate, bench.cal.rate_shift,
                                                   1, 0xFFFF, bench.cal.pileup)
        x = [arith.line_integral(bench.cal.air[p][b], corrected[b], norm, starved[b])
             for b in range(4)]
        assert beats[p].info["x"] == x
    assert beats[1].info["x"][1] == 0xFFFF

    # the same pixels with the mode off carry neither flag
    assert bench.start(bench.builder()) == (0, 0)
    bench.model.commit_observed()
    beats = bench.view(2, counts, 4)
    assert [flags_of(b) & mask for b in beats[:3]] == [0, 0, 0]


def test_each_view_keeps_the_mode_of_its_epoch():
    bench = Bench()
    model = bench.model
    bench.calibrate(tables=(RATE, AIR, BAD, MAP, PILEUP), ppv=8)
    rng = np.random.default_rng(41)
    first, second, third = (random_counts(rng, CFG, 8) for _ in range(3))

    # view 1 is active when the list enabling pile-up ends: it commits at the next header
    send(model, 1, first[:5], bench.cal.flux_ref)
    assert bench.start(bench.builder(), modes=PILEUP_ON) == (0, 0)
    model.commit_observed()
    assert model.commit_deferred
    model.stream_beat((bench.cal.flux_ref << 32) | 2, 1)  # pads view 1, then view 2 opens
    for value in second:
        model.stream_beat(sum(c << (16 * b) for b, c in enumerate(value)), 0)

    # once view 1 has left, the list back to pile-up off is captured, and it commits at
    # once, since view 2 has all its pixels
    beats = drain(model)
    assert bench.start(bench.builder()) == (0, 0)
    model.commit_observed()
    send(model, 3, third, bench.cal.flux_ref)
    model.stream_idle(0x10000)
    beats += drain(model)
    pixels = [b.tdata for b in beats if not b.tlast]
    table = bench.cal.pileup
    assert pixels[:8] == bench.expected(first[:5], 8)
    assert pixels[8:16] == bench.expected(second, 8, pileup=table)
    assert pixels[16:] == bench.expected(third, 8)
    assert pixels[8:16] != bench.expected(second, 8)


@pytest.mark.parametrize("cfg,kind", [
    (CFG, "plausible"), (CFG, "strong"), (Config(BINS=2, PIXELS_MAX=256), "strong"),
    (Config(BINS=6, PIXELS_MAX=256, ROW_MAX=128), "plausible"),
    (Config(BINS=6, PIXELS_MAX=256, ROW_MAX=128), "strong"),
])
def test_views_against_reference(cfg, kind):
    bench = Bench(cfg, kind)
    model = bench.model
    rng = np.random.default_rng(cfg.BINS * 7 + len(kind))
    bench.calibrate(tables=(RATE, AIR, BAD, MAP, PILEUP))
    bins = cfg.BINS
    beats, expected = [], []
    for number, modes in enumerate((PILEUP_ON, 3, 0, 1, PILEUP_ON)):
        edge = rng.integers(-0x8000, 0x8000, size=bins).tolist()
        corner = rng.integers(-0x8000, 0x8000, size=bins).tolist()
        assert bench.start(bench.builder(), modes, edge_gains=edge, corner_gains=corner) == (0, 0)
        model.commit_observed()
        row = int(rng.choice([1, 5, 8, 13]))
        ppv = int(rng.integers(20, 120))
        accepted = ppv if number % 2 else int(rng.integers(1, ppv + 1))
        assert not model.apb_write(PPV, ppv) and not model.apb_write(ROW, row)
        counts = random_counts(rng, cfg, accepted)
        if kind == "strong":
            counts = rng.integers(0, 1 << 16, size=(accepted, bins)).tolist()
        send(model, number, counts, bench.cal.flux_ref)
        pileup = bench.cal.pileup if modes & PILEUP_ON else None
        expected += bench.expected(counts, ppv, row, pileup, bool(modes & 1), edge, corner)
        expected.append(None)
        model.stream_idle(0x10000)
        beats += drain(model)
    assert len(beats) == len(expected)
    saturated = 0
    for index, (beat, want) in enumerate(zip(beats, expected)):
        if want is None:
            assert beat.tlast
        else:
            assert not beat.tlast and beat.tdata == want, (index, beat.info)
            saturated += bool(flags_of(beat, cfg) >> FLAG_SATURATED & 1)
    if kind == "strong":
        assert saturated > 10
