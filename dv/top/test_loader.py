import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

import calibration as cal
from calibration import AIR, COEF, Descriptor
from pmd_tb import (DESC_BASE_HI, DESC_BASE_LO, DESC_COUNT, LOAD_BUSY, LOAD_CTRL, LOAD_PENDING,
                    LOAD_START, LOAD_STATUS, STATUS, VIEW_CLOSE_TIMEOUT, Stream, Testbench,
                    TestbenchError)

ERR_LENGTH = 5
ERR_LIVE = 7
ERR_INCOMPLETE = 9


async def ready(dut, seed, degree=1, groups=1, timeout=2000, ppv=256, max_cycles=600_000,
                calibration=None):
    tb = Testbench(dut, seed=seed, max_cycles=max_cycles)
    await tb.start()
    if calibration is None:
        calibration = cal.make(tb.config, seed, degree=degree, groups=groups)
    await tb.configure(pixels_per_view=ppv, row_pixels=64, timeout=timeout)
    await tb.calibrate(calibration)
    return tb, calibration, Stream(tb, calibration, seed)


def other_calibration(tb, active, seed, degree=1):
    """A calibration set whose groups are all outside the active map."""
    used = set(active.groups)
    for attempt in range(50):
        candidate = cal.make(tb.config, seed + 1000 * attempt, degree=degree, groups=1)
        if not used & set(candidate.groups):
            return candidate
    raise TestbenchError("no calibration set with a free group")


def partner_calibration(tb, active, seed, limit=4000):
    """A one-group calibration set whose group shares a coefficient bank line with the active one.

    The generator draws the group after the per-pixel gains and the bad-pixel draw, so those
    draws are repeated here to find a seed cheaply. The set is then made and checked.
    """
    (live,) = set(active.groups)
    partner = live ^ 1
    config = tb.config
    for attempt in range(limit):
        candidate_seed = seed + attempt
        rng = np.random.default_rng(candidate_seed)
        rng.uniform(0.9, 1.1, size=(config.PIXELS_MAX, 1))
        rng.random(config.PIXELS_MAX)
        if int(rng.choice(config.GROUPS, size=1, replace=False)[0]) == partner:
            candidate = cal.make(config, candidate_seed, groups=1)
            if set(candidate.groups) != {partner}:
                raise TestbenchError("the calibration generator no longer draws its group as expected")
            return candidate
    raise TestbenchError(f"no seed gives group {partner}")


async def views_until(tb, stream, predicate, count=256, limit=64):
    for _ in range(limit):
        if predicate():
            return
        stream.view(count)
        while tb.source.count() > count:
            await RisingEdge(tb.dut.clk_i)
    raise TestbenchError("condition not reached while streaming views")


async def finish_after_long_timeout(tb, timeout=2000):
    """Finish a test that held a view open with a long idle timeout.

    The timeout is lowered once every view is complete, because the drain waits out the
    timeout before its quiet check, and at 100,000 cycles or more that wait is most of the run.
    """
    await tb.wait_input_sent()
    await tb.write(VIEW_CLOSE_TIMEOUT, timeout)
    tb.view_timeout = timeout
    await tb.finish()


async def reload_under_traffic(tb, stream, second):
    """Load every table of a second set while views stream, then views under the new set."""
    commits = await tb.start_list(cal.table_list(second), second.params())
    await views_until(tb, stream, lambda: tb.commits_seen > commits)
    stream.calibration = second
    for _ in range(2):
        stream.view(256)
    status = await tb.wait_list_end()
    assert (status >> 8) & 0xF == 0, f"the second list ended with error {(status >> 8) & 0xF}"
    await tb.finish()


@cocotb.test()
async def test_second_full_load_under_traffic(dut):
    tb, first, stream = await ready(dut, seed=21)
    tb.set_input_gaps(0.1, burst=5)
    tb.set_backpressure(0.1, burst=5)
    for _ in range(2):
        stream.view(256)
    await reload_under_traffic(tb, stream, other_calibration(tb, first, 22))


@cocotb.test()
async def test_partner_group_under_traffic(dut):
    """Coefficients loaded into the group that shares bank lines with the live one, under traffic."""
    tb, first, stream = await ready(dut, seed=27)
    tb.set_input_gaps(0.05, burst=3)
    tb.set_backpressure(0.05, burst=3)
    stream.view(256)
    await reload_under_traffic(tb, stream, partner_calibration(tb, first, 2700))


@cocotb.test()
async def test_air_reload_under_traffic(dut):
    """An AIR-only list under traffic: later views use the new references, earlier ones the old."""
    tb, calibration, stream = await ready(dut, seed=23)
    tb.set_input_gaps(0.05, burst=3)
    stream.view(256)
    air = [[min(value + 300, 0xFFFF) for value in entry] for entry in calibration.air]
    image = cal.pmd_cal.air_image(tb.config, air)
    commits = await tb.start_list([Descriptor(AIR, image)], calibration.params())
    await views_until(tb, stream, lambda: tb.commits_seen > commits)
    stream.view(256)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_live_group_refused(dut):
    """A COEF descriptor aimed at a group of the active map is refused with LIVE."""
    tb, calibration, stream = await ready(dut, seed=24)
    stream.view(256)
    live = cal.coef_descriptors(calibration)
    status = await tb.load(live, calibration.params(), expect_error=ERR_LIVE)
    assert (status >> 16) & 0xFF == 0, f"LIVE reported at index {(status >> 16) & 0xFF}"
    stream.view(256)
    stream.view(256)
    await tb.finish()
    assert tb.commits_seen == 1, "a refused list committed"


@cocotb.test()
async def test_start_while_commit_pending(dut):
    """A second START while a commit waits for a view boundary is held, then runs."""
    tb, calibration, stream = await ready(dut, seed=25, timeout=300_000)
    stream.view(256)
    stream.view(256, pixels=stream.pixels(256)[:100])  # the rest follows later
    while tb.input_beats < 257 + 101:
        await RisingEdge(dut.clk_i)
    tb.source.pause = True
    await tb.cycles(50)

    air_a = [[min(value + 100, 0xFFFF) for value in entry] for entry in calibration.air]
    air_b = [[min(value + 200, 0xFFFF) for value in entry] for entry in calibration.air]
    commits = await tb.start_list([Descriptor(AIR, cal.pmd_cal.air_image(tb.config, air_a))],
                                  calibration.params())
    for _ in range(2000):
        status = await tb.read(LOAD_STATUS, check=False)
        if status & LOAD_PENDING:
            break
        await tb.cycles(16)
    else:
        raise TestbenchError("the list never reached its pending commit")
    assert tb.commits_seen == commits, "commit taken while a view was active"
    await tb.start_list([Descriptor(AIR, cal.pmd_cal.air_image(tb.config, air_b))],
                        calibration.params())
    await tb.cycles(3000)
    status = await tb.read(LOAD_STATUS, check=False)
    assert status & LOAD_BUSY, "the second START is not held"
    assert tb.commits_seen == commits

    tb.source.pause = False
    for counts in stream.pixels(156):
        tb.send_beat(tb.pixel_word(counts), 0)
    stream.view(256)
    await views_until(tb, stream, lambda: tb.commits_seen >= commits + 2)
    stream.view(256)
    status = await tb.wait_list_end()
    assert (status >> 8) & 0xF == 0
    await finish_after_long_timeout(tb)


@cocotb.test()
async def test_commit_at_last_pixel(dut):
    """Parameter-only lists whose commit becomes pending around a view's last pixel.

    The START write is swept cycle by cycle across the acceptance of the last pixel, shifted
    by the measured list latency. Each list flips OUT_SHIFT of material 0, so a last pixel
    computed with the new set shows in its output and the model flags it.
    """
    ppv = 32
    tb, calibration, stream = await ready(dut, seed=26, ppv=ppv, timeout=100_000)
    params = calibration.params()
    shifts = list(params["out_shift"])
    header_beats = 2 if tb.two_beat_header else 1

    async def prepare(flip):
        await tb.write_params(dict(params, out_shift=[shifts[0] ^ flip] + shifts[1:]))
        base = tb.place_list([])
        await tb.write(DESC_BASE_LO, base)
        await tb.write(DESC_BASE_HI, 0)
        await tb.write(DESC_COUNT, 0)

    # list latency, START write to commit interrupt, with no view active
    await prepare(1)
    commits = tb.commits_seen
    start = tb.cycle
    await tb.write(LOAD_CTRL, LOAD_START)
    await tb.wait_commit(commits)
    latency = tb.commit_cycles[-1] - start
    await tb.wait_list_end()
    tb.log.info("parameter-only list: %d cycles from START to the commit interrupt", latency)

    # pixel spacing in steady state
    stream.view(ppv)
    await tb.wait_input_sent()
    times = [cycle for cycle, tuser, _ in tb.accepted_log if not tuser][-8:]
    spacing = max(1, round((times[-1] - times[0]) / (len(times) - 1)))
    tb.log.info("pixels accepted every %d cycles", spacing)

    flip = 1
    for offset in range(-12, 13):
        flip ^= 1
        await prepare(flip)
        before = tb.sent_beats
        stream.view(ppv)
        last = before + header_beats + ppv
        ahead = -(-(latency + 16) // spacing)
        while tb.input_beats < last - ahead:
            await RisingEdge(dut.clk_i)
        predicted_last = tb.cycle + ahead * spacing
        while tb.cycle < predicted_last - latency + offset:
            await RisingEdge(dut.clk_i)
        commits = tb.commits_seen
        await tb.write(LOAD_CTRL, LOAD_START)
        stream.view(ppv)
        await tb.wait_commit(commits, limit=20_000)
        await tb.wait_list_end()
    await finish_after_long_timeout(tb)


@cocotb.test()
async def test_empty_list(dut):
    """An empty list before the first commit is INCOMPLETE; after it, it commits parameters."""
    tb = Testbench(dut, seed=27)
    await tb.start()
    calibration = cal.make(tb.config, 27)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.load([], calibration.params(), expect_error=ERR_INCOMPLETE)
    await tb.read(STATUS)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, 27)
    stream.view(256)
    await tb.drain()
    params = calibration.params()
    params["out_shift"] = [s + 1 for s in params["out_shift"]]
    params["x_max"] = 0x6000
    await tb.load([], params)
    stream.view(256)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_table_bursts_readback(dut):
    """Back-to-back bursts with no gaps; every AIR entry and BAD bit read back through a full view."""
    tb = Testbench(dut, seed=28, max_cycles=900_000)
    await tb.start()
    tb.set_read_latency(0)
    pixels = tb.config.PIXELS_MAX
    calibration = cal.make(tb.config, 28, bad_fraction=0.05)
    calibration.coefficients = {g: cal.identity_coefficients(tb.config, 1)
                                for g in calibration.coefficients}
    calibration.out_shift = [4] * tb.config.MATERIALS
    await tb.configure(pixels_per_view=pixels, row_pixels=64, timeout=3000)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, 28)
    stream.view(pixels)
    await tb.finish()


def spread_groups(calibration, groups, config):
    """Map pixel p to group p mod len(groups) and give each group a fitted coefficient set."""
    fitted = [calibration.coefficients[g] for g in sorted(calibration.coefficients)]
    calibration.groups = [groups[p % len(groups)] for p in range(config.PIXELS_MAX)]
    calibration.coefficients = {g: fitted[i % len(fitted)] for i, g in enumerate(groups)}


@cocotb.test()
async def test_multigroup_degree3(dut):
    """One COEF descriptor for eight groups at degree 3; a wrong length is refused first."""
    tb = Testbench(dut, seed=29, max_cycles=600_000)
    await tb.start()
    config = tb.config
    calibration = cal.make(config, 29, degree=3, groups=4)
    spread_groups(calibration, list(range(8, 16)), config)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=3000)

    wrong = cal.table_list(calibration)
    short = Descriptor(COEF, calibration.coef_image(8, 8)[:-4 * config.LANES], 8, 8)
    wrong[-1] = short
    status = await tb.load(wrong, calibration.params(), expect_error=ERR_LENGTH)
    assert (status >> 16) & 0xFF == 4, f"LENGTH reported at index {(status >> 16) & 0xFF}"

    descriptors = cal.table_list(calibration)
    assert len(descriptors) == 5 and descriptors[-1].count == 8
    await tb.load(descriptors, calibration.params())
    stream = Stream(tb, calibration, 29)
    for _ in range(3):
        stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_quiesced_reload(dut):
    """Every group is live: a plain reload is refused, a quiesced one commits under traffic."""
    tb = Testbench(dut, seed=30, max_cycles=900_000)
    await tb.start()
    config = tb.config
    groups = list(range(config.GROUPS))
    first = cal.make(config, 30, degree=1, groups=4)
    spread_groups(first, groups, config)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=3000)
    await tb.calibrate(first)
    stream = Stream(tb, first, 30)
    stream.view(256)

    second = cal.make(config, 31, degree=2, groups=4)
    spread_groups(second, groups, config)
    second.groups = first.groups
    reload = cal.coef_descriptors(second, groups)
    await tb.load(reload, second.params(), expect_error=ERR_LIVE)

    tb.set_input_gaps(0.05, burst=4)
    stream.view(256)
    commits = await tb.start_list(reload, second.params(), quiesce=True)
    await views_until(tb, stream, lambda: tb.commits_seen > commits)
    stream.view(256)
    stream.view(256)
    status = await tb.wait_list_end()
    assert (status >> 8) & 0xF == 0
    await tb.finish()
