import struct
import zlib

import numpy as np

from pmd_cal import (AIR, BAD, COEF, MAP, RATE, ListBuilder, air_image, bad_image, coef_image,
                     descriptor, make_calibration, rate_image)
from pmd_cal import physics
from pmd_cal.generate import rate_table
from pmd_model import Config, Memory
from pmd_model.arith import rate_gain
from pmd_model.loader import decode_air, decode_bad, decode_coef, decode_rate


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
