import random

import pytest

from pmd_model.block import IN_FLIGHT, MAYBE_IN_FLIGHT, NONE_IN_FLIGHT
from pmd_model.compress import (ViewEncoder, data_beats, decode_view, encode_view, join_beat,
                                pixel_bits_max, row_ends_of)
from test_binning import Bench

PADDED, STARVED, REPLACED = 0x20, 0x01, 0x04


def width_of(materials):
    return max(16 * materials + 8, 56)


def view(rows, flags=None, materials=3):
    """Plain beats and row ends of a view given as rows of material tuples."""
    beats, ends = [], []
    for row in rows:
        for i, values in enumerate(row):
            beats.append(join_beat(values, flags.pop(0) if flags else 0, materials))
            ends.append(i == len(row) - 1)
    return beats, ends


def roundtrip(beats, ends, materials):
    width = width_of(materials)
    data, bits = encode_view(beats, ends, materials, width)
    decoded, decoded_bits = decode_view(data, materials, width, with_bits=True)
    assert decoded == beats
    assert decoded_bits == bits
    assert len(data) == data_beats(bits, width)
    assert all(0 <= beat < 1 << width for beat in data)
    assert bits <= len(beats) * pixel_bits_max(materials)
    return data, bits


# HAND-WORKED VIEWS
def test_worked_example():
    beats, ends = view([[(100, -20, 5), (104, -20, 3)], [(98, -18, 5)]], flags=[0, REPLACED, 0])
    data, bits = encode_view(beats, ends, 3, 56)
    assert bits == 74
    assert data == [0x4B020A3B00C8FF, 0x00020003000830]
    assert decode_view(data, 3, 56) == beats


def test_escape_and_pad_flags_fill_a_beat():
    # Pixel 0 is a pad (flags code 10000010), pixel 1 escapes on material 1 (u = 600 at k = 3).
    # B = 56 fills beat 0, so the field takes a beat of its own.
    beats, ends = view([[(0, 0, 0), (-1, 300, 0)]], flags=[PADDED, 0])
    data, bits = encode_view(beats, ends, 3, 56)
    assert bits == 56
    assert data == [0x12C7F9208000, 0x00020002000000]
    assert decode_view(data, 3, 56) == beats


def test_rows_predict_from_row_before():
    # Pixel 4 starts the third row and is predicted from pixel 2, not pixel 0 (u = 2, not 22).
    beats, ends = view([[(10,), (0,)], [(20,), (0,)], [(21,)]], materials=1)
    data, bits = encode_view(beats, ends, 1, 56)
    assert bits == 35
    assert data == [0x87644691, 0x00020005000000]
    assert decode_view(data, 1, 56) == beats


def test_parameter_rises_after_escape():
    # k runs 4, 3, 7, 7: the escape of u = 2000 takes A to 2225.
    beats, ends = view([[(0,), (1000,), (1000,), (1100,)]], materials=1)
    data, bits = encode_view(beats, ends, 1, 56)
    assert bits == 50
    assert data == [0x1210001F43FC0, 0x00040004000000]
    assert decode_view(data, 1, 56) == beats


@pytest.mark.parametrize("rows, flags, bits, expected", [
    # 31 free bits: the field goes into a beat of its own
    ([[(0x4000,)]], [0], 25, [0x8000FF, 0x00010001000000]),
    # 32 free bits: the field fills the rest of the last code's beat
    ([[(0,), (24,)]], [0, STARVED], 24, [0x00020002030FC0]),
    # 33 free bits: one zero bit between the codes and the field
    ([[(0,), (20,)]], [0, STARVED], 23, [0x000200020187C0]),
], ids=["free31", "free32", "free33"])
def test_field_placement(rows, flags, bits, expected):
    beats, ends = view(rows, flags=list(flags), materials=1)
    data, count = encode_view(beats, ends, 1, 56)
    assert count == bits
    assert data == expected
    assert decode_view(data, 1, 56) == beats


# ENCODER INTERFACE
def test_beats_leave_as_they_complete():
    generator = random.Random(7)
    beats = [generator.getrandbits(56) & ~(0xFF << 48) for _ in range(200)]
    ends = row_ends_of(len(beats), 13)
    encoder = ViewEncoder(3, 56)
    data = []
    for beat, end in zip(beats, ends):
        before = encoder.bits
        completed = encoder.add_pixel(beat, end)
        assert len(completed) == encoder.bits // 56 - before // 56
        data += completed
    data += encoder.finish()
    assert encoder.pixels == len(beats)
    assert (data, encoder.bits) == encode_view(beats, ends, 3, 56)


# DECODER CHECKS
def test_decoder_rejects_damaged_views():
    beats, ends = view([[(100, -20, 5), (104, -20, 3)], [(98, -18, 5)]], flags=[0, REPLACED, 0])
    data, _ = encode_view(beats, ends, 3, 56)
    with pytest.raises(ValueError):
        decode_view([data[0], data[1] | 1 << 20], 3, 56)  # a padding bit set
    with pytest.raises(ValueError):
        decode_view(data + [data[1]], 3, 56)  # one beat too many
    with pytest.raises(ValueError):
        decode_view([data[1]], 3, 56)  # codes run into the field
    with pytest.raises(ValueError):
        decode_view([], 3, 56)


# ROUND TRIPS
def random_view(generator, materials, pixels, row_pixels, spread):
    beats = []
    for _ in range(pixels):
        values = [generator.randint(-spread, spread - 1) for _ in range(materials)]
        flags = generator.choice([0, 0, 0, PADDED, generator.getrandbits(7)])
        beats.append(join_beat(values, flags, materials))
    return beats, row_ends_of(pixels, row_pixels)


@pytest.mark.parametrize("materials", [1, 2, 3, 5, 8])
@pytest.mark.parametrize("spread", [4, 300, 1 << 15])
def test_random_views(materials, spread):
    generator = random.Random(materials * 1000 + spread)
    for _ in range(20):
        pixels = generator.choice([1, 2, 3, generator.randint(1, 700)])
        row_pixels = generator.choice([1, 2, 64, generator.randint(1, pixels + 2)])
        roundtrip(*random_view(generator, materials, pixels, row_pixels, spread), materials)


@pytest.mark.parametrize("materials", [1, 3, 8])
def test_full_view(materials):
    generator = random.Random(materials)
    beats, ends = random_view(generator, materials, 4096, 64, 1 << 15)
    roundtrip(beats, ends, materials)


@pytest.mark.parametrize("materials", [1, 3, 8])
@pytest.mark.parametrize("row_pixels", [1, 7, 4096])
def test_extreme_views(materials, row_pixels):
    pixels = 300
    ends = row_ends_of(pixels, row_pixels)
    zero = [join_beat([0] * materials, 0, materials)] * pixels
    _, bits = roundtrip(zero, ends, materials)
    assert bits <= pixels * (5 * materials + 1)

    pads = [join_beat([0] * materials, PADDED, materials)] * pixels
    roundtrip(pads, ends, materials)

    high, low = [0x7FFF] * materials, [-0x8000] * materials
    alternating = [join_beat(high if i % 2 else low, 0x7F, materials) for i in range(pixels)]
    roundtrip(alternating, ends, materials)
    stepped = [join_beat(high if i % 4 < 2 else [0] * materials, 0, materials)
               for i in range(pixels)]
    roundtrip(stepped, ends, materials)


@pytest.mark.parametrize("materials", [1, 3, 8])
def test_one_pixel_views(materials):
    generator = random.Random(materials + 50)
    for values in ([0] * materials, [0x7FFF] * materials, [-0x8000] * materials,
                   [generator.randint(-0x8000, 0x7FFF) for _ in range(materials)]):
        for flags in (0, PADDED, 0x5F):
            data, _ = roundtrip([join_beat(values, flags, materials)], [True], materials)
            assert data[-1] >> (width_of(materials) - 32) == 0x00010001


# BOUNDS
def escape_view(materials):
    """The longest single-row view in which every material code is an escape.

    Each residual is the smallest u that escapes at the current k, so A grows as slowly as it
    can. Escapes stop once k reaches 13, because u would then need 2^16.
    """
    sums = [256] * materials
    previous = [0] * materials
    beats = []
    while True:
        parameters = [max((total >> 4).bit_length() - 1, 0) for total in sums]
        if any(8 << k > 0xFFFF for k in parameters):
            return beats
        values = []
        for m, k in enumerate(parameters):
            u = 8 << k
            residual = u // 2 if u % 2 == 0 else -(u + 1) // 2
            values.append((previous[m] + residual + 0x8000) % 0x10000 - 0x8000)
            sums[m] += u - (sums[m] >> 4)
        previous = values
        beats.append(join_beat(values, 0x7F, materials))


@pytest.mark.parametrize("materials", [1, 3, 8])
def test_worst_case_bound(materials):
    beats = escape_view(materials)
    assert len(beats) > 10
    _, bits = roundtrip(beats, row_ends_of(len(beats), len(beats)), materials)
    assert bits == len(beats) * (24 * materials + 8)


def test_bound_figures():
    assert pixel_bits_max(3) == 80
    assert pixel_bits_max(8) == 200
    assert data_beats(4096 * 80, 56) == 5852
    assert data_beats(4096 * 200, 136) == 6024


# BLOCK MODEL
SHARING_BIT, BINNING_BIT, COMPRESS = 1, 4, 16
MODES_REG, ACTIVE_MODES, PIXEL_COUNT = 0x058, 0x084, 0x214
STAT_VIEW, STAT_SUMMARY, STAT_FLAG, STAT_MIN, STAT_MAX = 0x300, 0x304, 0x310, 0x340, 0x360
COMPRESS_VIEW, COMPRESS_LENGTH = 0x3C0, 0x3C4
COMPRESSED_BIT = 1 << 55


def reg(model, addr):
    read = model.apb_read(addr)
    assert not read.pslverr
    return read.data


def statistics(model):
    addresses = [PIXEL_COUNT, STAT_VIEW, STAT_SUMMARY]
    addresses += [STAT_FLAG + 4 * f for f in range(7)]
    addresses += [base + 4 * m for base in (STAT_MIN, STAT_MAX)
                  for m in range(model.cfg.MATERIALS)]
    return [reg(model, addr) for addr in addresses]


def counts_of(generator, pixels, bins=4):
    return [[generator.randint(1, 0xC000) for _ in range(bins)] for _ in range(pixels)]


def output_row(model, row):
    modes = model.records[model.epoch].params.modes
    if modes & (SHARING_BIT | BINNING_BIT) and row <= model.cfg.ROW_MAX:
        return -(-row // 2) if modes & BINNING_BIT else row
    return row


@pytest.mark.parametrize("modes, ppv, row, sent", [
    (0, 40, 7, 40),
    (0, 40, 7, 23),  # padded
    (0, 12, 100, 12),  # one row
    (0, 1, 1, 1),
    (BINNING_BIT, 23, 5, 23),
    (BINNING_BIT | SHARING_BIT, 30, 6, 17),
    (BINNING_BIT, 150, 100, 150),  # ROW_WIDE
    (SHARING_BIT, 60, 8, 60),
], ids=["plain", "padded", "one_row", "one_pixel", "binned", "binned_sharing", "row_wide",
        "sharing"])
def test_compressed_view_against_plain_twin(modes, ppv, row, sent):
    generator = random.Random(ppv * 100 + row)
    counts = counts_of(generator, sent)
    plain_bench, bench = Bench(modes=modes), Bench(modes=modes | COMPRESS)
    plain = plain_bench.view(counts, ppv, row)
    beats = bench.view(counts, ppv, row)
    model = bench.model
    assert reg(model, ACTIVE_MODES) == modes | COMPRESS

    # data beats from the plain pixel beats of the twin
    pixels = [beat.tdata for beat in plain[:-1]]
    ends = row_ends_of(len(pixels), output_row(model, row))
    data, bits = encode_view(pixels, ends, 3, 56)
    assert [beat.tdata for beat in beats] == data + [plain[-1].tdata | COMPRESSED_BIT]
    assert [beat.tlast for beat in beats] == [False] * len(data) + [True]
    assert decode_view(data, 3, 56) == pixels
    assert model.compressed_views == [{"number": 0, "plain": pixels, "row_ends": ends,
                                       "bits": bits, "data": data}]

    # statistics of the plain stream, length registers of the compressed view
    assert statistics(model) == statistics(plain_bench.model)
    assert reg(model, STAT_SUMMARY) & 0x80 == 0
    assert (reg(model, COMPRESS_VIEW), reg(model, COMPRESS_LENGTH)) == (0, bits)
    assert (reg(plain_bench.model, COMPRESS_VIEW), reg(plain_bench.model, COMPRESS_LENGTH)) == (0, 0)


def test_counters_move_at_the_offer():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    generator = random.Random(11)
    bench.header(20, 6)
    for pixel in counts_of(generator, 20):
        model.stream_beat(sum(c << (16 * b) for b, c in enumerate(pixel)), 0)
    bench.header(20, 6)
    beats = list(model.expected)
    data, trailer = beats[:-1], beats[-1]
    before = statistics(model)

    # data beats move nothing
    for beat in data:
        model.offer_output(beat.tdata, beat.tlast)
        assert statistics(model) == before
        model.check_output(beat.tdata, beat.tlast)
    assert statistics(model) == before

    # the trailer's offer counts the pixels and takes the snapshot
    model.offer_output(trailer.tdata, trailer.tlast)
    assert reg(model, PIXEL_COUNT) == 20
    assert reg(model, STAT_VIEW) == 0
    assert reg(model, STAT_SUMMARY) == 0x10 | 20 << 16  # NEW_CALIBRATION, bit 7 clear
    assert reg(model, COMPRESS_VIEW) == 0 and reg(model, COMPRESS_LENGTH) == 0
    model.check_output(trailer.tdata, trailer.tlast)
    assert reg(model, COMPRESS_LENGTH) == model.compressed_views[0]["bits"]
    assert model.drained() and not model.errors


def test_plain_pixel_counts_at_its_offer():
    bench = Bench(modes=0)
    model = bench.model
    bench.header(3, 3)
    for pixel in counts_of(random.Random(5), 3):
        model.stream_beat(sum(c << (16 * b) for b, c in enumerate(pixel)), 0)
    bench.header(3, 3)
    for count, beat in enumerate(list(model.expected)[:3]):
        assert reg(model, PIXEL_COUNT) == count
        model.offer_output(beat.tdata, beat.tlast)
        assert reg(model, PIXEL_COUNT) == count + 1
        model.check_output(beat.tdata, beat.tlast)
        assert reg(model, PIXEL_COUNT) == count + 1


def test_offer_mismatch_is_an_error():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    model.strict = False
    bench.header(4, 4)
    for pixel in counts_of(random.Random(6), 4):
        model.stream_beat(sum(c << (16 * b) for b, c in enumerate(pixel)), 0)
    bench.header(4, 4)
    beat = model.expected[0]
    model.offer_output(beat.tdata ^ 1, False)
    assert model.errors and "offered beat mismatch" in model.errors[0]


def test_mode_change_between_views():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    generator = random.Random(9)

    def pixels(count):
        for pixel in counts_of(generator, count):
            model.stream_beat(sum(c << (16 * b) for b, c in enumerate(pixel)), 0)

    # view 0 compressed, then a commit of MODES 0 while no view is active
    bench.header(10, 4)
    pixels(10)
    assert not model.apb_write(MODES_REG, 0)
    bench.run_list(())
    model.commit_observed()
    assert reg(model, ACTIVE_MODES) == 0
    bench.header(10, 4)
    pixels(10)
    bench.header(10, 4)
    beats = list(model.expected)
    trailers = [i for i, beat in enumerate(beats) if beat.tlast]
    assert len(trailers) == 2 and trailers[1] == len(beats) - 1
    first, second = beats[:trailers[0] + 1], beats[trailers[0] + 1:]
    assert first[-1].tdata & COMPRESSED_BIT and not second[-1].tdata & COMPRESSED_BIT
    assert all(beat.info["kind"] == "data" for beat in first[:-1])
    assert [beat.info["kind"] for beat in second[:-1]] == ["pixel"] * 10
    for beat in beats:
        model.offer_output(beat.tdata, beat.tlast)
        model.check_output(beat.tdata, beat.tlast)
    assert reg(model, PIXEL_COUNT) == 20
    assert [view["number"] for view in model.compressed_views] == [0]
    assert model.drained() and not model.errors


STATUS, IN_FLIGHT_BIT = 0x014, 1 << 3


def in_flight_read(model):
    """STATUS.IN_FLIGHT as the model predicts it: True, False or None when masked."""
    read = model.apb_read(STATUS)
    if not read.mask & IN_FLIGHT_BIT:
        return None
    return bool(read.data & IN_FLIGHT_BIT)


def send_pixels(model, generator, count):
    for pixel in counts_of(generator, count):
        model.stream_beat(sum(c << (16 * b) for b, c in enumerate(pixel)), 0)


def test_plain_pixel_leaves_flight_at_its_offer():
    bench = Bench(modes=0)
    model = bench.model
    bench.header(2, 2)
    send_pixels(model, random.Random(8), 2)
    assert in_flight_read(model) is True
    first, second = list(model.expected)
    model.offer_output(first.tdata, first.tlast)
    assert in_flight_read(model) is True
    model.offer_output(second.tdata, second.tlast)
    assert in_flight_read(model) is False  # offered, not yet handshaken
    model.check_output(first.tdata, first.tlast)
    model.check_output(second.tdata, second.tlast)
    assert in_flight_read(model) is False and not model.errors


def last_pixel_beat(trailer, width=56):
    """Data beat that holds the first code bit of a compressed view's last pixel."""
    info = trailer.info
    _, bits = encode_view(info["plain"][:-1], info["row_ends"][:-1], 3, width)
    return bits // width


def test_compressed_pixels_in_flight_inside_their_window():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    bench.header(3, 2)
    send_pixels(model, random.Random(8), 3)
    assert in_flight_read(model) is None and model.flight() == MAYBE_IN_FLIGHT
    bench.header(3, 2)  # closes the view and completes its data beats
    beats = list(model.expected)
    last = last_pixel_beat(beats[-1])
    for index, beat in enumerate(beats[:-1]):
        assert in_flight_read(model) is None
        model.offer_output(beat.tdata, beat.tlast)
        if index >= last:
            break
    assert in_flight_read(model) is False
    for beat in beats:
        model.check_output(beat.tdata, beat.tlast)
    assert not model.errors


def test_pixel_coded_into_a_later_beat_stays_open():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    bench.header(4, 4)
    # Full-scale alternation makes escapes, so the last pixel's codes start past the first beat.
    for i in range(4):
        model.stream_beat(0xFFFF * (i % 2), 0)
    bench.header(4, 4)
    beats = list(model.expected)
    last = last_pixel_beat(beats[-1])
    assert last >= 1
    for beat in beats[:last]:
        model.offer_output(beat.tdata, beat.tlast)
    assert in_flight_read(model) is None
    model.offer_output(beats[last].tdata, beats[last].tlast)
    assert in_flight_read(model) is False


def epoch_change_with_compressed_view(bench, generator, pixels=6):
    """View 0 compressed under epoch 0, then a commit, then view 1 whose header closes view 0."""
    model = bench.model
    model.clock(10)
    bench.header(pixels, 3)
    model.clock(11)
    send_pixels(model, generator, pixels)
    old = model.epoch
    bench.run_list(())
    model.commit_observed()  # no view active, so it takes effect at once
    assert model.epoch != old
    model.clock(20)
    bench.header(pixels, 3)
    return old, [beat for beat in model.expected if beat.info["view"] == 0]


def test_held_start_captured_early_in_the_window():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    old, _ = epoch_change_with_compressed_view(bench, random.Random(3))
    assert model.flight(old) == MAYBE_IN_FLIGHT
    model.clock(21)
    bench.run_list(())
    assert not model.request  # captured at once
    capture = model.captures[-1]
    assert capture == {"edge": 21, "epoch": old, "drain": 12, "closed": None}
    model.capture_observed(12)
    assert not model.errors


def test_held_start_captured_late_in_the_window():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    old, beats = epoch_change_with_compressed_view(bench, random.Random(3))
    bench.run_list(())
    capture = model.captures[-1]
    model.clock(40)
    for beat in beats:
        model.offer_output(beat.tdata, beat.tlast)
        model.check_output(beat.tdata, beat.tlast)
    assert capture["closed"] == 40 and model.flight(old) == NONE_IN_FLIGHT
    model.capture_observed(400)
    assert not model.errors


def test_capture_before_the_window_is_an_error():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    model.strict = False
    epoch_change_with_compressed_view(bench, random.Random(3))
    bench.run_list(())
    model.capture_observed(11)  # the edge that accepted the last pixel
    assert len(model.errors) == 1 and "before the old epoch can have drained" in model.errors[0]


def test_capture_with_a_plain_pixel_in_flight_is_an_error():
    bench = Bench(modes=0)
    model = bench.model
    model.strict = False
    old, plain = epoch_change_with_compressed_view(bench, random.Random(3))  # every mode off
    bench.run_list(())
    assert model.request and model.flight(old) == IN_FLIGHT
    model.capture_observed(30)
    assert len(model.errors) == 1 and "pixel of the old epoch is in flight" in model.errors[0]
    for beat in plain:
        model.offer_output(beat.tdata, beat.tlast)
    assert not model.request and model.captures[-1]["closed"] is not None


def test_quiesced_write_pass_inside_the_window():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    bench.header(4, 2)
    send_pixels(model, random.Random(5), 4)
    bench.run_list((), quiesce=True)
    assert model.quiesce is not None and model.flight() == MAYBE_IN_FLIGHT
    old = model.epoch
    model.commit_observed()  # the block may have taken every pixel already
    assert model.epoch != old and not model.errors


def test_quiesced_write_pass_with_a_plain_pixel_in_flight_is_an_error():
    bench = Bench(modes=0)
    model = bench.model
    model.strict = False
    bench.header(4, 2)
    send_pixels(model, random.Random(5), 4)
    bench.run_list((), quiesce=True)
    model.commit_observed()
    assert model.errors and "write pass" in model.errors[0]


def test_views_of_one_number_keep_their_own_windows():
    bench = Bench(modes=COMPRESS)
    model = bench.model
    generator = random.Random(12)
    bench.header(3, 3)
    send_pixels(model, generator, 3)
    bench.number = 0  # the next header repeats view number 0
    bench.header(3, 3)
    send_pixels(model, generator, 3)
    beats = list(model.expected)
    first = beats[:[beat.tlast for beat in beats].index(True) + 1]
    assert beats[len(first)].info["view"] == 0  # view B has already completed a data beat
    for beat in first:
        model.offer_output(beat.tdata, beat.tlast)
        model.check_output(beat.tdata, beat.tlast)
    assert first[-1].tlast and model.flight() == MAYBE_IN_FLIGHT
