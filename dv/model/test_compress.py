import random

import pytest

from pmd_model.compress import (ViewEncoder, data_beats, decode_view, encode_view, join_beat,
                                pixel_bits_max, row_ends_of)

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
