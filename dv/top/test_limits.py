import cocotb
import numpy as np

import calibration as cal
from pmd_model import arith
from pmd_tb import Stream, Testbench

COEF_MAX = (1 << 23) - 1
COEF_MIN = -(1 << 23)
Q20 = 1 << 20
FLAG_STARVED = 1 << 0
FLAG_RANGE = 1 << 4
FLAG_CLIPPED = 1 << 6


async def started(dut, seed, calibration, params=None, ppv=256, timeout=2000, max_cycles=600_000):
    tb = Testbench(dut, seed=seed, max_cycles=max_cycles)
    await tb.start()
    await tb.configure(pixels_per_view=ppv, row_pixels=64, timeout=timeout)
    await tb.load(cal.table_list(calibration), params or calibration.params())
    return tb


def pixel_flags(tb):
    shift = 16 * tb.config.MATERIALS
    return [(tdata >> shift) & 0xFF for tdata, tlast in tb.output_log if not tlast]


def flag_count(tb, flag):
    return sum(1 for flags in pixel_flags(tb) if flags & flag)


# HORNER SATURATION
def extreme_coefficients(config, degree, seed):
    """Material 0 at the positive limit, material 1 at the negative one, material 2 mixed."""
    rng = np.random.default_rng(seed)
    g = config.slot_groups
    order = arith.postorder(config.BINS, degree)
    slots = [0] * config.slots(degree)
    for p, node in enumerate(order):
        slots[g * p + 0] = COEF_MAX
        if config.MATERIALS > 1:
            slots[g * p + 1] = COEF_MIN
        for m in range(2, g):
            slots[g * p + m] = COEF_MAX if len(node) == degree else int(rng.integers(COEF_MIN, COEF_MAX))
    return slots


def horner_pixels(stream, count, rng, bins):
    """Starved bins (x = 0xFFFF), deep bins, bright bins (x = 0) and ordinary pixels in turn."""
    pixels = stream.pixels(count)
    for p in range(count):
        kind = p % 5
        if kind == 0:
            pixels[p] = [0] * bins
        elif kind == 1:
            pixels[p] = [int(c) for c in rng.integers(1, 6, size=bins)]
        elif kind == 2:
            pixels[p] = [60_000] * bins
        elif kind == 3:
            pixels[p] = [0 if rng.random() < 0.5 else int(c) for c in pixels[p]]
    return pixels


@cocotb.test()
async def test_horner_saturation(dut):
    """Coefficients at the 24-bit limits saturate the pre-add; the model gives RANGE and CLIPPED."""
    tb = Testbench(dut, seed=121, max_cycles=600_000)
    config = tb.config
    degree = config.MAX_DEGREE
    calibration = cal.make(config, 121, degree=degree, groups=1, bad=set())
    group = cal.groups_of(calibration)[0]
    calibration.coefficients[group] = extreme_coefficients(config, degree, 121)
    calibration.out_shift = [15, 8, 0][: config.MATERIALS] + [4] * max(0, config.MATERIALS - 3)
    await tb.start()
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.load(cal.table_list(calibration), calibration.params())
    stream = Stream(tb, calibration, 121)
    rng = np.random.default_rng(121)
    for _ in range(3):
        stream.view(256, pixels=horner_pixels(stream, 256, rng, config.BINS))

    # degree 2 and the same limits through a parameter and coefficient reload
    reload = cal.make(config, 122, degree=2, groups=1, bad=set())
    reload.groups = calibration.groups
    reload.coefficients = {group: extreme_coefficients(config, 2, 122)}
    reload.out_shift = calibration.out_shift
    await tb.drain()
    commits = await tb.start_list(cal.coef_descriptors(reload), reload.params(), quiesce=True)
    await tb.wait_commit(commits)
    await tb.wait_list_end()
    for _ in range(2):
        stream.view(256, pixels=horner_pixels(stream, 256, rng, config.BINS))
    await tb.finish()
    ranged, clipped = flag_count(tb, FLAG_RANGE), flag_count(tb, FLAG_CLIPPED)
    pixels = len(pixel_flags(tb))
    tb.log.info("%d of %d pixel beats with RANGE, %d with CLIPPED", ranged, pixels, clipped)
    assert 0 < ranged < pixels, "the stimulus does not split pixels into saturated and not"
    assert clipped > 0


# RATE CORRECTION LIMITS
def limit_rate_table():
    """Segments in turn: unit gain, negative gain, both 24-bit limits, and a curve across zero."""
    table = []
    for segment in range(32):
        kind = segment % 5
        if kind == 0:
            table.append((Q20, 0, 0))
        elif kind == 1:
            table.append((-Q20 // 2, Q20 // 8, 0))
        elif kind == 2:
            table.append((COEF_MAX, COEF_MAX, COEF_MAX))
        elif kind == 3:
            table.append((COEF_MIN, COEF_MIN, COEF_MIN))
        else:
            table.append((Q20 // 4, COEF_MAX, COEF_MIN))
    table[31] = (COEF_MAX - 5, COEF_MAX, 0)
    return table


def gain_clamps(table, total, rate_shift):
    """(t1 clamped, +1 or -1 when the gain clamps high or low, else 0) by the rule of the block."""
    segment = total >> rate_shift
    dx = total & ((1 << rate_shift) - 1)
    if segment > 31:
        segment, dx = 31, (1 << rate_shift) - 1
    dxf = dx << (16 - rate_shift)
    g0, g1, g2 = table[segment]
    t1_full = g1 + arith.rnd(g2 * dxf, 16)
    t1 = arith.sat(t1_full, 24)
    gain_full = g0 + arith.rnd(t1 * dxf, 16)
    return t1 != t1_full, (gain_full > COEF_MAX) - (gain_full < COEF_MIN)


def spread_totals(rng, count, bins):
    """Pixels whose totals cover every segment and the clamp past the last one."""
    pixels = []
    for p in range(count):
        total = int(rng.integers(0, bins * 0xFFFF + 1)) if p % 8 else int(rng.integers(0, 64))
        cuts = sorted(int(c) for c in rng.integers(0, total + 1, size=bins - 1))
        parts = [b - a for a, b in zip([0] + cuts, cuts + [total])]
        parts = [min(part, 0xFFFF) for part in parts]
        pixels.append(parts)
    return pixels


@cocotb.test()
async def test_rate_limits(dut):
    """A negative gain clamps corrected counts at 0 (starved), and the gain saturates both ways."""
    tb = Testbench(dut, seed=123, max_cycles=600_000)
    config = tb.config
    calibration = cal.make(config, 123, degree=1, groups=1, bad=set())
    calibration.rate = limit_rate_table()
    calibration.coefficients = {g: cal.identity_coefficients(config, 1)
                                for g in calibration.coefficients}
    calibration.out_shift = [4] * config.MATERIALS
    await tb.start()
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    params = dict(calibration.params(), starve_min=0)
    await tb.load(cal.table_list(calibration), params)
    stream = Stream(tb, calibration, 123)
    rng = np.random.default_rng(123)
    for _ in range(3):
        stream.view(256, pixels=spread_totals(rng, 256, config.BINS))
    await tb.drain()
    starved = flag_count(tb, FLAG_STARVED)

    # other segment widths, with raw starvation and saturation levels back on
    for rate_shift, sat_level in ((13, 60_000), (10, 30_000), (16, 0xFFFF)):
        await tb.load([], dict(params, rate_shift=rate_shift, starve_min=2, sat_level=sat_level))
        for _ in range(2):
            stream.view(256, pixels=spread_totals(rng, 256, config.BINS))
        await tb.drain()
    await tb.finish()

    # the stimulus of the first three views reaches the clamps it is written for
    first_views = spread_totals(np.random.default_rng(123), 768, config.BINS)
    clamps = [gain_clamps(calibration.rate, sum(p), 12) for p in first_views]
    negative = sum(1 for p in first_views
                   if arith.rate_gain(calibration.rate, sum(p), 12) < 0 and max(p) > 0)
    tb.log.info("%d pixels with t1 clamped, %d with the gain clamped high, %d low, %d with a "
                "negative gain; %d pixel beats starved with STARVE_MIN 0",
                sum(c[0] for c in clamps), sum(c[1] > 0 for c in clamps),
                sum(c[1] < 0 for c in clamps), negative, starved)
    assert any(c[0] for c in clamps) and any(c[1] > 0 for c in clamps) \
        and any(c[1] < 0 for c in clamps) and negative > 0
    assert starved > 0


# LOG EXPONENTS
@cocotb.test()
async def test_log_exponents(dut):
    """Flux counts from 2^15 to 2^32 - 1 against three FLUX_REF values, and counts of every size."""
    ppv = 16
    tb = Testbench(dut, seed=124, max_cycles=600_000)
    config = tb.config
    calibration = cal.make(config, 124, degree=1, groups=1, bad=set())
    calibration.coefficients = {g: cal.identity_coefficients(config, 1)
                                for g in calibration.coefficients}
    calibration.out_shift = [4] * config.MATERIALS
    await tb.start()
    await tb.configure(pixels_per_view=ppv, row_pixels=ppv, timeout=400)
    params = dict(calibration.params(), flux_ref=1 << 23)
    await tb.load(cal.table_list(calibration), params)
    stream = Stream(tb, calibration, 124)
    rng = np.random.default_rng(124)

    def pixels():
        rows = []
        for p in range(ppv):
            exponent = p % 17
            low = 1 << exponent
            rows.append([int(rng.integers(low, min(2 * low, 0x10000))) for _ in range(config.BINS)])
        return rows

    def fluxes(low_exponent, high_exponent):
        values = []
        for exponent in range(low_exponent, high_exponent + 1):
            low = 1 << exponent
            values += [low, (2 * low - 1) & 0xFFFFFFFF, int(rng.integers(low, 2 * low))]
        return values

    for flux_ref, low_exponent, high_exponent in ((1 << 23, 15, 31), (0xFFFFFFFF, 24, 31),
                                                   (40_000, 15, 20)):
        if flux_ref != params["flux_ref"]:
            params = dict(params, flux_ref=flux_ref)
            await tb.load([], params)
        for flux in fluxes(low_exponent, high_exponent):
            stream.view(ppv, pixels=pixels(), flux=flux)
        await tb.drain()
    await tb.finish()
