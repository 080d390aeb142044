import os

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

import calibration as cal
from neighbour_stimulus import (ACTIVE_MODES, BUILD2, CORNER_GAIN, EDGE_GAIN, IRQ_ROW_WIDE, MODES,
                                SUMMARY_NEW_CALIBRATION, SUMMARY_ROW_WIDE, Comparison, ModesMixin,
                                NeighbourTestbench, Sender, Shape, bad_set, build_config,
                                compare_modes, flat, hot_column, object_edge, plain_calibration,
                                q15, report, sharing_params, textured, view_by_number, views_out,
                                write_modes)
from pmd_model import Config
from pmd_tb import (BUILD0, BUILD1, CTRL, DESC_BASE_HI, DESC_BASE_LO, DESC_COUNT, EVENT_LAG,
                    IRQ_COMMIT_DONE, IRQ_ENABLE, IRQ_LOAD_DONE, IRQ_STATUS, LOAD_CTRL, LOAD_START,
                    PIXELS_PER_VIEW, ROW_PIXELS, STATUS, VIEW_CLOSE_TIMEOUT, Stream, TestbenchError)
from test_resets import (Access, ResetTestbench, check_reset_values, hold_arready_in_reset, pulse,
                         quiet_after_reset)
from test_resets import report as report_resets
from test_concurrency import commit_after_load_done, settle
from test_soak import Soak, mode_soak
from test_throughput import TARGET_CYCLES_PER_PIXEL, TARGET_DEGREE, specified_view_cycles

# Gains of bins 0 to 5, of both signs
EDGE = (0.15, -0.08, 0.1, 0.2, 0.05, -0.12)
CORNER = (0.05, 0.03, -0.04, 0.1, 0.02, 0.06)
OTHER_EDGE = (-0.1, 0.2, 0.05, -0.05, 0.15, 0.1)
OTHER_CORNER = (0.08, -0.02, 0.1, 0.0, -0.06, 0.03)

THROUGHPUT_DEGREE = int(os.environ.get("PMD_THROUGHPUT_DEGREE", "3"))


# HELPERS
def gains(config, edge=EDGE, corner=CORNER):
    return list(edge[:config.BINS]), list(corner[:config.BINS])


def header_beats(tb):
    return 2 if tb.two_beat_header else 1


def pixels_accepted(tb):
    return tb.input_beats - header_beats(tb) * len(tb.header_cycles)


async def wait_until(tb, condition, what, limit=100_000):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(tb.dut.clk_i)
    raise TestbenchError(f"{what} not reached within {limit} cycles")


async def plain_bench(dut, seed, ppv, row, on, edge, corner, bad=(), timeout=300,
                      max_cycles=400_000):
    """Reset and a first commit of a plain calibration set with the given mode and gains."""
    config = build_config(dut)
    tb = NeighbourTestbench(dut, seed=seed, config=config, max_cycles=max_cycles)
    await tb.start()
    await tb.check_registers([BUILD0, BUILD1, BUILD2, MODES, ACTIVE_MODES])
    calibration = plain_calibration(config, seed, bad)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=timeout)
    await tb.calibrate(calibration, sharing_params(calibration, on, edge, corner))
    return tb, calibration, Sender(tb, calibration.flux_ref)


async def commit_mode(tb, calibration, on, edge, corner):
    """A parameter-only list that sets the mode and the gains."""
    await tb.load([], sharing_params(calibration, on, edge, corner))
    modes = await tb.read(ACTIVE_MODES)
    assert modes == int(on), f"ACTIVE_MODES reads {modes} after a commit with the mode {'on' if on else 'off'}"


def compare(tb, calibration, result, name, pixels, ppv, row, edge, corner, off_number, on_number,
            views=None):
    views = views or views_out(tb)
    config = tb.config
    if row > config.ROW_MAX:
        edge, corner = [0] * config.BINS, [0] * config.BINS
    compare_modes(config, f"{name} (view {on_number}, {ppv} pixels, rows of {row})", pixels, ppv, row,
                  bad_set(calibration), [q15(k) for k in edge], [q15(k) for k in corner],
                  view_by_number(views, off_number).pixels, view_by_number(views, on_number).pixels,
                  result)


async def paired(dut, seed, shapes, edge=EDGE, corner=CORNER, bad=(), timeout=300,
                 max_cycles=400_000):
    """Every shape with the mode off, then again with it on, each view compared with its twin.

    The gains are loaded with the mode off as well, where they must have no effect.
    """
    config = build_config(dut)
    edge, corner = gains(config, edge, corner)
    tb, calibration, sender = await plain_bench(dut, seed, shapes[0].ppv, shapes[0].row, False,
                                                edge, corner, bad, timeout, max_cycles)
    off = [await sender.shape(shape) for shape in shapes]
    await commit_mode(tb, calibration, True, edge, corner)
    on = [await sender.shape(shape) for shape in shapes]
    await tb.finish()

    views = views_out(tb)
    result = Comparison()
    for index, (shape, off_numbers, on_numbers) in enumerate(zip(shapes, off, on)):
        for pixels, off_number, on_number in zip(shape.views, off_numbers, on_numbers):
            compare(tb, calibration, result, f"shape {index}", pixels, shape.ppv, shape.row, edge,
                    corner, off_number, on_number, views)
    report(tb, result)
    return tb, result


# FLAT FIELD, OBJECT EDGE, HOT COLUMN
@cocotb.test()
async def test_flat_field(dut):
    """Flat fields give De = Dc = 0, so every beat equals its mode-off twin; a textured view
    after them shows that the mode took effect."""
    config = build_config(dut)
    bins = config.BINS
    rng = np.random.default_rng(301)
    shapes = [
        Shape(256, 16, [flat(256, [9000 + 700 * b for b in range(bins)]),
                        flat(256, [2500 + 1500 * b for b in range(bins)])]),
        Shape(256, 32, [flat(256, [12000 - 1000 * b for b in range(bins)])]),
        Shape(256, 16, [textured(rng, 256, bins)]),
    ]
    tb, result = await paired(dut, 301, shapes)
    assert result.unchanged >= 3 * 256, f"only {result.unchanged} pixels with t = m"
    assert result.visible > 128, f"only {result.visible} pixels of the textured view changed"


@cocotb.test()
async def test_object_edge(dut):
    """A dark rectangle with sharp sides: the pixels along its sides move, the others do not."""
    config = build_config(dut)
    bins = config.BINS
    shapes = [Shape(256, 16, [object_edge(256, 16, bins)]),
              Shape(512, 32, [object_edge(512, 32, bins, bright=14000, dark=3000)])]
    tb, result = await paired(dut, 302, shapes)
    assert result.visible >= 60, f"only {result.visible} pixels moved at the object's sides"
    assert result.unchanged >= 300, f"only {result.unchanged} pixels away from the sides kept t = m"


@cocotb.test()
async def test_hot_column(dut):
    """A single hot column, inside the frame and at its first and last columns."""
    config = build_config(dut)
    bins = config.BINS
    shapes = [Shape(256, 16, [hot_column(256, 16, bins, column) for column in (6, 0, 15)])]
    tb, result = await paired(dut, 303, shapes, edge=OTHER_EDGE, corner=OTHER_CORNER)
    assert result.visible >= 100, f"only {result.visible} pixels moved around the columns"


@cocotb.test()
async def test_sharpening(dut):
    """Negative gains on every bin: pixels beside bright ones fall to t = 0 and are starved, and
    bright pixels beside dark ones rise."""
    config = build_config(dut)
    bins = config.BINS
    edge = [-0.4] * bins
    corner = [-0.2] * bins
    shapes = [Shape(256, 16, [object_edge(256, 16, bins, bright=7000, dark=800),
                              hot_column(256, 16, bins, 7, background=1500, hot=6000)])]
    tb, result = await paired(dut, 313, shapes, edge=edge, corner=corner)
    assert result.starved >= 16, f"only {result.starved} pixels starved"
    assert result.visible >= 40, f"only {result.visible} pixels moved"


# FRAME EDGES AND VIEW SHAPES
@cocotb.test()
async def test_frame_edges(dut):
    """Textured frames, so that every edge and corner pixel has its own correction."""
    config = build_config(dut)
    bins = config.BINS
    rng = np.random.default_rng(304)
    shapes = [Shape(256, 16, [textured(rng, 256, bins)]),
              Shape(256, 32, [textured(rng, 256, bins)]),
              Shape(4 * config.ROW_MAX, config.ROW_MAX, [textured(rng, 4 * config.ROW_MAX, bins)])]
    tb, result = await paired(dut, 304, shapes)
    total = 512 + 4 * config.ROW_MAX
    assert result.visible >= total * 9 // 10, f"only {result.visible} of {total} pixels moved"


@cocotb.test()
async def test_view_shapes(dut):
    """A row length that does not divide the view, one-row, one-pixel and one-column views."""
    config = build_config(dut)
    bins = config.BINS
    rng = np.random.default_rng(305)
    shapes = [Shape(250, 16, [textured(rng, 250, bins)]),
              Shape(100, 7, [textured(rng, 100, bins)]),
              Shape(32, 32, [textured(rng, 32, bins)]),
              Shape(20, 64, [textured(rng, 20, bins)]),
              Shape(1, 16, [textured(rng, 1, bins), textured(rng, 1, bins)]),
              Shape(1, 1, [textured(rng, 1, bins)]),
              Shape(64, 1, [textured(rng, 64, bins)]),
              Shape(48, 2, [textured(rng, 48, bins)])]
    tb, result = await paired(dut, 305, shapes)
    assert result.visible >= 400, f"only {result.visible} pixels moved"


@cocotb.test()
async def test_bad_neighbours(dut):
    """Bad pixels at row ends, two and three adjacent in a row, one above another, and at the
    view's last pixels; their neighbours use the pixel's own count in their place."""
    config = build_config(dut)
    bins = config.BINS
    rng = np.random.default_rng(306)
    bad = {0, 15, 16, 31, 40, 41, 56, 72, 100, 101, 102, 117, 130, 146, 239, 240, 249, 254, 255}
    shapes = [Shape(256, 16, [textured(rng, 256, bins), textured(rng, 256, bins)]),
              Shape(250, 16, [textured(rng, 250, bins)])]
    tb, result = await paired(dut, 306, shapes, bad=bad)
    assert result.visible >= 500, f"only {result.visible} pixels moved"


@cocotb.test()
async def test_truncated_tail(dut):
    """Views padded by the next header and by the idle timeout, and a header alone; pads count as
    neighbours with the pixel's own count, and a bad pixel sits next to the pads."""
    config = build_config(dut)
    bins = config.BINS
    rng = np.random.default_rng(307)
    shapes = [Shape(256, 16, [textured(rng, 200, bins), textured(rng, 256, bins),
                              textured(rng, 241, bins), textured(rng, 37, bins)]),
              Shape(256, 16, [[]]),
              Shape(100, 7, [textured(rng, 99, bins), textured(rng, 50, bins)])]
    tb, result = await paired(dut, 307, shapes, bad={198, 240, 36})
    assert result.visible >= 400, f"only {result.visible} pixels moved"


# BACK-TO-BACK VIEWS UNDER BACKPRESSURE
async def stall_at_view_ends(tb, view_ends, stall, log):
    """Stall the output from the acceptance of each view's last pixel for stall cycles, then let
    random backpressure resume. Logs the pixels in flight at each stall."""
    for end in view_ends:
        await wait_until(tb, lambda: pixels_accepted(tb) >= end, f"pixel {end} accepted", limit=400_000)
        tb.set_backpressure(0)
        tb.sink.pause = True
        held = pixels_accepted(tb) - len(tb.pixel_cycles)
        before = pixels_accepted(tb)
        await tb.cycles(stall)
        log.append((end, held, pixels_accepted(tb) - before))
        tb.log.info("view end at pixel %d: %d pixels in flight, %d more accepted during the stall",
                    end, held, log[-1][2])
        tb.sink.pause = False
        tb.set_backpressure(0.3, burst=8)


def check_rows_held(log, row):
    """With the mode on, a view's last row is still held when its last pixel is accepted."""
    for end, held, _ in log:
        if held <= row:
            raise TestbenchError(f"only {held} pixels in flight at pixel {end}, so the last row "
                                 f"of {row} pixels was not held through the stall")


@cocotb.test()
async def test_last_row_flush(dut):
    """Back-to-back views with the mode on and the output stalled for three rows' time while each
    view's last row is flushed, then the same views with the mode off."""
    config = build_config(dut)
    edge, corner = gains(config)
    ppv, row = 256, 32
    stall = 3 * row * 3 * config.BINS
    tb, calibration, sender = await plain_bench(dut, 308, ppv, row, True, edge, corner)
    rng = np.random.default_rng(308)
    views = [textured(rng, ppv, config.BINS) for _ in range(4)]
    tb.set_backpressure(0.3, burst=8)
    start = pixels_accepted(tb)
    on = [sender.view(pixels) for pixels in views]
    log = []
    await stall_at_view_ends(tb, [start + ppv * (k + 1) for k in range(len(views))], stall, log)
    check_rows_held(log, row)
    await tb.drain()

    tb.set_backpressure(0)
    await commit_mode(tb, calibration, False, edge, corner)
    off = [sender.view(pixels) for pixels in views]
    await tb.finish()
    result = Comparison()
    for pixels, off_number, on_number in zip(views, off, on):
        compare(tb, calibration, result, "flushed under backpressure", pixels, ppv, row, edge,
                corner, off_number, on_number)
    report(tb, result)
    assert result.visible >= 3 * ppv


# MODE CHANGES BETWEEN VIEWS
async def start_parameter_list(tb, calibration, on, edge, corner):
    await tb.start_list([], sharing_params(calibration, on, edge, corner))


def trailer_summary(views, number):
    return view_by_number(views, number).summary


@cocotb.test()
async def test_mode_change_between_views(dut):
    """Commits that turn the mode off and on again between back-to-back views, each taking effect
    while the output is stalled at the end of the view before."""
    config = build_config(dut)
    edge, corner = gains(config)
    ppv, row = 256, 16
    stall = 4 * row * 3 * config.BINS
    tb, calibration, sender = await plain_bench(dut, 309, ppv, row, True, edge, corner)
    rng = np.random.default_rng(309)
    sender.view(textured(rng, ppv, config.BINS))
    await tb.drain()

    a, b, c = (textured(rng, ppv, config.BINS) for _ in range(3))
    tb.set_backpressure(0.4, burst=12)
    start = pixels_accepted(tb)
    headers = len(tb.header_cycles)
    numbers = [sender.view(pixels) for pixels in (a, b, c)]
    log = []
    stalls = cocotb.start_soon(stall_at_view_ends(tb, [start + ppv, start + 2 * ppv], stall, log))
    await wait_until(tb, lambda: len(tb.header_cycles) > headers, "header of view A")
    await start_parameter_list(tb, calibration, False, edge, corner)
    await wait_until(tb, lambda: len(tb.header_cycles) > headers + 1, "header of view B", limit=20_000)
    await start_parameter_list(tb, calibration, True, edge, corner)
    await stalls
    check_rows_held(log[:1], row)
    await tb.wait_list_end()
    await tb.drain()
    views = views_out(tb)
    summaries = [trailer_summary(views, number) & SUMMARY_NEW_CALIBRATION for number in numbers]
    assert summaries == [0, SUMMARY_NEW_CALIBRATION, SUMMARY_NEW_CALIBRATION], \
        f"NEW_CALIBRATION of views A, B and C: {summaries}; the commits missed their boundaries"
    assert await tb.read(ACTIVE_MODES) == 1

    # the twins: B with the mode on, then A and C with it off
    tb.set_backpressure(0)
    b_on = sender.view(b)
    await tb.drain()
    await commit_mode(tb, calibration, False, edge, corner)
    a_off = sender.view(a)
    c_off = sender.view(c)
    await tb.finish()
    result = Comparison()
    compare(tb, calibration, result, "A, mode on", a, ppv, row, edge, corner, a_off, numbers[0])
    compare(tb, calibration, result, "B, mode off", b, ppv, row, edge, corner, numbers[1], b_on)
    compare(tb, calibration, result, "C, mode on", c, ppv, row, edge, corner, c_off, numbers[2])
    report(tb, result)
    assert result.visible >= 3 * 200, f"only {result.visible} pixels moved"


@cocotb.test()
async def test_row_wide(dut):
    """A view with ROW_PIXELS = ROW_MAX + 1 between two with the mode on, back to back: it runs
    with the mode off and carries ROW_WIDE, and ROW_PIXELS = ROW_MAX still runs with it on."""
    config = build_config(dut)
    edge, corner = gains(config)
    ppv, row, row_max = 256, 16, config.ROW_MAX
    stall = 4 * row * 3 * config.BINS
    tb, calibration, sender = await plain_bench(dut, 310, ppv, row, True, edge, corner)
    rng = np.random.default_rng(310)
    sender.view(textured(rng, ppv, config.BINS))
    await tb.drain()
    await tb.write(IRQ_STATUS, IRQ_ROW_WIDE)
    status = await tb.read(IRQ_STATUS)
    assert not status & IRQ_ROW_WIDE, f"IRQ_STATUS 0x{status:03x} before any wide view"

    a, wide, d = (textured(rng, ppv, config.BINS) for _ in range(3))
    tb.set_backpressure(0.3, burst=8)
    start = pixels_accepted(tb)
    headers = len(tb.header_cycles)
    a_number = sender.view(a)
    log = []
    stalls = cocotb.start_soon(stall_at_view_ends(tb, [start + ppv], stall, log))
    await wait_until(tb, lambda: len(tb.header_cycles) > headers, "header of view A")
    await tb.write(ROW_PIXELS, row_max + 1)
    wide_number = sender.view(wide)
    status = await tb.read(IRQ_STATUS)
    assert not status & IRQ_ROW_WIDE, f"IRQ_STATUS 0x{status:03x} before the wide view's header"
    await wait_until(tb, lambda: len(tb.header_cycles) > headers + 1, "header of the wide view",
                     limit=20_000)
    await tb.write(ROW_PIXELS, row_max)
    d_number = sender.view(d)
    status = await tb.read(IRQ_STATUS)
    assert status & IRQ_ROW_WIDE, f"IRQ_STATUS 0x{status:03x} after the wide view's header"
    await stalls
    check_rows_held(log, row)
    await tb.drain()
    views = views_out(tb)
    wide_bits = [trailer_summary(views, n) & SUMMARY_ROW_WIDE for n in (a_number, wide_number, d_number)]
    assert wide_bits == [0, SUMMARY_ROW_WIDE, 0], f"ROW_WIDE of views A, wide and D: {wide_bits}"

    # the twins with the mode off, where a wide row raises no ROW_WIDE
    tb.set_backpressure(0)
    await tb.write(IRQ_STATUS, IRQ_ROW_WIDE)
    await commit_mode(tb, calibration, False, edge, corner)
    wide_off = (await sender.shape(Shape(ppv, row_max + 1, [wide])))[0]
    d_off = (await sender.shape(Shape(ppv, row_max, [d])))[0]
    a_off = (await sender.shape(Shape(ppv, row, [a])))[0]
    status = await tb.read(IRQ_STATUS)
    assert not status & IRQ_ROW_WIDE, f"IRQ_STATUS 0x{status:03x} after a wide view with the mode off"
    await tb.finish()
    views = views_out(tb)
    assert not trailer_summary(views, wide_off) & SUMMARY_ROW_WIDE, "ROW_WIDE with the mode off"
    result = Comparison()
    compare(tb, calibration, result, "A", a, ppv, row, edge, corner, a_off, a_number, views)
    compare(tb, calibration, result, "wide", wide, ppv, row_max + 1, edge, corner, wide_off,
            wide_number, views)
    compare(tb, calibration, result, "ROW_MAX", d, ppv, row_max, edge, corner, d_off, d_number, views)
    report(tb, result)
    assert result.unchanged >= ppv - 8, f"only {result.unchanged} pixels kept t = m"
    assert result.visible >= 2 * 200, f"only {result.visible} pixels moved"


# RELOAD AT THE LAST PIXEL
@cocotb.test()
async def test_commit_at_last_pixel(dut):
    """Parameter-only lists whose LOAD_DONE edge is swept across the acceptance of a view's last
    pixel, with the mode on. Each list changes the gains and OUT_SHIFT, so a held pixel of the
    view computed with the new set differs from the model. The view after it takes the new set
    when LOAD_DONE comes before its header, and otherwise the view after that one does."""
    config = build_config(dut)
    ppv, row = 32, 8
    edge, corner = gains(config)
    other_edge, other_corner = gains(config, OTHER_EDGE, OTHER_CORNER)
    tb, calibration, sender = await plain_bench(dut, 311, ppv, row, True, edge, corner,
                                                timeout=100_000)
    rng = np.random.default_rng(311)

    def variant(index):
        shift = [4 + index % 3 // 2] + [4] * (config.MATERIALS - 1)
        if index % 2:
            return sharing_params(calibration, True, other_edge, other_corner, out_shift=shift)
        return sharing_params(calibration, True, edge, corner, out_shift=shift)

    async def prepare(index):
        await tb.write_params(variant(index))
        base = tb.place_list([])
        await tb.write(DESC_BASE_LO, base)
        await tb.write(DESC_BASE_HI, 0)
        await tb.write(DESC_COUNT, 0)

    async def start_list_now():
        # The monitor logs the write at the edge where it completes, which may run after the
        # APB master returns, so the log is read at the falling edge after it.
        issued = tb.cycle
        await tb.write(LOAD_CTRL, LOAD_START)
        await FallingEdge(dut.clk_i)
        cycle = next(cycle for cycle, written, _ in reversed(tb.write_log) if written == LOAD_CTRL)
        if cycle < issued:
            raise TestbenchError("the START write is missing from the write log")
        return cycle

    # START to LOAD_DONE, watched on irq_o with the commit placed by hand
    tb.watch_commits = False
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE)
    await tb.write(IRQ_ENABLE, IRQ_LOAD_DONE)
    await prepare(1)
    start = await start_list_now()
    latency = await commit_after_load_done(tb, start)
    await tb.wait_list_end()
    tb.log.info("parameter-only list: LOAD_DONE %d edges after the START edge", latency)

    # pixel spacing with the mode on
    await tb.load([], variant(0))
    sender.view(textured(rng, ppv, config.BINS))
    await tb.wait_input_sent()
    times = [cycle for cycle, tuser, _ in tb.accepted_log if not tuser][-8:]
    spacing = max(1, round((times[-1] - times[0]) / (len(times) - 1)))
    tb.log.info("pixels accepted every %d cycles", spacing)

    offsets = {}
    pairs = []
    for index, target in enumerate(range(-10, 15)):
        await prepare(index + 1)
        before = tb.sent_beats
        number = sender.view(textured(rng, ppv, config.BINS))
        last = before + header_beats(tb) + ppv
        ahead = -(-(latency + 16) // spacing)
        while tb.input_beats < last - ahead:
            await RisingEdge(dut.clk_i)
        predicted_last = tb.cycle + ahead * spacing
        # the write completes three edges after it is issued
        while tb.cycle < predicted_last - latency + target - 3:
            await RisingEdge(dut.clk_i)
        commits = tb.commits_seen
        start = await start_list_now()
        follower = sender.view(textured(rng, ppv, config.BINS))
        await tb.wait_commit(commits, limit=20_000)
        await tb.wait_list_end()
        header = next(i for i, (cycle, tuser, tdata) in enumerate(tb.accepted_log)
                      if tuser and tdata & 0xFFFFFFFF == number)
        later = list(tb.accepted_log)[header + 1:]
        pixel_beats = [cycle for cycle, tuser, _ in later if not tuser]
        last_pixel = pixel_beats[ppv - 1 + header_beats(tb) - 1]
        follower_header = next(cycle for cycle, tuser, tdata in later
                               if tuser and tdata & 0xFFFFFFFF == follower)
        offset = start + latency - last_pixel
        offsets[offset] = offsets.get(offset, 0) + 1
        pairs.append((number, follower, offset, start + latency < follower_header))
        tb.log.info("LOAD_DONE %+d edges from the last pixel of view %d, %+d from the next header",
                    offset, number, start + latency - follower_header)
    await tb.finish()

    views = views_out(tb)
    previous_taken = True
    for number, follower, offset, before_header in pairs:
        new_set = bool(trailer_summary(views, number) & SUMMARY_NEW_CALIBRATION)
        assert new_set != previous_taken, \
            f"view {number} took the {'new' if new_set else 'old'} set, with its LOAD_DONE " \
            f"{'before' if previous_taken else 'after'} the header of the view before it"
        new_set = bool(trailer_summary(views, follower) & SUMMARY_NEW_CALIBRATION)
        assert new_set == before_header, \
            f"view {follower} took the {'new' if new_set else 'old'} set, LOAD_DONE {offset:+d} edges " \
            f"from the last pixel before it"
        previous_taken = before_header
    assert {-1, 0, 1} <= set(offsets), f"the sweep missed the last pixel's edge ({sorted(offsets)})"


# RESET
class NeighbourResetTestbench(ModesMixin, ResetTestbench):
    pass


def neighbour_reset_values(config):
    values = {BUILD2: config.ROW_MAX, MODES: 0, ACTIVE_MODES: 0, IRQ_STATUS: 0, STATUS: 0}
    for b in range(config.BINS):
        values[EDGE_GAIN + 4 * b] = 0
        values[CORNER_GAIN + 4 * b] = 0
    return values


async def check_neighbour_reset_values(tb, failures, name):
    for address, value in neighbour_reset_values(tb.config).items():
        data = await tb.read(address)
        if data != value:
            failures.append(f"{name}: register 0x{address:03x} reads 0x{data:08x}, expected 0x{value:08x}")


@cocotb.test()
async def test_reset_rows_held(dut):
    """Reset with rows held in the line buffers under a stalled output, and again while a
    truncated view is padded; an access in the first cycle after each release, then a set with
    other contents, whose views must not see a stale line-buffer entry."""
    seed = 312
    tb = NeighbourResetTestbench(dut, seed=seed, max_cycles=600_000)
    tb.check_first_rready = True
    config = tb.config
    await tb.start()
    cocotb.start_soon(hold_arready_in_reset(tb))
    edge, corner = gains(config)
    ppv, row = 256, 8
    first = cal.make(config, seed, groups=2)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=2000)
    await tb.calibrate(first, sharing_params(first, True, edge, corner))
    stream = Stream(tb, first, seed)
    failures = []

    # the output stalled in mid-view until the input backs up
    tb.set_backpressure(0.2, burst=4)
    for _ in range(3):
        stream.view(ppv)
    await wait_until(tb, lambda: tb.output_beats >= ppv + 60, "output traffic")
    tb.set_backpressure(0)
    tb.sink.pause = True
    await tb.cycles(3000)
    held = pixels_accepted(tb) - len(tb.pixel_cycles)
    stalled = bool(dut.s_axis_tvalid.value) and not bool(dut.s_axis_tready.value)
    tb.log.info("reset with %d pixels in flight, input %s", held, "stalled" if stalled else "flowing")
    if held < 3 * row or not stalled:
        raise TestbenchError(f"stimulus not in place: {held} pixels in flight, input stalled {stalled}")

    def in_reset(records):
        tb.sink.pause = False
        tb.source.clear()

    name = "rows held"
    read = Access(3 + 2, False, ACTIVE_MODES, 0)
    await pulse(tb, name, failures, low_edges=3, assert_phase=0.4, release_phase=0.6, access=read,
                hooks={(0, "fall"): in_reset})
    watcher = cocotb.start_soon(quiet_after_reset(tb, name, failures))
    await check_neighbour_reset_values(tb, failures, name)
    await check_reset_values(tb, failures, name)

    # a set with other contents and gains, and views of other counts
    second = cal.make(config, seed + 1, groups=2, bad_fraction=0.05)
    other_edge, other_corner = gains(config, OTHER_EDGE, OTHER_CORNER)
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=600)
    await tb.calibrate(second, sharing_params(second, True, other_edge, other_corner))
    stream = Stream(tb, second, seed + 1)
    stream.view(ppv)
    await tb.drain()
    watcher.cancel()

    # reset while a truncated view is padded, with a MODES write in the first cycle after release
    tb.set_backpressure(0.3, burst=6)
    headers = len(tb.header_cycles)
    accepted = pixels_accepted(tb)
    stream.view(ppv, pixels=stream.pixels(ppv // 2))
    stream.view(ppv)
    await wait_until(tb, lambda: pixels_accepted(tb) >= accepted + ppv // 2, "the truncated view's pixels")
    await tb.cycles(row * 3 * config.BINS)
    padding = bool(dut.s_axis_tvalid.value) and bool(dut.s_axis_tuser.value) \
        and not bool(dut.s_axis_tready.value)
    if not padding or len(tb.header_cycles) != headers + 1:
        raise TestbenchError("stimulus not in place: the next header is not held by the pads")
    name = "padding"
    write = Access(1 + 2, True, MODES, 1)
    await pulse(tb, name, failures, low_edges=1, assert_phase=0.7, release_phase=0.2, access=write,
                hooks={(0, "fall"): in_reset})
    watcher = cocotb.start_soon(quiet_after_reset(tb, name, failures))
    modes = await tb.read(MODES)
    if modes != 1:
        failures.append(f"{name}: MODES reads {modes} after a write in the first cycle after release")
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await tb.configure(pixels_per_view=ppv, row_pixels=16, timeout=600)
    await tb.calibrate(first, sharing_params(first, True, edge, corner))
    stream = Stream(tb, first, seed + 2)
    tb.set_backpressure(0.2, burst=4)
    for _ in range(2):
        stream.view(ppv)
    await tb.finish()
    watcher.cancel()
    report_resets(tb, failures)


# SOAK
class NeighbourSoak(Soak):
    """The soak with the mode on in most lists, random gains, rows up to ROW_MAX and beyond."""

    def __init__(self, dut, seed, **options):
        super().__init__(dut, seed, **options)
        self.row_changes = 0

    def gain(self):
        roll = self.rng.random()
        if roll < 0.1:
            return 0
        if roll < 0.16:
            return self.rng.choice((-(1 << 15), (1 << 15) - 1))
        return q15(self.rng.uniform(-0.3, 0.3))

    def params(self, degree, rate_shift):
        params = super().params(degree, rate_shift)
        params["modes"] = 1 if self.rng.random() < 0.85 else 0
        params["edge_gain"] = [self.gain() for _ in range(self.cfg.BINS)]
        params["corner_gain"] = [self.gain() for _ in range(self.cfg.BINS)]
        return params

    async def start(self, plan):
        await write_modes(self.tb, plan.params)
        await super().start(plan)

    async def change_row(self):
        # Every third change is above ROW_MAX, so that even a soak of few views draws ROW_WIDE.
        rng = self.rng
        row_max = self.cfg.ROW_MAX
        self.row_changes += 1
        if self.row_changes % 3 == 0:
            row = rng.choice((row_max + 1, rng.randint(row_max + 1, 2 * row_max)))
        else:
            row = rng.choice((1, 2, 3, rng.randint(4, row_max), row_max, row_max))
        await self.tb.write(ROW_PIXELS, min(self.cfg.PIXELS_MAX, row))

    async def bring_up(self):
        await super().bring_up()
        await self.change_row()

    async def traffic(self, cycles):
        await self.change_row()
        await super().traffic(cycles)

    async def stall(self):
        await self.change_row()
        await super().stall()

    async def config(self):
        tb = self.tb
        rng = self.rng
        if rng.random() < 0.6:
            self.ppv = min(self.cfg.PIXELS_MAX, rng.choice(
                (self.base_ppv, rng.randint(1, 2 * self.base_ppv), rng.randint(1, 8))))
            await tb.write(PIXELS_PER_VIEW, self.ppv)
        if rng.random() < 0.7:
            await self.change_row()
        if rng.random() < 0.4:
            self.timeout = rng.choice((self.base_timeout, self.base_timeout // 2, 2 * self.base_timeout))
            await tb.write(VIEW_CLOSE_TIMEOUT, self.timeout)
            tb.view_timeout = self.timeout

    async def reads(self):
        await super().reads()
        registers = [MODES, BUILD2] + [EDGE_GAIN + 4 * b for b in range(self.cfg.BINS)]
        registers += [CORNER_GAIN + 4 * b for b in range(self.cfg.BINS)]
        for address in self.rng.sample(registers, 2):
            await self.tb.read(address)

    async def quiet_reads(self):
        await super().quiet_reads()
        await self.tb.read(ACTIVE_MODES)

    async def wind_down(self):
        # irq_o is checked against ROW_WIDE alone and the bit cleared, because the shared wind-down
        # enables only bits 0 to 7 and expects irq_o to follow every set bit.
        tb = self.tb
        self.stopped = True
        self.feeding = False
        await tb.write(CTRL, 1)
        tb.set_input_gaps(0)
        tb.set_backpressure(0)
        tb.sink.pause = False
        await self.poll_load(None)
        await tb.drain()
        await tb.cycles(EVENT_LAG + 8)
        tb.flush_events()
        row_wide = bool(tb.model.irq_status & IRQ_ROW_WIDE)
        status = await tb.read(IRQ_STATUS)
        tb.watch_commits = False
        await tb.write(IRQ_ENABLE, IRQ_ROW_WIDE)
        await tb.cycles(4)
        if int(tb.dut.irq_o.value) != int(row_wide):
            raise TestbenchError(f"irq_o {int(tb.dut.irq_o.value)} with IRQ_STATUS 0x{status:03x} "
                                 "and ROW_WIDE alone enabled")
        await tb.write(IRQ_STATUS, IRQ_ROW_WIDE)
        await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
        tb.watch_commits = True
        await super().wind_down()

    def report(self):
        super().report()
        trailers = [tdata for tdata, tlast in self.tb.output_log if tlast]
        wide = sum(1 for tdata in trailers if (tdata >> 48) & SUMMARY_ROW_WIDE)
        self.tb.log.info("%d of %d trailers carry ROW_WIDE", wide, len(trailers))
        assert wide > 0, "the soak drew no view with ROW_PIXELS above ROW_MAX and the mode on"


@cocotb.test()
async def test_soak_default(dut):
    await mode_soak(dut, NeighbourSoak, 601, "default")


@cocotb.test()
async def test_soak_bins2(dut):
    await mode_soak(dut, NeighbourSoak, 602, "bins2")


@cocotb.test()
async def test_soak_bins6(dut):
    await mode_soak(dut, NeighbourSoak, 603, "bins6")


@cocotb.test()
async def test_soak_lanes16(dut):
    await mode_soak(dut, NeighbourSoak, 604, "lanes16")


# ACCURACY
def record_predictions(tb):
    """The info of every beat that the model accounts for, in output order."""
    predicted = []
    account = tb.model._account

    def record(beat):
        predicted.append(beat.info)
        account(beat)

    tb.model._account = record
    return predicted


def deepen(rng, pixels, bins):
    """Every fifth pixel gets a few counts a bin (deep line integrals) and every seventh one bin
    at 0 (starved)."""
    for p in range(len(pixels)):
        if p % 5 == 1:
            pixels[p] = [int(c) for c in rng.integers(3, 12, size=bins)]
        elif p % 7 == 2:
            pixels[p][p % bins] = 0
    return pixels


def check_mode_accuracy(tb, calibration, degree, predicted, views, label, mode):
    """Each pixel beat within 2 LSB of the float64 polynomial on the line integrals x that the model
    predicted for it. views holds (pixels, flux) for each 256-pixel view sent. Enough pixels must
    differ from the x of the plain front end, so that the mode was really on."""
    config = tb.config
    out_shift = calibration.params()["out_shift"]
    beats = [tdata for tdata, tlast in tb.output_log if not tlast]
    infos = [info for info in predicted if info.get("kind") == "pixel"]
    assert len(beats) == len(infos) == len(views) * 256
    worst, checked, skipped, deep, moved = 0.0, 0, 0, 0, 0
    for index, (tdata, info) in enumerate(zip(beats, infos)):
        p = index % 256
        pixels, flux = views[index // 256]
        x = info["x"]
        plain = cal.pmd_cal.generate.front_end([pixels[p]], calibration.air[p], calibration.rate,
                                               calibration.rate_shift, flux, calibration.flux_ref)[0]
        moved += int(list(x) != list(plain))
        flags = (tdata >> (16 * config.MATERIALS)) & 0xFF
        if flags & 0x10:  # RANGE: a saturation inside the polynomial voids the bound
            skipped += 1
            continue
        slots = calibration.coefficients[calibration.groups[p]]
        reference = cal.pmd_cal.material_reference(config, degree, slots, x, out_shift)
        deep += int(max(x) >= 0x8000)
        for m in range(config.MATERIALS):
            value = (tdata >> (16 * m)) & 0xFFFF
            value -= (value & 0x8000) << 1
            if abs(reference[m]) > 32767:
                continue
            worst = max(worst, abs(value - reference[m]))
            checked += 1
    tb.log.info("%s, degree %d: worst material error %.3f LSB over %d outputs (%d pixels with "
                "x >= 8.0, %d corrected, %d with RANGE left out)", label, degree, worst, checked, deep,
                moved, skipped)
    record_dir = os.environ.get("PMD_RUN_DIR")
    if record_dir:
        with open(os.path.join(record_dir, "accuracy.txt"), "w") as handle:
            handle.write(f"degree {degree} {mode} 1 worst_lsb {worst:.3f} outputs {checked}\n")
    assert checked > 0 and deep > 0
    assert moved > 256, f"only {moved} pixels changed by the correction"
    assert worst < 2.0, f"material error {worst:.3f} LSB at degree {degree} with {label}"


@cocotb.test()
async def test_accuracy_charge_sharing(dut):
    """Degree 3 with the mode on: outputs within 2 LSB of the float64 polynomial on the same x,
    where x is the corrected line integral that the model predicts for the beat."""
    seed = 19
    degree = 3
    tb = NeighbourTestbench(dut, seed=seed, config=build_config(dut))
    await tb.start()
    config = tb.config
    edge, corner = gains(config)
    calibration = cal.make(config, seed, degree=degree, groups=1, bad=set())
    await tb.configure(pixels_per_view=256, row_pixels=16, timeout=2000)
    await tb.calibrate(calibration, sharing_params(calibration, True, edge, corner))
    stream = Stream(tb, calibration, seed)

    predicted = record_predictions(tb)

    # deep line integrals and starved bins beside a textured field
    rng = np.random.default_rng(seed)
    views = []
    for _ in range(3):
        pixels = deepen(rng, textured(rng, 256, config.BINS, 1000, 20000), config.BINS)
        views.append(pixels)
        stream.view(256, pixels=pixels)
    await tb.finish()

    check_mode_accuracy(tb, calibration, degree, predicted, [(pixels, stream.flux_ref) for pixels in views],
                        "charge sharing", "charge_sharing")


# THROUGHPUT

@cocotb.test()
async def test_throughput_charge_sharing(dut):
    """Full views back to back with the mode on and rows of ROW_MAX, timed over view 2 at the
    input and the output; then a short view again with the mode off, which must differ."""
    seed = 53
    config = build_config(dut)
    tb = NeighbourTestbench(dut, seed=seed, config=config, max_cycles=800_000)
    await tb.start()
    await tb.check_registers([BUILD0, BUILD1, BUILD2])
    pixels = config.PIXELS_MAX
    edge, corner = gains(config)
    calibration = cal.make(config, seed, degree=THROUGHPUT_DEGREE, groups=4)
    await tb.configure(pixels_per_view=pixels, row_pixels=config.ROW_MAX, timeout=4000)
    await tb.calibrate(calibration, sharing_params(calibration, True, edge, corner))
    stream = Stream(tb, calibration, seed)
    tail = textured(np.random.default_rng(seed), 16, config.BINS, 2000, 20000)
    numbers = [stream.next_view, stream.next_view + 1, stream.next_view + 2]
    stream.view(pixels)
    stream.view(pixels)
    stream.view(pixels, pixels=tail)
    await tb.drain()
    headers = tb.header_cycles[-3:]
    trailers = tb.trailer_cycles[-3:]

    await commit_mode(tb, calibration, False, edge, corner)
    off_number = stream.next_view
    stream.view(pixels, pixels=tail)
    await tb.finish()

    cycles_in = headers[2] - headers[1]
    cycles_out = trailers[1] - trailers[0]
    limit = specified_view_cycles(config, THROUGHPUT_DEGREE, pixels, front_end=3 * config.BINS)
    requirement = config == Config() and THROUGHPUT_DEGREE == TARGET_DEGREE
    if requirement:
        limit = min(limit, TARGET_CYCLES_PER_PIXEL * pixels)
    tb.log.info("charge sharing, degree %d: %.4f cycles a pixel between headers, %.4f between "
                "trailers (limit %.4f, %s)", THROUGHPUT_DEGREE, cycles_in / pixels,
                cycles_out / pixels, limit / pixels, "requirement" if requirement else "specification")
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "throughput.txt"), "w") as handle:
            handle.write(f"degree {THROUGHPUT_DEGREE} charge_sharing 1 cycles_per_pixel "
                         f"{cycles_in / pixels:.4f} output_cycles_per_pixel {cycles_out / pixels:.4f} "
                         f"limit {limit / pixels:.4f}\n")

    views = views_out(tb)
    on = view_by_number(views, numbers[2]).pixels[:len(tail)]
    off = view_by_number(views, off_number).pixels[:len(tail)]
    moved = sum(1 for a, b in zip(on, off) if a != b)
    tb.log.info("%d of %d pixels of the short view differ between the modes", moved, len(tail))
    assert moved >= len(tail) // 2, f"only {moved} of {len(tail)} pixels changed with the mode on"
    assert cycles_in <= limit, f"{cycles_in / pixels:.4f} cycles a pixel at the input, limit {limit / pixels:.4f}"
    assert cycles_out <= limit, f"{cycles_out / pixels:.4f} cycles a pixel at the output, limit {limit / pixels:.4f}"
