import collections
import dataclasses
import math

import calibration as cal
from pmd_model import Config
from pmd_tb import PIXELS_PER_VIEW, ROW_PIXELS, Testbench, TestbenchError

# REGISTERS
BUILD2 = 0x00C
MODES = 0x058
ACTIVE_MODES = 0x084
EDGE_GAIN = 0x0A0
CORNER_GAIN = 0x0C0

# FIELDS
MODE_CHARGE_SHARING = 1 << 0
IRQ_ROW_WIDE = 1 << 8
SUMMARY_NEW_CALIBRATION = 1 << 4
SUMMARY_ROW_WIDE = 1 << 6
FLAG_STARVED = 1 << 0
FLAG_PADDED = 1 << 5
FLAG_CLIPPED = 1 << 6

GAIN_SHIFT = 15
T_MAX = (1 << 22) - 1

# One worst-case log error of the block per bin (0.51 LSB of Q4.12 twice, and the output rounding)
LOG_TOLERANCE = 2.5

# BUILDS
# The configuration of each build, told apart by its BINS, as rtl/build_*.f set it
BUILD_CONFIGS = {
    2: Config(BINS=2),
    3: Config(BINS=3, LANES=4, MAX_DEGREE=2, PIXELS_MAX=256),
    4: Config(),
    5: Config(BINS=5, LANES=16, MAX_DEGREE=4, PIXELS_MAX=16384, ROW_MAX=256),
    6: Config(BINS=6, ROW_MAX=128),
}


def build_config(dut):
    return BUILD_CONFIGS[len(dut.s_axis_tdata) // 16]


# TESTBENCH
class ModesMixin:
    """Staging parameters with MODES and the gains of every bin; the pixel log keeps every beat."""

    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.accepted_log = collections.deque()

    async def write_params(self, params):
        await super().write_params(params)
        await write_modes(self, params)


class NeighbourTestbench(ModesMixin, Testbench):
    pass


async def write_modes(tb, params):
    if "modes" in params:
        await tb.write(MODES, params["modes"])
    for name, base in (("edge_gain", EDGE_GAIN), ("corner_gain", CORNER_GAIN)):
        for b, value in enumerate(params.get(name, ())):
            await tb.write(base + 4 * b, value & 0xFFFF)


def q15(value):
    """A gain in Q1.15 as a signed integer, clamped to the register range."""
    return max(-(1 << 15), min((1 << 15) - 1, round(value * (1 << GAIN_SHIFT))))


def sharing_params(calibration, on, edge, corner, **changes):
    """Staging parameters of a set with the mode and the gains (floats, one a bin)."""
    params = dict(calibration.params(), modes=MODE_CHARGE_SHARING if on else 0,
                  edge_gain=[q15(k) for k in edge], corner_gain=[q15(k) for k in corner])
    params.update(changes)
    return params


# CALIBRATION
def sum_coefficients(config, degree=1, scale=cal.Q20):
    """Material m is scale times the sum of u_b over the bins b with b mod MATERIALS = m."""
    g = config.slot_groups
    order = cal.monomials(config.BINS, degree)
    slots = [0] * (g * len(order))
    for p, node in enumerate(order):
        if len(node) == 1:
            slots[g * p + node[0] % config.MATERIALS] = scale
    return slots


def material_bins(config):
    return [[b for b in range(config.BINS) if b % config.MATERIALS == m]
            for m in range(config.MATERIALS)]


def plain_calibration(config, seed, bad=()):
    """A flat rate table, so that the corrected count is the raw count, and coefficients that
    make each material the sum of its bins' line integrals in Q4.12 (OUT_SHIFT 4)."""
    calibration = cal.make(config, seed, degree=1, groups=1, bad=set(bad))
    calibration.rate = cal.flat_rate()
    calibration.coefficients = {g: sum_coefficients(config) for g in calibration.coefficients}
    calibration.out_shift = [4] * config.MATERIALS
    return calibration


def bad_set(calibration):
    return {p for p, bad in enumerate(calibration.bad) if bad}


# PIXELS
def textured(rng, count, bins, low=2000, high=12000):
    return [[int(v) for v in rng.integers(low, high, size=bins)] for _ in range(count)]


def flat(count, levels):
    return [list(levels) for _ in range(count)]


def object_edge(ppv, row, bins, bright=12000, dark=1500):
    """A dark rectangle on a bright field, its sides a quarter of the frame in."""
    rows = -(-ppv // row)
    pixels = []
    for p in range(ppv):
        r, c = divmod(p, row)
        inside = rows // 4 <= r < rows - rows // 4 and row // 4 <= c < row - row // 4
        level = dark if inside else bright
        pixels.append([level + 500 * b for b in range(bins)])
    return pixels


def hot_column(ppv, row, bins, column, background=4000, hot=14000):
    return [[(hot if p % row == column else background) + 300 * b for b in range(bins)]
            for p in range(ppv)]


# SPECIFICATION
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def compensate(counts, ppv, row, bad, edge, corner):
    """Log inputs t of every pixel of a view with charge sharing in effect.

    counts holds the corrected counts of the real pixels, in index order, and the pixels from
    len(counts) to ppv - 1 are pads. edge and corner are the gains as register integers.
    Returns one list of BINS values a pixel, None for a pad.
    """
    bins = len(edge)

    def value(q, own):
        if q >= len(counts) or q in bad:
            return own
        return counts[q]

    result = []
    for p in range(ppv):
        if p >= len(counts):
            result.append(None)
            continue
        m = counts[p]
        if p in bad:
            result.append(list(m))
            continue
        r, c = divmod(p, row)
        edge_sum = [0] * bins
        corner_sum = [0] * bins
        for dr in (-1, 0, 1):
            for dc in (-1, 0, 1):
                if dr == 0 and dc == 0:
                    continue
                q = p + dr * row + dc
                exists = 0 <= c + dc < row and r + dr >= 0 and q < ppv
                n = value(q, m) if exists else m
                target = corner_sum if dr and dc else edge_sum
                for b in range(bins):
                    target[b] += n[b]
        t = []
        for b in range(bins):
            correction = rnd(edge[b] * (edge_sum[b] - 4 * m[b]) + corner[b] * (corner_sum[b] - 4 * m[b]),
                             GAIN_SHIFT)
            t.append(max(0, min(T_MAX, m[b] + correction)))
        result.append(t)
    return result


# OUTPUT
def signed16(value):
    return value - ((value & 0x8000) << 1)


def beat_fields(config, tdata):
    values = [signed16((tdata >> (16 * m)) & 0xFFFF) for m in range(config.MATERIALS)]
    return values, (tdata >> (16 * config.MATERIALS)) & 0xFF


class TrailerFields:
    """View number, received count and summary of a view's trailer beat."""

    @property
    def number(self):
        return self.trailer & 0xFFFFFFFF

    @property
    def received(self):
        return (self.trailer >> 32) & 0xFFFF

    @property
    def summary(self):
        return (self.trailer >> 48) & 0xFF


@dataclasses.dataclass
class ViewOut(TrailerFields):
    pixels: list  # tdata of every pixel beat
    trailer: int


def views_out(tb):
    """Every view seen on m_axis, in order."""
    views = []
    pixels = []
    for tdata, tlast in tb.output_log:
        if tlast:
            views.append(ViewOut(pixels, tdata))
            pixels = []
        else:
            pixels.append(tdata)
    if pixels:
        raise TestbenchError(f"{len(pixels)} pixel beats after the last trailer")
    return views


def view_by_number(views, number):
    found = [view for view in views if view.number == number]
    if len(found) != 1:
        raise TestbenchError(f"{len(found)} trailers carry view number {number}")
    return found[0]


@dataclasses.dataclass
class Comparison:
    visible: int = 0  # pixels whose expected change shows in some material
    unchanged: int = 0  # pixels with t = m, compared bit for bit
    starved: int = 0  # pixels with some t_b = 0
    failures: list = dataclasses.field(default_factory=list)


def compare_modes(config, name, counts, ppv, row, bad, edge, corner, off, on, result=None):
    """Hold a view computed with charge sharing against the same view computed without it.

    With the flat rate table and the summing coefficients of plain_calibration, material m is
    the sum of x_b over its bins, so on - off must be the sum of 4096 * ln(m_b / t_b). Pixels
    with t = m must be equal bit for bit. Bad pixels, whose values are replaced, are left out.
    """
    result = result or Comparison()
    failures = result.failures
    if len(off) != ppv or len(on) != ppv:
        failures.append(f"{name}: {len(off)} and {len(on)} pixel beats, expected {ppv}")
        return result
    groups = material_bins(config)
    expected_t = compensate(counts, ppv, row, bad, edge, corner)
    for p in range(ppv):
        off_values, off_flags = beat_fields(config, off[p])
        on_values, on_flags = beat_fields(config, on[p])
        where = f"{name}, pixel {p} (row {p // row}, column {p % row})"
        t = expected_t[p]
        if t is None:
            if on[p] != FLAG_PADDED << (16 * config.MATERIALS):
                failures.append(f"{where}: pad beat 0x{on[p]:x}")
            continue
        if p in bad:
            continue
        m = counts[p]
        if t == list(m):
            result.unchanged += 1
            if on[p] != off[p]:
                failures.append(f"{where}: t = m, but the beat is 0x{on[p]:x} with the mode on and "
                                f"0x{off[p]:x} with it off")
            continue
        if 0 in t:
            result.starved += 1
            if not on_flags & FLAG_STARVED:
                failures.append(f"{where}: t = {t} has a zero bin, flags 0x{on_flags:02x} lack STARVED")
        shown = False
        for material, bins in enumerate(groups):
            if not bins or any(t[b] == 0 for b in bins):
                continue
            if (off_flags | on_flags) & (FLAG_CLIPPED | FLAG_STARVED):
                continue
            change = sum(4096.0 * math.log(m[b] / t[b]) for b in bins)
            seen = on_values[material] - off_values[material]
            shown = shown or abs(change) >= 4
            if abs(seen - change) > LOG_TOLERANCE * len(bins):
                failures.append(f"{where}, material {material}: moved by {seen} with the mode on, "
                                f"expected {change:.1f} (m {[m[b] for b in bins]}, t {[t[b] for b in bins]})")
        result.visible += int(shown)
    return result


# SHAPES
@dataclasses.dataclass
class Shape:
    """Views sent back to back under one PIXELS_PER_VIEW and ROW_PIXELS; a view given fewer
    pixels than ppv is padded, by the next header or, for the last, by the idle timeout."""

    ppv: int
    row: int
    views: list


class Sender:
    """Consecutive view numbers at the flux reference, so that the flux norm is 0."""

    def __init__(self, tb, flux, first=2000):
        self.tb = tb
        self.flux = flux
        self.next_view = first

    def view(self, pixels):
        number = self.next_view
        self.next_view += 1
        self.tb.send_view(number, self.flux, pixels)
        return number

    async def shape(self, shape):
        """Set the view size, send the views and wait for their outputs; returns their numbers."""
        tb = self.tb
        await tb.write(PIXELS_PER_VIEW, shape.ppv)
        await tb.write(ROW_PIXELS, shape.row)
        numbers = [self.view(pixels) for pixels in shape.views]
        await tb.drain()
        return numbers


def report(tb, result):
    for failure in result.failures[:20]:
        tb.log.error("%s", failure)
    tb.log.info("mode comparison: %d pixels with a visible change, %d with t = m, %d starved",
                result.visible, result.unchanged, result.starved)
    assert not result.failures, f"{len(result.failures)} pixels off their expected values, first: " \
        + "; ".join(result.failures[:3])

