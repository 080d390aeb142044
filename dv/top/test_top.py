import math
from typing import NamedTuple

import cocotb
import numpy as np
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

import calibration as cal
from pmd_tb import (BUILD0, BUILD1, CTRL, DEGREE, DESC_COUNT, EVENT_LAG, FLUX_REF, ID,
                    IRQ_COMMIT_DONE, IRQ_ENABLE, IRQ_LOAD_ERROR, IRQ_STATUS, LOAD_CTRL, LOAD_START,
                    LOAD_STATUS, OUT_SHIFT, PIXELS_PER_VIEW, RATE_SHIFT, ROW_PIXELS, STATUS,
                    STAT_MAX, STAT_MIN, VIEW_CLOSE_TIMEOUT, X_MAX, Stream, Testbench,
                    TestbenchError)

async def ready(dut, seed, max_cycles=400_000, degree=1, groups=1, bad=None, ppv=256, row=64,
                timeout=2000):
    """Reset, configure 256-pixel views and commit a first calibration set."""
    tb = Testbench(dut, seed=seed, max_cycles=max_cycles)
    await tb.start()
    calibration = cal.make(tb.config, seed, degree=degree, groups=groups, bad=bad)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=timeout)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, seed)
    return tb, calibration, stream


async def full_views(dut, seed, views, gaps=None, stalls=None, **options):
    """Views of 256 pixels after ready(), with input gaps and output stalls as (probability, burst)."""
    tb, calibration, stream = await ready(dut, seed=seed, **options)
    if gaps:
        tb.set_input_gaps(*gaps)
    if stalls:
        tb.set_backpressure(*stalls)
    for _ in range(views):
        stream.view(256)
    await tb.finish()


# REGISTERS
@cocotb.test()
async def test_registers(dut):
    """Reset values, build registers, PSTRB merges and refused writes."""
    tb = Testbench(dut, seed=11, max_cycles=20_000)
    tb.check_first_rready = True
    await tb.start()
    registers = [ID, BUILD0, BUILD1, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, PIXELS_PER_VIEW,
                 ROW_PIXELS, VIEW_CLOSE_TIMEOUT, DEGREE, FLUX_REF, RATE_SHIFT, X_MAX, LOAD_CTRL,
                 LOAD_STATUS, 0x080, 0x100, 0x104, 0x108, 0x200, 0x204, 0x208, 0x20C, 0x210,
                 0x214, 0x300, 0x304, STAT_MIN, STAT_MAX]
    await tb.check_registers(registers)
    assert await tb.read(ID) == 0x504D4401

    # refused: unmapped, read-only, out of range
    await tb.write(0x0FC, 1, error=True)
    await tb.read(0x0FC, error=True)
    await tb.write(ID, 0, error=True)
    await tb.write(PIXELS_PER_VIEW, 0, error=True)
    await tb.write(PIXELS_PER_VIEW, 4097, error=True)
    await tb.write(DEGREE, 4, error=True)
    await tb.write(DEGREE, 0, error=True)
    await tb.write(RATE_SHIFT, 17, error=True)
    await tb.write(FLUX_REF, 0, error=True)
    await tb.write(VIEW_CLOSE_TIMEOUT, 0, error=True)
    await tb.write(OUT_SHIFT + 4 * tb.build.MATERIALS, 1, error=True)

    # byte strobes merge into the old value
    await tb.write(VIEW_CLOSE_TIMEOUT, 0x123456)
    await tb.write(VIEW_CLOSE_TIMEOUT, 0x00AA00, strobe=0b0010)
    value = await tb.read(VIEW_CLOSE_TIMEOUT)
    assert value == 0x12AA56, hex(value)
    await tb.write(PIXELS_PER_VIEW, 0x0100)
    await tb.write(PIXELS_PER_VIEW, 0x0000, strobe=0b0010, error=True)
    await tb.check_registers(registers)
    await tb.cycles(40)
    tb.flush_events()
    tb.check_deferred()


# APB ACCESS TIMING
UNMAPPED = 0x0FC
ID_VALUE = 0x504D4401
RACE_READS = 40


class ApbSample(NamedTuple):
    pready: str
    pslverr: str
    prdata: int  # None unless PREADY is high and PRDATA is 0 or 1 throughout
    irq: str


class ApbProbe:
    """Drives the APB port by hand, a phase at each falling edge, and samples every access cycle.

    Each access starts at a falling edge with its setup phase and returns at the falling edge
    after it completes, where the next access may follow at once or idle() ends the train.
    """

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.failures = []

    def idle(self):
        dut = self.dut
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0

    async def idle_cycles(self, count):
        self.idle()
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)
        await FallingEdge(self.dut.clk_i)

    def sample(self):
        dut = self.dut
        pready = str(dut.s_apb_pready.value)
        prdata = None
        if pready == "1" and dut.s_apb_prdata.value.is_resolvable:
            prdata = int(dut.s_apb_prdata.value)
        return ApbSample(pready, str(dut.s_apb_pslverr.value), prdata, str(dut.irq_o.value))

    async def access(self, address, write=False, data=0, strobe=0xF):
        dut = self.dut
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_paddr.value = address
        dut.s_apb_pwrite.value = int(write)
        dut.s_apb_pwdata.value = data
        dut.s_apb_pstrb.value = strobe
        dut.s_apb_pprot.value = 0
        await FallingEdge(dut.clk_i)
        dut.s_apb_penable.value = 1
        samples = await self.access_phase()
        await FallingEdge(dut.clk_i)
        dut.s_apb_penable.value = 0
        return samples

    async def access_phase(self):
        """Samples of the access phase up to PREADY, nine at most."""
        samples = []
        while not samples or samples[-1].pready != "1":
            await RisingEdge(self.dut.clk_i)
            samples.append(self.sample())
            if len(samples) > 8:
                break
        return samples

    def check(self, name, samples, data=None, error=False):
        """One wait state, then PSLVERR and PRDATA as given in the completing cycle."""
        pattern = "".join(sample.pready for sample in samples)
        if pattern != "01":
            self.failures.append(f"{name}: PREADY over the access phase {pattern}, expected 01")
        last = samples[-1]
        if last.pready != "1":
            return
        if last.pslverr != str(int(error)):
            self.failures.append(f"{name}: PSLVERR {last.pslverr} in the completing cycle, "
                                 f"expected {int(error)}")
        if data is not None and last.prdata != data:
            shown = "not 0 or 1" if last.prdata is None else f"0x{last.prdata:08x}"
            self.failures.append(f"{name}: PRDATA {shown} in the completing cycle, expected 0x{data:08x}")

    async def read(self, address, data=None, error=False, name=None):
        samples = await self.access(address)
        self.check(name or f"read 0x{address:03x}", samples, data, error)
        return samples

    async def write(self, address, data, strobe=0xF, error=False, name=None):
        samples = await self.access(address, True, data, strobe)
        self.check(name or f"write 0x{address:03x} = 0x{data:x}", samples, error=error)
        return samples

    async def write_irq(self, label, address, data, during, after, name=None):
        """A write alone, where irq_o must read during over the access phase and after in the next cycle."""
        samples = await self.write(address, data, name=name)
        self.idle()
        await RisingEdge(self.dut.clk_i)
        next_irq = self.sample().irq
        seen = "".join(sample.irq for sample in samples)
        if seen != during * len(samples) or next_irq != after:
            self.failures.append(f"{label}: irq_o {seen} over the access phase and {next_irq} "
                                 f"in the next cycle, expected {during * 2} and {after}")
        await FallingEdge(self.dut.clk_i)


async def reset_release(tb, access_phase=False):
    """Pulse rst_ni, released at a falling edge; returns at that edge.

    With access_phase set, a read of PIXELS_PER_VIEW is in its access phase through the reset.
    """
    dut = tb.dut
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    if access_phase:
        dut.s_apb_psel.value = 1
        dut.s_apb_paddr.value = PIXELS_PER_VIEW
        dut.s_apb_pwrite.value = 0
        await FallingEdge(dut.clk_i)
        dut.s_apb_penable.value = 1
    await tb.cycles(4)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


@cocotb.test()
async def test_apb_access_timing(dut):
    """One wait state on every access, driven by hand: PREADY, PRDATA, PSLVERR and write effect."""
    tb = Testbench(dut, seed=18, max_cycles=20_000)
    tb.watch_commits = False
    await tb.start()
    await tb.cycles(2)
    await FallingEdge(dut.clk_i)
    probe = ApbProbe(tb)
    pixels_max = tb.build.PIXELS_MAX

    # single accesses, mapped and unmapped
    await probe.read(ID, ID_VALUE)
    await probe.idle_cycles(1)
    await probe.read(PIXELS_PER_VIEW, pixels_max)
    await probe.idle_cycles(2)
    await probe.read(UNMAPPED, error=True)
    await probe.idle_cycles(1)
    await probe.write(ROW_PIXELS, 48)
    await probe.idle_cycles(1)
    await probe.write(UNMAPPED, 1, error=True)
    await probe.idle_cycles(1)
    await probe.write(ID, 0, error=True)
    await probe.idle_cycles(1)
    await probe.write(ROW_PIXELS, 0, error=True)
    await probe.idle_cycles(1)
    await probe.read(ROW_PIXELS, 48, name="read of ROW_PIXELS after a refused write")

    # back to back, PSEL held high from one transfer to the next
    await probe.write(ROW_PIXELS, 32, name="back-to-back write")
    await probe.read(ROW_PIXELS, 32, name="back-to-back read after its write")
    await probe.read(UNMAPPED, error=True, name="back-to-back unmapped read")
    await probe.write(UNMAPPED, 2, error=True, name="back-to-back unmapped write")
    await probe.write(VIEW_CLOSE_TIMEOUT, 0x00AB00, strobe=0b0010, name="back-to-back strobed write")
    await probe.read(VIEW_CLOSE_TIMEOUT, 0x01AB00, name="back-to-back read after a strobed write")
    await probe.write(ID, 5, error=True, name="back-to-back read-only write")
    await probe.read(ID, ID_VALUE, name="back-to-back read of ID")
    await probe.idle_cycles(2)

    # LOAD_ERROR from an empty list before the first commit (INCOMPLETE)
    await probe.write(DESC_COUNT, 0)
    await probe.write(LOAD_CTRL, LOAD_START, name="START of an empty list")
    await probe.idle_cycles(60)
    await probe.read(LOAD_STATUS, 9 << 8, name="LOAD_STATUS after the empty list")
    await probe.read(IRQ_STATUS, 1 << 1, name="IRQ_STATUS after the empty list")
    await probe.idle_cycles(1)

    # A write changes irq_o from the cycle after its completing cycle, and not before.
    enable = IRQ_COMMIT_DONE | IRQ_LOAD_ERROR
    await probe.write_irq("IRQ_ENABLE write", IRQ_ENABLE, enable, "0", "1")
    await probe.write_irq("IRQ_STATUS W1C", IRQ_STATUS, IRQ_LOAD_ERROR, "1", "0", name="W1C of LOAD_ERROR")

    # A read returns the value of its first access cycle. LOAD_ERROR is raised while reads of
    # IRQ_STATUS run back to back, at three offsets, so that some read sees it rise between
    # its two access cycles; irq_o shows the bit in the same cycle.
    decisive = 0
    for delay in range(3):
        await probe.write(LOAD_CTRL, LOAD_START, name="START of an empty list")
        if delay:
            await probe.idle_cycles(delay - 1)
        reads = []
        for _ in range(RACE_READS):
            tb.read_checks.append(False)
            reads.append(await probe.read(IRQ_STATUS, name="IRQ_STATUS read during the list"))
        await probe.idle_cycles(1)
        if reads[-1][-1].prdata is None or not reads[-1][-1].prdata & IRQ_LOAD_ERROR:
            probe.failures.append(f"LOAD_ERROR not seen within {RACE_READS} reads after START")
        for index, samples in enumerate(reads):
            if [sample.pready for sample in samples] != ["0", "1"] or samples[-1].prdata is None:
                continue
            first, last = samples
            seen = str((last.prdata >> 1) & 1)
            if seen != first.irq:
                probe.failures.append(
                    f"IRQ_STATUS read {index} after START (offset {delay}): LOAD_ERROR {seen}, but irq_o "
                    f"was {first.irq} in its first access cycle and {last.irq} in its completing cycle")
            decisive += first.irq == "0" and last.irq == "1"
        await probe.write(IRQ_STATUS, IRQ_LOAD_ERROR, name="W1C of LOAD_ERROR")
        await probe.idle_cycles(1)
    if not decisive:
        probe.failures.append("no IRQ_STATUS read saw LOAD_ERROR rise between its access cycles")

    # reset: setup phase in the first cycle after the release
    await reset_release(tb)
    await tb.cycles(2)
    await FallingEdge(dut.clk_i)
    await probe.read(ROW_PIXELS, 64, name="read with its setup phase in the first cycle after reset")
    await probe.write(ROW_PIXELS, 40, name="back-to-back write after reset")
    await probe.read(ROW_PIXELS, 40, name="back-to-back read after reset")
    await probe.idle_cycles(2)

    # reset: access phase from the first cycle after the release
    await reset_release(tb)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    await probe.read(ROW_PIXELS, 64, name="read with its access phase from the first cycle after reset")
    await probe.idle_cycles(2)

    # reset: access phase under way through the reset
    await reset_release(tb, access_phase=True)
    for _ in range(2):
        await RisingEdge(dut.clk_i)
        if probe.sample().pready != "0":
            probe.failures.append("PREADY high before the internal reset is released")
    samples = await probe.access_phase()
    await FallingEdge(dut.clk_i)
    probe.check("read held in its access phase through reset", samples, pixels_max)
    await probe.idle_cycles(EVENT_LAG + 4)

    tb.flush_events()
    for failure in probe.failures:
        tb.log.error("%s", failure)
    distinct = list(dict.fromkeys(probe.failures))
    assert not probe.failures, f"{len(probe.failures)} APB timing failures, first: " + "; ".join(distinct[:6])
    tb.check_deferred()


# STREAM
@cocotb.test()
async def test_first_load_back_to_back(dut):
    """First load and commit, then eight back-to-back views with no gaps."""
    await full_views(dut, 1, 8)


@cocotb.test()
async def test_input_gaps(dut):
    await full_views(dut, 2, 6, gaps=(0.3, 20))


@cocotb.test()
async def test_output_backpressure(dut):
    """Random output stalls, then TREADY held low far longer than a full rotation."""
    tb, calibration, stream = await ready(dut, seed=3)
    tb.set_backpressure(0.5, burst=8)
    for _ in range(3):
        stream.view(256)
    await tb.cycles(600)
    tb.set_backpressure(0)
    tb.sink.pause = True
    stream.view(256)
    await tb.cycles(1500)
    tb.sink.pause = False
    tb.set_backpressure(0.2, burst=40)
    for _ in range(2):
        stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_malformed_views(dut):
    """Truncated, overlong and orphan beats, sequence gaps and a zero flux."""
    tb, calibration, stream = await ready(dut, seed=4)
    stream.view(256)
    stream.view(100)  # truncated by the next header
    stream.view(256, pixels=stream.pixels(300))  # overlong: 44 cut beats
    stream.view(256, number=stream.next_view + 5)  # sequence gap
    stream.view(256, flux=0)  # flux fault
    stream.view(0)  # header alone, padded in full
    stream.view(256)
    await tb.wait_input_sent()
    await tb.cycles(tb.view_timeout + 400)
    # orphans: the last view is closed by the timeout
    for counts in stream.pixels(10):
        tb.send_beat(tb.pixel_word(counts), 0)
    await tb.cycles(200)
    stream.view(256, number=7)
    await tb.finish()


@cocotb.test()
async def test_idle_close_short_view(dut):
    """A short view closed by the idle timeout is padded, and the next view is intact."""
    tb, calibration, stream = await ready(dut, seed=5, timeout=300)
    stream.view(256)
    stream.view(90)
    await tb.wait_input_sent()
    await tb.cycles(1200)
    stream.view(256)
    stream.view(1)
    await tb.wait_input_sent()
    await tb.cycles(600)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_idle_timeout_boundary(dut):
    """A pixel beat after idle gaps around VIEW_CLOSE_TIMEOUT: counted in the view, or an orphan."""
    timeout = 24
    tb, calibration, stream = await ready(dut, seed=19, timeout=timeout)
    gaps = []

    async def watch_gaps():
        idle = 0
        while True:
            await RisingEdge(dut.clk_i)
            if dut.s_axis_tvalid.value:
                if idle:
                    gaps.append(idle)
                idle = 0
            else:
                idle += 1

    watcher = cocotb.start_soon(watch_gaps())
    for pause in range(timeout - 4, timeout + 3):
        stream.view(256, pixels=stream.pixels(40))
        await tb.wait_input_sent()
        await tb.cycles(pause)
        tb.send_beat(tb.pixel_word(stream.pixels(1)[0]), 0)
        await tb.wait_input_sent()
    await tb.finish()
    watcher.cancel()

    tb.log.info("idle gaps before a beat: %s", sorted(set(gaps)))
    for gap in (timeout - 1, timeout):
        assert gap in gaps, f"no beat after exactly {gap} idle cycles (gaps {sorted(set(gaps))})"


@cocotb.test()
async def test_bad_pixel_ends_truncated_view(dut):
    """The last real pixel of a truncated view is bad; its right neighbour is a pad."""
    tb, calibration, stream = await ready(dut, seed=6, bad={99, 150, 151}, timeout=500)
    stream.view(256)
    stream.view(100)  # pixel 99 is bad and last; the header closes the view
    stream.view(256)
    stream.view(152)  # 150 and 151 bad, 151 last; closed by the timeout
    await tb.finish()


@cocotb.test()
async def test_zero_count_bin(dut):
    tb, calibration, stream = await ready(dut, seed=7)
    pixels = stream.pixels(256)
    for p in range(0, 256, 3):
        pixels[p][p % tb.build.BINS] = 0
    pixels[255] = [0] * tb.build.BINS
    stream.view(256, pixels=pixels)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_full_scale_counts(dut):
    """Every bin at 65,535, alone and among ordinary pixels."""
    tb, calibration, stream = await ready(dut, seed=8)
    stream.view(256, pixels=[[0xFFFF] * tb.build.BINS] * 256)
    pixels = stream.pixels(256)
    for p in range(0, 256, 5):
        pixels[p] = [0xFFFF] * tb.build.BINS
    stream.view(256, pixels=pixels)
    await tb.finish()


@cocotb.test()
async def test_bad_pixel_row_ends(dut):
    """Bad pixels at both ends of rows, two and three adjacent bad pixels, a whole bad row."""
    bad = {0, 63, 64, 127, 130, 131, 140, 141, 142, 200, 255} | set(range(192, 200))
    await full_views(dut, 9, 3, bad=bad)


# RESET
async def reset_and_poke(tb):
    """Reset, then an APB read and a presented input beat in the first cycle after release."""
    dut = tb.dut
    tb.check_first_rready = True
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await tb.cycles(4)
    tb.source.clear()
    await FallingEdge(dut.clk_i)
    tb.send_beat(tb.pixel_word([123] * tb.build.BINS), 0)
    read = cocotb.start_soon(tb.read(PIXELS_PER_VIEW))
    dut.rst_ni.value = 1
    release = tb.cycle
    value = await read
    # The access phase starts in the first cycle after the internal reset is released and
    # completes one wait state later, at the fourth sample after the release. The monitor
    # checks the wait state itself.
    assert tb.cycle - release <= 4, f"first APB access took {tb.cycle - release} cycles after reset"
    assert value == tb.build.PIXELS_MAX, hex(value)
    await tb.cycles(2)
    assert int(dut.s_axis_tready.value) == 0, "input accepted before a calibration set is committed"
    await tb.write(IRQ_ENABLE, 1 << 2)


async def views_after_reset(tb, calibration, stream):
    """Configure and calibrate again after a reset, then two views."""
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.calibrate(calibration)
    stream.view(256)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_reset_mid_view(dut):
    tb, calibration, stream = await ready(dut, seed=10)
    tb.set_backpressure(0.3, burst=4)
    stream.view(256)
    stream.view(256)
    while tb.output_beats < 300:
        await RisingEdge(dut.clk_i)
    await reset_and_poke(tb)
    await views_after_reset(tb, calibration, stream)


@cocotb.test()
async def test_reset_mid_load(dut):
    """Reset with bursts outstanding, then a full load again."""
    tb = Testbench(dut, seed=12)
    await tb.start()
    tb.set_read_latency(0.6, burst=12)
    calibration = cal.make(tb.config, 12)
    stream = Stream(tb, calibration, 12)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.start_list(cal.table_list(calibration), calibration.params())
    while tb.outstanding_reads < 2:
        await RisingEdge(dut.clk_i)
    await tb.cycles(300)
    await reset_and_poke(tb)
    await tb.check_registers([LOAD_STATUS, STATUS, IRQ_STATUS])
    await views_after_reset(tb, calibration, stream)


@cocotb.test()
async def test_random_start(dut):
    """Run from a random state of every flop; the run adds the simulator's option for it."""
    # Clock and reset inputs before the first evaluation. Verilator draws random values for the
    # ports and for each instance's copy of them, so an undriven clock can rise at time 0 and clock
    # the random state.
    dut.clk_i.set(Immediate(0))
    dut.rst_ni.set(Immediate(1))

    # The flops behind the reset synchronizer reset on a falling edge of its output. When that
    # output starts low, the internal reset is asserted from the start but the flops see no edge
    # before the first clock, so a zero-width pulse at time 0 gives them one. The synchronizer
    # keeps the value that it was drawn with.
    sync = dut.u_reset_sync.sync_q
    drawn = sync.value
    sync.set(Immediate(int(drawn) | 1 << (len(sync) - 1)))
    await ReadWrite()
    sync.set(Immediate(drawn))

    await full_views(dut, 13, 3, gaps=(0.1, 4), stalls=(0.2, 4))


# REVIEW CASES
@cocotb.test()
async def test_stall_beyond_timeout(dut):
    """Backpressure, and ENABLE clear, each held longer than VIEW_CLOSE_TIMEOUT in mid-view."""
    tb, calibration, stream = await ready(dut, seed=14, timeout=400)
    stream.view(256)
    while tb.output_beats < 100:
        await RisingEdge(dut.clk_i)
    tb.sink.pause = True
    await tb.cycles(3000)
    tb.sink.pause = False
    stream.view(256)
    stream.view(256)
    while tb.input_beats < 2 * 257 + 100:
        await RisingEdge(dut.clk_i)
    await tb.write(CTRL, 0)
    await tb.cycles(3000)
    await tb.write(CTRL, 1)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_flux_normalization(dut):
    """Counts from a varying tube flux: the line integrals must not follow the flux."""
    tb = Testbench(dut, seed=15)
    await tb.start()
    config = tb.config
    calibration = cal.make(config, 15, bad=set())
    calibration.rate = cal.flat_rate()
    calibration.coefficients = {g: cal.identity_coefficients(config, 1) for g in calibration.coefficients}
    calibration.out_shift = [4] * config.MATERIALS
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=1000)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, 15)

    # identity coefficients make material m the Q4.12 line integral of bin m
    i0 = np.exp(np.asarray(calibration.air, dtype=np.float64) / 4096.0)
    truth = [[0.5 + 0.01 * (p % 200) + 0.2 * b for b in range(config.BINS)] for p in range(256)]
    ratios = [1.0, 1.1, 0.9, 1.25, 0.8]
    for ratio in ratios:
        pixels = [[int(round(i0[p][b] * ratio * math.exp(-truth[p][b]))) for b in range(config.BINS)]
                  for p in range(256)]
        stream.view(256, pixels=pixels, flux_ratio=ratio)
    await tb.finish()

    worst = 0
    beats = [beat for beat in tb.output_log if not beat[1]]
    assert len(beats) == 256 * len(ratios)
    for index, (tdata, _) in enumerate(beats):
        p = index % 256
        for m in range(min(config.MATERIALS, config.BINS)):
            value = (tdata >> (16 * m)) & 0xFFFF
            worst = max(worst, abs(value - truth[p][m] * 4096))
    tb.log.info("largest line-integral error over all flux ratios: %.2f LSB", worst)
    assert worst <= 4, f"line integral off by {worst:.1f} LSB of Q4.12 under a varying flux"


# MATERIAL ACCURACY
async def material_accuracy(dut, degree, seed):
    """Outputs within 2 LSB of the float64 polynomial on the same x, up to x = 0xFFFF."""
    tb, calibration, stream = await ready(dut, seed, degree=degree, groups=1, bad=set())
    config = tb.config
    out_shift = calibration.params()["out_shift"]

    # deep line integrals (x above 8.0, so counts of a few) and starved bins (x = 0xFFFF)
    rng = np.random.default_rng(seed)
    views = []
    for view in range(3):
        pixels = stream.pixels(256)
        for p in range(256):
            if p % 4 == 1:
                pixels[p] = [int(c) for c in rng.integers(3, 12, size=config.BINS)]
            elif p % 4 == 2:
                pixels[p][p % config.BINS] = 0
        views.append(pixels)
        stream.view(256, pixels=pixels)
    await tb.finish()

    beats = [tdata for tdata, tlast in tb.output_log if not tlast]
    assert len(beats) == 3 * 256
    worst, checked, skipped, deep = 0.0, 0, 0, 0
    for index, tdata in enumerate(beats):
        counts = views[index // 256][index % 256]
        p = index % 256
        x = cal.pmd_cal.generate.front_end([counts], calibration.air[p], calibration.rate,
                                           calibration.rate_shift, stream.flux_ref,
                                           calibration.flux_ref)[0]
        flags = (tdata >> (16 * config.MATERIALS)) & 0xFF
        reference = cal.pmd_cal.material_reference(config, degree, calibration.coefficients[calibration.groups[p]],
                                                   x, out_shift)
        if flags & 0x10:  # RANGE: a saturation inside the polynomial voids the bound
            skipped += 1
            continue
        deep += int(max(x) >= 0x8000)
        for m in range(config.MATERIALS):
            value = (tdata >> (16 * m)) & 0xFFFF
            value -= (value & 0x8000) << 1
            if abs(reference[m]) > 32767:
                continue
            error = abs(value - reference[m])
            worst = max(worst, error)
            checked += 1
    tb.log.info("degree %d: worst material error %.3f LSB over %d outputs (%d pixels with x >= 8.0, "
                "%d pixels with RANGE left out)", degree, worst, checked, deep, skipped)
    assert checked > 0 and deep > 0
    assert worst < 2.0, f"material error {worst:.3f} LSB at degree {degree}"


@cocotb.test()
async def test_accuracy_degree1(dut):
    await material_accuracy(dut, 1, 16)


@cocotb.test()
async def test_accuracy_degree3(dut):
    await material_accuracy(dut, 3, 17)
