import copy
import dataclasses

import numpy as np

import calibration as cal
from binning_stimulus import (SUMMARY_OVERLONG, SUMMARY_ROW_WIDE, SUMMARY_TRUNCATED, FirstSet,
                              block_count, check_modes, first_set, frame, mode_params)
from drift_stimulus import DriftMixin
from neighbour_stimulus import TrailerFields
from pmd_model.compress import decode_view, encode_view, row_ends_of
from pmd_tb import PIXELS_PER_VIEW, ROW_PIXELS, Stream, Testbench, TestbenchError

MODE_COMPRESS = 1 << 4
SUMMARY_COMPRESSED = 1 << 7

# REGISTERS
COMPRESS_VIEW = 0x3C0
COMPRESS_LENGTH = 0x3C4

# STREAM
FIELD_BITS = 32
ESCAPE_ONES = 8
SUM_START = 256
K_LIMIT = 15
PAD_BEAT_FLAGS = 0x20


# TESTBENCH
class CompressTestbench(DriftMixin, Testbench):
    pass


def compress_params(tables, modes, drift=(2, 2, 3), **changes):
    """Staging parameters with MODES, the gains of charge sharing and DRIFT."""
    return mode_params(tables, modes, drift=tuple(drift), **changes)


# SPECIFICATION
# The decoder below is written from the specification's Sinogram compression section apart from
# the model's, so that every compressed view is read twice and the layout rules are checked on
# the stream itself.
class StreamError(Exception):
    pass


@dataclasses.dataclass
class Decoded:
    plain: list  # plain pixel beats
    bits: int  # B, the code bits
    pixels: int  # low half of the view field
    first_row: int  # high half of the view field
    beats: int  # data beats

    def free_bits(self, width):
        """Bits left free in the beat of the last code (0 when the codes fill it)."""
        used = self.bits % width
        return width - used if used else 0


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def rice_k(total):
    return min((total >> 4).bit_length() - 1, K_LIMIT) if total >> 4 else 0


def decode(beats, materials, width):
    if not beats:
        raise StreamError("a compressed view without data beats")
    stream = 0
    for i, beat in enumerate(beats):
        if beat >> width:
            raise StreamError(f"data beat {i} has bits above TDATA bit {width - 1}")
        stream |= beat << (width * i)
    total = width * len(beats)
    text = format(stream, f"0{total}b")[::-1]  # text[i] is stream bit i
    field = stream >> (total - FIELD_BITS)
    pixels, first_row = field & 0xFFFF, field >> 16
    if pixels and not 1 <= first_row <= pixels:
        raise StreamError(f"view field 0x{field:08x}: first row of {first_row} in {pixels} pixels")
    code_end = total - FIELD_BITS
    position = 0

    def take(count):
        nonlocal position
        if position + count > code_end:
            raise StreamError(f"the codes run into the view field at bit {position}")
        value = int(text[position:position + count][::-1] or "0", 2)
        position += count
        return value

    sums = [SUM_START] * materials
    before = [0] * materials
    row_first = [0] * materials
    plain = []
    for index in range(pixels):
        if index == 0:
            predicted = [0] * materials
        elif index % first_row == 0:
            predicted = row_first
        else:
            predicted = before
        values = []
        for m in range(materials):
            k = rice_k(sums[m])
            ones = 0
            while ones < ESCAPE_ONES and take(1):
                ones += 1
            u = take(16) if ones == ESCAPE_ONES else ones << k | take(k)
            sums[m] += u - (sums[m] >> 4)
            residual = -(u + 1) // 2 if u & 1 else u // 2
            values.append(signed16(predicted[m] + residual))
        flags = take(7) if take(1) else 0
        if index % first_row == 0:
            row_first = values
        before = values
        word = flags << (16 * materials)
        for m, value in enumerate(values):
            word |= (value & 0xFFFF) << (16 * m)
        plain.append(word)

    bits = position
    if (stream >> bits) & ((1 << (code_end - bits)) - 1):
        raise StreamError(f"bits between the last code (bit {bits}) and the view field are not 0")
    if len(beats) != -(-(bits + FIELD_BITS) // width):
        raise StreamError(f"{len(beats)} data beats for {bits} code bits")
    return Decoded(plain, bits, pixels, first_row, len(beats))


# The spec's worked example: default build, three pixels in rows of two
EXAMPLE_BEATS = (0x4B020A3B00C8FF, 0x00020003000830)
EXAMPLE_PIXELS = (((100, -20, 5), 0x00), ((104, -20, 3), 0x04), ((98, -18, 5), 0x00))
EXAMPLE_BITS = 74


def example_plain():
    words = []
    for values, flags in EXAMPLE_PIXELS:
        word = flags << 48
        for m, value in enumerate(values):
            word |= (value & 0xFFFF) << (16 * m)
        words.append(word)
    return words


def check_example():
    """Both decoders on the worked example of the specification; returns failures."""
    failures = []
    expected = example_plain()
    ours = decode(list(EXAMPLE_BEATS), 3, 56)
    if ours.plain != expected or ours.bits != EXAMPLE_BITS or (ours.pixels, ours.first_row) != (3, 2):
        failures.append(f"worked example: this decoder gives {[hex(b) for b in ours.plain]}, "
                        f"{ours.bits} bits, field ({ours.first_row}, {ours.pixels})")
    model = [int(b) for b in decode_view(list(EXAMPLE_BEATS), 3, 56)]
    if model != expected:
        failures.append(f"worked example: the model's decoder gives {[hex(b) for b in model]}")
    beats, bits = encode_view(expected, row_ends_of(3, 2), 3, 56)
    if [int(b) for b in beats] != list(EXAMPLE_BEATS) or bits != EXAMPLE_BITS:
        failures.append(f"worked example: the model's encoder gives {[hex(b) for b in beats]}, "
                        f"{bits} bits")
    return failures


# OUTPUT LOG
@dataclasses.dataclass
class SeenView(TrailerFields):
    beats: list  # data beats, or plain pixel beats
    trailer: int
    decoded: Decoded = None
    segment: int = 0  # resets before the view

    @property
    def compressed(self):
        return bool(self.summary & SUMMARY_COMPRESSED)

    @property
    def plain(self):
        return self.decoded.plain if self.compressed else self.beats


class CompressLog:
    """The output log cut at every reset, and the model's compressed views kept across resets.

    A reset drops the rest of a view, so beats before it that no trailer closed are left out."""

    def __init__(self, tb):
        self.tb = tb
        self.cuts = []  # length of the output log at each reset
        self.records = []
        self.kept = set()
        model = tb.model
        reset = model.reset

        def marked():
            self.cuts.append(len(tb.output_log))
            self.keep()
            reset()

        model.reset = marked

    def keep(self):
        for record in getattr(self.tb.model, "compressed_views", ()):
            if id(record) not in self.kept:
                self.kept.add(id(record))
                self.records.append(record)

    def views(self):
        views, beats = [], []
        cuts = set(self.cuts)
        segment = 0
        for index, (tdata, tlast) in enumerate(self.tb.output_log):
            if index in cuts:
                beats = []
                segment = sum(1 for cut in self.cuts if cut <= index)
            if tlast:
                views.append(SeenView(beats, tdata, segment=segment))
                beats = []
            else:
                beats.append(tdata)
        return views


@dataclasses.dataclass
class StreamCheck:
    views: list
    failures: list
    compressed: int = 0
    plain: int = 0

    def by_number(self, number):
        found = [view for view in self.views if view.number == number]
        if len(found) != 1:
            raise TestbenchError(f"{len(found)} trailers carry view number {number}")
        return found[0]


def check_streams(tb, log):
    """Every compressed view seen on m_axis decoded from its own beats, by this decoder and by
    the model's, and held against the plain beats that the model gives the view."""
    log.keep()
    config = tb.config
    width, materials = config.out_width, config.MATERIALS
    failures = []
    views = log.views()
    records = log.records
    position = 0
    result = StreamCheck(views, failures)
    for view in views:
        if not view.compressed:
            result.plain += 1
            continue
        where = f"compressed view {view.number}"
        try:
            view.decoded = decode(view.beats, materials, width)
        except StreamError as error:
            failures.append(f"{where}: {error}")
            view.decoded = Decoded([], 0, 0, 0, len(view.beats))
            continue
        try:
            theirs = [int(b) for b in decode_view(list(view.beats), materials, width)]
        except ValueError as error:
            failures.append(f"{where}: the model's decoder fails ({error})")
            theirs = None
        if theirs is not None and theirs != view.decoded.plain:
            failures.append(f"{where}: the two decoders differ")
        found = None
        for index in range(position, len(records)):
            record = records[index]
            if int(record["number"]) == view.number \
                    and [int(b) for b in record["data"]] == list(view.beats):
                found = record
                position = index + 1
                break
        if found is None:
            failures.append(f"{where}: no compressed view of the model has these data beats")
            continue
        plain = [int(b) for b in found["plain"]]
        if plain != view.decoded.plain:
            first = next((i for i, (a, b) in enumerate(zip(plain, view.decoded.plain)) if a != b),
                         min(len(plain), len(view.decoded.plain)))
            failures.append(f"{where}: decoded {len(view.decoded.plain)} pixel beats, the model's "
                            f"plain view has {len(plain)}, first difference at pixel {first}")
        if int(found["bits"]) != view.decoded.bits:
            failures.append(f"{where}: {view.decoded.bits} code bits decoded, the model has "
                            f"{found['bits']}")
        if view.decoded.pixels != len(view.decoded.plain):
            failures.append(f"{where}: view field pixel count {view.decoded.pixels}")
        result.compressed += 1
    return result


def report(tb, failures, what):
    for failure in failures[:20]:
        tb.log.error("%s", failure)
    assert not failures, f"{len(failures)} {what} failed, first: " + "; ".join(failures[:3])


def assert_streams(tb, log, least=1):
    """check_streams, with at least least compressed views decoded."""
    result = check_streams(tb, log)
    tb.log.info("%d compressed views decoded from the stream alone and held against the model, "
                "%d views without compression", result.compressed, result.plain)
    report(tb, result.failures, "stream checks")
    assert result.compressed >= least, \
        f"only {result.compressed} compressed views checked, at least {least} expected"
    return result


# SENT VIEWS
@dataclasses.dataclass
class Sent:
    number: int
    ppv: int
    row: int
    sent: int  # pixel beats after the header
    binned: bool
    compressed: bool
    wide: bool = False
    pixels: list = None

    @property
    def beats(self):
        return block_count(self.ppv, self.row) if self.binned else self.ppv

    @property
    def first_row(self):
        return frame(self.ppv, self.row)[0] if self.binned else min(self.row, self.ppv)


class Sender:
    """Consecutive view numbers and the shape that the test expects of each view."""

    def __init__(self, tb, flux, first=4000):
        self.tb = tb
        self.flux = flux
        self.next_view = first
        self.sent = []

    def send(self, pixels, ppv, row, binned=False, compressed=True, wide=False, flux=None):
        number = self.next_view
        self.next_view += 1
        self.tb.send_view(number, self.flux if flux is None else flux, pixels)
        self.sent.append(Sent(number, ppv, row, len(pixels), binned, compressed, wide,
                              [list(counts) for counts in pixels]))
        return number


def check_sent(streams, sent, materials):
    """Mode, beat count, view field and summary of every sent view, from the stream."""
    failures = []
    pad = PAD_BEAT_FLAGS << (16 * materials)
    for view in sent:
        where = f"view {view.number} ({view.ppv} pixels, rows of {view.row}, {view.sent} sent)"
        found = [v for v in streams.views if v.number == view.number]
        if len(found) != 1:
            failures.append(f"{where}: {len(found)} trailers")
            continue
        seen = found[0]
        if seen.compressed != view.compressed:
            failures.append(f"{where}: summary 0x{seen.summary:02x}, COMPRESSED expected "
                            f"{view.compressed}")
            continue
        if view.compressed and seen.decoded is not None:
            field = (seen.decoded.first_row, seen.decoded.pixels)
            if field != (view.first_row, view.beats):
                failures.append(f"{where}: view field (first row, pixels) {field}, expected "
                                f"{(view.first_row, view.beats)}")
        if len(seen.plain) != view.beats:
            failures.append(f"{where}: {len(seen.plain)} pixel beats, expected {view.beats}")
        if seen.received != min(view.sent, 0xFFFF):
            failures.append(f"{where}: received count {seen.received}")
        for bit, name, expected in ((SUMMARY_TRUNCATED, "TRUNCATED", view.sent < view.ppv),
                                    (SUMMARY_OVERLONG, "OVERLONG", view.sent > view.ppv),
                                    (SUMMARY_ROW_WIDE, "ROW_WIDE", view.wide)):
            if bool(seen.summary & bit) != expected:
                failures.append(f"{where}: summary 0x{seen.summary:02x}, {name} expected {expected}")
        if view.sent < view.ppv and not view.binned:
            if any(beat != pad for beat in seen.plain[view.sent:]):
                failures.append(f"{where}: a pad beat is not a pad")
    return failures


def differing(streams, first, second):
    a = streams.by_number(first).plain
    b = streams.by_number(second).plain
    if len(a) != len(b):
        return max(len(a), len(b))
    return sum(1 for x, y in zip(a, b) if x != y)


def check_twins(streams, pairs, what):
    """Each compressed view decodes to exactly the plain beats of its twin without compression."""
    failures = []
    for first, second in pairs:
        a, b = streams.by_number(first), streams.by_number(second)
        if not a.compressed or b.compressed:
            failures.append(f"{what}: views {first} and {second} have summaries 0x{a.summary:02x} "
                            f"and 0x{b.summary:02x}")
            continue
        moved = differing(streams, first, second)
        if moved:
            failures.append(f"{what}: view {first} decodes to {len(a.plain)} beats, {moved} of "
                            f"them unlike the {len(b.plain)} plain beats of view {second}")
    return failures


# PIXELS
class Scenes:
    """Pixel counts of the phantom, a step wedge, texture and full-range noise."""

    def __init__(self, tb, calibration, seed):
        self.tb = tb
        self.calibration = calibration
        self.rng = np.random.default_rng(seed)
        self.stream = Stream(tb, calibration, seed)
        self.wedge_steps = cal.pmd_cal.physics.step_wedge(tb.config.MATERIALS, steps=(8, 2, 2))

    def phantom(self, count):
        return self.stream.pixels(count)

    def wedge(self, count, row):
        """Eight water steps across a row, and the iodine and calcium steps down four rows."""
        config = self.tb.config
        pixels = []
        for p in range(count):
            r, c = divmod(p, row)
            step = (c * 8 // row) * 4 + r % 4
            thickness = self.wedge_steps[step % len(self.wedge_steps)]
            counts = self.calibration.pixel_counts(self.rng, p % config.PIXELS_MAX,
                                                   thickness[None, :])
            pixels.append([int(v) for v in np.asarray(counts).reshape(-1)[: config.BINS]])
        return pixels

    def textured(self, count, low=2000, high=14000):
        bins = self.tb.config.BINS
        return [[int(v) for v in self.rng.integers(low, high, size=bins)] for _ in range(count)]

    def noise(self, count):
        bins = self.tb.config.BINS
        return [[int(v) for v in self.rng.integers(0, 1 << 16, size=bins)] for _ in range(count)]


# BENCH
@dataclasses.dataclass
class Bench(FirstSet):
    sender: Sender
    scenes: Scenes
    log: CompressLog
    ppv: int
    row: int

    async def commit(self, modes, descriptors=(), tables=None, drift=(2, 2, 3), **changes):
        tables = tables or self.tables
        await self.tb.load(list(descriptors), compress_params(tables, modes, drift, **changes))
        await check_modes(self.tb, modes)

    async def set_view(self, ppv, row):
        await self.tb.write(PIXELS_PER_VIEW, ppv)
        await self.tb.write(ROW_PIXELS, row)
        self.ppv, self.row = ppv, row

    def send(self, pixels, ppv=None, row=None, **expect):
        return self.sender.send(pixels, ppv or self.ppv, row or self.row, **expect)


async def compress_bench(dut, seed, ppv=256, row=16, modes=MODE_COMPRESS, drift=(2, 2, 3),
                         testbench=CompressTestbench, **options):
    """Reset and a first list of every table with the given modes; AIR and MAP by block when
    binning is on. COMPRESS_VIEW and COMPRESS_LENGTH are read after the reset."""
    def make_params(tables, modes):
        return compress_params(tables, modes, drift)

    setup = await first_set(dut, seed, testbench, make_params, ppv, row, modes,
                            registers=[COMPRESS_VIEW, COMPRESS_LENGTH], **options)
    tb = setup.tb
    return Bench(**vars(setup), sender=Sender(tb, setup.physical.flux_ref),
                 scenes=Scenes(tb, setup.physical, seed), log=CompressLog(tb), ppv=ppv, row=row)


# OFFLINE MODEL
def offline_model(tb):
    """A copy of the model at this point, to run candidate views on without the block."""
    return copy.deepcopy(tb.model, {id(tb): tb})


def offline_view(tb, model, number, pixels, ppv, row, flux):
    """The plain beats and code bits that the model predicts for one view run alone on model,
    from its trailer's prediction; the view is closed by the idle timeout."""
    model.apb_write(PIXELS_PER_VIEW, ppv)
    model.apb_write(ROW_PIXELS, row)
    for tdata, tuser in tb.header_beats(number, flux):
        model.stream_beat(tdata, tuser)
    for counts in pixels:
        model.stream_beat(tb.pixel_word(counts), 0)
    model.stream_idle(tb.view_timeout + 1)
    found = [beat.info for beat in model.expected
             if beat.tlast and beat.info.get("view") == number and beat.info.get("compressed")]
    if not found:
        raise TestbenchError(f"the offline model predicts no compressed view {number}")
    if model.errors:
        raise TestbenchError(f"offline model: {model.errors[0]}")
    return found[-1]


def code_bits(plain, row, config):
    """B of a view of these plain beats in rows of row."""
    return encode_view(plain, row_ends_of(len(plain), row), config.MATERIALS, config.out_width)[1]


# FIGURES
def bits_per_pixel(streams, numbers):
    pixels = sum(len(streams.by_number(n).plain) for n in numbers)
    bits = sum(streams.by_number(n).decoded.bits for n in numbers)
    beats = sum(streams.by_number(n).decoded.beats for n in numbers)
    return bits / pixels, beats / pixels

