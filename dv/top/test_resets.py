from typing import NamedTuple

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import calibration as cal
from axi_memory import AxiMemory
from pmd_model import Config
from pmd_tb import (ROW_MAX_OF_BINS, ACTIVE_DEGREE, BUILD0, BUILD1, CLOCK_PERIOD_PS,
                    COUNTER_REGISTERS, CTRL, DEGREE, DESC_BASE_HI, DESC_BASE_LO, DESC_COUNT,
                    FLUX_REF, ID, IRQ_COMMIT_DONE, IRQ_ENABLE, IRQ_STATUS, LOAD_CTRL, LOAD_STATUS,
                    OUT_SHIFT, PIXELS_PER_VIEW, RATE_SHIFT, ROW_PIXELS, SAT_LEVEL, STARVE_MIN,
                    STAT_FLAG_COUNT, STAT_MAX, STAT_MIN, STAT_SUMMARY, STAT_VIEW, STATUS,
                    VIEW_CLOSE_TIMEOUT, X_MAX, Stream, Testbench, TestbenchError)
from test_loader import other_calibration
from test_sweep import LANES4, LANES16

RESET_LOW = ("s_axis_tready", "m_axis_tvalid", "m_axi_arvalid", "m_axi_rready", "s_apb_pready",
             "irq_o")
HANDSHAKES = (("s_axis", "s_axis_tvalid", "s_axis_tready"),
              ("m_axis", "m_axis_tvalid", "m_axis_tready"),
              ("AR", "m_axi_arvalid", "m_axi_arready"),
              ("R", "m_axi_rvalid", "m_axi_rready"))
SAMPLED = RESET_LOW + ("rst_ni", "s_axis_tvalid", "s_axis_tuser", "m_axis_tready", "m_axi_arready",
                       "m_axi_rvalid", "s_apb_psel", "s_apb_penable", "s_apb_pslverr")


def build_config(dut):
    """The build under test, told apart by its BINS (every swept build has its own)."""
    bins = len(dut.s_axis_tdata) // 16
    return {3: LANES4, 5: LANES16}.get(bins, Config(BINS=bins, ROW_MAX=ROW_MAX_OF_BINS.get(bins, 64)))


class ResetTestbench(Testbench):
    """The shared testbench, aware of a reset pulse that begins and ends between two edges."""

    def __init__(self, dut, **options):
        super().__init__(dut, config=build_config(dut), **options)
        self.reset_fell = False
        cocotb.start_soon(self._watch_reset())

    async def _watch_reset(self):
        while True:
            await FallingEdge(self.dut.rst_ni)
            self.reset_fell = True

    def _sample(self, dut):
        # A pulse that ended before this edge still cleared the synchronizer, so this edge is
        # the first of the two release edges, as if rst_ni had been low at the one before.
        if self.reset_fell and dut.rst_ni.value:
            if not self.in_reset:
                self.events.append((self.cycle, "reset", None))
                self.calibrated = False
            self.in_reset = True
            self.reset_release_samples = 0
        self.reset_fell = False
        super()._sample(dut)


async def calibrated_bench(dut, seed, max_cycles, memory=None):
    """A reset-aware testbench after its first load, with ARREADY held high in every reset."""
    tb = ResetTestbench(dut, seed=seed, max_cycles=max_cycles, memory=memory)
    tb.check_first_rready = True
    await tb.start()
    cocotb.start_soon(hold_arready_in_reset(tb))
    calibration = cal.make(tb.config, seed, groups=2)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.calibrate(calibration)
    return tb, calibration, Stream(tb, calibration, seed)


# RESET VALUES
def reset_values(config):
    values = {
        ID: 0x504D4401,
        BUILD0: config.BINS | config.MATERIALS << 8 | config.MAX_DEGREE << 16 | config.LANES << 24,
        BUILD1: config.PIXELS_MAX | config.GROUPS << 16,
        CTRL: 0, STATUS: 0, IRQ_STATUS: 0, IRQ_ENABLE: 0,
        PIXELS_PER_VIEW: config.PIXELS_MAX, ROW_PIXELS: 64, VIEW_CLOSE_TIMEOUT: 0x010000,
        DEGREE: 1, FLUX_REF: 1, STARVE_MIN: 1, SAT_LEVEL: 0xFFFF, RATE_SHIFT: 12, X_MAX: 0xFFFF,
        ACTIVE_DEGREE: 0, DESC_BASE_LO: 0, DESC_COUNT: 0, LOAD_CTRL: 0, LOAD_STATUS: 0,
        STAT_VIEW: 0, STAT_SUMMARY: 0,
    }
    for address in COUNTER_REGISTERS:
        values[address] = 0
    for flag in range(7):
        values[STAT_FLAG_COUNT + 4 * flag] = 0
    for m in range(config.MATERIALS):
        values[OUT_SHIFT + 4 * m] = 8
        values[STAT_MIN + 4 * m] = 0
        values[STAT_MAX + 4 * m] = 0
    return values


async def check_reset_values(tb, failures, name, changed=None):
    """Read every register. The monitor holds each read against the model, and here it is held
    against the reset value of the register table, or the value of a write made since."""
    expected = reset_values(tb.config)
    expected.update(changed or {})
    for address, value in expected.items():
        data = await tb.read(address)
        if data != value:
            failures.append(f"{name}: register 0x{address:03x} reads 0x{data:08x}, "
                            f"expected 0x{value:08x}")
    # DESC_BASE_HI holds only address bits at and above ADDR_W (32), which read back unspecified,
    # so the model alone checks it.
    await tb.read(DESC_BASE_HI)


# RESET PULSE
class Access(NamedTuple):
    setup: int  # its setup phase starts at the falling edge after this rising edge
    write: bool
    address: int
    data: int = 0  # written, or expected in the completing cycle of a read


def sample(dut):
    values = {name: str(getattr(dut, name).value) for name in SAMPLED}
    prdata = dut.s_apb_prdata.value
    values["prdata"] = int(prdata) if prdata.is_resolvable else None
    return values


def drive_apb(dut, select, enable, access=None):
    dut.s_apb_psel.value = select
    dut.s_apb_penable.value = enable
    if access is not None:
        dut.s_apb_paddr.value = access.address
        dut.s_apb_pwrite.value = int(access.write)
        dut.s_apb_pwdata.value = access.data if access.write else 0
        dut.s_apb_pstrb.value = 0xF if access.write else 0
        dut.s_apb_pprot.value = 0
    elif not select:
        dut.s_apb_pwrite.value = 0


async def pulse(tb, name, failures, low_edges, assert_phase, release_phase, access=None,
                hooks=None, lead=3, tail=8):
    """One rst_ni pulse, with edges numbered from 0, the last edge before rst_ni falls.

    rst_ni falls assert_phase of a period after edge 0 and rises release_phase of a period
    after edge low_edges, so it is low at edges 1 to low_edges. The internal reset is then
    released at edge low_edges + 2, and edge low_edges + 3 samples the first cycle after the
    release. An access, if given, is driven by hand at falling edges. hooks maps
    (edge, "rise" or "fall") to a function called there. Returns the samples of every edge.
    """
    dut = tb.dut
    hooks = hooks or {}
    period = CLOCK_PERIOD_PS
    if low_edges == 0 and release_phase <= assert_phase:
        raise TestbenchError(f"{name}: a pulse within one cycle must rise after it falls")
    first_out = low_edges + 3
    records = {}
    done = None

    async def set_reset(level, phase):
        await Timer(round(phase * period), unit="ps")
        dut.rst_ni.value = level
        if level:
            return
        await Timer(1, unit="ps")
        high = [signal for signal in RESET_LOW if str(getattr(dut, signal).value) != "0"]
        if high:
            failures.append(f"{name}: {', '.join(high)} not low 1 ps after rst_ni falls")

    for edge in range(-lead, first_out + tail):
        await RisingEdge(dut.clk_i)
        records[edge] = sample(dut)
        if edge == 0:
            cocotb.start_soon(set_reset(0, assert_phase))
        if edge == low_edges:
            cocotb.start_soon(set_reset(1, release_phase))
        if access is not None and done is None and edge >= access.setup + 2:
            record = records[edge]
            if record["s_apb_psel"] == "1" and record["s_apb_penable"] == "1" \
                    and record["s_apb_pready"] == "1":
                done = edge
        if (edge, "rise") in hooks:
            hooks[edge, "rise"](records)

        await FallingEdge(dut.clk_i)
        if access is not None:
            if edge == access.setup:
                drive_apb(dut, 1, 0, access)
            elif edge == access.setup + 1:
                drive_apb(dut, 1, 1)
            elif edge == done:
                drive_apb(dut, 0, 0)
        if (edge, "fall") in hooks:
            hooks[edge, "fall"](records)

    # rst_ni itself, then the outputs in reset and through the synchronizer
    for edge in range(1, first_out + tail):
        level = "0" if edge <= low_edges else "1"
        if records[edge]["rst_ni"] != level:
            raise TestbenchError(f"{name}: rst_ni {records[edge]['rst_ni']} at edge {edge}, "
                                 f"the pulse is misplaced")
    for edge in range(1, first_out):
        record = records[edge]
        high = [signal for signal in RESET_LOW if record[signal] != "0"]
        if high:
            failures.append(f"{name}: {', '.join(high)} not low at edge {edge} "
                            f"(internal reset released at edge {low_edges + 2})")
        for port, valid, ready in HANDSHAKES:
            if record[valid] == "1" and record[ready] == "1":
                failures.append(f"{name}: {port} transfer at edge {edge}, in reset")
    if records[first_out]["m_axi_rready"] != "1":
        failures.append(f"{name}: RREADY {records[first_out]['m_axi_rready']} in the first cycle "
                        f"after the release")

    if access is not None:
        check_access(name, failures, access, records, low_edges, done)
    return records


def check_access(name, failures, access, records, low_edges, done):
    """An access over the reset waits for it. PREADY is low at its wait-state edge, which is its
    first access edge but never before the first edge out of reset, and high at the next."""
    first_access = access.setup + 2
    if first_access + 1 <= 0:
        raise TestbenchError(f"{name}: the access completes before the reset")
    wait_edge = max(first_access, low_edges + 3)
    expected = "0" * (wait_edge - first_access + 1) + "1"
    last = done if done is not None else max(records)
    seen = "".join(records[edge]["s_apb_pready"] for edge in range(first_access, last + 1))
    kind = "write" if access.write else "read"
    label = f"{name}: {kind} 0x{access.address:03x} set up after edge {access.setup}"
    if seen != expected:
        failures.append(f"{label}: PREADY {seen} over its access phase, expected {expected}")
        return
    record = records[done]
    if record["s_apb_pslverr"] != "0":
        failures.append(f"{label}: PSLVERR {record['s_apb_pslverr']} in the completing cycle")
    if not access.write and record["prdata"] != access.data:
        shown = "unknown" if record["prdata"] is None else f"0x{record['prdata']:08x}"
        failures.append(f"{label}: PRDATA {shown}, expected 0x{access.data:08x}")


async def hold_arready_in_reset(tb):
    """ARREADY high while rst_ni is low, which AXI allows, so that an ARVALID would transfer."""
    dut = tb.dut
    while True:
        await FallingEdge(dut.clk_i)
        if not dut.rst_ni.value:
            dut.m_axi_arready.value = 1


async def quiet_after_reset(tb, name, failures, limit=200_000):
    """After a reset, no m_axis beat before a header is accepted, no AR request before a START
    write and no TREADY before a START write (a set must be committed first)."""
    dut = tb.dut
    headers = len(tb.header_cycles)
    writes = len(tb.write_log)
    output_open, read_open, input_open = False, False, False
    for _ in range(limit):
        await RisingEdge(dut.clk_i)
        started = any(address == LOAD_CTRL for _, address, _ in tb.write_log[writes:])
        output_open = output_open or len(tb.header_cycles) > headers
        read_open = read_open or started
        input_open = input_open or started
        if not output_open and dut.m_axis_tvalid.value:
            failures.append(f"{name}: m_axis TVALID at cycle {tb.cycle}, before any header "
                            f"after the reset")
            output_open = True
        if not read_open and dut.m_axi_arvalid.value:
            failures.append(f"{name}: ARVALID at cycle {tb.cycle}, before any START after the reset")
            read_open = True
        if not input_open and dut.s_axis_tready.value:
            failures.append(f"{name}: TREADY at cycle {tb.cycle}, before any START after the reset")
            input_open = True
        if output_open and read_open and input_open:
            return


def report(tb, failures):
    for failure in failures:
        tb.log.error("%s", failure)
    assert not failures, f"{len(failures)} reset failures, first: " + "; ".join(failures[:4])


async def reload(tb, calibration, stream, ppv=256, timeout=2000):
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await tb.configure(pixels_per_view=ppv, row_pixels=64, timeout=timeout)
    await tb.calibrate(calibration)
    stream.calibration = calibration


async def wait_for(tb, condition, what, limit=50_000):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(tb.dut.clk_i)
    raise TestbenchError(f"{what} not reached within {limit} cycles")


def fresh_calibration(tb, seed):
    """A set unlike the earlier ones, so that a table copy left from before a reset shows."""
    return cal.make(tb.config, seed, groups=2, bad_fraction=0.03)


# ALL PORTS AT ONCE
@cocotb.test()
async def test_all_ports_mid_traffic(dut):
    """Reset with the input stalled mid-view, an output beat stalled, bursts in service with read
    data arriving and an APB write in its wait state; then a full reload."""
    seed = 91
    tb, first, stream = await calibrated_bench(
        dut, seed, 400_000, memory=lambda dut, size: AxiMemory(dut, size, seed=seed))
    failures = []

    # traffic, and a second list with bursts in service
    tb.set_backpressure(0.3, burst=6)
    for _ in range(6):
        stream.view(256)
    await wait_for(tb, lambda: tb.output_beats >= 120, "output traffic")
    tb.ram.set_read_latency(0.1, burst=3, latency=(10, 40))
    second = other_calibration(tb, first, seed + 1)
    await tb.start_list(cal.table_list(second), second.params())
    await wait_for(tb, lambda: tb.ram.beats >= 200, "read data of the second list")

    # stall the output until the input backs up too
    tb.set_backpressure(0)
    tb.sink.pause = True
    await tb.cycles(200)
    await wait_for(tb, lambda: tb.ram.outstanding >= 2 and tb.ram.bursts[0].beat > 0,
                   "a burst part delivered with another behind it", limit=5_000)

    state = {}

    def at_assertion(records):
        state["outstanding"] = tb.ram.outstanding
        state["beat"] = tb.ram.bursts[0].beat if tb.ram.bursts else 0
        state["beats"] = tb.ram.beats

    def in_reset(records):
        tb.sink.pause = False
        tb.source.clear()

    name = "all ports"
    write = Access(setup=-2, write=True, address=ROW_PIXELS, data=40)
    records = await pulse(tb, name, failures, low_edges=5, assert_phase=0.37, release_phase=0.5,
                          access=write, hooks={(0, "rise"): at_assertion, (0, "fall"): in_reset})
    watcher = cocotb.start_soon(quiet_after_reset(tb, name, failures))

    # what was under way at the assertion
    edge0 = records[0]
    stimulus = {
        "input stalled": edge0["s_axis_tvalid"] == "1" and edge0["s_axis_tready"] == "0",
        "output beat stalled": edge0["m_axis_tvalid"] == "1" and edge0["m_axis_tready"] == "0",
        "two bursts in service, one part delivered": state["outstanding"] >= 2 and state["beat"] > 0,
        "APB write in its wait state": edge0["s_apb_penable"] == "1" and edge0["s_apb_pready"] == "0",
    }
    missing = [what for what, held in stimulus.items() if not held]
    if missing:
        raise TestbenchError(f"stimulus not in place at the assertion: {', '.join(missing)}")
    tb.log.info("reset with %d bursts in service (%d read beats served by then), input and output stalled",
                state["outstanding"], state["beats"])
    if tb.ram.outstanding:
        failures.append(f"{tb.ram.outstanding} bursts still in service after the reset")

    # the write held through the release takes effect, everything else is at reset
    await check_reset_values(tb, failures, name, {ROW_PIXELS: 40})
    third = fresh_calibration(tb, seed + 2)
    tb.ram.set_read_latency(0.2, burst=4, latency=(5, 30))
    await reload(tb, third, stream)
    tb.set_backpressure(0.3, burst=6)
    tb.set_input_gaps(0.1, burst=4)
    for _ in range(3):
        stream.view(256)
    await tb.finish()
    watcher.cancel()
    report(tb, failures)


# FIRST CYCLE AFTER THE RELEASE
@cocotb.test()
async def test_apb_after_release(dut):
    """APB reads and writes set up in reset, around the rise of rst_ni and in the first cycle
    after the release, and one held from its wait state through a reset."""
    tb = ResetTestbench(dut, seed=92, max_cycles=60_000)
    tb.watch_commits = False
    tb.check_first_rready = True
    await tb.start()
    failures = []
    pixels_max = tb.config.PIXELS_MAX

    # low edges, assert and release phases, access (its setup edge counts from edge 0)
    cases = [
        ("read in its wait state", 4, 0.25, 0.5, Access(-2, False, PIXELS_PER_VIEW, pixels_max)),
        ("write in its wait state", 4, 0.8, 0.5, Access(-2, True, ROW_PIXELS, 40)),
        ("read set up in reset", 4, 0.5, 0.5, Access(1, False, PIXELS_PER_VIEW, pixels_max)),
        ("write set up in reset", 4, 0.5, 0.5, Access(1, True, VIEW_CLOSE_TIMEOUT, 777)),
        ("read set up after rst_ni rises", 4, 0.5, 0.3, Access(4, False, VIEW_CLOSE_TIMEOUT, 0x10000)),
        ("write set up after rst_ni rises", 4, 0.5, 0.3, Access(4, True, ROW_PIXELS, 48)),
        ("read in its access phase at the release", 4, 0.5, 0.5,
         Access(5, False, PIXELS_PER_VIEW, pixels_max)),
        ("write in its access phase at the release", 4, 0.5, 0.5, Access(5, True, ROW_PIXELS, 56)),
        ("read set up after the release", 4, 0.5, 0.5, Access(6, False, PIXELS_PER_VIEW, pixels_max)),
        ("write set up after the release", 4, 0.5, 0.5, Access(6, True, ROW_PIXELS, 72)),
        ("read after a one-cycle pulse", 1, 0.6, 0.6, Access(3, False, ROW_PIXELS, 64)),
        ("write after a one-cycle pulse", 1, 0.15, 0.15, Access(3, True, VIEW_CLOSE_TIMEOUT, 999)),
        ("read after a pulse between edges", 0, 0.2, 0.7, Access(2, False, PIXELS_PER_VIEW, pixels_max)),
        ("write after a pulse between edges", 0, 0.55, 0.9, Access(1, True, ROW_PIXELS, 80)),
    ]
    for index, (name, low_edges, assert_phase, release_phase, access) in enumerate(cases):
        # values unlike the reset values, so that a read shows the reset took effect
        await tb.configure(pixels_per_view=300, row_pixels=100, timeout=5000, enable=True)
        await tb.write(IRQ_ENABLE, 0x3)
        await tb.cycles(2)
        await pulse(tb, name, failures, low_edges, assert_phase, release_phase, access=access)
        changed = {}
        if access.write:
            changed[access.address] = access.data
            data = await tb.read(access.address)
            if data != access.data:
                failures.append(f"{name}: 0x{access.address:03x} reads 0x{data:x} after the write "
                                f"completed, expected 0x{access.data:x}")
        if index % 3 == 0 or low_edges <= 1:
            await check_reset_values(tb, failures, name, changed)

    await tb.cycles(40)
    tb.flush_events()
    tb.check_deferred()
    report(tb, failures)


@cocotb.test()
async def test_stream_after_release(dut):
    """A header presented in the first cycle after the release, with m_axis TREADY held high
    through the reset, after a reset in mid-traffic: held off until a set is committed."""
    seed = 93
    tb, first, stream = await calibrated_bench(dut, seed, 300_000)
    failures = []
    tb.set_backpressure(0.4, burst=8)
    tb.set_input_gaps(0.1, burst=3)
    for _ in range(4):
        stream.view(256)
    await wait_for(tb, lambda: tb.output_beats >= 200, "output traffic")

    low_edges = 3
    number = stream.next_view
    header = tb.header_beats(number, stream.flux_ref)
    stream.next_view += 1

    def upstream_reset(records):
        tb.source.assert_reset(True)
        tb.source.clear()
        tb.set_backpressure(0)

    def present_header(records):
        # The source drives at the next edge, the release edge, so the beat is first seen
        # in the first cycle after the release.
        tb.source.assert_reset(False)
        for tdata, tuser in header:
            tb.send_beat(tdata, tuser)

    name = "stream"
    read = Access(low_edges + 2, False, PIXELS_PER_VIEW, tb.config.PIXELS_MAX)
    records = await pulse(tb, name, failures, low_edges, assert_phase=0.62, release_phase=0.3,
                          access=read, hooks={(0, "fall"): upstream_reset,
                                              (low_edges + 1, "fall"): present_header})
    first_out = records[low_edges + 3]
    if (first_out["s_axis_tvalid"], first_out["s_axis_tuser"]) != ("1", "1"):
        raise TestbenchError("the header is not presented in the first cycle after the release")
    if first_out["m_axis_tready"] != "1":
        raise TestbenchError("m_axis TREADY is not high in the first cycle after the release")
    for signal in ("s_axis_tready", "m_axis_tvalid", "m_axi_arvalid", "irq_o"):
        if first_out[signal] != "0":
            failures.append(f"{name}: {signal} {first_out[signal]} in the first cycle after the release")
    watcher = cocotb.start_soon(quiet_after_reset(tb, name, failures))

    await check_reset_values(tb, failures, name)
    headers = len(tb.header_cycles)
    second = fresh_calibration(tb, seed + 1)
    await reload(tb, second, stream)
    await wait_for(tb, lambda: len(tb.header_cycles) > headers, "acceptance of the held header",
                   limit=2_000)
    for counts in stream.pixels(256):
        tb.send_beat(tb.pixel_word(counts), 0)
    tb.set_backpressure(0.3, burst=6)
    for _ in range(2):
        stream.view(256)
    await tb.finish()
    watcher.cancel()
    report(tb, failures)


# PULSES
# low edges, assert phase, release phase, list running, source reset with the block
PULSES = [
    (1, 0.13, 0.13, False, True),  # one period
    (0, 0.2, 0.6, False, False),  # between two edges
    (3, 0.93, 0.37, True, False),
    (1, 0.71, 0.71, True, True),
    (7, 0.5, 0.05, False, True),  # released just after an edge
    (2, 0.37, 0.98, True, False),  # released just before an edge
    (0, 0.65, 0.95, True, True),
]


@cocotb.test()
async def test_reset_pulses(dut):
    """Pulses of one cycle, of several and within one cycle, at several phases of the clock,
    each in mid-traffic and followed by a read in the first cycle after the release."""
    seed = 94
    tb, calibration, stream = await calibrated_bench(dut, seed, 900_000)
    failures = []
    ppv = min(256, tb.config.PIXELS_MAX)

    watcher = None
    for index, (low_edges, assert_phase, release_phase, list_running, source_reset) in enumerate(PULSES):
        name = f"pulse {index} ({low_edges} low edges, phases {assert_phase}/{release_phase})"
        tb.set_backpressure(0.3, burst=6)
        tb.set_input_gaps(0.1, burst=3)
        outputs = tb.output_beats
        for _ in range(3):
            stream.view(ppv)
        await wait_for(tb, lambda: tb.output_beats > outputs + ppv // 2, "traffic before the pulse")
        if watcher is not None:
            if not watcher.done():
                failures.append(f"{name}: the port checks after the previous pulse never ended")
            watcher.cancel()
        if list_running:
            tb.set_read_latency(0.3, burst=4)
            other = other_calibration(tb, stream.calibration, seed + 10 * index)
            await tb.start_list(cal.table_list(other), other.params())
            await wait_for(tb, lambda: tb.outstanding_reads >= 2, "bursts in service")
        await tb.cycles(tb.random.randint(20, 200))
        await wait_for(tb, lambda: tb.apb.idle, "an idle APB master")

        def in_reset(records, source_reset=source_reset):
            if source_reset:
                tb.source.assert_reset(True)
            tb.source.clear()

        def released(records, source_reset=source_reset):
            if source_reset:
                tb.source.assert_reset(False)

        read = Access(low_edges + 2, False, PIXELS_PER_VIEW, tb.config.PIXELS_MAX)
        await pulse(tb, name, failures, low_edges, assert_phase, release_phase, access=read,
                    hooks={(0, "fall"): in_reset, (low_edges + 2, "fall"): released})
        watcher = cocotb.start_soon(quiet_after_reset(tb, name, failures))
        if index % 2 == 0:
            await check_reset_values(tb, failures, name)
        fresh = fresh_calibration(tb, seed + 10 * index + 1)
        tb.set_read_latency(0.3, burst=6)
        await reload(tb, fresh, stream, ppv=ppv)

    for _ in range(2):
        stream.view(ppv)
    await tb.finish()
    watcher.cancel()
    report(tb, failures)


# VIEW SIZES
# BINS -> pixels per view, row length, degree; each view size is no power of two and no
# multiple of its row length
ODD_VIEWS = {
    2: (777, 50, 3),
    3: (200, 48, 2),
    4: (1000, 64, 3),
    5: (600, 64, 4),
    6: (333, 64, 3),
}


def edge_pixels(ppv, row):
    """Bad pixels at the ends of the view, of its first row and of its last, partial row."""
    last_row = ppv // row * row
    return {0, row - 1, row, last_row - 1, last_row, ppv - 2, ppv - 1}


@cocotb.test()
async def test_odd_view_size(dut):
    """Views of a size that is no power of two and no multiple of the row length."""
    seed = 95
    config = build_config(dut)
    ppv, row, degree = ODD_VIEWS[config.BINS]
    tb = Testbench(dut, seed=seed, config=config, max_cycles=600_000)
    await tb.start()
    await tb.check_registers([ID, BUILD0, BUILD1])
    calibration = cal.make(config, seed, degree=degree, groups=2, bad=edge_pixels(ppv, row))
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=3000)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, seed)
    stream.view(ppv)
    tb.set_input_gaps(0.1, burst=4)
    tb.set_backpressure(0.2, burst=6)
    stream.view(ppv, pixels=stream.pixels(ppv - 1))  # truncated by one pixel
    stream.view(ppv, pixels=stream.pixels(ppv + 3))  # overlong
    stream.view(ppv)
    await tb.finish()


@cocotb.test()
async def test_full_view(dut):
    """One view of PIXELS_MAX pixels, with rows of 120 pixels and bad pixels at its ends."""
    seed = 96
    config = build_config(dut)
    ppv, row = config.PIXELS_MAX, 120
    tb = Testbench(dut, seed=seed, config=config, max_cycles=400_000)
    await tb.start()
    await tb.check_registers([ID, BUILD0, BUILD1])
    tb.set_read_latency(0)
    # Degree 2 costs no more cycles than degree 1 here, since the front end sets the rate.
    calibration = cal.make(config, seed, degree=2, groups=2, bad=edge_pixels(ppv, row))
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=500)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, seed)
    stream.view(ppv)
    await tb.finish()
    pixels = sum(1 for _, tlast in tb.output_log if not tlast)
    assert pixels == ppv, f"{pixels} pixel beats checked, expected {ppv}"


# RESETS UNDER MODE TRAFFIC
def drop_traffic(tb):
    """A pulse hook that lets the output run again and drops the beats still to be sent."""
    def hook(records):
        tb.sink.pause = False
        tb.source.clear()
    return hook


async def reset_queues_full(tb, name, failures, beats, access):
    """Once beats output beats have left, the output stops until the input has been held for
    2,000 cycles, and a reset of three low edges meets access. Returns the watcher of the ports
    after the reset."""
    dut = tb.dut
    await wait_for(tb, lambda: tb.output_beats >= beats, "output traffic", limit=100_000)
    tb.set_backpressure(0)
    tb.sink.pause = True
    await tb.cycles(2000)
    if not (dut.s_axis_tvalid.value and not dut.s_axis_tready.value):
        raise TestbenchError("stimulus not in place: the input is not stalled")
    await pulse(tb, name, failures, low_edges=3, assert_phase=0.4, release_phase=0.6,
                access=access, hooks={(0, "fall"): drop_traffic(tb)})
    return cocotb.start_soon(quiet_after_reset(tb, name, failures))


async def reset_padding(tb, name, failures, headers, access):
    """With the header after a truncated view held by its pads, and headers accepted before
    the truncated one, a reset of one low edge meets access. Returns the watcher."""
    dut = tb.dut
    padding = bool(dut.s_axis_tvalid.value) and bool(dut.s_axis_tuser.value) \
        and not bool(dut.s_axis_tready.value)
    if not padding or len(tb.header_cycles) != headers + 1:
        raise TestbenchError("stimulus not in place: the next header is not held by the pads")
    await pulse(tb, name, failures, low_edges=1, assert_phase=0.7, release_phase=0.2,
                access=access, hooks={(0, "fall"): drop_traffic(tb)})
    return cocotb.start_soon(quiet_after_reset(tb, name, failures))
