import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from pmd_tb import (CTRL, DESC_BASE_HI, DESC_BASE_LO, DESC_COUNT, EVENT_LAG, ID, IRQ_COMMIT_DONE,
                    IRQ_ENABLE, IRQ_LOAD_DONE, IRQ_STATUS, LOAD_BUSY, LOAD_CTRL, LOAD_START,
                    LOAD_STATUS, CUT_COUNT, GAP_COUNT, ORPHAN_COUNT, PIXELS_PER_VIEW, ROW_PIXELS, STAT_FLAG_COUNT,
                    STAT_MAX, STAT_MIN, STAT_SUMMARY, STAT_VIEW, VIEW_CLOSE_TIMEOUT, X_MAX,
                    Testbench, TestbenchError)
from test_loader import ready
from test_protocol import set_timeout, shifted_air, wait_list_read
from test_top import ApbProbe

IRQ_SEQ_GAP = 1 << 6
SUMMARY_OVERLONG = 1 << 1
SUMMARY_NEW_CALIBRATION = 1 << 4
UNMAPPED = 0x0FC


# HELPERS
def trailers(tb):
    """View number to (received count, summary) of every trailer seen on m_axis."""
    return {tdata & 0xFFFFFFFF: ((tdata >> 32) & 0xFFFF, (tdata >> 48) & 0xFF)
            for tdata, tlast in tb.output_log if tlast}


async def falling_edges(dut, count):
    for _ in range(count):
        await FallingEdge(dut.clk_i)


async def send_after(tb, edges, beats):
    """Queue beats at the falling edge after edges falling edges."""
    await falling_edges(tb.dut, edges)
    for tdata, tuser in beats:
        tb.send_beat(tdata, tuser)


def accepted_after(tb, cycle):
    return [(c, tuser) for c, tuser, _ in tb.accepted_log if c > cycle]


async def settle(tb):
    await tb.cycles(EVENT_LAG + 2)
    tb.flush_events()


async def commit_after_load_done(tb, start):
    """Wait for LOAD_DONE on irq_o after the START edge, place the commit by hand and give the
    commit watch back to the monitor. Returns the edges from START to LOAD_DONE."""
    dut = tb.dut
    rise = None
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        level = str(dut.irq_o.value)
        await ReadOnly()
        if level == "1":
            rise = tb.cycle
            break
    if rise is None:
        raise TestbenchError("no LOAD_DONE after START")
    latency = rise - 1 - start
    await settle(tb)
    tb.model.commit_observed()
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE | IRQ_COMMIT_DONE)
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await settle(tb)
    tb.watch_commits = True
    return latency


# HEADER DURING TIMEOUT PADS
@cocotb.test()
async def test_header_during_timeout_pads(dut):
    tb, calibration, stream = await ready(dut, seed=201, ppv=256, timeout=300)
    stream.view(256)
    await tb.drain()

    # pads of the timed-out view stall behind the output
    tb.sink.pause = True
    stream.view(256, pixels=stream.pixels(12))
    await tb.wait_input_sent()
    await tb.cycles(tb.view_timeout + 100)
    headers = len(tb.header_cycles)
    stream.view(256)
    await tb.cycles(1500)
    assert len(tb.header_cycles) == headers, "header accepted while the pads of the view before it were stalled"

    tb.sink.pause = False
    await tb.wait_input_sent()
    assert len(tb.header_cycles) == headers + 1
    await tb.finish()


# RECORD FIFO FULL
@cocotb.test()
async def test_header_with_record_fifo_full(dut):
    tb, calibration, stream = await ready(dut, seed=202, ppv=1, timeout=5000)
    stream.view(1)
    await tb.wait_input_sent()
    await tb.cycles(200)

    # the trailer of view 0 waits in the output register, the records of views 1 to 4 fill the
    # FIFO, and the header that would close view 5 waits
    tb.sink.pause = True
    headers = len(tb.header_cycles)
    for _ in range(8):
        stream.view(1)
    await tb.cycles(2000)
    taken = len(tb.header_cycles) - headers
    tb.log.info("output stalled: %d headers accepted, m_axis TVALID %s TLAST %s", taken,
                dut.m_axis_tvalid.value, dut.m_axis_tlast.value)
    assert taken == 5, f"{taken} headers accepted with the output stalled, expected 5 (one trailer and four records waiting)"

    tb.sink.pause = False
    await tb.wait_input_sent()
    await tb.finish()


# STAGING WRITES DURING A LIST
@cocotb.test()
async def test_staging_write_after_first_read(dut):
    tb, calibration, stream = await ready(dut, seed=203, ppv=128, timeout=2000)
    stream.view(128)
    await tb.drain()

    params = calibration.params()
    used = dict(params, out_shift=[(s + 1) % 16 for s in params["out_shift"]])
    late = dict(params, out_shift=[(s + 3) % 16 for s in params["out_shift"]], x_max=0)
    base = tb.place_list([shifted_air(tb, calibration, 150)])
    await tb.write_params(used)
    await tb.write(DESC_BASE_LO, base)
    await tb.write(DESC_BASE_HI, 0)
    await tb.write(DESC_COUNT, 1)
    after = tb.cycle
    commits = tb.commits_seen
    await tb.write(LOAD_CTRL, LOAD_START)
    first_read = await wait_list_read(tb, base, after)

    # after the first descriptor read: only the next list sees these
    await tb.write_params(late)
    await tb.write(DESC_COUNT, 0)
    await tb.write(DESC_BASE_LO, 0x40)
    late_writes = [cycle for cycle, _, _ in tb.write_log if cycle > first_read]
    assert len(late_writes) >= 9, "the late writes were not made after the first descriptor read"
    await tb.wait_commit(commits)
    status = await tb.wait_list_end()
    assert (status >> 8) & 0xF == 0, f"LOAD_STATUS 0x{status:08x}"
    await tb.check_registers([X_MAX, DESC_COUNT])

    for _ in range(2):
        stream.view(128)
    await tb.finish()


# W1C AND EVENT AT ONE EDGE
@cocotb.test()
async def test_irq_event_at_w1c_edge(dut):
    """Headers with a view-number gap swept across the edge where a W1C of SEQ_GAP takes effect."""
    ppv = 8
    tb, calibration, stream = await ready(dut, seed=204, ppv=ppv, timeout=200)
    stream.view(ppv)
    await tb.drain()
    probe = ApbProbe(tb)
    offsets = set()
    wrong = []

    for delay in range(7):
        await tb.write(IRQ_STATUS, IRQ_SEQ_GAP)
        await tb.cycles(8)
        await FallingEdge(dut.clk_i)
        start = tb.cycle
        number = stream.next_view + 5
        stream.next_view = number + 1
        beats = tb.header_beats(number, stream.flux_ref)
        beats += [(tb.pixel_word(counts), 0) for counts in stream.pixels(ppv)]
        sender = cocotb.start_soon(send_after(tb, delay, beats))
        await tb.cycles(2)
        await probe.write(IRQ_STATUS, IRQ_SEQ_GAP, name="W1C of SEQ_GAP")
        probe.idle()
        await sender
        await tb.wait_input_sent()
        await tb.cycles(4)
        write = next(cycle for cycle, address, _ in reversed(tb.write_log) if address == IRQ_STATUS)
        header = next(c for c, tuser in accepted_after(tb, start) if tuser)
        offset = header - write
        offsets.add(offset)
        status = await tb.read(IRQ_STATUS, check=False)
        kept = bool(status & IRQ_SEQ_GAP)
        tb.log.info("gap header %+d cycles from the W1C edge: SEQ_GAP %s", offset, "set" if kept else "clear")
        # The event sets its bit at the edge that ends the header's handshake cycle. At the W1C
        # edge itself the event wins, and an earlier edge is cleared by the write.
        if kept != (offset >= 0):
            wrong.append(f"{offset:+d}: {'set' if kept else 'clear'}")
        await tb.drain()

    assert not wrong, f"SEQ_GAP after a gap header at these offsets from the W1C edge: {', '.join(wrong)}"
    assert probe.failures == [], probe.failures[:3]
    assert {-1, 0} <= offsets, f"the sweep missed the W1C edge (offsets {sorted(offsets)})"
    await tb.check_registers([GAP_COUNT])
    stream.view(ppv)
    await tb.finish()


# APB WRITE AND INPUT BEAT AT ONE EDGE
@cocotb.test()
async def test_write_at_beat_edge(dut):
    """PIXELS_PER_VIEW written as a header is accepted, and ENABLE cleared as a pixel is accepted."""
    old, new = 48, 32
    tb, calibration, stream = await ready(dut, seed=205, ppv=old, timeout=400)
    stream.view(old)
    await tb.drain()
    probe = ApbProbe(tb)

    # header sweep: a view sampled at the new value has cut beats
    offsets = set()
    for delay in range(6):
        await FallingEdge(dut.clk_i)
        start = tb.cycle
        number = stream.next_view
        stream.next_view += 1
        beats = tb.header_beats(number, stream.flux_ref)
        beats += [(tb.pixel_word(counts), 0) for counts in stream.pixels(old)]
        sender = cocotb.start_soon(send_after(tb, delay, beats))
        await probe.write(PIXELS_PER_VIEW, new)
        probe.idle()
        await sender
        await tb.wait_input_sent()
        write = next(cycle for cycle, address, _ in reversed(tb.write_log) if address == PIXELS_PER_VIEW)
        header = next(c for c, tuser in accepted_after(tb, start) if tuser)
        offset = header - write
        offsets.add(offset)
        await tb.write(PIXELS_PER_VIEW, old)
        await tb.drain()
        received, summary = trailers(tb)[number]
        tb.log.info("header %+d cycles from the PIXELS_PER_VIEW write: summary 0x%02x", offset, summary)
        assert received == old
        assert bool(summary & SUMMARY_OVERLONG) == (offset > 0), \
            f"header {offset:+d} cycles from the write: summary 0x{summary:02x}"
    assert {-1, 0, 1} <= offsets, f"the sweep missed the header edge (offsets {sorted(offsets)})"

    # ENABLE sweep: the model refuses any beat after the clearing edge
    same_edge = 0
    for delay in range(12):
        pixels = stream.pixels(old)
        stream.view(old, pixels=pixels)
        while tb.input_beats < tb.sent_beats - old + 8:
            await RisingEdge(dut.clk_i)
        await tb.cycles(delay)
        await FallingEdge(dut.clk_i)
        await probe.write(CTRL, 0)
        probe.idle()
        await tb.cycles(40)
        write = next(cycle for cycle, address, _ in reversed(tb.write_log) if address == CTRL)
        late = [c for c, _ in accepted_after(tb, write)]
        assert not late, f"beats accepted {[c - write for c in late]} cycles after ENABLE was cleared"
        same_edge += any(c == write for c, _, _ in tb.accepted_log)
        await tb.write(CTRL, 1)
        await tb.wait_input_sent()
    await tb.drain()
    tb.log.info("%d of 12 ENABLE writes met an accepted pixel at their edge", same_edge)
    assert same_edge, "no ENABLE write met an accepted beat at its edge"
    assert probe.failures == [], probe.failures[:3]
    await tb.finish()


# LOAD_DONE AND HEADER AT ONE EDGE
@cocotb.test()
async def test_load_done_at_header(dut):
    """Parameter-only lists whose LOAD_DONE edge is swept across a header's acceptance.

    A commit pending before the header's edge applies at it (the header samples the new set),
    and one that becomes pending at that edge or later waits for the end of the view.
    """
    ppv = 16
    tb, calibration, stream = await ready(dut, seed=206, ppv=ppv, timeout=400)
    params = calibration.params()
    shifts = list(params["out_shift"])
    apb = ApbProbe(tb)
    stream.view(ppv)
    await tb.drain()

    async def prepare(flip):
        await tb.write_params(dict(params, out_shift=[shifts[0] ^ flip] + shifts[1:]))
        base = tb.place_list([])
        await tb.write(DESC_BASE_LO, base)
        await tb.write(DESC_BASE_HI, 0)
        await tb.write(DESC_COUNT, 0)

    # START to LOAD_DONE latency, watched on irq_o with the commit placed by hand
    tb.watch_commits = False
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE)
    await tb.write(IRQ_ENABLE, IRQ_LOAD_DONE)
    await prepare(1)
    await FallingEdge(dut.clk_i)
    await apb.write(LOAD_CTRL, LOAD_START)
    apb.idle()
    start = next(cycle for cycle, address, _ in reversed(tb.write_log) if address == LOAD_CTRL)
    latency = await commit_after_load_done(tb, start)
    tb.log.info("parameter-only list: LOAD_DONE %d edges after the START edge", latency)

    # a header queued at falling edge j is accepted at edge j + 2 when the input is idle
    outcomes = {}
    flip = 1
    for target in range(-3, 4):
        flip ^= 1
        await prepare(flip)
        await FallingEdge(dut.clk_i)
        base_cycle = tb.cycle
        number = stream.next_view
        stream.next_view += 1
        beats = tb.header_beats(number, stream.flux_ref)
        beats += [(tb.pixel_word(counts), 0) for counts in stream.pixels(ppv)]
        # START completes 3 edges after its setup edge, LOAD_DONE latency edges later
        send_edge = max(0, 3 + latency - target - 2)
        delay_start = max(0, target + 2 + send_edge - 3 - latency)
        commits = tb.commits_seen
        sender = cocotb.start_soon(send_after(tb, send_edge, beats))
        await falling_edges(dut, delay_start)
        await apb.write(LOAD_CTRL, LOAD_START)
        apb.idle()
        await sender
        start = next(cycle for cycle, address, _ in reversed(tb.write_log) if address == LOAD_CTRL)
        await tb.wait_commit(commits, limit=20_000)
        await tb.wait_input_sent()
        stream.view(ppv)
        await tb.drain()
        header = next(c for c, tuser in accepted_after(tb, base_cycle) if tuser)
        offset = (start + latency) - header
        new_set = bool(trailers(tb)[number][1] & SUMMARY_NEW_CALIBRATION)
        outcomes[offset] = new_set
        tb.log.info("LOAD_DONE %+d edges from the header: header took the %s set", offset,
                    "new" if new_set else "old")
        assert new_set == (offset < 0), \
            f"LOAD_DONE {offset:+d} edges from the header edge, header took the {'new' if new_set else 'old'} set"
        status = await tb.wait_list_end()
        assert (status >> 8) & 0xF == 0
    assert {-1, 0, 1} <= set(outcomes), f"the sweep missed the header edge ({sorted(outcomes)})"
    assert apb.failures == [], apb.failures[:3]
    await tb.finish()


# ENABLE CLEARED DURING PADS
@cocotb.test()
async def test_enable_clear_during_pads(dut):
    ppv = 256
    tb, calibration, stream = await ready(dut, seed=207, ppv=ppv, timeout=100_000)
    stream.view(ppv)
    while tb.output_beats < ppv + 1:
        await RisingEdge(dut.clk_i)

    # the waiting header pads view N behind a stalled output
    tb.sink.pause = True
    number = stream.next_view
    stream.view(ppv, pixels=stream.pixels(20))
    stream.view(ppv)
    await tb.cycles(300)
    headers = len(tb.header_cycles)
    await tb.write(CTRL, 0)
    await tb.cycles(100)
    tb.sink.pause = False
    for _ in range(5000):
        await RisingEdge(dut.clk_i)
        if number in trailers(tb):
            break
    else:
        raise TestbenchError("view N never closed with ENABLE clear")
    await tb.cycles(1000)
    assert len(tb.header_cycles) == headers, "the next header was accepted with ENABLE clear"
    received, summary = trailers(tb)[number]
    assert received == 20 and summary & 1, f"view N trailer: received {received}, summary 0x{summary:02x}"

    await tb.write(CTRL, 1)
    await tb.wait_input_sent()
    await set_timeout(tb, 1000)
    await tb.finish()


# TIMEOUT WRITTEN BELOW THE IDLE COUNT
@cocotb.test()
async def test_timeout_below_idle_count(dut):
    """The view closes at the end of the first cycle with TVALID low after the write."""
    long_timeout, short_timeout = 5000, 100
    tb, calibration, stream = await ready(dut, seed=208, ppv=64, timeout=long_timeout)
    probe = ApbProbe(tb)
    orphans = 0
    offsets = set()
    for delay in range(6):
        stream.view(64, pixels=stream.pixels(30))
        await tb.wait_input_sent()
        await tb.cycles(300)
        await FallingEdge(dut.clk_i)
        start = tb.cycle
        sender = cocotb.start_soon(send_after(tb, delay, [(tb.pixel_word([900] * tb.config.BINS), 0)]))
        await probe.write(VIEW_CLOSE_TIMEOUT, short_timeout)
        probe.idle()
        await sender
        await tb.wait_input_sent()
        write = next(cycle for cycle, address, _ in reversed(tb.write_log) if address == VIEW_CLOSE_TIMEOUT)
        beat = accepted_after(tb, start)[0][0]
        offset = beat - write
        offsets.add(offset)
        orphans += offset >= 2
        await set_timeout(tb, long_timeout)
        await tb.cycles(short_timeout + 50)
        count = await tb.read(ORPHAN_COUNT)
        tb.log.info("beat %+d cycles from the write: %d orphans so far", offset, count)
        assert count == orphans, f"beat {offset:+d} cycles from the write: ORPHAN_COUNT {count}, expected {orphans}"
        stream.view(64)
        await tb.wait_input_sent()
    assert {1, 2} <= offsets, f"the sweep missed the cycle after the write (offsets {sorted(offsets)})"
    assert probe.failures == [], probe.failures[:3]
    await set_timeout(tb, 1000)
    await tb.finish()


# STAT READS AT TRAILER HANDSHAKES
@cocotb.test()
async def test_stat_read_at_trailer(dut):
    ppv = 6
    tb, calibration, stream = await ready(dut, seed=209, ppv=ppv, timeout=2000)
    tb.set_backpressure(0.3, burst=3)
    for _ in range(40):
        stream.view(ppv)
    registers = [STAT_VIEW, STAT_SUMMARY] + [STAT_FLAG_COUNT + 4 * f for f in range(7)] \
        + [STAT_MIN + 4 * m for m in range(tb.config.MATERIALS)] \
        + [STAT_MAX + 4 * m for m in range(tb.config.MATERIALS)] + [STAT_VIEW]
    straddled = 0
    snapshots = 0
    while tb.source.count() or tb.output_beats < 40 * (ppv + 1) - 2:
        values = []
        for address in registers:
            before = tb.cycle
            values.append(await tb.read(address))
            straddled += any(before < cycle <= tb.cycle for cycle in tb.trailer_cycles[-4:])
        if values[0] == values[-1] and values[0] in trailers(tb):
            received, summary = trailers(tb)[values[0]]
            assert values[1] == summary | received << 16, \
                f"STAT_SUMMARY 0x{values[1]:08x} of view {values[0]}, trailer {received} 0x{summary:02x}"
            snapshots += 1
    tb.log.info("%d STAT reads met a trailer handshake, %d consistent snapshots", straddled, snapshots)
    assert straddled and snapshots
    tb.set_backpressure(0)
    await tb.finish()


# COUNTER READS AT CUT BEATS
@cocotb.test()
async def test_cut_read_after_beat(dut):
    """CUT_COUNT read with its first access cycle 0 to 3 cycles after a cut beat's handshake."""
    ppv = 8
    tb, calibration, stream = await ready(dut, seed=211, ppv=ppv, timeout=400)
    starts, beats = [], []

    async def watch_reads():
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        cycle = tb.cycle
        while True:
            await RisingEdge(dut.clk_i)
            cycle += 1
            if dut.s_axis_tvalid.value and dut.s_axis_tready.value:
                beats.append((cycle, int(dut.s_axis_tuser.value)))
            if dut.s_apb_psel.value and dut.s_apb_penable.value and not dut.s_apb_pready.value \
                    and not dut.s_apb_pwrite.value and int(dut.s_apb_paddr.value) == CUT_COUNT:
                starts.append(cycle)

    watcher = cocotb.start_soon(watch_reads())
    tb.set_input_gaps(0.6, burst=3)
    rng = tb.random
    for _ in range(6):
        stream.view(ppv, pixels=stream.pixels(ppv + 60))
        while tb.source.count():
            await tb.read(CUT_COUNT)
            await tb.cycles(rng.randint(0, 3))
        await tb.wait_input_sent()
    tb.set_input_gaps(0)
    watcher.cancel()

    # a pixel beat whose received count is above PPV is a cut beat
    cuts, received = set(), 0
    for cycle, tuser in beats:
        received = 0 if tuser else received + 1
        if received > ppv:
            cuts.add(cycle)
    offsets = {start - beat for start in starts for beat in cuts if 0 <= start - beat <= 3}
    tb.log.info("%d CUT_COUNT reads, offsets from a cut beat %s", len(starts), sorted(offsets))
    assert {0, 1, 2} <= offsets, f"reads met cut beats only at offsets {sorted(offsets)}"
    await tb.finish()


# RESET DURING AN APB ACCESS
@cocotb.test()
async def test_reset_during_apb_write(dut):
    tb = Testbench(dut, seed=210, max_cycles=20_000)
    tb.watch_commits = False
    await tb.start()
    await tb.write(ROW_PIXELS, 40)
    probe = ApbProbe(tb)

    async def reset_with_write(hold):
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.s_apb_psel.value = 1
        dut.s_apb_paddr.value = ROW_PIXELS
        dut.s_apb_pwrite.value = 1
        dut.s_apb_pwdata.value = 24
        dut.s_apb_pstrb.value = 0xF
        await FallingEdge(dut.clk_i)
        dut.s_apb_penable.value = 1
        await tb.cycles(3)
        await FallingEdge(dut.clk_i)
        if not hold:
            probe.idle()
        await tb.cycles(2)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        if not hold:
            return
        pready = []
        while not pready or pready[-1] != "1":
            await RisingEdge(dut.clk_i)
            pready.append(str(dut.s_apb_pready.value))
            if len(pready) > 8:
                break
        await FallingEdge(dut.clk_i)
        probe.idle()
        assert pready == ["0", "0", "0", "1"], f"PREADY after the release: {''.join(pready)}"

    # dropped by the master in reset: no effect
    await reset_with_write(hold=False)
    await tb.wait_out_of_reset()
    await tb.cycles(2)
    assert await tb.read(ROW_PIXELS) == 64

    # held through the release: completes with its wait state and takes effect
    await reset_with_write(hold=True)
    assert await tb.read(ROW_PIXELS) == 24
    await settle(tb)
    tb.check_deferred()
    assert not tb.model.errors


# PRDATA AND PSLVERR OUTSIDE THE COMPLETING CYCLE
@cocotb.test()
async def test_apb_outputs_outside_completion(dut):
    tb = Testbench(dut, seed=211, max_cycles=20_000)
    tb.watch_commits = False
    await tb.start()
    await tb.cycles(4)
    await FallingEdge(dut.clk_i)
    failures = []
    probe = ApbProbe(tb)

    def sample(phase, name):
        prdata = dut.s_apb_prdata.value
        pslverr = str(dut.s_apb_pslverr.value)
        if not prdata.is_resolvable or int(prdata) != 0 or pslverr != "0":
            failures.append(f"{name}, {phase}: PRDATA {prdata}, PSLVERR {pslverr}")

    async def access(address, write, name, back_to_back=False):
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_paddr.value = address
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_pwdata.value = 0x5A5A5A5A
        dut.s_apb_pstrb.value = 0xF
        await RisingEdge(dut.clk_i)
        sample("setup phase", name)
        await FallingEdge(dut.clk_i)
        dut.s_apb_penable.value = 1
        await RisingEdge(dut.clk_i)
        sample("wait state", name)
        await RisingEdge(dut.clk_i)
        if str(dut.s_apb_pready.value) != "1":
            failures.append(f"{name}: no PREADY in the second access cycle")
        await FallingEdge(dut.clk_i)
        if not back_to_back:
            probe.idle()
            for cycle in range(2):
                await RisingEdge(dut.clk_i)
                sample(f"idle cycle {cycle}", name)
            await FallingEdge(dut.clk_i)

    await access(ID, False, "read of ID")
    await access(UNMAPPED, False, "unmapped read")
    await access(UNMAPPED, True, "unmapped write")
    await access(ID, False, "read of ID before a back-to-back access", back_to_back=True)
    await access(UNMAPPED, False, "back-to-back unmapped read", back_to_back=True)
    await access(ID, True, "back-to-back read-only write")
    await settle(tb)
    for failure in failures:
        tb.log.error("%s", failure)
    assert not failures, f"{len(failures)} cycles with PRDATA or PSLVERR set, first: {failures[0]}"
    tb.check_deferred()
    assert not tb.model.errors


# WRITES WITH BYTES NOT STROBED
@cocotb.test()
async def test_strobed_start_and_w1c(dut):
    tb, calibration, stream = await ready(dut, seed=212, ppv=64, timeout=2000)
    stream.view(64)
    await tb.drain()
    probe = ApbProbe(tb)
    base = tb.place_list([shifted_air(tb, calibration, 80)])
    await tb.write(DESC_BASE_LO, base)
    await tb.write(DESC_COUNT, 1)

    # START with byte 0 not strobed requests nothing
    reads = len(tb.read_bursts)
    lists = len(tb.model.lists)
    await tb.write(LOAD_CTRL, LOAD_START | 0x100, strobe=0b1110)
    await tb.cycles(500)
    status = await tb.read(LOAD_STATUS)
    assert not status & LOAD_BUSY and len(tb.read_bursts) == reads and len(tb.model.lists) == lists

    # W1C with byte 0 not strobed clears nothing
    events = await tb.read(IRQ_STATUS)
    assert events & IRQ_LOAD_DONE
    await tb.write(IRQ_STATUS, 0xFF, strobe=0b1110)
    assert await tb.read(IRQ_STATUS) == events

    # PSTRB 0 to writable registers: no change and no error
    await FallingEdge(dut.clk_i)
    for address, data in ((PIXELS_PER_VIEW, 7), (IRQ_STATUS, 0xFF), (LOAD_CTRL, LOAD_START), (CTRL, 0)):
        await probe.write(address, data, strobe=0)
    probe.idle()
    await tb.cycles(200)
    assert len(tb.read_bursts) == reads
    await tb.check_registers([PIXELS_PER_VIEW, IRQ_STATUS, LOAD_STATUS, CTRL])
    assert probe.failures == [], probe.failures[:3]

    # START with its byte strobed runs the list
    commits = tb.commits_seen
    await tb.write(LOAD_CTRL, LOAD_START, strobe=0b0001)
    await tb.wait_commit(commits)
    status = await tb.wait_list_end()
    assert (status >> 8) & 0xF == 0
    stream.view(64)
    await tb.finish()
