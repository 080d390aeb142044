import struct
import zlib
from dataclasses import dataclass

import pmd_cal
from pmd_cal import AIR, BAD, COEF, MAP, PILEUP, RATE

Q20 = 1 << 20
COPY_TABLES = (RATE, AIR, BAD, MAP)
ALL_TABLES = COPY_TABLES + (PILEUP,)


@dataclass
class Descriptor:
    kind: int
    image: bytes
    first: int = 0
    count: int = 0
    length: int = None  # overrides the image length
    crc: int = None  # overrides the image CRC
    word0_extra: int = 0  # reserved bits, for malformed descriptors
    address: int = None  # set when the image is placed in memory


def descriptor_bytes(descriptor):
    word0 = (descriptor.kind & 0x7) | (descriptor.first << 8) | (descriptor.count << 16)
    word0 |= descriptor.word0_extra
    length = len(descriptor.image) if descriptor.length is None else descriptor.length
    crc = zlib.crc32(descriptor.image) if descriptor.crc is None else descriptor.crc
    return struct.pack("<IIQI12x", word0, length, descriptor.address, crc)


def make(config, seed, degree=1, groups=1, bad=None, **options):
    """A calibration set from the calibration generator; bad is a set of pixel indices."""
    if bad is not None:
        options["bad"] = [p in bad for p in range(config.PIXELS_MAX)]
    return pmd_cal.make_calibration(config, degree=degree, group_count=groups, seed=seed, **options)


def groups_of(calibration):
    return sorted(set(calibration.groups))


def coef_runs(groups):
    runs = []
    for group in sorted(groups):
        if runs and runs[-1][0] + runs[-1][1] == group:
            runs[-1][1] += 1
        else:
            runs.append([group, 1])
    return [tuple(run) for run in runs]


def coef_descriptors(calibration, groups=None, per_group=False):
    groups = groups_of(calibration) if groups is None else groups
    runs = [(g, 1) for g in sorted(groups)] if per_group else coef_runs(groups)
    return [Descriptor(COEF, calibration.coef_image(first, count), first, count)
            for first, count in runs]


def table_list(calibration, tables=COPY_TABLES, coef_groups=None, per_group=False):
    """Descriptors of the named tables, then the coefficient groups (all that the map uses)."""
    images = calibration.images()
    if PILEUP in tables and PILEUP not in images:
        raise ValueError("the calibration set has no PILEUP table (make it with pileup=...)")
    descriptors = [Descriptor(kind, images[kind]) for kind in tables]
    if coef_groups != ():
        descriptors += coef_descriptors(calibration, coef_groups, per_group)
    return descriptors


def monomials(bins, degree):
    """Nodes of the monomial tree in slot order: children by increasing index, each node after them."""
    order = []

    def visit(node):
        if len(node) < degree:
            for j in range(node[-1] if node else 0, bins):
                visit(node + (j,))
        order.append(node)

    visit(())
    return order


def identity_coefficients(config, degree, scale=Q20):
    """Material m (m < BINS) is scale * u_m, every other term zero."""
    g = config.slot_groups
    order = monomials(config.BINS, degree)
    slots = [0] * (g * len(order))
    for p, node in enumerate(order):
        if len(node) == 1 and node[0] < config.MATERIALS:
            slots[g * p + node[0]] = scale
    return slots


def flat_rate():
    return [(Q20, 0, 0)] * 32
