"""Bit-exact arithmetic steps of the datapath, one function a step."""

from decimal import Decimal, getcontext, ROUND_HALF_UP
from functools import lru_cache
from typing import NamedTuple

# ENCODINGS
FLAG_STARVED = 0
FLAG_SATURATED = 1
FLAG_REPLACED = 2
FLAG_UNREPLACEABLE = 3
FLAG_RANGE = 4
FLAG_PADDED = 5
FLAG_CLIPPED = 6
FLAG_QUALITY_MASK = 0x5F
PAD_FLAGS = 1 << FLAG_PADDED

SUM_TRUNCATED = 0
SUM_OVERLONG = 1
SUM_SEQ_GAP = 2
SUM_FLUX_FAULT = 3
SUM_NEW_CALIBRATION = 4
SUM_PIXEL_FLAGS = 5
SUM_ROW_WIDE = 6
SUM_COMPRESSED = 7

MODE_CHARGE_SHARING = 0
MODE_PILEUP = 1
MODE_BINNING = 2
MODE_DRIFT = 3
MODE_COMPRESS = 4
RATE_SEGMENTS = 32
PILEUP_SHIFT = 23  # spill fractions k, signed Q1.23
GAIN_SHIFT = 15
SHARED_WIDTH = 22  # t_b, the log input with charge sharing
BLOCK_WIDTH = 24  # t_b of a block with charge sharing
DRIFT_VALUE_WIDTH = 27  # v_b and o_b, signed with 20 fraction bits
DRIFT_EXTRA = 16  # fraction bits of d_b below those of v_b
DRIFT_ESTIMATE_WIDTH = DRIFT_VALUE_WIDTH + DRIFT_EXTRA


# ROUNDING AND CLAMPS
def rnd(value, shift):
    """rnd(v, s) = floor((v + 2^(s-1)) / 2^s), rnd(v, 0) = v."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    """Clamp to the signed width-bit range."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return high if value > high else low if value < low else value


def usat(value, width):
    """Clamp to [0, 2^width - 1]."""
    high = (1 << width) - 1
    return high if value > high else 0 if value < 0 else value


def sign_extend(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def mul_24x17(signed24, unsigned16):
    """The one multiplier shape: signed 24 bits by unsigned 16 zero-extended to 17."""
    assert -(1 << 23) <= signed24 < (1 << 23), signed24
    assert 0 <= unsigned16 < (1 << 16), unsigned16
    return signed24 * unsigned16


# COUNT-RATE CORRECTION
def rate_segment(total, rate_shift):
    """(seg, dxf) of a pixel total; past the table end seg is 31 with dx at its top."""
    segment = total >> rate_shift
    if segment > RATE_SEGMENTS - 1:
        segment = RATE_SEGMENTS - 1
        dx = (1 << rate_shift) - 1
    else:
        dx = total & ((1 << rate_shift) - 1)
    return segment, (dx << (16 - rate_shift)) & 0xFFFF


def segment_gain(coefficients, dxf):
    """Gain (Q4.20, signed 24) of one segment (g0, g1, g2) at dxf."""
    g0, g1, g2 = coefficients
    t1 = sat(g1 + rnd(mul_24x17(g2, dxf), 16), 24)
    return sat(g0 + rnd(mul_24x17(t1, dxf), 16), 24)


def rate_gain(segment_table, total, rate_shift):
    """Gain (Q4.20, signed 24) for a pixel total, from 32 segments of (g0, g1, g2)."""
    segment, dxf = rate_segment(total, rate_shift)
    return segment_gain(segment_table[segment], dxf)


def pileup_correct(counts, coefficients, dxf):
    """Pile-up corrected counts r (usat16) and, per bin, whether r was clamped at the top.

    coefficients holds (p0, p1) of bins 1 to BINS - 1 in the pixel's rate segment, signed
    Q1.23, and dxf comes from the same pixel's count-rate step.
    """
    bins = len(counts)
    assert len(coefficients) == bins - 1, (len(coefficients), bins)
    spill = [0] * (bins + 1)
    for b in range(1, bins):
        p0, p1 = coefficients[b - 1]
        fraction = sat(p0 + rnd(mul_24x17(p1, dxf), 16), 24)
        spill[b] = rnd(mul_24x17(fraction, counts[b - 1]), PILEUP_SHIFT)
    sums = [counts[b] - spill[b] + spill[b + 1] for b in range(bins)]
    return [usat(v, 16) for v in sums], [v > 0xFFFF for v in sums]


def rate_correct(counts, segment_table, rate_shift, starve_min, sat_level, pileup=None):
    """Corrected counts (20 bits), starved mask and saturated mask of one pixel.

    pileup is the PILEUP table (32 segments of BINS - 1 pairs (p0, p1)) of a pixel with
    pile-up correction on, None with it off.
    """
    segment, dxf = rate_segment(sum(counts), rate_shift)
    gain = segment_gain(segment_table[segment], dxf)
    if pileup is None:
        pileup_counts, clamped = counts, [False] * len(counts)
    else:
        pileup_counts, clamped = pileup_correct(counts, pileup[segment], dxf)
    corrected = [usat(rnd(mul_24x17(gain, r), 20), 20) for r in pileup_counts]
    starved = [c < starve_min or k == 0 for c, k in zip(counts, corrected)]
    saturated = [c >= sat_level or top for c, top in zip(counts, clamped)]
    return corrected, starved, saturated


# CHARGE-SHARING COMPENSATION
NEIGHBOUR_EDGES = ((0, -1), (0, 1), (-1, 0), (1, 0))
NEIGHBOUR_CORNERS = ((-1, -1), (-1, 1), (1, -1), (1, 1))


def neighbour_index(p, row_pixels, ppv, dr, dc):
    """Index of the neighbour at offset (dr, dc) of pixel p, or None outside the view."""
    row, column = divmod(p, row_pixels)
    q = p + dr * row_pixels + dc
    if 0 <= column + dc < row_pixels and row + dr >= 0 and q < ppv:
        return q
    return None


def last_neighbour(p, row_pixels, ppv):
    """Highest index of the 3x3 window of p that exists, p itself included."""
    window = (neighbour_index(p, row_pixels, ppv, dr, dc) for dr in (-1, 0, 1) for dc in (-1, 0, 1))
    return max(q for q in window if q is not None)


def window_differences(p, row_pixels, ppv, counts, usable):
    """(De, Dc) of pixel p, per bin.

    counts[q] holds the corrected counts m of pixel q, and usable(q) is False for a bad
    or padded pixel, whose place in the window takes the centre value instead.
    """
    centre = counts[p]

    def total(offsets):
        sums = [0] * len(centre)
        for dr, dc in offsets:
            q = neighbour_index(p, row_pixels, ppv, dr, dc)
            values = counts[q] if q is not None and usable(q) else centre
            sums = [s + v for s, v in zip(sums, values)]
        return sums

    edge_diff = [e - 4 * m for e, m in zip(total(NEIGHBOUR_EDGES), centre)]
    corner_diff = [c - 4 * m for c, m in zip(total(NEIGHBOUR_CORNERS), centre)]
    return edge_diff, corner_diff


def share_correct(count, edge_diff, corner_diff, edge_gain, corner_gain):
    """t = usat22(m + rnd(KE * De + KC * Dc, 15)) for one bin, gains signed Q1.15."""
    assert -(1 << 15) <= edge_gain < (1 << 15) and -(1 << 15) <= corner_gain < (1 << 15)
    assert abs(edge_diff) < (1 << 22) and abs(corner_diff) < (1 << 22)
    correction = rnd(edge_gain * edge_diff + corner_gain * corner_diff, GAIN_SHIFT)
    return usat(count + correction, SHARED_WIDTH)


def charge_sharing(p, row_pixels, ppv, counts, usable, edge_gains, corner_gains):
    """Log inputs t of pixel p, per bin; a bad or padded pixel keeps its corrected counts."""
    assert len(edge_gains) == len(corner_gains) == len(counts[p])
    if not usable(p):
        return list(counts[p])
    edge_diff, corner_diff = window_differences(p, row_pixels, ppv, counts, usable)
    return [share_correct(m, de, dc, ke, kc)
            for m, de, dc, ke, kc in zip(counts[p], edge_diff, corner_diff, edge_gains,
                                         corner_gains)]


# 2X2 BINNING
MEMBER_GOOD = "good"
MEMBER_BAD = "bad"
MEMBER_PADDED = "padded"  # a pad, or a position past the view


def block_geometry(ppv, row_pixels):
    """(W, H, BW, BH) of a binned view."""
    rows = -(-ppv // row_pixels)
    return row_pixels, rows, -(-row_pixels // 2), -(-rows // 2)


def block_members(k, ppv, row_pixels):
    """Frame positions p of block k, in the order (0, 0), (0, 1), (1, 0), (1, 1).

    Positions outside the frame are left out; a position p >= ppv is past the view.
    """
    width, rows, block_columns, _ = block_geometry(ppv, row_pixels)
    block_row, block_column = divmod(k, block_columns)
    members = []
    for i in (0, 1):
        for j in (0, 1):
            r, c = 2 * block_row + i, 2 * block_column + j
            if r < rows and c < width:
                members.append(r * width + c)
    return members


def block_absorbed(k, ppv, row_pixels):
    """Pixels of the view that block k takes out of the in-flight count when it is formed.

    A block absorbs its members that are pixels of the view, except that when the view's last
    block has none (its last row ends early), the last block absorbs the view's last pixel in
    place of the block that holds it.
    """
    _, _, block_columns, block_rows = block_geometry(ppv, row_pixels)
    last = block_columns * block_rows - 1
    count = sum(1 for p in block_members(k, ppv, row_pixels) if p < ppv)
    if min(block_members(last, ppv, row_pixels)) >= ppv:
        if k == block_of(ppv - 1, row_pixels):
            count -= 1
        if k == last:
            count += 1
    return count


def block_of(p, row_pixels):
    """Block index of physical position p."""
    block_columns = -(-row_pixels // 2)
    r, c = divmod(p, row_pixels)
    return (r // 2) * block_columns + c // 2


@lru_cache(maxsize=None)
def block_scales():
    """S[n] = round(ln(4 / n) * 2^20) for n = 0 to 4; S[0] is never used and reads 0."""
    getcontext().prec = 60
    scale = Decimal(1 << 20)
    return (0,) + tuple(_round_half_up((Decimal(4) / n).ln() * scale) for n in range(1, 5))


def block_log_input(sums, edge_sums, corner_sums, edge_gains, corner_gains, sharing):
    """t of a block, per bin: usat24(M + rnd(KE * DE + KC * DC, 15)) with charge sharing."""
    if not sharing:
        return list(sums)
    out = []
    for total, de, dc, ke, kc in zip(sums, edge_sums, corner_sums, edge_gains, corner_gains):
        assert abs(de) < (1 << 24) and abs(dc) < (1 << 24), (de, dc)
        out.append(usat(total + rnd(ke * de + kc * dc, GAIN_SHIFT), BLOCK_WIDTH))
    return out


def block_level(air, count, good, norm):
    """v_b of a block of `good` members: L(t) + S[n] takes the place of L(t)."""
    return (air << 8) - (log_l(count) + block_scales()[good]) + norm


def block_line_integral(air, count, good, norm, starved, offset=0):
    """x_b of a block of `good` members, with the drift offset o_b when drift is in effect."""
    if starved:
        return 0xFFFF
    return offset_integral(block_level(air, count, good, norm), offset)


class BlockMember(NamedTuple):
    kind: str  # MEMBER_GOOD, MEMBER_BAD or MEMBER_PADDED
    counts: list = None  # corrected counts m of a good member
    starved: list = None  # starved bins of the count-rate step
    saturated: bool = False
    edge_diff: list = None  # De and Dc of its own window, with charge sharing
    corner_diff: list = None


class Block(NamedTuple):
    good: int  # n
    log_input: list  # t per bin, None unless n >= 1
    x: list
    flags: int  # STARVED, SATURATED and REPLACED, or PAD_FLAGS
    padded: bool
    bad: bool
    levels: list = None  # v per bin, None for a starved bin or a block with n = 0
    starved: list = None  # per bin, None unless n >= 1


def bin_block(members, air, norm, edge_gains=None, corner_gains=None, offsets=None):
    """One block from its members; gains are given when charge sharing is in effect, and
    offsets (o_b) when drift tracking is."""
    bins = len(air)
    good = [m for m in members if m.kind == MEMBER_GOOD]
    n = len(good)
    if n == 0:
        if all(m.kind == MEMBER_PADDED for m in members):
            return Block(0, None, [0] * bins, PAD_FLAGS, True, False)
        return Block(0, None, [0xFFFF] * bins, 0, False, True)

    sharing = edge_gains is not None
    sums = [sum(m.counts[b] for m in good) for b in range(bins)]
    if sharing:
        edge_sums = [sum(m.edge_diff[b] for m in good) for b in range(bins)]
        corner_sums = [sum(m.corner_diff[b] for m in good) for b in range(bins)]
    else:
        edge_sums = corner_sums = [0] * bins
    t = block_log_input(sums, edge_sums, corner_sums, edge_gains, corner_gains, sharing)
    starved = [all(m.starved[b] for m in good) or t[b] == 0 for b in range(bins)]
    levels = [None if starved[b] else block_level(air[b], t[b], n, norm) for b in range(bins)]
    offsets = offsets or [0] * bins
    x = [0xFFFF if starved[b] else offset_integral(levels[b], offsets[b]) for b in range(bins)]
    flags = (int(any(starved)) << FLAG_STARVED) | (int(any(m.saturated for m in good))
                                                   << FLAG_SATURATED)
    if n < 4:
        flags |= 1 << FLAG_REPLACED
    return Block(n, t, x, flags, False, False, levels, starved)


# LOGARITHM
def _round_half_up(value):
    return int(value.quantize(Decimal(1), rounding=ROUND_HALF_UP))


@lru_cache(maxsize=None)
def log_tables():
    """(T, D, E): T has 257 entries, D and the mantissa table 256, E 32."""
    getcontext().prec = 60
    scale = Decimal(1 << 20)
    t = [_round_half_up((1 + Decimal(i) / 256).ln() * scale) for i in range(257)]
    d = [t[i + 1] - t[i] for i in range(256)]
    ln2 = Decimal(2).ln()
    e = [_round_half_up(k * ln2 * scale) for k in range(32)]
    return tuple(t), tuple(d), tuple(e)


def log_l(n):
    """L(n), unsigned Q5.20, for 1 <= n < 2^32."""
    assert 1 <= n < (1 << 32), n
    t, d, e_table = log_tables()
    e = n.bit_length() - 1
    m = (n << (31 - e)) & 0xFFFFFFFF
    i = (m >> 23) & 0xFF
    r = (m >> 7) & 0xFFFF
    return e_table[e] + t[i] + rnd(mul_24x17(d[i], r), 16)


def log_q412(n):
    """The log unit's Q4.12 result rnd(L(n), 8)."""
    return rnd(log_l(n), 8)


def log_q412_array(n):
    """log_q412 over a NumPy array of counts (1 <= n < 2^32)."""
    import numpy as np

    t, d, e_table = (np.asarray(v, dtype=np.int64) for v in log_tables())
    n = np.asarray(n, dtype=np.int64)
    e = np.floor(np.log2(n.astype(np.float64))).astype(np.int64)
    # float log2 can land one off at a power of two, so fix e exactly
    e = np.where((np.int64(1) << e) > n, e - 1, e)
    e = np.where((np.int64(1) << (e + 1)) <= n, e + 1, e)
    m = (n << (31 - e)) & 0xFFFFFFFF
    i = (m >> 23) & 0xFF
    r = (m >> 7) & 0xFFFF
    interp = (d[i] * r + (1 << 15)) >> 16
    return (e_table[e] + t[i] + interp + (1 << 7)) >> 8


# NORMALIZATION
def flux_norm(flux, flux_ref):
    """N = L(max(flux, 1)) - L(FLUX_REF), signed Q5.20."""
    return log_l(max(flux, 1)) - log_l(flux_ref)


def level(air, count, norm):
    """v_b = (air << 8) - L(count) + N, signed with 20 fraction bits, before any offset."""
    return (air << 8) - log_l(count) + norm


def offset_integral(value, offset=0):
    """x_b = usat16(rnd(v_b - o_b, 8)) of a bin that is not starved."""
    return usat(rnd(value - offset, 8), 16)


def line_integral(air, count, norm, starved, offset=0):
    """x_b = usat16(rnd((air << 8) - L(count) + N - o_b, 8)); a starved bin is 0xFFFF.

    count is the log input: the corrected count, or t_b with charge sharing in effect. The
    offset o_b is 0 unless drift tracking is in effect for the view.
    """
    if starved:
        return 0xFFFF
    return offset_integral(level(air, count, norm), offset)


# AIR-DRIFT TRACKING
def reference_column(column, width, left, right):
    """A column of the output geometry is a reference column when c < DL or c >= W - DR."""
    return column < left or column >= width - right


def drift_update(estimate, value, shift):
    """d_b + (((v_b << 16) - d_b) >>> DRIFT.SHIFT), the shift rounding down."""
    assert -(1 << (DRIFT_VALUE_WIDTH - 1)) < value < (1 << (DRIFT_VALUE_WIDTH - 1)), value
    updated = estimate + (((value << DRIFT_EXTRA) - estimate) >> shift)
    assert -(1 << (DRIFT_ESTIMATE_WIDTH - 1)) < updated < (1 << (DRIFT_ESTIMATE_WIDTH - 1))
    return updated


def drift_offset(estimate):
    """o_b = d_b >>> 16, signed 27 bits with 20 fraction bits."""
    return estimate >> DRIFT_EXTRA


# BAD-PIXEL REPLACEMENT
def replace_value(own, left, right):
    """Values and flag of one bad pixel from its candidates (None where there is none)."""
    if left is not None and right is not None:
        return [(a + b + 1) >> 1 for a, b in zip(left, right)], 1 << FLAG_REPLACED
    if left is not None or right is not None:
        return list(left if left is not None else right), 1 << FLAG_REPLACED
    return list(own), 1 << FLAG_UNREPLACEABLE


def replace_row(values, bad, padded):
    """Replace the bad pixels of one row.

    values: per pixel a list of BINS x values; bad, padded: per pixel booleans.
    Returns (values, flags) where flags holds REPLACED / UNREPLACEABLE bits.
    """
    out = [list(v) for v in values]
    flags = [0] * len(values)
    left = None
    for p, value in enumerate(values):
        if padded[p]:
            continue
        if not bad[p]:
            left = value
            continue
        right = None
        if p + 1 < len(values) and not bad[p + 1] and not padded[p + 1]:
            right = values[p + 1]
        out[p], flags[p] = replace_value(value, left, right)
    return out, flags


# HORNER SCHEDULE
@lru_cache(maxsize=None)
def postorder(bins, degree):
    """Monomial tree nodes (sorted index tuples) in post-order; the root () is last."""
    order = []

    def visit(node):
        if len(node) < degree:
            start = node[-1] if node else 0
            for j in range(start, bins):
                visit(node + (j,))
        order.append(node)

    visit(())
    return tuple(order)


def slot_schedule(cfg, degree):
    """Slots in issue order: (slot, post-order index, material, node)."""
    schedule = []
    for p, node in enumerate(postorder(cfg.BINS, degree)):
        for m in range(cfg.slot_groups):
            schedule.append((cfg.slot_groups * p + m, p, m, node))
    return schedule


def horner(cfg, degree, coefficients, x):
    """Lane evaluation of one pixel.

    coefficients: signed 24-bit values indexed by slot; x: BINS unsigned 16-bit values.
    Returns (results, range_flag): MATERIALS signed 32-bit results.
    """
    g = cfg.slot_groups
    stack = [[0] * (degree + 2) for _ in range(g)]
    results = [0] * g
    range_flags = [False] * g
    for slot, _, m, node in slot_schedule(cfg, degree):
        c = coefficients[slot]
        k = len(node)
        if k == 0:
            total = stack[m][1] + c
            results[m] = sat(total, 32)
            range_flags[m] |= results[m] != total
            stack[m][1] = 0
            continue
        a_full = stack[m][k + 1] + c
        a = sat(a_full, 24)
        range_flags[m] |= a != a_full
        s_full = stack[m][k] + rnd(mul_24x17(a, x[node[-1]]), 16)
        stack[m][k] = sat(s_full, 32)
        range_flags[m] |= stack[m][k] != s_full
        stack[m][k + 1] = 0
    return results[: cfg.MATERIALS], any(range_flags[: cfg.MATERIALS])


def horner_float(cfg, degree, coefficients, x):
    """Float64 value of sum_v c_v * prod(u) on u = x / 2^16, per material."""
    g = cfg.slot_groups
    u = [v / 65536.0 for v in x]
    values = [0.0] * cfg.MATERIALS
    for p, node in enumerate(postorder(cfg.BINS, degree)):
        term = 1.0
        for j in node:
            term *= u[j]
        for m in range(cfg.MATERIALS):
            values[m] += coefficients[g * p + m] * term
    return values


# OUTPUT
def output_round(result, out_shift):
    """(sat16(rnd(result, OUT_SHIFT)), clipped)."""
    value = rnd(result, out_shift)
    out = sat(value, 16)
    return out, out != value


def pack_pixel(cfg, materials, flags):
    word = 0
    for m, value in enumerate(materials):
        word |= (value & 0xFFFF) << (16 * m)
    return word | ((flags & 0xFF) << (16 * cfg.MATERIALS))


def pack_trailer(view, received, summary):
    return (view & 0xFFFFFFFF) | ((received & 0xFFFF) << 32) | ((summary & 0xFF) << 48)
