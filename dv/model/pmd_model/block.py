"""Transaction-level model of the whole block, driven by port-level events."""

from collections import deque
from dataclasses import dataclass
from typing import NamedTuple

from . import arith
from .arith import (FLAG_CLIPPED, FLAG_PADDED, FLAG_QUALITY_MASK, FLAG_RANGE, FLAG_SATURATED,
                    FLAG_STARVED, MODE_BINNING, MODE_CHARGE_SHARING, MODE_COMPRESS, MODE_DRIFT,
                    MODE_PILEUP, PAD_FLAGS, SUM_COMPRESSED, SUM_FLUX_FAULT, SUM_NEW_CALIBRATION,
                    SUM_OVERLONG, SUM_PIXEL_FLAGS, SUM_ROW_WIDE, SUM_SEQ_GAP, SUM_TRUNCATED)
from .compress import ViewEncoder
from .config import Config
from .loader import (AIR, BAD, ERR_LOST, MAP, PILEUP, RATE, EpochRecord, ListResult, Params,
                     Tables, next_record, run_list)
from .timing import LoaderTiming

# INTERRUPT BITS
IRQ_LOAD_DONE = 0
IRQ_LOAD_ERROR = 1
IRQ_COMMIT_DONE = 2
IRQ_TRUNCATED = 3
IRQ_OVERLONG = 4
IRQ_ORPHAN = 5
IRQ_SEQ_GAP = 6
IRQ_FLUX_FAULT = 7
IRQ_ROW_WIDE = 8
IRQ_BITS = 0x1FF

# REGISTER OFFSETS
REG_ID = 0x000
REG_BUILD0 = 0x004
REG_BUILD1 = 0x008
REG_BUILD2 = 0x00C
REG_CTRL = 0x010
REG_STATUS = 0x014
REG_IRQ_STATUS = 0x018
REG_IRQ_ENABLE = 0x01C
REG_PIXELS_PER_VIEW = 0x020
REG_ROW_PIXELS = 0x024
REG_VIEW_CLOSE_TIMEOUT = 0x028
REG_DEGREE = 0x040
REG_FLUX_REF = 0x044
REG_STARVE_MIN = 0x048
REG_SAT_LEVEL = 0x04C
REG_RATE_SHIFT = 0x050
REG_X_MAX = 0x054
REG_MODES = 0x058
REG_DRIFT = 0x05C
REG_OUT_SHIFT = 0x060
REG_ACTIVE_DEGREE = 0x080
REG_ACTIVE_MODES = 0x084
REG_EDGE_GAIN = 0x0A0
REG_CORNER_GAIN = 0x0C0
REG_DESC_BASE_LO = 0x100
REG_DESC_BASE_HI = 0x104
REG_DESC_COUNT = 0x108
REG_LOAD_CTRL = 0x10C
REG_LOAD_STATUS = 0x110
REG_LOADED = 0x114
REG_VIEW_COUNT = 0x200
REG_ORPHAN_COUNT = 0x204
REG_CUT_COUNT = 0x208
REG_GAP_COUNT = 0x20C
REG_TRUNC_COUNT = 0x210
REG_PIXEL_COUNT = 0x214
REG_STAT_VIEW = 0x300
REG_STAT_SUMMARY = 0x304
REG_STAT_FLAG_COUNT = 0x310
REG_STAT_MIN = 0x340
REG_STAT_MAX = 0x360
REG_DRIFT_OFFSET = 0x380
REG_DRIFT_ESTIMATE = 0x3A0
REG_COMPRESS_VIEW = 0x3C0
REG_COMPRESS_LENGTH = 0x3C4
ESTIMATE_READ_SHIFT = 11  # DRIFT_ESTIMATE shows d_b[42:11]

ID_VALUE = 0x504D4401
WORD = 0xFFFFFFFF
STATUS_VIEW_ACTIVE = 1 << 2
STATUS_IN_FLIGHT = 1 << 3
STATUS_HOLD = 1 << 4
LOAD_BUSY = 1 << 0
LOAD_PENDING = 1 << 1
LOAD_HOLDING = 1 << 2

# FLIGHT STATES
NONE_IN_FLIGHT = 0
MAYBE_IN_FLIGHT = 1  # only compressed pixels inside their exit window
IN_FLIGHT = 2


class ModelError(Exception):
    """The block did something that the specification does not allow."""


class OutBeat(NamedTuple):
    tdata: int
    tlast: bool
    info: dict  # what the beat is: kind, view, index, x, group, results, epoch


class RegRead(NamedTuple):
    data: int
    mask: int  # bits that the model predicts
    pslverr: bool


@dataclass
class _Pixel:
    index: int
    padded: bool
    bad: bool = False
    row_end: bool = False
    x: list = None
    flags: int = 0
    left: list = None
    good: int = None  # good members of a block, None for a pixel
    log_input: list = None  # t of a block
    absorbed: int = None  # pixels of the view that a block takes out of the in-flight count
    levels: list = None  # v per bin, None for a starved bin
    reference: bool = False  # in a reference column of a view with drift tracking
    updates: list = None  # bins whose estimate it updated


@dataclass
class _View:
    number: int
    ppv: int
    row_pixels: int
    epoch: int
    record: EpochRecord
    summary: int = 0
    flux: int = 1
    norm: int = 0
    received: int = 0
    accepted: int = 0
    pixel_flags: int = 0
    row_left: list = None
    waiting: _Pixel = None
    open: bool = True
    flux_pending: bool = False
    sharing: bool = False  # charge sharing in effect
    binning: bool = False  # 2x2 binning in effect
    rate: list = None  # per index: (corrected, starved, saturated), None for a pad
    counts: list = None  # per index: corrected counts, zero for a pad
    usable: list = None  # per index: neither bad nor a pad
    held: deque = None  # indices accepted and not yet released by the neighbour window
    blocks_formed: int = 0
    members_formed: int = 0  # pixels of the view absorbed by formed blocks
    drift: bool = False  # drift tracking in effect
    clears: bool = False  # a commit that loaded AIR took effect since the header before
    started: bool = False  # the first pixel has cleared and copied
    offsets: tuple = None  # o_b subtracted by the view, zeros without drift tracking
    compress: bool = False  # sent as a compressed bitstream
    encoder: ViewEncoder = None
    plain: list = None  # plain pixel beats of a compressed view
    row_ends: list = None
    data: list = None  # its data beats so far
    stream: int = 0  # serial number of the compressed view

    @property
    def active(self):
        return self.flux_pending or self.accepted < self.ppv

    @property
    def out_row(self):
        """Beats a row of the output geometry."""
        return -(-self.row_pixels // 2) if self.binning else self.row_pixels

    @property
    def out_count(self):
        """Pixel beats that the view yields."""
        if not self.binning:
            return self.ppv
        _, _, block_columns, block_rows = arith.block_geometry(self.ppv, self.row_pixels)
        return block_columns * block_rows

    @property
    def holding(self):
        """Some accepted pixel has not reached the output queue yet."""
        if self.binning:
            return self.members_formed < self.accepted or self.waiting is not None
        return self.waiting is not None or bool(self.held)


def offset_word(offset):
    """DRIFT_OFFSET[b] of an offset o_b: sign-extended to 32 bits."""
    return offset & WORD


def estimate_word(estimate):
    """DRIFT_ESTIMATE[b] of an estimate d_b: d_b >>> 11, its bits [42:11]."""
    return (estimate >> ESTIMATE_READ_SHIFT) & WORD


class DriftHistory:
    """Drift state of the block in the order the block changes it.

    A read of DRIFT_ESTIMATE or DRIFT_OFFSET while pixels are in flight returns whatever the
    block held in its first access cycle, which the model does not time. The history keeps
    every value that the registers can have held since the last reset:

    ``estimates[b]``
        the values of d_b, the reset value 0 first, then one entry after every update of bin
        b and after every clear, in the order the block applies them.
    ``offsets``
        ``(view, (o_0, ..., o_BINS-1))``, the reset value ``(None, zeros)`` first, then one
        entry for every view that copied, in view order. ``view`` is the view number.
    ``clears``
        the view numbers of the views that cleared, in order.
    ``updates``
        ``(b, d_b)`` of every update, in order, for a test that counts them.

    The model appends to the history as it predicts pixels, which is no later than the block
    applies them, so at any read the block's value is one of the entries. :class:`DriftReads`
    does that check for a sequence of reads. A reset starts a new history object.
    """

    def __init__(self, bins):
        self.estimates = [[0] for _ in range(bins)]
        self.offsets = [(None, (0,) * bins)]
        self.clears = []
        self.updates = []

    def update(self, b, estimate):
        self.estimates[b].append(estimate)
        self.updates.append((b, estimate))

    def clear(self, view, estimates):
        for b, estimate in enumerate(estimates):
            self.estimates[b].append(estimate)
        self.clears.append(view)

    def copy(self, view, offsets):
        self.offsets.append((view, tuple(offsets)))

    def estimate_words(self, b):
        return [estimate_word(d) for d in self.estimates[b]]

    def offset_words(self, b):
        return [offset_word(entry[1][b]) for entry in self.offsets]


class DriftReads:
    """Checks APB reads of DRIFT_OFFSET and DRIFT_ESTIMATE against a model's drift history.

    Call :meth:`check` at the place of the read in the event order, where ``model.apb_read``
    would be called: after the beats accepted up to the read's first access cycle. The read
    must equal the register word of some entry of its sequence at or after the entry that the
    previous read of the same register matched, so successive reads never go backwards. With
    no pixel in flight it must equal the model's current value. A reset of the model restarts
    every sequence. ``check`` returns None for a good read and a message otherwise, and
    ``matched`` counts the reads that fell strictly inside a sequence (behind its last entry).
    """

    def __init__(self, model):
        self.model = model
        self.history = None
        self.positions = {}
        self.matched = 0

    def check(self, addr, data):
        model = self.model
        bins = model.cfg.BINS
        addr &= 0xFFC
        if model.drift_history is not self.history:
            self.history = model.drift_history
            self.positions = {}
        if REG_DRIFT_OFFSET <= addr < REG_DRIFT_OFFSET + 4 * bins:
            b = (addr - REG_DRIFT_OFFSET) // 4
            values = [entry[1][b] for entry in self.history.offsets]  # one entry a view
            word = offset_word
            current = offset_word(model.offsets[b])
            name = f"DRIFT_OFFSET[{b}]"
        elif REG_DRIFT_ESTIMATE <= addr < REG_DRIFT_ESTIMATE + 4 * bins:
            b = (addr - REG_DRIFT_ESTIMATE) // 4
            values = self.history.estimates[b]
            word = estimate_word
            current = estimate_word(model.estimates[b])
            name = f"DRIFT_ESTIMATE[{b}]"
        else:
            return f"0x{addr:03x} is no drift status register"
        data &= WORD
        if not model.in_flight and data != current:
            return f"{name} read 0x{data:08x} with no pixel in flight, model 0x{current:08x}"

        # the earliest match at or after the last one, scanning only the entries since
        start = self.positions.get(addr, 0)
        for position in range(start, len(values)):
            if word(values[position]) == data:
                self.positions[addr] = position
                self.matched += position < len(values) - 1
                return None
        seen = [hex(word(v)) for v in values[max(start, len(values) - 4):]]
        return (f"{name} read 0x{data:08x} is no value of its sequence from entry {start} of "
                f"{len(values)} (last values {seen})")


class Model:
    """Reference model of pmd_top; see the package docstring for its use.

    read(addr, length) -> bytes reads the calibration memory as the block's AXI master
    would; resp_error(addr) -> bool marks 8-byte beats answered with an error response.
    With strict set, a rule broken by the block raises ModelError at once; either way
    it is recorded in ``errors``.
    """

    def __init__(self, cfg=None, read=None, resp_error=None, addr_w=32, strict=True):
        self.cfg = cfg or Config()
        self.read = read or (lambda addr, length: bytes(length))
        self.resp_error = resp_error or (lambda addr: False)
        self.addr_w = addr_w
        self.strict = strict
        self.tables = Tables(self.cfg)
        self.errors = []
        self.edge = None  # clock edge of the events being reported, once clock() is used
        self.reset()

    # RESET
    def reset(self):
        """rst_ni pulse: every control state clears, memory contents stay."""
        cfg = self.cfg
        self.regs = {
            REG_CTRL: 0, REG_IRQ_ENABLE: 0, REG_PIXELS_PER_VIEW: cfg.PIXELS_MAX,
            REG_ROW_PIXELS: min(64, cfg.PIXELS_MAX), REG_VIEW_CLOSE_TIMEOUT: 0x010000,
            REG_DEGREE: 1, REG_FLUX_REF: 1, REG_STARVE_MIN: 1, REG_SAT_LEVEL: 0xFFFF,
            REG_RATE_SHIFT: 12, REG_X_MAX: 0xFFFF, REG_MODES: 0, REG_DRIFT: 0, REG_DESC_BASE_LO: 0,
            REG_DESC_BASE_HI: 0, REG_DESC_COUNT: 0, REG_LOAD_CTRL: 0,
        }
        for m in range(cfg.MATERIALS):
            self.regs[REG_OUT_SHIFT + 4 * m] = 8
        for b in range(cfg.BINS):
            self.regs[REG_EDGE_GAIN + 4 * b] = 0
            self.regs[REG_CORNER_GAIN + 4 * b] = 0
        self.irq_status = 0
        self.edge_events = 0  # IRQ_STATUS bits raised by events of the current edge
        self.previous_events = 0  # and of the edge before it
        self.counters = {r: 0 for r in (REG_VIEW_COUNT, REG_ORPHAN_COUNT, REG_CUT_COUNT,
                                         REG_GAP_COUNT, REG_TRUNC_COUNT, REG_PIXEL_COUNT)}
        self.stat = {"view": 0, "summary": 0, "flags": [0] * 7,
                     "min": [0] * cfg.MATERIALS, "max": [0] * cfg.MATERIALS}
        self._accumulators_restart()
        self.compress_view = 0
        self.compress_length = 0

        # epochs and loader
        self.epoch = 0
        self.records = [EpochRecord(), EpochRecord()]
        self.calibrated = False
        self.tables.clear_valid()
        self.tables.clear_loaded()
        self.request = False
        self.pending = None  # record of a list that ended well and waits to commit
        self.quiesce = None  # captured quiesced list between its verify and write passes
        self.list_ended = False
        self.commit_deferred = False
        self.load_result = ListResult()
        self.lists = []  # (quiesce, ListResult) of every list run since reset
        self.timing = LoaderTiming(self._judge_write_pass)

        # drift tracking
        self.estimates = [0] * cfg.BINS
        self.offsets = (0,) * cfg.BINS
        self.air_committed = False  # a commit loaded AIR since the last header
        self.drift_history = DriftHistory(cfg.BINS)

        # streams
        self.view = None
        self.previous_view = None
        self.new_calibration = False
        self.idle = 0
        self.expected = deque()
        self.actual = deque()
        self.offers = deque()  # offered beats that the model has not predicted yet
        self.offered = 0  # beats at the head of expected that have been offered
        self.compressed_views = []

        # in-flight accounting per epoch
        self.plain_flight = [0, 0]  # plain pixel beats not yet offered
        self.coding = deque()  # (stream, epoch, data beat) of compressed pixels maybe not yet taken
        self.streams = 0  # compressed views begun, which tells apart views of one number
        self.coding_flight = [0, 0]
        self.drain_edges = [None, None]  # earliest edge at which the last pixel so far can leave
        self.captures = []  # one record a list capture, see _try_start
        # Short views closed here that the block may still be padding: their TRUNCATED event
        # and count are raised only after the pads, which the model does not time.
        self.truncations_unsettled = deque()

    # REGISTERS
    def _fields(self):
        """Writable registers: offset -> (field mask, lowest, highest field value)."""
        cfg = self.cfg
        word = (WORD, 0, WORD)
        fields = {
            REG_CTRL: (0x1, 0, 1), REG_IRQ_STATUS: (IRQ_BITS, 0, IRQ_BITS),
            REG_IRQ_ENABLE: (IRQ_BITS, 0, IRQ_BITS),
            REG_PIXELS_PER_VIEW: (0xFFFF, 1, cfg.PIXELS_MAX),
            REG_ROW_PIXELS: (0xFFFF, 1, cfg.PIXELS_MAX),
            REG_VIEW_CLOSE_TIMEOUT: (0xFFFFFF, 1, 0xFFFFFF),
            REG_DEGREE: (0x7, 1, cfg.MAX_DEGREE), REG_FLUX_REF: (WORD, 1, WORD),
            REG_STARVE_MIN: (0xFFFF, 0, 0xFFFF), REG_SAT_LEVEL: (0xFFFF, 0, 0xFFFF),
            REG_RATE_SHIFT: (0x1F, 0, 16), REG_X_MAX: (0xFFFF, 0, 0xFFFF), REG_MODES: (0x1F, 0, 31),
            REG_DRIFT: (0x0F0F0F, 0, 0x0F0F0F),
            REG_DESC_BASE_LO: word, REG_DESC_BASE_HI: word, REG_DESC_COUNT: (0xFF, 0, 0xFF),
            REG_LOAD_CTRL: (0x3, 0, 3),
        }
        for m in range(cfg.MATERIALS):
            fields[REG_OUT_SHIFT + 4 * m] = (0xF, 0, 15)
        for b in range(cfg.BINS):
            fields[REG_EDGE_GAIN + 4 * b] = (0xFFFF, 0, 0xFFFF)
            fields[REG_CORNER_GAIN + 4 * b] = (0xFFFF, 0, 0xFFFF)
        return fields

    def apb_write(self, addr, data, strb=0xF):
        """One APB write; returns the expected PSLVERR.

        PSTRB merges the written bytes into the register's current value, bits outside
        its fields are dropped, and a field value out of range makes the write fail with
        no effect.  Unmapped offsets and read-only registers fail as well.
        """
        addr &= 0xFFC
        fields = self._fields()
        if addr not in fields:
            return True
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if (strb >> b) & 1)
        if addr == REG_IRQ_STATUS:
            old = 0
        elif addr == REG_LOAD_CTRL:
            old = self.regs[REG_LOAD_CTRL] & 2
        else:
            old = self.regs[addr]
        mask, low, high = fields[addr]
        value = ((old & ~byte_mask) | (data & byte_mask)) & mask
        if not low <= value <= high:
            return True
        if addr == REG_IRQ_STATUS:
            self.irq_status &= ~(value & ~(self.edge_events | self.previous_events))
        elif addr == REG_LOAD_CTRL:
            self.regs[addr] = value & 2
            if value & 1:
                if not self.request and self.edge is not None:
                    self.timing.request(self.edge)
                self.request = True
                self._try_start()
        else:
            self.regs[addr] = value
        return False

    def apb_read(self, addr, header=False):
        """One APB read; returns RegRead(data, mask, pslverr).

        ``header`` says that a header beat is accepted in the read's first access cycle, which
        STATUS.VIEW_ACTIVE already shows.
        """
        addr &= 0xFFC
        value = self._read_value(addr, header)
        if value is None:
            return RegRead(0, 0, True)
        data, mask = value if isinstance(value, tuple) else (value, WORD)
        return RegRead(data & WORD, mask, False)

    def _read_value(self, addr, header=False):
        cfg = self.cfg
        if addr == REG_ID:
            return ID_VALUE
        if addr == REG_BUILD0:
            return cfg.BINS | cfg.MATERIALS << 8 | cfg.MAX_DEGREE << 16 | cfg.LANES << 24
        if addr == REG_BUILD1:
            return cfg.PIXELS_MAX | cfg.GROUPS << 16
        if addr == REG_BUILD2:
            return cfg.ROW_MAX
        if addr == REG_STATUS:
            flight = self.flight()
            active = self.view_active or header
            _, _, hold = self._loader_bits()
            status = int(self.calibrated) | self.epoch << 1
            status |= STATUS_VIEW_ACTIVE if active else 0
            status |= STATUS_IN_FLIGHT if flight != NONE_IN_FLIGHT else 0
            mask = WORD
            if not active and flight != NONE_IN_FLIGHT:
                # the last pixel or pad may still wait for its handoff to the rate stage
                mask &= ~STATUS_VIEW_ACTIVE
            if flight == MAYBE_IN_FLIGHT:
                mask &= ~STATUS_IN_FLIGHT
            if hold is None:
                mask &= ~STATUS_HOLD
                hold = self.quiesce is not None
            status |= STATUS_HOLD if hold else 0
            return status, mask
        if addr == REG_IRQ_STATUS:
            if self.truncations_unsettled:
                return self.irq_status, WORD & ~(1 << IRQ_TRUNCATED)
            return self.irq_status
        if addr == REG_LOAD_CTRL:
            return self.regs[REG_LOAD_CTRL] & 2
        if addr == REG_LOAD_STATUS:
            status = self.load_result.code << 8 | self.load_result.index << 16
            mask = WORD
            # the state in event order stands in for a bit whose edge is not known
            order = (self.request or self.quiesce is not None, self.pending is not None,
                     self.quiesce is not None)
            bits = zip((LOAD_BUSY, LOAD_PENDING, LOAD_HOLDING), self._loader_bits(), order)
            for bit, state, fallback in bits:
                if state is None:
                    mask &= ~bit
                    state = fallback
                status |= bit if state else 0
            return status, mask
        if addr == REG_LOADED:
            return self.tables.loaded_register()
        if addr == REG_ACTIVE_DEGREE:
            params = self.records[self.epoch].params
            return params.degree if params else 0
        if addr == REG_ACTIVE_MODES:
            params = self.records[self.epoch].params
            return params.modes if params else 0
        if addr == REG_DESC_BASE_HI:
            # bits at and above ADDR_W are ignored, whether they read back is not specified
            return self.regs[addr], WORD >> min(32, max(0, 64 - self.addr_w))
        if addr in self.regs:
            return self.regs[addr]
        if addr in self.counters:
            if addr == REG_TRUNC_COUNT and self.truncations_unsettled:
                return self.counters[addr], 0
            return self.counters[addr]
        if addr == REG_STAT_VIEW:
            return self.stat["view"]
        if addr == REG_COMPRESS_VIEW:
            return self.compress_view
        if addr == REG_COMPRESS_LENGTH:
            return self.compress_length
        if addr == REG_STAT_SUMMARY:
            return self.stat["summary"]
        if REG_STAT_FLAG_COUNT <= addr < REG_STAT_FLAG_COUNT + 28:
            return self.stat["flags"][(addr - REG_STAT_FLAG_COUNT) // 4]
        for base, key in ((REG_STAT_MIN, "min"), (REG_STAT_MAX, "max")):
            if base <= addr < base + 4 * cfg.MATERIALS:
                return self.stat[key][(addr - base) // 4] & WORD
        # Pixels in flight may not have updated or copied yet, so a read is predicted only
        # when none is; DriftReads checks the others against the history.
        settled = 0 if self.in_flight else WORD
        if REG_DRIFT_OFFSET <= addr < REG_DRIFT_OFFSET + 4 * cfg.BINS:
            return offset_word(self.offsets[(addr - REG_DRIFT_OFFSET) // 4]), settled
        if REG_DRIFT_ESTIMATE <= addr < REG_DRIFT_ESTIMATE + 4 * cfg.BINS:
            return estimate_word(self.estimates[(addr - REG_DRIFT_ESTIMATE) // 4]), settled
        return None

    def _loader_bits(self):
        """(BUSY, PENDING, HOLD) as a read in the current cycle returns them, None where the
        edge is not known. Without clock() no edge is known."""
        if self.edge is None:
            return None, None, None
        return self.timing.bits(self.edge - 1)

    def clock(self, edge):
        """The events that follow were handshaken at clock edge ``edge`` (increasing numbers).

        An event sets its IRQ_STATUS bit one edge after its handshake, so a W1C write keeps
        a bit raised by an event of its own edge or of the edge before.  Without calls to
        this method every event counts as earlier than every write.
        """
        if edge != self.edge:
            following = self.edge is not None and edge == self.edge + 1
            self.previous_events = self.edge_events if following else 0
            self.edge = edge
            self.edge_events = 0

    @property
    def irq(self):
        """Expected level of irq_o."""
        return bool(self.irq_status & self.regs[REG_IRQ_ENABLE])

    @property
    def view_active(self):
        return self.view is not None and self.view.open and self.view.active

    @property
    def in_flight(self):
        """Some pixel may still be in flight."""
        return self.flight() != NONE_IN_FLIGHT

    def flight(self, epoch=None):
        """IN_FLIGHT, MAYBE_IN_FLIGHT or NONE_IN_FLIGHT, for one epoch or for both.

        A pixel of a view without compression leaves at its beat's first offer (or its
        handshake when offers are not reported). The block takes a compressed pixel at an edge
        that the ports do not show, after the model predicted it and before the first offer of
        the data beat that holds its first code bit, and in that window it may or may not be
        in flight.
        """
        epochs = (0, 1) if epoch is None else (epoch,)
        view = self.view
        if view is not None and view.holding and view.epoch in epochs:
            return IN_FLIGHT
        if any(self.plain_flight[e] for e in epochs):
            return IN_FLIGHT
        if any(self.coding_flight[e] for e in epochs):
            return MAYBE_IN_FLIGHT
        return NONE_IN_FLIGHT

    def _error(self, message):
        self.errors.append(message)
        if self.strict:
            raise ModelError(message)

    def _event(self, bit):
        self.irq_status |= 1 << bit
        if self.edge is not None:
            self.edge_events |= 1 << bit

    def _count(self, reg):
        self.counters[reg] = (self.counters[reg] + 1) & WORD

    # LOADER
    def _params(self):
        regs = self.regs
        return Params(
            degree=regs[REG_DEGREE], flux_ref=regs[REG_FLUX_REF], starve_min=regs[REG_STARVE_MIN],
            sat_level=regs[REG_SAT_LEVEL], rate_shift=regs[REG_RATE_SHIFT], x_max=regs[REG_X_MAX],
            modes=regs[REG_MODES],
            out_shift=tuple(regs[REG_OUT_SHIFT + 4 * m] for m in range(self.cfg.MATERIALS)),
            edge_gain=tuple(arith.sign_extend(regs[REG_EDGE_GAIN + 4 * b], 16)
                            for b in range(self.cfg.BINS)),
            corner_gain=tuple(arith.sign_extend(regs[REG_CORNER_GAIN + 4 * b], 16)
                              for b in range(self.cfg.BINS)),
            drift_left=regs[REG_DRIFT] & 0xF, drift_right=regs[REG_DRIFT] >> 8 & 0xF,
            drift_shift=regs[REG_DRIFT] >> 16 & 0xF)

    def _pass(self, capture, write, check_live):
        base, count, params = capture
        return run_list(self.cfg, self.tables, self.read, self.resp_error, base, count, params,
                        self.records[self.epoch], self.calibrated, write, check_live, self.addr_w)

    def _try_start(self):
        if not self.request or self.pending is not None or self.quiesce is not None:
            return
        old = self.epoch ^ 1
        flight = self.flight(old)
        if flight == IN_FLIGHT:
            return

        # The model captures at the earliest edge that it can tell. While compressed pixels of
        # the old epoch may still be in flight the block can capture later, up to the edge at
        # which the record is closed.
        self.captures.append({"edge": self.edge, "epoch": old, "drain": self.drain_edges[old],
                              "closed": None if flight == MAYBE_IN_FLIGHT else self.edge})
        self.request = False
        self.list_ended = False
        base = (self.regs[REG_DESC_BASE_LO] | self.regs[REG_DESC_BASE_HI] << 32)
        capture = (base & ((1 << self.addr_w) - 1), self.regs[REG_DESC_COUNT], self._params())
        quiesced = bool(self.regs[REG_LOAD_CTRL] & 2)
        self.load_result = ListResult()  # ERROR and INDEX clear at the capture
        if quiesced:
            result = self._pass(capture, write=False, check_live=False)
        else:
            result = self._pass(capture, write=True, check_live=True)
        if self.edge is not None:
            self.timing.capture(self.captures[-1], quiesced, result)
        if quiesced and result.ok:
            self.quiesce = (capture, result)
            return
        self._end_list(quiesced, result)
        if result.ok:
            self.pending = next_record(self.records[self.epoch], result, capture[2])

    def _end_list(self, quiesced, result):
        self.load_result = result
        self.lists.append((quiesced, result))
        self._event(IRQ_LOAD_DONE if result.ok else IRQ_LOAD_ERROR)

    def _judge_write_pass(self):
        """Outcome of the write pass of the list in the hold, without writing."""
        if self.quiesce is None:
            return self.load_result
        capture, _ = self.quiesce
        return self._pass(capture, write=False, check_live=False)

    def _write_pass(self):
        capture, _ = self.quiesce
        self.quiesce = None
        result = self._pass(capture, write=True, check_live=False)
        if self.edge is not None:
            self.timing.write_judged(result)
        if not result.ok:
            result = ListResult(code=ERR_LOST, index=result.index, beats=result.beats)
            self.calibrated = False
            self._end_list(True, result)
            self._try_start()
            return None
        self._end_list(True, result)
        return next_record(self.records[self.epoch], result, capture[2])

    def _commit(self, record):
        self.epoch ^= 1
        self.records[self.epoch] = record
        self.air_committed |= record.loaded_air
        self.calibrated = True
        self.new_calibration = True
        self.commit_deferred = False
        self._event(IRQ_COMMIT_DONE)
        self._try_start()

    def commit_observed(self):
        """The testbench saw the epoch flip (COMMIT_DONE).

        Report it at the place in the event order where it took effect: before the
        header beat whose acceptance applied it, or between events when no view is
        active.  A quiesced list runs its write pass from memory here.
        """
        if self.quiesce is not None:
            if self.view_active or self.flight() == IN_FLIGHT:
                self._error("quiesced write pass while a view is active or a pixel is in flight")
            record = self._write_pass()
            if record is None:
                self._error(f"commit observed, but the write pass ends with {self.load_result}")
                return
            self._timed_commit()
            self._commit(record)
            return
        if self.pending is None:
            self._error("commit observed with no commit pending")
            return
        self._timed_commit()
        if self.view_active:
            self.commit_deferred = True
        else:
            record, self.pending = self.pending, None
            self._commit(record)

    def _timed_commit(self):
        if self.edge is not None:
            self.timing.committed(self.edge)

    def commit_seen(self, edge):
        """The testbench saw irq_o rise for COMMIT_DONE, so the epoch flipped at ``edge``.

        Call it as soon as the rise is seen, ahead of the events before it. ``commit_observed``
        still goes at its place in the event order. With it, a read reported before that place
        predicts the last edges of a quiesced list, whose LOAD_DONE comes one edge before its
        commit.
        """
        self.timing.commit_seen(edge)

    def read_burst(self, beats):
        """An AR handshake on m_axi for a burst of ``beats`` beats."""
        if self.edge is not None:
            self.timing.burst(self.edge, beats)

    def read_beat(self, last):
        """An R handshake on m_axi, ``last`` being RLAST."""
        if self.edge is not None:
            self.timing.beat(self.edge, last)

    def capture_observed(self, edge):
        """The testbench saw the block capture the list last STARTed, at ``edge`` at the latest.

        The first descriptor read of the list (for an empty list its LOAD_DONE) shows that edge.
        It must not come before the edge at which the old epoch can have drained. The
        specification gives no delay from the drain to the capture, so a late capture is not
        an error here.
        """
        if self.request:
            self._error(f"list captured at edge {edge} while a pixel of the old epoch is in flight")
            return
        drain = self.captures[-1]["drain"] if self.captures else None
        if drain is not None and edge < drain:
            self._error(f"list captured at edge {edge}, before the old epoch can have drained at "
                        f"edge {drain}")

    def load_end_observed(self):
        """The testbench saw a list end (LOAD_DONE or LOAD_ERROR).

        A quiesced list whose write pass fails (LOST) is settled here.  After this call a
        pending commit must be observed before the next header is accepted.
        """
        if self.quiesce is not None:
            record = self._write_pass()
            if record is not None:
                self._commit(record)
            return
        self.list_ended = True

    # INPUT STREAM
    def stream_idle(self, cycles=1):
        """Consecutive cycles with s_axis_tvalid low."""
        self.idle += cycles
        view = self.view
        if view is not None and view.open and self.idle >= self.regs[REG_VIEW_CLOSE_TIMEOUT]:
            self._close_view()
            if self.commit_deferred:
                record, self.pending = self.pending, None
                self._commit(record)

    def stream_stall(self, tuser=0):
        """A cycle with s_axis_tvalid high and no handshake, tuser being s_axis_tuser."""
        self.idle = 0
        if not (tuser and self.regs[REG_CTRL] & 1 and self.calibrated):
            return
        view = self.view
        if view is None or not view.open:
            return
        # A presented header pads a short view and ends a two-beat header that waits for its
        # flux, even while headers are held.
        if view.flux_pending or view.accepted < view.ppv:
            self._close_view()

    def stream_beat(self, tdata, tuser):
        """One accepted s_axis beat."""
        self.idle = 0
        if not (self.regs[REG_CTRL] & 1 and self.calibrated):
            self._error("input beat accepted while ENABLE or CALIBRATED is clear")
        view = self.view
        if view is not None and view.open and view.flux_pending:
            if tuser:
                self._header(tdata)
            else:
                view.flux_pending = False
                self._set_flux(view, tdata & WORD)
            return
        if tuser:
            self._header(tdata)
        else:
            self._pixel_beat(tdata)

    def _header(self, tdata):
        if self.view is not None and self.view.open:
            self._close_view()
        # the view before has been closed once its successor's header is taken
        self.truncations_unsettled.clear()
        if self.commit_deferred or (self.list_ended and self.pending is not None):
            if not self.commit_deferred:
                self._error("header accepted after the list ended, but no commit was observed")
            record, self.pending = self.pending, None
            self._commit(record)
        number = tdata & WORD
        self._count(REG_VIEW_COUNT)
        summary = 0
        if self.previous_view is not None and number != (self.previous_view + 1) & WORD:
            summary |= 1 << SUM_SEQ_GAP
            self._count(REG_GAP_COUNT)
            self._event(IRQ_SEQ_GAP)
        self.previous_view = number
        if self.new_calibration:
            summary |= 1 << SUM_NEW_CALIBRATION
            self.new_calibration = False
        view = _View(number=number, ppv=self.regs[REG_PIXELS_PER_VIEW],
                     row_pixels=self.regs[REG_ROW_PIXELS], epoch=self.epoch,
                     record=self.records[self.epoch], summary=summary)
        modes = view.record.params.modes if view.record.params is not None else 0
        view.drift = bool(modes >> MODE_DRIFT & 1)
        view.compress = bool(modes >> MODE_COMPRESS & 1)
        view.clears, self.air_committed = self.air_committed, False
        if modes & (1 << MODE_CHARGE_SHARING | 1 << MODE_BINNING):
            if view.row_pixels > self.cfg.ROW_MAX:
                view.summary |= 1 << SUM_ROW_WIDE
                self._event(IRQ_ROW_WIDE)
            else:
                view.sharing = bool(modes >> MODE_CHARGE_SHARING & 1)
                view.binning = bool(modes >> MODE_BINNING & 1)
                view.rate, view.counts, view.usable = [], [], []
                view.held = deque()
        self.view = view
        if self.cfg.two_beat_header:
            view.flux_pending = True
        else:
            self._set_flux(view, (tdata >> 32) & WORD)

    def _set_flux(self, view, flux):
        if flux == 0:
            view.summary |= 1 << SUM_FLUX_FAULT
            self._event(IRQ_FLUX_FAULT)
        view.flux = max(flux, 1)
        view.norm = arith.flux_norm(view.flux, view.record.params.flux_ref)

    def _pixel_beat(self, tdata):
        if self.commit_deferred:
            self._error("commit observed while a view was active")
            self.commit_deferred = False
        view = self.view
        if view is None or not view.open:
            self._count(REG_ORPHAN_COUNT)
            self._event(IRQ_ORPHAN)
            return
        view.received = min(view.received + 1, 0xFFFF)
        if view.accepted >= view.ppv:
            view.summary |= 1 << SUM_OVERLONG
            self._count(REG_CUT_COUNT)
            return
        counts = [(tdata >> (16 * b)) & 0xFFFF for b in range(self.cfg.BINS)]
        if view.binning:
            self._bin_accept(view, counts)
            return
        if view.sharing:
            self._window_accept(view, counts)
            return
        pixel = self._front_end(view, view.accepted, counts)
        view.accepted += 1
        self._badpix(view, pixel)

    def _close_view(self):
        view = self.view
        if view.flux_pending:
            view.flux_pending = False
            view.summary |= 1 << SUM_FLUX_FAULT
            self._event(IRQ_FLUX_FAULT)
        if view.accepted < view.ppv:
            view.summary |= 1 << SUM_TRUNCATED
            self._count(REG_TRUNC_COUNT)
            self._event(IRQ_TRUNCATED)
            self.truncations_unsettled.append(view.number)
            while view.accepted < view.ppv:
                if view.binning:
                    self._bin_accept(view, None)
                    continue
                if view.sharing:
                    self._window_accept(view, None)
                    continue
                self._drift_start(view)
                pad = _Pixel(index=view.accepted, padded=True)
                view.accepted += 1
                self._badpix(view, pad)
        if view.summary >> SUM_OVERLONG & 1:
            self._event(IRQ_OVERLONG)
        if view.pixel_flags & FLAG_QUALITY_MASK:
            view.summary |= 1 << SUM_PIXEL_FLAGS
        view.open = False
        self._emit(view, OutBeat(arith.pack_trailer(view.number, view.received, view.summary), True,
                                 {"kind": "trailer", "view": view.number, "summary": view.summary,
                                  "received": view.received, "epoch": view.epoch}))

    # DATAPATH
    def _rate_correct(self, view, counts):
        params = view.record.params
        select = view.record.select
        pileup = None
        if params.modes >> MODE_PILEUP & 1:
            pileup = self.tables.pileup[select[PILEUP]]
        return arith.rate_correct(counts, self.tables.rate[select[RATE]], params.rate_shift,
                                  params.starve_min, params.sat_level, pileup)

    def _front_end(self, view, index, counts):
        self._drift_start(view)
        select = view.record.select
        corrected, starved, saturated = self._rate_correct(view, counts)
        air = self.tables.air[select[AIR]][index]
        levels, x = self._line_values(view, air, corrected, starved)
        flags = (int(any(starved)) << FLAG_STARVED) | (int(any(saturated)) << FLAG_SATURATED)
        row_end = index % view.row_pixels == view.row_pixels - 1 or index == view.ppv - 1
        pixel = _Pixel(index=index, padded=False, bad=self.tables.bad[select[BAD]][index],
                       row_end=row_end, x=x, flags=flags, levels=levels)
        self._drift_update(view, pixel)
        return pixel

    def _line_values(self, view, air, counts, starved):
        """(v, x) per bin of a pixel from its log inputs; v is None for a starved bin."""
        levels, x = [], []
        for b in range(self.cfg.BINS):
            if starved[b]:
                levels.append(None)
                x.append(0xFFFF)
                continue
            levels.append(arith.level(air[b], counts[b], view.norm))
            x.append(arith.offset_integral(levels[-1], view.offsets[b]))
        return levels, x

    def _window_accept(self, view, counts):
        """A pixel (counts None for a pad) reaches the neighbour window of a sharing view."""
        select = view.record.select
        if counts is None:
            view.rate.append(None)
            view.counts.append([0] * self.cfg.BINS)
            view.usable.append(False)
        else:
            rate = self._rate_correct(view, counts)
            view.rate.append(rate)
            view.counts.append(rate[0])
            view.usable.append(not self.tables.bad[select[BAD]][view.accepted])
        view.held.append(view.accepted)
        arrived = view.accepted
        view.accepted += 1

        # release held pixels in order
        while view.held and arith.last_neighbour(view.held[0], view.row_pixels,
                                                 view.ppv) <= arrived:
            self._badpix(view, self._window_release(view, view.held.popleft()))

    def _window_release(self, view, index):
        self._drift_start(view)
        if view.rate[index] is None:
            return _Pixel(index=index, padded=True)
        params = view.record.params
        _, starved, saturated = view.rate[index]
        shared = arith.charge_sharing(index, view.row_pixels, view.ppv, view.counts,
                                      view.usable.__getitem__, params.edge_gain,
                                      params.corner_gain)
        starved = [s or t == 0 for s, t in zip(starved, shared)]
        air = self.tables.air[view.record.select[AIR]][index]
        levels, x = self._line_values(view, air, shared, starved)
        flags = (int(any(starved)) << FLAG_STARVED) | (int(any(saturated)) << FLAG_SATURATED)
        row_end = index % view.row_pixels == view.row_pixels - 1 or index == view.ppv - 1
        pixel = _Pixel(index=index, padded=False, bad=not view.usable[index], row_end=row_end,
                       x=x, flags=flags, levels=levels)
        self._drift_update(view, pixel)
        return pixel

    def _bin_accept(self, view, counts):
        """A pixel (counts None for a pad) of a binned view reaches the block formation."""
        if counts is None:
            view.rate.append(None)
            view.counts.append([0] * self.cfg.BINS)
            view.usable.append(False)
        else:
            rate = self._rate_correct(view, counts)
            view.rate.append(rate)
            view.counts.append(rate[0])
            view.usable.append(not self.tables.bad[view.record.select[BAD]][view.accepted])
        arrived = view.accepted
        view.accepted += 1

        # form blocks in order
        while view.blocks_formed < view.out_count:
            if arrived < view.ppv - 1 and self._block_needs(view, view.blocks_formed) > arrived:
                break
            self._badpix(view, self._form_block(view, view.blocks_formed))
            view.blocks_formed += 1

    def _block_needs(self, view, k):
        """Highest physical index that block k waits for."""
        members = [p for p in arith.block_members(k, view.ppv, view.row_pixels) if p < view.ppv]
        if not members:
            return view.ppv - 1
        if view.sharing:
            return max(arith.last_neighbour(p, view.row_pixels, view.ppv) for p in members)
        return max(members)

    def _form_block(self, view, k):
        self._drift_start(view)
        params = view.record.params
        bad = self.tables.bad[view.record.select[BAD]]
        members = []
        absorbed = arith.block_absorbed(k, view.ppv, view.row_pixels)
        view.members_formed += absorbed
        if k == view.out_count - 1 and view.members_formed != view.accepted:
            self._error(f"view {view.number}: its blocks absorb {view.members_formed} of "
                        f"{view.accepted} pixels")
        for p in arith.block_members(k, view.ppv, view.row_pixels):
            if p >= view.ppv or view.rate[p] is None:
                members.append(arith.BlockMember(arith.MEMBER_PADDED))
                continue
            if bad[p]:
                members.append(arith.BlockMember(arith.MEMBER_BAD))
                continue
            corrected, starved, saturated = view.rate[p]
            edge_diff = corner_diff = None
            if view.sharing:
                edge_diff, corner_diff = arith.window_differences(
                    p, view.row_pixels, view.ppv, view.counts, view.usable.__getitem__)
            members.append(arith.BlockMember(arith.MEMBER_GOOD, corrected, starved,
                                             any(saturated), edge_diff, corner_diff))
        gains = (params.edge_gain, params.corner_gain) if view.sharing else (None, None)
        air = self.tables.air[view.record.select[AIR]][k]
        block = arith.bin_block(members, air, view.norm, *gains, offsets=view.offsets)
        row_end = k % view.out_row == view.out_row - 1
        pixel = _Pixel(index=k, padded=block.padded, bad=block.bad, row_end=row_end, x=block.x,
                       flags=block.flags, good=block.good, log_input=block.log_input,
                       levels=block.levels, absorbed=absorbed)
        self._drift_update(view, pixel)
        return pixel

    # AIR-DRIFT TRACKING
    def _drift_start(self, view):
        """Clear and copy at the first pixel of a view, after every update before it."""
        if view.started:
            return
        view.started = True
        bins = self.cfg.BINS
        if view.clears:
            self.estimates = [0] * bins
            self.drift_history.clear(view.number, self.estimates)
        if view.drift:
            self.offsets = tuple(arith.drift_offset(d) for d in self.estimates)
            self.drift_history.copy(view.number, self.offsets)
            view.offsets = self.offsets
        else:
            view.offsets = (0,) * bins

    def _drift_update(self, view, pixel):
        """A pixel or block leaving the log stage updates the estimates of its good bins."""
        params = view.record.params
        pixel.updates = []
        if not view.drift or pixel.padded:
            return
        pixel.reference = arith.reference_column(pixel.index % view.out_row, view.out_row,
                                                 params.drift_left, params.drift_right)
        if not pixel.reference or pixel.bad or pixel.flags >> FLAG_SATURATED & 1:
            return
        if pixel.good is not None and pixel.good < 4:
            return
        for b, value in enumerate(pixel.levels):
            if value is None:
                continue
            self.estimates[b] = arith.drift_update(self.estimates[b], value, params.drift_shift)
            self.drift_history.update(b, self.estimates[b])
            pixel.updates.append(b)

    def _badpix(self, view, pixel):
        if pixel.padded:
            pixel.row_end = (pixel.index % view.out_row == view.out_row - 1
                             or pixel.index == view.out_count - 1)
        if view.waiting is not None:
            waiting, view.waiting = view.waiting, None
            right = None if pixel.padded or pixel.bad else pixel.x
            self._replace(view, waiting, right)
        if pixel.index % view.out_row == 0:
            view.row_left = None
        if pixel.bad and not pixel.padded:
            pixel.left = view.row_left
            if pixel.row_end:
                self._replace(view, pixel, None)
            else:
                view.waiting = pixel
            return
        if not pixel.padded:
            view.row_left = pixel.x
        self._issue(view, pixel)

    def _replace(self, view, pixel, right):
        pixel.x, flag = arith.replace_value(pixel.x, pixel.left, right)
        pixel.flags |= flag
        self._issue(view, pixel)

    def _issue(self, view, pixel):
        cfg = self.cfg
        if pixel.padded:
            self._emit(view, OutBeat(arith.pack_pixel(cfg, [0] * cfg.MATERIALS, PAD_FLAGS), False,
                                     {"kind": "pad", "view": view.number, "index": pixel.index,
                                      "epoch": view.epoch, "binned": view.binning, "updates": [],
                                      "absorbed": pixel.absorbed, "row_end": pixel.row_end}))
            return
        params = view.record.params
        flags = pixel.flags
        if any(v > params.x_max for v in pixel.x):
            flags |= 1 << FLAG_RANGE
        group = self.tables.map[view.record.select[MAP]][pixel.index]
        results, overflow = arith.horner(cfg, params.degree, self.tables.coef[group], pixel.x)
        if overflow:
            flags |= 1 << FLAG_RANGE
        materials = []
        for m, result in enumerate(results):
            value, clipped = arith.output_round(result, params.out_shift[m])
            materials.append(value)
            if clipped:
                flags |= 1 << FLAG_CLIPPED
        view.pixel_flags |= flags
        beat = OutBeat(arith.pack_pixel(cfg, materials, flags), False,
                       {"kind": "pixel", "view": view.number, "index": pixel.index,
                        "row_end": pixel.row_end, "x": list(pixel.x), "group": group,
                        "degree": params.degree, "results": results, "materials": materials,
                        "flags": flags, "out_shift": params.out_shift, "epoch": view.epoch,
                        "binned": view.binning, "good": pixel.good,
                        "log_input": pixel.log_input, "levels": pixel.levels,
                        "offsets": view.offsets if view.drift else None,
                        "reference": pixel.reference, "updates": pixel.updates,
                        "absorbed": pixel.absorbed})
        self._emit(view, beat)

    # COMPRESSOR
    def _emit(self, view, beat):
        if view.compress:
            self._compress(view, beat)
        else:
            if not beat.tlast:
                self.plain_flight[view.epoch] += 1
            self.expected.append(beat)
        self._match()

    def _compress(self, view, beat):
        cfg = self.cfg
        if view.encoder is None:
            view.encoder = ViewEncoder(cfg.MATERIALS, cfg.out_width)
            self.streams += 1
            view.stream = self.streams
            view.plain, view.row_ends, view.data = [], [], []
        encoder = view.encoder
        if beat.tlast:
            data = encoder.finish()
        else:
            # its codes can be offered only after the block took the pixel
            self.coding.append((view.stream, view.epoch, encoder.bits // cfg.out_width))
            self.coding_flight[view.epoch] += 1
            self._leaving(view.epoch, 1)
            view.plain.append(beat.tdata)
            view.row_ends.append(beat.info["row_end"])
            data = encoder.add_pixel(beat.tdata, beat.info["row_end"])
        for word in data:
            index = len(view.data)
            view.data.append(word)
            self.expected.append(OutBeat(word, False, {
                "kind": "data", "view": view.number, "stream": view.stream, "index": index,
                "epoch": view.epoch}))
        if not beat.tlast:
            return
        info = dict(beat.info, compressed=True, plain=view.plain, row_ends=view.row_ends,
                    bits=encoder.bits, pixels=encoder.pixels, data=list(view.data))
        tdata = beat.tdata | 1 << (48 + SUM_COMPRESSED)
        self.expected.append(OutBeat(tdata, True, info))

    # OUTPUT STREAM
    def offer_output(self, tdata, tlast):
        """A new beat is offered on m_axis (TVALID high, first cycle of the beat).

        PIXEL_COUNT and the statistics change at the edge before the first offer, so report
        it ahead of a read whose first access cycle is the offer cycle.  Without offers, a beat
        counts at its handshake.
        """
        self.offers.append((tdata, bool(tlast)))
        self._match()

    def check_output(self, tdata, tlast):
        """One m_axis handshake; compared in order with the expected beats.

        A beat seen before the model can predict it is kept and compared as soon as the
        prediction exists (``actual``).
        """
        self.actual.append((tdata, bool(tlast)))
        self._match()

    def _match(self):
        # offers first, since a beat is offered no later than its handshake
        while self.offers and len(self.expected) > self.offered:
            tdata, tlast = self.offers.popleft()
            beat = self.expected[self.offered]
            if (tdata, tlast) != (beat.tdata, beat.tlast):
                self._error(f"offered beat mismatch: got {tdata:#x} tlast {int(tlast)}, expected "
                            f"{beat.tdata:#x} tlast {int(beat.tlast)} ({beat.info})")
            self.offered += 1
            self._account(beat)

        while self.actual and self.expected:
            tdata, tlast = self.actual.popleft()
            beat = self.expected.popleft()
            if (tdata, tlast) != (beat.tdata, beat.tlast):
                self._error(f"output mismatch: got {tdata:#x} tlast {int(tlast)}, expected "
                            f"{beat.tdata:#x} tlast {int(beat.tlast)} ({beat.info})")
            if self.offered:
                self.offered -= 1
            else:
                self._account(beat)
            self._handshake(beat)

        # a held START is captured once the last pixel of the old epoch may have left
        if self.request:
            self._try_start()

    def _handshake(self, beat):
        info = beat.info
        if not info.get("compressed"):
            return
        self.compress_view = info["view"]
        self.compress_length = info["bits"] & WORD
        self.compressed_views.append({"number": info["view"], "plain": info["plain"],
                                      "row_ends": info["row_ends"], "bits": info["bits"],
                                      "data": info["data"]})

    def _leaving(self, epoch, delay):
        """A pixel of ``epoch`` can leave flight from ``delay`` edges after the current one."""
        if self.edge is None:
            return
        edge = self.edge + delay
        last = self.drain_edges[epoch]
        self.drain_edges[epoch] = edge if last is None else max(last, edge)

    def _taken(self, stream, index):
        """Data beat ``index`` of a compressed view is offered, so every pixel coded into it was
        taken."""
        coding = self.coding
        while coding and coding[0][0] == stream and coding[0][2] <= index:
            _, epoch, _ = coding.popleft()
            self.coding_flight[epoch] -= 1
            if self.coding_flight[epoch]:
                continue
            for capture in self.captures:
                if capture["closed"] is None and capture["epoch"] == epoch:
                    capture["closed"] = self.edge

    def _accumulators_restart(self):
        materials = self.cfg.MATERIALS
        self.accumulators = {"flags": [0] * 7, "min": [0x7FFF] * materials,
                             "max": [-0x8000] * materials}

    def _account(self, beat):
        """Counters, statistics and the drain at the edge before a beat is first offered."""
        info = beat.info
        if info["kind"] == "data":
            self._taken(info["stream"], info["index"])
            return
        if not beat.tlast:
            self.plain_flight[info["epoch"]] -= 1
            self._leaving(info["epoch"], 0)
            self._count(REG_PIXEL_COUNT)
            self._accumulate(beat.tdata)
            return
        if info.get("compressed"):
            self.counters[REG_PIXEL_COUNT] = (self.counters[REG_PIXEL_COUNT]
                                              + info["pixels"]) & WORD
            for plain in info["plain"]:
                self._accumulate(plain)
        if self.truncations_unsettled and info.get("view") == self.truncations_unsettled[0]:
            self.truncations_unsettled.popleft()
        acc = self.accumulators
        self.stat["view"] = beat.tdata & WORD
        received = (beat.tdata >> 32) & 0xFFFF
        summary = (beat.tdata >> 48) & 0xFF & ~(1 << SUM_COMPRESSED)
        self.stat["summary"] = summary | received << 16
        self.stat["flags"] = acc["flags"]
        self.stat["min"] = acc["min"]
        self.stat["max"] = acc["max"]
        self._accumulators_restart()

    def _accumulate(self, tdata):
        acc = self.accumulators
        flags = (tdata >> (16 * self.cfg.MATERIALS)) & 0xFF
        for f in range(7):
            if flags >> f & 1:
                acc["flags"][f] = (acc["flags"][f] + 1) & WORD
        if not flags >> FLAG_PADDED & 1:
            for m in range(self.cfg.MATERIALS):
                value = arith.sign_extend(tdata >> (16 * m), 16)
                acc["min"][m] = min(acc["min"][m], value)
                acc["max"][m] = max(acc["max"][m], value)

    def drained(self):
        """True when every predicted beat has been matched."""
        return not self.expected and not self.actual and not self.offers
