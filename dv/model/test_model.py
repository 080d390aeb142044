import functools
import zlib

import numpy as np
import pytest

from pmd_cal import AIR, BAD, COEF, MAP, RATE, ListBuilder, make_calibration, material_reference
from pmd_model import Config, Memory, Model, ModelError
from pmd_model.arith import FLAG_PADDED, FLAG_RANGE, FLAG_REPLACED, FLAG_UNREPLACEABLE, sign_extend
from pmd_model.block import (IRQ_COMMIT_DONE, IRQ_FLUX_FAULT, IRQ_LOAD_DONE, IRQ_LOAD_ERROR,
                             IRQ_ORPHAN, IRQ_OVERLONG, IRQ_SEQ_GAP, IRQ_TRUNCATED)
from pmd_model.loader import (ERR_ALIGN, ERR_AXI, ERR_CRC, ERR_GROUP, ERR_INCOMPLETE, ERR_INVALID,
                              ERR_LENGTH, ERR_LIVE, ERR_LOST, ERR_MAP_ENTRY, ERR_TYPE)

CFG = Config(PIXELS_MAX=256)
DESC = 0x1000
DATA = 0x10000

CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE = 0x010, 0x014, 0x018, 0x01C
PPV, ROW, TIMEOUT = 0x020, 0x024, 0x028
DEGREE, FLUX_REF, RATE_SHIFT, X_MAX, OUT_SHIFT = 0x040, 0x044, 0x050, 0x054, 0x060
ACTIVE_DEGREE, DESC_LO, DESC_COUNT, LOAD_CTRL, LOAD_STATUS = 0x080, 0x100, 0x108, 0x10C, 0x110
VIEW_COUNT, ORPHAN_COUNT, CUT_COUNT, GAP_COUNT, TRUNC_COUNT, PIXEL_COUNT = range(0x200, 0x218, 4)
STAT_VIEW, STAT_SUMMARY, STAT_FLAG, STAT_MIN, STAT_MAX = 0x300, 0x304, 0x310, 0x340, 0x360


@functools.lru_cache(maxsize=None)
def calibration(cfg=CFG, degree=2, groups=2, seed=3):
    return make_calibration(cfg, degree=degree, group_count=groups, seed=seed)


def reg(model, addr):
    read = model.apb_read(addr)
    assert not read.pslverr
    return read.data


def load_status(model):
    value = reg(model, LOAD_STATUS)
    return (value >> 8) & 0xF, (value >> 16) & 0xFF


def program(model, cal, builder, quiesce=False):
    params = cal.params()
    assert not model.apb_write(DEGREE, params["degree"])
    assert not model.apb_write(FLUX_REF, params["flux_ref"])
    assert not model.apb_write(RATE_SHIFT, params["rate_shift"])
    for m, shift in enumerate(params["out_shift"]):
        assert not model.apb_write(OUT_SHIFT + 4 * m, shift)
    assert not model.apb_write(DESC_LO, builder.desc_base)
    assert not model.apb_write(DESC_COUNT, builder.count)
    assert not model.apb_write(LOAD_CTRL, 3 if quiesce else 1)


def calibrated_model(cfg=CFG, degree=2, groups=2, ppv=16, row=8, **kw):
    cal = calibration(cfg, degree, groups)
    memory = Memory()
    model = Model(cfg, memory.read, resp_error=memory.resp_error, **kw)
    builder = cal.place(memory, DESC, DATA)
    program(model, cal, builder)
    assert load_status(model) == (0, 0)
    assert model.irq_status & (1 << IRQ_LOAD_DONE)
    model.commit_observed()
    assert reg(model, STATUS) & 1 and reg(model, ACTIVE_DEGREE) == degree
    model.apb_write(PPV, ppv)
    model.apb_write(ROW, row)
    model.apb_write(CTRL, 1)
    return model, memory, cal


def header(number, flux=100000):
    return (flux << 32) | number


def pixel_word(counts):
    return sum(int(c) << (16 * b) for b, c in enumerate(counts))


def send_view(model, cal, number, pixels, rng, thickness=(5.0, 0.3, 0.5), flux=None):
    flux = cal.flux_ref if flux is None else flux
    model.stream_beat(header(number, flux), 1)
    for p in range(pixels):
        counts = cal.pixel_counts(rng, p, np.array([thickness]) * (1 + 0.05 * p), flux)[0]
        model.stream_beat(pixel_word(counts), 0)


def drain(model):
    beats = list(model.expected)
    for beat in beats:
        model.check_output(beat.tdata, beat.tlast)
    assert model.drained()
    return beats


def flags_of(beat, cfg=CFG):
    return (beat.tdata >> (16 * cfg.MATERIALS)) & 0xFF


def trailer_fields(beat):
    return beat.tdata & 0xFFFFFFFF, (beat.tdata >> 32) & 0xFFFF, (beat.tdata >> 48) & 0xFF


# END TO END
def test_view_against_float_reference():
    model, _, cal = calibrated_model()
    rng = np.random.default_rng(5)
    send_view(model, cal, 10, 16, rng)
    send_view(model, cal, 11, 16, rng)
    beats = drain(model)
    assert len(beats) == 33  # the second view stays open, its trailer waits
    pixels, trailer = beats[:16], beats[16]
    assert not any(b.tlast for b in beats[17:])
    assert trailer.tlast and trailer_fields(trailer)[:2] == (10, 16)
    assert trailer_fields(trailer)[2] >> 4 & 1  # NEW_CALIBRATION
    worst = 0.0
    for beat in pixels:
        info = beat.info
        if info["flags"] & ((1 << FLAG_RANGE) | (1 << 6)):
            continue
        reference = material_reference(CFG, info["degree"], cal.coefficients[info["group"]],
                                       info["x"], info["out_shift"])
        for m in range(CFG.MATERIALS):
            assert sign_extend(beat.tdata >> (16 * m), 16) == info["materials"][m]
            worst = max(worst, abs(info["materials"][m] - reference[m]))
    assert worst < 2.0
    # the fitted polynomial recovers the water line integral to a few percent
    water = [b.info["materials"][0] for b in pixels if not b.info["flags"]]
    assert water and abs(water[0] - 5000) < 500
    assert reg(model, PIXEL_COUNT) == 32 and reg(model, VIEW_COUNT) == 2
    assert reg(model, STAT_VIEW) == 10


def test_bad_pixels_in_a_row():
    cfg = CFG
    bad = [False] * cfg.PIXELS_MAX
    for p in (0, 3, 4, 7, 9):  # row start, adjacent pair, row end, lone
        bad[p] = True
    cal = make_calibration(cfg, degree=1, group_count=1, seed=4, bad=bad)
    memory = Memory()
    model = Model(cfg, memory.read, resp_error=memory.resp_error)
    program(model, cal, cal.place(memory, DESC, DATA))
    model.commit_observed()
    model.apb_write(PPV, 12)
    model.apb_write(ROW, 8)
    model.apb_write(CTRL, 1)
    rng = np.random.default_rng(1)
    send_view(model, cal, 1, 10, rng)
    model.stream_idle(0x10000)  # timeout close pads 10 and 11
    beats = drain(model)
    x = [b.info.get("x") for b in beats[:12]]
    flags = [flags_of(b) for b in beats[:12]]
    assert flags[0] & (1 << FLAG_REPLACED) and x[0] == x[1]
    assert x[3] == x[2]  # left alone, its right is bad
    assert x[4] == [(a + b + 1) >> 1 for a, b in zip(x[2], x[5])]
    assert x[7] == x[6]  # row end takes the left only
    assert flags[9] & (1 << FLAG_REPLACED) and x[9] == x[8]  # its right is a pad
    assert flags[10] == flags[11] == 1 << FLAG_PADDED
    _, received, summary = trailer_fields(beats[12])
    assert received == 10 and summary & 1


def test_lone_bad_pixel_without_candidates():
    bad = [False] * CFG.PIXELS_MAX
    bad[8] = True
    cal = make_calibration(CFG, degree=1, group_count=1, seed=4, bad=bad)
    memory = Memory()
    model = Model(CFG, memory.read, resp_error=memory.resp_error)
    program(model, cal, cal.place(memory, DESC, DATA))
    model.commit_observed()
    for addr, value in ((PPV, 9), (ROW, 8), (CTRL, 1)):
        model.apb_write(addr, value)
    send_view(model, cal, 1, 9, np.random.default_rng(2))
    beats = list(model.expected)
    assert len(beats) == 9  # the last pixel never waits for the next view
    assert flags_of(beats[8]) & (1 << FLAG_UNREPLACEABLE)


# VIEW RULES
def test_short_view_padded_at_header():
    model, _, cal = calibrated_model(ppv=8)
    rng = np.random.default_rng(3)
    send_view(model, cal, 1, 5, rng)
    model.stream_beat(header(2), 1)
    beats = drain(model)
    assert [flags_of(b) for b in beats[5:8]] == [0x20] * 3
    assert all(b.tdata == 0x20 << 48 for b in beats[5:8])
    _, received, summary = trailer_fields(beats[8])
    assert received == 5 and summary & 1 and model.irq_status & (1 << IRQ_TRUNCATED)
    assert reg(model, TRUNC_COUNT) == 1
    assert reg(model, STAT_FLAG + 4 * FLAG_PADDED) == 3


def test_overlong_view_cut():
    model, _, cal = calibrated_model(ppv=4)
    send_view(model, cal, 1, 6, np.random.default_rng(3))
    model.stream_beat(header(2), 1)
    beats = drain(model)
    assert len(beats) == 5
    _, received, summary = trailer_fields(beats[4])
    assert received == 6 and summary >> 1 & 1
    assert reg(model, CUT_COUNT) == 2 and model.irq_status & (1 << IRQ_OVERLONG)


def test_timeout_counts_only_tvalid_low():
    model, _, cal = calibrated_model(ppv=4)
    model.apb_write(TIMEOUT, 100)
    send_view(model, cal, 1, 2, np.random.default_rng(3))
    model.stream_idle(99)
    model.stream_stall()  # TVALID high restarts the count
    model.stream_idle(99)
    assert model.view_active and len(model.expected) == 2
    model.stream_idle(1)
    assert not model.view_active
    assert model.expected[-1].tlast and len(model.expected) == 5
    model.stream_beat(pixel_word([100] * 4), 0)
    assert reg(model, ORPHAN_COUNT) == 1 and model.irq_status & (1 << IRQ_ORPHAN)
    assert len(model.expected) == 5


def test_sequence_gap_and_flux_fault():
    model, _, cal = calibrated_model(ppv=2)
    rng = np.random.default_rng(3)
    send_view(model, cal, 7, 2, rng)  # first header after reset: no gap
    send_view(model, cal, 9, 2, rng)
    model.stream_beat(header(10, flux=0), 1)
    beats = drain(model)
    assert trailer_fields(beats[2])[2] >> 2 & 1 == 0
    assert trailer_fields(beats[5])[2] >> 2 & 1
    assert reg(model, GAP_COUNT) == 1 and model.irq_status & (1 << IRQ_SEQ_GAP)
    assert model.irq_status & (1 << IRQ_FLUX_FAULT)
    assert model.view.summary >> 3 & 1 and model.view.flux == 1


def test_two_beat_header():
    cfg = Config(BINS=2, PIXELS_MAX=256)
    model, _, cal = calibrated_model(cfg, ppv=3, row=3)
    rng = np.random.default_rng(3)
    model.stream_beat(5, 1)
    assert model.view_active
    model.stream_beat(cal.flux_ref, 0)  # flux beat
    model.stream_beat(pixel_word([2000, 3000]), 0)
    model.stream_beat(6, 1)  # view 5 padded at this header
    model.stream_beat(7, 1)  # header 6 ended: padded in full
    beats = drain(model)
    assert [b.tlast for b in beats] == [False] * 3 + [True] + [False] * 3 + [True]
    assert all(flags_of(b, cfg) == 0x20 for b in beats[4:7])
    number, received, summary = trailer_fields(beats[7])
    assert (number, received) == (6, 0) and summary & 0b1001 == 0b1001
    model.stream_idle(0x10000)  # header 7 ends by timeout before its flux beat
    beats = drain(model)
    assert len(beats) == 4 and trailer_fields(beats[3])[2] & 0b1001 == 0b1001
    assert reg(model, VIEW_COUNT) == 3 and reg(model, TRUNC_COUNT) == 3
    del rng


# REGISTERS
def test_register_access_rules():
    model = Model(CFG)
    assert reg(model, 0x000) == 0x504D4401
    assert reg(model, 0x004) == 0x08030304 and reg(model, 0x008) == 0x00400100
    assert reg(model, PPV) == 256 and reg(model, ROW) == 64 and reg(model, TIMEOUT) == 0x10000
    assert reg(model, 0x00C) == 64 and model.apb_write(0x00C, 0)  # BUILD2, read-only
    assert model.apb_read(0x03C).pslverr and model.apb_write(0x03C, 0)
    assert model.apb_write(0x000, 1)  # read-only
    assert model.apb_read(OUT_SHIFT + 4 * 3).pslverr  # m >= MATERIALS
    assert model.apb_write(PPV, 0) and model.apb_write(PPV, 257) and reg(model, PPV) == 256
    assert not model.apb_write(PPV, 0xABCD0010) and reg(model, PPV) == 0x10  # outside the field
    assert model.apb_write(DEGREE, 4) and not model.apb_write(DEGREE, 3)
    assert model.apb_write(RATE_SHIFT, 17) and model.apb_write(FLUX_REF, 0)
    assert not model.apb_write(FLUX_REF, 0x0000AB00, 0b0010)  # merged 0x0000AB01
    assert reg(model, FLUX_REF) == 0xAB01
    assert model.apb_write(TIMEOUT, 0x1000000) and not model.apb_write(TIMEOUT, 0x1000001)
    assert reg(model, TIMEOUT) == 1


def test_irq_w1c_and_level():
    model, _, _ = calibrated_model()
    assert model.irq_status == (1 << IRQ_LOAD_DONE) | (1 << IRQ_COMMIT_DONE)
    assert not model.irq
    model.apb_write(IRQ_ENABLE, 1 << IRQ_COMMIT_DONE)
    assert model.irq
    model.apb_write(IRQ_STATUS, 0xFF, 0b0000)  # no bytes selected
    assert model.irq
    model.apb_write(IRQ_STATUS, 1 << IRQ_COMMIT_DONE)
    assert not model.irq and reg(model, IRQ_STATUS) == 1 << IRQ_LOAD_DONE


def test_irq_event_at_the_w1c_edge_stays_set():
    model, _, _ = calibrated_model()
    orphan = 1 << IRQ_ORPHAN

    # event and W1C at one edge: the bit stays set
    model.clock(10)
    model.stream_beat(pixel_word([500] * 4), 0)
    model.apb_write(IRQ_STATUS, orphan)
    assert model.irq_status & orphan

    # W1C at a later edge clears it
    model.clock(12)
    model.apb_write(IRQ_STATUS, orphan)
    assert not model.irq_status & orphan

    # an event one edge before the W1C sets its bit at the W1C edge, and the bit stays set
    model.clock(13)
    model.stream_beat(pixel_word([500] * 4), 0)
    model.clock(14)
    model.apb_write(IRQ_STATUS, orphan)
    assert model.irq_status & orphan

    # an event two edges before the W1C is cleared by it
    model.clock(16)
    model.apb_write(IRQ_STATUS, orphan)
    model.clock(17)
    model.stream_beat(pixel_word([500] * 4), 0)
    model.clock(19)
    model.apb_write(IRQ_STATUS, orphan)
    assert not model.irq_status & orphan and reg(model, ORPHAN_COUNT) == 3


def test_statistics_of_a_padded_view():
    model, _, _ = calibrated_model(ppv=4)
    model.stream_beat(header(1), 1)
    model.stream_beat(header(2), 1)
    drain(model)
    assert reg(model, STAT_MIN) == 0x7FFF and reg(model, STAT_MAX) == 0xFFFF8000
    assert reg(model, STAT_SUMMARY) == 0x11  # TRUNCATED, NEW_CALIBRATION, received 0
    assert reg(model, STAT_FLAG + 4 * FLAG_PADDED) == 4 and reg(model, PIXEL_COUNT) == 4


def test_output_mismatch_detected():
    model, _, cal = calibrated_model(ppv=2, strict=False)
    send_view(model, cal, 1, 2, np.random.default_rng(3))
    first = model.expected[0]
    model.check_output(first.tdata ^ 1, False)
    assert model.errors and "mismatch" in model.errors[0]


# LOADER
def fresh(cfg=CFG):
    memory = Memory()
    return Model(cfg, memory.read, resp_error=memory.resp_error), memory


def run(model, cal, builder, quiesce=False):
    program(model, cal, builder, quiesce)
    return load_status(model)


def full_builder(memory, cal, tables=(RATE, AIR, BAD, MAP)):
    return cal.place(memory, DESC, DATA, tables)


@pytest.mark.parametrize("case,expected", [
    ("type", (ERR_TYPE, 1)), ("reserved", (ERR_TYPE, 1)), ("align", (ERR_ALIGN, 1)),
    ("group0", (ERR_GROUP, 4)), ("group_range", (ERR_GROUP, 4)), ("length", (ERR_LENGTH, 2)),
    ("crc", (ERR_CRC, 0)), ("map_entry", (ERR_MAP_ENTRY, 3)), ("axi_data", (ERR_AXI, 1)),
    ("axi_desc", (ERR_AXI, 2)), ("base", (ERR_ALIGN, 0)), ("incomplete", (ERR_INCOMPLETE, 5)),
    ("invalid", (ERR_INVALID, 5)),
])
def test_loader_errors(case, expected):
    cal = calibration()
    model, memory = fresh()
    images = cal.images()
    builder = ListBuilder(memory, DESC, DATA)
    used = sorted(set(cal.groups))
    for kind in (RATE, AIR, BAD, MAP):
        image = images[kind]
        if case == "crc" and kind == RATE:
            builder.add(kind, image, crc=zlib.crc32(image) ^ 1)
        elif case == "length" and kind == BAD:
            builder.add(kind, image + bytes(8))
        elif case == "map_entry" and kind == MAP:
            builder.add(kind, image[:100] + bytes([CFG.GROUPS]) + image[101:])
        elif case == "align" and kind == AIR:
            builder.add(kind, image, source=DATA + 0x80004)
        elif case == "incomplete" and kind == BAD:
            continue
        else:
            builder.add(kind, image)
    if case in ("type", "reserved"):
        raw = bytearray(builder.entries[1])
        raw[0] = 6 if case == "type" else raw[0] | 0x08
        memory.write(DESC + 32, bytes(raw))
    if case == "group0":
        builder.add(COEF, b"", used[0], 0)
    elif case == "group_range":
        builder.add(COEF, cal.coef_image(used[0], 1), CFG.GROUPS - 1, 2)
    elif case == "invalid":
        builder.add(COEF, cal.coef_image(used[0], 1), used[0], 1)  # the second group is missing
    else:
        for g in used:
            builder.add(COEF, cal.coef_image(g, 1), g, 1)
    if case == "axi_data":
        memory.error_beats.add(DATA + 0x1000 + 0x40)  # inside the AIR image
    if case == "axi_desc":
        memory.error_beats.add(DESC + 2 * 32 + 24)
    if case == "base":
        builder.desc_base = DESC + 8
    assert run(model, cal, builder) == expected
    assert model.irq_status == 1 << IRQ_LOAD_ERROR
    assert model.pending is None
    with pytest.raises(ModelError):
        model.commit_observed()


def test_empty_list_before_and_after_calibration():
    cal = calibration()
    model, memory = fresh()
    empty = ListBuilder(memory, DESC + 0x808, DATA)  # unaligned base is not checked when empty
    assert run(model, cal, empty) == (ERR_INCOMPLETE, 0)
    assert run(model, cal, full_builder(memory, cal)) == (0, 0)
    model.commit_observed()
    model.apb_write(X_MAX, 0x1234)
    assert run(model, cal, empty) == (0, 0)
    model.commit_observed()
    assert model.records[model.epoch].params.x_max == 0x1234
    assert model.records[model.epoch].select == model.records[model.epoch ^ 1].select


def test_live_group_and_quiesced_reload():
    model, memory, cal = calibrated_model()
    used = sorted(set(cal.groups))
    builder = ListBuilder(memory, DESC + 0x400, DATA + 0x100000)
    builder.add(COEF, cal.coef_image(used[1], 1), used[1], 1)
    assert run(model, cal, builder) == (ERR_LIVE, 0)
    # the quiesced list reloads the live group and commits at once when no view is active
    epoch = model.epoch
    assert run(model, cal, builder, quiesce=True) == (0, 0)
    assert model.quiesce is not None and reg(model, STATUS) & 0x10
    model.commit_observed()
    assert model.epoch != epoch and model.quiesce is None and model.calibrated


def test_quiesced_commit_waits_for_pixels_in_flight():
    model, memory, cal = calibrated_model(ppv=4)
    send_view(model, cal, 1, 4, np.random.default_rng(8))
    used = sorted(set(cal.groups))
    builder = ListBuilder(memory, DESC + 0x400, DATA + 0x100000)
    builder.add(COEF, cal.coef_image(used[0], 1), used[0], 1)
    assert run(model, cal, builder, quiesce=True) == (0, 0)
    assert not model.view_active and model.in_flight
    with pytest.raises(ModelError):
        model.commit_observed()


def test_quiesced_list_lost():
    model, memory, cal = calibrated_model()
    used = sorted(set(cal.groups))
    builder = ListBuilder(memory, DESC + 0x400, DATA + 0x100000)
    source = builder.add(COEF, cal.coef_image(used[0], 1), used[0], 1)
    assert run(model, cal, builder, quiesce=True) == (0, 0)
    memory.write(source, b"\x01")  # memory changes between the passes
    model.load_end_observed()
    assert load_status(model) == (ERR_LOST, 0)
    assert not model.calibrated and model.irq_status & (1 << IRQ_LOAD_ERROR)
    with pytest.raises(ModelError):
        model.stream_beat(header(1), 1)


def test_degree_change_needs_reloaded_groups():
    model, memory, cal = calibrated_model(degree=2)
    model.apb_write(DEGREE, 1)
    empty = ListBuilder(memory, DESC + 0x400, DATA)
    assert not model.apb_write(DESC_LO, empty.desc_base)
    assert not model.apb_write(DESC_COUNT, 0)
    assert not model.apb_write(LOAD_CTRL, 1)
    assert load_status(model) == (ERR_INVALID, 0)


# COMMIT PROTOCOL
def test_commit_waits_for_header_while_view_active():
    model, memory, cal = calibrated_model(ppv=4)
    rng = np.random.default_rng(9)
    send_view(model, cal, 1, 2, rng)
    model.apb_write(X_MAX, 0)  # every pixel of the new epoch gets RANGE
    builder = ListBuilder(memory, DESC + 0x400, DATA)
    assert run(model, cal, builder) == (0, 0)
    epoch = model.epoch
    model.commit_observed()  # the view is active: it applies at the next header
    assert model.epoch == epoch
    with pytest.raises(ModelError):
        model.stream_beat(pixel_word([500] * 4), 0)


def test_commit_at_header_and_new_calibration():
    model, memory, cal = calibrated_model(ppv=2)
    rng = np.random.default_rng(9)
    send_view(model, cal, 1, 1, rng)
    model.apb_write(X_MAX, 0)
    builder = ListBuilder(memory, DESC + 0x400, DATA)
    assert run(model, cal, builder) == (0, 0)
    model.apb_write(LOAD_CTRL, 1)  # held behind the pending commit
    assert model.request
    model.commit_observed()
    send_view(model, cal, 2, 2, rng)  # the header applies the commit
    assert model.request and model.pending is None  # view 1 has not drained yet
    send_view(model, cal, 3, 0, rng)
    beats = drain(model)
    assert not model.request and model.pending is not None  # captured after the drain
    assert trailer_fields(beats[2])[2] & 0x01  # view 1: padded, old set
    assert all(flags_of(b) & (1 << FLAG_RANGE) for b in beats[3:5])
    assert trailer_fields(beats[5])[2] >> 4 & 1  # view 2 carries NEW_CALIBRATION


def test_commit_after_last_pixel_and_after_timeout():
    model, memory, cal = calibrated_model(ppv=2)
    rng = np.random.default_rng(9)
    send_view(model, cal, 1, 2, rng)  # all pixels in: open but not active
    builder = ListBuilder(memory, DESC + 0x400, DATA)
    assert run(model, cal, builder) == (0, 0)
    epoch = model.epoch
    model.commit_observed()
    assert model.epoch != epoch
    # a short view closed by the timeout lets a deferred commit apply
    drain(model)
    send_view(model, cal, 2, 1, rng)
    assert run(model, cal, builder) == (0, 0)
    model.commit_observed()
    assert model.commit_deferred
    model.stream_idle(0x10000)
    assert not model.commit_deferred and model.epoch == epoch


def test_held_start_waits_for_drain():
    model, memory, cal = calibrated_model(ppv=4)
    send_view(model, cal, 1, 4, np.random.default_rng(4))  # output stalled: all four in flight
    lists = len(model.lists)
    builder = ListBuilder(memory, DESC + 0x400, DATA)
    assert run(model, cal, builder) == (0, 0)  # list A, commit pending
    model.apb_write(LOAD_CTRL, 1)  # list B, held behind the commit
    model.commit_observed()
    assert model.request and model.pending is None  # B held until view 1 drains

    # C merges into B, which is captured once the last pixel of view 1 has left
    model.apb_write(LOAD_CTRL, 1)
    beats = list(model.expected)
    for beat in beats[:-1]:
        model.check_output(beat.tdata, beat.tlast)
    assert model.request and len(model.lists) == lists + 1
    model.check_output(beats[-1].tdata, beats[-1].tlast)
    assert not model.request and len(model.lists) == lists + 2
    model.commit_observed()
    with pytest.raises(ModelError):
        model.commit_observed()


def test_start_after_commit_held_until_drain():
    model, memory, cal = calibrated_model(ppv=2)
    send_view(model, cal, 1, 2, np.random.default_rng(6))
    builder = ListBuilder(memory, DESC + 0x400, DATA)
    assert run(model, cal, builder) == (0, 0)
    model.commit_observed()
    lists = len(model.lists)
    model.apb_write(LOAD_CTRL, 1)  # old epoch still in flight
    assert model.request and len(model.lists) == lists
    drain(model)
    assert not model.request and len(model.lists) == lists + 1 and model.pending is not None


def test_input_blocked_before_calibration():
    model, _ = fresh()
    model.apb_write(CTRL, 1)
    with pytest.raises(ModelError):
        model.stream_beat(header(1), 1)


def test_reset_clears_state_but_not_memory():
    model, memory, cal = calibrated_model()
    send_view(model, cal, 1, 3, np.random.default_rng(1))
    model.reset()
    assert not model.expected and not model.calibrated and reg(model, VIEW_COUNT) == 0
    assert not any(model.tables.valid)
    model.apb_write(CTRL, 1)
    program(model, cal, ListBuilder(memory, DESC, DATA))  # empty list after reset
    assert load_status(model) == (ERR_INCOMPLETE, 0)


def test_truncation_unsettled_while_the_block_pads():
    model, _, cal = calibrated_model(ppv=8)
    rng = np.random.default_rng(5)
    send_view(model, cal, 1, 5, rng)

    # a presented header closes the short view here, but the block raises TRUNCATED after its pads
    model.stream_stall(1)
    assert model.apb_read(IRQ_STATUS).mask & (1 << IRQ_TRUNCATED) == 0
    assert model.apb_read(TRUNC_COUNT).mask == 0

    # once the next header is taken, the close has happened in the block too
    model.stream_beat(header(2), 1)
    assert model.apb_read(IRQ_STATUS).mask & (1 << IRQ_TRUNCATED)
    assert reg(model, TRUNC_COUNT) == 1 and model.apb_read(TRUNC_COUNT).mask == 0xFFFFFFFF
