import os
import random

import cocotb
import numpy as np

import calibration as cal
from binning_stimulus import MODE_BINNING, SUMMARY_NEW_CALIBRATION, check_modes, frame
from compress_stimulus import (COMPRESS_LENGTH, COMPRESS_VIEW, MODE_COMPRESS, SUMMARY_COMPRESSED,
                               CompressLog, Scenes, Sender, Sent, assert_streams,
                               bits_per_pixel, check_example, check_sent,
                               check_twins, code_bits, compress_bench, compress_params,
                               offline_model, offline_view, report)
from drift_stimulus import ALL_MODES, MODE_DRIFT, DriftMixin, Scene, air_descriptor
from neighbour_stimulus import MODES, build_config
from pileup_stimulus import full_list, plausible_table, spread_counts, start_pending_list
from pmd_model import Config
from pmd_tb import (ACTIVE_MODES, IRQ_COMMIT_DONE, IRQ_ENABLE, MODE_CHARGE_SHARING, MODE_PILEUP,
                    PIXEL_COUNT, PIXELS_PER_VIEW, STAT_FLAG_COUNT, STAT_MIN, STAT_SUMMARY,
                    STAT_VIEW, VIEW_CLOSE_TIMEOUT, TestbenchError)
from test_binning import BinningSoak, binned_view_cycles
from test_neighbour import wait_until
from test_pileup import throughput_degree
from test_resets import (Access, ResetTestbench, check_reset_values, hold_arready_in_reset, pulse,
                         quiet_after_reset)
from test_resets import report as report_resets
from test_soak import soak
from test_throughput import (TARGET_CYCLES_PER_PIXEL, TARGET_DEGREE, front_end_cycles,
                             specified_view_cycles)


# CHECKS
async def check_totals(tb, log, streams):
    """PIXEL_COUNT, the length registers and the STAT snapshot after every view has left, against
    the views seen since the last reset."""
    views = [view for view in streams.views if view.segment == len(log.cuts)]
    failures = []
    pixels = sum(len(view.plain) for view in views)
    count = await tb.read(PIXEL_COUNT)
    if count != pixels:
        failures.append(f"PIXEL_COUNT {count}, {pixels} pixels sent since the reset")
    compressed = [view for view in views if view.compressed]
    if compressed:
        last = compressed[-1]
        pair = (await tb.read(COMPRESS_VIEW), await tb.read(COMPRESS_LENGTH))
        if pair != (last.number, last.decoded.bits):
            failures.append(f"COMPRESS_VIEW and COMPRESS_LENGTH read {pair}, the last compressed "
                            f"view is {last.number} with {last.decoded.bits} code bits")
    if views:
        last = views[-1]
        stat = (await tb.read(STAT_VIEW), await tb.read(STAT_SUMMARY))
        expected = (last.number, last.summary & ~SUMMARY_COMPRESSED | last.received << 16)
        if stat != expected:
            failures.append(f"STAT_VIEW and STAT_SUMMARY read {[hex(v) for v in stat]}, the last "
                            f"trailer gives {[hex(v) for v in expected]}")
    return failures


async def conclude(bench, least=1, twins=(), what="compressed and plain twins"):
    """Drain, decode every compressed view, and hold the views against what was sent."""
    tb = bench.tb
    await tb.finish()
    streams = assert_streams(tb, bench.log, least)
    failures = check_sent(streams, bench.sender.sent, tb.config.MATERIALS)
    failures += check_twins(streams, list(twins), what)
    failures += await check_totals(tb, bench.log, streams)
    tb.flush_events()
    report(tb, failures, "view checks")
    return streams


def binning_in_effect(config, modes, row):
    return bool(modes & MODE_BINNING) and row <= config.ROW_MAX


# COMPRESSION ALONE
@cocotb.test()
async def test_alone(dut):
    """Degree 3, rows of 64: a step wedge, the phantom, texture, full-range noise, a truncated and
    an overlong view, compressed under input gaps and backpressure, and the same views without
    compression, which must equal their decoded twins. A view compressed after them must leave
    the length registers to it alone. The bits a pixel of the wedge and the phantom are the
    figures of this run."""
    seed = 1101
    failures = check_example()
    ppv, row = 256, 64
    config = build_config(dut)
    physical = cal.make(config, seed, degree=3, groups=2)
    bench = await compress_bench(dut, seed, ppv=ppv, row=row, physical=physical)
    tb, scenes = bench.tb, bench.scenes
    report(tb, failures, "worked example checks")
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.3, burst=8)
    shapes = [scenes.wedge(ppv, row), scenes.phantom(ppv), scenes.textured(ppv), scenes.noise(ppv),
              scenes.phantom(190), scenes.phantom(ppv + 12)]
    first = [bench.send(pixels) for pixels in shapes]
    await tb.drain()
    await bench.commit(0)
    second = [bench.send(pixels, compressed=False) for pixels in shapes]
    await tb.drain()
    await bench.commit(MODE_COMPRESS)
    again = bench.send(shapes[1])
    streams = await conclude(bench, least=7, twins=[*zip(first, second), (again, second[1])])

    wedge, wedge_beats = bits_per_pixel(streams, [first[0]])
    phantom, phantom_beats = bits_per_pixel(streams, [first[1]])
    names = ("step wedge", "phantom", "texture", "noise", "truncated", "overlong")
    for name, number in zip(names, first):
        bits, beats = bits_per_pixel(streams, [number])
        tb.log.info("compress.alone: %s view %d, %.3f code bits a pixel, %.4f data beats a pixel",
                    name, number, bits, beats)
    width = config.out_width
    tb.log.info("compress.alone figure: %.3f code bits a pixel on the step wedge and %.3f on the "
                "phantom (plain %d bits a pixel), %.4f and %.4f data beats a pixel", wedge, phantom,
                width, wedge_beats, phantom_beats)
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "compress.txt"), "w") as handle:
            handle.write(f"degree 3 width {width} wedge_bits_per_pixel {wedge:.3f} "
                         f"phantom_bits_per_pixel {phantom:.3f} wedge_beats_per_pixel "
                         f"{wedge_beats:.4f} phantom_beats_per_pixel {phantom_beats:.4f}\n")


# COMPRESSION WITH THE OTHER MODES
async def with_modes(dut, seed, modes, make_views, ppv=256, row=16, bad=None, drift=(2, 2, 3)):
    """Views with the modes and compression, then the same views with compression off. A list
    that loads AIR comes between the two runs when drift is on, so that both start from cleared
    estimates. Every compressed view must decode to its plain twin."""
    config = build_config(dut)
    bench = await compress_bench(dut, seed, ppv=ppv, row=row, modes=modes | MODE_COMPRESS,
                                 drift=drift, bad=bad)
    tb = bench.tb
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.3, burst=8)
    shapes = make_views(bench)
    binned = binning_in_effect(config, modes, row)
    first = [bench.send(pixels, binned=binned) for pixels in shapes]
    await tb.drain()
    tb.set_backpressure(0.1, burst=3)
    descriptors = [air_descriptor(bench.tables)] if modes & MODE_DRIFT else []
    await bench.commit(modes, descriptors, drift=drift)
    second = [bench.send(pixels, binned=binned, compressed=False) for pixels in shapes]
    return await conclude(bench, least=len(shapes), twins=zip(first, second))


@cocotb.test()
async def test_with_charge_sharing(dut):
    """Charge sharing in rows of 16: phantom, texture and a truncated view."""
    def make(bench):
        scenes = bench.scenes
        return [scenes.phantom(256), scenes.textured(256, 2000, 30000), scenes.phantom(256),
                scenes.phantom(200)]

    await with_modes(dut, 1102, MODE_CHARGE_SHARING, make)


@cocotb.test()
async def test_with_pileup(dut):
    """Pile-up correction over phantom views and totals spread over every rate segment."""
    def make(bench):
        rng = np.random.default_rng(1103)
        scenes = bench.scenes
        return [scenes.phantom(256), spread_counts(rng, 256, bench.tb.config.BINS),
                scenes.phantom(256), scenes.phantom(181)]

    await with_modes(dut, 1103, MODE_PILEUP, make)


@cocotb.test()
async def test_with_binning(dut):
    """Binning in rows of 16 with bad pixels and a truncated view, one beat a block."""
    def make(bench):
        scenes = bench.scenes
        return [scenes.phantom(256), scenes.textured(256), scenes.phantom(256), scenes.phantom(170)]

    await with_modes(dut, 1104, MODE_BINNING, make, bad={3, 17, 18, 40, 41, 56, 57, 200})


@cocotb.test()
async def test_with_drift(dut):
    """Drift tracking with air columns at each end of rows of 16, at three levels."""
    def make(bench):
        scene = Scene(bench.tb, bench.physical, 1105)
        return [scene.pixels(256, 16, (2, 2), level) for level in (1.06, 1.05, 0.95)] \
            + [scene.pixels(190, 16, (2, 2), 0.95)]

    await with_modes(dut, 1105, MODE_DRIFT, make)


@cocotb.test()
async def test_all_modes(dut):
    """Every mode on in rows of 15 with bad pixels, so that each block row ends in a block of
    one column."""
    ppv, row = 240, 15
    bad = {0, 14, 15, 29, 31, 46, 60, 61, 75, 76, 120, 121, 135, 136, 199}

    def make(bench):
        scene = Scene(bench.tb, bench.physical, 1106)
        return [scene.pixels(ppv, row, (4, 4), 1.05), scene.textured(ppv, 2000, 30000),
                scene.pixels(ppv, row, (4, 4), 0.96), scene.pixels(100, row, (4, 4), 0.96)]

    await with_modes(dut, 1106, ALL_MODES, make, ppv=ppv, row=row, bad=bad)


# BINNING WITH ODD ROWS
@cocotb.test()
async def test_binning_odd_rows(dut):
    """Binning and compression with odd ROW_PIXELS, so that each block row ends in a block of
    one column: rows of 15 over 16 rows, rows of 17 over 15 rows (an odd block row at the end),
    rows of 7 with a short last row, and a truncated view in rows of 17. Each view field must
    give ceil(ROW_PIXELS / 2) blocks a row. The same views then run without compression."""
    seed = 1107
    shapes = [(240, 15, 240), (255, 17, 255), (100, 7, 100), (255, 17, 140)]
    bench = await compress_bench(dut, seed, ppv=240, row=15, modes=MODE_BINNING | MODE_COMPRESS)
    tb, scenes = bench.tb, bench.scenes
    tb.set_backpressure(0.3, burst=8)
    pixel_sets = [scenes.phantom(sent) for _, _, sent in shapes]
    runs = []
    for compressed in (True, False):
        if not compressed:
            await bench.commit(MODE_BINNING)
        numbers = []
        for (ppv, row, _), pixels in zip(shapes, pixel_sets):
            await bench.set_view(ppv, row)
            numbers.append(bench.send(pixels, binned=True, compressed=compressed))
            await tb.drain()
        runs.append(numbers)
    streams = await conclude(bench, least=len(shapes), twins=zip(*runs))
    for number, (ppv, row, _) in zip(runs[0], shapes):
        tb.log.info("view %d: rows of %d, %d blocks a row, %d code bits", number, row,
                    frame(ppv, row)[0], streams.by_number(number).decoded.bits)


# ROWS REWRITTEN BEFORE THE FIRST OUTPUT BEAT
async def rewrite_run(bench, pixel_sets, compressed):
    """Views N (binned, rows of 16), N + 1 (rows of 2 * ROW_MAX, so ROW_WIDE and unbinned), N + 2
    (binned, 192 pixels in rows of 64) and N + 3 (binned, rows of 16). The shape of each view
    after N is written once the header before it has been accepted. For N + 2 and N + 3 the
    output is stalled from that header until both writes are done, so they land before the
    first output beat of the view before. Returns the view numbers."""
    tb = bench.tb
    config = tb.config
    wide = 2 * config.ROW_MAX
    shapes = [(256, 16, True, False), (256, wide, False, True), (192, 64, True, False),
              (256, 16, True, False)]
    await bench.set_view(*shapes[0][:2])
    headers = len(tb.header_cycles)
    numbers = []
    for index, ((ppv, row, binned, is_wide), pixels) in enumerate(zip(shapes, pixel_sets)):
        if index:
            await wait_until(tb, lambda: len(tb.header_cycles) >= headers + index,
                             f"header of view {numbers[-1]}", limit=200_000)
            header = tb.header_cycles[headers + index - 1]
            if index >= 2:
                tb.set_backpressure(0)
                tb.sink.pause = True
            await bench.set_view(ppv, row)
            if index >= 2:
                left = [cycle for cycle in tb.trailer_cycles if cycle > header]
                if left:
                    raise TestbenchError(f"stimulus: a trailer left at cycle {left[0]}, after the "
                                         f"header of view {numbers[-1]} at {header} and before "
                                         f"the shape of the next view was written")
                tb.sink.pause = False
                tb.set_backpressure(0.3, burst=8)
        numbers.append(bench.send(pixels, ppv, row, binned=binned, compressed=compressed,
                                  wide=is_wide))
    await tb.drain()
    return numbers


@cocotb.test()
async def test_row_pixels_rewrite(dut):
    """Binning and compression on. ROW_PIXELS and PIXELS_PER_VIEW are rewritten between the
    header of a view and its first output beat: a ROW_WIDE view of rows of 2 * ROW_MAX between
    binned views, with the next view's rows of 64 and 192 pixels written before the wide view
    leaves. Each view must keep the rows and pixel count sampled at its header, which its view
    field shows, and decode to the beats of the same run with compression off."""
    seed = 1108
    bench = await compress_bench(dut, seed, ppv=256, row=16, modes=MODE_BINNING | MODE_COMPRESS,
                                 timeout=500)
    tb, scenes = bench.tb, bench.scenes
    pixel_sets = [scenes.phantom(256), scenes.textured(256), scenes.phantom(192),
                  scenes.phantom(256)]
    tb.set_backpressure(0.3, burst=8)
    first = await rewrite_run(bench, pixel_sets, True)
    await bench.commit(MODE_BINNING)
    second = await rewrite_run(bench, pixel_sets, False)
    streams = await conclude(bench, least=4, twins=zip(first, second))
    wide = streams.by_number(first[1]).decoded
    tb.log.info("ROW_WIDE view %d: view field gives %d pixels in rows of %d", first[1],
                wide.pixels, wide.first_row)


# SHORT, LONG AND IDLE-CLOSED VIEWS
async def short_run(bench, pixel_sets, compressed):
    """A view truncated by the next header, an overlong view, a header alone, a view closed by
    the idle timeout, a one-pixel view and a one-pixel view left empty, and 750 of 1,024 pixels
    closed by the idle timeout."""
    tb = bench.tb
    numbers = []
    await bench.set_view(256, 16)
    for pixels in pixel_sets[:4]:
        numbers.append(bench.send(pixels, compressed=compressed))
    await tb.drain()
    await bench.set_view(1, 16)
    for pixels in pixel_sets[4:6]:
        numbers.append(bench.send(pixels, compressed=compressed))
    await tb.drain()
    if tb.config.PIXELS_MAX >= 1024:
        await bench.set_view(1024, 64)
        numbers.append(bench.send(pixel_sets[6], compressed=compressed))
        await tb.drain()
    return numbers


@cocotb.test()
async def test_short_views(dut):
    """Truncated, overlong, empty and idle-closed views with compression, and a view of 1,024
    pixels of which 750 arrive, so that 274 pads follow and k falls to 0. Every view is decoded
    from its own beats, its pads must decode as pads, and the same views without compression
    must give the decoded beats."""
    seed = 1109
    bench = await compress_bench(dut, seed, ppv=256, row=16, timeout=500, max_cycles=900_000)
    tb, scenes = bench.tb, bench.scenes
    tb.set_backpressure(0.3, burst=8)
    pixel_sets = [scenes.phantom(180), scenes.phantom(276), [], scenes.phantom(100),
                  scenes.phantom(1), [], scenes.phantom(750)]
    first = await short_run(bench, pixel_sets, True)
    await bench.commit(0)
    second = await short_run(bench, pixel_sets, False)
    streams = await conclude(bench, least=len(first), twins=zip(first, second))
    width = tb.config.out_width
    for number in first:
        decoded = streams.by_number(number).decoded
        tb.log.info("view %d: %d pixels, %d code bits, %d free bits in the beat of the last code, "
                    "%d data beats", number, decoded.pixels, decoded.bits,
                    decoded.free_bits(width), decoded.beats)


# FREE BITS AFTER THE LAST CODE
WANTED_FREE_BITS = (0, 31, 32, 33)


def choose_free_bits(tb, pixels, flux, rows, number=90_000):
    """(view length, row, B) for each wanted number of free bits, chosen on the model run
    offline: one long view a row width gives the plain beats, the prefixes of which are coded
    with the model's encoder, and each choice is then run alone on the model to confirm it.
    The prefixes hold only without bad pixels and with compression alone."""
    config = tb.config
    width = config.out_width
    chosen = {}
    for row in rows:
        record = offline_view(tb, offline_model(tb), number, pixels, len(pixels), row, flux)
        plain = [int(b) for b in record["plain"]]
        for count in range(len(pixels), 31, -1):
            bits = code_bits(plain[:count], row, config)
            free = width - bits % width if bits % width else 0
            if free in WANTED_FREE_BITS and free not in chosen:
                chosen[free] = (count, row, bits)
        if len(chosen) == len(WANTED_FREE_BITS):
            break
    missing = [free for free in WANTED_FREE_BITS if free not in chosen]
    if missing:
        raise TestbenchError(f"stimulus: no candidate view leaves {missing} free bits")
    for free, (count, row, bits) in chosen.items():
        record = offline_view(tb, offline_model(tb), number, pixels[:count], count, row, flux)
        if int(record["bits"]) != bits:
            raise TestbenchError(f"stimulus: a view of {count} pixels in rows of {row} has "
                                 f"{record['bits']} code bits alone and {bits} as a prefix")
    return chosen


@cocotb.test()
async def test_free_bits(dut):
    """Views whose last code leaves 0, 31, 32 and 33 bits free in its beat, chosen on the model
    offline. With 32 or more the view field shares that beat, with fewer it takes one more beat.
    Each case is decoded from the stream alone, and the free bits are counted on the stream."""
    seed = 1110
    bench = await compress_bench(dut, seed, ppv=256, row=16, bad=set(), timeout=500)
    tb, scenes = bench.tb, bench.scenes
    width = tb.config.out_width
    await tb.drain()
    tb.flush_events()
    pixels = scenes.phantom(256)
    chosen = choose_free_bits(tb, pixels, bench.sender.flux, (16, 64, 32, 8, 5))
    tb.set_backpressure(0.3, burst=8)
    headers = len(tb.header_cycles)
    numbers = {}
    for index, free in enumerate(WANTED_FREE_BITS):
        count, row, bits = chosen[free]
        tb.log.info("%d free bits: %d pixels in rows of %d, %d code bits on the model", free, count,
                    row, bits)
        if index:
            await wait_until(tb, lambda: len(tb.header_cycles) >= headers + index,
                             "header of the view before")
        await bench.set_view(count, row)
        numbers[free] = bench.send(pixels[:count])
    streams = await conclude(bench, least=len(WANTED_FREE_BITS))
    failures = []
    for free, number in numbers.items():
        decoded = streams.by_number(number).decoded
        seen = decoded.free_bits(width)
        own_beat = (decoded.beats - 1) * width >= decoded.bits
        tb.log.info("view %d: %d code bits, %d free bits, %d data beats, view field in a beat of "
                    "its own %s", number, decoded.bits, seen, decoded.beats, own_beat)
        if seen != free:
            failures.append(f"view {number}: {seen} free bits on the stream, {free} wanted")
        if own_beat != (free < 32):
            failures.append(f"view {number}: {free} free bits, view field in a beat of its own "
                            f"{own_beat}")
    report(tb, failures, "free-bit cases")


# MODE CHANGES UNDER BACKPRESSURE
async def hand_over(bench, tail, pixels, stall, compressed):
    """With the output stalled, the withheld tail of the open view and then the next view. The
    stall lasts until the next header has been accepted and stall cycles more, so that the beats
    of both views meet in the block; the output then resumes under backpressure."""
    tb = bench.tb
    tb.set_backpressure(0)
    tb.sink.pause = True
    headers = len(tb.header_cycles)
    for counts in tail:
        tb.send_beat(tb.pixel_word(counts), 0)
    bench.sender.sent[-1].sent += len(tail)
    number = bench.send(pixels, compressed=compressed)
    for _ in range(4 * stall):
        if len(tb.header_cycles) > headers:
            break
        await tb.cycles(1)
    await tb.cycles(stall)
    tb.sink.pause = False
    tb.set_backpressure(0.4, burst=12)
    return number


def beats_left_at_header(tb, streams, number):
    """Output beats of the views before view number that had not left when its header was
    accepted."""
    headers = {tdata & 0xFFFFFFFF: cycle for cycle, tuser, tdata in tb.accepted_log if tuser}
    before = 0
    for view in streams.views:
        if view.number == number:
            break
        before += len(view.beats) + 1
    left = sum(1 for cycle in tb.pixel_cycles + tb.trailer_cycles if cycle < headers[number])
    return before - left


async def set_timeout(tb, cycles):
    await tb.write(VIEW_CLOSE_TIMEOUT, cycles)
    tb.view_timeout = cycles


@cocotb.test()
async def test_mode_toggle_backpressure(dut):
    """Views A, B and C back to back under output backpressure, with a commit that turns
    compression on between A and B and one that turns it off between B and C. Each list waits
    while the last 16 pixels of the view before are withheld, which are then sent with the
    output stalled and the next view behind them. B must leave compressed and A and C plain, in
    order, and B and C must decode to twins sent later in the other mode."""
    seed = 1111
    ppv, row = 256, 16
    bench = await compress_bench(dut, seed, ppv=ppv, row=row, modes=0, timeout=500)
    tb, scenes = bench.tb, bench.scenes
    bench.send(scenes.phantom(ppv), compressed=False)
    await tb.drain()
    await set_timeout(tb, 20_000)
    a, b, c = scenes.phantom(ppv), scenes.textured(ppv), scenes.phantom(ppv)
    hold = 16
    stall = 48 * 3 * tb.config.BINS
    tb.set_backpressure(0.4, burst=12)
    bench.send(a[:-hold], compressed=False)
    await tb.wait_input_sent()
    await start_pending_list(tb, [], compress_params(bench.tables, MODE_COMPRESS))
    number_b = await hand_over(bench, a[-hold:], b[:-hold], stall, True)
    await tb.wait_input_sent()
    await start_pending_list(tb, [], compress_params(bench.tables, 0))
    number_c = await hand_over(bench, b[-hold:], c, stall, False)
    await tb.wait_input_sent()
    await set_timeout(tb, 500)
    await tb.drain()
    await check_modes(tb, 0)

    tb.set_backpressure(0)
    await bench.commit(MODE_COMPRESS)
    twin_c = bench.send(c)
    await tb.drain()
    await bench.commit(0)
    twin_b = bench.send(b, compressed=False)
    streams = await conclude(bench, least=2, twins=[(number_b, twin_b), (twin_c, number_c)])
    for name, number in (("B", number_b), ("C", number_c)):
        left = beats_left_at_header(tb, streams, number)
        tb.log.info("header of view %s: %d beats of the views before it still to leave", name, left)
        assert left >= 4, f"stimulus: only {left} earlier beats in flight at the header of view {name}"


# LONG BACKPRESSURE
async def long_stall(tb, cycles):
    """The output stalled for cycles; returns the cycles in which the input was held."""
    tb.set_backpressure(0)
    tb.sink.pause = True
    held = 0
    for _ in range(cycles):
        await tb.cycles(1)
        held += bool(tb.dut.s_axis_tvalid.value) and not bool(tb.dut.s_axis_tready.value)
    tb.sink.pause = False
    return held


@cocotb.test()
async def test_long_backpressure(dut):
    """The output stalled for longer than a view takes at 14 cycles a pixel, first in the middle
    of a compressed view with two more behind it, then with the last view closed by the idle
    timeout behind the stall, then in bursts of up to 600 cycles. Nothing may be lost, and the
    views must decode to the same views sent without compression."""
    seed = 1112
    ppv, row = 256, 16
    bench = await compress_bench(dut, seed, ppv=ppv, row=row, timeout=500)
    tb, scenes = bench.tb, bench.scenes
    view_cycles = ppv * TARGET_CYCLES_PER_PIXEL
    stall = view_cycles + 1500
    pixel_sets = [scenes.phantom(ppv), scenes.textured(ppv), scenes.phantom(ppv),
                  scenes.phantom(ppv), scenes.phantom(200), scenes.textured(ppv)]
    first = [bench.send(pixels) for pixels in pixel_sets[:3]]
    await wait_until(tb, lambda: tb.output_beats >= 20, "output of the first view")
    held = await long_stall(tb, stall)
    await tb.wait_input_sent()
    closed = len(tb.trailer_cycles)
    tb.sink.pause = True
    await tb.cycles(tb.view_timeout + stall)
    tb.sink.pause = False
    tb.set_backpressure(0.2, burst=600)
    first += [bench.send(pixels) for pixels in pixel_sets[3:]]
    await tb.drain()
    tb.set_backpressure(0)
    await bench.commit(0)
    second = [bench.send(pixels, compressed=False) for pixels in pixel_sets]
    await conclude(bench, least=len(first), twins=zip(first, second))
    tb.log.info("stalls of %d cycles (a view takes at most %d), input held for %d cycles of the "
                "first", stall, view_cycles, held)
    assert held > view_cycles // 2, f"stimulus: the input was held for only {held} cycles"
    assert closed < 3, f"stimulus: {closed} trailers had left before the idle close"


# RESET
class CompressResetTestbench(DriftMixin, ResetTestbench):
    pass


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset with compression on while a compressed view is halfway out and the output stalled,
    with a COMPRESS_VIEW read and a header on s_axis in the first cycle after the release. The
    read returns 0, every register its reset value, nothing leaves m_axis before a header, and
    a new set with compression runs whole views, the held header's first."""
    seed = 1113
    ppv, row = 256, 16
    tb = CompressResetTestbench(dut, seed=seed, max_cycles=700_000)
    tb.check_first_rready = True
    config = tb.config
    await tb.start()
    cocotb.start_soon(hold_arready_in_reset(tb))
    physical = cal.make(config, seed, groups=2)
    pileup = plausible_table(config, seed)
    log = CompressLog(tb)
    scenes = Scenes(tb, physical, seed)
    failures = []

    async def bring_up():
        await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
        await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=500)
        await tb.load(full_list(physical, pileup), compress_params(physical, MODE_COMPRESS))

    await bring_up()
    sender = Sender(tb, physical.flux_ref)
    tb.set_backpressure(0.2, burst=4)
    for _ in range(3):
        sender.send(scenes.phantom(ppv), ppv, row)
    await wait_until(tb, lambda: tb.trailer_cycles and tb.pixel_cycles[-1] > tb.trailer_cycles[0] + 20,
                     "the second view on m_axis")
    tb.set_backpressure(0)
    tb.sink.pause = True
    await tb.cycles(2000)
    if not (tb.dut.s_axis_tvalid.value and not tb.dut.s_axis_tready.value):
        raise TestbenchError("stimulus: the input is not stalled")
    if not tb.pixel_cycles[-1] > tb.trailer_cycles[-1]:
        raise TestbenchError("stimulus: no view is halfway out at the reset")

    number = sender.next_view
    sender.next_view += 1
    header = tb.header_beats(number, physical.flux_ref)
    low_edges = 3

    def stop(records):
        tb.sink.pause = False
        tb.source.assert_reset(True)
        tb.source.clear()

    def present(records):
        tb.source.assert_reset(False)
        for tdata, tuser in header:
            tb.send_beat(tdata, tuser)

    name = "compressed view halfway out"
    read = Access(low_edges + 2, False, COMPRESS_VIEW, 0)
    records = await pulse(tb, name, failures, low_edges, assert_phase=0.4, release_phase=0.6,
                          access=read, hooks={(0, "fall"): stop, (low_edges + 1, "fall"): present})
    first = records[low_edges + 3]
    if (first["s_axis_tvalid"], first["s_axis_tuser"]) != ("1", "1"):
        raise TestbenchError("stimulus: the header is not on s_axis in the first cycle after the "
                             "release")
    watcher = cocotb.start_soon(quiet_after_reset(tb, name, failures))
    await check_reset_values(tb, failures, name, {MODES: 0, ACTIVE_MODES: 0, COMPRESS_VIEW: 0,
                                                  COMPRESS_LENGTH: 0})
    headers = len(tb.header_cycles)
    await bring_up()
    await wait_until(tb, lambda: len(tb.header_cycles) > headers, "acceptance of the held header",
                     limit=2_000)
    pixels = scenes.phantom(ppv)
    for counts in pixels:
        tb.send_beat(tb.pixel_word(counts), 0)
    sender.sent = [Sent(number, ppv, row, ppv, False, True)]
    tb.set_backpressure(0.3, burst=6)
    for _ in range(2):
        sender.send(scenes.phantom(ppv), ppv, row)
    await tb.finish()
    watcher.cancel()
    streams = assert_streams(tb, log, least=4)
    failures += check_sent(streams, sender.sent, config.MATERIALS)
    failures += await check_totals(tb, log, streams)
    tb.flush_events()
    cut = [view for view in streams.views if view.segment == 0]
    tb.log.info("%d views whole before the reset, %d after", len(cut),
                len(streams.views) - len(cut))
    report_resets(tb, failures)


# REGISTER READS DURING TRAFFIC
class Reads:
    """Back-to-back reads of the compression and statistics registers while views leave. Half
    are COMPRESS_VIEW, COMPRESS_LENGTH and COMPRESS_VIEW again, the pair check of software."""

    def __init__(self, tb, rng):
        self.tb = tb
        self.rng = rng
        self.triples = []  # (cycle, view, length, view)
        self.singles = []  # (cycle, address, data)
        self.running = False
        materials = tb.config.MATERIALS
        self.others = [PIXEL_COUNT, STAT_VIEW, STAT_SUMMARY, COMPRESS_VIEW, COMPRESS_LENGTH,
                       *(STAT_FLAG_COUNT + 4 * f for f in (2, 5))]
        self.others += [STAT_MIN + 4 * m for m in range(materials)]

    async def run(self):
        tb = self.tb
        self.running = True
        while self.running:
            cycle = tb.cycle
            if self.rng.random() < 0.5:
                view = await tb.read(COMPRESS_VIEW)
                length = await tb.read(COMPRESS_LENGTH)
                again = await tb.read(COMPRESS_VIEW)
                self.triples.append((cycle, view, length, again))
            else:
                address = self.rng.choice(self.others)
                self.singles.append((cycle, address, await tb.read(address)))
            await tb.cycles(self.rng.randint(0, 8))

    def check(self, streams):
        failures = []
        bits = {view.number: view.decoded.bits for view in streams.views if view.compressed}
        order = [view.number for view in streams.views if view.compressed]
        position = -1
        for cycle, view, length, again in self.triples:
            if view != again:
                continue
            if view == 0 and length == 0 and position < 0:
                continue
            if view not in bits:
                failures.append(f"COMPRESS_VIEW read {view} at cycle {cycle}, no compressed view")
                continue
            if length != bits[view]:
                failures.append(f"COMPRESS_LENGTH read {length} at cycle {cycle} between two reads "
                                f"of view {view}, whose stream has {bits[view]} code bits")
            index = order.index(view)
            if index < position:
                failures.append(f"COMPRESS_VIEW read {view} at cycle {cycle}, after a later view")
            position = max(position, index)
        counts = [data for _, address, data in self.singles if address == PIXEL_COUNT]
        if any(b < a for a, b in zip(counts, counts[1:])):
            failures.append("PIXEL_COUNT went back between two reads")
        return failures


@cocotb.test()
async def test_register_reads(dut):
    """COMPRESS_VIEW, COMPRESS_LENGTH, PIXEL_COUNT and the STAT registers read back to back
    while short views leave under backpressure, across a commit that turns compression off and
    one that turns it on again. The testbench holds every read against the model, and each pair
    of equal COMPRESS_VIEW reads must hold the length of that view's stream between them."""
    seed = 1114
    ppv, row = 64, 16
    bench = await compress_bench(dut, seed, ppv=ppv, row=row, timeout=300)
    tb, scenes = bench.tb, bench.scenes
    rng = random.Random(seed)
    reads = Reads(tb, rng)
    reader = cocotb.start_soon(reads.run())
    tb.set_backpressure(0.3, burst=8)
    tb.set_input_gaps(0.05, burst=3)
    lengths = [ppv, ppv, 40, ppv + 6, ppv, 1, ppv]
    for modes in (0, MODE_COMPRESS):
        for count in lengths:
            bench.send(scenes.phantom(count))
        await tb.wait_input_sent()
        commits = await tb.start_list([], compress_params(bench.tables, modes))
        for count in lengths[:3]:
            bench.send(scenes.phantom(count))
        await tb.wait_commit(commits)
    for count in lengths:
        bench.send(scenes.phantom(count))
    await tb.drain()
    reads.running = False
    await reader
    await tb.wait_list_end()

    # the mode of each view follows the commits that its trailer's NEW_CALIBRATION marks
    streams_seen = {view.number: view for view in bench.log.views()}
    mode = None
    plan = iter((MODE_COMPRESS, 0, MODE_COMPRESS))
    for sent in bench.sender.sent:
        view = streams_seen.get(sent.number)
        if view is not None and view.summary & SUMMARY_NEW_CALIBRATION:
            mode = next(plan, None)
        sent.compressed = mode == MODE_COMPRESS
    streams = await conclude(bench, least=5)
    failures = reads.check(streams)
    pairs = sum(1 for _, view, _, again in reads.triples if view == again)
    distinct = len({view for _, view, _, _ in reads.triples})
    tb.log.info("%d reads of COMPRESS_VIEW, COMPRESS_LENGTH and COMPRESS_VIEW (%d with both views "
                "equal, %d view numbers), %d other reads", len(reads.triples), pairs, distinct,
                len(reads.singles))
    report(tb, failures, "read checks")
    assert pairs >= 20 and distinct >= 4, f"stimulus: {pairs} matching pairs over {distinct} views"


# (PIXELS_PER_VIEW, ROW_PIXELS) of views whose rows after the first hold one pixel
ONE_PIXEL_ROWS = ((17, 16), (12, 1), (33, 4))


async def one_pixel_run(bench, pixel_sets, compressed):
    tb = bench.tb
    numbers = []
    for (ppv, row), pixels in zip(ONE_PIXEL_ROWS, pixel_sets):
        await bench.set_view(ppv, row)
        numbers.append(bench.send(pixels, compressed=compressed))
        await tb.drain()
    return numbers


@cocotb.test()
async def test_one_pixel_rows(dut):
    """A last row of one pixel and views in rows of one pixel, with compression and then without.
    Each compressed view must decode to its plain twin."""
    bench = await compress_bench(dut, 1131, ppv=17, row=16, timeout=500)
    bench.tb.set_backpressure(0.3, burst=8)
    pixel_sets = [bench.scenes.phantom(ppv) for ppv, _ in ONE_PIXEL_ROWS]
    first = await one_pixel_run(bench, pixel_sets, True)
    await bench.commit(0)
    second = await one_pixel_run(bench, pixel_sets, False)
    await conclude(bench, least=len(first), twins=zip(first, second))


# SOAK
class CompressSoak(BinningSoak):
    """The binning soak with compression drawn in most lists, every compressed view decoded
    from the stream at the end."""

    def prepare(self):
        # Compression draws come from a stream of their own, so that every other draw of the
        # binning soak stays as it was.
        super().prepare()
        self.compress_rng = random.Random(self.seed + 0xC0DE)
        self.log = CompressLog(self.tb)

    async def start(self, plan):
        on = self.compress_rng.random() < 0.65
        plan.params["modes"] = plan.params["modes"] & ~MODE_COMPRESS | (MODE_COMPRESS if on else 0)
        if on:
            self.note("list with compression")
        await super().start(plan)

    async def reads(self):
        await super().reads()
        for _ in range(self.compress_rng.randint(1, 3)):
            await self.tb.read(self.compress_rng.choice((COMPRESS_VIEW, COMPRESS_LENGTH)))

    def report(self):
        super().report()
        assert self.counts.get("list with compression"), "the soak started no list with compression"
        assert_streams(self.tb, self.log)


# Steps, view size and idle timeout of the compression soaks by build
COMPRESS_SOAKS = {
    "default": dict(steps=24, ppv=96, timeout=200),
    "bins2": dict(steps=18, ppv=96, timeout=200),
    "bins6": dict(steps=16, ppv=128, timeout=300),
    "lanes16": dict(steps=12, ppv=160, timeout=400, fast_memory=True, max_cycles=2_000_000),
}


async def compress_soak(dut, seed, build):
    await soak(dut, seed, kind=CompressSoak, config=build_config(dut), **COMPRESS_SOAKS[build])


@cocotb.test()
async def test_soak_default(dut):
    await compress_soak(dut, 1121, "default")


@cocotb.test()
async def test_soak_bins2(dut):
    await compress_soak(dut, 1122, "bins2")


@cocotb.test()
async def test_soak_bins6(dut):
    await compress_soak(dut, 1123, "bins6")


@cocotb.test()
async def test_soak_lanes16(dut):
    await compress_soak(dut, 1124, "lanes16")


# THROUGHPUT
def compressed_view_cycles(config, degree, pixels, row, modes):
    """The specification's bound on a view with compression, whose F is at least MATERIALS + 1."""
    front_end = max(front_end_cycles(config, modes & (MODE_CHARGE_SHARING | MODE_PILEUP)),
                    config.MATERIALS + 1)
    if binning_in_effect(config, modes, row):
        return binned_view_cycles(config, degree, pixels, row, front_end)
    return specified_view_cycles(config, degree, pixels, front_end=front_end)


async def timed_views(bench, pixels, row, binned):
    """Two full views back to back and a short third one that ends the timing of the second;
    returns the cycles of view 2 between headers and between trailers.

    The two views carry the same counts. The last data beats of a compressed view depend on
    where its codes end, so the trailers of two different views are not equivalent points and
    can differ by a beat in their distance from the last pixel."""
    tb, scenes = bench.tb, bench.scenes
    headers = len(tb.header_cycles)
    await bench.set_view(pixels, row)
    counts = scenes.phantom(pixels)
    for _ in range(2):
        bench.send(counts, binned=binned)
    await wait_until(tb, lambda: len(tb.header_cycles) >= headers + 2, "header of view 2",
                     limit=400_000)
    await tb.write(PIXELS_PER_VIEW, 16)
    bench.send(scenes.phantom(16), 16, row, binned=binned)
    await tb.drain()
    headers = tb.header_cycles[-3:]
    trailers = tb.trailer_cycles[-3:]
    return headers[2] - headers[1], trailers[1] - trailers[0]


async def compress_throughput(dut, seed, phases, degree=None):
    """Timed views for each MODES of phases, one parameter-only list a phase, in rows of
    ROW_MAX. The views are full at the default build and of 1,024 pixels at the others."""
    config = build_config(dut)
    if degree is None:
        degree = int(os.environ.get("PMD_THROUGHPUT_DEGREE", str(TARGET_DEGREE)))
    pixels = config.PIXELS_MAX if config == Config() else min(config.PIXELS_MAX, 1024)
    row = config.ROW_MAX
    physical = cal.make(config, seed, degree=degree, groups=4)
    bench = await compress_bench(dut, seed, ppv=pixels, row=row, modes=phases[0], timeout=4000,
                                 max_cycles=2_000_000, physical=physical)
    tb = bench.tb
    failures, lines = [], []
    requirement = config == Config() and degree == TARGET_DEGREE
    for index, modes in enumerate(phases):
        if index:
            await bench.commit(modes)
        cycles_in, cycles_out = await timed_views(bench, pixels, row,
                                                  binning_in_effect(config, modes, row))
        bound = compressed_view_cycles(config, degree, pixels, row, modes)
        limit = min(bound, TARGET_CYCLES_PER_PIXEL * pixels) if requirement else bound
        tb.log.info("compression, MODES 0x%x, degree %d: %.4f cycles a pixel between headers, "
                    "%.4f between trailers (bound %d cycles, limit %.4f, %s)", modes, degree,
                    cycles_in / pixels, cycles_out / pixels, bound, limit / pixels,
                    "requirement" if requirement else "specification")
        failures += [f"MODES 0x{modes:x}: {cycles} cycles ({cycles / pixels:.4f} a pixel) at the "
                     f"{where}, limit {limit}"
                     for where, cycles in (("input", cycles_in), ("output", cycles_out))
                     if cycles > limit]
        lines.append(f"degree {degree} modes {modes} cycles_per_pixel {cycles_in / pixels:.4f} "
                     f"output_cycles_per_pixel {cycles_out / pixels:.4f} "
                     f"limit {limit / pixels:.4f}\n")
    await conclude(bench, least=3 * len(phases))
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "throughput.txt"), "w") as handle:
            handle.writelines(lines)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_throughput(dut):
    await compress_throughput(dut, 1131, [MODE_COMPRESS])


@cocotb.test()
async def test_throughput_all_modes(dut):
    await compress_throughput(dut, 1132, [ALL_MODES | MODE_COMPRESS])


@cocotb.test()
async def test_throughput_builds(dut):
    """Compression alone, then with charge sharing and pile-up, at the degree at which the front
    end sets the rate with both modes on."""
    config = build_config(dut)
    await compress_throughput(dut, 1133, [MODE_COMPRESS,
                                          MODE_COMPRESS | MODE_CHARGE_SHARING | MODE_PILEUP],
                              degree=throughput_degree(config))
