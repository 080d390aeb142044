import dataclasses

import cocotb
from cocotb.triggers import RisingEdge

import calibration as cal
from calibration import AIR, BAD, COEF, RATE, Descriptor
from pmd_tb import (ACTIVE_DEGREE, COMMIT_WINDOW, DESC_BASE_HI, DESC_BASE_LO, DESC_COUNT,
                    EVENT_LAG, IRQ_LOAD_DONE, IRQ_STATUS, LOAD_BUSY, LOAD_CTRL, LOAD_PENDING,
                    LOAD_START, LOAD_STATUS, PIXELS_PER_VIEW, STATUS, STATUS_CALIBRATED,
                    VIEW_CLOSE_TIMEOUT, Stream, Testbench, TestbenchError)
from test_loader import ERR_INCOMPLETE, ERR_LIVE, ready, spread_groups, views_until

STATUS_VIEW_ACTIVE = 1 << 2
STATUS_HOLD = 1 << 4


class Probe:
    """Cycle stamps of the port events that the protocol tests compare."""

    def __init__(self, tb):
        self.dut = tb.dut
        self.cycle = 0
        self.arvalid = []  # cycles with ARVALID high
        self.pixels_out = []  # cycle of every pixel beat handshake on m_axis
        self.accepted = []  # (cycle, tuser) of every s_axis handshake
        self.header_waits = []  # cycles with a header beat presented and TREADY low
        self.irq_rises = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        irq = 0
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if str(dut.rst_ni.value) != "1":
                irq = 0
                continue
            cycle = self.cycle
            if str(dut.m_axi_arvalid.value) == "1":
                self.arvalid.append(cycle)
            if str(dut.m_axis_tvalid.value) == "1" and str(dut.m_axis_tready.value) == "1" \
                    and str(dut.m_axis_tlast.value) == "0":
                self.pixels_out.append(cycle)
            if str(dut.s_axis_tvalid.value) == "1":
                tuser = int(dut.s_axis_tuser.value)
                if str(dut.s_axis_tready.value) == "1":
                    self.accepted.append((cycle, tuser))
                elif tuser:
                    self.header_waits.append(cycle)
            level = int(str(dut.irq_o.value) == "1")
            if level and not irq:
                self.irq_rises.append(cycle)
            irq = level

    def first_arvalid_after(self, cycle):
        return next((c for c in self.arvalid if c > cycle), None)

    def pixel_out_cycle(self, count):
        """Cycle of the count-th pixel beat (from 1) since the probe started."""
        if len(self.pixels_out) < count:
            raise TestbenchError(f"only {len(self.pixels_out)} pixel beats out, {count} expected")
        return self.pixels_out[count - 1]

    def headers_after(self, cycle):
        return [c for c, tuser in self.accepted if tuser and c > cycle]

    async def wait_pixels_out(self, count, limit=200_000):
        for _ in range(limit):
            if len(self.pixels_out) >= count:
                return
            await RisingEdge(self.dut.clk_i)
        raise TestbenchError(f"{len(self.pixels_out)} of {count} pixel beats out after {limit} cycles")


# HELPERS
def shifted_air(tb, calibration, delta):
    air = [[min(value + delta, 0xFFFF) for value in entry] for entry in calibration.air]
    return Descriptor(AIR, cal.pmd_cal.air_image(tb.config, air))


def new_coefficients(tb, calibration, seed, degree=None):
    """The same map with coefficients from another fit, optionally at another degree."""
    degree = calibration.degree if degree is None else degree
    groups = cal.groups_of(calibration)
    other = cal.make(tb.config, seed, degree=degree, groups=min(4, len(groups)))
    fitted = [other.coefficients[g] for g in sorted(other.coefficients)]
    coefficients = {g: fitted[i % len(fitted)] for i, g in enumerate(groups)}
    return dataclasses.replace(calibration, degree=degree, coefficients=coefficients,
                               out_shift=list(other.out_shift))


async def set_timeout(tb, cycles):
    await tb.write(VIEW_CLOSE_TIMEOUT, cycles)
    tb.view_timeout = cycles


async def wait_status(tb, address, bit, limit=100_000, poll=8):
    for _ in range(limit // poll):
        value = await tb.read(address, check=False)
        if value & bit:
            return value
        await tb.cycles(poll)
    raise TestbenchError(f"bit 0x{bit:x} of 0x{address:03x} not set within {limit} cycles")


def header_only(tb, stream):
    """The first beat of a header, with no flux beat below BINS 4."""
    number = stream.next_view
    stream.next_view += 1
    tb.send_beat(tb.header_beats(number, stream.flux_ref)[0][0], 1)


def error_fields(status):
    return (status >> 8) & 0xF, (status >> 16) & 0xFF


# COMMIT RECORD AND FIRST COMMIT
@cocotb.test()
async def test_reload_air_only(dut):
    """An AIR-only reload keeps RATE, BAD, MAP and groups; a later live COEF list is refused."""
    tb, first, stream = await ready(dut, seed=61, groups=3)
    for _ in range(2):
        stream.view(256)
    await tb.drain()

    commits = tb.commits_seen
    await tb.load([shifted_air(tb, first, 300)], first.params())
    assert tb.commits_seen == commits + 1
    await tb.check_registers([STATUS, ACTIVE_DEGREE])
    for _ in range(2):
        stream.view(256)
    await tb.drain()

    live = new_coefficients(tb, first, 62)
    group = cal.groups_of(first)[1]
    refused = [shifted_air(tb, first, 600), Descriptor(COEF, live.coef_image(group, 1), group, 1)]
    status = await tb.load(refused, live.params(), expect_error=ERR_LIVE)
    assert error_fields(status) == (ERR_LIVE, 1), f"LOAD_STATUS 0x{status:08x}"
    for _ in range(2):
        stream.view(256)
    await tb.finish()
    assert tb.commits_seen == commits + 1, "a refused list committed"


@cocotb.test()
async def test_first_list_incomplete(dut):
    """After reset an empty list and a list without MAP are INCOMPLETE, and input stays blocked."""
    tb = Testbench(dut, seed=62)
    await tb.start()
    calibration = cal.make(tb.config, 62, groups=2)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)

    status = await tb.load([], calibration.params(), expect_error=ERR_INCOMPLETE)
    assert error_fields(status) == (ERR_INCOMPLETE, 0), f"LOAD_STATUS 0x{status:08x}"
    no_map = cal.table_list(calibration, tables=(RATE, AIR, BAD))
    status = await tb.load(no_map, calibration.params(), expect_error=ERR_INCOMPLETE)
    assert error_fields(status) == (ERR_INCOMPLETE, len(no_map)), f"LOAD_STATUS 0x{status:08x}"
    assert not await tb.read(STATUS) & STATUS_CALIBRATED

    # a header waits on the link until a full list commits
    stream = Stream(tb, calibration, 62)
    stream.view(256)
    for _ in range(500):
        await RisingEdge(dut.clk_i)
        assert str(dut.s_axis_tready.value) == "0", "input accepted with no set committed"
    assert tb.input_beats == 0
    await tb.calibrate(calibration)
    stream.view(256)
    await tb.finish()


# START HELD UNTIL COMMIT AND DRAIN
async def held_start(dut, seed, start_before_commit):
    """View N is open when list B ends; list C is started before or after B commits.

    The output is stalled while view N ends, so its pixels stay in flight after B commits.
    C must not issue a read before view N's last pixel beat has left m_axis.
    """
    ppv = 8
    tb, calibration, stream = await ready(dut, seed=seed, ppv=ppv, timeout=30_000)
    probe = Probe(tb)
    params = calibration.params()
    stream.view(ppv)
    await probe.wait_pixels_out(ppv)

    view_n = stream.pixels(ppv)
    stream.view(ppv, pixels=view_n[:4])
    await tb.wait_input_sent()
    commits = await tb.start_list([shifted_air(tb, calibration, 200)], params)
    status = await wait_status(tb, LOAD_STATUS, LOAD_PENDING)
    assert tb.commits_seen == commits, "B committed while view N was active"

    tb.sink.pause = True
    if start_before_commit:
        start_c = probe.cycle
        await tb.start_list([shifted_air(tb, calibration, 400)], params)
        await tb.cycles(500)
        status = await tb.read(LOAD_STATUS, check=False)
        assert status & LOAD_BUSY and status & LOAD_PENDING, f"LOAD_STATUS 0x{status:08x}"
        assert tb.commits_seen == commits
    for counts in view_n[4:]:
        tb.send_beat(tb.pixel_word(counts), 0)
    stream.view(ppv)
    await tb.wait_commit(commits, limit=20_000)
    commit_b = probe.irq_rises[-1]
    if not start_before_commit:
        start_c = probe.cycle
        await tb.start_list([shifted_air(tb, calibration, 400)], params)
    await tb.cycles(1500)
    assert probe.first_arvalid_after(start_c) is None, "C read memory while view N was in flight"
    status = await tb.read(LOAD_STATUS, check=False)
    assert status & LOAD_BUSY, "C is not held"

    tb.sink.pause = False
    await tb.wait_commit(commits + 1)
    last_of_n = probe.pixel_out_cycle(2 * ppv)
    first_read = probe.first_arvalid_after(start_c)
    assert first_read is not None
    tb.log.info("B commit at %d, view N last pixel out at %d, C first ARVALID at %d",
                commit_b, last_of_n, first_read)
    assert first_read > last_of_n, "C read memory before view N's last pixel beat left"
    assert first_read > commit_b

    for _ in range(2):
        stream.view(ppv)
    await tb.wait_input_sent()
    await set_timeout(tb, 1000)
    stream.view(ppv)
    await tb.finish()
    assert tb.commits_seen == commits + 2


@cocotb.test()
async def test_start_while_pending(dut):
    await held_start(dut, seed=63, start_before_commit=True)


@cocotb.test()
async def test_start_before_drain(dut):
    await held_start(dut, seed=64, start_before_commit=False)


# VIEW ACTIVE UNTIL THE LAST PAD OR PIXEL
@cocotb.test()
async def test_commit_timeout_pad(dut):
    """Header N alone, commit pending, next START held; the timeout pads N under the old set."""
    ppv = 256
    tb, calibration, stream = await ready(dut, seed=65, ppv=ppv, timeout=20_000)
    probe = Probe(tb)
    params = calibration.params()
    stream.view(ppv)
    await probe.wait_pixels_out(ppv)
    tb.sink.pause = True

    commits = await tb.start_list([shifted_air(tb, calibration, 200)], params)
    stream.view(0)
    await tb.wait_input_sent()
    header_n = probe.accepted[-1][0]
    await wait_status(tb, LOAD_STATUS, LOAD_PENDING)
    assert tb.commits_seen == commits, "B committed while view N was active"
    start_c = probe.cycle
    await tb.start_list([shifted_air(tb, calibration, 400)], params)

    # timeout close, pads held by the stalled output
    while probe.cycle < header_n + tb.view_timeout + 3000:
        await RisingEdge(dut.clk_i)
    status = await tb.read(STATUS, check=False)
    assert status & STATUS_VIEW_ACTIVE, f"STATUS 0x{status:x}: view N not active during its pads"
    assert tb.commits_seen == commits, "B committed before view N's pads were handed on"
    assert probe.first_arvalid_after(start_c) is None, "C read memory during view N's pads"

    tb.sink.pause = False
    await tb.wait_commit(commits)
    await tb.wait_commit(commits + 1)
    last_pad = probe.pixel_out_cycle(2 * ppv)
    first_read = probe.first_arvalid_after(start_c)
    tb.log.info("B commit at %d, last pad out at %d, C first ARVALID at %d",
                probe.irq_rises[-2], last_pad, first_read)
    assert first_read is not None and first_read > last_pad, "C read memory before the last pad left"

    await set_timeout(tb, 1000)
    stream.view(ppv)
    await tb.finish()


@cocotb.test()
async def test_commit_between_header_beats(dut):
    """BINS 2: a commit pending between the header and flux beats waits for view N's pixels."""
    ppv = 64
    tb, calibration, stream = await ready(dut, seed=66, ppv=ppv, timeout=30_000)
    assert tb.two_beat_header, "this test needs a build below BINS 4"
    probe = Probe(tb)
    params = dict(calibration.params())
    params["out_shift"] = [s + 1 for s in params["out_shift"]]
    stream.view(ppv)
    await probe.wait_pixels_out(ppv)

    commits = await tb.start_list([shifted_air(tb, calibration, 200)], params)
    header_only(tb, stream)
    await tb.wait_input_sent()
    await wait_status(tb, LOAD_STATUS, LOAD_PENDING)
    await tb.cycles(2000)
    assert tb.commits_seen == commits, "commit between the header beat and the flux beat"

    tb.send_beat(stream.flux_ref, 0)
    for counts in stream.pixels(ppv):
        tb.send_beat(tb.pixel_word(counts), 0)
    await tb.wait_commit(commits)
    commit = probe.irq_rises[-1]
    last_pixel = [c for c, tuser in probe.accepted if not tuser][-1]
    assert commit > last_pixel, "commit before view N's last pixel was accepted"
    for _ in range(2):
        stream.view(ppv)
    await set_timeout(tb, 1000)
    stream.view(ppv)
    await tb.finish()


# LIVE GROUPS
@cocotb.test()
async def test_coef_live_group(dut):
    """COEF lists that name a live group with other coefficients are refused before writing it."""
    tb, first, stream = await ready(dut, seed=67, groups=3)
    stream.view(256)
    live = cal.groups_of(first)
    free = next(g for g in range(tb.config.GROUPS) if g not in live)
    other = new_coefficients(tb, first, 68)
    other.coefficients[free] = other.coefficients[live[0]]

    commits = tb.commits_seen
    refused = [Descriptor(COEF, other.coef_image(free, 1), free, 1),
               Descriptor(COEF, other.coef_image(live[0], 1), live[0], 1)]
    status = await tb.load(refused, other.params(), expect_error=ERR_LIVE)
    assert error_fields(status) == (ERR_LIVE, 1), f"LOAD_STATUS 0x{status:08x}"
    stream.view(256)

    everything = dataclasses.replace(
        other, coefficients={g: other.coefficients[live[0]] for g in range(tb.config.GROUPS)})
    spanning = [Descriptor(COEF, everything.coef_image(0, tb.config.GROUPS), 0, tb.config.GROUPS)]
    status = await tb.load(spanning, other.params(), expect_error=ERR_LIVE)
    assert error_fields(status) == (ERR_LIVE, 0), f"LOAD_STATUS 0x{status:08x}"
    for _ in range(2):
        stream.view(256)
    await tb.finish()
    assert tb.commits_seen == commits, "a refused list committed"


# QUIESCED LISTS
async def quiesce_with_view_in_flight(dut, seed, header_during_hold):
    ppv = 16
    tb, first, stream = await ready(dut, seed=seed, groups=2, ppv=ppv, timeout=30_000)
    probe = Probe(tb)
    stream.view(ppv)
    await probe.wait_pixels_out(ppv)
    second = new_coefficients(tb, first, seed + 100)

    tb.sink.pause = True
    stream.view(ppv)
    await tb.wait_input_sent()
    commits = await tb.start_list(cal.coef_descriptors(second), second.params(), quiesce=True)
    await wait_status(tb, STATUS, STATUS_HOLD)
    hold = probe.cycle
    if header_during_hold:
        stream.view(ppv)
    await tb.cycles(1500)
    assert tb.commits_seen == commits, "quiesced commit while view N was in flight"
    assert probe.first_arvalid_after(hold) is None, "write pass read memory while view N was in flight"
    if header_during_hold:
        assert probe.header_waits and probe.header_waits[-1] >= hold + 1000, \
            "the header was not presented during the hold"
        assert not probe.headers_after(hold), "header accepted during the hold"

    tb.sink.pause = False
    await tb.wait_commit(commits)
    commit = probe.irq_rises[-1]
    last_of_n = probe.pixel_out_cycle(2 * ppv)
    write_pass = probe.first_arvalid_after(hold)
    tb.log.info("hold from %d, view N last pixel out at %d, write pass from %d, commit at %d",
                hold, last_of_n, write_pass, commit)
    assert write_pass is not None and write_pass > last_of_n, \
        "write pass before view N's last pixel beat left"
    if header_during_hold:
        await tb.wait_input_sent()
        accepted = probe.headers_after(hold)
        assert accepted and accepted[0] >= commit - COMMIT_WINDOW, \
            f"held header accepted at {accepted[:1]}, commit seen at {commit}"
    status = await tb.wait_list_end()
    assert error_fields(status) == (0, 0)

    stream.view(ppv)
    await set_timeout(tb, 1000)
    stream.view(ppv)
    await tb.finish()


@cocotb.test()
async def test_quiesce_write_after_drain(dut):
    await quiesce_with_view_in_flight(dut, seed=69, header_during_hold=False)


@cocotb.test()
async def test_quiesce_header_held(dut):
    await quiesce_with_view_in_flight(dut, seed=70, header_during_hold=True)


@cocotb.test()
async def test_quiesce_pads_short_view(dut):
    """A header waiting during the hold pads the short view, with the idle timeout far away."""
    ppv = 256
    tb, first, stream = await ready(dut, seed=71, groups=2, ppv=ppv, timeout=200_000)
    probe = Probe(tb)
    stream.view(ppv)
    await probe.wait_pixels_out(ppv)
    stream.view(ppv, pixels=stream.pixels(100))
    await tb.wait_input_sent()

    second = new_coefficients(tb, first, 171)
    commits = await tb.start_list(cal.coef_descriptors(second), second.params(), quiesce=True)
    status = await wait_status(tb, STATUS, STATUS_HOLD)
    assert status & STATUS_VIEW_ACTIVE, f"STATUS 0x{status:x}: the short view is not active"
    await tb.cycles(500)
    assert tb.commits_seen == commits

    presented = probe.cycle
    stream.view(ppv)
    await tb.wait_commit(commits, limit=40_000)
    commit = probe.irq_rises[-1]
    await tb.wait_input_sent()
    accepted = probe.headers_after(presented)
    assert accepted and accepted[0] >= commit - COMMIT_WINDOW
    tb.log.info("header presented at %d, commit at %d, header accepted at %d", presented, commit,
                accepted[0])
    status = await tb.wait_list_end()
    assert error_fields(status) == (0, 0)
    await tb.read(IRQ_STATUS)

    await set_timeout(tb, 1000)
    stream.view(ppv)
    await tb.finish()


@cocotb.test()
async def test_quiesce_reload_all_groups(dut):
    """The map uses every group: reloads at degree 3, then at degree 2, only with QUIESCE."""
    tb = Testbench(dut, seed=72, max_cycles=1_200_000)
    await tb.start()
    config = tb.config
    groups = list(range(config.GROUPS))
    first = cal.make(config, 72, degree=3, groups=4)
    spread_groups(first, groups, config)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=3000)
    await tb.calibrate(first)
    stream = Stream(tb, first, 72)
    stream.view(256)

    for seed, degree in ((73, 3), (74, 2)):
        following = cal.make(config, seed, degree=degree, groups=4)
        spread_groups(following, groups, config)
        following.groups = first.groups
        reload = cal.coef_descriptors(following, groups)
        status = await tb.load(reload, following.params(), expect_error=ERR_LIVE)
        assert error_fields(status) == (ERR_LIVE, 0), f"LOAD_STATUS 0x{status:08x}"

        tb.set_input_gaps(0.05, burst=4)
        stream.view(256)
        commits = await tb.start_list(reload, following.params(), quiesce=True)
        await views_until(tb, stream, lambda: tb.commits_seen > commits)
        stream.view(256)
        status = await tb.wait_list_end()
        assert error_fields(status) == (0, 0)
        await tb.check_registers([ACTIVE_DEGREE, STATUS])
    stream.view(256)
    await tb.finish()


# START MERGING
async def select_list(tb, base, count=1):
    await tb.write(DESC_BASE_LO, base & 0xFFFFFFFF)
    await tb.write(DESC_BASE_HI, base >> 32)
    await tb.write(DESC_COUNT, count)


def list_reads(tb, base, after):
    """Cycles of the reads of a list's first descriptor after a cycle, one a list run."""
    return [cycle for cycle, address in tb.read_bursts if address == base and cycle > after]


async def wait_list_read(tb, base, after, limit=20_000):
    for _ in range(limit):
        if list_reads(tb, base, after):
            return list_reads(tb, base, after)[0]
        await RisingEdge(tb.dut.clk_i)
    raise TestbenchError(f"no read of the list at 0x{base:x} within {limit} cycles")


async def starts(tb, gaps):
    for gap in gaps:
        if gap:
            await tb.cycles(gap)
        await tb.write(LOAD_CTRL, LOAD_START)


async def settle(tb):
    """Let the model catch up, compare LOAD_STATUS and IRQ_STATUS, and clear LOAD_DONE."""
    await tb.wait_list_end()
    await tb.read(IRQ_STATUS)
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE)
    await tb.cycles(EVENT_LAG + 2)
    tb.flush_events()


def last_write(tb, address):
    return next(cycle for cycle, written, _ in reversed(tb.write_log) if written == address)


def check_runs(tb, round_name, bases, after, lists_before, commits_before, expected):
    runs = sum(len(list_reads(tb, base, after)) for base in bases)
    model_runs = len(tb.model.lists) - lists_before
    commits = tb.commits_seen - commits_before
    tb.log.info("%s: %d lists read, model %d, %d commits", round_name, runs, model_runs, commits)
    assert model_runs == expected, f"{round_name}: the model ran {model_runs} lists, not {expected}"
    assert runs == expected, f"{round_name}: {runs} lists read on AXI, model {expected}"
    assert commits == expected, f"{round_name}: {commits} commits, model {expected}"
    assert not tb.model.request and tb.model.pending is None


def report_before(tb, start_cycle, drain_cycle):
    """Report a START that the block merged before the drain, where the model captures."""
    events = tb.events
    write = next(event for event in events if event[0] == start_cycle and event[1] == "write"
                 and event[2][0] == LOAD_CTRL)
    events.remove(write)
    # The model drains the old epoch at the offer that follows the drain edge.
    index = next(i for i, event in enumerate(events)
                 if event[0] == drain_cycle + 1 and event[1] == "offer")
    events.insert(index, (drain_cycle + 1, "write", write[2]))


def report_after(tb, start_cycle, drain_cycle):
    """Report a START that took effect at the drain edge and ran as a list of its own. The write
    completes in the cycle before the drain's offer, so the model would take it first."""
    events = tb.events
    write = next(event for event in events if event[0] == start_cycle and event[1] == "write"
                 and event[2][0] == LOAD_CTRL)
    events.remove(write)
    index = next(i for i, event in enumerate(events)
                 if event[0] == drain_cycle + 1 and event[1] == "offer")
    events.insert(index + 1, (drain_cycle + 1, "write", write[2]))


@cocotb.test()
async def test_start_merge_while_held(dut):
    """Further STARTs while one is held (list running, commit pending, old epoch draining) merge."""
    ppv = 64
    tb, calibration, stream = await ready(dut, seed=75, ppv=ppv, timeout=5000)
    header_beats = 2 if tb.two_beat_header else 1
    air_list = tb.place_list([shifted_air(tb, calibration, 100)])
    rate_list = tb.place_list([Descriptor(RATE, calibration.images()[RATE])])
    stream.view(ppv)
    await tb.drain()

    # held while a list runs
    after = tb.cycle
    lists, commits = len(tb.model.lists), tb.commits_seen
    await select_list(tb, air_list)
    await tb.write(LOAD_CTRL, LOAD_START)
    await wait_list_read(tb, air_list, after)
    await select_list(tb, rate_list)
    await starts(tb, (0, 0, 3, 25, 200))
    status = await tb.read(LOAD_STATUS, check=False)
    assert status & LOAD_BUSY and tb.commits_seen == commits, "the AIR list ended too early"
    await settle(tb)
    check_runs(tb, "list running", (air_list, rate_list), after, lists, commits, 2)

    # held while a commit waits for the view to end
    pixels = stream.pixels(ppv)
    stream.view(ppv, pixels=pixels[:ppv // 2])
    await tb.wait_input_sent()
    after = tb.cycle
    lists, commits = len(tb.model.lists), tb.commits_seen
    await tb.write(LOAD_CTRL, LOAD_START)
    await wait_status(tb, LOAD_STATUS, LOAD_PENDING)
    await starts(tb, (0, 9, 120, 0))
    await tb.cycles(500)
    assert tb.commits_seen == commits, "commit taken while the view was active"
    assert len(list_reads(tb, rate_list, after)) == 1, "a START while the commit was pending ran"
    for counts in pixels[ppv // 2:]:
        tb.send_beat(tb.pixel_word(counts), 0)
    await settle(tb)
    check_runs(tb, "commit pending", (rate_list,), after, lists, commits, 2)

    # held while the old epoch drains behind a stalled output
    short = 8
    await tb.write(PIXELS_PER_VIEW, short)
    tb.sink.pause = True
    accepted = tb.input_beats + header_beats + short
    stream.view(short)
    while tb.input_beats < accepted:
        await RisingEdge(dut.clk_i)
    after = tb.cycle
    lists, commits = len(tb.model.lists), tb.commits_seen
    await tb.write(LOAD_CTRL, LOAD_START)
    await tb.wait_commit(commits, limit=20_000)
    await starts(tb, (0, 0, 15, 300))
    await tb.cycles(200)
    assert len(list_reads(tb, rate_list, after)) == 1, "a START ran before the old epoch drained"
    tb.sink.pause = False
    await settle(tb)
    check_runs(tb, "old epoch in flight", (rate_list,), after, lists, commits, 2)

    for _ in range(2):
        stream.view(short)
    await tb.finish()


@cocotb.test()
async def test_start_merge_at_capture(dut):
    """List B is held until the old epoch drains; START C is swept across B's capture.

    The last pixel of the old epoch leaves when the stalled output is released. C merges into
    B when its write takes effect at an edge before that one and is a list of its own when it
    completes after B's first descriptor read. In between the capture instant is not specified,
    so either outcome is accepted there, and the model, which captures at the drain, is told
    when the block merged.
    """
    ppv = 8
    tb, calibration, stream = await ready(dut, seed=76, ppv=ppv, timeout=3000)
    header_beats = 2 if tb.two_beat_header else 1
    base = tb.place_list([Descriptor(RATE, calibration.images()[RATE])])
    await select_list(tb, base)
    stream.view(ppv)
    await tb.drain()

    async def release(delay):
        await tb.cycles(delay)
        tb.sink.pause = False

    async def start_late(delay):
        await tb.cycles(delay)
        called = tb.cycle
        await tb.write(LOAD_CTRL, LOAD_START)
        return called

    async def capture_round(delay):
        """One round; returns the START C and B read offsets from the drain, the lists after A,
        the drain and write latencies."""
        tb.sink.pause = True
        accepted = tb.input_beats + header_beats + ppv
        pixels_before = len(tb.pixel_cycles)
        stream.view(ppv)
        while tb.input_beats < accepted:
            await RisingEdge(dut.clk_i)
        round_start = tb.cycle
        lists, commits = len(tb.model.lists), tb.commits_seen

        await tb.write(LOAD_CTRL, LOAD_START)
        await wait_list_read(tb, base, round_start)
        await tb.write(LOAD_CTRL, LOAD_START)
        await tb.wait_commit(commits, limit=20_000)
        await tb.cycles(100)
        start_b = last_write(tb, LOAD_CTRL)
        assert not list_reads(tb, base, start_b), "B read memory while the old epoch was in flight"

        tb.hold_events = True
        released = tb.cycle + 20 + max(0, -delay)
        releaser = cocotb.start_soon(release(20 + max(0, -delay)))
        starter = cocotb.start_soon(start_late(20 + max(0, delay)))
        await releaser
        called = await starter
        await tb.wait_list_end()
        await tb.cycles(50)
        start_c = last_write(tb, LOAD_CTRL)

        # The old epoch drains at the edge that first offers its last pixel beat on m_axis, the
        # edge that ends the cycle before that offer.
        handshake = tb.pixel_cycles[pixels_before + ppv - 1]
        drain = max(cycle for cycle in tb.offer_cycles if cycle <= handshake) - 1
        reads = list_reads(tb, base, start_b)
        assert reads and reads[0] > drain, "B read memory before the old epoch drained"
        runs = len(reads)
        capture = reads[0]
        tb.log.info("delay %d: release %d, drain %d, START C %d (called %d), B read %d, %d lists after A",
                    delay, released, drain, start_c, called, capture, runs)
        if start_c < drain:
            assert runs == 1, f"START C at {start_c - drain} cycles from the drain did not merge"
        elif start_c >= capture:
            assert runs == 2, f"START C after B's first read ({start_c - capture} cycles) merged"
        elif runs == 1:
            report_before(tb, start_c, drain)
        elif start_c == drain:
            report_after(tb, start_c, drain)
        tb.hold_events = False
        await settle(tb)
        check_runs(tb, f"delay {delay}", (base,), round_start, lists, commits, 1 + runs)
        return start_c - drain, capture - drain, runs, drain - released, start_c - called

    # timing of a round with C well after the capture
    _, read_lag, runs, drain_lag, write_lag = await capture_round(60)
    assert runs == 2
    outcomes = []
    after_read = False
    for target in range(-4, read_lag + 5):
        delay = target + drain_lag - write_lag
        offset, read_offset, runs, _, _ = await capture_round(delay)
        outcomes.append((offset, runs))
        after_read |= offset >= read_offset
    outcomes.sort()
    tb.log.info("lists after A by START C offset from the drain: %s", outcomes)
    offsets = {offset for offset, _ in outcomes}
    assert {-1, 0} <= offsets and min(offsets) < -1, "the sweep missed the drain edge"
    assert after_read, "no START C came after B's first read"
    runs = [runs for _, runs in outcomes]
    assert runs == sorted(runs), "merge and new list interleave across the sweep"

    stream.view(ppv)
    await tb.finish()
