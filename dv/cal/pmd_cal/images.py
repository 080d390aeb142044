"""Memory images of the calibration tables and descriptor lists, byte for byte."""

import struct
import zlib

RATE = 0
AIR = 1
BAD = 2
MAP = 3
COEF = 4
PILEUP = 5


def _word24(value):
    assert -(1 << 23) <= value < (1 << 23), value
    return value & 0xFFFFFF


def rate_image(table):
    """32 segments of (g0, g1, g2), signed 24-bit Q4.20."""
    assert len(table) == 32
    return b"".join(struct.pack("<4I", *(_word24(g) for g in segment), 0) for segment in table)


def pileup_image(cfg, table):
    """32 segments of BINS - 1 pairs (p0, p1), signed 24-bit Q1.23, segment by segment."""
    assert len(table) == 32 and all(len(segment) == cfg.BINS - 1 for segment in table)
    return b"".join(struct.pack("<2I", _word24(p0), _word24(p1))
                    for segment in table for p0, p1 in segment)


def air_image(cfg, air):
    """air[p][b]: unsigned Q4.12 ln I0 of pixel p, bin b."""
    words = cfg.air_words
    out = bytearray(cfg.PIXELS_MAX * 8 * words)
    for p, entry in enumerate(air):
        for b, value in enumerate(entry):
            offset = p * 8 * words + 8 * (b // 4) + 2 * (b % 4)
            out[offset:offset + 2] = struct.pack("<H", value)
    return bytes(out)


def bad_image(cfg, bad):
    out = bytearray(cfg.PIXELS_MAX // 8)
    for p, flag in enumerate(bad):
        if flag:
            out[p >> 3] |= 1 << (p & 7)
    return bytes(out)


def map_image(cfg, groups):
    assert len(groups) == cfg.PIXELS_MAX
    return bytes(groups)


def coef_image(cfg, degree, coefficients, first, count):
    """coefficients[g]: slot values of group g; each group is padded to ROUNDS(d)*LANES slots."""
    stride = cfg.rounds(degree) * cfg.LANES
    words = []
    for g in range(first, first + count):
        slots = list(coefficients[g])
        assert len(slots) <= stride
        words += [_word24(c) for c in slots] + [0] * (stride - len(slots))
    return struct.pack(f"<{len(words)}I", *words)


def descriptor(kind, length, source, crc, first=0, count=0):
    word0 = (kind & 7) | (first & 0xFF) << 8 | (count & 0xFF) << 16
    return struct.pack("<IIQI3I", word0, length, source, crc, 0, 0, 0)


class ListBuilder:
    """Places table images and their descriptors in a memory (anything with write(addr, bytes))."""

    def __init__(self, memory, desc_base, data_base):
        self.memory = memory
        self.desc_base = desc_base
        self.data_next = data_base
        self.entries = []

    def add(self, kind, image, first=0, count=0, crc=None, source=None, length=None):
        """Append one descriptor; crc, source and length can be overridden to make faults."""
        if source is None:
            source = self.data_next
            self.data_next = (self.data_next + len(image) + 4095) & ~4095
        self.memory.write(source, image)
        entry = descriptor(kind, len(image) if length is None else length, source,
                           zlib.crc32(image) if crc is None else crc, first, count)
        self.memory.write(self.desc_base + 32 * len(self.entries), entry)
        self.entries.append(entry)
        return source

    def add_raw(self, data):
        """Append a descriptor given as 32 raw bytes."""
        assert len(data) == 32
        self.memory.write(self.desc_base + 32 * len(self.entries), data)
        self.entries.append(bytes(data))

    @property
    def count(self):
        return len(self.entries)
