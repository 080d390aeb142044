"""Unit test of pmd_cal_loader against an independent decoding of the calibration images."""

import logging
import math
import random
import zlib
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamRead, AxiReadBus

SEED = 20251220
WATCHDOG_CYCLES = 400000
MEMORY_SIZE = 1 << 22

RATE, AIR, BAD, MAP, COEF, PILEUP = range(6)
TABLE_NAMES = ["RATE", "AIR", "BAD", "MAP", "COEF", "PILEUP"]
COPY_TABLES = (RATE, AIR, BAD, MAP, PILEUP)
SELECT_BIT = {RATE: 0, AIR: 1, BAD: 2, MAP: 3, PILEUP: 4}  # bit in a select set (pmd_select_t)
SELECT_W = 5

OK, E_AXI, E_CRC, E_TYPE, E_ALIGN, E_LENGTH, E_GROUP, E_LIVE = range(8)
E_INVALID, E_INCOMPLETE, E_MAP_ENTRY, E_LOST, E_MODE_TABLE = 8, 9, 10, 11, 12
ANY_ERROR = -1  # any code but OK
COEF_DATA_MASK = 0x00FFFFFF_00FFFFFF


# BUILD CONFIGURATION
@dataclass
class Config:
    bins: int
    materials: int
    max_degree: int
    lanes: int
    pixels: int
    groups: int

    @property
    def group_width(self):
        return max(1, (self.groups - 1).bit_length())

    @property
    def air_beats(self):
        return (self.bins + 3) // 4

    @property
    def pileup_bin_width(self):
        return max(1, (self.bins - 2).bit_length())

    def terms(self, degree):
        return math.comb(self.bins + degree, degree)

    def slots(self, degree):
        return max(self.materials, 3) * self.terms(degree)

    def rounds(self, degree):
        return -(-self.slots(degree) // self.lanes)

    def padded_slots(self, degree):
        return self.rounds(degree) * self.lanes

    def table_bytes(self, kind, degree=1, count=1):
        return {
            RATE: 512,
            AIR: self.pixels * 8 * self.air_beats,
            BAD: self.pixels // 8,
            MAP: self.pixels,
            COEF: count * self.padded_slots(degree) * 4,
            PILEUP: 256 * (self.bins - 1),
        }[kind]


def read_config(dut):
    return Config(
        bins=int(dut.cfg_bins.value),
        materials=int(dut.cfg_materials.value),
        max_degree=int(dut.cfg_max_degree.value),
        lanes=int(dut.cfg_lanes.value),
        pixels=int(dut.cfg_pixels_max.value),
        groups=int(dut.cfg_groups.value),
    )


# IMAGES
def rate_image(rng):
    out = bytearray()
    for _ in range(32):
        for _ in range(3):
            out += (rng.getrandbits(24) | (rng.getrandbits(8) << 24)).to_bytes(4, "little")
        out += bytes(4)
    return bytes(out)


def air_image(cfg, rng):
    return bytes(rng.getrandbits(8) for _ in range(cfg.table_bytes(AIR)))


def bad_image(cfg, rng):
    return bytes(rng.getrandbits(8) for _ in range(cfg.table_bytes(BAD)))


def map_image(cfg, rng, groups):
    return bytes(rng.choice(groups) for _ in range(cfg.pixels))


def coef_image(cfg, rng, degree, count):
    out = bytearray()
    for _ in range(count):
        for slot in range(cfg.padded_slots(degree)):
            word = rng.getrandbits(32) if slot < cfg.slots(degree) else 0
            out += word.to_bytes(4, "little")
    return bytes(out)


def pileup_image(cfg, rng):
    """Entries (p0, p1) of every segment and bin, with junk in bits [31:24] of each word."""
    out = bytearray()
    for _ in range(32 * (cfg.bins - 1)):
        for _ in range(2):
            out += (rng.getrandbits(24) | (rng.getrandbits(8) << 24)).to_bytes(4, "little")
    return bytes(out)


def select_set(kinds):
    return sum(1 << SELECT_BIT[k] for k in kinds)


@dataclass
class Descriptor:
    kind: int
    data: bytes
    source: int
    first: int = 0
    count: int = 0
    length: int = None
    crc: int = None
    word0_extra: int = 0

    def encode(self):
        length = len(self.data) if self.length is None else self.length
        crc = zlib.crc32(self.data) if self.crc is None else self.crc
        word0 = self.kind | (self.first << 8) | (self.count << 16) | self.word0_extra
        raw = word0.to_bytes(4, "little") + length.to_bytes(4, "little")
        raw += self.source.to_bytes(8, "little") + crc.to_bytes(4, "little")
        return raw + bytes(12)


# REFERENCE DECODING
def expected_writes(cfg, desc, copy, limit_beats=None):
    """Write-bus transactions (table, copy, addr, data, mask) for a table image."""
    data = desc.data
    beats = len(data) // 8 if limit_beats is None else limit_beats
    words = [int.from_bytes(data[8 * i : 8 * i + 8], "little") for i in range(len(data) // 8)]
    full = (1 << 64) - 1
    out = []
    if desc.kind in (RATE, BAD, MAP):
        for i in range(beats):
            out.append((desc.kind, copy, i, words[i], full))
    elif desc.kind == PILEUP:
        for i in range(beats):
            segment, bin_index = divmod(i, cfg.bins - 1)
            addr = (segment << cfg.pileup_bin_width) | bin_index
            out.append((PILEUP, copy, addr, words[i], COEF_DATA_MASK))
    elif desc.kind == AIR:
        entries = beats // cfg.air_beats
        for p in range(entries):
            value = 0
            for b in range(cfg.bins):
                word = words[p * cfg.air_beats + b // 4]
                value |= ((word >> (16 * (b % 4))) & 0xFFFF) << (16 * b)
            out.append((AIR, copy, p, value, (1 << (16 * cfg.bins)) - 1))
    else:
        padded = cfg.padded_slots(desc.degree)
        for i in range(beats):
            group = desc.first + (2 * i) // padded
            slot = (2 * i) % padded
            word_lo = int.from_bytes(data[8 * i : 8 * i + 4], "little") & 0xFFFFFF
            word_hi = int.from_bytes(data[8 * i + 4 : 8 * i + 8], "little") & 0xFFFFFF
            addr = (slot << cfg.group_width) | group
            out.append((COEF, None, addr, word_lo | (word_hi << 32), COEF_DATA_MASK))
    return out


@dataclass
class Outcome:
    code: int = OK
    index: int = 0
    writes: list = field(default_factory=list)
    tables: int = 0
    map_mask: int = 0
    lost: bool = False
    loaded: int = 0
    binning: bool = False  # the list's captured MODES.BINNING


class LoaderModel:
    """Loader behaviour written from the calibration section of the specification."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.valid = {}  # group -> degree
        self.loaded = [set(), set()]  # loaded tables of each copy

    def loaded_bits(self):
        return select_set(self.loaded[0]) | (select_set(self.loaded[1]) << SELECT_W)

    def run(self, descs, base, degree, quiesce, calibrated, active_mask, active_select, faults, modes):
        outcome = self._run(descs, base, degree, quiesce, calibrated, active_mask, active_select, faults, modes)
        outcome.loaded = self.loaded_bits()
        return outcome

    def _run(self, descs, base, degree, quiesce, calibrated, active_mask, active_select, faults, modes):
        if descs and base % 32:
            return Outcome(E_ALIGN, 0)
        passes = [False, True] if quiesce else [True]
        outcome = None
        for writing in passes:
            outcome = self._pass(
                descs, degree, quiesce, writing, calibrated, active_mask, active_select, faults, modes
            )
            if outcome.code != OK:
                if quiesce and writing:
                    outcome.code = E_LOST
                    outcome.lost = True
                return outcome
        return outcome

    def _pass(self, descs, degree, quiesce, writing, calibrated, active_mask, active_select, faults, modes):
        cfg = self.cfg
        out = Outcome()
        touched = set()
        tables = set()
        map_mask = 0
        for i, d in enumerate(descs):
            out.index = i
            desc_addr_fault = faults.get(("desc", i))
            if desc_addr_fault:
                out.code = E_AXI
                return out
            reserved = d.word0_extra & 0xFF0000F8
            if d.kind > PILEUP or reserved:
                out.code = E_TYPE
                return out
            if d.source % 8:
                out.code = E_ALIGN
                return out
            if d.kind == COEF and (d.count == 0 or d.first + d.count > cfg.groups):
                out.code = E_GROUP
                return out
            length = len(d.data) if d.length is None else d.length
            if length != cfg.table_bytes(d.kind, degree, d.count):
                out.code = E_LENGTH
                return out
            groups = set(range(d.first, d.first + d.count)) if d.kind == COEF else set()
            if d.kind == COEF and not quiesce and any(active_mask >> g & 1 for g in groups):
                out.code = E_LIVE
                return out
            d.degree = degree
            if d.kind == COEF and writing:
                for g in groups:
                    self.valid.pop(g, None)
            if d.kind == MAP:
                map_mask = 0
            beats = length // 8
            copy = None if d.kind == COEF else 1 - (active_select >> SELECT_BIT[d.kind] & 1)
            error_beat = faults.get(("data", i))
            if d.kind == MAP:
                for beat in range(beats):
                    if any(b >= cfg.groups for b in d.data[8 * beat : 8 * beat + 8]):
                        if error_beat is None or beat < error_beat:
                            error_beat = beat
                            out.code = E_MAP_ENTRY
                        break
            if error_beat is not None:
                if out.code == OK:
                    out.code = E_AXI
                if writing:
                    out.writes += expected_writes(cfg, d, copy, error_beat)
                    # the bit clears once the checks before the image read have passed
                    if copy is not None:
                        self.loaded[copy].discard(d.kind)
                return out
            if writing:
                out.writes += expected_writes(cfg, d, copy)
                if copy is not None:
                    self.loaded[copy].discard(d.kind)
            if d.kind == MAP:
                for b in d.data:
                    map_mask |= 1 << b
            crc = zlib.crc32(d.data) if d.crc is None else d.crc
            if crc != zlib.crc32(d.data):
                out.code = E_CRC
                return out
            if d.kind == COEF:
                touched |= groups
                if writing:
                    for g in groups:
                        self.valid[g] = degree
            else:
                tables.add(d.kind)
                if writing:
                    self.loaded[copy].add(d.kind)
        out.index = len(descs)
        out.tables = select_set(tables)
        out.map_mask = map_mask
        if not calibrated and not {RATE, AIR, BAD, MAP} <= tables:
            out.code = E_INCOMPLETE
            return out
        new_mask = map_mask if MAP in tables else active_mask
        for g in range(cfg.groups):
            if new_mask >> g & 1 and g not in touched and self.valid.get(g) != degree:
                out.code = E_INVALID
                return out
        mode_table = False
        if modes.pileup:
            new_copy = (active_select >> SELECT_BIT[PILEUP] & 1) ^ (PILEUP in tables)
            # the verify pass writes nothing, so a PILEUP image whose CRC matched stands for its copy
            verified = not writing and PILEUP in tables
            if not verified and PILEUP not in self.loaded[new_copy]:
                mode_table = True
        # AIR and MAP change their layout with the binning enable, in either pass
        if modes.binning != modes.active_binning and not {AIR, MAP} <= tables:
            mode_table = True
        if mode_table:
            out.code = E_MODE_TABLE
        return out


@dataclass
class Modes:
    pileup: bool = False
    binning: bool = False
    active_binning: bool = False  # BINNING of the active epoch, 0 before the first commit


# MEMORY WITH FAULTS AND LATENCY
class FaultyRam(AxiRamRead):
    def __init__(self, *args, rng=None, latency=False, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_addrs = set()
        self.rng = rng
        self.latency = latency

    async def _read(self, address, length):
        if self.latency and self.rng.random() < 0.15:
            await ClockCycles(self.clock, self.rng.randint(1, 6))
        if address in self.error_addrs:
            raise ValueError("injected read error")
        return await super()._read(address, length)


# TESTBENCH
class Bench:
    def __init__(self, dut, seed, latency):
        self.dut = dut
        self.cfg = read_config(dut)
        self.rng = random.Random(seed)
        self.model = LoaderModel(self.cfg)
        self.ram = FaultyRam(
            AxiReadBus.from_prefix(dut, "m_axi"),
            dut.clk_i,
            dut.rst_ni,
            reset_active_level=False,
            size=MEMORY_SIZE,
            rng=self.rng,
            latency=latency,
        )
        if latency:
            self.ram.ar_channel.set_pause_generator(self._pause(0.2))
            self.ram.r_channel.set_pause_generator(self._pause(0.2))
        self.ram.log.setLevel(logging.WARNING)
        self.writes = []
        self.ar_log = []
        self.outstanding = 0
        self.max_outstanding = 0
        self.outstanding_at_error = []
        self.protocol_errors = []
        self.calibrated = False
        self.active_select = 0
        self.active_mask = 0
        self.active_binning = False
        self.on_hold = None

    def _pause(self, probability):
        rng = random.Random(self.rng.getrandbits(32))
        while True:
            yield rng.random() < probability

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
        dut.rst_ni.value = 0
        dut.start_i.value = 0
        dut.desc_base_i.value = 0
        dut.desc_count_i.value = 0
        dut.degree_i.value = 1
        dut.pileup_i.value = 0
        dut.binning_i.value = 0
        dut.active_binning_i.value = 0
        dut.quiesce_i.value = 0
        dut.active_select_i.value = 0
        dut.active_mask_i.value = 0
        dut.calibrated_i.value = 0
        dut.hold_granted_i.value = 0
        cocotb.start_soon(self._monitor())
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)
        await ReadOnly()
        assert int(dut.loaded_o.value) == 0, "loaded bits set after reset"
        await RisingEdge(dut.clk_i)

    async def _monitor(self):
        dut = self.dut
        arvalid_prev = False
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.m_axi_rready.value) != int(dut.rst_ni.value):
                self.protocol_errors.append("RREADY differs from the reset state")
            if int(dut.rst_ni.value) == 0:
                if int(dut.m_axi_arvalid.value):
                    self.protocol_errors.append("ARVALID in reset")
                continue
            if int(dut.write_valid_o.value):
                self.writes.append(
                    (
                        int(dut.write_table_o.value),
                        int(dut.write_copy_o.value),
                        int(dut.write_addr_o.value),
                        int(dut.write_data_o.value),
                        int(dut.loaded_o.value),
                    )
                )
            if int(dut.m_axi_arvalid.value) and not arvalid_prev:
                self.outstanding += 1
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                addr = int(dut.m_axi_araddr.value)
                beats = int(dut.m_axi_arlen.value) + 1
                self.ar_log.append((addr, beats))
                if (addr & 0xFFF) + 8 * beats > 0x1000:
                    self.protocol_errors.append(f"burst at {addr:#x} of {beats} beats crosses 4 KB")
                if beats > 16 or int(dut.m_axi_arsize.value) != 3 or int(dut.m_axi_arburst.value) != 1:
                    self.protocol_errors.append(f"bad burst at {addr:#x}")
            arvalid_prev = bool(int(dut.m_axi_arvalid.value)) and not int(dut.m_axi_arready.value)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rresp.value):
                self.outstanding_at_error.append(self.outstanding)
            if int(dut.m_axi_rvalid.value) and not int(dut.busy_o.value):
                self.protocol_errors.append("read beat while no list runs")
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rlast.value):
                self.outstanding -= 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
            if self.outstanding > 4:
                self.protocol_errors.append("more than four bursts outstanding")

    def place(self, addr, data):
        self.ram.write(addr, data)

    async def run_list(
        self, descs, base, degree, quiesce=False, faults=None, on_hold=None, start_delay=0, pileup=False, binning=None
    ):
        dut = self.dut
        faults = faults or {}
        # a list keeps the binning enable of the active epoch unless it names one
        binning = self.active_binning if binning is None else binning
        modes = Modes(pileup=pileup, binning=binning, active_binning=self.active_binning)
        for i, d in enumerate(descs):
            self.place(base + 32 * i, d.encode())
            self.place(d.source, d.data)
        self.ram.error_addrs = set()
        for (kind, i), beat in faults.items():
            if kind == "desc":
                self.ram.error_addrs.add(base + 32 * i + 8 * beat)
            else:
                self.ram.error_addrs.add((descs[i].source & ~7) + 8 * beat)
        expected = self.model.run(
            descs, base, degree, quiesce, self.calibrated, self.active_mask, self.active_select, faults, modes
        )
        self.writes = []
        self.ar_log = []
        await RisingEdge(dut.clk_i)
        dut.desc_base_i.value = base
        dut.desc_count_i.value = len(descs)
        dut.degree_i.value = degree
        dut.pileup_i.value = int(pileup)
        dut.binning_i.value = int(binning)
        dut.active_binning_i.value = int(self.active_binning)
        dut.quiesce_i.value = int(quiesce)
        dut.active_select_i.value = self.active_select
        dut.active_mask_i.value = self.active_mask
        dut.calibrated_i.value = int(self.calibrated)
        dut.start_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.start_i.value = 0
        dut.desc_base_i.value = 0
        dut.desc_count_i.value = 0
        dut.quiesce_i.value = 0
        # the mode is captured with the list, so a later change of the staged value has no effect
        dut.pileup_i.value = int(not pileup)
        dut.binning_i.value = int(not binning)
        dut.active_binning_i.value = int(not self.active_binning)
        await ReadOnly()
        assert int(dut.error_code_o.value) == OK and int(dut.error_index_o.value) == 0, (
            "ERROR and INDEX not cleared when the list is captured"
        )
        result = None
        holds = 0
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if holds == 0 and int(dut.hold_request_o.value) and int(dut.busy_o.value):
                if not int(dut.done_o.value) and not int(dut.error_o.value):
                    holds += 1
                    if on_hold is not None:
                        on_hold()
                        on_hold = None
                    await RisingEdge(dut.clk_i)
                    dut.hold_granted_i.value = 1
                    await RisingEdge(dut.clk_i)
                    dut.hold_granted_i.value = 0
                    continue
            if int(dut.done_o.value) or int(dut.error_o.value):
                result = (
                    int(dut.done_o.value),
                    int(dut.error_o.value),
                    int(dut.lost_o.value),
                    int(dut.tables_o.value),
                    int(dut.map_mask_o.value),
                    int(dut.map_mask_valid_o.value),
                )
                break
        assert result is not None, "watchdog: list never finished"
        # drained: nothing outstanding once the result is reported
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        code = int(dut.error_code_o.value)
        index = int(dut.error_index_o.value)
        busy = int(dut.busy_o.value)
        loaded = int(dut.loaded_o.value)
        if result[1]:
            # idle gap so that a beat left over from an undrained burst is seen by the monitor
            await ClockCycles(dut.clk_i, 24)
        done, error, lost, tables, map_mask, map_mask_valid = result
        expected.binning = binning
        return expected, dict(
            done=done,
            error=error,
            lost=lost,
            tables=tables,
            map_mask=map_mask,
            map_mask_valid=map_mask_valid,
            code=code,
            index=index,
            holds=holds,
            busy=busy,
            loaded=loaded,
        )

    def check(self, expected, got, label):
        dut = self.dut
        assert not self.protocol_errors, f"{label}: {self.protocol_errors}"
        assert self.outstanding == 0, f"{label}: {self.outstanding} bursts still outstanding at the result"
        assert got["code"] == expected.code, f"{label}: code {got['code']} expected {expected.code}"
        if expected.code == OK:
            assert got["done"] == 1 and got["error"] == 0, f"{label}: done/error {got}"
            assert got["tables"] == expected.tables, f"{label}: tables {got['tables']:#x} != {expected.tables:#x}"
            if expected.tables >> MAP & 1:
                assert got["map_mask_valid"] == 1
                assert got["map_mask"] == expected.map_mask, f"{label}: map mask differs"
            else:
                assert got["map_mask_valid"] == 0
        else:
            assert got["done"] == 0 and got["error"] == 1, f"{label}: done/error {got}"
            assert got["index"] == expected.index, f"{label}: index {got['index']} expected {expected.index}"
            assert got["lost"] == int(expected.lost), f"{label}: lost {got['lost']}"
        assert len(self.writes) == len(expected.writes), (
            f"{label}: {len(self.writes)} writes, expected {len(expected.writes)}"
        )
        for n, (w, e) in enumerate(zip(self.writes, expected.writes)):
            table, copy, addr, data, mask = e
            assert w[0] == table, f"{label}: write {n} table {w[0]} expected {table}"
            if copy is not None:
                assert w[1] == copy, f"{label}: write {n} copy {w[1]} expected {copy}"
            assert w[2] == addr, f"{label}: write {n} addr {w[2]:#x} expected {addr:#x}"
            assert (w[3] & mask) == (data & mask), f"{label}: write {n} data {w[3]:#x} expected {data:#x}"
        assert got["loaded"] == expected.loaded, (
            f"{label}: loaded bits {got['loaded']:#05x} expected {expected.loaded:#05x}"
        )
        self.check_cleared_while_written(label)
        dut._log.info("%s: code %d, %d writes, %d bursts", label, got["code"], len(self.writes), len(self.ar_log))

    def check_cleared_while_written(self, label):
        """The loaded bit of a copy reads 0 in the middle of every image written into it."""
        start = 0
        while start < len(self.writes):
            table, copy = self.writes[start][:2]
            end = start + 1
            # an image ends where the table or copy changes or the address starts again
            while (
                end < len(self.writes)
                and self.writes[end][:2] == (table, copy)
                and self.writes[end][2] > self.writes[end - 1][2]
            ):
                end += 1
            if table in SELECT_BIT and end - start >= 4:
                loaded = self.writes[(start + end) // 2][4]
                bit = SELECT_BIT[table] + SELECT_W * copy
                assert not loaded >> bit & 1, (
                    f"{label}: {TABLE_NAMES[table]} copy {copy} reads loaded while it is written"
                )
            start = end

    def commit(self, expected):
        """Apply a good list the way the view sequencer would."""
        self.calibrated = True
        self.active_binning = expected.binning
        self.active_select ^= expected.tables
        if expected.tables >> MAP & 1:
            self.active_mask = expected.map_mask


# LIST BUILDERS
def full_list(cfg, rng, source, degree, map_groups, coef_groups):
    descs = [
        Descriptor(RATE, rate_image(rng), source),
        Descriptor(AIR, air_image(cfg, rng), 0),
        Descriptor(BAD, bad_image(cfg, rng), 0),
        Descriptor(MAP, map_image(cfg, rng, map_groups), 0),
    ]
    first, count = coef_groups
    descs.append(Descriptor(COEF, coef_image(cfg, rng, degree, count), 0, first, count))
    return lay_out(descs, source)


def lay_out(descs, source, gap=0x40):
    addr = source
    for d in descs:
        d.source = addr
        addr = (addr + len(d.data) + gap + 7) & ~7
    return descs


async def setup(dut, seed, latency=True):
    bench = Bench(dut, seed, latency)
    await bench.start()
    return bench, bench.cfg, bench.rng


async def expect(bench, label, code, descs, base=0x2000, degree=None, commit=True, **options):
    """Run a list, check it against the model and, when it succeeds, commit it."""
    degree = bench.cfg.max_degree if degree is None else degree
    expected, got = await bench.run_list(descs, base, degree, **options)
    bench.check(expected, got, label)
    if code == ANY_ERROR:
        assert expected.code != OK, f"{label}: the model gives OK, the test means an error"
    else:
        assert expected.code == code, f"{label}: the model gives code {expected.code}, the test means {code}"
    if code == OK and commit:
        bench.commit(expected)
    return expected, got


async def good_load(bench, degree, map_groups, coef_groups, source=0x10000, base=0x1000):
    descs = full_list(bench.cfg, bench.rng, source, degree, map_groups, coef_groups)
    await expect(bench, "full list", OK, descs, base=base, degree=degree)
    return descs


# TESTS
@cocotb.test()
async def test_every_table(dut):
    """Every table type through the write bus, then an AIR-only reload into the other copy."""
    bench, cfg, rng = await setup(dut, SEED)
    degree = cfg.max_degree
    await good_load(bench, degree, [0, 1, 2], (0, 3))
    descs = lay_out([Descriptor(AIR, air_image(cfg, rng), 0)], 0x80000)
    await expect(bench, "air only", OK, descs)


@cocotb.test()
async def test_back_to_back(dut):
    """No memory latency: table bursts back to back, four outstanding."""
    bench, cfg, rng = await setup(dut, SEED + 1, latency=False)
    await good_load(bench, 1, [0], (0, 1))
    assert bench.max_outstanding == 4, f"at most {bench.max_outstanding} bursts outstanding"
    descs = lay_out([Descriptor(MAP, map_image(cfg, rng, [0]), 0)], 0x90000)
    await expect(bench, "map back to back", OK, descs, degree=1, commit=False)


@cocotb.test()
async def test_coef_padding(dut):
    """Multi-group coefficients at the maximum degree, odd slot counts padded, 4 KB crossings."""
    bench, cfg, rng = await setup(dut, SEED + 2)
    await good_load(bench, cfg.max_degree, [0], (0, 1))
    for degree in range(1, cfg.max_degree + 1):
        count = min(4, cfg.groups - 2)
        data = coef_image(cfg, rng, degree, count)
        # start 40 bytes below a 4 KB boundary
        descs = [Descriptor(COEF, data, 0x3_0000 - 40, 2, count)]
        descs.append(Descriptor(MAP, map_image(cfg, rng, [2, 1 + count]), 0x3_8000))
        await expect(bench, f"coef degree {degree}", OK, descs, degree=degree, commit=False)
        crossings = [a for a, n in bench.ar_log if (a >> 12) != ((a + 8 * n - 1) >> 12)]
        assert not crossings
        assert any((a & 0xFFF) == 0 for a, _ in bench.ar_log[1:]), "no burst started at the boundary"


@cocotb.test()
async def test_descriptor_errors(dut):
    """TYPE, ALIGN, GROUP, LENGTH and LIVE, each checked in order."""
    bench, cfg, rng = await setup(dut, SEED + 3)
    degree = cfg.max_degree
    await good_load(bench, degree, [0, 1], (0, 2))

    def rate():
        return Descriptor(RATE, rate_image(rng), 0x40000)

    def coef(first, count, length=None):
        return Descriptor(COEF, coef_image(cfg, rng, degree, count), 0x40000, first, count, length=length)

    cases = [
        ("type 6", [rate(), Descriptor(6, bytes(512), 0x50000)], None),
        ("type 7", [rate(), Descriptor(7, bytes(cfg.table_bytes(PILEUP)), 0x50000)], None),
        ("pileup length", [rate(), Descriptor(PILEUP, bytes(cfg.table_bytes(PILEUP) - 8), 0x50000)], None),
        ("pileup long", [Descriptor(PILEUP, bytes(cfg.table_bytes(PILEUP) + 256), 0x50000)], None),
        ("pileup reserved", [Descriptor(PILEUP, bytes(cfg.table_bytes(PILEUP)), 0x50000, word0_extra=0x10)], None),
        ("reserved bits", [Descriptor(RATE, rate_image(rng), 0x50000, word0_extra=0x08)], None),
        ("reserved high", [Descriptor(RATE, rate_image(rng), 0x50000, word0_extra=0x01000000)], None),
        ("type before align", [Descriptor(6, bytes(512), 0x50004)], None),
        ("source align", [rate(), Descriptor(BAD, bad_image(cfg, rng), 0x50004)], None),
        ("group count zero", [Descriptor(COEF, bytes(64), 0x50000, 3, 0)], None),
        ("group past end", [coef(cfg.groups - 1, 2)], None),
        ("group before length", [Descriptor(COEF, bytes(64), 0x50000, cfg.groups, 1)], None),
        ("rate length", [Descriptor(RATE, rate_image(rng), 0x50000, length=504)], None),
        ("coef unpadded", [coef(4, 1, length=cfg.slots(degree) * 4)], None),
        ("coef live", [coef(1, 2)], None),
        ("length before live", [coef(0, 1, length=8)], None),
    ]
    for label, descs, faults in cases:
        descs = lay_out(descs, 0x50000)
        for d in descs:
            if label in ("source align", "type before align") and d.kind != RATE:
                d.source += 4
        await expect(bench, label, ANY_ERROR, descs, faults=faults)
    # misaligned descriptor base
    await expect(bench, "base align", E_ALIGN, lay_out([rate()], 0x50000), base=0x2010)


@cocotb.test()
async def test_data_errors(dut):
    """AXI errors with bursts outstanding, MAP_ENTRY, CRC, then a good list after each."""
    bench, cfg, rng = await setup(dut, SEED + 4)
    degree = min(2, cfg.max_degree)
    await good_load(bench, degree, [0, 1], (0, 2))
    big_beats = cfg.table_bytes(AIR) // 8

    def air():
        return Descriptor(AIR, air_image(cfg, rng), 0)

    cases = []
    cases.append(("axi mid air", lay_out([air()], 0x60000), {("data", 0): big_beats // 2}))
    cases.append(("axi first beat", lay_out([air()], 0x60000), {("data", 0): 0}))
    cases.append(("axi last beat", lay_out([air()], 0x60000), {("data", 0): big_beats - 1}))
    cases.append(("axi descriptor", lay_out([air(), air()], 0x60000), {("desc", 1): 2}))
    bad_map = bytearray(map_image(cfg, rng, [0, 1]))
    bad_map[cfg.pixels // 2 + 3] = cfg.groups
    if cfg.groups < 256:
        cases.append(("map entry", lay_out([Descriptor(MAP, bytes(bad_map), 0)], 0x60000), None))
    wrong = Descriptor(BAD, bad_image(cfg, rng), 0)
    wrong.crc = zlib.crc32(wrong.data) ^ 0x10
    cases.append(("crc", lay_out([Descriptor(RATE, rate_image(rng), 0), wrong], 0x60000), None))
    coef_wrong = Descriptor(COEF, coef_image(cfg, rng, degree, 3), 0, 4, 3)
    coef_wrong.crc = zlib.crc32(coef_wrong.data) ^ 1
    cases.append(("coef crc", lay_out([coef_wrong], 0x60000), None))
    for label, descs, faults in cases:
        bench.outstanding_at_error = []
        await expect(bench, label, ANY_ERROR, descs, degree=degree, faults=faults)
        if label == "axi mid air":
            assert max(bench.outstanding_at_error) > 1, "no other burst outstanding at the error"
        descs = lay_out([Descriptor(RATE, rate_image(rng), 0)], 0x70000)
        await expect(bench, label + ", next list", OK, descs, base=0x3000, degree=degree)
    # the groups whose CRC failed are no longer valid
    descs = lay_out([Descriptor(MAP, map_image(cfg, rng, [0, 5]), 0)], 0x70000)
    await expect(bench, "map to a failed group", E_INVALID, descs, base=0x3000, degree=degree)


@cocotb.test()
async def test_end_of_list(dut):
    """INCOMPLETE before the first commit, INVALID at a changed degree, empty lists."""
    bench, cfg, rng = await setup(dut, SEED + 5)
    degree = cfg.max_degree
    await expect(bench, "empty before commit", E_INCOMPLETE, [])
    descs = full_list(cfg, rng, 0x10000, degree, [0, 1], (0, 2))
    descs = [d for d in descs if d.kind != BAD]
    await expect(bench, "missing bad map", E_INCOMPLETE, descs)
    descs = full_list(cfg, rng, 0x10000, degree, [0, 1, 2], (0, 2))
    await expect(bench, "map to an unloaded group", E_INVALID, descs)
    await good_load(bench, degree, [0, 1], (0, 2))
    expected, _ = await expect(bench, "empty list", OK, [], commit=False)
    assert expected.tables == 0
    other = 1 if degree > 1 else 2
    await expect(bench, "empty list at another degree", E_INVALID, [], degree=other)
    descs = lay_out([Descriptor(COEF, coef_image(cfg, rng, other, 2), 0, 2, 2)], 0x20000)
    descs.append(Descriptor(MAP, map_image(cfg, rng, [2, 3]), 0))
    descs = lay_out(descs, 0x20000)
    await expect(bench, "new groups and map at another degree", OK, descs, degree=other, commit=False)


@cocotb.test()
async def test_quiesced(dut):
    """Quiesced reload of live groups, a verify-pass error, and LOST in the write pass."""
    bench, cfg, rng = await setup(dut, SEED + 6)
    degree = cfg.max_degree
    await good_load(bench, degree, [0, 1], (0, 2))
    descs = lay_out([Descriptor(COEF, coef_image(cfg, rng, degree, 2), 0, 0, 2)], 0x20000)
    await expect(bench, "live groups refused", E_LIVE, descs)
    _, got = await expect(bench, "quiesced reload", OK, descs, commit=False, quiesce=True)
    assert got["holds"] == 1
    wrong = Descriptor(COEF, coef_image(cfg, rng, degree, 2), 0, 0, 2)
    wrong.crc = zlib.crc32(wrong.data) ^ 4
    descs = lay_out([wrong], 0x20000)
    _, got = await expect(bench, "quiesced verify error", E_CRC, descs, quiesce=True)
    assert got["holds"] == 0
    # the memory changes between the passes, so the write pass fails its CRC
    good = Descriptor(COEF, coef_image(cfg, rng, degree, 2), 0, 0, 2)
    descs = lay_out([good], 0x20000)
    corrupted = bytearray(good.data)
    corrupted[16] ^= 0xFF
    seen = Descriptor(COEF, bytes(corrupted), good.source, 0, 2, crc=zlib.crc32(good.data))
    seen.degree = degree
    expected = Outcome(
        E_LOST, 0, writes=expected_writes(cfg, seen, None), lost=True, loaded=bench.model.loaded_bits()
    )

    def flip():
        bench.ram.write(good.source, bytes(corrupted))

    _, got = await bench.run_list(descs, 0x2000, degree, quiesce=True, on_hold=flip)
    bench.check(expected, got, "lost")
    assert got["holds"] == 1
    for g in (0, 1):
        bench.model.valid.pop(g, None)
    bench.calibrated = False

    # a full list is needed again, and the lost groups are invalid until reloaded
    descs = full_list(cfg, rng, 0x10000, degree, [0, 1], (2, 1))
    await expect(bench, "after lost", E_INVALID, descs)


def full_list_with_pileup(cfg, rng, source, degree, map_groups, coef_groups):
    descs = full_list(cfg, rng, source, degree, map_groups, coef_groups)
    descs.insert(rng.randrange(len(descs) + 1), Descriptor(PILEUP, pileup_image(cfg, rng), 0))
    return lay_out(descs, source)


def loaded(bench, kind, copy):
    return kind in bench.model.loaded[copy]


@cocotb.test()
async def test_pileup_image(dut):
    """PILEUP beats on the write bus: the shadow copy, {segment, b - 1} and the image data."""
    bench, cfg, rng = await setup(dut, SEED + 7)
    degree = cfg.max_degree
    descs = full_list_with_pileup(cfg, rng, 0x10000, degree, [0, 1, 2], (0, 3))
    await expect(bench, "first list with pileup", OK, descs, base=0x1000, pileup=True)
    assert bench.active_select >> SELECT_BIT[PILEUP] & 1
    # alone, from 24 bytes below a 4 KB boundary, into copy 0 with the mode off
    descs = [Descriptor(PILEUP, pileup_image(cfg, rng), 0x4_0000 - 24)]
    await expect(bench, "pileup into copy 0", OK, descs)
    # twice in one list with the mode on: the second image is the one left in the copy
    descs = lay_out([Descriptor(PILEUP, pileup_image(cfg, rng), 0) for _ in range(2)], 0x5_0000)
    await expect(bench, "pileup twice", OK, descs, pileup=True)
    # back to back with no memory latency
    bench.ram.latency = False
    bench.ram.ar_channel.set_pause_generator(None)
    bench.ram.r_channel.set_pause_generator(None)
    descs = lay_out([Descriptor(PILEUP, pileup_image(cfg, rng), 0), Descriptor(RATE, rate_image(rng), 0)], 0x6_0000)
    await expect(bench, "pileup back to back", OK, descs, pileup=True)


@cocotb.test()
async def test_loaded_bits(dut):
    """Loaded bits: cleared when the image read starts, set by a matching CRC, left clear by an abort."""
    bench, cfg, rng = await setup(dut, SEED + 8)
    degree = cfg.max_degree
    for n in range(2):
        descs = full_list_with_pileup(cfg, rng, 0x10000, degree, [0, 1], (2 * n, 2))
        await expect(bench, f"full list {n}", OK, descs, pileup=bool(n))
    assert all(loaded(bench, kind, copy) for kind in COPY_TABLES for copy in range(2))

    # a quiesced verify pass that fails writes nothing and clears no bit
    wrong = Descriptor(PILEUP, pileup_image(cfg, rng), 0)
    wrong.crc = zlib.crc32(wrong.data) ^ 0x100
    descs = lay_out([Descriptor(RATE, rate_image(rng), 0), wrong], 0x20000)
    _, got = await expect(bench, "quiesced verify error", E_CRC, descs, quiesce=True, pileup=True)
    assert got["holds"] == 0
    assert all(loaded(bench, kind, copy) for kind in COPY_TABLES for copy in range(2))

    # the write pass of a quiesced list clears and sets like a normal list
    descs = lay_out([Descriptor(RATE, rate_image(rng), 0), Descriptor(PILEUP, pileup_image(cfg, rng), 0)], 0x20000)
    descs.append(Descriptor(COEF, coef_image(cfg, rng, degree, 2), 0, 0, 2))
    descs = lay_out(descs, 0x20000)
    _, got = await expect(bench, "quiesced write pass", OK, descs, quiesce=True, pileup=True)
    assert got["holds"] == 1

    # aborted lists, with a good PILEUP in between so that each abort meets a loaded copy
    air_beats = cfg.table_bytes(AIR) // 8
    pileup_wrong = Descriptor(PILEUP, pileup_image(cfg, rng), 0)
    pileup_wrong.crc = zlib.crc32(pileup_wrong.data) ^ 1
    cases = [
        ("air axi mid image", [Descriptor(AIR, air_image(cfg, rng), 0)], {("data", 0): air_beats // 2}, E_AXI, True),
        ("pileup axi mid image", [Descriptor(PILEUP, pileup_image(cfg, rng), 0)], {("data", 0): 40}, E_AXI, True),
        ("rate axi first beat", [Descriptor(RATE, rate_image(rng), 0)], {("data", 0): 0}, E_AXI, True),
        ("pileup length", [Descriptor(PILEUP, bytes(cfg.table_bytes(PILEUP) + 8), 0)], None, E_LENGTH, False),
        ("pileup reload", [Descriptor(PILEUP, pileup_image(cfg, rng), 0)], None, OK, True),
        ("pileup crc", [pileup_wrong], None, E_CRC, True),
    ]
    if cfg.groups < 256:
        bad_map = bytearray(map_image(cfg, rng, [0, 1]))
        bad_map[cfg.pixels // 2 + 1] = cfg.groups
        cases.append(("map entry", [Descriptor(MAP, bytes(bad_map), 0)], None, E_MAP_ENTRY, True))
    for label, descs, faults, code, changes in cases:
        before = bench.model.loaded_bits()
        await expect(bench, label, code, lay_out(descs, 0x30000), faults=faults)
        after = bench.model.loaded_bits()
        dut._log.info("%s: loaded %#05x -> %#05x", label, before, after)
        assert (after != before) == changes, f"{label}: the case does not do what it means"

    # a good list sets them again
    descs = full_list_with_pileup(cfg, rng, 0x40000, degree, [0, 1], (4, 2))
    await expect(bench, "full list again", OK, descs)


@cocotb.test()
async def test_mode_table(dut):
    """MODE_TABLE at the end of a list with pile-up enabled and its PILEUP copy not loaded."""
    bench, cfg, rng = await setup(dut, SEED + 9)
    degree = cfg.max_degree

    def air():
        return lay_out([Descriptor(AIR, air_image(cfg, rng), 0)], 0x30000)

    # INCOMPLETE comes first
    descs = [d for d in full_list(cfg, rng, 0x10000, degree, [0, 1], (0, 2)) if d.kind != BAD]
    await expect(bench, "incomplete with pileup", E_INCOMPLETE, descs, pileup=True)

    # a first list without PILEUP and with the mode off commits
    descs = full_list(cfg, rng, 0x10000, degree, [0, 1], (0, 2))
    await expect(bench, "first list, mode off", OK, descs)

    # the mode on without a loaded copy is refused, with INDEX = DESC_COUNT
    _, got = await expect(bench, "air with pileup", E_MODE_TABLE, air(), pileup=True)
    assert got["index"] == 1
    await expect(bench, "empty with pileup", E_MODE_TABLE, [], pileup=True)
    descs = lay_out([Descriptor(COEF, coef_image(cfg, rng, degree, 2), 0, 2, 2)], 0x20000)
    _, got = await expect(bench, "quiesced verify, no pileup", E_MODE_TABLE, descs, quiesce=True, pileup=True)
    assert got["holds"] == 0

    # INVALID comes before MODE_TABLE
    descs = lay_out([Descriptor(MAP, map_image(cfg, rng, [0, 5]), 0)], 0x30000)
    await expect(bench, "invalid with pileup", E_INVALID, descs, pileup=True)

    # a PILEUP whose CRC fails is no load
    wrong = Descriptor(PILEUP, pileup_image(cfg, rng), 0)
    wrong.crc = zlib.crc32(wrong.data) ^ 2
    await expect(bench, "pileup crc", E_CRC, lay_out([wrong], 0x30000), pileup=True)
    await expect(bench, "air with pileup after crc", E_MODE_TABLE, air(), pileup=True)

    # a good PILEUP in a list that aborts later loads the copy that is not selected, which
    # does not help a list that leaves the select as it is
    wrong = Descriptor(AIR, air_image(cfg, rng), 0)
    wrong.crc = zlib.crc32(wrong.data) ^ 8
    descs = lay_out([Descriptor(PILEUP, pileup_image(cfg, rng), 0), wrong], 0x30000)
    await expect(bench, "pileup then air crc", E_CRC, descs, pileup=True)
    assert loaded(bench, PILEUP, 1) and not loaded(bench, PILEUP, 0)
    await expect(bench, "empty with pileup, other copy loaded", E_MODE_TABLE, [], pileup=True)

    # a quiesced list whose verify pass matched a PILEUP CRC counts it as loaded
    descs = [Descriptor(COEF, coef_image(cfg, rng, degree, 2), 0, 0, 2)]
    descs.append(Descriptor(PILEUP, pileup_image(cfg, rng), 0))
    _, got = await expect(bench, "quiesced with pileup", OK, lay_out(descs, 0x20000), quiesce=True, pileup=True)
    assert got["holds"] == 1

    # the active copy is loaded now, so lists without PILEUP pass
    await expect(bench, "air with pileup, copy loaded", OK, air(), pileup=True)
    await expect(bench, "empty with pileup, copy loaded", OK, [], pileup=True)

    # an aborted PILEUP leaves the other copy not loaded, and a list that would select it is refused
    await expect(
        bench,
        "pileup aborted",
        E_AXI,
        lay_out([Descriptor(PILEUP, pileup_image(cfg, rng), 0)], 0x30000),
        faults={("data", 0): 3},
        pileup=True,
    )
    await expect(bench, "empty with pileup, active copy", OK, [], pileup=True)

    # loading PILEUP with the mode off is allowed, and the mode may then be enabled alone
    await expect(bench, "pileup, mode off", OK, lay_out([Descriptor(PILEUP, pileup_image(cfg, rng), 0)], 0x30000))
    await expect(bench, "enable pileup", OK, [], pileup=True)

    # the copy left behind by the aborted list is the one a PILEUP list now writes
    descs = lay_out([Descriptor(PILEUP, pileup_image(cfg, rng), 0), Descriptor(BAD, bad_image(cfg, rng), 0)], 0x30000)
    await expect(bench, "pileup and bad with pileup", OK, descs, pileup=True)
    # a mode-off commit after a refused one
    await expect(bench, "air without pileup", OK, air())


@cocotb.test()
async def test_binning_tables(dut):
    """MODE_TABLE for a list that changes MODES.BINNING without loading both AIR and MAP."""
    bench, cfg, rng = await setup(dut, SEED + 10)
    degree = cfg.max_degree

    def tables(*kinds):
        images = {
            RATE: lambda: rate_image(rng),
            AIR: lambda: air_image(cfg, rng),
            BAD: lambda: bad_image(cfg, rng),
            MAP: lambda: map_image(cfg, rng, [0, 1]),
        }
        return lay_out([Descriptor(kind, images[kind](), 0) for kind in kinds], 0x30000)

    # the first list loads every table, so it may set BINNING
    descs = full_list(cfg, rng, 0x10000, degree, [0, 1], (0, 2))
    await expect(bench, "first list, binning on", OK, descs, binning=True)
    assert bench.active_binning

    # turning binning off needs both AIR and MAP, and the refusal reports INDEX = DESC_COUNT
    refusals = [
        ("air only", (AIR,)),
        ("map only", (MAP,)),
        ("neither", (RATE, BAD)),
        ("empty", ()),
        ("air, bad and rate", (AIR, BAD, RATE)),
    ]
    for label, kinds in refusals:
        select_before = bench.active_select
        _, got = await expect(bench, f"binning off, {label}", E_MODE_TABLE, tables(*kinds), binning=False)
        assert got["index"] == len(kinds), f"{label}: index {got['index']}"
        assert got["error"] == 1 and got["done"] == 0
        assert bench.active_binning and bench.active_select == select_before

    # with both it commits, in either order and with other tables beside them
    await expect(bench, "binning off, map and air", OK, tables(MAP, AIR), binning=False)
    assert not bench.active_binning
    await expect(bench, "binning on, air, rate and map", OK, tables(AIR, RATE, MAP), binning=True)
    assert bench.active_binning

    # a list that keeps the enable needs neither
    await expect(bench, "binning kept, rate", OK, tables(RATE), binning=True)
    await expect(bench, "binning kept, empty", OK, [], binning=True)
    await expect(bench, "binning kept, air", OK, tables(AIR))
    await expect(bench, "binning off, map only", E_MODE_TABLE, tables(MAP), binning=False)

    # an AIR whose CRC fails aborts the list before the end-of-list checks
    wrong = Descriptor(AIR, air_image(cfg, rng), 0)
    wrong.crc = zlib.crc32(wrong.data) ^ 4
    descs = lay_out([Descriptor(MAP, map_image(cfg, rng, [0, 1]), 0), wrong], 0x30000)
    await expect(bench, "binning off, air crc", E_CRC, descs, binning=False)

    # both reasons at once give one MODE_TABLE, and each alone gives it too
    assert not loaded(bench, PILEUP, 0) and not loaded(bench, PILEUP, 1)
    _, got = await expect(bench, "both reasons", E_MODE_TABLE, tables(RATE), binning=False, pileup=True)
    assert got["index"] == 1
    await expect(bench, "pileup reason only", E_MODE_TABLE, tables(MAP, AIR), binning=False, pileup=True)
    await expect(bench, "binning reason only", E_MODE_TABLE, tables(RATE), binning=False)
    assert bench.active_binning

    # A quiesced list counts AIR and MAP that matched their CRC in the verify pass. Without
    # them it is refused there, before the hold.
    coef = Descriptor(COEF, coef_image(cfg, rng, degree, 2), 0, 0, 2)
    _, got = await expect(bench, "quiesced, air only", E_MODE_TABLE, lay_out([coef, *tables(AIR)], 0x20000),
                          quiesce=True, binning=False)
    assert got["holds"] == 0 and got["index"] == 2
    descs = lay_out([tables(AIR)[0], coef, tables(MAP)[0]], 0x20000)
    _, got = await expect(bench, "quiesced, air and map", OK, descs, quiesce=True, binning=False)
    assert got["holds"] == 1
    assert not bench.active_binning
