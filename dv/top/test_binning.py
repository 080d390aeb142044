import dataclasses
import itertools
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import calibration as cal
from binning_stimulus import (ALL_MODES, IRQ_ROW_WIDE, MODE_BINNING, STATUS_IN_FLIGHT,
                              SUMMARY_NEW_CALIBRATION, BinningTestbench, Views, bad_set, binned,
                              block_count, check_modes, class_counts, differing, first_set, frame,
                              layout_list, mode_params)
from calibration import AIR, BAD, MAP, RATE, Descriptor
from drift_stimulus import (DRIFT, DRIFT_ESTIMATE, DRIFT_OFFSET, MODE_DRIFT, DriftWatch, drift_word,
                            read_drift)
from neighbour_stimulus import MODES, ModesMixin, build_config, view_by_number, views_out
from pileup_stimulus import (ERR_MODE_TABLE, check_irq_line, error_fields, full_list,
                             plausible_table, refused, spread_counts, start_pending_list)
from pmd_model import Config
from pmd_tb import (ACTIVE_MODES, CTRL, EVENT_LAG, IRQ_COMMIT_DONE, IRQ_ENABLE, IRQ_STATUS, LOAD_BUSY,
                    LOAD_PENDING, LOAD_STATUS, LOADED, MODE_CHARGE_SHARING, MODE_PILEUP,
                    PIXELS_PER_VIEW, ROW_PIXELS, STATUS, VIEW_CLOSE_TIMEOUT, TestbenchError)
from test_neighbour import check_mode_accuracy, record_predictions, wait_until
from test_pileup import PileupSetup, PileupSoak
from test_protocol import wait_list_read
from test_resets import (Access, ResetTestbench, check_reset_values, hold_arready_in_reset,
                         reset_padding, reset_queues_full)
from test_resets import report as report_resets
from test_soak import soak
from test_throughput import TARGET_CYCLES_PER_PIXEL, TARGET_DEGREE, front_end_cycles


# BENCH
async def binning_bench(dut, seed, ppv=256, row=16, modes=MODE_BINNING, **options):
    """The first set of first_set with MODES and the gains of the modes, and views of it."""
    setup = await first_set(dut, seed, BinningTestbench, mode_params, ppv, row, modes, **options)
    return setup.tb, setup.physical, setup.tables, Views(setup.tb, setup.physical, seed)


async def commit(tb, tables, modes, layout=False, **changes):
    """A list that sets the modes, with AIR and MAP of tables when layout is set."""
    await tb.load(layout_list(tables) if layout else [], mode_params(tables, modes, **changes))
    await check_modes(tb, modes)


async def set_view(tb, ppv, row, timeout=None):
    await tb.write(PIXELS_PER_VIEW, ppv)
    await tb.write(ROW_PIXELS, row)
    if timeout is not None:
        await tb.write(VIEW_CLOSE_TIMEOUT, timeout)
        tb.view_timeout = timeout


async def check_idle(tb):
    """STATUS with the output drained: the model compares it, and IN_FLIGHT must be clear."""
    status = await tb.read(STATUS)
    if status & STATUS_IN_FLIGHT:
        raise TestbenchError(f"STATUS 0x{status:02x}: IN_FLIGHT set with every view drained")


def shifted(tables, delta, swap_groups=False):
    """The binned set with AIR moved by delta and, if asked, the groups of the map exchanged."""
    air = [[max(0, min(value + delta, 0xFFFF)) for value in entry] for entry in tables.air]
    groups = list(tables.groups)
    if swap_groups:
        used = sorted(set(groups))
        swap = dict(zip(used, used[1:] + used[:1]))
        groups = [swap[g] for g in groups]
    return dataclasses.replace(tables, air=air, groups=groups)


# MODES
async def twin_modes(dut, seed, modes, other, make_views, ppv=256, row=16, bad=None):
    """Views with modes, then the same views with other (binning kept), which must differ in at
    least half of their blocks. make_views(views) returns (pixels, ppv) pairs."""
    tb, physical, tables, views = await binning_bench(dut, seed, ppv=ppv, row=row, modes=modes,
                                                      bad=bad)
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.3, burst=8)
    shapes = make_views(views)
    first = [views.send(pixels, ppv, row, True) for pixels, ppv in shapes]
    await tb.drain()

    tb.set_backpressure(0)
    await commit(tb, tables, other)
    second = [views.send(pixels, ppv, row, True) for pixels, ppv in shapes]
    await tb.finish()
    views.assert_good(bad_set(physical))
    out = views_out(tb)
    for (pixels, ppv), a, b in zip(shapes, first, second):
        if len(pixels) < ppv:
            continue
        blocks = block_count(ppv, row)
        moved = differing(out, a, b)
        tb.log.info("view %d: %d of %d blocks differ with MODES 0x%x", a, moved, blocks, other)
        assert moved >= blocks // 2, f"only {moved} of {blocks} blocks of view {a} changed"
    return tb


@cocotb.test()
async def test_alone(dut):
    """Binning alone over phantom and textured views in rows of 16 and 64 and at a brighter
    flux, under input gaps and output backpressure; then a list with AIR and MAP turns it off
    and the same view runs one beat a pixel."""
    seed = 901
    tb, physical, tables, views = await binning_bench(dut, seed, row=16)
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.3, burst=8)
    phantom = views.phantom(256)
    views.send(phantom, 256, 16, True)
    views.send(views.textured(256), 256, 16, True)
    views.send(views.phantom(256), 256, 16, True, flux=int(views.flux * 1.3))
    await tb.drain()
    await tb.write(ROW_PIXELS, 64)
    views.send(views.textured(256), 256, 64, True)
    views.send(views.phantom(256), 256, 64, True)
    await tb.drain()

    tb.set_backpressure(0)
    await tb.write(ROW_PIXELS, 16)
    await commit(tb, physical, 0, layout=True)
    views.send(phantom, 256, 16, False, new_calibration=True)
    await tb.finish()
    views.assert_good(bad_set(physical))


@cocotb.test()
async def test_with_charge_sharing(dut):
    """Binning with charge sharing on textured and phantom views and a truncated one; the views
    again with binning alone must differ."""
    def make(views):
        return [(views.textured(256, 2000, 30000), 256), (views.phantom(256), 256),
                (views.textured(200), 256)]

    await twin_modes(dut, 902, MODE_BINNING | MODE_CHARGE_SHARING, MODE_BINNING, make)


@cocotb.test()
async def test_with_pileup(dut):
    """Binning with pile-up correction on counts spread over every rate segment and a phantom;
    the views again with binning alone must differ."""
    def make(views):
        rng = np.random.default_rng(903)
        bins = views.tb.config.BINS
        return [(spread_counts(rng, 256, bins), 256), (views.phantom(256), 256),
                (spread_counts(rng, 181, bins), 256)]

    await twin_modes(dut, 903, MODE_BINNING | MODE_PILEUP, MODE_BINNING, make)


@cocotb.test()
async def test_all_modes(dut):
    """Every mode on, with bad pixels, in rows of 15; the views again with binning alone must
    differ."""
    def make(views):
        return [(views.textured(240, 2000, 30000), 240), (views.phantom(240), 240),
                (views.textured(100), 240)]

    bad = {0, 14, 15, 29, 31, 46, 60, 61, 75, 76, 120, 121, 135, 136, 199}
    await twin_modes(dut, 904, ALL_MODES, MODE_BINNING, make, ppv=240, row=15, bad=bad)


# VIEWS OF 4,000 PIXELS
@cocotb.test()
async def test_view_4000(dut):
    """Views of 4,000 pixels in rows of 64, whose last block row has 16 blocks past the view.
    Two back-to-back views are drained with STATUS.IN_FLIGHT clear. Two reloads of AIR and MAP
    with binning kept then run under traffic, the second STARTed right after the first commits,
    so that its capture waits for the old epoch to drain. Both must commit, IN_FLIGHT must be
    clear once the views have drained, and no view may lose a block."""
    seed = 905
    ppv, row = 4000, 64
    tb, physical, tables, views = await binning_bench(dut, seed, ppv=ppv, row=row,
                                                      max_cycles=600_000)
    counts = class_counts(ppv, row, ppv, set())
    tb.log.info("block classes of a full view with no bad pixel: %s", counts)
    tb.set_backpressure(0.2, burst=4)
    for _ in range(2):
        views.send(views.phantom(ppv), ppv, row, True)
    await tb.drain()
    await check_idle(tb)

    # The first list commits when view 2 ends, with no view active, and the second is held
    # until the blocks of view 2 have left.
    first, second = shifted(tables, 150, swap_groups=True), shifted(tables, -150)
    commits = await tb.start_list(layout_list(first), mode_params(tables, MODE_BINNING))
    views.send(views.phantom(ppv), ppv, row, True)
    await tb.wait_commit(commits, limit=120_000)
    await tb.wait_list_end(limit=20_000)
    commits = await tb.start_list(layout_list(second), mode_params(tables, MODE_BINNING))
    headers = len(tb.header_cycles)
    views.send(views.phantom(ppv), ppv, row, True)
    # a short last view, which only has to show the second commit
    await wait_until(tb, lambda: len(tb.header_cycles) > headers, "header of view 4", limit=40_000)
    await tb.write(PIXELS_PER_VIEW, 256)
    views.send(views.phantom(256), 256, row, True)
    await tb.wait_commit(commits, limit=120_000)
    await tb.wait_list_end(limit=20_000)
    await tb.drain()
    await check_idle(tb)
    await tb.finish()
    views.assert_good(bad_set(physical))
    out = views_out(tb)
    marks = [bool(view_by_number(out, s.number).summary & SUMMARY_NEW_CALIBRATION)
             for s in views.sent]
    tb.log.info("NEW_CALIBRATION of the views: %s", marks)
    assert marks == [True, False, False, True, True], f"NEW_CALIBRATION on views {marks}"


# VIEW ENDS AND SHAPES
@cocotb.test()
async def test_view_ends(dut):
    """Views padded by the next header and by the idle timeout, a header alone, overlong views
    with cut beats, at rows of 16 and 7, with bad pixels beside the pads."""
    seed = 906
    bad = {36, 97, 198, 199, 240}
    tb, physical, tables, views = await binning_bench(dut, seed, row=16, bad=bad, timeout=400)
    tb.set_backpressure(0.3, burst=6)
    views.send(views.textured(200), 256, 16, True)
    views.send(views.textured(256 + 20), 256, 16, True)
    views.send([], 256, 16, True)
    views.send(views.textured(241), 256, 16, True)
    views.send(views.textured(150), 256, 16, True)
    await tb.drain()
    await set_view(tb, 100, 7)
    views.send(views.textured(99), 100, 7, True)
    views.send(views.textured(103), 100, 7, True)
    views.send(views.textured(50), 100, 7, True)
    await tb.finish()
    views.assert_good(bad)


@cocotb.test()
async def test_view_shapes(dut):
    """Odd rows, odd row counts, one-row, one-column and one-pixel views and rows of ROW_MAX."""
    seed = 907
    config = build_config(dut)
    tb, physical, tables, views = await binning_bench(dut, seed, row=16, timeout=400)
    row_max = config.ROW_MAX
    shapes = [(80, 16), (100, 7), (126, 63), (64, 64), (20, 64), (1, 16), (1, 1), (9, 1), (48, 2),
              (2 * row_max, row_max), (3 * row_max - 3, row_max - 1), (2, 3), (5, 3)]
    tb.set_backpressure(0.25, burst=5)
    for ppv, row in shapes:
        await set_view(tb, ppv, row)
        views.send(views.textured(ppv), ppv, row, True)
        if ppv < 32:
            views.send(views.textured(ppv), ppv, row, True)
        await tb.drain()
    await tb.finish()
    views.assert_good(bad_set(physical))


# BAD BLOCKS
# Rows of 16 give block rows of 8. The bad pixels make block 0 and the last block of block row
# 1 bad, both ends of block row 2, blocks 3 and 4 of block row 3, the whole of block row 4 and
# three of the four members of block (5, 5). In the view cut at 200 pixels, block (6, 3) is
# bad and padded and block (6, 4) is padded.
BAD_BLOCK_PIXELS = ({0, 1, 16, 17} | {46, 47, 62, 63} | {64, 65, 80, 81, 78, 79, 94, 95}
                    | {102, 103, 104, 105, 118, 119, 120, 121} | set(range(128, 160))
                    | {170, 171, 186} | {196, 198, 199})
# In rows of 15 the last block of a block row has two members, pixels 44 and 59 of block (1, 7).
ROW_END_PIXELS = {44, 59}


@cocotb.test()
async def test_bad_blocks(dut):
    """Bad blocks from the BAD map at both ends of a block row, two adjacent, a whole bad block
    row, three bad members of four, bad and padded members, and a two-member block at the end
    of an odd row, under output backpressure."""
    seed = 908
    bad = BAD_BLOCK_PIXELS | ROW_END_PIXELS
    tb, physical, tables, views = await binning_bench(dut, seed, row=16, bad=bad, timeout=400)
    for real, ppv, row in ((256, 256, 16), (200, 256, 16), (150, 150, 15)):
        classes = class_counts(ppv, row, real, bad)
        tb.log.info("%d of %d pixels in rows of %d: %s", real, ppv, row, classes)
    tb.set_backpressure(0.3, burst=6)
    views.send(views.textured(256), 256, 16, True)
    views.send(views.textured(200), 256, 16, True)
    views.send(views.textured(256), 256, 16, True)
    await tb.drain()
    await set_view(tb, 150, 15)
    views.send(views.textured(150), 150, 15, True)
    await tb.finish()
    views.assert_good(bad)


# MODE CHANGES UNDER BACKPRESSURE
async def layout_pending(tb, tables, modes):
    """A list of AIR and MAP that ends while a view is active, so its commit waits."""
    await start_pending_list(tb, layout_list(tables), mode_params(tables, modes))


async def hand_over(tb, views, tail, pixels, stall, ppv, row, binned):
    """With the output stalled, the withheld tail of the open view and then the next view. The
    stall lasts until the next header has been accepted and stall cycles more, so that the beats
    of both views meet in the pipeline; the output then resumes under backpressure."""
    tb.set_backpressure(0)
    tb.sink.pause = True
    headers = len(tb.header_cycles)
    for counts in tail:
        tb.send_beat(tb.pixel_word(counts), 0)
    views.send(pixels, ppv, row, binned, new_calibration=True)
    views.sent[-1].sent = ppv
    for _ in range(4 * stall):
        if len(tb.header_cycles) > headers:
            break
        await tb.cycles(1)
    await tb.cycles(stall)
    tb.sink.pause = False
    tb.set_backpressure(0.4, burst=12)


@cocotb.test()
async def test_mode_toggle_backpressure(dut):
    """Views A, B and C back to back under output backpressure, with a commit that turns
    binning on between A and B and one that turns it off between B and C. Each list waits while
    the last 16 pixels of the view before are withheld, which are then sent with the output
    stalled and the next view behind them. B must yield one beat a block, A and C one a pixel,
    in order and each with its trailer."""
    seed = 909
    tb, physical, tables, views = await binning_bench(dut, seed, row=16, modes=0)
    binned_set = binned(physical, 256, 16)
    views.send(views.phantom(256), 256, 16, False, new_calibration=True)
    await tb.drain()
    await tb.write(VIEW_CLOSE_TIMEOUT, 20_000)
    tb.view_timeout = 20_000
    a, b, c = views.phantom(256), views.textured(256), views.phantom(256)
    hold = 16
    stall = 48 * 3 * tb.config.BINS
    tb.set_backpressure(0.4, burst=12)
    views.send(a[:-hold], 256, 16, False, new_calibration=False)
    views.sent[-1].sent = 256
    await tb.wait_input_sent()
    await layout_pending(tb, binned_set, MODE_BINNING)
    await hand_over(tb, views, a[-hold:], b[:-hold], stall, 256, 16, True)
    await tb.wait_input_sent()
    await layout_pending(tb, physical, 0)
    await hand_over(tb, views, b[-hold:], c, stall, 256, 16, False)
    await tb.wait_input_sent()
    await tb.write(VIEW_CLOSE_TIMEOUT, 500)
    tb.view_timeout = 500
    await tb.finish()
    await check_modes(tb, 0)
    views.assert_good(bad_set(physical))
    headers = {tdata & 0xFFFFFFFF: cycle for cycle, tuser, tdata in tb.accepted_log if tuser}
    for name, sent, earlier in (("B", views.sent[2], 512), ("C", views.sent[3], 512 + 64)):
        left = sum(1 for cycle in tb.pixel_cycles if cycle < headers[sent.number])
        tb.log.info("header of view %s: %d beats of the views before it still to leave", name,
                    earlier - left)
        assert earlier - left >= 4, f"only {earlier - left} earlier beats in flight at the " \
            f"header of view {name}"


# BLOCKS PAST THE VIEW AND A HELD LIST
async def watch_merges(tb, merges, counts, epoch):
    """Record the merge delta of every block leaving the binning unit. Once counts[1] is set,
    the next pixel handed on by the ingress opens a window, and counts[0] takes the lowest
    in-flight count of the epoch at each later edge until counts[1] is cleared."""
    dut = tb.dut
    binning = dut.u_binning
    sequencer = dut.u_view_seq
    width = len(sequencer.in_flight_q) // 2
    open_window = False
    while True:
        await RisingEdge(dut.clk_i)
        if open_window and counts[1]:
            count = int(sequencer.in_flight_q.value) >> (width * epoch[0]) & ((1 << width) - 1)
            counts[0] = min(counts[0], count)
        open_window = counts[1] and (open_window or bool(int(sequencer.pixel_in_i.value)))
        if int(binning.merge_valid_o.value):
            merges.append(binning.merge_delta_o.value.to_signed())


async def owed_blocks_drain(dut, seed, header_behind):
    """View A has ROW_PIXELS = ROW_MAX and one pixel in its last even row, so that ROW_MAX / 2 - 1
    of its blocks lie past the view, at degree 1 with one group and no output stall. A list of
    AIR and MAP ends while A's last pixel is withheld, and a second list is STARTed while its
    commit is pending. The pixel is then sent, with view B's header right behind it if asked.
    The first list commits between A and B, and the second must not read its descriptor before
    A's last block has left the output. The merge delta of every block must be the model's, and
    the count of A's epoch must stay above zero until A's last block has left the binning unit."""
    config = build_config(dut)
    row = config.ROW_MAX
    ppv = 2 * row + 1
    tb, physical, tables, views = await binning_bench(dut, seed, ppv=ppv, row=row, degree=1,
                                                      groups=1, timeout=20_000)
    predicted = record_predictions(tb)
    merges = []
    lowest = [1 << 30, False]
    epoch = [0]
    cocotb.start_soon(watch_merges(tb, merges, lowest, epoch))
    tb.set_backpressure(0)
    blocks = block_count(ppv, row)
    views.send(views.phantom(ppv), ppv, row, True)
    await tb.drain()

    # view A without its last pixel, and the first list pending behind it
    params = mode_params(tables, MODE_BINNING)
    first, second = layout_list(shifted(tables, 120)), layout_list(shifted(tables, -120))
    pixels = views.phantom(ppv)
    before = len(tb.pixel_cycles)
    last_merge = len(merges) + blocks
    views.send(pixels[:-1], ppv, row, True, new_calibration=False)
    views.sent[-1].sent = ppv
    await tb.wait_input_sent()
    epoch[0] = int(dut.u_view_seq.epoch_q.value)
    await start_pending_list(tb, first, params)
    base = tb.place_list(second)
    start = tb.cycle
    commits = await tb.start_list(second, params, base=base)
    status = await tb.read(LOAD_STATUS, check=False)
    if status & (LOAD_BUSY | LOAD_PENDING) != LOAD_BUSY | LOAD_PENDING:
        raise TestbenchError(f"LOAD_STATUS 0x{status:08x}: the second START is not held")

    # the last pixel, then B at once or nothing
    lowest[1] = True
    tb.send_beat(tb.pixel_word(pixels[-1]), 0)
    if header_behind:
        views.send(views.phantom(ppv), ppv, row, True, new_calibration=True)
    await wait_until(tb, lambda: len(merges) >= last_merge, "the last block of view A",
                     limit=20_000)
    lowest[1] = False
    read = await wait_list_read(tb, base, start, limit=40_000)
    drain = tb.pixel_cycles[before + blocks - 1]
    tb.log.info("view A: lowest in-flight count of epoch %d %d from its last pixel to its last "
                "block, last block out at %d, second list read at %d (%+d)", epoch[0],
                lowest[0], drain, read, read - drain)
    assert lowest[0] < 1 << 30, "no in-flight count sampled in the window"
    assert lowest[0] >= 1, f"epoch {epoch[0]} drained while view A owed blocks"
    assert read > drain, f"second list read at {read}, before view A drained at {drain}"
    await tb.wait_commit(commits, limit=120_000)
    await tb.wait_list_end(limit=20_000)

    # a view of the second list's tables
    await tb.write(VIEW_CLOSE_TIMEOUT, 500)
    tb.view_timeout = 500
    views.send(views.phantom(ppv), ppv, row, True, new_calibration=True)
    await tb.finish()
    await check_idle(tb)
    views.assert_good(bad_set(physical))

    expected = [1 - info["absorbed"] for info in predicted
                if info["kind"] in ("pixel", "pad") and info.get("binned")]
    tb.log.info("%d blocks merged, %d predicted, A's last %d: %s", len(merges), len(expected),
                row // 2, merges[last_merge - row // 2:last_merge])
    assert merges == expected, "merge deltas differ from the model's, first at merge " \
        f"{next(k for k, (a, b) in enumerate(zip(merges + [None], expected + [None])) if a != b)}"


@cocotb.test()
async def test_owed_drain(dut):
    await owed_blocks_drain(dut, 914, header_behind=False)


@cocotb.test()
async def test_owed_drain_header(dut):
    await owed_blocks_drain(dut, 915, header_behind=True)


# OWED BLOCKS OF A FULL BLOCK ROW
async def watch_input(tb, beats, watch):
    """Count the cycles with s_axis_tvalid low between the first beat offered and the handshake
    of the beats-th beat, and record the cycle of that handshake."""
    dut = tb.dut
    accepted = 0
    offered = False
    while accepted < beats:
        await RisingEdge(dut.clk_i)
        if int(dut.s_axis_tvalid.value):
            offered = True
            if int(dut.s_axis_tready.value):
                accepted += 1
                watch["last"] = tb.cycle
        elif offered:
            watch["gaps"] += 1


@cocotb.test()
async def test_owed_full_row(dut):
    """Charge sharing and binning at degree 1, views of 2 * W + 1 pixels in rows of W = ROW_MAX
    and ROW_MAX - 1, so that the last pixel opens block row 1 alone and ROW_MAX / 2 - 1 blocks
    are owed. Each view is one header and its pixels with TVALID high in every cycle, the
    output always ready, and nothing behind it, so the idle timeout closes it. Every block must
    leave before the close. Two views in rows of ROW_MAX, back to back with the output ready one
    cycle in 21, then repeat the case with stall runs that the output port sets."""
    seed = 916
    config = build_config(dut)
    row_max = config.ROW_MAX
    modes = MODE_CHARGE_SHARING | MODE_BINNING
    front_end = front_end_cycles(config, MODE_CHARGE_SHARING)

    # Charge sharing holds row 1 until the last pixel arrives, so both block rows are formed
    # after it. The timeout is twice their time at the front end's rate, so blocks that wait
    # for the close are late by a wide margin.
    timeout = 4 * (row_max // 2) * max(front_end, config.rounds(1))
    tb, physical, tables, views = await binning_bench(dut, seed, ppv=2 * row_max + 1, row=row_max,
                                                      modes=modes, degree=1, bad=set(),
                                                      timeout=timeout, enable=False)
    await tb.write(CTRL, 1)
    tb.set_backpressure(0)
    header = len(tb.header_beats(0, 0))

    for row in (row_max, row_max - 1):
        ppv = 2 * row + 1
        await set_view(tb, ppv, row)
        blocks = block_count(ppv, row)
        width, _ = frame(ppv, row)
        counts = class_counts(ppv, row, ppv, set())
        before = len(tb.pixel_cycles)
        watch = {"gaps": 0, "last": None}
        watcher = cocotb.start_soon(watch_input(tb, header + ppv, watch))
        views.send(views.phantom(ppv), ppv, row, True)
        await tb.drain()
        watcher.cancel()

        # timing at the ports
        where = f"rows of {row}"
        assert watch["last"] is not None, f"{where}: the view's last pixel was not accepted"
        assert watch["gaps"] == 0, f"{where}: s_axis_tvalid low in {watch['gaps']} cycles"
        out = tb.pixel_cycles[before:]
        assert len(out) == blocks, f"{where}: {len(out)} block beats, expected {blocks}"
        owed = out[width:]
        gaps = [b - a for a, b in zip(out[width - 1:], owed)]
        tb.log.info("%s: %s, %d owed blocks, last pixel at %d, block row 1 from %+d to %+d, "
                    "largest gap %d, close at %+d", where, counts, width - 1, watch["last"],
                    out[width] - watch["last"], out[-1] - watch["last"], max(gaps), timeout)
        assert out[-1] < watch["last"] + timeout, \
            f"{where}: last block out {out[-1] - watch['last']} cycles after the last pixel, " \
            f"the idle timeout closes the view after {timeout}"
        assert tb.trailer_cycles[-1] > out[-1], f"{where}: trailer ahead of the last block"

    # output ready one cycle in 21
    ppv = 2 * row_max + 1
    await set_view(tb, ppv, row_max)
    tb.sink.set_pause_generator(itertools.cycle([True] * 20 + [False]))
    before = len(tb.pixel_cycles)
    for _ in range(2):
        views.send(views.phantom(ppv), ppv, row_max, True)
    await tb.drain()
    tb.set_backpressure(0)
    out = len(tb.pixel_cycles) - before
    assert out == 2 * block_count(ppv, row_max), \
        f"output ready 1 in 21: {out} block beats, expected {2 * block_count(ppv, row_max)}"

    await tb.finish()
    views.assert_good()


# ROW_WIDE
@cocotb.test()
async def test_row_wide(dut):
    """With binning on, a view with ROW_PIXELS = ROW_MAX + 1 between binned views: it runs one
    beat a pixel, carries ROW_WIDE in its trailer and sets IRQ_STATUS.ROW_WIDE and irq_o, and
    ROW_PIXELS = ROW_MAX still runs binned."""
    seed = 910
    config = build_config(dut)
    row_max = config.ROW_MAX
    tb, physical, tables, views = await binning_bench(dut, seed, row=16)
    await tb.write(IRQ_STATUS, IRQ_ROW_WIDE)
    tb.set_backpressure(0.3, burst=8)
    headers = len(tb.header_cycles)
    views.send(views.textured(256), 256, 16, True)
    await wait_until(tb, lambda: len(tb.header_cycles) > headers, "header of view A")
    await tb.write(ROW_PIXELS, row_max + 1)
    views.send(views.textured(256), 256, row_max + 1, False, wide=True)
    status = await tb.read(IRQ_STATUS)
    assert not status & IRQ_ROW_WIDE, f"IRQ_STATUS 0x{status:03x} before the wide view's header"
    await wait_until(tb, lambda: len(tb.header_cycles) > headers + 1, "header of the wide view",
                     limit=40_000)
    await tb.write(ROW_PIXELS, row_max)
    views.send(views.textured(256), 256, row_max, True)
    status = await tb.read(IRQ_STATUS)
    assert status & IRQ_ROW_WIDE, f"IRQ_STATUS 0x{status:03x} after the wide view's header"
    await tb.drain()
    tb.set_backpressure(0)
    await check_irq_line(tb, IRQ_COMMIT_DONE | IRQ_ROW_WIDE, 1)
    await tb.write(IRQ_STATUS, IRQ_ROW_WIDE)
    await check_irq_line(tb, IRQ_COMMIT_DONE | IRQ_ROW_WIDE, 0)
    await tb.finish()
    views.assert_good(bad_set(physical))


# LISTS THAT CHANGE BINNING
@cocotb.test()
async def test_refused_list(dut):
    """After a first list with binning off, lists that turn it on with AIR alone, MAP alone and
    neither (RATE and BAD, and an empty list) are refused with MODE_TABLE at index DESC_COUNT
    and LOAD_ERROR, and views between them keep running one beat a pixel with the old tables.
    A list with both commits binning; lists that turn it off again without both are refused in
    the same way, the binned views going on, and a list with both then commits."""
    seed = 911
    tb, physical, tables, views = await binning_bench(dut, seed, row=16, modes=0,
                                                      max_cycles=900_000)
    binned_set = binned(physical, 256, 16)
    images = binned_set.images()
    air, layout_map = Descriptor(AIR, images[AIR]), Descriptor(MAP, images[MAP])
    others = [Descriptor(RATE, images[RATE]), Descriptor(BAD, images[BAD])]
    tb.set_backpressure(0.2, burst=4)
    pixels = views.phantom(256)
    views.send(pixels, 256, 16, False)
    await tb.drain()

    on = mode_params(binned_set, MODE_BINNING)
    for descriptors in ([air], [layout_map], others, []):
        views.send(pixels, 256, 16, False)
        await refused(tb, descriptors, on, ERR_MODE_TABLE, len(descriptors))
        await check_modes(tb, 0)
        views.send(pixels, 256, 16, False)
        await tb.drain()
    await tb.check_registers([LOADED, STATUS])

    await commit(tb, binned_set, MODE_BINNING, layout=True)
    views.send(pixels, 256, 16, True, new_calibration=True)
    off = mode_params(physical, 0)
    images = physical.images()
    for descriptors in ([Descriptor(AIR, images[AIR])], [Descriptor(MAP, images[MAP])], []):
        await refused(tb, descriptors, off, ERR_MODE_TABLE, len(descriptors))
        await check_modes(tb, MODE_BINNING)
        views.send(pixels, 256, 16, True, new_calibration=False)
        await tb.drain()
    await commit(tb, physical, 0, layout=True)
    views.send(pixels, 256, 16, False, new_calibration=True)
    await tb.finish()
    views.assert_good(bad_set(physical))
    out = views_out(tb)
    plain = [s.number for s in views.sent if not s.binned]
    changed = [n for n in plain[1:9] if differing(out, plain[0], n)]
    assert not changed, f"views {changed} differ from the first view; a refused list took effect"


# RELOAD UNDER TRAFFIC
async def reload_while_streaming(tb, views, descriptors, params, ppv, row):
    """START a list and keep binned views flowing until it commits."""
    commits = await tb.start_list(descriptors, params)
    for _ in range(4000):
        if tb.commits_seen > commits:
            break
        if tb.source.count() < ppv:
            views.send(views.phantom(ppv), ppv, row, True)
        await tb.cycles(32)
    else:
        raise TestbenchError("the reload never committed")
    await tb.wait_list_end()


@cocotb.test()
async def test_reload_under_traffic(dut):
    """Reloads while binned views stream under input gaps and output backpressure: AIR and MAP
    with the groups exchanged, AIR alone, and AIR and MAP with charge sharing turned on. Every
    view keeps its blocks, and one view carries NEW_CALIBRATION for each commit."""
    seed = 912
    tb, physical, tables, views = await binning_bench(dut, seed, row=16, groups=3,
                                                      max_cycles=900_000)
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.2, burst=6)
    views.send(views.phantom(256), 256, 16, True)
    commits = tb.commits_seen
    params = mode_params(tables, MODE_BINNING)
    await reload_while_streaming(tb, views, layout_list(shifted(tables, 200, swap_groups=True)),
                                 params, 256, 16)
    await reload_while_streaming(tb, views, layout_list(shifted(tables, -100))[:1], params, 256, 16)
    await reload_while_streaming(tb, views, layout_list(tables),
                                 mode_params(tables, MODE_BINNING | MODE_CHARGE_SHARING), 256, 16)
    for _ in range(2):
        views.send(views.phantom(256), 256, 16, True)
    await tb.finish()
    views.assert_good(bad_set(physical))
    out = views_out(tb)
    marked = sum(1 for view in out if view.summary & SUMMARY_NEW_CALIBRATION)
    tb.log.info("%d views, %d marked NEW_CALIBRATION for %d reloads", len(out), marked,
                tb.commits_seen - commits)
    assert marked == tb.commits_seen, f"{marked} views marked for {tb.commits_seen} commits"


# RESET
class BinningResetTestbench(ModesMixin, ResetTestbench):
    pass


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset with binned views in flight and the output stalled, with an ACTIVE_MODES read in
    the first cycle after the release; then reset again while a truncated binned view is padded,
    with a MODES write of BINNING in that cycle. Each reset is followed by a set with binning on
    and views that must be whole."""
    seed = 913
    tb = BinningResetTestbench(dut, seed=seed, max_cycles=700_000)
    tb.check_first_rready = True
    config = tb.config
    await tb.start()
    cocotb.start_soon(hold_arready_in_reset(tb))
    ppv, row = 256, 16
    physical = cal.make(config, seed, groups=2)
    tables = binned(physical, ppv, row)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=500)
    await tb.load(full_list(tables, plausible_table(config, seed), cal.groups_of(physical)),
                  mode_params(tables, MODE_BINNING))
    views = Views(tb, physical, seed)
    failures = []

    tb.set_backpressure(0.2, burst=4)
    for _ in range(3):
        views.send(views.phantom(ppv), ppv, row, True)

    name = "blocks in flight"
    read = Access(3 + 2, False, ACTIVE_MODES, 0)
    watcher = await reset_queues_full(tb, name, failures, 64 + 20, read)
    await check_reset_values(tb, failures, name)
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=600)
    await tb.load(full_list(tables, plausible_table(config, seed + 1), cal.groups_of(physical)),
                  mode_params(tables, MODE_BINNING))
    views = Views(tb, physical, seed + 1, first=5000)
    views.send(views.phantom(ppv), ppv, row, True)
    await tb.drain()
    watcher.cancel()

    # reset while the pads of a truncated view are formed into blocks
    tb.set_backpressure(0.3, burst=6)
    headers = len(tb.header_cycles)
    views.send(views.phantom(ppv // 2), ppv, row, True)
    views.send(views.phantom(ppv), ppv, row, True)
    accepted = tb.input_beats
    await wait_until(tb, lambda: tb.input_beats >= accepted + ppv // 2, "the truncated view's pixels")
    await tb.cycles(row * 3 * config.BINS)
    name = "padding"
    write = Access(1 + 2, True, MODES, MODE_BINNING)
    watcher = await reset_padding(tb, name, failures, headers, write)
    modes = await tb.read(MODES)
    if modes != MODE_BINNING:
        failures.append(f"{name}: MODES reads {modes} after a write in the first cycle after release")
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=600)
    await tb.load(full_list(tables, plausible_table(config, seed + 2), cal.groups_of(physical)),
                  mode_params(tables, MODE_BINNING))
    views = Views(tb, physical, seed + 2, first=7000)
    tb.set_backpressure(0.2, burst=4)
    for _ in range(2):
        views.send(views.phantom(ppv), ppv, row, True)
    await tb.finish()
    watcher.cancel()
    views.assert_good(bad_set(physical))
    report_resets(tb, failures)


# ACCURACY
def deepen_blocks(rng, pixels, row, bins):
    """Every member of every fifth block gets a few counts a bin (deep line integrals), and one
    bin of every member of every seventh block is 0 (starved)."""
    width = -(-row // 2)
    for p in range(len(pixels)):
        r, c = divmod(p, row)
        k = (r // 2) * width + c // 2
        if k % 5 == 1:
            pixels[p] = [int(v) for v in rng.integers(1, 4, size=bins)]
        elif k % 7 == 2:
            pixels[p][k % bins] = 0
    return pixels


@cocotb.test()
async def test_accuracy(dut):
    """Degree 3 with binning on, views of 1,024 pixels in rows of 64 (256 blocks): outputs within
    2 LSB of the float64 polynomial of the same coefficients on the x that the model predicts
    for each block."""
    seed = 39
    degree = 3
    config = build_config(dut)
    physical = cal.make(config, seed, degree=degree, groups=1, bad=set())
    tb, physical, tables, views = await binning_bench(dut, seed, ppv=1024, row=64,
                                                      physical=physical)
    predicted = record_predictions(tb)
    rng = np.random.default_rng(seed)
    sent = []
    for ratio in (1.0, 1.0, 1.3):
        pixels = deepen_blocks(rng, views.phantom(1024), 64, config.BINS)
        flux = int(round(views.flux * ratio))
        views.send(pixels, 1024, 64, True, flux=flux)
        sent.append((pixels, flux))
    await tb.finish()
    views.assert_good()
    check_mode_accuracy(tb, tables, degree, predicted, sent, "binning", "binning")


# THROUGHPUT
def binned_view_cycles(config, degree, ppv, row, front_end):
    """The specification's bound on a binned view between equivalent points of consecutive
    back-to-back views."""
    width, height = frame(ppv, row)
    lanes = width * config.rounds(degree) + front_end
    return height * (row * front_end + max(row * front_end, lanes)) + row * front_end + 2


async def binned_throughput(dut, seed, modes):
    """Views back to back with the given modes and rows of ROW_MAX, timed over view 2 at the
    input and the output. The views are full at the default build and of 1,024 pixels at the
    others."""
    config = build_config(dut)
    degree = int(os.environ.get("PMD_THROUGHPUT_DEGREE", str(TARGET_DEGREE)))
    physical = cal.make(config, seed, degree=degree, groups=4)
    pixels = config.PIXELS_MAX if config == Config() else min(config.PIXELS_MAX, 1024)
    row = config.ROW_MAX
    tb, physical, tables, views = await binning_bench(dut, seed, ppv=pixels, row=row, modes=modes,
                                                      timeout=4000, max_cycles=1_200_000,
                                                      physical=physical)
    headers = len(tb.header_cycles)
    views.send(views.phantom(pixels), pixels, row, True)
    views.send(views.phantom(pixels), pixels, row, True)
    # The third view only ends the timing of the second, so it is made short once the second
    # header has sampled the full size.
    await wait_until(tb, lambda: len(tb.header_cycles) >= headers + 2, "header of view 2",
                     limit=200_000)
    await tb.write(PIXELS_PER_VIEW, 16)
    views.send(views.textured(16), 16, row, True)
    await tb.finish()
    views.assert_good(bad_set(physical))

    headers = tb.header_cycles[-3:]
    trailers = tb.trailer_cycles[-3:]
    cycles_in = headers[2] - headers[1]
    cycles_out = trailers[1] - trailers[0]
    front_end = front_end_cycles(config, modes & (MODE_CHARGE_SHARING | MODE_PILEUP))
    bound = binned_view_cycles(config, degree, pixels, row, front_end)
    limit = bound
    requirement = config == Config() and degree == TARGET_DEGREE
    if requirement:
        limit = min(limit, TARGET_CYCLES_PER_PIXEL * pixels)
    tb.log.info("binning, MODES 0x%x, degree %d, F %d: %.4f cycles an input pixel between headers, "
                "%.4f between trailers (bound %d cycles, limit %.4f, %s)", modes, degree, front_end,
                cycles_in / pixels, cycles_out / pixels, bound, limit / pixels,
                "requirement" if requirement else "specification")
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "throughput.txt"), "w") as handle:
            handle.write(f"degree {degree} modes {modes} cycles_per_pixel {cycles_in / pixels:.4f} "
                         f"output_cycles_per_pixel {cycles_out / pixels:.4f} "
                         f"limit {limit / pixels:.4f}\n")
    for name, cycles in (("input", cycles_in), ("output", cycles_out)):
        assert cycles <= limit, \
            f"{cycles} cycles ({cycles / pixels:.4f} an input pixel) at the {name}, limit {limit}"


@cocotb.test()
async def test_throughput(dut):
    await binned_throughput(dut, 61, MODE_BINNING)


@cocotb.test()
async def test_throughput_all_modes(dut):
    await binned_throughput(dut, 62, ALL_MODES)


# SOAK
@dataclasses.dataclass
class BinningSetup(PileupSetup):
    binning: bool = False  # the active epoch has binning on


class BinningSoak(PileupSoak):
    """The pile-up soak with binning drawn in half of the lists and drift tracking in most. A
    list that changes the binning enable without loading both AIR and MAP must be refused;
    others get AIR and MAP added."""

    def with_binning(self, plan, setup, valid):
        if plan is None:
            return None
        rng = self.rng
        active = getattr(setup, "binning", False)
        on = rng.random() < 0.5
        plan.params["modes"] = plan.params["modes"] & ~MODE_BINNING | (MODE_BINNING if on else 0)
        if plan.error:
            return plan
        kinds = {descriptor.kind for descriptor in plan.descriptors}
        if on != active and not {AIR, MAP} <= kinds:
            if rng.random() < 0.4:
                plan.error = ERR_MODE_TABLE
                plan.name = f"refused for binning {plan.name}"
                plan.setup = setup
                if plan.quiesce:
                    # the verify pass refuses the list, so nothing is written
                    plan.valid_after = dict(valid)
                return plan
            if AIR not in kinds:
                plan.descriptors.append(self.air_image())
            if MAP not in kinds:
                plan.descriptors.append(self.map_image(plan.setup.groups))
        fields = {field.name: getattr(plan.setup, field.name)
                  for field in dataclasses.fields(plan.setup) if field.name != "binning"}
        plan.setup = BinningSetup(**fields, binning=on)
        if on:
            plan.name = f"{plan.name} with binning"
        return plan

    def plan_full(self, active=None):
        return self.with_binning(super().plan_full(active), active or BinningSetup(), self.valid)

    def plan_reload(self, setup, valid):
        return self.with_binning(super().plan_reload(setup, valid), setup, valid)

    def plan_map_only(self, setup, valid):
        return self.with_binning(super().plan_map_only(setup, valid), setup, valid)

    def plan_degree(self, setup, valid):
        return self.with_binning(super().plan_degree(setup, valid), setup, valid)

    def plan_quiesced(self, setup, valid):
        return self.with_binning(super().plan_quiesced(setup, valid), setup, valid)

    def plan_failing(self, setup, valid):
        return self.with_binning(super().plan_failing(setup, valid), setup, valid)

    def plan_lost(self, setup, valid):
        # The verify pass must pass for the write pass to fail, so the list keeps the binning
        # enable of the active epoch.
        plan, index, change = super().plan_lost(setup, valid)
        keep = MODE_BINNING if getattr(setup, "binning", False) else 0
        plan.params["modes"] = plan.params["modes"] & ~MODE_BINNING | keep
        return plan, index, change

    def prepare(self):
        # Drift draws come from a stream of their own, so that the schedule and every other
        # draw stay as they were before drift was added.
        super().prepare()
        self.drift_rng = random.Random(self.seed + 0xD81F7)
        self.drift_watch = DriftWatch(self.tb)

    def draw_drift(self):
        """DRIFT.LEFT and RIGHT mostly small, sometimes 0 or past the row, and any shift."""
        rng = self.drift_rng

        def columns():
            roll = rng.random()
            if roll < 0.15:
                return 0
            if roll < 0.25:
                return rng.randint(8, 15)
            return rng.randint(1, 4)

        return columns(), columns(), rng.choice((0, 1, 2, 3, 4, 6, 9, 15))

    async def start(self, plan):
        if plan.name.endswith("with binning"):
            self.note("list with binning")
        elif plan.name.startswith("refused for binning"):
            self.note("refused for binning")
        if "drift" not in plan.params:
            on = self.drift_rng.random() < 0.7
            plan.params["modes"] = plan.params["modes"] & ~MODE_DRIFT | (MODE_DRIFT if on else 0)
            plan.params["drift"] = self.draw_drift()
            if on:
                self.note("list with drift")
        await self.tb.write(DRIFT, drift_word(*plan.params["drift"]))
        await super().start(plan)

    async def checkpoint(self):
        # The estimates are exact only once every view has left, so they are read here with the
        # input stopped, ahead of the shared checkpoint.
        tb = self.tb
        self.feeding = False
        await tb.wait_input_sent(limit=2_000_000)
        await tb.cycles(self.timeout + EVENT_LAG + 16)
        for _ in range(200_000):
            if tb.model.drained():
                break
            await RisingEdge(tb.dut.clk_i)
        await tb.cycles(EVENT_LAG + 8)
        await read_drift(tb)
        await super().checkpoint()

    async def reads(self):
        # The estimates are predicted only with no pixel in flight. The watch holds the other
        # reads against the model's history of them.
        await super().reads()
        rng = self.drift_rng
        for _ in range(rng.randint(1, 4)):
            base = rng.choice((DRIFT_OFFSET, DRIFT_ESTIMATE))
            await self.tb.read(base + 4 * rng.randrange(self.cfg.BINS))
        if rng.random() < 0.3:
            await self.tb.read(DRIFT)

    async def wind_down(self):
        await super().wind_down()
        await read_drift(self.tb)

    def report(self):
        super().report()
        assert self.counts.get("list with binning"), "the soak committed no list with binning on"
        assert self.counts.get("list with drift"), "the soak started no list with drift on"
        watch = self.drift_watch
        self.tb.log.info("%d reads of the drift registers, %d inside the model's history",
                         watch.count, watch.reads.matched)
        assert not watch.failures, f"{len(watch.failures)} drift register reads off the model's " \
            f"history, first: {watch.failures[0]}"
        if not self.counts.get("refused for binning"):
            self.tb.log.warning("the soak drew no list refused for a binning change")


# Steps, view size and idle timeout of the binning soaks by build
BINNING_SOAKS = {
    "default": dict(steps=18, ppv=96, timeout=200),
    "bins2": dict(steps=20, ppv=96, timeout=200),
    "bins6": dict(steps=20, ppv=128, timeout=300),
    "lanes16": dict(steps=16, ppv=160, timeout=400, fast_memory=True, max_cycles=2_000_000),
}


async def binning_soak(dut, seed, build):
    await soak(dut, seed, kind=BinningSoak, config=build_config(dut), **BINNING_SOAKS[build])


@cocotb.test()
async def test_soak_default(dut):
    await binning_soak(dut, 921, "default")


@cocotb.test()
async def test_soak_bins2(dut):
    await binning_soak(dut, 922, "bins2")


@cocotb.test()
async def test_soak_bins6(dut):
    await binning_soak(dut, 923, "bins6")


@cocotb.test()
async def test_soak_lanes16(dut):
    await binning_soak(dut, 924, "lanes16")
