QLIMIT = 8
SUM_START = 256
SUM_SHIFT = 4
K_MAX = 15
ESCAPE_LENGTH = QLIMIT + 16
FLAGS_LENGTH = 8
FIELD_WIDTH = 32


# PIXEL BEATS
def split_beat(beat, materials):
    """Signed material values and the flag byte of a plain pixel beat."""
    values = []
    for m in range(materials):
        value = (beat >> (16 * m)) & 0xFFFF
        values.append(value - 0x10000 if value & 0x8000 else value)
    return values, (beat >> (16 * materials)) & 0xFF


def join_beat(values, flags, materials):
    beat = 0
    for m in range(materials):
        beat |= (values[m] & 0xFFFF) << (16 * m)
    return beat | (flags & 0xFF) << (16 * materials)


def pixel_bits_max(materials):
    return ESCAPE_LENGTH * materials + FLAGS_LENGTH


def data_beats(bits, width):
    return -(-(bits + FIELD_WIDTH) // width)


# ENCODER
def rice_parameter(total):
    return min((total >> SUM_SHIFT).bit_length() - 1, K_MAX) if total >> SUM_SHIFT else 0


def material_code(u, k):
    """(code, length) with the first stream bit in bit 0."""
    q = u >> k
    if q >= QLIMIT:
        return (1 << QLIMIT) - 1 | u << QLIMIT, ESCAPE_LENGTH
    return (1 << q) - 1 | (u & ((1 << k) - 1)) << (q + 1), q + 1 + k


def flags_code(flags):
    if flags & 0x7F == 0:
        return 0, 1
    return 1 | (flags & 0x7F) << 1, FLAGS_LENGTH


class ViewEncoder:
    """Codes one view, pixel by pixel, into data beats of width bits."""

    def __init__(self, materials, width):
        assert width >= 16 * materials + 8 and width >= FIELD_WIDTH
        self.materials = materials
        self.width = width
        self.sums = [SUM_START] * materials
        self.previous = [0] * materials
        self.row_first = [0] * materials
        self.row_start = True
        self.first_row = None
        self.pixels = 0
        self.bits = 0
        self.pending = 0  # stream bits not yet in a completed beat
        self.pending_bits = 0
        self.finished = False

    def _put(self, code, length):
        self.pending |= code << self.pending_bits
        self.pending_bits += length
        self.bits += length
        beats = []
        while self.pending_bits >= self.width:
            beats.append(self.pending & ((1 << self.width) - 1))
            self.pending >>= self.width
            self.pending_bits -= self.width
        return beats

    def add_pixel(self, plain_beat, row_end):
        assert not self.finished
        values, flags = split_beat(plain_beat, self.materials)
        if self.pixels == 0:
            predicted = [0] * self.materials
        elif self.row_start:
            predicted = self.row_first
        else:
            predicted = self.previous

        beats = []
        for m in range(self.materials):
            residual = (values[m] - predicted[m]) & 0xFFFF
            if residual & 0x8000:
                residual -= 0x10000
            u = 2 * residual if residual >= 0 else -2 * residual - 1
            beats += self._put(*material_code(u, rice_parameter(self.sums[m])))
            self.sums[m] += u - (self.sums[m] >> SUM_SHIFT)
        beats += self._put(*flags_code(flags))

        if self.row_start:
            self.row_first = values
        self.previous = values
        self.pixels += 1
        self.row_start = bool(row_end)
        if row_end and self.first_row is None:
            self.first_row = self.pixels
        return beats

    @property
    def field(self):
        first_row = self.pixels if self.first_row is None else self.first_row
        return (first_row & 0xFFFF) << 16 | (self.pixels & 0xFFFF)

    def finish(self):
        assert not self.finished
        self.finished = True
        field = self.field << (self.width - FIELD_WIDTH)
        used = self.pending_bits
        if used and self.width - used >= FIELD_WIDTH:
            return [self.pending | field]
        if used:
            return [self.pending, field]
        return [field]


def encode_view(plain_beats, row_ends, materials, width):
    encoder = ViewEncoder(materials, width)
    beats = []
    for beat, row_end in zip(plain_beats, row_ends, strict=True):
        beats += encoder.add_pixel(beat, row_end)
    beats += encoder.finish()
    return beats, encoder.bits


def row_ends_of(pixels, row_pixels):
    """Row ends of a view cut into rows of row_pixels, the last one possibly short."""
    return [(i + 1) % row_pixels == 0 or i == pixels - 1 for i in range(pixels)]


# DECODER
class _BitReader:
    def __init__(self, stream, limit):
        self.stream = stream
        self.limit = limit
        self.position = 0

    def bit(self):
        if self.position >= self.limit:
            raise ValueError(f"codes run into the view field at bit {self.position}")
        value = (self.stream >> self.position) & 1
        self.position += 1
        return value

    def field(self, length):
        value = 0
        for i in range(length):
            value |= self.bit() << i
        return value


def decode_view(data_beats, materials, width, with_bits=False):
    """Plain pixel beats of one compressed view, from its data beats alone."""
    if not data_beats:
        raise ValueError("a compressed view has at least one data beat")
    stream = 0
    for i, beat in enumerate(data_beats):
        if beat >> width:
            raise ValueError(f"data beat {i} is wider than {width} bits")
        stream |= beat << (i * width)

    # view field
    field = data_beats[-1] >> (width - FIELD_WIDTH)
    pixels = field & 0xFFFF
    first_row = field >> 16
    if pixels and not 1 <= first_row <= pixels:
        raise ValueError(f"first row of {first_row} pixels in a view of {pixels}")
    limit = len(data_beats) * width - FIELD_WIDTH
    reader = _BitReader(stream, limit)

    # codes
    totals = [256] * materials
    last = [0] * materials
    above = [0] * materials
    beats = []
    for index in range(pixels):
        values = []
        for m in range(materials):
            k = 0
            while totals[m] >> 4 >> (k + 1) and k < 15:
                k += 1
            ones = 0
            while ones < 8 and reader.bit():
                ones += 1
            if ones == 8:
                u = reader.field(16)
            else:
                u = (ones << k) | reader.field(k)
            totals[m] = totals[m] + u - (totals[m] >> 4)
            residual = -((u + 1) >> 1) if u & 1 else u >> 1
            if index == 0:
                reference = 0
            elif index % first_row == 0:
                reference = above[m]
            else:
                reference = last[m]
            value = (reference + residual) & 0xFFFF
            values.append(value - 0x10000 if value >= 0x8000 else value)
        flags = reader.field(7) if reader.bit() else 0
        if index % first_row == 0:
            above = values
        last = values
        beats.append(join_beat(values, flags, materials))

    # padding and layout
    bits = reader.position
    if stream >> bits & ((1 << (limit - bits)) - 1):
        raise ValueError(f"non-zero bits between the codes (bit {bits}) and the view field")
    if len(data_beats) != -(-(bits + FIELD_WIDTH) // width):
        raise ValueError(f"{len(data_beats)} data beats for {bits} code bits")
    return (beats, bits) if with_bits else beats
