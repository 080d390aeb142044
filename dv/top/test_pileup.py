import dataclasses
import os

import cocotb
import numpy as np

import calibration as cal
from calibration import AIR, BAD, MAP, RATE, Descriptor
from neighbour_stimulus import (BUILD2, FLAG_PADDED, MODES, SUMMARY_ROW_WIDE, build_config, textured,
                                view_by_number, views_out)
from pileup_stimulus import (ERR_CRC, ERR_INCOMPLETE, ERR_INVALID, ERR_LENGTH, ERR_MODE_TABLE,
                             FLAG_SATURATED, FLAG_STARVED, K_MAX, K_MIN, PILEUP,
                             SUMMARY_NEW_CALIBRATION, PileupTestbench, accepted, check_loaded,
                             constant_table, error_fields, expected_flags, fraction, full_list,
                             loaded_copies, params_with_modes, pileup_descriptor, plausible_table,
                             refused, shifted_air, spill, spread_counts, start_pending_list,
                             strong_table, uniform_counts)
from pmd_model import Config
from pmd_tb import (ACTIVE_MODES, BUILD0, BUILD1, LOAD_PENDING, LOAD_STATUS, LOADED,
                    MODE_CHARGE_SHARING, MODE_PILEUP, ROW_PIXELS, STATUS, VIEW_CLOSE_TIMEOUT,
                    Stream, TestbenchError)
from test_neighbour import NeighbourSoak, check_mode_accuracy, deepen, record_predictions
from test_soak import Setup, mode_soak
from test_throughput import (TARGET_CYCLES_PER_PIXEL, TARGET_DEGREE, front_end_cycles,
                             specified_view_cycles)


# HELPERS
def send(stream, pixels, flux_ratio=1.0):
    number = stream.next_view
    stream.view(len(pixels), pixels=pixels, flux_ratio=flux_ratio)
    return number


def differing(views, first, second):
    """Pixel beats that differ between two views of the same counts."""
    a = view_by_number(views, first).pixels
    b = view_by_number(views, second).pixels
    if len(a) != len(b):
        raise TestbenchError(f"views {first} and {second} have {len(a)} and {len(b)} pixel beats")
    return sum(1 for x, y in zip(a, b) if x != y)


def new_calibration(views, number):
    return bool(view_by_number(views, number).summary & SUMMARY_NEW_CALIBRATION)


async def pileup_bench(dut, seed, table=None, pileup=True, charge_sharing=False, ppv=256, row=64,
                       timeout=2000, degree=1, groups=2, max_cycles=600_000, calibration=None,
                       **changes):
    """Reset, then a first list of every table, PILEUP included, with the given modes."""
    config = build_config(dut)
    tb = PileupTestbench(dut, seed=seed, config=config, max_cycles=max_cycles)
    await tb.start()
    await tb.check_registers([BUILD0, BUILD1, BUILD2, MODES, ACTIVE_MODES, LOADED])
    if calibration is None:
        calibration = cal.make(config, seed, degree=degree, groups=groups)
    if table is None:
        table = plausible_table(config, seed)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=timeout)
    await tb.load(full_list(calibration, table),
                  params_with_modes(calibration, pileup, charge_sharing, **changes))
    await tb.check_registers([MODES, ACTIVE_MODES, LOADED])
    return tb, calibration, table


async def commit_modes(tb, calibration, pileup, charge_sharing=False, **changes):
    """A parameter-only list that sets the modes."""
    await tb.load([], params_with_modes(calibration, pileup, charge_sharing, **changes))
    modes = await tb.read(ACTIVE_MODES)
    expected = (MODE_PILEUP if pileup else 0) | (MODE_CHARGE_SHARING if charge_sharing else 0)
    if modes != expected:
        raise TestbenchError(f"ACTIVE_MODES reads {modes}, expected {expected}")


# PILE-UP ALONE
@cocotb.test()
async def test_alone(dut):
    """Pile-up on with a plausible table: phantom views, totals over every rate segment, uniform
    counts and a truncated view, under input gaps and output backpressure. Two views are sent
    again with the mode off and must differ."""
    seed = 701
    tb, calibration, _ = await pileup_bench(dut, seed, degree=2)
    bins = tb.config.BINS
    rng = np.random.default_rng(seed)
    stream = Stream(tb, calibration, seed)
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.3, burst=8)

    phantom = stream.pixels(256)
    spread = spread_counts(rng, 256, bins)
    on = [send(stream, phantom), send(stream, spread)]
    send(stream, uniform_counts(rng, 256, bins))
    send(stream, spread_counts(rng, 181, bins))  # padded by the next header
    send(stream, stream.pixels(256), flux_ratio=1.3)
    send(stream, spread_counts(rng, 256, bins, high=300_000))
    await tb.drain()

    tb.set_backpressure(0)
    await commit_modes(tb, calibration, False)
    off = [send(stream, phantom), send(stream, spread)]
    await tb.finish()
    views = views_out(tb)
    for name, first, second in zip(("phantom", "spread"), on, off):
        moved = differing(views, first, second)
        tb.log.info("%s view: %d of 256 pixels differ with pile-up off", name, moved)
        assert moved >= 128, f"only {moved} pixels of the {name} view changed with pile-up on"


# WITH CHARGE SHARING
@cocotb.test()
async def test_with_charge_sharing(dut):
    """Both modes on: textured and phantom views in rows of 16, a view with ROW_PIXELS above
    ROW_MAX (charge sharing off, pile-up on), under output backpressure. The views are sent
    again with charge sharing alone and must differ."""
    seed = 702
    tb, calibration, _ = await pileup_bench(dut, seed, charge_sharing=True, row=16)
    config = tb.config
    rng = np.random.default_rng(seed)
    stream = Stream(tb, calibration, seed)
    tb.set_backpressure(0.3, burst=8)

    texture = textured(rng, 256, config.BINS, 2000, 30000)
    phantom = stream.pixels(256)
    on = [send(stream, texture), send(stream, phantom)]
    send(stream, spread_counts(rng, 256, config.BINS))
    send(stream, textured(rng, 200, config.BINS))  # padded at the idle timeout
    await tb.drain()
    await tb.write(ROW_PIXELS, config.ROW_MAX + 1)
    wide = send(stream, texture)
    await tb.drain()
    await tb.write(ROW_PIXELS, 16)

    tb.set_backpressure(0)
    await commit_modes(tb, calibration, False, charge_sharing=True)
    off = [send(stream, texture), send(stream, phantom)]
    await tb.drain()
    await tb.write(ROW_PIXELS, config.ROW_MAX + 1)
    on.append(wide)
    off.append(send(stream, texture))
    await tb.finish()
    views = views_out(tb)
    assert view_by_number(views, wide).summary & SUMMARY_ROW_WIDE, "the wide view lacks ROW_WIDE"
    for name, first, second in zip(("textured", "phantom", "wide"), on, off):
        moved = differing(views, first, second)
        tb.log.info("%s view: %d of 256 pixels differ without pile-up", name, moved)
        assert moved >= 128, f"only {moved} pixels of the {name} view changed with pile-up on"


# SPILLS PAST THE CLAMPS
# The clamp views are written as four-bin pixels and fitted to the build: a pixel is cut after
# BINS bins or repeats its last count, and the pixels that must sit in one rate segment are
# spread over the bins at that total.
def search(first, last, accept):
    for value in range(first, last):
        if accept(value):
            return value
    raise TestbenchError(f"no value in [{first}, {last}) meets the condition")


def fit(counts, bins):
    return (list(counts) + [counts[-1]] * bins)[:bins]


def at_total(total, weights, bins):
    """Counts of the given total shared by the weights fitted to the build, none above 65,535."""
    weights = fit(weights, bins)
    counts = [0] * bins
    open_bins = list(range(bins))
    left = total
    while left and open_bins:
        share = sum(weights[b] for b in open_bins)
        for b in list(open_bins):
            add = min(0xFFFF - counts[b], left * weights[b] // share)
            counts[b] += add
        left = total - sum(counts)
        open_bins = [b for b in open_bins if counts[b] < 0xFFFF]
        if left and all(left * weights[b] // share == 0 for b in open_bins):
            for b in open_bins[:left]:
                counts[b] += 1
            left = total - sum(counts)
    if left:
        raise TestbenchError(f"no pixel of {bins} bins holds a total of {total}")
    return counts


def positive_view(table, shift, bins):
    """Pixels for a table with k = 0.02 in segments 0 to 24, including the two counts of the
    review: (40000, 300, 50, 10) and a raw 65,000 lifted past 65,535."""
    def r(counts, b):
        return spill(counts, table, shift).sums[b]

    pixels = [fit(counts, bins) for counts in ([40000, 300, 50, 10], [65000, 20000, 1000, 100],
                                               [1000, 2000, 65000, 30000], [50000, 0, 0, 0],
                                               [0, 0, 0, 0], [3, 1, 0, 2])]
    for target in (65535, 65536, 65537):
        n0 = search(60000, 65536, lambda n: r(fit([n, 20000, 1000, 100], bins), 0) == target)
        pixels.append(fit([n0, 20000, 1000, 100], bins))
    for target in (-1, 0, 1):
        n1 = search(0, 2000, lambda n: r(fit([40000, n, 0, 0], bins), 1) == target)
        pixels.append(fit([40000, n1, 0, 0], bins))
    return pixels


def negative_view(table, shift, bins):
    """Pixels for a table with negative fractions, whose spills lift the bin above them."""
    def r(counts, b):
        return spill(counts, table, shift).sums[b]

    pixels = [fit(counts, bins) for counts in ([60000, 65000, 1000, 100], [30000, 0, 500, 0],
                                               [65535, 65535, 0, 0])]
    for target in (65535, 65536):
        n0 = search(0, 30000, lambda n: r(fit([n, 65000, 0, 0], bins), 1) == target)
        pixels.append(fit([n0, 65000, 0, 0], bins))
    return pixels


def clamp_tables(bins):
    """Tables of the clamp views; segments past 24 hold the saturating and extreme cases."""
    ramp_down = [(K_MIN + 50, K_MIN)] * (bins - 1)
    ramp_up = [(K_MAX - 100, K_MAX)] * (bins - 1)
    alternating = [(K_MIN, 0) if b % 2 == 0 else (K_MAX, 0) for b in range(bins - 1)]
    positive = constant_table([0.02] * (bins - 1),
                              {25: ramp_down, 26: alternating, 27: ramp_down, 28: ramp_up,
                               29: ramp_up, 30: ramp_up, 31: alternating})
    signs = [-0.05, 0.0, -0.3, 0.01, -0.2][: bins - 1]
    negative = constant_table(signs, {s: [(fraction(k), fraction(-k)) for k in signs]
                                      for s in range(20, 32)})
    by_dxf = [[(0, fraction(0.1 * (b + 1))) for b in range(bins - 1)] for _ in range(32)]
    by_dxf[1] = [(fraction(0.9), fraction(0.5))] * (bins - 1)
    by_dxf[2] = [(fraction(-0.9), fraction(-0.5))] * (bins - 1)
    return positive, negative, by_dxf


def extreme_pixels(bins):
    """Pixels in the segments of the extreme cases at RATE_SHIFT 12."""
    return [at_total(105_200, [60000, 45000, 100, 100], bins),  # segment 25, k = -1
            at_total(108_000, [40000, 40000, 20000, 8000], bins),  # segment 26, k of both signs at full size
            at_total(120_000, [50000, 30000, 20000, 20000], bins),  # segment 29, k saturates at the top
            at_total(28 << 12, [40000, 30000, 24688, 20000], bins),  # segment 28 at dx = 0
            [65000] * bins,  # the last segment, k of both signs at full size
            [65535] * bins]


def clamp_cases(bins):
    """(table, RATE_SHIFT, STARVE_MIN, SAT_LEVEL, pixels) of each clamp view."""
    positive, negative, by_dxf = clamp_tables(bins)
    return [(positive, 12, 1, 0xFFFF, positive_view(positive, 12, bins) + extreme_pixels(bins)),
            (negative, 12, 1, 0xFFFF, negative_view(negative, 12, bins)),
            (negative, 12, 300, 40000, negative_view(negative, 12, bins)
             + [fit(counts, bins) for counts in ([40000, 300, 50, 10], [65000, 20000, 1000, 100],
                                                 [39999, 299, 300, 40000])]),
            (by_dxf, 16, 1, 0xFFFF, [fit(counts, bins) for counts in (
                [40000, 30000, 20000, 10000], [65000, 64000, 1000, 0], [2000, 65000, 65000, 1000],
                [65535, 65535, 60000, 0], [65535, 65535, 65535, 1000])]),
            (positive, 0, 1, 0xFFFF, [fit(counts, bins) for counts in (
                [0, 0, 0, 0], [10, 5, 3, 1], [20, 0, 0, 11], [40000, 300, 50, 10])])]


def clamp_reach(bins, views):
    """How often the views of (table, RATE_SHIFT, STARVE_MIN, SAT_LEVEL, pixels) reach each case.
    Below three bins each bin meets one spill only and a sum stays below 2^17, so that case is
    asked for at three bins and more."""
    seen = {"top clamp below SAT_LEVEL": 0, "below 0": 0, "below 0 from counts above STARVE_MIN": 0,
            "exactly 65,535": 0, "exactly 0": 0, "k at the top": 0, "k at the bottom": 0,
            "segment clamp": 0}
    if bins >= 3:
        seen["above 2^17"] = 0
    for table, shift, starve_min, sat_level, pixels in views:
        for counts in pixels:
            result = spill(counts, table, shift)
            for n, s in zip(counts, result.sums):
                seen["top clamp below SAT_LEVEL"] += int(s > 0xFFFF and n < sat_level)
                seen["below 0"] += int(s < 0)
                seen["exactly 65,535"] += int(s == 0xFFFF)
                seen["exactly 0"] += int(s == 0)
                if bins >= 3:
                    seen["above 2^17"] += int(s >= 1 << 17)
            if any(result.below) and min(counts) >= starve_min:
                seen["below 0 from counts above STARVE_MIN"] += 1
            seen["k at the top"] += int(K_MAX in result.fractions)
            seen["k at the bottom"] += int(K_MIN in result.fractions)
            seen["segment clamp"] += int(sum(counts) >> shift > 31)
    return seen


@cocotb.test()
async def test_spill_clamps(dut):
    """Spills that drive a bin below 0 and above 65,535 at the build's BINS, with the flags of
    every pixel checked against a reading of the specification apart from the model, under a
    flat rate table so that the corrected count is r_b. Views: positive fractions with
    saturating and extreme segments, negative fractions, STARVE_MIN and SAT_LEVEL moved,
    fractions that grow with dxf at RATE_SHIFT 16 and RATE_SHIFT 0 with a truncated view."""
    seed = 703
    config = build_config(dut)
    bins = config.BINS
    calibration = cal.make(config, seed, degree=1, groups=1, bad=set())
    calibration.rate = cal.flat_rate()
    cases = clamp_cases(bins)
    tb, calibration, _ = await pileup_bench(dut, seed, table=cases[0][0], calibration=calibration)
    rng = np.random.default_rng(seed)
    stream = Stream(tb, calibration, seed)
    tb.set_backpressure(0.2, burst=6)

    sent = []
    loaded_table = cases[0][0]
    for index, (table, shift, starve_min, sat_level, pixels) in enumerate(cases):
        changes = {"rate_shift": shift, "starve_min": starve_min, "sat_level": sat_level}
        descriptors = [] if table is loaded_table else [pileup_descriptor(config, table)]
        if index:
            await tb.load(descriptors, params_with_modes(calibration, **changes))
        loaded_table = table
        count = 100 if index == len(cases) - 1 else 256
        fill = spread_counts(rng, count - len(pixels), bins) if count > len(pixels) else []
        view = list(pixels) + fill
        rng.shuffle(view)
        number = send(stream, view)
        sent.append((number, table, shift, starve_min, sat_level, view))
        await tb.drain()
    await tb.finish()

    views = views_out(tb)
    failures = []
    for number, table, shift, starve_min, sat_level, view in sent:
        beats = view_by_number(views, number).pixels
        for p, tdata in enumerate(beats):
            flags = (tdata >> (16 * config.MATERIALS)) & 0xFF
            if p >= len(view):
                if flags != FLAG_PADDED:
                    failures.append(f"view {number}, pad {p}: flags 0x{flags:02x}")
                continue
            counts = view[p]
            result = spill(counts, table, shift)
            expected = expected_flags(counts, table, shift, starve_min, sat_level)
            if flags & (FLAG_STARVED | FLAG_SATURATED) != expected:
                failures.append(f"view {number}, pixel {p} {counts}: flags 0x{flags:02x}, expected "
                                f"STARVED/SATURATED 0x{expected:x} (sums {result.sums})")
    seen = clamp_reach(bins, [(table, shift, starve_min, sat_level, view)
                              for _, table, shift, starve_min, sat_level, view in sent])
    for failure in failures[:20]:
        tb.log.error("%s", failure)
    tb.log.info("clamp cases at %d bins: %s", bins,
                ", ".join(f"{name} {count}" for name, count in seen.items()))
    assert not failures, f"{len(failures)} pixels with wrong flags, first: {failures[0]}"
    missing = [name for name, count in seen.items() if not count]
    assert not missing, f"the stimulus reached no case of {missing}"


# MODE CHANGES UNDER BACKPRESSURE
async def set_timeout(tb, cycles):
    await tb.write(VIEW_CLOSE_TIMEOUT, cycles)
    tb.view_timeout = cycles


async def list_pending(tb, calibration, pileup):
    """A parameter-only list that ends while a view is active, so its commit waits."""
    await start_pending_list(tb, [], params_with_modes(calibration, pileup))


async def hand_over(tb, stream, tail, pixels, stall):
    """With the output stalled, the withheld tail of the open view and then the next view. The
    stall lasts until the next header has been accepted and stall cycles more, so that the
    pixels of both views meet in the pipeline; the output then resumes under backpressure."""
    tb.set_backpressure(0)
    tb.sink.pause = True
    headers = len(tb.header_cycles)
    for counts in tail:
        tb.send_beat(tb.pixel_word(counts), 0)
    number = send(stream, pixels)
    for _ in range(4 * stall):
        if len(tb.header_cycles) > headers:
            break
        await tb.cycles(1)
    await tb.cycles(stall)
    tb.sink.pause = False
    tb.set_backpressure(0.4, burst=12)
    return number


@cocotb.test()
async def test_mode_toggle_backpressure(dut):
    """Views A, B and C back to back under output backpressure, with a commit that turns
    pile-up on between A and B and one that turns it off between B and C. Each commit waits
    while the last 16 pixels of the view before are withheld. They are then sent with the
    output stalled and the next view behind them, so that pixels of one mode fill the pipeline
    when the first pixel of the other arrives."""
    seed = 704
    tb, calibration, _ = await pileup_bench(dut, seed, pileup=False)
    rng = np.random.default_rng(seed)
    stream = Stream(tb, calibration, seed)
    send(stream, stream.pixels(256))
    await tb.drain()
    await set_timeout(tb, 20_000)

    a, b, c = stream.pixels(256), spread_counts(rng, 256, tb.config.BINS), stream.pixels(256)
    hold = 16
    stall = 48 * 3 * tb.config.BINS
    tb.set_backpressure(0.4, burst=12)
    number_a = send(stream, a[:-hold])
    await tb.wait_input_sent()
    await list_pending(tb, calibration, True)
    number_b = await hand_over(tb, stream, a[-hold:], b[:-hold], stall)
    await tb.wait_input_sent()
    await list_pending(tb, calibration, False)
    number_c = await hand_over(tb, stream, b[-hold:], c, stall)
    await tb.wait_input_sent()
    await set_timeout(tb, 2000)
    await tb.drain()

    views = views_out(tb)
    marks = [new_calibration(views, n) for n in (number_a, number_b, number_c)]
    assert marks == [False, True, True], f"NEW_CALIBRATION of views A, B and C: {marks}"
    assert await tb.read(ACTIVE_MODES) == 0
    headers = {tdata & 0xFFFFFFFF: cycle for cycle, tuser, tdata in tb.accepted_log if tuser}
    for name, number, earlier in (("B", number_b, 512), ("C", number_c, 768)):
        left = sum(1 for cycle in tb.pixel_cycles if cycle < headers[number])
        tb.log.info("header of view %s: %d pixels of the views before it in flight", name,
                    earlier - left)
        assert earlier - left >= 8, f"only {earlier - left} earlier pixels in flight at the header " \
            f"of view {name}"

    # twins in the other mode
    tb.set_backpressure(0)
    twin_b = send(stream, b)
    await tb.drain()
    await commit_modes(tb, calibration, True)
    twin_a, twin_c = send(stream, a), send(stream, c)
    await tb.finish()
    views = views_out(tb)
    pairs = (("A", number_a, twin_a), ("B", number_b, twin_b), ("C", number_c, twin_c))
    for name, first, second in pairs:
        moved = differing(views, first, second)
        tb.log.info("view %s: %d of 256 pixels differ from its twin in the other mode", name, moved)
        assert moved >= 128, f"view {name} differs from its twin in only {moved} pixels"


# RELOAD UNDER TRAFFIC
async def reload_while_streaming(tb, stream, descriptors, params, active, stable):
    """START a list, keep views flowing until its commit, and poll LOADED meanwhile. The bits of
    the active copies must stay as they were; returns whether the other PILEUP copy was seen
    clear."""
    commits = await tb.start_list(descriptors, params)
    cleared = False
    for _ in range(4000):
        if tb.commits_seen > commits:
            break
        if tb.source.count() < 256:
            stream.view(256)
        value = await tb.read(LOADED, check=False)
        if value & stable != stable:
            raise TestbenchError(f"LOADED 0x{value:04x} during a PILEUP reload, the active copies "
                                 f"0x{stable:04x} must stay loaded")
        cleared |= not value >> (8 * (1 - active) + PILEUP) & 1
        await tb.cycles(24)
    else:
        raise TestbenchError("the reload never committed")
    return cleared


@cocotb.test()
async def test_reload_under_traffic(dut):
    """PILEUP reloads while views with pile-up on stream under backpressure: a good reload, one
    aborted by a CRC error, which must leave the other copy not loaded, and a good one again.
    Views before a commit use the old coefficients and views after it the new ones."""
    seed = 705
    config = build_config(dut)
    tables = [plausible_table(config, seed), plausible_table(config, seed + 1, scale=3.0),
              strong_table(config, seed)]
    tb, calibration, _ = await pileup_bench(dut, seed, table=tables[0], max_cycles=900_000)
    stream = Stream(tb, calibration, seed)
    params = params_with_modes(calibration)
    loaded = await tb.read(LOADED)
    check_loaded(loaded, {RATE: 1, AIR: 1, BAD: 1, MAP: 1, PILEUP: 1})
    (active,) = loaded_copies(loaded, PILEUP)
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.2, burst=6)
    stream.view(256)

    cleared = []
    stable = loaded & ~(1 << (8 * (1 - active) + PILEUP))
    cleared.append(await reload_while_streaming(tb, stream, [pileup_descriptor(config, tables[1])],
                                                params, active, stable))
    for _ in range(2):
        stream.view(256)
    await tb.wait_list_end()
    loaded = await tb.read(LOADED)
    check_loaded(loaded, {RATE: 1, AIR: 1, BAD: 1, MAP: 1, PILEUP: 2})
    active = 1 - active

    # an aborted reload leaves the other copy not loaded and the views on the active one
    for _ in range(2):
        stream.view(256)
    bad = pileup_descriptor(config, tables[2], crc=0x1234_5678)
    await refused(tb, [bad], params, ERR_CRC, 0)
    loaded = await tb.read(LOADED)
    check_loaded(loaded, {PILEUP: 1})
    if loaded_copies(loaded, PILEUP) != [active]:
        raise TestbenchError(f"LOADED 0x{loaded:04x} after the aborted reload, copy {active} is active")
    stable = loaded
    cleared.append(await reload_while_streaming(tb, stream, [pileup_descriptor(config, tables[2])],
                                                params, active, stable))
    for _ in range(2):
        stream.view(256)
    await tb.wait_list_end()
    loaded = await tb.read(LOADED)
    check_loaded(loaded, {PILEUP: 2})
    await tb.finish()

    views = views_out(tb)
    marked = sum(1 for view in views if view.summary & SUMMARY_NEW_CALIBRATION)
    short = [view.number for view in views if len(view.pixels) != 256 or view.received != 256]
    tb.log.info("%d views, %d marked NEW_CALIBRATION for %d commits; other copy seen clear during "
                "the reloads: %s", len(views), marked, tb.commits_seen, cleared)
    assert not short, f"views {short} lost or gained pixels"
    assert marked == tb.commits_seen, \
        f"{marked} views carry NEW_CALIBRATION for {tb.commits_seen} commits"


# REFUSED LIST
@cocotb.test()
async def test_refused_list(dut):
    """The first list after reset loads every table but PILEUP with pile-up off and commits.
    A list that enables pile-up and loads only AIR is then refused with MODE_TABLE at index
    DESC_COUNT and LOAD_ERROR, and views before and after it run in the old epoch, new AIR
    unused. A quiesced list and an empty list that enable pile-up are refused the same way,
    and a list with PILEUP then commits."""
    seed = 706
    config = build_config(dut)
    tb = PileupTestbench(dut, seed=seed, config=config, max_cycles=900_000)
    await tb.start()
    calibration = cal.make(config, seed, degree=1, groups=2)
    table = plausible_table(config, seed)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await accepted(tb, cal.table_list(calibration), params_with_modes(calibration, False))
    loaded = await tb.read(LOADED)
    check_loaded(loaded, {RATE: 1, AIR: 1, BAD: 1, MAP: 1, PILEUP: 0})
    stream = Stream(tb, calibration, seed)
    tb.set_backpressure(0.2, burst=4)
    before = stream.pixels(256)
    send(stream, before)
    send(stream, stream.pixels(256))

    air = shifted_air(config, calibration, 300)
    await refused(tb, [air], params_with_modes(calibration), ERR_MODE_TABLE, 1)
    assert await tb.read(ACTIVE_MODES) == 0
    await tb.check_registers([LOADED, STATUS])
    send(stream, before)
    send(stream, stream.pixels(256))
    await tb.drain()

    await refused(tb, [shifted_air(config, calibration, -200)], params_with_modes(calibration),
                  ERR_MODE_TABLE, 1, quiesce=True)
    await refused(tb, [], params_with_modes(calibration, charge_sharing=True), ERR_MODE_TABLE, 0)
    await tb.check_registers([LOADED, ACTIVE_MODES])
    send(stream, before)
    await tb.drain()

    await accepted(tb, [pileup_descriptor(config, table)], params_with_modes(calibration))
    assert await tb.read(ACTIVE_MODES) == MODE_PILEUP
    loaded = await tb.read(LOADED)
    check_loaded(loaded, {RATE: 1, PILEUP: 1})
    after = send(stream, before)
    send(stream, stream.pixels(256))
    await tb.finish()
    views = views_out(tb)
    first = views[0].number
    unchanged = [differing(views, first, first + k) for k in (2, 4)]
    assert unchanged == [0, 0], f"the refused lists changed the views of the old epoch: {unchanged}"
    moved = differing(views, first, after)
    assert moved >= 128, f"only {moved} pixels changed once pile-up was committed"


@cocotb.test()
async def test_loaded_copies(dut):
    """The order of the end-of-list checks and the copy that MODE_TABLE looks at, after reset:
    INCOMPLETE and INVALID come before MODE_TABLE. A PILEUP descriptor refused with LENGTH
    leaves the other copy loaded, and one aborted by its CRC leaves it not loaded; a list that
    keeps the active copy then commits with pile-up on, and a quiesced list whose verify pass
    reads a good PILEUP image commits into the copy that was not loaded."""
    seed = 707
    config = build_config(dut)
    tb = PileupTestbench(dut, seed=seed, config=config, max_cycles=900_000)
    await tb.start()
    calibration = cal.make(config, seed, degree=1, groups=1)
    (group,) = cal.groups_of(calibration)
    other = (group + 1) % config.GROUPS
    tables = [plausible_table(config, seed), plausible_table(config, seed + 1, scale=2.0)]
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    images = calibration.images()
    on = params_with_modes(calibration)
    copy_tables = [Descriptor(kind, images[kind]) for kind in (RATE, AIR, BAD, MAP)]
    stray_map = Descriptor(MAP, bytes([other]) * config.PIXELS_MAX)

    await refused(tb, copy_tables[:2], on, ERR_INCOMPLETE, 2)
    await refused(tb, copy_tables[:3] + [stray_map], on, ERR_INVALID, 4)
    await refused(tb, cal.table_list(calibration), on, ERR_MODE_TABLE, 5)
    await tb.check_registers([LOADED, ACTIVE_MODES, STATUS])
    await accepted(tb, full_list(calibration, tables[0]), on)
    (first_copy,) = loaded_copies(await tb.read(LOADED), PILEUP)
    stream = Stream(tb, calibration, seed)
    pixels = stream.pixels(256)
    send(stream, pixels)
    await tb.drain()

    # a PILEUP reload refused before its image is read keeps the other copy loaded, one aborted
    # by its CRC does not, and pile-up then goes on over the active copy
    await accepted(tb, [pileup_descriptor(config, tables[1])], on)
    check_loaded(await tb.read(LOADED), {PILEUP: 2})
    await refused(tb, [pileup_descriptor(config, tables[0], length=8)], on, ERR_LENGTH, 0)
    check_loaded(await tb.read(LOADED), {PILEUP: 2})
    await refused(tb, [pileup_descriptor(config, tables[0], crc=0)], on, ERR_CRC, 0)
    loaded = await tb.read(LOADED)
    if loaded_copies(loaded, PILEUP) != [1 - first_copy]:
        raise TestbenchError(f"LOADED 0x{loaded:04x} after the aborted reload of PILEUP copy "
                             f"{first_copy}")
    await accepted(tb, [shifted_air(config, calibration, 100)], on)
    send(stream, pixels)
    await tb.drain()

    # the copy left by the abort, reloaded by a quiesced list
    await accepted(tb, [pileup_descriptor(config, tables[0])], on, quiesce=True)
    loaded = await tb.read(LOADED)
    check_loaded(loaded, {PILEUP: 2})
    send(stream, pixels)
    await tb.finish()


# ACCURACY
@cocotb.test()
async def test_accuracy(dut):
    """Degree 3 with pile-up on: outputs within 2 LSB of the float64 polynomial on the same x,
    where x is the line integral that the model predicts for the beat."""
    seed = 29
    degree = 3
    config = build_config(dut)
    calibration = cal.make(config, seed, degree=degree, groups=1, bad=set())
    tb, calibration, _ = await pileup_bench(dut, seed, calibration=calibration)
    stream = Stream(tb, calibration, seed)

    predicted = record_predictions(tb)

    # deep line integrals, starved bins, and a brighter view for larger spills
    rng = np.random.default_rng(seed)
    views = []
    for ratio in (1.0, 1.0, 1.4):
        pixels = deepen(rng, stream.pixels(256, flux_ratio=ratio), config.BINS)
        views.append((pixels, int(round(stream.flux_ref * ratio))))
        send(stream, pixels, flux_ratio=ratio)
    await tb.finish()

    check_mode_accuracy(tb, calibration, degree, predicted, views, "pile-up", "pileup")


# THROUGHPUT
def throughput_degree(config):
    """Degree 3, or at a build whose lanes would set the rate at degree 3 with both modes on,
    the highest degree at which the front end sets it."""
    chosen = os.environ.get("PMD_THROUGHPUT_DEGREE")
    if chosen:
        return int(chosen)
    front_end = front_end_cycles(config, MODE_PILEUP)
    return max(d for d in range(1, min(3, config.MAX_DEGREE) + 1)
               if d == 1 or config.rounds(d) <= front_end + 2)


@cocotb.test()
async def test_throughput(dut):
    """Views back to back with both modes on and rows of ROW_MAX, timed over view 2 at the input
    and the output; then the short view again with charge sharing alone, which must differ.
    The views are full at the default build, where the requirement applies, and of 1,024
    pixels at the others, where the specification's bound holds all the same."""
    seed = 57
    config = build_config(dut)
    degree = throughput_degree(config)
    calibration = cal.make(config, seed, degree=degree, groups=4)
    pixels = config.PIXELS_MAX if config == Config() else min(config.PIXELS_MAX, 1024)
    tb, calibration, _ = await pileup_bench(dut, seed, charge_sharing=True, ppv=pixels,
                                            row=config.ROW_MAX, timeout=4000, max_cycles=1_200_000,
                                            calibration=calibration)
    stream = Stream(tb, calibration, seed)
    tail = textured(np.random.default_rng(seed), 16, config.BINS, 4000, 30000)
    stream.view(pixels)
    stream.view(pixels)
    on = send(stream, tail)
    await tb.drain()
    headers = tb.header_cycles[-3:]
    trailers = tb.trailer_cycles[-3:]

    await commit_modes(tb, calibration, False, charge_sharing=True)
    off = send(stream, tail)
    await tb.finish()

    cycles_in = headers[2] - headers[1]
    cycles_out = trailers[1] - trailers[0]
    front_end = front_end_cycles(config, MODE_PILEUP | MODE_CHARGE_SHARING)
    limit = specified_view_cycles(config, degree, pixels, front_end=front_end)
    requirement = config == Config() and degree == TARGET_DEGREE
    if requirement:
        limit = min(limit, TARGET_CYCLES_PER_PIXEL * pixels)
    tb.log.info("both modes, degree %d, F %d: %.4f cycles a pixel between headers, %.4f between "
                "trailers (limit %.4f, %s)", degree, front_end, cycles_in / pixels,
                cycles_out / pixels, limit / pixels, "requirement" if requirement else "specification")
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "throughput.txt"), "w") as handle:
            handle.write(f"degree {degree} charge_sharing 1 pileup 1 cycles_per_pixel "
                         f"{cycles_in / pixels:.4f} output_cycles_per_pixel {cycles_out / pixels:.4f} "
                         f"limit {limit / pixels:.4f}\n")

    moved = differing(views_out(tb), on, off)
    tb.log.info("%d of %d pixels of the short view differ without pile-up", moved, len(tail))
    assert moved >= len(tail) // 2, f"only {moved} of {len(tail)} pixels changed with pile-up on"
    for name, cycles in (("input", cycles_in), ("output", cycles_out)):
        assert cycles <= limit, \
            f"{cycles / pixels:.4f} cycles a pixel at the {name}, limit {limit / pixels:.4f}"


# SOAK
@dataclasses.dataclass
class PileupSetup(Setup):
    pileup: bool = False  # the active epoch's PILEUP copy is loaded


class PileupSoak(NeighbourSoak):
    """The charge-sharing soak with PILEUP in some lists and pile-up on in most. A list that
    enables pile-up while the PILEUP copy it would select is not loaded must be refused."""

    def prepare(self):
        super().prepare()
        self.pileup_tables = [plausible_table(self.cfg, self.seed),
                              plausible_table(self.cfg, self.seed + 1, scale=3.0),
                              strong_table(self.cfg, self.seed)]

    def with_pileup(self, plan, setup, refusal=True, chance=0.35):
        """Adds a PILEUP descriptor to some lists and the mode to most, and sets the outcome."""
        if plan is None:
            return None
        rng = self.rng
        loads = plan.base is None and rng.random() < chance
        if loads:
            last = len(plan.descriptors) - (1 if plan.error else 0)
            table = rng.choice(self.pileup_tables)
            plan.descriptors.insert(rng.randint(0, last), pileup_descriptor(self.cfg, table))
        ready = loads or getattr(setup, "pileup", False)
        on = rng.random() < 0.75 and (ready or refusal)
        plan.params["modes"] = plan.params["modes"] & MODE_CHARGE_SHARING | (MODE_PILEUP if on else 0)
        if plan.error:
            return plan
        if on and not ready:
            plan.error = ERR_MODE_TABLE
            plan.name = f"refused {plan.name}"
            plan.setup = setup
            return plan
        fields = {field.name: getattr(plan.setup, field.name) for field in dataclasses.fields(Setup)}
        plan.setup = PileupSetup(**fields, pileup=ready)
        if on:
            plan.name = f"{plan.name} with pile-up"
        return plan

    def plan_full(self, active=None):
        # after LOST the active set's PILEUP copy stays loaded
        return self.with_pileup(super().plan_full(active), active or Setup(), refusal=False,
                                chance=0.7)

    def plan_reload(self, setup, valid):
        return self.with_pileup(super().plan_reload(setup, valid), setup)

    def plan_map_only(self, setup, valid):
        return self.with_pileup(super().plan_map_only(setup, valid), setup)

    def plan_degree(self, setup, valid):
        return self.with_pileup(super().plan_degree(setup, valid), setup)

    def plan_quiesced(self, setup, valid):
        return self.with_pileup(super().plan_quiesced(setup, valid), setup)

    def plan_failing(self, setup, valid):
        return self.with_pileup(super().plan_failing(setup, valid), setup)

    async def start(self, plan):
        if plan.name.endswith("with pile-up"):
            self.note("list with pile-up")
        elif plan.name.startswith("refused"):
            self.note("refused for PILEUP")
        await super().start(plan)

    async def quiet_reads(self):
        await super().quiet_reads()
        await self.tb.read(LOADED)

    def report(self):
        super().report()
        assert self.counts.get("list with pile-up"), "the soak committed no list with pile-up on"
        if not self.counts.get("refused for PILEUP"):
            self.tb.log.warning("the soak drew no list refused with MODE_TABLE")


@cocotb.test()
async def test_soak_default(dut):
    await mode_soak(dut, PileupSoak, 801, "default")


@cocotb.test()
async def test_soak_bins2(dut):
    await mode_soak(dut, PileupSoak, 812, "bins2")


@cocotb.test()
async def test_soak_bins6(dut):
    await mode_soak(dut, PileupSoak, 803, "bins6")
