"""Unit test of pmd_log_unit against the log formula and float64 ln."""

import decimal
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

SEED = 20250611
SAMPLES = 20000
FRAC_W = 20
LOG_W = 25
STALL_PERCENT = 20
GAP_PERCENT = 10
WATCHDOG_CYCLES = 60000


# REFERENCE FORMULA
def _round_half_up(value):
    return int((value + decimal.Decimal("0.5")).to_integral_value(rounding=decimal.ROUND_FLOOR))


def reference_tables():
    decimal.getcontext().prec = 50
    scale = decimal.Decimal(2) ** FRAC_W
    t = [_round_half_up((1 + decimal.Decimal(i) / 256).ln() * scale) for i in range(257)]
    d = [t[i + 1] - t[i] for i in range(256)]
    ln2 = decimal.Decimal(2).ln()
    e = [_round_half_up(k * ln2 * scale) for k in range(32)]
    return t[:256], d, e


T_TABLE, D_TABLE, E_TABLE = reference_tables()


def member_terms():
    """S[n] = round(ln(4 / n) * 2^20) for n = 1 to 3, and 0 for a full block or a pixel."""
    decimal.getcontext().prec = 50
    scale = decimal.Decimal(2) ** FRAC_W
    terms = {n: _round_half_up((decimal.Decimal(4) / n).ln() * scale) for n in (1, 2, 3)}
    assert terms == {1: 1453635, 2: 726817, 3: 301657}, terms
    return terms


S_TABLE = member_terms()
BLOCK_MAX = (1 << 24) - 1


def block_log_q20(n, members):
    """L'(n) of a block with the given good members."""
    return log_q20(n) + S_TABLE.get(members, 0)


def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def log_q20(n):
    e = n.bit_length() - 1
    m = (n << (31 - e)) & 0xFFFFFFFF
    i = (m >> 23) & 0xFF
    r = (m >> 7) & 0xFFFF
    return E_TABLE[e] + T_TABLE[i] + rnd(D_TABLE[i] * r, 16)


def log_q20_array(n):
    t = np.array(T_TABLE, dtype=np.int64)
    d = np.array(D_TABLE, dtype=np.int64)
    e_table = np.array(E_TABLE, dtype=np.int64)
    e = np.array([int(v).bit_length() - 1 for v in n], dtype=np.int64)
    m = (n << (31 - e)) & 0xFFFFFFFF
    i = (m >> 23) & 0xFF
    r = (m >> 7) & 0xFFFF
    return e_table[e] + t[i] + ((d[i] * r + (1 << 15)) >> 16)


def float_error_lsb(n, value_q20):
    """Distance in Q4.12 LSB between rnd(L, 8) and round(ln(n) * 4096)."""
    reference = np.round(np.log(np.asarray(n, dtype=np.float64)) * 4096.0).astype(np.int64)
    return np.abs(((np.asarray(value_q20, dtype=np.int64) + 128) >> 8) - reference)


def stimulus():
    rng = np.random.default_rng(SEED)
    sample = [int(v) for v in rng.integers(1, 1 << 20, size=SAMPLES)]
    edges = [1, (1 << 20) - 1]
    edges += [1 << k for k in range(32)]
    edges += [3, 255, 257, (1 << 16) - 1, (1 << 20) + 1, 0x7FFFFFFF, 0x80000001, 0xDEADBEEF, 0xFFFFFFFE,
              0xFFFFFFFF]
    return edges + sample


async def run_unit(dut, values, members, seed):
    """Values through the pipeline with random stalls and gaps, each against L plus its member term."""
    expected = [block_log_q20(v, m) for v, m in zip(values, members)]
    assert all(0 <= v < (1 << LOG_W) for v in expected)

    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    dut.advance_i.value = 0
    dut.in_valid_i.value = 0
    dut.in_value_i.value = 0
    dut.in_tag_i.value = 0
    dut.in_members_i.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1

    control = random.Random(seed)
    sent = 0
    received = []
    predicted_next = None
    cycles = 0
    while len(received) < len(values):
        await FallingEdge(dut.clk_i)
        cycles += 1
        assert cycles < WATCHDOG_CYCLES, "watchdog: log unit stopped producing results"

        if predicted_next is not None:
            valid_now = int(dut.out_valid_o.value)
            assert valid_now == predicted_next[0], "next_valid_o did not reach the output"
            if valid_now:
                assert int(dut.out_tag_o.value) == predicted_next[1], "next_tag_o did not reach the output"

        advance = control.randrange(100) >= STALL_PERCENT
        if sent < len(values) and control.randrange(100) >= GAP_PERCENT:
            dut.in_valid_i.value = 1
            dut.in_value_i.value = values[sent]
            dut.in_tag_i.value = sent
            dut.in_members_i.value = members[sent]
            if advance:
                sent += 1
        else:
            dut.in_valid_i.value = 0
            dut.in_members_i.value = control.randrange(8)
        dut.advance_i.value = int(advance)

        if advance:
            predicted_next = (int(dut.next_valid_o.value),
                              int(dut.next_tag_o.value) if int(dut.next_valid_o.value) else None)
        else:
            predicted_next = None

        if advance and int(dut.out_valid_o.value):
            tag = int(dut.out_tag_o.value)
            value = int(dut.out_value_o.value)
            assert tag == len(received), f"result {len(received)} arrived with tag {tag}"
            assert value == expected[tag], (f"L({values[tag]}) with {members[tag]} members = {value}, "
                                            f"formula gives {expected[tag]}")
            received.append(value)
    return received, cycles


# TESTS
@cocotb.test()
async def test_model_exhaustive(dut):
    """The formula is within 1 LSB of Q4.12 for every count from 1 to 2^20 - 1."""
    n = np.arange(1, 1 << 20, dtype=np.int64)
    worst = int(np.max(float_error_lsb(n, log_q20_array(n))))
    dut._log.info("worst model error over 1 .. 2^20 - 1: %d LSB", worst)
    assert worst <= 1


@cocotb.test()
async def test_log_unit(dut):
    """Sampled counts and edges through the pipeline, with stalls and gaps."""
    values = stimulus()
    expected = [log_q20(v) for v in values]
    assert all(0 <= v < (1 << LOG_W) for v in expected)
    worst = int(np.max(float_error_lsb(values, expected)))
    assert worst <= 1, f"reference formula misses the bound by {worst} LSB"

    received, cycles = await run_unit(dut, values, [0] * len(values), SEED)
    worst = int(np.max(float_error_lsb(values, received)))
    dut._log.info("%d counts checked, worst error %d LSB of Q4.12, %d cycles", len(received), worst, cycles)
    assert worst <= 1


@cocotb.test()
async def test_member_terms(dut):
    """Block log inputs up to 2^24 - 1 with every member count, 0 to 4 and the unused 5 to 7."""
    rng = random.Random(SEED + 1)
    values = [1, 2, 3, (1 << 20) - 1, 4 * ((1 << 20) - 1), (1 << 22) - 1, 1 << 23, BLOCK_MAX - 1, BLOCK_MAX]
    values += [rng.randint(1, BLOCK_MAX) for _ in range(3000)]
    values += [rng.randint(1, 1 << rng.randint(1, 24)) for _ in range(1000)]
    values = [v for v in values for _ in range(2)]
    members = [k % 8 if k < 64 else rng.choice((0, 1, 2, 3, 4, 4, rng.randrange(8))) for k in range(len(values))]
    received, cycles = await run_unit(dut, values, members, SEED + 2)
    counts = {m: members.count(m) for m in range(8)}
    dut._log.info("%d block logs checked in %d cycles, members %s", len(received), cycles, counts)
    assert all(counts.values())
