import math

import pytest

from pmd_model import Config
from pmd_model import arith
from pmd_model.arith import (FLAG_REPLACED, FLAG_UNREPLACEABLE, horner, line_integral, log_l,
                             log_q412, log_tables, output_round, pileup_correct, postorder,
                             rate_correct, rate_gain, rate_segment, replace_row, rnd, sat,
                             slot_schedule, usat)

REPLACED = 1 << FLAG_REPLACED
UNREPLACEABLE = 1 << FLAG_UNREPLACEABLE


# ROUNDING AND CLAMPS
def test_rounding_and_clamps():
    assert rnd(5, 1) == 3  # 2.5 rounds up
    assert rnd(-5, 1) == -2  # -2.5 rounds up as well
    assert rnd(-6, 2) == -1  # -1.5
    assert rnd(7, 0) == 7
    assert sat(1 << 23, 24) == (1 << 23) - 1
    assert sat(-(1 << 23) - 1, 24) == -(1 << 23)
    assert usat(-1, 20) == 0
    assert usat(1 << 20, 20) == (1 << 20) - 1


def test_config_sizes():
    cfg = Config()
    assert cfg.terms(3) == 35
    assert cfg.slots(3) == 105
    assert cfg.rounds(3) == 14
    assert cfg.rows == 14
    assert Config(BINS=2, MAX_DEGREE=2).rounds(1) == 2  # 9 slots over 8 lanes
    assert Config(MATERIALS=2).slot_groups == 3


# COUNT-RATE CORRECTION
SEGMENTS = [(1 << 20, 0, 0)] * 32
SEGMENTS[1] = (1 << 20, 1 << 18, 1 << 17)  # 1 + 0.25 f + 0.125 f^2


def test_rate_gain_hand_example():
    # total 6144 at RATE_SHIFT 12: segment 1, dx 2048, dxf 32768 (f = 0.5)
    # t1 = 262144 + rnd(131072 * 32768, 16) = 327680
    # gain = 1048576 + rnd(327680 * 32768, 16) = 1212416 (1.15625)
    assert rate_gain(SEGMENTS, 6144, 12) == 1212416
    corrected, starved, saturated = rate_correct([1000, 2000, 3144, 0], SEGMENTS, 12, 1, 3000)
    # 1000 * 1.15625 = 1156.25, 2000 * 1.15625 = 2312.5 rounds up, 3144 * 1.15625 = 3635.25
    assert corrected == [1156, 2313, 3635, 0]
    assert starved == [False, False, False, True]
    assert saturated == [False, False, True, False]


def test_rate_gain_segment_clamp():
    table = [(s << 16, 1 << 20, 0) for s in range(32)]
    # RATE_SHIFT 4: totals from 512 up take segment 31 with dx = 15, dxf = 15 << 12 = 61440
    # gain = (31 << 16) + rnd(2^20 * 61440, 16) = 2031616 + 983040
    assert rate_gain(table, 600, 4) == 2031616 + 983040
    assert rate_gain(table, 511, 4) == rate_gain(table, 100000, 4)
    # RATE_SHIFT 0: the segment is the total itself and dxf is 0
    assert rate_gain(table, 7, 0) == 7 << 16
    # RATE_SHIFT 16: dxf is dx itself
    assert rate_gain(table, 65536 + 32768, 16) == (1 << 16) + (1 << 19)


def test_rate_gain_saturates_and_usat():
    table = [((1 << 23) - 1, (1 << 23) - 1, (1 << 23) - 1)] * 32
    assert rate_gain(table, 4095, 12) == (1 << 23) - 1
    corrected, _, _ = rate_correct([65535], table, 12, 0, 0xFFFF)
    # the gain stays under 8, so the 20-bit clamp is reached from below only
    assert corrected == [rnd(((1 << 23) - 1) * 65535, 20)] == [524280]
    corrected, starved, _ = rate_correct([100], [(-(1 << 20), 0, 0)] * 32, 12, 0, 0xFFFF)
    assert corrected == [0] and starved == [True]  # a negative gain gives 0, so starved


# PILE-UP CORRECTION
FLAT = [(1 << 20, 0, 0)] * 32
ONE = 1 << 23  # 1.0 in Q1.23


def pileup_table(bins, entries):
    """Zero PILEUP table with the given {(segment, b): (p0, p1)} entries."""
    table = [[(0, 0)] * (bins - 1) for _ in range(32)]
    for (segment, b), pair in entries.items():
        table[segment][b - 1] = pair
    return table


def test_rate_segment():
    # 40360 at RATE_SHIFT 12: segment 9, dx 3496, dxf 3496 << 4
    assert rate_segment(40360, 12) == (9, 55936)
    assert rate_segment(32 * 4096, 12) == (31, 4095 << 4)
    assert rate_segment(7, 0) == (7, 0)
    assert rate_segment(40, 0) == (31, 0)
    assert rate_segment(65536 + 32768, 16) == (1, 32768)


def test_pileup_spill_drives_a_bin_below_zero():
    # raw (40000, 300, 50, 10), total 40360: segment 9, dxf 55936
    table = pileup_table(4, {(9, 1): (83886, 8192), (9, 2): (-41943, 0), (9, 3): (0, -(1 << 16))})
    # k1 = 83886 + rnd(8192 * 55936, 16) = 83886 + 6992 = 90878
    # s1 = rnd(90878 * 40000, 23) = rnd(433.34) = 433
    # s2 = rnd(-41943 * 300, 23) = floor(-1.4999986 + 0.5) = -1
    # k3 = rnd(-65536 * 55936, 16) = -55936, s3 = rnd(-55936 * 50, 23) = floor(-0.3334 + 0.5) = 0
    counts = [40000, 300, 50, 10]
    r, top = pileup_correct(counts, table[9], 55936)
    # r1 = 300 - 433 - 1 = -134 clamps at 0, r2 = 50 + 1 + 0
    assert r == [40433, 0, 51, 10] and top == [False] * 4
    corrected, starved, saturated = rate_correct(counts, FLAT, 12, 1, 0xFFFF, table)
    assert corrected == [40433, 0, 51, 10]
    assert starved == [False, True, False, False] and saturated == [False] * 4
    # with the mode off the same pixel passes unchanged
    assert rate_correct(counts, FLAT, 12, 1, 0xFFFF) == (counts, [False] * 4, [False] * 4)


def test_pileup_lifts_a_raw_count_past_the_top():
    # raw (1000, 65000, 2000, 0), total 68000: segment 16; k1 = 0.01, k2 = 0.02 (p1 = 0)
    table = pileup_table(4, {(16, 1): (83886, 0), (16, 2): (167772, 0)})
    # s1 = rnd(83886 * 1000, 23) = 10, s2 = rnd(167772 * 65000, 23) = rnd(1299.9988) = 1300
    counts = [1000, 65000, 2000, 0]
    r, top = pileup_correct(counts, table[16], 2464 << 4)
    assert r == [1010, 0xFFFF, 700, 0]  # r1 = 65000 - 10 + 1300 = 66290
    assert top == [False, True, False, False]
    corrected, starved, saturated = rate_correct(counts, FLAT, 12, 1, 0xFFFF, table)
    assert corrected == [1010, 0xFFFF, 700, 0]
    assert saturated == [False, True, False, False]  # the raw 65000 is below SAT_LEVEL
    assert starved == [False, False, False, True]  # raw 0 is below STARVE_MIN


def test_pileup_zero_coefficients_change_nothing():
    import numpy as np

    rng = np.random.default_rng(21)
    for _ in range(200):
        bins = int(rng.integers(2, 7))
        counts = rng.integers(0, 1 << 16, size=bins).tolist()
        table = [[(0, 0)] * (bins - 1)] * 32
        rate_shift = int(rng.integers(0, 17))
        assert rate_correct(counts, SEGMENTS, rate_shift, 5, 60000, table) == \
            rate_correct(counts, SEGMENTS, rate_shift, 5, 60000)


def test_pileup_negative_coefficients():
    # k1 = -0.1 moves counts back from bin 1 into bin 0
    # s1 = rnd(-838861 * 1000, 23) = floor(-100.00002 + 0.5) = -100
    r, top = pileup_correct([1000, 2000, 0, 0], [(-838861, 0), (0, 0), (0, 0)], 0)
    assert r == [900, 2100, 0, 0] and top == [False] * 4
    # p1 < 0 with p0 > 0: k1 = 2^21 + rnd(-2^22 * 32768, 16) = 0, so no spill at dxf 0.5
    r, _ = pileup_correct([4000, 10], [(1 << 21, -(1 << 22))], 32768)
    assert r == [4000, 10]
    # at dxf 0 the same entry spills a quarter: s1 = 1000
    r, _ = pileup_correct([4000, 10], [(1 << 21, -(1 << 22))], 0)
    assert r == [5000, 0]


def test_pileup_fraction_saturates():
    top = ONE - 1
    # k saturates at 1 - 2^-23 and at -1
    assert pileup_correct([65535, 0], [(top, top)], 0xFFFF) == ([0xFFFF, 0], [True, False])
    assert pileup_correct([100, 0], [(-ONE, -ONE)], 0xFFFF) == ([0, 100], [False, False])
    # rnd((2^23 - 1) * 65535, 23) = rnd(65534.99) = 65535, so a full spill from either side
    assert pileup_correct([65535, 0], [(top, 0)], 0) == ([0xFFFF, 0], [True, False])


def test_pileup_sum_range_with_negative_fractions():
    # k1 = -1 and k2 = 1 - 2^-23 on a full pixel: bin 1 gets 3 * 65535 before the clamp,
    # beyond 2^17, because a negative spill adds to the bin above its source
    table = [(-ONE, 0), (ONE - 1, 0), (0, 0)]
    r, top = pileup_correct([65535] * 4, table, 0)
    assert r == [0, 0xFFFF, 0, 65535] and top == [False, True, False, False]
    # the lowest sum is -65535: s2 >= -n1, so n1 + s2 >= 0 and only s1 can take the bin down
    r, top = pileup_correct([65535, 65535, 65535], [(ONE - 1, 0), (-ONE, 0)], 0)
    assert r == [0xFFFF, 0, 0xFFFF] and top == [True, False, True]


def test_pileup_segment_clamp_at_the_table_end():
    # RATE_SHIFT 4: totals from 512 up take segment 31 with dx = 15, dxf = 61440
    table = pileup_table(4, {(31, 1): (0, 1 << 20), (30, 1): (ONE // 2, 0)})
    # k1 = rnd(2^20 * 61440, 16) = 983040, s1 = rnd(983040 * 300, 23) = rnd(35.16) = 35
    counts = [300, 200, 100, 0]
    corrected, _, _ = rate_correct(counts, FLAT, 4, 1, 0xFFFF, table)
    assert corrected == [335, 165, 100, 0]
    # total 511 sits in segment 31 with the same dx
    corrected, _, _ = rate_correct([300, 200, 11, 0], FLAT, 4, 1, 0xFFFF, table)
    assert corrected == [335, 165, 11, 0]
    # a full pixel of 4 * 65535 still reads segment 31 at dx 15: s1 = rnd(7679.88) = 7680
    r, top = pileup_correct([65535] * 4, table[31], rate_segment(4 * 65535, 4)[1])
    assert r == [0xFFFF, 65535 - 7680, 65535, 65535] and top == [True, False, False, False]


def test_pileup_with_gain():
    # total 6144 at RATE_SHIFT 12: segment 1, dxf 32768, gain 1.15625 (see above)
    table = pileup_table(4, {(1, 1): (1 << 20, 1 << 21), (1, 2): (-(1 << 20), 0)})
    # k1 = 2^20 + rnd(2^21 * 32768, 16) = 2^21 (0.25): s1 = 1000; k2 = -0.125: s2 = -250
    # r = (5000, 2000 - 1000 - 250, 144 + 250, 0) = (5000, 750, 394, 0)
    corrected, starved, saturated = rate_correct([4000, 2000, 144, 0], SEGMENTS, 12, 1, 0xFFFF,
                                                 table)
    # 5781.25, 867.1875, 455.5625 and 0
    assert corrected == [5781, 867, 456, 0]
    assert starved == [False, False, False, True] and saturated == [False] * 4


def pileup_float(counts, rate, pileup, rate_shift):
    """Count-rate and pile-up correction of pixels (samples, bins) in float64 with NumPy.

    Every rounding point of the specification is taken as floor(v + 0.5) on the exact
    float64 value, which holds every product here without loss.
    """
    import numpy as np

    n = np.asarray(counts, dtype=np.float64)
    bins = n.shape[1]
    total = n.sum(axis=1).astype(np.int64)
    width = 1 << rate_shift
    segment = np.minimum(total // width, 31)
    dx = np.where(total // width > 31, width - 1, total % width)
    dxf = (dx * (1 << (16 - rate_shift))).astype(np.float64)

    def clip24(v):
        return np.clip(v, -(1 << 23), (1 << 23) - 1)

    g = np.asarray(rate, dtype=np.float64)[segment]
    t1 = clip24(np.floor(g[:, 1] + g[:, 2] * dxf / 65536 + 0.5))
    gain = clip24(np.floor(g[:, 0] + t1 * dxf / 65536 + 0.5))

    p = np.asarray(pileup, dtype=np.float64)[segment]  # samples, bins - 1, 2
    k = clip24(np.floor(p[:, :, 0] + p[:, :, 1] * dxf[:, None] / 65536 + 0.5))
    spill = np.zeros((n.shape[0], bins + 1))
    spill[:, 1:bins] = np.floor(k * n[:, :-1] / (1 << 23) + 0.5)
    raw_sum = n - spill[:, :bins] + spill[:, 1:]
    r = np.clip(raw_sum, 0, 65535)
    corrected = np.clip(np.floor(gain[:, None] * r / (1 << 20) + 0.5), 0, (1 << 20) - 1)
    exact = n - np.concatenate([np.zeros((n.shape[0], 1)), k * n[:, :-1] / (1 << 23)], axis=1)
    exact[:, :-1] += k * n[:, :-1] / (1 << 23)
    return (corrected.astype(np.int64), r.astype(np.int64), raw_sum > 65535, exact)


def test_pileup_against_float_on_random_pixels():
    import numpy as np

    rng = np.random.default_rng(17)
    checked = clamped = low = 0
    for trial in range(60):
        bins = int(rng.integers(2, 7))
        rate_shift = int(rng.integers(0, 17))
        rate = rng.integers(-(1 << 21), 1 << 22, size=(32, 3))
        rate[:, 0] = rng.integers(1 << 20, 1 << 21, size=32)
        scale = [1 << 16, 1 << 20, 1 << 23][trial % 3]
        pileup = rng.integers(-scale, scale, size=(32, bins - 1, 2))
        counts = rng.integers(0, 1 << 16, size=(200, bins))
        counts[: 50] //= int(rng.integers(1, 200))
        if trial % 4 == 0:
            pileup[:, :, 0] = rng.choice([-(1 << 23), (1 << 23) - 1], size=(32, bins - 1))
        expected, r_float, top_float, exact = pileup_float(counts, rate, pileup, rate_shift)
        table = [[tuple(int(v) for v in pair) for pair in segment] for segment in pileup]
        segments = [tuple(int(v) for v in row) for row in rate]
        for row, want, r_want, top_want, exact_row in zip(counts.tolist(), expected, r_float,
                                                          top_float, exact):
            segment, dxf = rate_segment(sum(row), rate_shift)
            r, top = pileup_correct(row, table[segment], dxf)
            assert r == r_want.tolist() and top == top_want.tolist(), (trial, row)
            corrected, _, saturated = rate_correct(row, segments, rate_shift, 0, 0x10000, table)
            assert corrected == want.tolist() and saturated == top, (trial, row)
            # two spill roundings and the fraction's rounding keep r within 1.01 of the
            # unrounded correction wherever no clamp acts
            inside = (exact_row > 0) & (exact_row < 65535)
            assert np.all(np.abs(np.asarray(r) - exact_row)[inside] <= 1.01)
            checked += 1
            clamped += any(top)
            low += any(v == 0 for v, c in zip(r, row) if c)
    assert checked == 12000 and clamped > 100 and low > 100


# LOGARITHM
def test_log_tables():
    t, d, e = log_tables()
    assert len(t) == 257 and len(d) == 256 and len(e) == 32
    assert t[0] == 0 and t[256] == e[1] == 726817  # ln 2 * 2^20 = 726817.2
    assert t[128] == 425161  # ln 1.5 * 2^20 = 425161.3
    assert d[128] == t[129] - t[128] == 2727
    assert e[24] == 17443620  # 24 ln 2 * 2^20 = 17443620.4


def test_log_hand_example():
    # n = 0x1234567: e = 24, m = 0x91A2B380, i = 0x23 = 35, r = 0x4567 = 17767
    # L = E[24] + T[35] + rnd(3597 * 17767, 16) = 17443620 + 134371 + 975
    t, d, e = log_tables()
    assert (t[35], d[35]) == (134371, 3597)
    assert log_l(0x1234567) == 17578966
    assert log_q412(0x1234567) == 68668  # float64: 68667.84
    assert log_l(1) == 0
    assert log_l(3) == 726817 + 425161
    assert log_q412(2) == 2839  # 726817 / 256 = 2839.13


@pytest.mark.parametrize("n", [1, 2, 3, 255, 256, 257, 65535, 65536, (1 << 20) - 1, (1 << 32) - 1])
def test_log_edges_within_one_lsb(n):
    assert abs(log_q412(n) - math.log(n) * 4096) <= 1.0


def test_log_vector_matches_scalar():
    import numpy as np

    n = np.array([1, 2, 3, 4, 7, 8, 1023, 1024, 1025, (1 << 20) - 1, (1 << 31), (1 << 32) - 1])
    assert arith.log_q412_array(n).tolist() == [log_q412(int(v)) for v in n]


# NORMALIZATION
def test_line_integral_hand_example():
    # air = ln(20000) = 9.9035 -> 40565 in Q4.12; corrected 1000; flux twice FLUX_REF
    norm = arith.flux_norm(200, 100)
    assert norm == log_l(200) - log_l(100)
    v = (40565 << 8) - log_l(1000) + norm
    assert line_integral(40565, 1000, norm, False) == rnd(v, 8)
    # about ln(20000 / 1000) + ln 2 = 3.689 -> 15111
    assert abs(line_integral(40565, 1000, norm, False) - 15111) <= 1
    assert line_integral(40565, 1000, norm, True) == 0xFFFF
    assert line_integral(0, 1000, 0, False) == 0  # negative clamps to 0
    assert line_integral(0xFFFF, 1, log_l(1 << 31), False) == 0xFFFF  # past 16 bits


# BAD-PIXEL REPLACEMENT
def test_replace_row_cases():
    values = [[10], [20], [31], [40], [50], [60]]
    # bad 0 (row start, right only), bad 2 (both), bad 4 and 5 (adjacent at the row end)
    bad = [True, False, True, False, True, True]
    out, flags = replace_row(values, bad, [False] * 6)
    assert out == [[20], [20], [30], [40], [40], [40]]  # (20 + 40 + 1) >> 1 = 30
    assert flags == [REPLACED, 0, REPLACED, 0, REPLACED, REPLACED]


def test_replace_row_adjacent_and_padded():
    values = [[10, 1], [99, 99], [99, 99], [31, 4], [0, 0]]
    bad = [False, True, True, False, False]
    padded = [False, False, False, False, True]
    out, flags = replace_row(values, bad, padded)
    # p = 1 takes left alone (its right is bad); p = 2 takes the mean of left and p = 3
    assert out[1] == [10, 1]
    assert out[2] == [21, 3]  # (10 + 31 + 1) >> 1, (1 + 4 + 1) >> 1
    assert flags == [0, REPLACED, REPLACED, 0, 0]
    # no candidates: a lone bad pixel next to a pad keeps its values
    out, flags = replace_row([[5], [0]], [True, False], [False, True])
    assert out == [[5]] + [[0]] and flags == [UNREPLACEABLE, 0]


def test_replace_row_far_left():
    values = [[8], [1], [2], [3]]
    out, flags = replace_row(values, [False, True, True, True], [False] * 4)
    assert out == [[8], [8], [8], [8]]  # the left candidate is at any distance
    assert flags == [0, REPLACED, REPLACED, REPLACED]


# HORNER SCHEDULE
def test_postorder_example():
    assert postorder(2, 2) == ((0, 0), (0, 1), (0,), (1, 1), (1,), ())
    assert len(postorder(4, 3)) == 35 and postorder(4, 3)[-1] == ()
    assert postorder(2, 1) == ((0,), (1,), ())


def test_slot_schedule_interleaves_materials():
    cfg = Config(BINS=2, MAX_DEGREE=2)
    schedule = slot_schedule(cfg, 2)
    assert [s[0] for s in schedule] == list(range(18))
    assert schedule[:4] == [(0, 0, 0, (0, 0)), (1, 0, 1, (0, 0)), (2, 0, 2, (0, 0)),
                            (3, 1, 0, (0, 1))]
    assert schedule[-1] == (17, 5, 2, ())


def test_horner_hand_example():
    # BINS 2, degree 1: slots 0..2 node (0), 3..5 node (1), 6..8 root; x = (0.5, 0.25)
    cfg = Config(BINS=2, MAX_DEGREE=2)
    c = [1000, -64, 0, 2000, 0, 0, 3, 5, -7]
    # m0: 1000 * 0.5 + 2000 * 0.25 + 3 = 1003; m1: rnd(-64 * 32768, 16) = -32 + 5 = -27
    results, overflow = horner(cfg, 1, c, [32768, 16384])
    assert results == [1003, -27, -7] and not overflow


def test_horner_interface_worked_example():
    # BINS 2, degree 2, material 0, x0 = 0x3000 (3.0), x1 = 0xC800 (12.5)
    cfg = Config(BINS=2, MAX_DEGREE=2)
    c = [0] * 18
    for p, value in enumerate([-120000, 250000, 1500000, 40000, -800000, 300000]):
        c[3 * p] = value
    results, overflow = horner(cfg, 2, c, [0x3000, 0xC800])
    assert results[0] == 13066 and not overflow
    assert output_round(results[0], 4) == (817, False)
    assert abs(arith.horner_float(cfg, 2, c, [0x3000, 0xC800])[0] - 13066.406) < 1e-3


def test_horner_degree2_hand_example():
    # BINS 1, degree 2: nodes (0, 0), (0,), (); value = c00 u^2 + c0 u + c
    cfg = Config(BINS=1, MATERIALS=3, MAX_DEGREE=2)
    c = [4096, 0, 0, 100, 0, 0, 1, 0, 0]
    # u = 0.5: a(0,0) = 4096, S1 = rnd(4096 * 32768, 16) = 2048
    # a(0) = 2048 + 100 = 2148, S1 = rnd(2148 * 32768, 16) = 1074; root 1075
    results, overflow = horner(cfg, 2, c, [32768])
    assert results[0] == 1075 and not overflow


def test_horner_saturation_sets_range():
    cfg = Config(BINS=1, MAX_DEGREE=2)
    top = (1 << 23) - 1
    c = [top, 0, 0, top, 0, 0, 0, 0, 0]
    # a(0) = S + c exceeds 24 bits at x close to 1, so it saturates
    results, overflow = horner(cfg, 2, c, [0xFFFF])
    assert overflow
    results, overflow = horner(cfg, 2, [0] * 3 + [0] * 3 + [(1 << 23) - 1] * 3, [0])
    assert not overflow and results == [top] * 3
    # root: S + c beyond 32 bits is not reachable with one child, so check the stage-2 sum
    results, overflow = horner(Config(BINS=6, MAX_DEGREE=1), 1, [top] * 21, [0xFFFF] * 6)
    assert not overflow  # 6 * (2^23 - 1) stays in 32 bits


def test_horner_ignores_idle_materials():
    cfg = Config(BINS=1, MATERIALS=2, MAX_DEGREE=2)
    top = (1 << 23) - 1
    c = [0, 0, top, 0, 0, top, 0, 0, 0]  # only material 2, which is idle, saturates
    results, overflow = horner(cfg, 2, c, [0xFFFF])
    assert len(results) == 2 and not overflow


# OUTPUT
def test_output_round():
    assert output_round(1003, 2) == (251, False)  # 250.75
    assert output_round(-27, 0) == (-27, False)
    assert output_round(1 << 24, 8) == (32767, True)
    assert output_round(-(1 << 24), 8) == (-32768, True)
    assert output_round(-(1 << 23), 8) == (-32768, False)


def test_pack():
    cfg = Config()
    assert arith.pack_pixel(cfg, [1, -1, 2], 0x20) == 0x20_0002_FFFF_0001
    assert arith.pack_trailer(0x12345678, 256, 0x11) == 0x11_0100_12345678


# CHARGE-SHARING COMPENSATION
def shared_frame(counts, row, edge_gains, corner_gains, unusable=()):
    """t of every pixel of a view whose pixels are counts (one list of bins each)."""
    ppv = len(counts)
    usable = [p not in unusable for p in range(ppv)]
    return [arith.charge_sharing(p, row, ppv, counts, usable.__getitem__, edge_gains,
                                 corner_gains) for p in range(ppv)]


def test_sharing_flat_field():
    counts = [[700, 3, 0, (1 << 20) - 1]] * 23  # partial last row
    for row in (1, 4, 5, 23, 64):
        shared = shared_frame(counts, row, [0x7FFF, -0x8000, 0x1234, -1], [-0x8000, 0x7FFF, 5, 77])
        assert shared == counts


def test_sharing_hot_pixel():
    # 3 x 3 view, 100 everywhere and 1000 in the centre, two bins
    counts = [[100, 100]] * 4 + [[1000, 1000]] + [[100, 100]] * 4
    edge_gains, corner_gains = [0x1000, -0x400], [0x0800, -0x200]  # 1/8, -1/32 and 1/16, -1/64
    shared = shared_frame(counts, 3, edge_gains, corner_gains)

    # centre: De = Dc = 400 - 4000 = -3600
    # bin 0: rnd(4096 * -3600 + 2048 * -3600, 15) = -675
    # bin 1: rnd(-1024 * -3600 + -512 * -3600, 15) = 168.75 -> 169
    assert shared[4] == [325, 1169]

    # edge pixel: the missing row reads as the centre, De = 1300 - 400 = 900 and Dc = 0
    # bin 0: rnd(4096 * 900, 15) = 112.5 -> 113, bin 1: rnd(-1024 * 900, 15) = -28.125 -> -28
    for p in (1, 3, 5, 7):
        assert shared[p] == [213, 72]

    # corner pixel: De = 0 and Dc = 900
    # bin 0: rnd(2048 * 900, 15) = 56.25 -> 56, bin 1: rnd(-512 * 900, 15) = -14.0625 -> -14
    for p in (0, 2, 6, 8):
        assert shared[p] == [156, 86]


def test_sharing_rounds_half_up_on_negative_sums():
    # rnd(-4096 * 900, 15) = -112.5 rounds to -112
    assert arith.share_correct(1000, 0, 900, 0, -0x1000) == 888
    assert arith.share_correct(1000, 900, 0, 0x1000, 0) == 1113  # 112.5 -> 113
    # the two products are summed before the one rounding: 0.5 + 0.5 gives 1, not 2
    assert arith.share_correct(0, 1, 1, 0x4000, 0x4000) == 1


def test_sharing_bad_and_padded_neighbours():
    counts = [[100]] * 4 + [[1000]] + [[100]] * 4
    counts[1] = [5000]  # bad: its place reads as the centre
    shared = shared_frame(counts, 3, [0x1000], [0x0800], unusable={1})
    # De = 100 + 100 + 1000 + 100 - 4000 = -2700, Dc = -3600
    # rnd(4096 * -2700 + 2048 * -3600, 15) = -562.5 -> -562
    assert shared[4] == [438]
    assert shared[1] == [5000]  # a bad pixel keeps its corrected counts

    # pixels 7 and 8 are pads of a short view (zero counts)
    counts = [[100]] * 4 + [[1000]] + [[100]] * 2 + [[0]] * 2
    shared = shared_frame(counts, 3, [0x1000], [0x0800], unusable={7, 8})
    # De = Dc = 1300 - 4000 = -2700: rnd(6144 * -2700, 15) = -506.25 -> -506
    assert shared[4] == [494]
    assert shared[7] == shared[8] == [0]
    # pixel 6 sees the pad 7 as itself: De = 100 (pixel 3) + 3 * 100 - 400 = 0, Dc = 900
    assert shared[6] == [156]


def test_sharing_partial_last_row():
    # row 0 holds 0 to 3, row 1 holds 4 and 5, and pixel 5 has 500
    counts = [[100]] * 5 + [[500]]
    shared = shared_frame(counts, 4, [0x2000], [0x2000])  # 1/4 each
    assert shared[1] == [200]  # below is 5 (De 400), below right is past PPV
    assert shared[2] == [200]  # below is past PPV, below left is 5 (Dc 400)
    assert shared[3] == [100]  # 5 is not in its window
    assert shared[4] == [200]  # right is 5 (De 400)
    # pixel 5: De = Dc = 1200 - 2000 = -800, rnd(8192 * -1600, 15) = -400
    assert shared[5] == [100]


def test_sharing_one_row_one_column_one_pixel():
    counts = [[100], [200], [400], [200], [100]]
    shared = shared_frame(counts, 8, [0x2000], [0x2000])  # one row of five
    # pixel 2: De = 200 + 200 + 400 + 400 - 1600 = -400, corners all read the centre
    # pixel 1: De = 100 + 400 + 200 + 200 - 800 = 100, pixel 0: De = 200 + 3 * 100 - 400 = 100
    assert shared == [[125], [225], [300], [225], [125]]

    counts = [[100], [400], [100]]
    shared = shared_frame(counts, 1, [0x2000], [0x2000])  # one column
    # pixel 1: De = 100 + 100 + 400 + 400 - 1600 = -600, rnd(8192 * -600, 15) = -150
    assert shared == [[175], [250], [175]]

    assert shared_frame([[12345]], 64, [0x7FFF], [-0x8000]) == [[12345]]


def test_sharing_clamps():
    top = (1 << 20) - 1
    # centre at the 20-bit top, neighbours 0, both gains -1: t = 9 * m clamps at 2^22 - 1
    assert arith.share_correct(top, -4 * top, -4 * top, -0x8000, -0x8000) == (1 << 22) - 1
    counts = [[0]] * 4 + [[top]] + [[0]] * 4
    assert shared_frame(counts, 3, [-0x8000], [-0x8000])[4] == [(1 << 22) - 1]
    # just below the top: m = 466033 gives 9 m - 2 = 4194295 (De and Dc products 4m - 1 each)
    assert arith.share_correct(466033, -4 * 466033, -4 * 466033, -0x8000, -0x8000) == \
        466033 + rnd(0x8000 * 8 * 466033, 15)
    # the low end clamps at 0
    assert shared_frame(counts, 3, [0x7FFF], [0x7FFF])[4] == [0]
    assert arith.share_correct(5, -20, 0, 0x7FFF, 0) == 0


def test_last_neighbour_against_the_release_rule():
    # Pixels leave in order, so pixel p leaves at the latest last neighbour up to p.  That
    # matches the rule min(p + ROW_PIXELS (+ 1 inside a row), PPV - 1) on views of two rows
    # or more, and is earlier on a one-row view, where the right neighbour is the last.
    for row in range(1, 10):
        for ppv in range(1, 50):
            latest = 0
            for p in range(ppv):
                latest = max(latest, arith.last_neighbour(p, row, ppv))
                rule = min(p + row + (1 if p % row < row - 1 else 0), ppv - 1)
                if ppv > row:
                    assert latest == rule, (row, ppv, p)
                else:
                    assert latest == min(p + 1, ppv - 1), (row, ppv, p)


def window_float(counts, row, usable, edge_gains, corner_gains):
    """t of a whole view in float64 with NumPy, from the formula of the specification."""
    import numpy as np

    m = np.asarray(counts, dtype=np.float64)
    ppv = len(m)
    index = np.arange(ppv)
    r, c = index // row, index % row
    usable = np.asarray(usable)
    sums = {}
    for name, offsets in (("edge", arith.NEIGHBOUR_EDGES), ("corner", arith.NEIGHBOUR_CORNERS)):
        total = np.zeros_like(m)
        for dr, dc in offsets:
            q = index + dr * row + dc
            exists = (c + dc >= 0) & (c + dc < row) & (r + dr >= 0) & (q < ppv)
            q = np.where(exists, q, index)
            take = exists & usable[q]
            total += np.where(take[:, None], m[q], m)
        sums[name] = total - 4 * m
    value = (m + np.asarray(edge_gains) / 32768.0 * sums["edge"]
             + np.asarray(corner_gains) / 32768.0 * sums["corner"])
    shared = np.clip(np.floor(value + 0.5), 0, (1 << 22) - 1)
    return np.where(usable[:, None], shared, m).astype(np.int64).tolist()


def test_sharing_against_float_on_random_windows():
    import numpy as np

    rng = np.random.default_rng(11)
    for trial in range(300):
        bins = int(rng.integers(2, 7))
        row = int(rng.integers(1, 12))
        ppv = int(rng.integers(1, 6 * row + 2))
        scale = int(rng.choice([1 << 4, 1 << 12, 1 << 20]))
        counts = rng.integers(0, scale, size=(ppv, bins))
        if trial % 5 == 0:
            counts[:] = (1 << 20) - 1
            counts[rng.random(ppv) < 0.5] = 0
        counts = counts.tolist()
        usable = (rng.random(ppv) > 0.15).tolist()
        edge_gains = rng.integers(-0x8000, 0x8000, size=bins).tolist()
        corner_gains = rng.integers(-0x8000, 0x8000, size=bins).tolist()
        if trial % 7 == 0:
            edge_gains = corner_gains = [-0x8000] * bins
        expected = window_float(counts, row, usable, edge_gains, corner_gains)
        got = [arith.charge_sharing(p, row, ppv, counts, usable.__getitem__, edge_gains,
                                    corner_gains) for p in range(ppv)]
        assert got == expected, (trial, row, ppv)
