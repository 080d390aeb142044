import functools

import numpy as np
import pytest

from pmd_cal import make_calibration
from pmd_model import Config, Memory, Model
from pmd_model import arith
from pmd_model.arith import FLAG_RANGE, FLAG_SATURATED, FLAG_STARVED, SUM_ROW_WIDE
from pmd_model.block import IRQ_ROW_WIDE
from test_arith import window_float
from test_model import (ACTIVE_DEGREE, CTRL, DATA, DESC, PPV, ROW, STATUS, drain, header,
                        load_status, pixel_word, program, reg, trailer_fields)

CFG = Config(PIXELS_MAX=256)
BUILD2, MODES, ACTIVE_MODES, EDGE_GAIN, CORNER_GAIN = 0x00C, 0x058, 0x084, 0x0A0, 0x0C0
IRQ_STATUS, IRQ_ENABLE = 0x018, 0x01C
DESC_LO, DESC_COUNT, LOAD_CTRL = 0x100, 0x108, 0x10C


@functools.lru_cache(maxsize=None)
def calibration(cfg=CFG, bad_pixels=()):
    bad = [p in bad_pixels for p in range(cfg.PIXELS_MAX)]
    return make_calibration(cfg, degree=2, group_count=2, seed=7, bad=bad)


def stage_modes(model, modes, edge_gains=None, corner_gains=None):
    assert not model.apb_write(MODES, modes)
    for b in range(model.cfg.BINS):
        assert not model.apb_write(EDGE_GAIN + 4 * b, (edge_gains or [0] * 8)[b] & 0xFFFF)
        assert not model.apb_write(CORNER_GAIN + 4 * b, (corner_gains or [0] * 8)[b] & 0xFFFF)


def sharing_model(cfg=CFG, modes=1, edge_gains=None, corner_gains=None, ppv=16, row=4,
                  bad_pixels=()):
    cal = calibration(cfg, tuple(bad_pixels))
    memory = Memory()
    model = Model(cfg, memory.read, resp_error=memory.resp_error)
    stage_modes(model, modes, edge_gains, corner_gains)
    program(model, cal, cal.place(memory, DESC, DATA))
    assert load_status(model) == (0, 0)
    model.commit_observed()
    for addr, value in ((PPV, ppv), (ROW, row), (CTRL, 1)):
        assert not model.apb_write(addr, value)
    return model, memory, cal


def run_empty_list(model, modes, edge_gains=None, corner_gains=None):
    stage_modes(model, modes, edge_gains, corner_gains)
    assert not model.apb_write(DESC_LO, DESC + 0x800)
    assert not model.apb_write(DESC_COUNT, 0)
    assert not model.apb_write(LOAD_CTRL, 1)
    assert load_status(model) == (0, 0) and model.pending is not None


def random_counts(rng, cfg, pixels, hot=0.1):
    counts = rng.integers(2000, 9000, size=(pixels, cfg.BINS))
    counts[rng.random(pixels) < hot] *= 3
    counts[rng.random(pixels) < hot / 2] = rng.integers(0, 3, size=cfg.BINS)
    return counts.tolist()


def send(model, number, counts, flux):
    if model.cfg.two_beat_header:
        model.stream_beat(number, 1)
        model.stream_beat(flux, 0)
    else:
        model.stream_beat(header(number, flux), 1)
    for value in counts:
        model.stream_beat(pixel_word(value), 0)


# INDEPENDENT VIEW REFERENCE
def reference_view(cfg, cal, counts, ppv, row, sharing, edge_gains, corner_gains, flux,
                   pileup=None):
    """Expected pixel beats of one view from the rules of the specification.

    The window step is evaluated in float64 (window_float), the bad-pixel step one row at a
    time, and the defaults STARVE_MIN 1, SAT_LEVEL 0xFFFF and X_MAX 0xFFFF apply.  pileup is
    the PILEUP table of a view with pile-up correction on.
    """
    accepted = len(counts)
    norm = arith.flux_norm(flux, cal.flux_ref)
    rate = [arith.rate_correct(c, cal.rate, cal.rate_shift, 1, 0xFFFF, pileup) for c in counts]
    corrected = [r[0] for r in rate] + [[0] * cfg.BINS] * (ppv - accepted)
    usable = [p < accepted and not cal.bad[p] for p in range(ppv)]
    if sharing:
        shared = window_float(corrected, row, usable, edge_gains, corner_gains)
    else:
        shared = corrected

    values, flags = [], []
    for p in range(accepted):
        _, starved, saturated = rate[p]
        starved = [s or t == 0 for s, t in zip(starved, shared[p])]
        values.append([arith.line_integral(cal.air[p][b], shared[p][b], norm, starved[b])
                       for b in range(cfg.BINS)])
        flags.append((any(starved) << FLAG_STARVED) | (any(saturated) << FLAG_SATURATED))
    values += [[0] * cfg.BINS] * (ppv - accepted)
    flags += [0] * (ppv - accepted)

    padded = [p >= accepted for p in range(ppv)]
    for start in range(0, ppv, row):
        end = min(start + row, ppv)
        replaced, replace_flags = arith.replace_row(values[start:end], cal.bad[start:end],
                                                    padded[start:end])
        values[start:end] = replaced
        for p in range(start, end):
            flags[p] |= replace_flags[p - start]

    beats = []
    for p in range(ppv):
        if padded[p]:
            beats.append(arith.pack_pixel(cfg, [0] * cfg.MATERIALS, 1 << arith.FLAG_PADDED))
            continue
        results, overflow = arith.horner(cfg, cal.degree, cal.coefficients[cal.groups[p]],
                                         values[p])
        flag = flags[p] | (overflow << FLAG_RANGE)
        materials = []
        for m, result in enumerate(results):
            value, clipped = arith.output_round(result, cal.out_shift[m])
            materials.append(value)
            flag |= clipped << arith.FLAG_CLIPPED
        beats.append(arith.pack_pixel(cfg, materials, flag))
    return beats


# REGISTERS
def test_sharing_registers():
    model = Model(CFG)
    assert reg(model, BUILD2) == 64 and model.apb_write(BUILD2, 1)
    assert reg(Model(Config(BINS=6, ROW_MAX=128)), BUILD2) == 128
    assert reg(model, MODES) == 0 and reg(model, ACTIVE_MODES) == 0
    assert not model.apb_write(MODES, 0xFFFFFFFF) and reg(model, MODES) == 31  # fields [4:0] only
    assert model.apb_write(ACTIVE_MODES, 1)  # read-only

    for b in range(CFG.BINS):
        assert reg(model, EDGE_GAIN + 4 * b) == 0 and reg(model, CORNER_GAIN + 4 * b) == 0
        assert not model.apb_write(EDGE_GAIN + 4 * b, 0xABCD8000 + b)
        assert reg(model, EDGE_GAIN + 4 * b) == 0x8000 + b
    assert not model.apb_write(CORNER_GAIN, 0x0000FF00, 0b0010)
    assert reg(model, CORNER_GAIN) == 0xFF00

    # b >= BINS is unmapped
    for base in (EDGE_GAIN, CORNER_GAIN):
        assert model.apb_read(base + 4 * CFG.BINS).pslverr
        assert model.apb_write(base + 4 * CFG.BINS, 1)
    wide = Model(Config(BINS=6))
    assert not wide.apb_read(EDGE_GAIN + 20).pslverr and wide.apb_read(EDGE_GAIN + 24).pslverr
    assert Model(Config(BINS=2)).apb_read(CORNER_GAIN + 8).pslverr

    # IRQ bit 8
    assert not model.apb_write(IRQ_ENABLE, 0xFFFFFFFF) and reg(model, IRQ_ENABLE) == 0x1FF


def test_modes_and_gains_are_captured_and_committed():
    edge, corner = [-0x8000, 0x7FFF, 1, -2], [0x100, -0x100, 0, 3]
    model, memory, _ = sharing_model(edge_gains=edge, corner_gains=corner)
    params = model.records[model.epoch].params
    assert params.modes == 1
    assert list(params.edge_gain) == edge and list(params.corner_gain) == corner
    assert reg(model, ACTIVE_MODES) == 1 and reg(model, ACTIVE_DEGREE) == 2

    # staging writes after START are not in the captured set
    stage_modes(model, 0)
    assert not model.apb_write(DESC_LO, DESC + 0x800)
    assert not model.apb_write(DESC_COUNT, 0)
    assert not model.apb_write(LOAD_CTRL, 1)
    stage_modes(model, 1, edge, corner)
    assert reg(model, ACTIVE_MODES) == 1  # pending, not yet committed
    model.commit_observed()
    params = model.records[model.epoch].params
    assert reg(model, ACTIVE_MODES) == 0 and params.modes == 0
    assert params.edge_gain == params.corner_gain == (0,) * CFG.BINS

    model.reset()
    assert reg(model, ACTIVE_MODES) == 0 and reg(model, MODES) == 0
    assert reg(model, EDGE_GAIN) == 0


# ROW_WIDE
@pytest.mark.parametrize("row,row_max,modes,wide", [
    (65, 64, 1, True), (64, 64, 1, False), (65, 64, 0, False), (65, 128, 1, False),
    (129, 128, 1, True),
])
def test_row_wide(row, row_max, modes, wide):
    cfg = Config(PIXELS_MAX=256, ROW_MAX=row_max)
    model, _, cal = sharing_model(cfg, modes=modes, edge_gains=[0x2000] * 4,
                                  corner_gains=[0x1000] * 4, ppv=200, row=row)
    model.clock(0)
    assert not model.apb_write(IRQ_STATUS, 0x1FF)
    model.clock(2)
    counts = random_counts(np.random.default_rng(row), cfg, 200)
    send(model, 1, counts, cal.flux_ref)
    assert bool(model.irq_status >> IRQ_ROW_WIDE & 1) == wide
    model.stream_beat(header(2, cal.flux_ref), 1)
    beats = drain(model)
    summary = trailer_fields(beats[200])[2]
    assert bool(summary >> SUM_ROW_WIDE & 1) == wide
    sharing = bool(modes) and not wide
    expected = reference_view(cfg, cal, counts, 200, row, sharing, [0x2000] * 4, [0x1000] * 4,
                              cal.flux_ref)
    assert [b.tdata for b in beats[:200]] == expected

    # the event is cleared by W1C like the others
    model.clock(10)
    assert not model.apb_write(IRQ_STATUS, 1 << IRQ_ROW_WIDE)
    assert not model.irq_status >> IRQ_ROW_WIDE & 1


# VIEWS AGAINST THE REFERENCE
BINS2 = Config(BINS=2, PIXELS_MAX=256)
BINS6 = Config(BINS=6, PIXELS_MAX=256, ROW_MAX=128)


@pytest.mark.parametrize("cfg,seed", [(CFG, s) for s in range(6)] + [(BINS2, 0), (BINS2, 1),
                                                                     (BINS6, 0), (BINS6, 1)])
def test_views_against_reference(cfg, seed):
    rng = np.random.default_rng(100 + seed)
    bad_pixels = tuple(sorted(set(rng.integers(0, cfg.PIXELS_MAX, size=12).tolist())))
    for modes in (0, 1):
        edge = rng.integers(-0x8000, 0x8000, size=cfg.BINS).tolist()
        corner = rng.integers(-0x8000, 0x8000, size=cfg.BINS).tolist()
        model, _, cal = sharing_model(cfg, modes=modes, edge_gains=edge, corner_gains=corner,
                                      bad_pixels=bad_pixels)
        expected = []
        for number in range(4):
            row = int(rng.choice([1, 3, 8, 13, cfg.ROW_MAX]))
            ppv = int(rng.integers(1, 150))
            accepted = ppv if number % 2 else int(rng.integers(0, ppv + 1))
            assert not model.apb_write(PPV, ppv) and not model.apb_write(ROW, row)
            counts = random_counts(rng, cfg, accepted)
            send(model, number, counts, cal.flux_ref)
            expected += reference_view(cfg, cal, counts, ppv, row, bool(modes), edge, corner,
                                       cal.flux_ref)
            expected.append(None)  # trailer
        model.stream_idle(0x10000)
        beats = drain(model)
        assert len(beats) == len(expected)
        for index, (beat, want) in enumerate(zip(beats, expected)):
            if want is None:
                assert beat.tlast
            else:
                assert not beat.tlast and beat.tdata == want, (modes, index, beat.info)


def test_mode_off_and_zero_gains_match():
    rng = np.random.default_rng(21)
    bad_pixels = (0, 5, 6, 17, 40, 41, 42, 99)
    outputs = []
    for modes in (0, 1):
        model, _, cal = sharing_model(modes=modes, ppv=120, row=10, bad_pixels=bad_pixels)
        counts = random_counts(np.random.default_rng(22), CFG, 111)
        send(model, 1, counts, cal.flux_ref)
        model.stream_idle(0x10000)
        outputs.append([(b.tdata, b.tlast) for b in drain(model)])
    assert outputs[0] == outputs[1]
    del rng


def test_starved_by_the_window():
    # a bright pixel among dark ones: its t is 0 with KE = KC = 1 - 2^-15
    model, _, cal = sharing_model(edge_gains=[0x7FFF] * 4, corner_gains=[0x7FFF] * 4, ppv=9,
                                  row=3)
    counts = [[0] * 4] * 4 + [[5000] * 4] + [[0] * 4] * 4
    send(model, 1, counts, cal.flux_ref)
    beats = drain(model)
    centre = beats[4].info
    assert centre["flags"] & 1 << FLAG_STARVED and centre["x"] == [0xFFFF] * 4
    # the dark pixels gain counts from the window but stay starved by the rate stage
    for p in (0, 1, 2, 3, 5, 6, 7, 8):
        assert beats[p].info["x"] == [0xFFFF] * 4 and beats[p].info["flags"] & 1
    expected = reference_view(CFG, cal, counts, 9, 3, True, [0x7FFF] * 4, [0x7FFF] * 4,
                              cal.flux_ref)
    assert [b.tdata for b in beats[:9]] == expected


# RELEASE ORDER
@pytest.mark.parametrize("row,ppv", [(5, 17), (4, 16), (1, 6), (8, 5), (64, 64), (3, 1)])
def test_release_at_the_last_neighbour(row, ppv):
    model, _, cal = sharing_model(ppv=ppv, row=row, edge_gains=[0x1000] * 4)
    model.stream_beat(header(1, cal.flux_ref), 1)
    rng = np.random.default_rng(row)
    for arrived, counts in enumerate(random_counts(rng, CFG, ppv, hot=0)):
        model.stream_beat(pixel_word(counts), 0)
        if ppv > row:
            # min(p + ROW_PIXELS (+ 1 inside a row), PPV - 1) has arrived
            released = sum(1 for p in range(ppv)
                           if min(p + row + (p % row < row - 1), ppv - 1) <= arrived)
        else:
            released = arrived + (arrived == ppv - 1)  # p waits for p + 1 only
        assert len(model.expected) == released, arrived
        read = model.apb_read(STATUS)
        assert read.mask & 8 and read.data & 8  # IN_FLIGHT, held pixels included
    assert [b.info["index"] for b in model.expected] == list(range(ppv))


def test_short_view_releases_at_its_last_pad():
    model, _, cal = sharing_model(ppv=20, row=4)
    send(model, 1, random_counts(np.random.default_rng(2), CFG, 7, hot=0), cal.flux_ref)
    assert len(model.expected) == 2  # pixels 0 and 1 have their last neighbours
    model.stream_beat(header(2, cal.flux_ref), 1)
    kinds = [b.info["kind"] for b in model.expected]
    assert kinds == ["pixel"] * 7 + ["pad"] * 13 + ["trailer"]
    assert trailer_fields(model.expected[-1])[2] & 1  # TRUNCATED


def test_mode_change_between_views():
    rng = np.random.default_rng(31)
    edge, corner = [0x3000] * 4, [-0x1000] * 4
    model, _, cal = sharing_model(ppv=12, row=4, edge_gains=edge, corner_gains=corner)
    first = random_counts(rng, CFG, 12)
    send(model, 1, first[:11], cal.flux_ref)

    # the list ends while view 1 is active, so the commit waits for its last pixel
    run_empty_list(model, 0)
    model.stream_beat(pixel_word(first[11]), 0)
    assert len(model.expected) == 12 and reg(model, ACTIVE_MODES) == 1
    model.commit_observed()
    second = random_counts(rng, CFG, 12)
    send(model, 2, second, cal.flux_ref)
    assert reg(model, ACTIVE_MODES) == 0
    beats = drain(model)  # the next list waits for view 1 to drain

    # and back on for view 3, with other gains
    run_empty_list(model, 1, corner, edge)
    model.commit_observed()
    third = random_counts(rng, CFG, 12)
    send(model, 3, third, cal.flux_ref)
    model.stream_idle(0x10000)
    beats += drain(model)
    expected = (reference_view(CFG, cal, first, 12, 4, True, edge, corner, cal.flux_ref)
                + reference_view(CFG, cal, second, 12, 4, False, edge, corner, cal.flux_ref)
                + reference_view(CFG, cal, third, 12, 4, True, corner, edge, cal.flux_ref))
    pixels = [b for b in beats if not b.tlast]
    assert [b.tdata for b in pixels] == expected
    assert [b.info["view"] for b in beats if b.tlast] == [1, 2, 3]
    assert [trailer_fields(b)[2] >> 4 & 1 for b in beats if b.tlast] == [1, 1, 1]  # NEW_CALIBRATION


def test_reset_discards_held_pixels():
    model, _, cal = sharing_model(ppv=16, row=4)
    send(model, 1, random_counts(np.random.default_rng(5), CFG, 3), cal.flux_ref)
    assert not model.expected and model.in_flight
    model.reset()
    assert not model.in_flight and not model.expected


def test_next_list_waits_for_a_sharing_view():
    model, _, cal = sharing_model(ppv=16, row=4)
    send(model, 1, random_counts(np.random.default_rng(4), CFG, 16), cal.flux_ref)
    run_empty_list(model, 1)
    model.commit_observed()  # view 1 has all its pixels: the commit applies at once
    lists = len(model.lists)
    assert not model.apb_write(LOAD_CTRL, 1)  # held while view 1 is in flight
    assert model.request and len(model.lists) == lists
    drain(model)
    assert not model.request and len(model.lists) == lists + 1


def test_row_wide_at_bins2_two_beat_header():
    cfg = Config(BINS=2, PIXELS_MAX=256, ROW_MAX=4)
    model, _, cal = sharing_model(cfg, ppv=8, row=5, edge_gains=[0x1000, 0x1000])
    model.clock(0)
    model.stream_beat(1, 1)  # TUSER beat samples ROW_PIXELS and raises the event
    assert model.irq_status >> IRQ_ROW_WIDE & 1
    model.stream_beat(cal.flux_ref, 0)
    for counts in random_counts(np.random.default_rng(3), cfg, 8):
        model.stream_beat(pixel_word(counts), 0)
    model.stream_beat(2, 1)
    beats = drain(model)
    assert len(beats) == 9 and trailer_fields(beats[8])[2] >> SUM_ROW_WIDE & 1
