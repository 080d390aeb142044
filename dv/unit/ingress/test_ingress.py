"""Unit test of pmd_ingress: view rules, pads, cuts, orphans, timeouts, records and drift bits."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

SEED = int(os.environ.get("PMD_SEED", "20250613"))
BINS = 4
PIXELS_MAX = 4096
COUNT_W = 16
FLAG_PADDED = 5
TIMEOUT = 24
WATCHDOG_CYCLES = 20000
SUM_TRUNCATED, SUM_OVERLONG, SUM_SEQ_GAP, SUM_FLUX_FAULT, SUM_NEW_CALIBRATION = range(5)


def configure(dut):
    """Take the build's sizes from the port widths."""
    global BINS, PIXELS_MAX
    BINS = len(dut.s_axis_tdata) // COUNT_W
    PIXELS_MAX = 1 << len(dut.pix_index_o)
    dut._log.info("BINS %d, PIXELS_MAX %d", BINS, PIXELS_MAX)


class IngressModel:
    """Beat-level model of the view rules, fed in acceptance order."""

    def __init__(self):
        self.pixels = []
        self.records = []
        self.events = dict(view=0, orphan=0, cut=0, gap=0, truncated=0, overlong=0, flux_fault=0)
        self.view = None
        self.flux_wait = False
        self.previous = None
        self.idle = 0

    def _emit(self, counts, padded):
        v = self.view
        index = v["emitted"]
        last = index == v["ppv"] - 1
        column = index % v["row"]
        row_end = column == v["row"] - 1 or last
        flags = 1 << FLAG_PADDED if padded else 0
        reference = column < v["left"] or column >= v["row"] - v["right"]
        self.pixels.append(
            dict(seq=0, index=index, row_end=int(row_end), first=int(index == 0),
                 last=int(last), epoch=v["epoch"], flags=flags, flux=v["flux"],
                 counts=counts, reference=int(reference),
                 drift_clear=int(v["drift_clear"] and index == 0))
        )
        v["emitted"] += 1

    def _close(self):
        v = self.view
        if v["emitted"] < v["ppv"]:
            v["summary"] |= 1 << SUM_TRUNCATED
            while v["emitted"] < v["ppv"]:
                self._emit(0, True)
        if v["summary"] & (1 << SUM_TRUNCATED):
            self.events["truncated"] += 1
        if v["summary"] & (1 << SUM_OVERLONG):
            self.events["overlong"] += 1
        self.records.append((v["number"], min(v["received"], 0xFFFF), v["summary"]))
        self.view = None

    def _abort(self):
        self.flux_wait = False
        self.view["flux"] = 1
        self.view["summary"] |= (1 << SUM_FLUX_FAULT) | (1 << SUM_TRUNCATED)
        self.events["flux_fault"] += 1
        self._close()

    def header(self, number, flux, ppv, row, epoch, new_calibration, drift_clear=0, left=0,
               right=0):
        self.idle = 0
        if self.flux_wait:
            self._abort()
        if self.view is not None:
            self._close()
        summary = 1 << SUM_NEW_CALIBRATION if new_calibration else 0
        if self.previous is not None and number != (self.previous + 1) % (1 << 32):
            summary |= 1 << SUM_SEQ_GAP
            self.events["gap"] += 1
        self.previous = number
        self.events["view"] += 1
        self.view = dict(number=number, ppv=ppv, row=row, epoch=epoch, emitted=0, received=0,
                         summary=summary, flux=1, drift_clear=drift_clear, left=left,
                         right=right)
        if BINS >= 4:
            self._set_flux(flux)
        else:
            self.flux_wait = True

    def _set_flux(self, flux):
        if flux == 0:
            self.view["summary"] |= 1 << SUM_FLUX_FAULT
            self.events["flux_fault"] += 1
        self.view["flux"] = max(flux, 1)

    def pixel(self, counts):
        self.idle = 0
        if self.flux_wait:
            self.flux_wait = False
            self._set_flux(counts & 0xFFFFFFFF)
            return
        v = self.view
        if v is None:
            self.events["orphan"] += 1
        elif v["emitted"] < v["ppv"]:
            v["received"] += 1
            self._emit(counts, False)
        else:
            v["received"] += 1
            v["summary"] |= 1 << SUM_OVERLONG
            self.events["cut"] += 1

    def idle_cycles(self, cycles):
        for _ in range(cycles):
            self.idle += 1
            if self.idle == TIMEOUT and self.view is not None:
                if self.flux_wait:
                    self._abort()
                else:
                    self._close()

    def stalled_cycle(self):
        self.idle = 0


def random_counts(rng):
    return sum(rng.randrange(1 << COUNT_W) << (COUNT_W * b) for b in range(BINS))


def make_script(rng, views):
    """A list of ('hdr', number, flux), ('pix', counts) and ('idle', cycles) items."""
    script = []
    number = rng.randrange(1 << 32)
    for _ in range(rng.randrange(4)):
        script.append(("pix", random_counts(rng)))
    for _ in range(views):
        pick = rng.randrange(10)
        number = (number + 1) % (1 << 32) if pick else rng.randrange(1 << 32)
        flux = 0 if rng.randrange(8) == 0 else rng.randrange(1, 1 << 32)
        script.append(("hdr", number, flux))
        if BINS < 4:
            shape = rng.randrange(10)
            if shape == 0:
                continue  # back-to-back header aborts this one
            if shape == 1:
                # the flux beat never comes, so later beats are orphans
                script.append(("idle", TIMEOUT + rng.randrange(3)))
                for _ in range(rng.randrange(3)):
                    script.append(("pix", random_counts(rng)))
                continue
            script.append(("idle", rng.randrange(3)))
            script.append(("flux", flux))
        length = rng.choice([0, 1, 3, 8, 10, 12, 14, rng.randrange(20)])
        for _ in range(length):
            if rng.randrange(6) == 0:
                script.append(("idle", rng.randrange(1, 6)))
            script.append(("pix", random_counts(rng)))
        tail = rng.randrange(6)
        if tail == 0:
            script.append(("idle", TIMEOUT - 1))
        elif tail == 1:
            script.append(("idle", TIMEOUT))
            for _ in range(rng.randrange(3)):
                script.append(("pix", random_counts(rng)))
        elif tail == 2:
            script.append(("idle", TIMEOUT + rng.randrange(40)))
    script.append(("idle", TIMEOUT + 5))
    return script


class Bench:
    def __init__(self, dut, rng, ready_percent, rec_ready_percent, admit_percent, hold_percent):
        self.dut = dut
        self.rng = rng
        self.model = IngressModel()
        self.ready_percent = ready_percent
        self.rec_ready_percent = rec_ready_percent
        self.admit_percent = admit_percent
        self.hold_percent = hold_percent
        self.pixels = []
        self.records = []
        self.events = dict(view=0, orphan=0, cut=0, gap=0, truncated=0, overlong=0, flux_fault=0)
        self.header_accepts = 0
        self.errors = 0

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tdata.value = 0
        dut.admit_i.value = 1
        dut.pixels_per_view_i.value = 10
        dut.row_pixels_i.value = 4
        dut.close_timeout_i.value = TIMEOUT
        dut.header_epoch_i.value = 0
        dut.header_new_calibration_i.value = 0
        dut.header_drift_clear_i.value = 0
        dut.header_drift_left_i.value = 0
        dut.header_drift_right_i.value = 0
        dut.hold_header_i.value = 0
        dut.pix_ready_i.value = 0
        dut.rec_ready_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def sinks(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            dut.pix_ready_i.value = int(self.rng.randrange(100) < self.ready_percent)
            dut.rec_ready_i.value = int(self.rng.randrange(100) < self.rec_ready_percent)
            dut.hold_header_i.value = int(self.rng.randrange(100) < self.hold_percent)
            await RisingEdge(dut.clk_i)
            if int(dut.pix_valid_o.value) and int(dut.pix_ready_i.value):
                if not int(dut.view_active_o.value):
                    self.errors += 1
                    dut._log.error("pixel handed on with no active view")
                self.pixels.append(
                    dict(seq=int(dut.pix_seq_o.value), index=int(dut.pix_index_o.value),
                         row_end=int(dut.pix_row_end_o.value),
                         first=int(dut.pix_view_first_o.value),
                         last=int(dut.pix_view_last_o.value), epoch=int(dut.pix_epoch_o.value),
                         flags=int(dut.pix_flags_o.value), flux=int(dut.pix_flux_o.value),
                         counts=int(dut.pix_count_o.value),
                         reference=int(dut.pix_reference_o.value),
                         drift_clear=int(dut.pix_drift_clear_o.value))
                )
            if int(dut.rec_valid_o.value) and int(dut.rec_ready_i.value):
                self.records.append((int(dut.rec_view_o.value), int(dut.rec_received_o.value),
                                     int(dut.rec_summary_o.value)))
            if int(dut.header_accept_o.value):
                self.header_accepts += 1
            for name in self.events:
                self.events[name] += int(getattr(dut, f"ev_{name}_o").value)

    async def send(self, tuser, tdata):
        """Present one beat until it is accepted; returns the stalled cycles."""
        dut = self.dut
        dut.s_axis_tvalid.value = 1
        dut.s_axis_tuser.value = tuser
        dut.s_axis_tdata.value = tdata
        while True:
            dut.admit_i.value = int(self.rng.randrange(100) < self.admit_percent)
            await RisingEdge(dut.clk_i)
            accepted = int(dut.s_axis_tready.value)
            await FallingEdge(dut.clk_i)
            if accepted:
                return
            self.model.stalled_cycle()

    async def run(self, script):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for item in script:
            kind = item[0]
            if kind == "idle":
                dut.s_axis_tvalid.value = 0
                dut.admit_i.value = int(self.rng.randrange(100) < self.admit_percent)
                for _ in range(item[1]):
                    await FallingEdge(dut.clk_i)
                self.model.idle_cycles(item[1])
            elif kind == "hdr":
                ppv = self.rng.choice([1, 4, 10, 12])
                row = self.rng.choice([1, 3, 4, ppv])
                epoch = self.rng.randrange(2)
                new_calibration = int(self.rng.randrange(4) == 0)
                drift_clear = self.rng.randrange(2)
                left = self.rng.choice([0, 1, 2, 3, 15, self.rng.randrange(16)])
                right = self.rng.choice([0, 1, 2, 3, 15, self.rng.randrange(16)])
                dut.pixels_per_view_i.value = ppv
                dut.row_pixels_i.value = row
                dut.header_epoch_i.value = epoch
                dut.header_new_calibration_i.value = new_calibration
                dut.header_drift_clear_i.value = drift_clear
                dut.header_drift_left_i.value = left
                dut.header_drift_right_i.value = right
                _, number, flux = item
                tdata = number if BINS < 4 else number | (flux << 32)
                await self.send(1, tdata)
                # the drift fields count only at the header, so they change at once after it
                dut.header_drift_clear_i.value = self.rng.randrange(2)
                dut.header_drift_left_i.value = self.rng.randrange(16)
                dut.header_drift_right_i.value = self.rng.randrange(16)
                self.model.header(number, flux, ppv, row, epoch, new_calibration, drift_clear,
                                  left, right)
            elif kind == "flux":
                await self.send(0, item[1])
                self.model.pixel(item[1])
            else:
                await self.send(0, item[1])
                self.model.pixel(item[1])
            dut.s_axis_tvalid.value = 0


def compare(dut, bench):
    model = bench.model
    errors = bench.errors
    if len(bench.pixels) != len(model.pixels):
        dut._log.error("pixels: got %d want %d", len(bench.pixels), len(model.pixels))
        errors += 1
    for n, (got, want) in enumerate(zip(bench.pixels, model.pixels)):
        if not want["first"]:
            got = dict(got, flux=want["flux"])
        if got != want:
            errors += 1
            if errors < 8:
                dut._log.error("pixel %d: got %s want %s", n, got, want)
    if bench.records != model.records:
        errors += 1
        dut._log.error("records: got %s want %s", bench.records, model.records)
    if bench.events != model.events:
        errors += 1
        dut._log.error("events: got %s want %s", bench.events, model.events)
    if bench.header_accepts != model.events["view"]:
        errors += 1
        dut._log.error("header accepts %d, headers %d", bench.header_accepts, model.events["view"])
    return errors


async def run_case(dut, seed, views, ready, rec_ready, admit, hold):
    rng = random.Random(seed)
    bench = Bench(dut, rng, ready, rec_ready, admit, hold)
    await bench.reset()
    sinks = cocotb.start_soon(bench.sinks())
    script = make_script(rng, views)
    await bench.run(script)
    cycles = 0
    while (len(bench.pixels) < len(bench.model.pixels)
           or len(bench.records) < len(bench.model.records)) and cycles < WATCHDOG_CYCLES:
        await RisingEdge(dut.clk_i)
        cycles += 1
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    sinks.cancel()
    assert cycles < WATCHDOG_CYCLES, "output never drained (watchdog)"
    errors = compare(dut, bench)
    assert errors == 0, f"{errors} mismatches"
    assert bench.model.records, "no view was closed"
    dut._log.info("pixels %d, records %d, events %s", len(bench.pixels), len(bench.records),
                  bench.events)
    return bench


@cocotb.test()
async def free_flow(dut):
    """Random views with every sink ready, checking each pixel, record and event."""
    configure(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await run_case(dut, SEED, 60, 100, 100, 100, 0)


@cocotb.test()
async def backpressure(dut):
    """Random views with stalls from the corrector, the packer, admission and header holds."""
    configure(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    for n in range(4):
        await run_case(dut, SEED + 1 + n, 60, 50, 30, 80, 20)


@cocotb.test()
async def one_beat_a_cycle(dut):
    """A long view streams one pixel a cycle with no bubbles."""
    configure(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    rng = random.Random(SEED + 9)
    bench = Bench(dut, rng, 100, 100, 100, 0)
    await bench.reset()
    sinks = cocotb.start_soon(bench.sinks())
    ppv = min(PIXELS_MAX, 200)
    await FallingEdge(dut.clk_i)
    dut.pixels_per_view_i.value = ppv
    dut.row_pixels_i.value = 7
    await bench.send(1, 5 | (9 << 32) if BINS >= 4 else 5)
    bench.model.header(5, 9, ppv, 7, 0, 0)
    if BINS < 4:
        await bench.send(0, 9)
        bench.model.pixel(9)
    start = len(bench.pixels)
    stalls = 0
    for _ in range(ppv):
        counts = random_counts(rng)
        dut.s_axis_tvalid.value = 1
        dut.s_axis_tuser.value = 0
        dut.s_axis_tdata.value = counts
        await RisingEdge(dut.clk_i)
        while not int(dut.s_axis_tready.value):
            stalls += 1
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        bench.model.pixel(counts)
    dut.s_axis_tvalid.value = 0
    for _ in range(TIMEOUT + 10):
        await FallingEdge(dut.clk_i)
    bench.model.idle_cycles(TIMEOUT + 10)
    sinks.cancel()
    assert stalls == 0, f"{stalls} stalled cycles in a free-flowing view"
    assert len(bench.pixels) - start == ppv
    assert compare(dut, bench) == 0
