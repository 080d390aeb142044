"""Unit test of pmd_rate_corr against the count-rate formula, with stalls on both sides."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

SEED = int(os.environ.get("PMD_SEED", "20250612"))
BINS = 4
COUNT_W = 16
CORR_W = 20
COEF_W = 24
SEGMENTS = 32
FLAG_STARVED = 0
FLAG_SATURATED = 1
FLAG_PADDED = 5
WATCHDOG_CYCLES = 200000


def configure(dut):
    """Take the number of bins from the port width."""
    global BINS
    BINS = len(dut.in_count_i) // COUNT_W
    dut._log.info("BINS %d", BINS)


# REFERENCE FORMULA
def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat_signed(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def usat(value, width):
    return max(0, min((1 << width) - 1, value))


def correct(counts, segments, shift, starve_min, sat_level, flags):
    total = sum(counts)
    segment = total >> shift
    if segment > SEGMENTS - 1:
        segment = SEGMENTS - 1
        dx = (1 << shift) - 1
    else:
        dx = total & ((1 << shift) - 1)
    dxf = (dx << (16 - shift)) & 0xFFFF
    g0, g1, g2 = segments[segment]
    t1 = sat_signed(g1 + rnd(g2 * dxf, 16), COEF_W)
    gain = sat_signed(g0 + rnd(t1 * dxf, 16), COEF_W)
    corrected = [usat(rnd(gain * c, 20), CORR_W) for c in counts]
    starved = [c < starve_min or v == 0 for c, v in zip(counts, corrected)]
    saturated = any(c >= sat_level for c in counts)
    out_flags = flags
    if not flags & (1 << FLAG_PADDED):
        if any(starved):
            out_flags |= 1 << FLAG_STARVED
        if saturated:
            out_flags |= 1 << FLAG_SATURATED
    mask = sum(1 << b for b, s in enumerate(starved) if s)
    return corrected, mask, out_flags


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def random_segments(rng, style):
    segments = []
    for _ in range(SEGMENTS):
        if style == "extreme":
            pick = [-(1 << 23), (1 << 23) - 1, 0, rng.randint(-(1 << 23), (1 << 23) - 1)]
            segments.append(tuple(rng.choice(pick) for _ in range(3)))
        else:
            # gains near 1.0 with modest slopes, as a dead-time table looks
            g0 = (1 << 20) + rng.randint(-(1 << 18), 1 << 19)
            g1 = rng.randint(-(1 << 20), 1 << 20)
            g2 = rng.randint(-(1 << 19), 1 << 19)
            segments.append((g0, g1, g2))
    return segments


# DRIVERS
async def write_table(dut, copy, segments):
    for s, (g0, g1, g2) in enumerate(segments):
        for beat in range(2):
            await FallingEdge(dut.clk_i)
            dut.table_write_valid_i.value = 1
            dut.table_write_copy_i.value = copy
            dut.table_write_addr_i.value = 2 * s + beat
            if beat == 0:
                data = to_unsigned(g0, 32) | (to_unsigned(g1, 32) << 32)
            else:
                data = to_unsigned(g2, 32) | (0xABCD << 32)
            # junk above bit 23 of each word must be ignored
            data |= 0xA5 << 24
            dut.table_write_data_i.value = data
    await FallingEdge(dut.clk_i)
    dut.table_write_valid_i.value = 0


def random_counts(rng):
    pick = rng.randrange(8)
    if pick == 0:
        return [0xFFFF] * BINS
    if pick == 1:
        return [0] * BINS
    if pick == 2:
        return [rng.randrange(4) for _ in range(BINS)]
    if pick == 3:
        return [rng.choice([0, 1, 0xFFFE, 0xFFFF]) for _ in range(BINS)]
    return [rng.randrange(1 << COUNT_W) for _ in range(BINS)]


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.expected = []
        self.checked = 0
        self.errors = 0
        self.out_times = []

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.in_valid_i.value = 0
        dut.out_ready_i.value = 0
        dut.table_write_valid_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def monitor(self, ready_percent):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk_i)
            cycle += 1
            ready = self.rng.randrange(100) < ready_percent
            dut.out_ready_i.value = int(ready)
            await RisingEdge(dut.clk_i)
            if ready and int(dut.out_valid_o.value):
                self.out_times.append(cycle)
                got = (
                    int(dut.out_seq_o.value),
                    int(dut.out_index_o.value),
                    int(dut.out_epoch_o.value),
                    int(dut.out_flags_o.value),
                    int(dut.out_flux_o.value),
                    int(dut.out_starved_o.value),
                    int(dut.out_count_o.value),
                )
                if not self.expected:
                    self.errors += 1
                    dut._log.error("unexpected output %s", got)
                    continue
                want = self.expected.pop(0)
                if got != want:
                    self.errors += 1
                    if self.errors < 10:
                        dut._log.error("pixel %d: got %s want %s", self.checked, got, want)
                self.checked += 1

    async def drive(self, pixels, valid_percent, tables, params):
        dut = self.dut
        shift, starve_min, sat_level, copy = params
        for n, (counts, epoch, flags) in enumerate(pixels):
            seq = n % (1 << len(dut.in_seq_i))
            index = n % (1 << len(dut.in_index_i))
            flux = self.rng.randrange(1 << 32)
            await FallingEdge(dut.clk_i)
            while self.rng.randrange(100) >= valid_percent:
                dut.in_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.in_valid_i.value = 1
            dut.in_seq_i.value = seq
            dut.in_index_i.value = index
            dut.in_epoch_i.value = epoch
            dut.in_flags_i.value = flags
            dut.in_flux_i.value = flux
            dut.in_count_i.value = sum(c << (COUNT_W * b) for b, c in enumerate(counts))
            corrected, mask, out_flags = correct(
                counts, tables[copy ^ epoch], shift, starve_min, sat_level, flags
            )
            packed = sum(v << (CORR_W * b) for b, v in enumerate(corrected))
            self.expected.append((seq, index, epoch, out_flags, flux, mask, packed))
            await RisingEdge(dut.clk_i)
            while not int(dut.in_ready_o.value):
                await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = 0


async def run_case(dut, rng, style, shift, starve_min, sat_level, valid_percent, ready_percent, count):
    bench = Bench(dut, rng)
    await bench.reset()
    tables = [random_segments(rng, style), random_segments(rng, style)]
    await write_table(dut, 0, tables[0])
    await write_table(dut, 1, tables[1])
    copy = rng.randrange(2)
    dut.rate_shift_i.value = shift
    dut.starve_min_i.value = starve_min
    dut.sat_level_i.value = sat_level
    dut.rate_copy_i.value = copy
    pixels = []
    for _ in range(count):
        flags = (1 << FLAG_PADDED) if rng.randrange(10) == 0 else 0
        counts = [0] * BINS if flags else random_counts(rng)
        pixels.append((counts, rng.randrange(2), flags))
    monitor = cocotb.start_soon(bench.monitor(ready_percent))
    await bench.drive(pixels, valid_percent, tables, (shift, starve_min, sat_level, copy))
    cycles = 0
    while bench.expected and cycles < WATCHDOG_CYCLES:
        await RisingEdge(dut.clk_i)
        cycles += 1
    monitor.cancel()
    assert not bench.expected, f"{len(bench.expected)} pixels never came out (watchdog)"
    assert bench.errors == 0, f"{bench.errors} mismatches"
    assert bench.checked == count
    return bench


@cocotb.test()
async def random_stalls(dut):
    """Random pixels, tables and parameters, with stalls on input and output."""
    configure(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    rng = random.Random(SEED)
    for shift in (0, 12, 16, rng.randrange(17)):
        style = rng.choice(["smooth", "extreme"])
        starve_min = rng.choice([0, 1, 100, rng.randrange(1 << 16)])
        sat_level = rng.choice([0xFFFF, 0, 60000, rng.randrange(1 << 16)])
        await run_case(dut, rng, style, shift, starve_min, sat_level, 70, 60, 300)


@cocotb.test()
async def table_end(dut):
    """Totals at, just above and far above the end of the table."""
    configure(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    rng = random.Random(SEED + 1)
    bench = Bench(dut, rng)
    await bench.reset()
    tables = [random_segments(rng, "smooth"), random_segments(rng, "smooth")]
    await write_table(dut, 0, tables[0])
    await write_table(dut, 1, tables[1])
    for shift in (12, 13, 11):
        dut.rate_shift_i.value = shift
        dut.starve_min_i.value = 1
        dut.sat_level_i.value = 0xFFFF
        dut.rate_copy_i.value = 0
        edge = SEGMENTS << shift
        totals = [edge - 1, edge, edge + 1, edge * 2, BINS * 0xFFFF]
        pixels = []
        for total in totals:
            left = min(total, BINS * 0xFFFF)
            counts = []
            for _ in range(BINS):
                counts.append(min(0xFFFF, left))
                left -= counts[-1]
            if rng.randrange(2):
                counts.reverse()
            pixels.append((counts, 0, 0))
        monitor = cocotb.start_soon(bench.monitor(100))
        await bench.drive(pixels, 100, tables, (shift, 1, 0xFFFF, 0))
        for _ in range(60):
            await RisingEdge(dut.clk_i)
        monitor.cancel()
        assert not bench.expected, "pixels missing"
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def throughput(dut):
    """Back-to-back pixels with the output always ready: one pixel every BINS + 2 cycles."""
    configure(dut)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    rng = random.Random(SEED + 2)
    bench = await run_case(dut, rng, "smooth", 12, 1, 0xFFFF, 100, 100, 200)
    times = bench.out_times
    span = times[-1] - times[50]
    period = span / (len(times) - 1 - 50)
    target = max(BINS + 2, 5)
    dut._log.info("cycles per pixel %.3f (target %d)", period, target)
    assert period <= target + 0.01, f"{period:.3f} cycles per pixel, target {target}"
