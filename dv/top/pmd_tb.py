import collections
import inspect
import logging
import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import (AxiRamRead, AxiReadBus, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)

from pmd_model import Config, Model

import calibration as cal

CLOCK_PERIOD_PS = 2352

# REGISTERS
ID = 0x000
BUILD0 = 0x004
BUILD1 = 0x008
CTRL = 0x010
STATUS = 0x014
IRQ_STATUS = 0x018
IRQ_ENABLE = 0x01C
PIXELS_PER_VIEW = 0x020
ROW_PIXELS = 0x024
VIEW_CLOSE_TIMEOUT = 0x028
DEGREE = 0x040
FLUX_REF = 0x044
STARVE_MIN = 0x048
SAT_LEVEL = 0x04C
RATE_SHIFT = 0x050
X_MAX = 0x054
MODES = 0x058
OUT_SHIFT = 0x060
ACTIVE_DEGREE = 0x080
ACTIVE_MODES = 0x084
DESC_BASE_LO = 0x100
DESC_BASE_HI = 0x104
DESC_COUNT = 0x108
LOAD_CTRL = 0x10C
LOAD_STATUS = 0x110
LOADED = 0x114
VIEW_COUNT = 0x200
ORPHAN_COUNT = 0x204
CUT_COUNT = 0x208
GAP_COUNT = 0x20C
TRUNC_COUNT = 0x210
PIXEL_COUNT = 0x214
STAT_VIEW = 0x300
STAT_SUMMARY = 0x304
STAT_FLAG_COUNT = 0x310
STAT_MIN = 0x340
STAT_MAX = 0x360
COMPRESS_VIEW = 0x3C0
COMPRESS_LENGTH = 0x3C4

COUNTER_REGISTERS = (VIEW_COUNT, ORPHAN_COUNT, CUT_COUNT, GAP_COUNT, TRUNC_COUNT, PIXEL_COUNT)

# FIELDS
STATUS_CALIBRATED = 1 << 0
STATUS_EPOCH = 1 << 1
STATUS_HOLD = 1 << 4
LOAD_START = 1 << 0
LOAD_QUIESCE = 1 << 1
LOAD_BUSY = 1 << 0
LOAD_PENDING = 1 << 1
LOAD_HOLDING = 1 << 2
IRQ_LOAD_DONE = 1 << 0
IRQ_LOAD_ERROR = 1 << 1
IRQ_COMMIT_DONE = 1 << 2
MODE_CHARGE_SHARING = 1 << 0
MODE_PILEUP = 1 << 1
MODE_COMPRESS = 1 << 4

FLAG_PADDED = 1 << 5

# irq_o shows a commit two edges after the epoch flips, and tests allow COMMIT_WINDOW cycles
# between a header and the interrupt. Events reach the model EVENT_LAG cycles late, so that a
# commit and the read beats of a list are placed before the reads that follow them are compared.
COMMIT_WINDOW = 4
EVENT_LAG = 3 * COMMIT_WINDOW

RAM_SIZE = 1 << 23

# Every APB access has one wait state, so its access phase lasts two cycles
APB_ACCESS_CYCLES = 2


# ROW_MAX of the builds that a test takes by its BINS alone (rtl/build_*.f)
ROW_MAX_OF_BINS = {6: 128}


class TestbenchError(AssertionError):
    pass


class Testbench:
    def __init__(self, dut, seed=1, max_cycles=400_000, config=None, memory=None):
        """config is the build under test (the default build at the port's BINS if None);
        memory makes the AXI memory from (dut, size), an AxiRamRead if None."""
        self.dut = dut
        self.seed = seed
        self.random = random.Random(seed)
        self.log = dut._log

        bins = len(dut.s_axis_tdata) // 16
        self.config = Config(BINS=bins, ROW_MAX=ROW_MAX_OF_BINS.get(bins, 64)) if config is None else config
        if self.config.BINS != bins:
            raise TestbenchError(f"s_axis_tdata carries {bins} bins, the build has {self.config.BINS}")
        if len(dut.m_axis_tdata) != self.config.out_width:
            raise TestbenchError(f"m_axis_tdata is {len(dut.m_axis_tdata)} bits wide, "
                                 f"the build gives {self.config.out_width}")
        self.build = self.config
        self.two_beat_header = bins < 4

        dut.rst_ni.value = 1
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tdata.value = 0
        dut.m_axis_tready.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))

        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk_i)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk_i)
        if memory is None:
            self.ram = AxiRamRead(AxiReadBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False, size=RAM_SIZE)
        else:
            self.ram = memory(dut, RAM_SIZE)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk_i, timeout_max=-1)
        self.apb.return_int = True
        for component in (self.source, self.sink, self.ram, self.apb):
            if hasattr(component, "log"):
                component.log.setLevel(logging.WARNING)
        self.ram_next = 0x1000
        self.image_align = 64  # alignment of each table image in the AXI memory

        self.model = Model(self.config, self._memory_read, resp_error=self._resp_error)
        self.error_beats = set()
        self._write_takes_strobe = "strb" in inspect.signature(self.model.apb_write).parameters \
            or "strobe" in inspect.signature(self.model.apb_write).parameters

        self.view_timeout = 0x10000
        self.cycle = 0
        self.events = collections.deque()
        self.model_errors_seen = 0
        self.commits_seen = 0
        self.calibrated = False  # a commit seen since the last reset
        self.commit_cycles = []
        self.watch_commits = True
        self.output_beats = 0
        self.output_log = []
        self.input_beats = 0
        self.sent_beats = 0
        self.header_cycles = []
        self.trailer_cycles = []
        self.pixel_cycles = []
        self.offer_cycles = []  # first cycle of every output beat
        self.in_reset = True
        self.reset_release_samples = 0
        self.last_irq = 0
        self.outstanding_reads = 0
        self.previous_output = None
        self.previous_ar = None
        self.accepted_log = collections.deque(maxlen=64)
        self.samples_out_of_reset = 0
        # The reset tests check RREADY in the first cycle after the release; the others from
        # the second cycle on, so that this one check does not fail every test.
        self.check_first_rready = False
        self.deferred_errors = []
        self.read_checks = collections.deque()
        self.apb_access = None
        self.write_log = []  # (cycle, address, data) of every completed write
        self.read_bursts = []  # (cycle, address) of every AR handshake
        self.hold_events = False  # keeps events from the model until the test releases them
        self.read_watchers = []  # called with (address, data, pslverr) at each read's place
        self.compared_reads = []  # (first access cycle, address, data, RegRead) of checked reads

        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._watchdog(max_cycles))

    # MEMORY
    def _memory_read(self, address, length):
        return self.ram.read(address, length)

    def _resp_error(self, address):
        return (address & ~7) in self.error_beats

    def allocate(self, length, align=64):
        address = (self.ram_next + align - 1) // align * align
        self.ram_next = address + length
        if self.ram_next > RAM_SIZE:
            raise TestbenchError("testbench memory exhausted")
        return address

    def place(self, data, align=64):
        address = self.allocate(len(data), align)
        self.ram.write(address, data)
        return address

    # WATCHDOG
    async def _watchdog(self, max_cycles):
        await ClockCycles(self.dut.clk_i, max_cycles)
        raise TestbenchError(
            f"watchdog: test still running after {max_cycles} cycles "
            f"({self.input_beats} beats in, {self.output_beats} out, "
            f"{len(self.model.expected)} expected outputs outstanding)")

    # MONITOR
    async def _monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.clk_i)
        while True:
            await edge
            self.cycle += 1
            self._sample(dut)
            if not self.hold_events:
                self._process(self.cycle - EVENT_LAG)

    def _sample(self, dut):
        cycle = self.cycle
        reset_low = not dut.rst_ni.value
        if reset_low:
            if not self.in_reset:
                self.events.append((cycle, "reset", None))
                self.calibrated = False
            self.in_reset = True
            self.reset_release_samples = 0
        elif self.in_reset:
            self.reset_release_samples += 1
            if self.reset_release_samples > 2:
                self.in_reset = False

        if self.in_reset:
            self._check_reset_outputs(dut)
            self.previous_output = None
            self.previous_ar = None
            self.outstanding_reads = 0
            self.last_irq = 0
            self.samples_out_of_reset = 0
            if self.apb_access is not None and self.apb_access["event"] is not None:
                self.events.remove(self.apb_access["event"])
            self.apb_access = None
            return
        self.samples_out_of_reset += 1

        irq = int(dut.irq_o.value)
        if irq and not self.last_irq and self.watch_commits:
            self._place_commit(cycle)
        self.last_irq = irq

        events = self.events

        # A new output beat was loaded at the edge before this cycle, and so were the counters
        # and statistics that it moves. The offer goes ahead of a read starting in this cycle,
        # which already returns the new values.
        if int(dut.m_axis_tvalid.value) and self.previous_output is None:
            events.append((cycle, "offer", (int(dut.m_axis_tdata.value),
                                            int(dut.m_axis_tlast.value))))
            self.offer_cycles.append(cycle)

        write = self._sample_apb(dut, cycle)

        tvalid = int(dut.s_axis_tvalid.value)
        if tvalid:
            if dut.s_axis_tready.value:
                tdata = int(dut.s_axis_tdata.value)
                tuser = int(dut.s_axis_tuser.value)
                events.append((cycle, "in", (tdata, tuser)))
                self.input_beats += 1
                if tuser:
                    self.header_cycles.append(cycle)
                self.accepted_log.append((cycle, tuser, tdata))
            else:
                events.append((cycle, "stall", int(dut.s_axis_tuser.value)))
        else:
            events.append((cycle, "idle", None))

        tvalid_out = int(dut.m_axis_tvalid.value)
        if tvalid_out:
            tdata = int(dut.m_axis_tdata.value)
            tlast = int(dut.m_axis_tlast.value)
            if self.previous_output is not None and self.previous_output != (tdata, tlast):
                raise TestbenchError(f"m_axis beat changed while TREADY was low at cycle {cycle}")
            if dut.m_axis_tready.value:
                events.append((cycle, "out", (tdata, tlast)))
                self.output_beats += 1
                if tlast:
                    self.trailer_cycles.append(cycle)
                else:
                    self.pixel_cycles.append(cycle)
                self.previous_output = None
            else:
                self.previous_output = (tdata, tlast)
        elif self.previous_output is not None:
            raise TestbenchError(f"m_axis TVALID dropped without a handshake at cycle {cycle}")

        self._check_read_master(dut, cycle)

        if write is not None:
            events.append((cycle, "write", write))
            self.write_log.append((cycle, write[0], write[1]))

    def _sample_apb(self, dut, cycle):
        """Track one APB access; returns a completed write for the event list, else None.

        A read goes into the event list at its first access cycle, because it returns the
        value of that cycle, and its data is filled in when it completes.
        """
        access = self.apb_access
        if not (dut.s_apb_psel.value and dut.s_apb_penable.value):
            if access is not None:
                raise TestbenchError(f"APB access at 0x{access['address']:03x} left its access "
                                     f"phase without PREADY at cycle {cycle}")
            return None

        if access is None:
            access = {"address": int(dut.s_apb_paddr.value), "write": bool(dut.s_apb_pwrite.value),
                      "start": cycle, "cycles": 0, "read": None, "event": None}
            if not access["write"]:
                check = self.read_checks.popleft() if self.read_checks else True
                access["read"] = [access["address"], None, None]
                kind = "read" if check is True else "unchecked read"
                if check is not True and check:
                    kind = "masked read"
                    access["read"].append(check)
                access["event"] = (cycle, kind, access["read"])
                self.events.append(access["event"])
            self.apb_access = access
        access["cycles"] += 1
        if not dut.s_apb_pready.value:
            return None

        self.apb_access = None
        if access["cycles"] != APB_ACCESS_CYCLES:
            self.deferred_errors.append(
                f"APB {'write' if access['write'] else 'read'} at 0x{access['address']:03x} from "
                f"cycle {access['start']} took {access['cycles']} access cycles, not "
                f"{APB_ACCESS_CYCLES} (one wait state)")
        pslverr = int(dut.s_apb_pslverr.value)
        if access["write"]:
            return (access["address"], int(dut.s_apb_pwdata.value), int(dut.s_apb_pstrb.value), pslverr)
        access["read"][1:3] = [int(dut.s_apb_prdata.value), pslverr]
        return None

    def _check_reset_outputs(self, dut):
        for name in ("s_axis_tready", "m_axis_tvalid", "m_axi_arvalid", "m_axi_rready",
                     "s_apb_pready", "irq_o"):
            if str(getattr(dut, name).value) == "0":
                continue
            raise TestbenchError(f"{name} is not low in reset at cycle {self.cycle}")

    def _check_read_master(self, dut, cycle):
        if not dut.m_axi_rready.value:
            message = f"m_axi_rready low out of reset at cycle {cycle}"
            if self.samples_out_of_reset > 1:
                raise TestbenchError(message)
            if self.check_first_rready:
                self.deferred_errors.append(message)
        if dut.m_axi_arvalid.value:
            request = (int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value))
            if self.previous_ar is not None and self.previous_ar != request:
                raise TestbenchError(f"AR request changed while ARREADY was low at cycle {cycle}")
            address, length = request
            fixed = (int(dut.m_axi_arid.value), int(dut.m_axi_arsize.value),
                     int(dut.m_axi_arburst.value), int(dut.m_axi_arcache.value),
                     int(dut.m_axi_arprot.value))
            if fixed != (0, 3, 1, 3, 0):
                raise TestbenchError(f"AR fields (id, size, burst, cache, prot) = {fixed} at cycle {cycle}")
            if length > 15 or address % 8:
                raise TestbenchError(f"AR burst at 0x{address:x} with ARLEN {length} at cycle {cycle}")
            if (address % 4096) + 8 * (length + 1) > 4096:
                raise TestbenchError(f"AR burst at 0x{address:x} ARLEN {length} crosses 4 KB")
            if dut.m_axi_arready.value:
                self.read_bursts.append((cycle, address))
                self.events.append((cycle, "burst", length + 1))
                self.outstanding_reads += 1
                self.previous_ar = None
                if self.outstanding_reads > 4:
                    raise TestbenchError(f"more than four bursts outstanding at cycle {cycle}")
            else:
                self.previous_ar = request
        elif self.previous_ar is not None:
            raise TestbenchError(f"ARVALID dropped without a handshake at cycle {cycle}")
        if dut.m_axi_rvalid.value and dut.m_axi_rready.value:
            last = int(dut.m_axi_rlast.value)
            self.events.append((cycle, "beat", last))
            self.outstanding_reads -= last

    def _place_commit(self, cycle):
        # COMMIT_DONE is set one edge after the flip and irq_o follows it, so the flip was at the
        # edge two before this cycle. The commit goes after the reads and offers of the flip's
        # cycle, which see the state before it, and ahead of its beats, as a header accepted at
        # that edge samples the new epoch.
        commit_cycle = cycle - 2
        self.model.commit_seen(commit_cycle)
        position = len(self.events)
        while position:
            event_cycle, kind, _ = self.events[position - 1]
            if event_cycle < commit_cycle or event_cycle == commit_cycle and \
                    kind in ("offer", "read", "masked read", "unchecked read"):
                break
            position -= 1
        self.calibrated = True
        self.events.insert(position, (commit_cycle, "commit", None))
        self.commits_seen += 1
        self.commit_cycles.append(cycle)
        cocotb.start_soon(self._clear_commit_irq())

    async def _clear_commit_irq(self):
        await self.write(IRQ_STATUS, IRQ_COMMIT_DONE)

    def _process(self, up_to):
        model = self.model
        events = self.events
        idle = 0
        while events and events[0][0] <= up_to:
            cycle, kind, payload = events.popleft()
            if kind in ("read", "masked read", "unchecked read") and payload[1] is None:
                # still in its access phase: wait for it, unless it has taken too long
                if up_to - cycle >= EVENT_LAG:
                    raise TestbenchError(f"APB read 0x{payload[0]:03x} from cycle {cycle} has no "
                                         f"PREADY after {up_to - cycle} cycles")
                events.appendleft((cycle, kind, payload))
                break
            if kind == "idle":
                idle += 1
                idle_cycle = cycle
                continue
            if idle:
                model.clock(idle_cycle)
                model.stream_idle(idle)
                idle = 0
            model.clock(cycle)
            if kind == "in":
                model.stream_beat(payload[0], payload[1])
            elif kind == "stall":
                model.stream_stall(payload)
            elif kind == "offer":
                model.offer_output(payload[0], payload[1])
            elif kind == "out":
                model.check_output(payload[0], payload[1])
                self.output_log.append(payload)
            elif kind in ("read", "masked read"):
                address, data, pslverr = payload[:3]
                expected = model.apb_read(address, header=self._header_at(cycle))
                if kind == "masked read":
                    expected = expected._replace(mask=expected.mask & payload[3])
                self.compared_reads.append((cycle, address, data, expected))
                if bool(expected.pslverr) != bool(pslverr) or \
                        (data & expected.mask) != (expected.data & expected.mask):
                    raise TestbenchError(
                        f"APB read 0x{address:03x} at cycle {cycle}: got 0x{data:08x} pslverr {pslverr}, "
                        f"model 0x{expected.data:08x} mask 0x{expected.mask:08x} pslverr {expected.pslverr}")
            elif kind == "write":
                address, data, strobe, pslverr = payload
                if self._write_takes_strobe:
                    expected = model.apb_write(address, data, strobe)
                else:
                    if strobe != 0xF:
                        raise TestbenchError("the model takes no write strobes")
                    expected = model.apb_write(address, data)
                if bool(expected) != bool(pslverr):
                    raise TestbenchError(
                        f"APB write 0x{address:03x} = 0x{data:08x} at cycle {cycle}: pslverr {pslverr}, "
                        f"model {int(bool(expected))}")
            elif kind == "burst":
                model.read_burst(payload)
            elif kind == "beat":
                model.read_beat(payload)
            elif kind == "commit":
                model.commit_observed()
            elif kind == "reset":
                model.reset()
            if kind in ("read", "masked read", "unchecked read"):
                for watcher in self.read_watchers:
                    watcher(*payload[:3])
            self._check_model(cycle, kind)
        if idle:
            model.clock(idle_cycle)
            model.stream_idle(idle)

    def _header_at(self, cycle):
        """A header beat is accepted in ``cycle``, among the events not yet processed."""
        for event_cycle, kind, payload in self.events:
            if event_cycle != cycle:
                return False
            if kind == "in" and payload[1]:
                return True
        return False

    def _check_model(self, cycle, kind):
        errors = self.model.errors
        if len(errors) > self.model_errors_seen:
            first = errors[self.model_errors_seen]
            self.model_errors_seen = len(errors)
            raise TestbenchError(f"model check at cycle {cycle} ({kind}): {first}")

    def flush_events(self):
        self._process(self.cycle)

    # CLOCK
    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    # RESET
    async def reset(self, cycles=5):
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def start(self):
        """Power-on reset, then the interrupt setup that the commit watch needs."""
        # A real falling edge before the first clock edge, as a random start state has no event
        await Timer(100, unit="ps")
        self.dut.rst_ni.value = 0
        self.dut.m_axis_tready.value = 1
        self.set_read_latency(0.3, burst=6)
        await self.reset(8)
        await self.wait_out_of_reset()
        await self.write(IRQ_ENABLE, IRQ_COMMIT_DONE)

    async def wait_out_of_reset(self):
        while self.in_reset or not self.dut.rst_ni.value:
            await RisingEdge(self.dut.clk_i)

    # REGISTERS
    async def write(self, address, data, strobe=-1, error=False):
        await self.apb.write(address, data, strb=strobe, error_expected=error)

    async def read(self, address, error=False, check=True):
        """An APB read; the monitor compares it with the model unless check is False. A mask as
        check compares only its bits."""
        self.read_checks.append(check)
        return await self.apb.read(address, error_expected=error)

    async def check_registers(self, addresses):
        """Read registers; the monitor compares each with the model."""
        for address in addresses:
            await self.read(address)

    async def check_counters(self):
        await self.check_registers(COUNTER_REGISTERS + (STAT_VIEW, STAT_SUMMARY, COMPRESS_VIEW,
                                                        COMPRESS_LENGTH))
        for flag in range(7):
            await self.read(STAT_FLAG_COUNT + 4 * flag)
        for m in range(self.build.MATERIALS):
            await self.read(STAT_MIN + 4 * m)
            await self.read(STAT_MAX + 4 * m)

    async def configure(self, pixels_per_view=256, row_pixels=64, timeout=2000, enable=True):
        await self.write(PIXELS_PER_VIEW, pixels_per_view)
        await self.write(ROW_PIXELS, row_pixels)
        await self.write(VIEW_CLOSE_TIMEOUT, timeout)
        self.view_timeout = timeout
        if enable:
            await self.write(CTRL, 1)

    # CALIBRATION
    async def write_params(self, params):
        """Staging parameters; MODES is written only when params has "modes"."""
        await self.write(DEGREE, params.get("degree", 1))
        await self.write(FLUX_REF, params.get("flux_ref", 100_000))
        await self.write(STARVE_MIN, params.get("starve_min", 1))
        await self.write(SAT_LEVEL, params.get("sat_level", 0xFFFF))
        await self.write(RATE_SHIFT, params.get("rate_shift", 12))
        await self.write(X_MAX, params.get("x_max", 0xFFFF))
        out_shift = params.get("out_shift", 8)
        for m in range(self.build.MATERIALS):
            value = out_shift[m] if isinstance(out_shift, (list, tuple)) else out_shift
            await self.write(OUT_SHIFT + 4 * m, value)
        if "modes" in params:
            await self.write(MODES, params["modes"])

    def place_list(self, descriptors):
        for descriptor in descriptors:
            if descriptor.address is None:
                descriptor.address = self.place(descriptor.image, align=self.image_align)
        table = b"".join(cal.descriptor_bytes(d) for d in descriptors)
        return self.place(table if table else bytes(32), align=32)

    async def start_list(self, descriptors, params=None, quiesce=False, base=None):
        """Place a list in memory, write the staging parameters and START it."""
        if base is None:
            base = self.place_list(descriptors)
        if params is not None:
            await self.write_params(params)
        await self.write(DESC_BASE_LO, base & 0xFFFFFFFF)
        await self.write(DESC_BASE_HI, base >> 32)
        await self.write(DESC_COUNT, len(descriptors))
        commits = self.commits_seen
        await self.write(LOAD_CTRL, LOAD_START | (LOAD_QUIESCE if quiesce else 0))
        return commits

    async def wait_list_end(self, limit=200_000, poll=16):
        """Poll LOAD_STATUS until no list is requested, held or running; returns it.

        The model predicts ERROR and INDEX for the state after the list, so the polls compare
        only BUSY, PENDING and HOLDING, and the read after the end the whole word.
        """
        for _ in range(limit // poll):
            status = await self.read(LOAD_STATUS, check=LOAD_BUSY | LOAD_PENDING | LOAD_HOLDING)
            if not status & LOAD_BUSY:
                return await self.read(LOAD_STATUS)
            await self.cycles(poll)
        raise TestbenchError(f"LOAD_STATUS still busy after {limit} cycles")

    async def wait_commit(self, commits_before, limit=400_000):
        for _ in range(limit):
            if self.commits_seen > commits_before:
                return
            await RisingEdge(self.dut.clk_i)
        raise TestbenchError(f"no commit within {limit} cycles")

    async def load(self, descriptors, params=None, quiesce=False, expect_error=0, wait_commit=True):
        commits = await self.start_list(descriptors, params, quiesce)
        status = await self.wait_list_end()
        error = (status >> 8) & 0xF
        if error != expect_error:
            raise TestbenchError(f"list ended with error {error} at index {(status >> 16) & 0xFF}, "
                                 f"expected {expect_error}")
        await self.read(IRQ_STATUS)
        if expect_error == 0 and wait_commit:
            await self.wait_commit(commits)
            await self.cycles(EVENT_LAG + 2)
        return status

    async def calibrate(self, calibration, params=None, tables=cal.COPY_TABLES):
        await self.load(cal.table_list(calibration, tables), params or calibration.params())

    # INPUT STREAM
    def header_beats(self, view, flux):
        if self.two_beat_header:
            return [(view & 0xFFFFFFFF, 1), (flux & 0xFFFFFFFF, 0)]
        return [((view & 0xFFFFFFFF) | ((flux & 0xFFFFFFFF) << 32), 1)]

    def pixel_word(self, counts):
        word = 0
        for b, count in enumerate(counts):
            word |= (int(count) & 0xFFFF) << (16 * b)
        return word

    def send_beat(self, tdata, tuser):
        width = 2 * self.build.BINS
        frame = AxiStreamFrame(tdata.to_bytes(width, "little"), tuser=tuser)
        self.source.send_nowait(frame)
        self.sent_beats += 1

    def send_view(self, view, flux, pixels):
        for tdata, tuser in self.header_beats(view, flux):
            self.send_beat(tdata, tuser)
        for counts in pixels:
            self.send_beat(self.pixel_word(counts), 0)

    def _set_pauses(self, port, probability, burst):
        """Random pauses of a stream or an AXI channel, each 1 to burst cycles long, none at 0."""
        if probability <= 0:
            port.clear_pause_generator()
            port.pause = False
            return
        rng = random.Random(self.random.random())

        def pauses():
            while True:
                if rng.random() < probability:
                    for _ in range(rng.randint(1, burst)):
                        yield True
                else:
                    yield False

        port.set_pause_generator(pauses())

    def set_input_gaps(self, probability, burst=1):
        self._set_pauses(self.source, probability, burst)

    def set_read_latency(self, probability, burst=8):
        """Random ARREADY and RVALID gaps of the memory; 0 gives back-to-back bursts."""
        if not hasattr(self.ram, "ar_channel"):
            self.ram.set_read_latency(probability, burst)
            return
        for channel in (self.ram.ar_channel, self.ram.r_channel):
            self._set_pauses(channel, probability, burst)

    def set_backpressure(self, probability, burst=1):
        self._set_pauses(self.sink, probability, burst)

    async def wait_input_sent(self, limit=400_000):
        for _ in range(limit):
            if self.source.empty() and not self.source.active:
                return
            await RisingEdge(self.dut.clk_i)
        raise TestbenchError(f"input not taken within {limit} cycles ({self.source.count()} beats queued)")

    async def drain(self, limit=200_000, quiet=300):
        """Wait for every expected output, then check that nothing more comes."""
        await self.wait_input_sent(limit)
        await self.cycles(self.view_timeout + EVENT_LAG + 16)
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if self.model.drained():
                break
        else:
            raise TestbenchError(
                f"{len(self.model.expected)} expected output beats missing after {limit} cycles "
                f"({self.output_beats} seen); next expected {self.model.expected[0]}")
        await self.cycles(quiet)
        self.flush_events()
        self.sink.clear()
        if not self.model.drained():
            raise TestbenchError(f"{len(self.model.expected)} expected output beats outstanding, "
                                 f"{len(self.model.actual)} output beats not predicted")

    def check_deferred(self):
        if self.deferred_errors:
            raise TestbenchError(f"{self.deferred_errors[0]} ({len(self.deferred_errors)} such)")

    async def finish(self):
        await self.drain()
        await self.check_counters()
        await self.cycles(EVENT_LAG + 2)
        self.flush_events()
        if self.model.errors:
            raise TestbenchError(f"model errors: {self.model.errors[:3]}")
        self.check_deferred()
        pixels = sum(1 for _, tlast in self.output_log if not tlast)
        self.log.info("checked %d output beats (%d pixel beats, %d trailers) from %d input beats "
                      "in %d cycles, %d commits", len(self.output_log), pixels,
                      len(self.output_log) - pixels, self.input_beats, self.cycle, self.commits_seen)
        if not self.output_log:
            raise TestbenchError("no output beat was checked")
        self.log_status_reads()

    def log_status_reads(self):
        """How many checked reads compared each loader bit, and at which value."""
        counts = []
        for address, name, bit in ((LOAD_STATUS, "BUSY", LOAD_BUSY),
                                   (LOAD_STATUS, "PENDING", LOAD_PENDING),
                                   (LOAD_STATUS, "HOLDING", LOAD_HOLDING),
                                   (STATUS, "HOLD", STATUS_HOLD)):
            values = [data & bit for _, read_address, data, expected in self.compared_reads
                      if read_address == address and expected.mask & bit]
            counts.append(f"{name} {sum(1 for v in values if v)}/{len(values)}")
        self.log.info("loader bits compared (reads at 1 / reads compared): %s", ", ".join(counts))


class Stream:
    """Views of a phantom: headers with consecutive numbers, pixels counted through the object."""

    def __init__(self, tb, calibration, seed, flux_ref=None, first_view=1000):
        self.tb = tb
        self.calibration = calibration
        self.flux_ref = calibration.flux_ref if flux_ref is None else flux_ref
        self.next_view = first_view
        self.rng = np.random.default_rng(seed)
        pixels = tb.config.PIXELS_MAX
        column = np.arange(pixels) % 64
        row = np.arange(pixels) // 64
        materials = tb.config.MATERIALS
        thickness = np.zeros((pixels, materials))
        thickness[:, 0] = 2.0 + 14.0 * (0.5 + 0.5 * np.sin(column / 9.0 + row / 5.0))
        if materials > 1:
            thickness[:, 1] = 0.4 * (((column // 8) + row) % 3 == 0)
        if materials > 2:
            thickness[:, 2] = 0.8 * (0.5 + 0.5 * np.cos(row / 3.0))
        self.thickness = thickness

    def pixels(self, count, start=0, flux_ratio=1.0):
        flux = self.flux_ref * flux_ratio
        rows = []
        for p in range(start, start + count):
            index = p % self.tb.config.PIXELS_MAX
            counts = self.calibration.pixel_counts(self.rng, index, self.thickness[index][None, :], flux)
            rows.append([int(c) for c in np.asarray(counts).reshape(-1)[: self.tb.config.BINS]])
        return rows

    def view(self, count=256, flux_ratio=1.0, pixels=None, number=None, flux=None):
        if number is None:
            number = self.next_view
        self.next_view = number + 1
        if pixels is None:
            pixels = self.pixels(count, 0, flux_ratio)
        if flux is None:
            flux = int(round(self.flux_ref * flux_ratio))
        self.tb.send_view(number, flux, pixels)
        return pixels
