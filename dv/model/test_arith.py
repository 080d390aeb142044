import math

import pytest

from pmd_model import Config
from pmd_model import arith
from pmd_model.arith import (FLAG_REPLACED, FLAG_UNREPLACEABLE, horner, line_integral, log_l,
                             log_q412, log_tables, output_round, postorder, rate_correct, rate_gain,
                             replace_row, rnd, sat, slot_schedule, usat)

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
