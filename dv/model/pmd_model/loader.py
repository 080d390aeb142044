"""Descriptor lists: decoding, checks in the specified order and table writes."""

import struct
import zlib
from dataclasses import dataclass, field

from .arith import MODE_BINNING, MODE_PILEUP, sign_extend

# TABLE TYPES
RATE = 0
AIR = 1
BAD = 2
MAP = 3
COEF = 4
PILEUP = 5
COPY_TABLES = (RATE, AIR, BAD, MAP)  # the tables that a list must load while uncalibrated
SELECT_TABLES = COPY_TABLES + (PILEUP,)  # the tables kept in two copies

# ERROR CODES
OK = 0
ERR_AXI = 1
ERR_CRC = 2
ERR_TYPE = 3
ERR_ALIGN = 4
ERR_LENGTH = 5
ERR_GROUP = 6
ERR_LIVE = 7
ERR_INVALID = 8
ERR_INCOMPLETE = 9
ERR_MAP_ENTRY = 10
ERR_LOST = 11
ERR_MODE_TABLE = 12

ERROR_NAMES = {
    OK: "OK", ERR_AXI: "AXI", ERR_CRC: "CRC", ERR_TYPE: "TYPE", ERR_ALIGN: "ALIGN",
    ERR_LENGTH: "LENGTH", ERR_GROUP: "GROUP", ERR_LIVE: "LIVE", ERR_INVALID: "INVALID",
    ERR_INCOMPLETE: "INCOMPLETE", ERR_MAP_ENTRY: "MAP_ENTRY", ERR_LOST: "LOST",
    ERR_MODE_TABLE: "MODE_TABLE",
}

DESCRIPTOR_BYTES = 32
BEAT_BYTES = 8


@dataclass(frozen=True)
class Params:
    """Staging parameters captured by a list and committed with it."""

    degree: int = 1
    flux_ref: int = 1
    starve_min: int = 1
    sat_level: int = 0xFFFF
    rate_shift: int = 12
    x_max: int = 0xFFFF
    out_shift: tuple = (8, 8, 8)
    modes: int = 0
    edge_gain: tuple = ()  # signed Q1.15, one a bin
    corner_gain: tuple = ()
    drift_left: int = 0  # DRIFT.LEFT, reference columns at the start of a row
    drift_right: int = 0  # DRIFT.RIGHT, at the end
    drift_shift: int = 0  # DRIFT.SHIFT


@dataclass(frozen=True)
class EpochRecord:
    """Copy selects indexed by table type, group mask of the map, parameters and whether the
    commit's list loaded AIR, which clears the drift estimates."""

    select: tuple = (0,) * (PILEUP + 1)
    mask: frozenset = frozenset()
    params: Params = None
    loaded_air: bool = False  # the list of the commit loaded an AIR table


@dataclass
class ListResult:
    code: int = OK
    index: int = 0
    loaded: set = field(default_factory=set)
    mask: frozenset = None  # group mask of a loaded MAP
    beats: int = 0  # read beats that the block must have received to reach this outcome

    @property
    def ok(self):
        return self.code == OK

    def __str__(self):
        return f"{ERROR_NAMES[self.code]}@{self.index}"


class Tables:
    """Calibration memories: two copies of RATE, AIR, BAD, MAP and PILEUP, one coefficient store."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.rate = [[(0, 0, 0)] * 32 for _ in range(2)]
        self.air = [[[0] * cfg.BINS for _ in range(cfg.PIXELS_MAX)] for _ in range(2)]
        self.bad = [[False] * cfg.PIXELS_MAX for _ in range(2)]
        self.map = [[0] * cfg.PIXELS_MAX for _ in range(2)]
        self.pileup = [[[(0, 0)] * (cfg.BINS - 1) for _ in range(32)] for _ in range(2)]
        self.coef = [[0] * (cfg.rows * cfg.LANES) for _ in range(cfg.GROUPS)]
        self.clear_valid()
        self.clear_loaded()

    def clear_valid(self):
        self.valid = [False] * self.cfg.GROUPS
        self.valid_degree = [0] * self.cfg.GROUPS

    def clear_loaded(self):
        """Reset state of the loaded bits, indexed [copy][table type]."""
        self.loaded = [[False] * (PILEUP + 1) for _ in range(2)]

    def set_loaded(self, copy, kind, value):
        self.loaded[copy][kind] = value

    def loaded_register(self):
        """(LOADED value, mask of the bits that the model predicts: all of them)."""
        value = 0
        for copy in range(2):
            for kind in SELECT_TABLES:
                value |= int(self.loaded[copy][kind]) << (8 * copy + kind)
        return value, 0xFFFFFFFF


# IMAGE DECODING
def decode_rate(data):
    table = []
    for s in range(32):
        g0, g1, g2, _ = struct.unpack_from("<4I", data, 16 * s)
        table.append(tuple(sign_extend(g, 24) for g in (g0, g1, g2)))
    return table


def decode_pileup(cfg, data):
    spills = cfg.BINS - 1
    words = struct.unpack(f"<{64 * spills}I", data)
    pairs = [(sign_extend(words[2 * n], 24), sign_extend(words[2 * n + 1], 24))
             for n in range(32 * spills)]
    return [pairs[s * spills:(s + 1) * spills] for s in range(32)]


def decode_air(cfg, data):
    stride = 8 * cfg.air_words
    entries = []
    for p in range(cfg.PIXELS_MAX):
        entry = []
        for b in range(cfg.BINS):
            word = int.from_bytes(data[p * stride + 8 * (b // 4): p * stride + 8 * (b // 4) + 8], "little")
            entry.append((word >> (16 * (b % 4))) & 0xFFFF)
        entries.append(entry)
    return entries


def decode_bad(cfg, data):
    return [bool((data[p >> 3] >> (p & 7)) & 1) for p in range(cfg.PIXELS_MAX)]


def decode_coef(data):
    return [sign_extend(w, 24) for w in struct.unpack(f"<{len(data) // 4}I", data)]


def map_mask(groups):
    return frozenset(groups)


# LIST EXECUTION
def run_list(cfg, tables, read, resp_error, base, count, params, active, calibrated,
             write, check_live, addr_w=32):
    """Run one pass of a list.

    read(addr, length) -> bytes reads the AXI memory; resp_error(addr) -> bool says whether
    the 8-byte beat at addr returns an error response.  With write False nothing is stored
    and the group valid bits are projected instead (verify pass).  Returns a ListResult.
    """
    addr_mask = (1 << addr_w) - 1
    valid = tables.valid if write else list(tables.valid)
    valid_degree = tables.valid_degree if write else list(tables.valid_degree)
    result = ListResult()
    copy = {t: 1 - active.select[t] for t in SELECT_TABLES}
    degree = params.degree

    def beat_error(addr, length):
        return any(resp_error(addr + k) for k in range(0, length, BEAT_BYTES))

    def fail(code, index, beats=None):
        result.code, result.index = code, index
        if beats is not None:
            result.beats = beats
        return result

    if count and base % DESCRIPTOR_BYTES:
        return fail(ERR_ALIGN, 0)

    # result.beats counts the beats of every descriptor and image that passed
    for i in range(count):
        desc_addr = (base + DESCRIPTOR_BYTES * i) & addr_mask
        for beat in range(DESCRIPTOR_BYTES // BEAT_BYTES):
            if beat_error(desc_addr + BEAT_BYTES * beat, BEAT_BYTES):
                return fail(ERR_AXI, i, result.beats + beat + 1)
        result.beats += DESCRIPTOR_BYTES // BEAT_BYTES
        words = struct.unpack("<8I", read(desc_addr, DESCRIPTOR_BYTES))
        kind = words[0] & 0x7
        first = (words[0] >> 8) & 0xFF
        group_count = (words[0] >> 16) & 0xFF
        length = words[1]
        source = (words[2] | (words[3] << 32)) & addr_mask
        crc = words[4]

        # descriptor checks
        if kind > PILEUP or (words[0] >> 3) & 0x1F or words[0] >> 24:
            return fail(ERR_TYPE, i)
        if source % BEAT_BYTES:
            return fail(ERR_ALIGN, i)
        if kind == COEF and (group_count == 0 or first + group_count > cfg.GROUPS):
            return fail(ERR_GROUP, i)
        if length != cfg.image_bytes(kind, degree, group_count):
            return fail(ERR_LENGTH, i)
        groups = range(first, first + group_count) if kind == COEF else range(0)
        if check_live and any(g in active.mask for g in groups):
            return fail(ERR_LIVE, i)

        # data beats
        for g in groups:
            valid[g] = False
        data = bytes(read(source, length))
        failure = None
        for beat in range(0, length, BEAT_BYTES):
            if resp_error((source + beat) & addr_mask):
                failure = (ERR_AXI, beat // BEAT_BYTES)
                break
            if kind == MAP and any(v >= cfg.GROUPS for v in data[beat: beat + BEAT_BYTES]):
                failure = (ERR_MAP_ENTRY, beat // BEAT_BYTES)
                break
        good_crc = failure is None and zlib.crc32(data) & 0xFFFFFFFF == crc
        # the copy's loaded bit clears as the image read starts and sets on a matching CRC
        if write and kind in SELECT_TABLES:
            tables.set_loaded(copy[kind], kind, good_crc)
        if failure is not None:
            return fail(failure[0], i, result.beats + failure[1] + 1)
        result.beats += length // BEAT_BYTES
        if not good_crc:
            return fail(ERR_CRC, i)

        # table contents
        if kind == COEF:
            stride = cfg.rounds(degree) * cfg.LANES
            values = decode_coef(data)
            for n, g in enumerate(groups):
                if write:
                    tables.coef[g][:stride] = values[n * stride:(n + 1) * stride]
                valid[g] = True
                valid_degree[g] = degree
        elif kind == MAP:
            result.mask = map_mask(data)
            if write:
                tables.map[copy[MAP]] = list(data)
        elif write:
            if kind == RATE:
                tables.rate[copy[RATE]] = decode_rate(data)
            elif kind == AIR:
                tables.air[copy[AIR]] = decode_air(cfg, data)
            elif kind == PILEUP:
                tables.pileup[copy[PILEUP]] = decode_pileup(cfg, data)
            else:
                tables.bad[copy[BAD]] = decode_bad(cfg, data)
        result.loaded.add(kind)

    # end of list
    if not calibrated and not set(COPY_TABLES) <= result.loaded:
        return fail(ERR_INCOMPLETE, count)
    mask = result.mask if result.mask is not None else active.mask
    if any(not valid[g] or valid_degree[g] != degree for g in mask):
        return fail(ERR_INVALID, count)
    # A PILEUP descriptor that matched its CRC has loaded the copy, or in a verify pass would.
    pileup_loaded = PILEUP in result.loaded or tables.loaded[active.select[PILEUP]][PILEUP]
    if params.modes >> MODE_PILEUP & 1 and not pileup_loaded:
        return fail(ERR_MODE_TABLE, count)
    # AIR and MAP change layout with the binning enable, so a change must reload both.
    active_modes = active.params.modes if active.params is not None else 0
    binning_changed = (params.modes ^ active_modes) >> MODE_BINNING & 1
    if binning_changed and not {AIR, MAP} <= result.loaded:
        return fail(ERR_MODE_TABLE, count)
    return result


def next_record(active, result, params):
    """The epoch record a good list commits."""
    select = tuple(s ^ (1 if t in SELECT_TABLES and t in result.loaded else 0)
                   for t, s in enumerate(active.select))
    mask = result.mask if result.mask is not None else active.mask
    return EpochRecord(select=select, mask=mask, params=params, loaded_air=AIR in result.loaded)
