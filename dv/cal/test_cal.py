import math
import struct
import zlib

import numpy as np
import pytest

from pmd_cal import (AIR, BAD, COEF, MAP, PILEUP, RATE, ListBuilder, air_image, bad_image,
                     block_air, block_calibration, block_front_end, block_groups, coef_image,
                     descriptor, make_calibration, material_reference, pile_up, pileup_image,
                     pileup_table, rate_image)
from pmd_cal import physics
from pmd_cal.generate import front_end, rate_table
from pmd_model import Config, Memory
from pmd_model.arith import pileup_correct, rate_gain, rate_segment
from pmd_model.loader import decode_air, decode_bad, decode_coef, decode_pileup, decode_rate


def test_rate_image_layout():
    table = [(s, -s, 1 << 22) for s in range(32)]
    image = rate_image(table)
    assert len(image) == 512
    assert struct.unpack_from("<4I", image, 16 * 3) == (3, 0xFFFFFD, 0x400000, 0)
    assert decode_rate(image) == table


def test_air_image_wide_entry():
    cfg = Config(BINS=6, PIXELS_MAX=256)
    air = [[(p * 8 + b) & 0xFFFF for b in range(6)] for p in range(256)]
    image = air_image(cfg, air)
    assert len(image) == 256 * 16
    # pixel 2, bin 5 sits in the second word of the entry at bits [31:16]
    assert struct.unpack_from("<H", image, 2 * 16 + 8 + 2)[0] == 21
    assert decode_air(cfg, image) == air


def test_bad_and_coef_images():
    cfg = Config(PIXELS_MAX=256)
    bad = [p in (0, 63, 64, 255) for p in range(256)]
    image = bad_image(cfg, bad)
    assert len(image) == 32 and image[0] == 1 and image[7] == 0x80 and image[8] == 1
    assert decode_bad(cfg, image) == bad
    coefficients = {5: list(range(-3, cfg.slots(2) - 3))}
    image = coef_image(cfg, 2, coefficients, 5, 1)
    stride = cfg.rounds(2) * cfg.LANES  # 45 slots padded to 48
    assert len(image) == stride * 4 == 192
    words = decode_coef(image)
    assert words[:cfg.slots(2)] == coefficients[5] and words[cfg.slots(2):] == [0] * 3


def test_descriptor_and_builder():
    raw = descriptor(COEF, 224, 0x1_2345_6780, 0xDEADBEEF, first=7, count=2)
    assert struct.unpack("<IIQI3I", raw) == (0x020704, 224, 0x1_2345_6780, 0xDEADBEEF, 0, 0, 0)
    memory = Memory()
    builder = ListBuilder(memory, 0x2000, 0x8000)
    source = builder.add(MAP, bytes(range(16)) * 16)
    assert source == 0x8000 and builder.count == 1
    word = struct.unpack("<8I", memory.read(0x2000, 32))
    assert word[0] == MAP and word[1] == 256 and word[4] == zlib.crc32(bytes(range(16)) * 16)


def test_rate_table_follows_dead_time_curve():
    for paralyzable in (False, True):
        table = rate_table(12, 2e-6, paralyzable)
        totals = np.arange(0, 32 * 4096, 997)
        model = np.array([rate_gain(table, int(t), 12) for t in totals]) / (1 << 20)
        exact = physics.dead_time_gain(totals, 2e-6, paralyzable)
        assert np.max(np.abs(model - exact)) < 1e-4
        assert model[0] == 1.0 and model[-1] > 1.2


def test_calibration_set_is_consistent():
    cfg = Config(BINS=3, PIXELS_MAX=256, MAX_DEGREE=2)
    cal = make_calibration(cfg, degree=2, group_count=3, seed=2)
    images = cal.images()
    assert [len(images[k]) for k in (RATE, AIR, BAD, MAP)] == [512, 2048, 32, 256]
    assert set(cal.groups) == set(cal.coefficients) and len(cal.coefficients) == 3
    assert all(abs(c) < (1 << 23) for slots in cal.coefficients.values() for c in slots)
    assert all(0 <= s <= 15 for s in cal.out_shift)
    again = make_calibration(cfg, degree=2, group_count=3, seed=2)
    assert again.coefficients == cal.coefficients  # fixed seed, same set


def test_pileup_image_layout():
    cfg = Config()
    table = [[(s * 16 + b, -(s * 16 + b) - 1) for b in range(1, 4)] for s in range(32)]
    image = pileup_image(cfg, table)
    assert len(image) == 256 * 3 == cfg.image_bytes(PILEUP)
    # segment 3, bin 2 at byte 8 * (3 * 3 + 1)
    assert struct.unpack_from("<2I", image, 80) == (50, 0xFFFFCD)
    assert decode_pileup(cfg, image) == table
    two = Config(BINS=2, PIXELS_MAX=256)
    extremes = [[(-(1 << 23), (1 << 23) - 1)]] * 32
    image = pileup_image(two, extremes)
    assert len(image) == 256 and struct.unpack_from("<2I", image, 8 * 31) == (0x800000, 0x7FFFFF)
    assert decode_pileup(two, image) == extremes


def test_pileup_table_is_plausible():
    for bins in (2, 4, 6):
        cfg = Config(BINS=bins)
        table = pileup_table(cfg, 12, seed=3)
        assert len(table) == 32 and all(len(segment) == bins - 1 for segment in table)
        p0 = np.array([[pair[0] for pair in segment] for segment in table]) / (1 << 23)
        p1 = np.array([[pair[1] for pair in segment] for segment in table]) / (1 << 23)
        assert np.all(p0[0] == 0)  # no spill at a zero total
        assert p0.max() > 0.02 and p0.max() + p1.max() < 0.1 and p0.min() >= 0
        # a few percent, rising over the first half of the table; bin 1 falls at its end
        assert np.all(np.diff(p0[:16], axis=0) > 0)
        assert (p1 > 0).any() and (p1[:, 0] < 0).any()
        # the segments join: the end of one segment is the start of the next
        assert np.all(np.abs(p0[:-1] + p1[:-1] - p0[1:]) <= 1.5 / (1 << 23))


def test_strong_pileup_table_reaches_both_clamps():
    cfg = Config()
    table = pileup_table(cfg, 12, seed=5, strong=True)
    rng = np.random.default_rng(2)
    low = high = 0
    for counts in rng.integers(0, 1 << 16, size=(400, 4)).tolist():
        segment, dxf = rate_segment(sum(counts), 12)
        r, top = pileup_correct(counts, table[segment], dxf)
        high += any(top)
        low += any(v == 0 and c > 0 for v, c in zip(r, counts))
    assert high > 20 and low > 20
    assert any(pair[0] == -(1 << 23) for segment in table for pair in segment)
    assert any(pair[0] == (1 << 23) - 1 for segment in table for pair in segment)


def test_calibration_with_pileup():
    cfg = Config(BINS=3, PIXELS_MAX=256, MAX_DEGREE=2)
    plain = make_calibration(cfg, degree=2, group_count=2, seed=4)
    with_table = make_calibration(cfg, degree=2, group_count=2, seed=4, pileup="plausible")
    assert PILEUP not in plain.images() and plain.pileup is None
    images = with_table.images()
    assert len(images[PILEUP]) == 512 and decode_pileup(cfg, images[PILEUP]) == with_table.pileup
    # the table draws from its own generator: the rest of the set is unchanged
    assert with_table.coefficients == plain.coefficients and with_table.air == plain.air
    assert all(images[k] == plain.images()[k] for k in (RATE, AIR, BAD, MAP))
    strong = make_calibration(cfg, degree=2, group_count=2, seed=4, pileup="strong")
    assert strong.pileup != with_table.pileup
    given = [[(1, -1)] * 2] * 32
    assert make_calibration(cfg, degree=2, group_count=2, seed=4, pileup=given).pileup == given
    with pytest.raises(ValueError):
        make_calibration(cfg, degree=2, group_count=2, seed=4, pileup="weak")


def test_pile_up_is_undone_by_the_correction():
    cfg = Config()
    table = pileup_table(cfg, 12, seed=8, strength=0.05)
    rng = np.random.default_rng(6)
    true = rng.integers(2000, 30000, size=(500, 4))
    piled = pile_up(true, table, 12)
    moved = np.abs(piled - true).max()
    assert moved > 200  # the spills are of a visible size
    fraction = max(p0 + max(p1, 0) for segment in table for p0, p1 in segment) / (1 << 23)
    worst = 0
    for row, original in zip(piled.tolist(), true.tolist()):
        segment, dxf = rate_segment(sum(row), 12)
        r, _ = pileup_correct(row, table[segment], dxf)
        worst = max(worst, max(abs(a - b) for a, b in zip(r, original)))
    # the correction is first order in k, so each of the two spills of a bin is off by k^2 n
    assert worst <= 2 * fraction ** 2 * 30000 + 2 and worst < moved / 4


# BLOCK TABLES
def test_block_air_of_full_partial_and_bad_blocks():
    cfg = Config(BINS=2, PIXELS_MAX=256)
    i0 = np.full((256, 2), 1000.0)
    i0[1] = [3000.0, 500.0]
    bad = [p == 4 for p in range(256)]
    air = block_air(cfg, i0, bad, ppv=7, row_pixels=3)
    # block 0 has members 0, 1, 3 and 4 (bad): 4 * mean(1000, 3000, 1000) in bin 0
    assert air[0] == [round(4096 * math.log(4 * 5000 / 3)), round(4096 * math.log(4 * 2500 / 3))]
    # blocks 1 (two members outside) and 2 (one past the view) keep the scale of four members
    assert air[1] == air[2] == [round(4096 * math.log(4000))] * 2
    assert air[3] == [round(4096 * math.log(4000))] * 2  # past the view, never used
    assert all(entry == [0, 0] for entry in air[4:])


def test_block_groups_and_calibration():
    cfg = Config(PIXELS_MAX=256)
    cal = make_calibration(cfg, degree=2, group_count=4, seed=5)
    binned = block_calibration(cal, ppv=200, row_pixels=10)
    assert binned.binning == (200, 10) and binned.pixel_groups == cal.groups
    assert binned.groups == block_groups(cal.groups, 200, 10)
    # block k of five a row starts at pixel 20 * (k // 5) + 2 * (k % 5)
    assert all(binned.groups[k] == cal.groups[20 * (k // 5) + 2 * (k % 5)] for k in range(50))
    assert set(binned.groups) <= set(cal.coefficients)
    images, plain = binned.images(), cal.images()
    assert all(len(images[k]) == len(plain[k]) for k in (RATE, AIR, BAD, MAP))
    assert images[BAD] == plain[BAD] and images[RATE] == plain[RATE]
    assert decode_air(cfg, images[AIR])[:50] == binned.air[:50]
    with pytest.raises(ValueError):
        block_calibration(binned, 200, 10)


def test_binned_line_integrals_keep_the_pixel_scale():
    # Four members behind the same wedge step: the block's x estimates the same line
    # integral as each member's, with less noise, so the pixel fit serves the blocks.
    cfg = Config(PIXELS_MAX=256)
    cal = make_calibration(cfg, degree=2, group_count=1, seed=9)
    binned = block_calibration(cal, ppv=256, row_pixels=16)
    rng = np.random.default_rng(2)
    members = (0, 1, 16, 17)

    # one step, many frames: same mean, about half the spread
    step = np.repeat([[6.0, 0.3, 0.6]], 300, axis=0)
    counts = np.stack([cal.pixel_counts(rng, p, step) for p in members], axis=1)
    blocks = block_front_end(counts, binned.air[0], cal.rate, cal.rate_shift)
    pixels = np.stack([front_end(counts[:, n], cal.air[p], cal.rate, cal.rate_shift)
                       for n, p in enumerate(members)], axis=1)
    assert np.all(np.abs(blocks.mean(axis=0) - pixels.mean(axis=(0, 1))) < 8)
    assert np.all(blocks.std(axis=0) < 0.65 * pixels.std(axis=0).mean(axis=0))

    # the pixel fit on a whole wedge is at least as good on blocks as on pixels
    wedge = np.repeat(physics.step_wedge(cfg.MATERIALS, steps=(5, 3, 3)), 4, axis=0)
    counts = np.stack([cal.pixel_counts(rng, p, wedge) for p in members], axis=1)
    blocks = block_front_end(counts, binned.air[0], cal.rate, cal.rate_shift)
    pixels = front_end(counts[:, 0], cal.air[0], cal.rate, cal.rate_shift)
    keep = (counts >= 64).all(axis=(1, 2))
    assert keep.sum() > 50
    slots, shift = cal.coefficients[cal.groups[0]], cal.out_shift
    target = wedge * 1000.0

    def rms(x):
        out = np.array([material_reference(cfg, 2, slots, row, shift) for row in x])
        return np.sqrt(np.mean((out[keep] - target[keep]) ** 2, axis=0))

    assert np.all(rms(blocks) <= rms(pixels) * 1.05 + 5)
