import dataclasses
import math
import os

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import calibration as cal
from binning_stimulus import (MODE_BINNING, SUMMARY_FLUX_FAULT, SUMMARY_NEW_CALIBRATION,
                              SUMMARY_ROW_WIDE, SUMMARY_TRUNCATED, FirstSet, binned, check_modes,
                              first_set, frame, layout_list)
from drift_stimulus import (ALL_MODES, DRIFT, DRIFT_ESTIMATE, DRIFT_OFFSET, MODE_DRIFT, WORD,
                            DriftMixin, DriftReference, DriftTestbench, DriftWatch, ReadLog, Scene,
                            Sender, air_descriptor, check_reads, check_snapshots,
                            compare_with_model, drift_params, drift_registers, drift_word,
                            epoch_of, read_drift, reference_histories, report, signed_word)
from neighbour_stimulus import MODES, build_config, view_by_number, views_out
from pileup_stimulus import full_list, plausible_table, spread_counts, start_pending_list
from pmd_model import Config
from pmd_tb import (ACTIVE_MODES, EVENT_LAG, IRQ_COMMIT_DONE, IRQ_ENABLE, LOAD_BUSY, LOAD_PENDING,
                    LOAD_STATUS, MODE_CHARGE_SHARING, MODE_COMPRESS, MODE_PILEUP, ORPHAN_COUNT,
                    PIXELS_PER_VIEW, ROW_PIXELS, VIEW_CLOSE_TIMEOUT, TestbenchError)
from test_binning import binned_view_cycles, shifted
from test_neighbour import record_predictions, wait_until
from test_pileup import throughput_degree
from test_protocol import wait_list_read
from test_resets import (Access, ResetTestbench, check_reset_values, hold_arready_in_reset,
                         reset_padding, reset_queues_full)
from test_resets import report as report_resets
from test_throughput import (TARGET_CYCLES_PER_PIXEL, TARGET_DEGREE, front_end_cycles,
                             specified_view_cycles)


# BENCH
@dataclasses.dataclass
class Bench(FirstSet):
    scene: Scene
    sender: Sender
    reference: DriftReference
    predicted: list
    ppv: int
    row: int
    watch: DriftWatch
    snapshots: list = dataclasses.field(default_factory=list)

    async def commit(self, modes, drift, descriptors=(), tables=None, behind=False, quiesce=False,
                     **changes):
        """A list with the given descriptors that sets MODES and DRIFT, and its epoch. behind
        tells the reference that no header came since the last commit."""
        tables = tables or self.tables
        params = drift_params(tables, modes, drift, **changes)
        await self.tb.load(list(descriptors), params, quiesce=quiesce)
        await check_modes(self.tb, modes)
        loads_air = any(d.kind == cal.AIR for d in descriptors)
        self.reference.commit(epoch_of(tables, params, self.pileup, loads_air), behind=behind)

    def view(self, pixels, ppv=None, row=None, **options):
        return self.sender.view(pixels, ppv or self.ppv, row or self.row, **options)

    async def set_view(self, ppv, row):
        await self.tb.write(PIXELS_PER_VIEW, ppv)
        await self.tb.write(ROW_PIXELS, row)
        self.ppv, self.row = ppv, row

    async def snapshot(self):
        """Drift registers with every view drained: the model compares each read, and the
        reference compares them at the end."""
        await self.tb.drain()
        self.snapshots.append((len(self.sender.sent), await read_drift(self.tb)))

    def check(self):
        """The reference over every view sent: its x against the model's, and the snapshots."""
        results = self.reference.replay(self.tb, self.sender.sent)
        failures, compared = compare_with_model(self.predicted, results)
        failures += check_snapshots(results, self.snapshots)
        failures += self.watch.failures
        updates = sum(result.updates for result in results)
        self.tb.log.info("drift reference: %d views, %d units compared with the model, %d "
                         "reference updates, %d idle reads of the drift registers, %d reads held "
                         "against the model's history", len(results), compared, updates,
                         len(self.snapshots), self.watch.count)
        report(self.tb, failures, "drift reference checks")
        assert compared > 0 and updates > 0
        return results


async def drift_bench(dut, seed, ppv=256, row=32, modes=MODE_DRIFT, drift=(2, 2, 3), degree=1,
                      groups=2, bad=None, timeout=500, max_cycles=600_000, physical=None,
                      **changes):
    """The first set of first_set with the given modes and drift parameters, and the
    reference that follows it."""
    config = build_config(dut)

    def make_params(tables, modes):
        return drift_params(tables, modes, drift, **changes)

    setup = await first_set(dut, seed, DriftTestbench, make_params, ppv, row, modes, degree=degree,
                            groups=groups, bad=bad, timeout=timeout, max_cycles=max_cycles,
                            physical=physical, registers=[DRIFT, *drift_registers(config.BINS)],
                            after=[DRIFT])
    tb, physical, tables = setup.tb, setup.physical, setup.tables
    reference = DriftReference(config)
    reference.commit(epoch_of(tables, make_params(tables, modes), setup.pileup, loads_air=True))
    return Bench(**vars(setup), scene=Scene(tb, physical, seed),
                 sender=Sender(tb, physical.flux_ref), reference=reference,
                 predicted=record_predictions(tb), ppv=ppv, row=row, watch=tb.drift_watch)


def differing(tb, first, second, count=None):
    views = views_out(tb)
    a = view_by_number(views, first).pixels[:count]
    b = view_by_number(views, second).pixels[:count]
    if len(a) != len(b):
        raise TestbenchError(f"views {first} and {second} have {len(a)} and {len(b)} pixel beats")
    return sum(1 for x, y in zip(a, b) if x != y)


def assert_twins(tb, pairs, least, what):
    """Each pair of views of the same counts differs in at least least beats."""
    for first, second in pairs:
        moved = differing(tb, first, second)
        tb.log.info("views %d and %d: %d beats differ (%s)", first, second, moved, what)
        assert moved >= least, f"views {first} and {second} differ in only {moved} beats ({what})"


def assert_equal_views(tb, pairs, what):
    for first, second in pairs:
        moved = differing(tb, first, second)
        assert moved == 0, f"views {first} and {second} differ in {moved} beats ({what})"


# DRIFT ALONE
@cocotb.test()
async def test_alone(dut):
    """Drift alone over phantom views between air columns whose level sits 6 % above and then
    5 % below the AIR table, at two flux ratios, with a truncated and an overlong view, under
    input gaps and output backpressure. The same views then run with the mode off, where they
    must differ, and with it on again, which copies the estimates kept meanwhile."""
    seed = 1001
    bench = await drift_bench(dut, seed, drift=(3, 2, 3))
    tb, scene = bench.tb, bench.scene
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.3, burst=8)
    views = [scene.pixels(256, 32, (3, 2), level) for level in (1.06, 1.06, 0.95)]
    on = [bench.view(pixels) for pixels in views]
    bench.view(scene.pixels(256, 32, (3, 2), 0.95, flux_ratio=1.2), flux_ratio=1.2)
    bench.view(scene.pixels(190, 32, (3, 2), 1.02))
    bench.view(scene.pixels(256 + 12, 32, (3, 2), 1.02))
    await bench.snapshot()

    tb.set_backpressure(0)
    await bench.commit(0, (3, 2, 3))
    off = [bench.view(pixels) for pixels in views]
    await bench.snapshot()
    await bench.commit(MODE_DRIFT, (3, 2, 3))
    again = bench.view(views[2])
    await bench.snapshot()
    await tb.finish()
    bench.check()
    assert_equal_views(tb, [(on[0], off[0])], "the first view after the first commit copies 0")
    assert_twins(tb, zip(on[1:], off[1:]), 128, "drift on and off")
    assert_twins(tb, [(on[2], again)], 128, "the estimates moved on since")


# DRIFT WITH THE OTHER MODES
async def with_modes(dut, seed, modes, make_views, ppv=256, row=16, drift=(2, 2, 3), bad=None):
    """Views with drift and the given modes, then the same views with drift off, which must
    differ after the first view. make_views(scene) returns a list of pixel lists."""
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, modes=modes, drift=drift, bad=bad)
    tb = bench.tb
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.3, burst=8)
    shapes = make_views(bench.scene)
    on = [bench.view(pixels) for pixels in shapes]
    await bench.snapshot()
    tb.set_backpressure(0)
    await bench.commit(modes & ~MODE_DRIFT, drift)
    off = [bench.view(pixels) for pixels in shapes]
    await bench.snapshot()
    await tb.finish()
    full = [(a, b) for a, b, pixels in zip(on[1:], off[1:], shapes[1:]) if len(pixels) >= ppv]
    least = (frame(ppv, row)[0] * frame(ppv, row)[1] if modes & MODE_BINNING else ppv) // 2
    assert_twins(tb, full, least, "drift on and off")
    return bench


@cocotb.test()
async def test_with_charge_sharing(dut):
    """Drift with charge sharing, rows of 16, textured and phantom views at two levels and a
    truncated one; the same views with charge sharing alone must differ."""
    def make(scene):
        return [scene.pixels(256, 16, (2, 2), 1.05), scene.textured(256, 2000, 30000),
                scene.pixels(256, 16, (2, 2), 1.05), scene.pixels(200, 16, (2, 2), 0.97)]

    bench = await with_modes(dut, 1002, MODE_DRIFT | MODE_CHARGE_SHARING, make)
    bench.check()


@cocotb.test()
async def test_with_pileup(dut):
    """Drift with pile-up correction over phantom views and totals spread over every rate
    segment; the same views with pile-up alone must differ."""
    def make(scene):
        rng = np.random.default_rng(1003)
        bins = scene.tb.config.BINS
        return [scene.pixels(256, 16, (2, 2), 1.04), spread_counts(rng, 256, bins),
                scene.pixels(256, 16, (2, 2), 1.04), scene.pixels(181, 16, (2, 2), 0.96)]

    bench = await with_modes(dut, 1003, MODE_DRIFT | MODE_PILEUP, make)
    bench.check()


@cocotb.test()
async def test_with_binning(dut):
    """Drift with binning in rows of 15, so that the last block column is a block of two
    members that never updates, with the two right reference columns of 7.5 blocks and bad
    pixels in the left ones; the same views with binning alone must differ."""
    ppv, row = 240, 15
    bad = {0, 1, 15, 16, 30, 92, 119, 133}

    def make(scene):
        return [scene.pixels(ppv, row, (4, 4), 1.05), scene.pixels(ppv, row, (4, 4), 1.05),
                scene.pixels(ppv, row, (4, 4), 0.96), scene.pixels(170, row, (4, 4), 0.96)]

    bench = await with_modes(dut, 1004, MODE_DRIFT | MODE_BINNING, make, ppv=ppv, row=row,
                             drift=(1, 2, 2), bad=bad)
    results = bench.check()
    width = frame(ppv, row)[0]
    partial = [unit for result in results for unit in result.units
               if unit.column == width - 1 and not unit.padded]
    assert partial and all(unit.good < 4 for unit in partial), \
        "a block of the last block column has four members"


@cocotb.test()
async def test_all_modes(dut):
    """Every mode on, with bad pixels, in rows of 15; the same views with drift off must
    differ. The model alone predicts these views."""
    ppv, row = 240, 15
    bad = {0, 14, 15, 29, 31, 46, 60, 61, 75, 76, 120, 121, 135, 136, 199}

    def make(scene):
        return [scene.pixels(ppv, row, (4, 4), 1.05), scene.textured(ppv, 2000, 30000),
                scene.pixels(ppv, row, (4, 4), 1.05), scene.pixels(100, row, (4, 4), 0.95)]

    bench = await with_modes(dut, 1005, ALL_MODES, make, ppv=ppv, row=row, drift=(2, 2, 3),
                             bad=bad)
    tb = bench.tb
    offsets, estimates = bench.snapshots[0][1]
    tb.log.info("estimates after the views with every mode: %s",
                [signed_word(e) for e in estimates])
    assert any(signed_word(e) for e in estimates), "no estimate moved with every mode on"
    assert bench.snapshots[1][1][1] == estimates, "the estimates changed with drift off"


# BACK-TO-BACK VIEWS
def pixels_in_flight(tb):
    headers = 2 if tb.two_beat_header else 1
    return tb.input_beats - headers * len(tb.header_cycles) - len(tb.pixel_cycles)


async def fill_queues(tb, settle=200, limit=100_000):
    """With the output stalled, wait until the input has been held for settle cycles in a row,
    so that every queue of the block is full."""
    held = 0
    for _ in range(limit):
        await tb.cycles(1)
        if tb.dut.s_axis_tvalid.value and not tb.dut.s_axis_tready.value:
            held += 1
            if held >= settle:
                return pixels_in_flight(tb)
        else:
            held = 0
    raise TestbenchError("the input was never held with the output stalled")


@cocotb.test()
async def test_back_to_back(dut):
    """Reference columns at the row end only, in rows of 20 with a last row of 10 pixels that
    ends before them. The same four views at three levels run three times, each time after a
    list that loads AIR: with idle gaps under the timeout between the views, back to back, and
    back to back with the output stalled until every queue is full and then under heavy
    backpressure. The three runs must give the same beats."""
    seed = 1006
    ppv, row = 250, 20
    drift = (0, 3, 2)
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=drift, timeout=2000)
    tb, scene = bench.tb, bench.scene
    sequence = [scene.pixels(ppv, row, (0, 3), level) for level in (1.05, 1.03, 0.97, 0.97)]
    runs = []
    for way in ("idle gaps", "back to back", "queues full"):
        if runs:
            await bench.commit(MODE_DRIFT, drift, [air_descriptor(bench.tables)])
        numbers = []
        if way == "idle gaps":
            tb.set_backpressure(0.2, burst=4)
            for pixels in sequence:
                numbers.append(bench.view(pixels))
                await tb.wait_input_sent()
                await tb.cycles(300)
        elif way == "back to back":
            tb.set_backpressure(0)
            numbers = [bench.view(pixels) for pixels in sequence]
        else:
            tb.set_backpressure(0)
            tb.sink.pause = True
            numbers = [bench.view(pixels) for pixels in sequence]
            held = await fill_queues(tb)
            tb.log.info("queues full with %d pixels in flight", held)
            assert held >= row, f"only {held} pixels in flight with the queues full"
            tb.sink.pause = False
            tb.set_backpressure(0.7, burst=30)
        await bench.snapshot()
        runs.append(numbers)
    await tb.finish()
    results = bench.check()
    last_row = [u for r in results for u in r.units if u.index >= ppv - ppv % row]
    assert not any(u.column >= row - 3 for u in last_row), "the last row reaches the references"
    for way, numbers in zip(("back to back", "queues full"), runs[1:]):
        assert_equal_views(tb, zip(runs[0], numbers), f"{way} against idle gaps")
    assert bench.snapshots[0][1] == bench.snapshots[1][1] == bench.snapshots[2][1], \
        "the three runs end with different drift registers"


# COMMITS BETWEEN BACK-TO-BACK VIEWS
async def hand_over(bench, tail, pixels, stall):
    """With the output stalled, the withheld tail of the open view and then the next view. The
    stall lasts until the next header has been accepted and stall cycles more, so that the beats
    of both views meet in the pipeline; the output then resumes under backpressure."""
    tb = bench.tb
    tb.set_backpressure(0)
    tb.sink.pause = True
    headers = len(tb.header_cycles)
    for counts in tail:
        tb.send_beat(tb.pixel_word(counts), 0)
    bench.sender.sent[-1].pixels += [list(counts) for counts in tail]
    number = bench.view(pixels)
    for _ in range(4 * stall):
        if len(tb.header_cycles) > headers:
            break
        await tb.cycles(1)
    in_flight = pixels_in_flight(tb)
    await tb.cycles(stall)
    tb.sink.pause = False
    tb.set_backpressure(0.4, burst=12)
    return number, in_flight


async def set_timeout(tb, cycles):
    await tb.write(VIEW_CLOSE_TIMEOUT, cycles)
    tb.view_timeout = cycles


def new_calibration_marks(tb, numbers):
    views = views_out(tb)
    return [bool(view_by_number(views, n).summary & SUMMARY_NEW_CALIBRATION) for n in numbers]


async def pending(bench, modes, drift, descriptors=(), tables=None):
    """A list that ends while a view is active, so that its commit waits for the next header."""
    tables = tables or bench.tables
    params = drift_params(tables, modes, drift)
    await start_pending_list(bench.tb, list(descriptors), params)
    loads_air = any(d.kind == cal.AIR for d in descriptors)
    bench.reference.commit(epoch_of(tables, params, bench.pileup, loads_air))


@cocotb.test()
async def test_air_reload_under_traffic(dut):
    """A list that loads AIR commits at the header of view B while the last two rows of view A
    are still upstream of the log unit, with the output stalled and then under backpressure,
    once with drift alone and once with charge sharing, which holds A's last row in the
    neighbour unit. A keeps its offsets and its reference pixels update the estimates, and B,
    the first view of the new epoch, clears them, so that B and the view after it give the same
    beats as when sent again after another list that loads the same AIR."""
    seed = 1007
    ppv, row = 256, 32
    drift = (2, 2, 3)
    config = build_config(dut)
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=drift, timeout=2000)
    tb, scene = bench.tb, bench.scene
    bench.view(scene.pixels(ppv, row, (2, 2), 1.06))
    await bench.snapshot()
    hold = 2 * row
    stall = 3 * row * 3 * config.BINS
    air = dataclasses.replace(bench.tables, air=[[value + 150 for value in entry]
                                                 for entry in bench.tables.air])
    pairs = []
    for modes in (MODE_DRIFT, MODE_DRIFT | MODE_CHARGE_SHARING):
        if modes & MODE_CHARGE_SHARING:
            await bench.commit(modes, drift, tables=air)
        tables = air
        a, b, c = (scene.pixels(ppv, row, (2, 2), level) for level in (1.06, 0.98, 0.98))
        await set_timeout(tb, 20_000)
        tb.set_backpressure(0.4, burst=12)
        number_a = bench.view(a[:-hold])
        await tb.wait_input_sent()
        await pending(bench, modes, drift, [air_descriptor(tables)], tables)
        number_b, in_flight = await hand_over(bench, a[-hold:], b, stall)
        number_c = bench.view(c)
        await tb.wait_list_end()
        await tb.wait_input_sent()
        await set_timeout(tb, 2000)
        await bench.snapshot()
        tb.log.info("MODES 0x%x: %d pixels of view A in flight at the header of view B", modes,
                    in_flight)
        assert in_flight >= row, f"only {in_flight} pixels of view A in flight at B's header"
        marks = new_calibration_marks(tb, (number_a, number_b, number_c))
        expected = [bool(modes & MODE_CHARGE_SHARING), True, False]
        assert marks == expected, f"NEW_CALIBRATION of views A, B and C: {marks}"

        tb.set_backpressure(0.2, burst=4)
        await bench.commit(modes, drift, [air_descriptor(tables)], tables)
        pairs += [(number_b, bench.view(b)), (number_c, bench.view(c))]
        await bench.snapshot()
    await tb.finish()
    bench.check()
    assert_equal_views(tb, pairs, "the first view of an epoch that loaded AIR starts from 0")


@cocotb.test()
async def test_mode_toggle_backpressure(dut):
    """Views A, B and C back to back under output backpressure, with a commit that turns drift
    on between A and B and one that turns it off between B and C. Each list waits while the
    last 16 pixels of the view before are withheld, which are then sent with the output
    stalled and the next view behind them. A view before A sets the estimates, A keeps them,
    B copies them and C neither updates nor subtracts."""
    seed = 1008
    ppv, row = 256, 32
    drift = (2, 2, 3)
    config = build_config(dut)
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=drift)
    tb, scene = bench.tb, bench.scene
    bench.view(scene.pixels(ppv, row, (2, 2), 1.07))
    await bench.snapshot()
    await bench.commit(0, drift)
    await set_timeout(tb, 20_000)

    a, b, c = (scene.pixels(ppv, row, (2, 2), level) for level in (0.95, 0.95, 0.95))
    hold = 16
    stall = 48 * 3 * config.BINS
    tb.set_backpressure(0.4, burst=12)
    number_a = bench.view(a[:-hold])
    await tb.wait_input_sent()
    await pending(bench, MODE_DRIFT, drift)
    number_b, in_flight_b = await hand_over(bench, a[-hold:], b[:-hold], stall)
    await tb.wait_input_sent()
    await pending(bench, 0, drift)
    number_c, in_flight_c = await hand_over(bench, b[-hold:], c, stall)
    await tb.wait_input_sent()
    await set_timeout(tb, 2000)
    await bench.snapshot()
    marks = new_calibration_marks(tb, (number_a, number_b, number_c))
    assert marks == [True, True, True], f"NEW_CALIBRATION of views A, B and C: {marks}"
    assert await tb.read(ACTIVE_MODES) == 0
    for name, held in (("B", in_flight_b), ("C", in_flight_c)):
        tb.log.info("header of view %s: %d pixels of the view before in flight", name, held)
        assert held >= 8, f"only {held} earlier pixels in flight at the header of view {name}"

    # twins of A and C with drift on, which subtract the estimates
    tb.set_backpressure(0)
    await bench.commit(MODE_DRIFT, drift)
    twins = [bench.view(a), bench.view(c)]
    await tb.finish()
    results = bench.check()
    by_number = {result.number: result for result in results}
    assert any(by_number[number_b].offsets), "stimulus: view B copied zero offsets"
    assert_twins(tb, zip((number_a, number_c), twins), ppv // 2, "drift off and on")


# FIRST PIXEL'S WAIT
class HoldCount:
    """Cycles and runs of cycles in which the log unit holds a view's first bin for its drift
    start. It reads the internal hold signal, which no port shows."""

    def __init__(self, tb):
        self.hold = tb.dut.u_log_norm.hold
        self.cycles = 0
        self.runs = 0

    async def run(self, clock):
        held = False
        while True:
            await RisingEdge(clock)
            now = bool(int(self.hold.value))
            self.cycles += now
            self.runs += now and not held
            held = now


async def alternate_rows(bench, rows, level):
    """Views of bench.ppv pixels back to back, one a row width of rows. ROW_PIXELS is written
    for the next view as soon as the header before it has been accepted."""
    tb, scene = bench.tb, bench.scene
    await bench.set_view(bench.ppv, rows[0])
    headers = len(tb.header_cycles)
    numbers = []
    for index, row in enumerate(rows):
        numbers.append(bench.view(scene.pixels(bench.ppv, row, (1, 2), level), row=row))
        if index == 0:
            continue
        await wait_until(tb, lambda: len(tb.header_cycles) >= headers + index,
                         f"header of view {numbers[index - 1]}")
        await tb.write(ROW_PIXELS, row)
        if len(tb.header_cycles) != headers + index:
            raise TestbenchError(f"ROW_PIXELS of view {numbers[index]} written after its header")
    bench.row = rows[-1]
    return numbers


@cocotb.test()
async def test_first_pixel_wait(dut):
    """Charge sharing and drift on, views of 64 pixels back to back in rows of 16 and of
    ROW_MAX + 16 in turn, DRIFT.RIGHT of 2. Each wide view runs with ROW_WIDE, so without
    charge sharing, behind a view whose last pixel is a reference pixel with charge sharing.
    That pixel's last bin comes back from the corner product behind the wide view's
    flux-reference slot, and the wide view's start waits for the bin and its update while the
    first bin of the view is already at the offset-subtract stage. Two rounds, the first with
    the output always ready and the second under backpressure.

    The wait is counted on the log unit's internal hold signal. The count only shows that the
    stimulus reached its aim, and every wide view must have waited."""
    seed = 1025
    ppv, narrow = 64, 16
    config = build_config(dut)
    wide = config.ROW_MAX + 16
    rows = [narrow, wide] * 4
    modes = MODE_DRIFT | MODE_CHARGE_SHARING
    bench = await drift_bench(dut, seed, ppv=ppv, row=narrow, modes=modes, drift=(1, 2, 3),
                              bad=set(), timeout=2000)
    tb = bench.tb
    count = HoldCount(tb)
    cocotb.start_soon(count.run(dut.clk_i))

    rounds = []
    for level, backpressure in ((1.05, 0.0), (0.96, 0.3)):
        tb.set_backpressure(backpressure, burst=6)
        runs = count.runs
        numbers = await alternate_rows(bench, rows, level)
        await bench.snapshot()
        rounds.append((numbers, count.runs - runs))
    tb.set_backpressure(0)
    await tb.finish()
    results = bench.check()

    # stimulus conditions
    views = views_out(tb)
    by_number = {result.number: result for result in results}
    for numbers, _ in rounds:
        marks = [bool(view_by_number(views, n).summary & SUMMARY_ROW_WIDE) for n in numbers]
        assert marks == [row == wide for row in rows], f"ROW_WIDE of views {numbers}: {marks}"
        for number, row in zip(numbers, rows):
            last = by_number[number].units[-1]
            if row == narrow:
                assert last.values and None not in last.values and not last.saturated, \
                    f"stimulus: the last pixel of view {number} does not update every bin"
    assert any(by_number[rounds[1][0][0]].offsets), "stimulus: the second round copies 0"

    # the aim, from the internal signal
    behind = rows[1:].count(wide)
    tb.log.info("first pixel's wait: %d cycles in %d runs, %s a round, %d wide views behind a "
                "charge-sharing view a round", count.cycles, count.runs,
                " and ".join(str(runs) for _, runs in rounds), behind)
    for index, (_, runs) in enumerate(rounds):
        assert runs >= behind, f"stimulus: {runs} waits in round {index + 1}, {behind} wanted"


# TWO COMMITS BETWEEN TWO HEADERS
# AIR shift of each of the two lists of a case, None for a parameter-only list
TWO_COMMIT_CASES = (("AIR, then parameters", (120, None), True),
                    ("parameters, then AIR", (None, -90), True),
                    ("parameters twice", (None, None), False))


@cocotb.test()
async def test_two_commits_between_headers(dut):
    """Two lists commit between the headers of views A and B with drift on, one after the other
    with the input idle, while a long idle timeout keeps A open: AIR and then parameters alone,
    parameters and then AIR, and parameters twice. B clears the estimates in the first two cases
    and copies those that A left in the third, and it runs with the second list's DRIFT, whose
    first list had no reference column. Both commits must show at irq_o and in LOAD_STATUS
    before B is sent, A must still be open then, and only B carries NEW_CALIBRATION."""
    seed = 1016
    ppv, row = 128, 16
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=(2, 2, 2))
    tb, scene = bench.tb, bench.scene
    tb.set_backpressure(0.2, burst=4)
    bench.view(scene.pixels(ppv, row, (3, 2), 1.06))
    await bench.snapshot()
    tables = bench.tables
    drifts = ((0, 0, 0), (3, 2, 2))
    triples = []
    for name, deltas, clears in TWO_COMMIT_CASES:
        await set_timeout(tb, 40_000)
        number_a = bench.view(scene.pixels(ppv, row, (3, 2), 0.96))
        await tb.wait_input_sent()
        headers = len(tb.header_cycles)
        header_a = tb.header_cycles[-1]
        commits = len(tb.commit_cycles)
        trailers = len(tb.trailer_cycles)
        for index, (delta, drift) in enumerate(zip(deltas, drifts)):
            descriptors = []
            if delta is not None:
                tables = shifted(tables, delta)
                descriptors = [air_descriptor(tables)]
            await bench.commit(MODE_DRIFT, drift, descriptors, tables, behind=index > 0)
            status = await tb.read(LOAD_STATUS)
            assert not status & (LOAD_BUSY | LOAD_PENDING), \
                f"{name}: LOAD_STATUS 0x{status:08x} after list {index + 1}"
        seen = tb.commit_cycles[commits:]
        tb.log.info("%s: header A at cycle %d, commits seen at %s", name, header_a, seen)
        assert len(tb.header_cycles) == headers, f"{name}: a header was accepted between the lists"
        assert len(seen) == 2 and min(seen) > header_a, \
            f"{name}: commits at {seen} against header A at {header_a}"
        assert len(tb.trailer_cycles) == trailers, f"{name}: the idle timeout closed view A"

        number_b = bench.view(scene.pixels(ppv, row, (3, 2), 0.96))
        await wait_until(tb, lambda: len(tb.header_cycles) > headers, "header of view B")
        await set_timeout(tb, 500)
        await bench.snapshot()
        number_c = bench.view(scene.pixels(ppv, row, (3, 2), 1.03))
        await bench.snapshot()
        triples.append((name, clears, (number_a, number_b, number_c)))
    await tb.finish()
    results = bench.check()

    by_number = {result.number: result for result in results}
    for name, clears, numbers in triples:
        marks = new_calibration_marks(tb, numbers)
        assert marks == [False, True, False], \
            f"{name}: NEW_CALIBRATION of views A, B and C: {marks}"
        view_b = by_number[numbers[1]]
        assert view_b.clears == clears, f"{name}: the reference clears {view_b.clears} at view B"
        assert any(view_b.offsets) != clears, f"stimulus, {name}: view B copies {view_b.offsets}"
        assert view_b.updates > 0, f"stimulus, {name}: no reference pixel of view B updated"


# CLEARS OF OTHER LISTS
@cocotb.test()
async def test_clear_rules(dut):
    """A list that loads AIR with drift off, whose first view clears the estimates and keeps the
    offsets, so that the next view with drift on copies 0; a quiesced list that loads AIR; and a
    list that loads AIR whose DRIFT register is rewritten after its first descriptor read. That
    list must run with the value written before START, and the next list, which writes no
    parameter, with the later one, which has no reference column."""
    seed = 1017
    ppv, row = 128, 16
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=(2, 2, 2))
    tb, scene = bench.tb, bench.scene
    tb.set_backpressure(0.2, burst=4)
    for level in (1.06, 1.05):
        bench.view(scene.pixels(ppv, row, (3, 3), level))
    await bench.snapshot()
    kept_offsets, kept_estimates = bench.snapshots[-1][1]

    # AIR with drift off
    tables = shifted(bench.tables, 100)
    await bench.commit(0, (2, 2, 2), [air_descriptor(tables)], tables)
    bench.view(scene.pixels(ppv, row, (3, 3), 0.96))
    await bench.snapshot()
    offsets, estimates = bench.snapshots[-1][1]
    assert any(kept_estimates) and any(kept_offsets), "stimulus: no estimate or offset moved"
    assert offsets == kept_offsets, f"DRIFT_OFFSET {offsets} after a view with drift off"
    assert not any(estimates), f"DRIFT_ESTIMATE {estimates} after a view that cleared"
    await bench.commit(MODE_DRIFT, (2, 2, 2), tables=tables)
    copied_zero = bench.view(scene.pixels(ppv, row, (3, 3), 0.96))
    bench.view(scene.pixels(ppv, row, (3, 3), 0.96))
    await bench.snapshot()

    # quiesced list with AIR
    tables = shifted(tables, -60)
    await bench.commit(MODE_DRIFT, (2, 2, 3), [air_descriptor(tables)], tables, quiesce=True)
    quiesced = bench.view(scene.pixels(ppv, row, (3, 3), 1.04))
    bench.view(scene.pixels(ppv, row, (3, 3), 1.04))
    await bench.snapshot()

    # DRIFT written after the first descriptor read
    tables = shifted(tables, 40)
    descriptors = [air_descriptor(tables)]
    params = drift_params(tables, MODE_DRIFT, (3, 3, 1))
    base = tb.place_list(descriptors)
    start = tb.cycle
    commits = await tb.start_list(descriptors, params, base=base)
    await wait_list_read(tb, base, start)
    await tb.write(DRIFT, drift_word(0, 0, 1))
    await tb.wait_list_end()
    await tb.wait_commit(commits)
    await tb.cycles(EVENT_LAG + 2)
    bench.reference.commit(epoch_of(tables, params, bench.pileup, loads_air=True))
    late = bench.view(scene.pixels(ppv, row, (3, 3), 0.97))
    await bench.snapshot()
    moved = bench.snapshots[-1][1][1]
    commits = await tb.start_list([])
    await tb.wait_list_end()
    await tb.wait_commit(commits)
    await tb.cycles(EVENT_LAG + 2)
    bench.reference.commit(epoch_of(tables, drift_params(tables, MODE_DRIFT, (0, 0, 1)),
                                    bench.pileup))
    bench.view(scene.pixels(ppv, row, (3, 3), 1.05))
    await bench.snapshot()
    await tb.finish()
    results = bench.check()

    by_number = {result.number: result for result in results}
    assert bench.snapshots[-1][1][1] == moved, "an estimate moved with no reference column"
    for number, clears, what in ((copied_zero, False, "the first view with drift on again"),
                                 (quiesced, True, "the first view after the quiesced list"),
                                 (late, True, "the first view after the late DRIFT write")):
        result = by_number[number]
        assert result.clears == clears and not any(result.offsets) and result.updates > 0, \
            f"stimulus: {what} clears {result.clears}, copies {result.offsets}, " \
            f"{result.updates} updates"


# WRITES AND BEATS THAT LEAVE THE ESTIMATES
@cocotb.test()
async def test_refused_writes_and_orphans(dut):
    """With the estimates and offsets away from 0 and nothing in flight: writes to DRIFT_OFFSET
    and DRIFT_ESTIMATE of every bin and past the last bin end with PSLVERR, DRIFT and MODES
    written with every bit set read back only their fields, and orphan beats of air counts far
    above the AIR table arrive between views. None of them may move a drift register."""
    seed = 1018
    ppv, row = 128, 16
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=(2, 2, 1), timeout=300)
    tb, scene = bench.tb, bench.scene
    tb.set_backpressure(0.2, burst=4)
    for level in (1.06, 1.05):
        bench.view(scene.pixels(ppv, row, (2, 2), level))
    await bench.snapshot()
    kept = bench.snapshots[-1][1]
    assert all(kept[0]) and all(kept[1]), f"stimulus: a drift register reads 0 in {kept}"

    # refused and staging writes
    for b in range(8):
        for base in (DRIFT_OFFSET, DRIFT_ESTIMATE):
            await tb.write(base + 4 * b, 0x5A5A5A5A, error=True)
    await tb.write(DRIFT, WORD)
    drift = await tb.read(DRIFT)
    await tb.write(MODES, WORD)
    modes = await tb.read(MODES)
    assert (drift, modes) == (drift_word(15, 15, 15), ALL_MODES | MODE_COMPRESS), \
        f"DRIFT 0x{drift:08x} and MODES 0x{modes:08x} after writes of every bit"
    await tb.write(DRIFT, drift_word(2, 2, 1))
    await tb.write(MODES, MODE_DRIFT)
    await bench.snapshot()
    assert bench.snapshots[-1][1] == kept, "a write moved a drift register"

    # orphans between views
    air = scene.pixels(3 * row, row, (row, 0), 1.5, exact_air=True)
    for counts in air:
        tb.send_beat(tb.pixel_word(counts), 0)
    await bench.snapshot()
    orphans = await tb.read(ORPHAN_COUNT)
    assert orphans == len(air), f"ORPHAN_COUNT {orphans} after {len(air)} orphan beats"
    assert bench.snapshots[-1][1] == kept, "an orphan beat moved a drift register"
    bench.view(scene.pixels(ppv, row, (2, 2), 1.06))
    await bench.snapshot()
    await tb.finish()
    bench.check()


# ENDED TWO-BEAT HEADERS
@cocotb.test()
async def test_ended_headers(dut):
    """Below BINS 4, a header ended by the next TUSER beat and one ended by the idle timeout,
    with drift on. Their views are padded in full with FLUX_FAULT, copy the estimates and update
    none of them."""
    seed = 1019
    ppv, row = 128, 16
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=(2, 2, 2), timeout=300)
    tb, scene = bench.tb, bench.scene
    if not tb.two_beat_header:
        raise TestbenchError("this test needs a build below BINS 4")
    tb.set_backpressure(0.2, burst=4)
    bench.view(scene.pixels(ppv, row, (2, 2), 1.06))
    await bench.snapshot()
    before = bench.snapshots[-1][1][1]
    ended = [bench.sender.ended_header(ppv, row)]
    bench.view(scene.pixels(ppv, row, (2, 2), 0.95))
    await bench.snapshot()
    ended.append(bench.sender.ended_header(ppv, row))
    await bench.snapshot()
    after = bench.snapshots[-2][1][1]
    assert bench.snapshots[-1][1][1] == after, "a view padded in full moved an estimate"
    bench.view(scene.pixels(ppv, row, (2, 2), 0.95))
    await bench.snapshot()
    await tb.finish()
    results = bench.check()

    views = views_out(tb)
    by_number = {result.number: result for result in results}
    fault = SUMMARY_TRUNCATED | SUMMARY_FLUX_FAULT
    for number in ended:
        summary = view_by_number(views, number).summary
        assert summary & fault == fault, f"view {number}: summary 0x{summary:02x}"
        assert by_number[number].updates == 0
    assert before != after, "stimulus: the view between the ended headers moved no estimate"


# REFERENCE COLUMNS
@cocotb.test()
async def test_columns(dut):
    """Parameter-only lists that keep the estimates and change the reference columns: none,
    DRIFT.LEFT of 1, DRIFT.RIGHT of 1, both of 1 with DRIFT.SHIFT 0, both past the row with
    the largest shift, an overlap of the two, a row narrower than both, one-column rows and a
    one-pixel view. Then views with ROW_PIXELS above ROW_MAX, with drift alone, with charge
    sharing (ROW_WIDE) and with binning (ROW_WIDE, in the pixel geometry)."""
    seed = 1009
    config = build_config(dut)
    bench = await drift_bench(dut, seed, ppv=256, row=32, drift=(2, 2, 3), timeout=300)
    tb, scene = bench.tb, bench.scene
    tb.set_backpressure(0.25, burst=5)
    bench.view(scene.pixels(256, 32, (2, 2), 1.05))
    await bench.snapshot()
    cases = [((0, 0, 3), 256, 32), ((1, 0, 3), 256, 32), ((0, 1, 3), 256, 32),
             ((1, 1, 0), 256, 32), ((15, 15, 15), 256, 16), ((9, 8, 4), 256, 16),
             ((7, 6, 2), 120, 12), ((1, 0, 2), 48, 1), ((0, 1, 5), 48, 1), ((3, 3, 1), 1, 16)]
    for index, (drift, ppv, row) in enumerate(cases):
        await bench.commit(MODE_DRIFT, drift)
        await bench.set_view(ppv, row)
        left, right, _ = drift
        level = 1.05 if index % 2 else 0.96
        bench.view(scene.pixels(ppv, row, (max(1, left), max(1, right)), level))
        bench.view(scene.pixels(ppv, row, (max(1, left), max(1, right)), level))
        before = bench.snapshots[-1][1]
        await bench.snapshot()
        if drift[:2] == (0, 0):
            assert bench.snapshots[-1][1][1] == before[1], "an estimate moved with no reference column"

    # rows above ROW_MAX
    wide = config.ROW_MAX + 16
    await bench.commit(MODE_DRIFT, (2, 3, 3))
    await bench.set_view(256, wide)
    bench.view(scene.pixels(256, wide, (2, 3), 1.04))
    await bench.snapshot()
    await bench.commit(MODE_DRIFT | MODE_CHARGE_SHARING, (2, 3, 3))
    bench.view(scene.pixels(256, wide, (2, 3), 1.04))
    await bench.snapshot()
    blocks = binned(bench.physical, 256, 16)
    await bench.commit(MODE_DRIFT | MODE_BINNING, (2, 3, 3), layout_list(blocks), blocks)
    bench.view(scene.pixels(256, wide, (2, 3), 1.04))
    bench.view(scene.pixels(256, wide, (2, 3), 1.04))
    await bench.snapshot()
    await bench.set_view(256, 16)
    bench.view(scene.pixels(256, 16, (4, 6), 1.04))
    await bench.snapshot()
    await tb.finish()
    bench.check()
    wide_marks = [bool(view.summary & SUMMARY_ROW_WIDE) for view in views_out(tb)[-5:]]
    assert wide_marks == [False, True, True, True, False], f"ROW_WIDE of the last views: {wide_marks}"


# REFERENCE PIXELS THAT DO NOT UPDATE
@cocotb.test()
async def test_reference_pixels(dut):
    """Reference pixels that are bad, that have a starved bin (below STARVE_MIN or 0), that are
    saturated (at or above SAT_LEVEL) and that are padded, in views padded by the next header
    and by the idle timeout, a header alone, an overlong view whose cut beats fall in reference
    columns and a view with a flux count of 0."""
    seed = 1010
    ppv, row = 256, 32
    bad = {0, 1, 30, 31, 32, 63, 64, 66, 95, 161, 222, 223}
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=(3, 3, 2), bad=bad,
                              timeout=400, starve_min=300, sat_level=40000)
    tb, scene = bench.tb, bench.scene
    bins = tb.config.BINS
    tb.set_backpressure(0.3, burst=6)

    def marked(level, count=ppv):
        pixels = scene.pixels(count, row, (3, 3), level)
        for p in range(0, count, 7):
            column = p % row
            if column >= 3 and column < row - 3:
                continue
            kind = (p // 7) % 4
            if kind == 0:
                pixels[p][p % bins] = 120  # starved by STARVE_MIN
            elif kind == 1:
                pixels[p][(p + 1) % bins] = 0
            elif kind == 2:
                pixels[p][p % bins] = 45000  # saturated
        return pixels

    bench.view(marked(1.05))
    bench.view(marked(1.05, 200))
    bench.view([])
    bench.view(marked(0.97, ppv + 20))
    bench.view(marked(0.97, 241))
    await bench.snapshot()
    bench.view(marked(1.0), flux=0)
    bench.view(marked(1.0))
    bench.view(marked(1.0, 150))
    await bench.snapshot()
    await tb.finish()
    results = bench.check()
    skipped = {"bad": 0, "saturated": 0, "starved bin": 0, "padded": 0}
    for result in results:
        for unit in result.units:
            if not (unit.column < 3 or unit.column >= unit.width - 3):
                continue
            if unit.padded:
                skipped["padded"] += 1
                continue
            skipped["bad"] += int(unit.bad)
            skipped["saturated"] += int(unit.saturated)
            skipped["starved bin"] += int(any(v is None for v in unit.values))
    tb.log.info("reference pixels left out: %s", skipped)
    assert all(skipped.values()), f"a kind of reference pixel never came up: {skipped}"


# SLOW DRIFT
# The air level starts 3 % above the AIR table and rises by 0.004 % a view, about 0.16 LSB of
# Q4.12, while the flux seen by the header moves by up to 10 %. The bound leaves room for the
# rounding of x to Q4.12, which the float64 reference does not have, and a lag of the estimates
# of about one view.
SLOW_LEVEL = 1.03
SLOW_RATE = 4e-5
SLOW_VIEWS = 24
SLOW_CONVERGED = 4


@cocotb.test()
async def test_slow_drift(dut):
    """Degree 3, drift alone, 24 views in rows of 32 with four air columns at each end, noise
    free, and a Poisson object between them. The counts of every view are scaled by a slowly
    rising air level that the flux count does not carry. From the fifth view on, every output
    of an object pixel is within 2 LSB of the float64 polynomial on the line integral with the
    true air level: x = (v_b + ln(level) * 2^20) / 2^8, v_b as the specification computes it."""
    seed = 1015
    degree = 3
    ppv, row, air = 256, 32, 4
    config = build_config(dut)
    physical = cal.make(config, seed, degree=degree, groups=1, bad=set())
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=(air, air, 4), physical=physical,
                              max_cycles=900_000)
    tb, scene = bench.tb, bench.scene
    levels, ratios = [], []
    for n in range(SLOW_VIEWS):
        level = SLOW_LEVEL * math.exp(SLOW_RATE * n)
        ratio = 1.0 + 0.1 * math.sin(n / 3.0)
        levels.append(level)
        ratios.append(ratio)
        bench.view(scene.pixels(ppv, row, (air, air), level, flux_ratio=ratio, exact_air=True),
                   flux_ratio=ratio)
    await bench.snapshot()
    await tb.finish()
    results = bench.check()

    out_shift = physical.params()["out_shift"]
    slots = physical.coefficients[physical.groups[0]]
    beats = {}
    for tdata, info in zip((t for t, last in tb.output_log if not last),
                           (i for i in bench.predicted if i.get("kind") in ("pixel", "pad"))):
        beats.setdefault(info["view"], []).append(tdata)
    worst, untracked, checked, skipped = 0.0, 0.0, 0, 0
    lag = []
    for n, result in enumerate(results):
        true_offset = -math.log(levels[n]) * (1 << 20)
        lag.append(max(abs(o - true_offset) for o in result.offsets) / 256)
        if n < SLOW_CONVERGED:
            continue
        for unit, tdata in zip(result.units, beats[result.number]):
            if unit.column < air or unit.column >= row - air or unit.padded:
                continue
            flags = (tdata >> (16 * config.MATERIALS)) & 0xFF
            if any(v is None for v in unit.values) or flags & 0x50:
                skipped += 1
                continue
            x = [(v - true_offset) / 256 for v in unit.values]
            plain = [(v / 256) for v in unit.values]
            reference = cal.pmd_cal.material_reference(config, degree, slots, x, out_shift)
            without = cal.pmd_cal.material_reference(config, degree, slots, plain, out_shift)
            for m in range(config.MATERIALS):
                if abs(reference[m]) > 32767:
                    continue
                value = (tdata >> (16 * m)) & 0xFFFF
                value -= (value & 0x8000) << 1
                worst = max(worst, abs(value - reference[m]))
                untracked = max(untracked, abs(without[m] - reference[m]))
                checked += 1
    tb.log.info("slow drift over %d views: worst material error %.3f LSB over %d outputs of "
                "converged views (%d pixels left out), %.1f LSB without tracking; offsets off the "
                "true level by %s LSB of Q4.12", len(results), worst, checked, skipped, untracked,
                " ".join(f"{e:.2f}" for e in lag))
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "accuracy.txt"), "w") as handle:
            handle.write(f"degree {degree} drift 1 worst_lsb {worst:.3f} outputs {checked}\n")
    assert checked > 1000, f"only {checked} outputs compared"
    assert untracked > 20, f"stimulus: the drift moves the outputs by only {untracked:.1f} LSB"
    assert worst < 2.0, f"material error {worst:.3f} LSB with drift tracking"


# APB READS DURING TRAFFIC
@cocotb.test()
async def test_register_reads(dut):
    """DRIFT_OFFSET and DRIFT_ESTIMATE of random bins read back to back with updates in flight,
    under output backpressure, across an AIR reload that clears the estimates. Each read must
    be a value that the register held, never one from before an earlier read of it, and the
    reads with every view drained must be exact. Reads past the last bin are refused."""
    seed = 1012
    ppv, row = 256, 32
    drift = (3, 3, 1)
    config = build_config(dut)
    bench = await drift_bench(dut, seed, ppv=ppv, row=row, drift=drift, timeout=600)
    tb, scene = bench.tb, bench.scene
    for b in range(config.BINS, 8):
        await tb.read(DRIFT_OFFSET + 4 * b, error=True)
        await tb.read(DRIFT_ESTIMATE + 4 * b, error=True)
    # The APB master drops the data of a read that a second read takes off its queue, so no
    # other read may run beside the reader.
    reads = ReadLog(tb)
    reader = cocotb.start_soon(reads.run(np.random.default_rng(seed), gap=(0, 12)))
    tb.set_backpressure(0.3, burst=8)
    for level in (1.06, 1.0, 0.94):
        bench.view(scene.pixels(ppv, row, (3, 3), level))
    await tb.wait_input_sent()
    air = dataclasses.replace(bench.tables, air=[[value - 80 for value in entry]
                                                 for entry in bench.tables.air])
    params = drift_params(air, MODE_DRIFT, drift)
    commits = await tb.start_list([air_descriptor(air)], params)
    bench.reference.commit(epoch_of(air, params, bench.pileup, loads_air=True))
    for level in (1.03, 0.97):
        bench.view(scene.pixels(ppv, row, (3, 3), level))
    await tb.wait_commit(commits)
    for level in (1.02, 1.02):
        bench.view(scene.pixels(ppv, row, (3, 3), level))
    await tb.drain()
    reads.stop()
    await reader
    await tb.wait_list_end()
    await bench.snapshot()
    await tb.finish()
    bench.check()
    failures = check_reads(reads.reads, reference_histories(bench.reference), "specification")
    failures += bench.watch.failures
    distinct = len({data for _, _, data in reads.reads})
    tb.log.info("%d reads during traffic, %d distinct values, %d reads inside the model's "
                "history", len(reads.reads), distinct, bench.watch.reads.matched)
    report(tb, failures, "reads during traffic")
    assert len(reads.reads) > 200 and distinct > 20, \
        f"{len(reads.reads)} reads during traffic gave {distinct} distinct values"
    assert bench.watch.reads.matched > 20, "stimulus: too few reads fell between two updates"


# RESET
class DriftResetTestbench(DriftMixin, ResetTestbench):
    pass


def drift_reset_values(config, drift=0):
    values = {MODES: 0, ACTIVE_MODES: 0, DRIFT: drift}
    for b in range(config.BINS):
        values[DRIFT_OFFSET + 4 * b] = 0
        values[DRIFT_ESTIMATE + 4 * b] = 0
    return values


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset with drift on, estimates away from 0 and views in flight behind a stalled output,
    with a DRIFT_ESTIMATE read in the first cycle after the release; then reset again while a
    truncated view is padded, with a DRIFT write in that cycle. After each reset the offsets,
    estimates, MODES and DRIFT read 0, and a new set with drift on runs whole views."""
    seed = 1013
    ppv, row = 256, 32
    drift = (2, 2, 3)
    tb = DriftResetTestbench(dut, seed=seed, max_cycles=700_000)
    tb.check_first_rready = True
    config = tb.config
    watch = DriftWatch(tb)
    await tb.start()
    cocotb.start_soon(hold_arready_in_reset(tb))
    physical = cal.make(config, seed, groups=2)
    pileup = plausible_table(config, seed)
    scene = Scene(tb, physical, seed)
    sender = Sender(tb, physical.flux_ref)
    failures = []

    async def bring_up(timeout):
        await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
        await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=timeout)
        await tb.load(full_list(physical, pileup), drift_params(physical, MODE_DRIFT, drift))

    await bring_up(500)
    tb.set_backpressure(0.2, burst=4)
    sender.view(scene.pixels(ppv, row, (2, 2), 1.06), ppv, row)
    await tb.drain()
    await read_drift(tb)
    if not any(tb.model.estimates):
        raise TestbenchError("stimulus not in place: every estimate is 0")
    for _ in range(3):
        sender.view(scene.pixels(ppv, row, (2, 2), 1.06), ppv, row)
    name = "views in flight"
    read = Access(3 + 2, False, DRIFT_ESTIMATE, 0)
    watcher = await reset_queues_full(tb, name, failures, 64, read)
    await check_reset_values(tb, failures, name, drift_reset_values(config))
    await bring_up(600)
    sender.view(scene.pixels(ppv, row, (2, 2), 0.95), ppv, row)
    await tb.drain()
    watcher.cancel()

    # reset while the pads of a truncated view are emitted
    tb.set_backpressure(0.3, burst=6)
    headers = len(tb.header_cycles)
    accepted = tb.input_beats
    sender.view(scene.pixels(ppv // 2, row, (2, 2), 0.95), ppv, row)
    sender.view(scene.pixels(ppv, row, (2, 2), 0.95), ppv, row)
    await wait_until(tb, lambda: tb.input_beats >= accepted + ppv // 2, "the truncated view's pixels")
    await tb.cycles(row * 2)
    name = "padding"
    word = drift_word(4, 5, 6)
    write = Access(1 + 2, True, DRIFT, word)
    watcher = await reset_padding(tb, name, failures, headers, write)
    await check_reset_values(tb, failures, name, drift_reset_values(config, word))
    await bring_up(600)
    tb.set_backpressure(0.2, burst=4)
    for level in (1.04, 1.04):
        sender.view(scene.pixels(ppv, row, (2, 2), level), ppv, row)
    await tb.drain()
    await read_drift(tb)
    await tb.finish()
    watcher.cancel()
    report_resets(tb, failures + watch.failures)


# THROUGHPUT
async def timed_views(bench, pixels, row, air=(2, 2)):
    """Two full views back to back and a short third one that ends the timing of the second;
    returns the cycles of view 2 between headers and between trailers."""
    tb, scene = bench.tb, bench.scene
    headers = len(tb.header_cycles)
    await bench.set_view(pixels, row)
    for level in (1.05, 1.04):
        bench.view(scene.pixels(pixels, row, air, level))
    await wait_until(tb, lambda: len(tb.header_cycles) >= headers + 2, "header of view 2",
                     limit=400_000)
    await tb.write(PIXELS_PER_VIEW, 16)
    bench.view(scene.pixels(16, row, air, 1.04), ppv=16)
    await tb.drain()
    headers = tb.header_cycles[-3:]
    trailers = tb.trailer_cycles[-3:]
    return headers[2] - headers[1], trailers[1] - trailers[0]


def judge_throughput(tb, name, modes, degree, pixels, cycles, bound):
    config = tb.config
    limit = bound
    requirement = config == Config() and degree == TARGET_DEGREE
    if requirement:
        limit = min(limit, TARGET_CYCLES_PER_PIXEL * pixels)
    cycles_in, cycles_out = cycles
    tb.log.info("%s, MODES 0x%x, degree %d: %.4f cycles a pixel between headers, %.4f between "
                "trailers (bound %d cycles, limit %.4f, %s)", name, modes, degree, cycles_in / pixels,
                cycles_out / pixels, bound, limit / pixels,
                "requirement" if requirement else "specification")
    failures = [f"{name}: {cycles} cycles ({cycles / pixels:.4f} a pixel) at the {where}, limit "
                f"{limit}" for where, cycles in (("input", cycles_in), ("output", cycles_out))
                if cycles > limit]
    flags = " ".join(f"{label} {int(bool(modes & bit))}" for bit, label in (
        (MODE_CHARGE_SHARING, "charge_sharing"), (MODE_PILEUP, "pileup"), (MODE_BINNING, "binning")))
    line = (f"degree {degree} drift 1 {flags} cycles_per_pixel {cycles_in / pixels:.4f} "
            f"output_cycles_per_pixel {cycles_out / pixels:.4f} limit {limit / pixels:.4f}\n")
    return failures, line


def view_bound(config, degree, pixels, row, modes):
    front_end = front_end_cycles(config, modes & (MODE_CHARGE_SHARING | MODE_PILEUP))
    if modes & MODE_BINNING:
        return binned_view_cycles(config, degree, pixels, row, front_end)
    return specified_view_cycles(config, degree, pixels, front_end=front_end)


async def drift_throughput(dut, seed, phases, degree=None):
    """Timed views for each MODES of phases, one parameter-only list a phase, with rows of
    ROW_MAX. The views are full at the default build and of 1,024 pixels at the others. The
    estimates must have moved by the end."""
    config = build_config(dut)
    if degree is None:
        degree = int(os.environ.get("PMD_THROUGHPUT_DEGREE", str(TARGET_DEGREE)))
    pixels = config.PIXELS_MAX if config == Config() else min(config.PIXELS_MAX, 1024)
    row = config.ROW_MAX
    drift = (2, 2, 3)
    physical = cal.make(config, seed, degree=degree, groups=4)
    bench = await drift_bench(dut, seed, ppv=pixels, row=row, modes=phases[0], drift=drift,
                              timeout=4000, max_cycles=2_000_000, physical=physical)
    tb = bench.tb
    failures, lines = [], []
    for index, modes in enumerate(phases):
        if index:
            await bench.commit(modes, drift)
        name = "drift" + "".join(f" {label}" for bit, label in (
            (MODE_CHARGE_SHARING, "charge sharing"), (MODE_PILEUP, "pile-up"),
            (MODE_BINNING, "binning")) if modes & bit)
        cycles = await timed_views(bench, pixels, row)
        bound = view_bound(config, degree, pixels, row, modes)
        found, line = judge_throughput(tb, name, modes, degree, pixels, cycles, bound)
        failures += found
        lines.append(line)
    _, estimates = await read_drift(tb)
    await tb.finish()
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "throughput.txt"), "w") as handle:
            handle.writelines(lines)
    assert any(estimates), "no estimate moved, so drift was not in effect"
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_throughput(dut):
    await drift_throughput(dut, 1021, [MODE_DRIFT])


@cocotb.test()
async def test_throughput_all_modes(dut):
    await drift_throughput(dut, 1022, [ALL_MODES])


@cocotb.test()
async def test_throughput_sharing_pileup(dut):
    await drift_throughput(dut, 1023, [MODE_DRIFT | MODE_CHARGE_SHARING | MODE_PILEUP])


@cocotb.test()
async def test_throughput_builds(dut):
    """Drift alone, then with charge sharing and pile-up, at the degree at which the front end
    sets the rate with both modes on."""
    config = build_config(dut)
    await drift_throughput(dut, 1024, [MODE_DRIFT, MODE_DRIFT | MODE_CHARGE_SHARING | MODE_PILEUP],
                           degree=throughput_degree(config))
