"""Unit test of pmd_rate_corr against the reference model, with stalls on both sides."""

import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from pmd_model import arith

SEED = int(os.environ.get("PMD_SEED", "20250612"))
BINS = 4
BIN_WIDTH = 2
COUNT_W = 16
CORR_W = 20
COEF_W = 24
MODE_W = 4
RATE_SHIFT_W = 5
SEGMENTS = 32
FLAG_STARVED = 0
FLAG_SATURATED = 1
FLAG_PADDED = 5
PILEUP = 1 << arith.MODE_PILEUP
CHARGE_SHARING = 1 << arith.MODE_CHARGE_SHARING
TABLE_RATE = 0
TABLE_PILEUP = 5
CLOCK_NS = 2
WATCHDOG_CYCLES = 200000
COEF_MIN = -(1 << 23)
COEF_MAX = (1 << 23) - 1


def configure(dut):
    """Take the number of bins and the mode width from the port widths."""
    global BINS, BIN_WIDTH, MODE_W
    BINS = len(dut.in_count_i) // COUNT_W
    MODE_W = len(dut.modes_i) // 2
    BIN_WIDTH = max(1, (BINS - 2).bit_length())
    dut._log.info("BINS %d", BINS)


def period(modes):
    """Cycles a pixel of the rate corrector in a pixel's mode."""
    return 3 * BINS if modes & PILEUP else max(BINS + 2, 5)


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def cycle():
    return get_sim_time("ns") // CLOCK_NS


# TABLES AND PARAMETERS
def random_segments(rng, style):
    segments = []
    for _ in range(SEGMENTS):
        if style == "extreme":
            pick = [COEF_MIN, COEF_MAX, 0, rng.randint(COEF_MIN, COEF_MAX)]
            segments.append(tuple(rng.choice(pick) for _ in range(3)))
        else:
            # gains near 1.0 with modest slopes, as a dead-time table looks
            g0 = (1 << 20) + rng.randint(-(1 << 18), 1 << 19)
            g1 = rng.randint(-(1 << 20), 1 << 20)
            g2 = rng.randint(-(1 << 19), 1 << 19)
            segments.append((g0, g1, g2))
    return segments


def pileup_table(rng, style):
    """32 segments of BINS - 1 pairs (p0, p1), signed Q1.23."""
    table = []
    for segment in range(SEGMENTS):
        pairs = []
        for _ in range(BINS - 1):
            if style == "extreme":
                pick = [COEF_MIN, COEF_MAX, 0, -1, 1, rng.randint(COEF_MIN, COEF_MAX)]
                pairs.append((rng.choice(pick), rng.choice(pick)))
            elif style == "strong":
                pairs.append((rng.randint(-(1 << 22), 1 << 22), rng.randint(-(1 << 22), 1 << 22)))
            else:
                # spill fractions of a few percent rising with the rate
                fraction = 0.002 + 0.0015 * segment + rng.uniform(-0.001, 0.001)
                pairs.append((int(fraction * (1 << 23)), rng.randint(-(1 << 17), 1 << 18)))
        table.append(pairs)
    return table


def constant_pileup(p0, p1):
    return [[(p0, p1)] * (BINS - 1) for _ in range(SEGMENTS)]


@dataclass
class Epoch:
    rate_shift: int = 12
    starve_min: int = 1
    sat_level: int = 0xFFFF
    modes: int = 0
    pileup_copy: int = 0


@dataclass
class Setup:
    """Tables of both copies and the parameters and selects of both epochs."""

    rate: list
    pileup: list
    rate_copy: int = 0
    epochs: list = field(default_factory=lambda: [Epoch(), Epoch()])

    def expected(self, counts, epoch, flags):
        params = self.epochs[epoch]
        pileup = self.pileup[params.pileup_copy] if params.modes & PILEUP else None
        corrected, starved, saturated = arith.rate_correct(
            counts,
            self.rate[self.rate_copy ^ epoch],
            params.rate_shift,
            params.starve_min,
            params.sat_level,
            pileup,
        )
        out_flags = flags
        if not flags & (1 << FLAG_PADDED):
            if any(starved):
                out_flags |= 1 << FLAG_STARVED
            if any(saturated):
                out_flags |= 1 << FLAG_SATURATED
        mask = sum(1 << b for b, s in enumerate(starved) if s)
        packed = sum(v << (CORR_W * b) for b, v in enumerate(corrected))
        return mask, out_flags, packed

    def pileup_sums(self, counts, epoch):
        """n_b - s_b + s_(b+1) before the clamp, for the log of a mismatch."""
        params = self.epochs[epoch]
        if not params.modes & PILEUP:
            return None
        segment, dxf = arith.rate_segment(sum(counts), params.rate_shift)
        spill = [0] * (BINS + 1)
        for b, (p0, p1) in enumerate(self.pileup[params.pileup_copy][segment], start=1):
            fraction = arith.sat(p0 + arith.rnd(p1 * dxf, 16), COEF_W)
            spill[b] = arith.rnd(fraction * counts[b - 1], arith.PILEUP_SHIFT)
        return [counts[b] - spill[b] + spill[b + 1] for b in range(BINS)]


def random_epoch(rng, modes=None):
    return Epoch(
        rate_shift=rng.choice([0, 8, 12, 16, rng.randrange(17)]),
        starve_min=rng.choice([0, 1, 100, rng.randrange(1 << 16)]),
        sat_level=rng.choice([0xFFFF, 0, 60000, rng.randrange(1 << 16)]),
        modes=rng.randrange(1 << MODE_W) if modes is None else modes,
        pileup_copy=rng.randrange(2),
    )


def apply(dut, setup):
    def per_epoch(name, width):
        return sum(getattr(e, name) << (width * n) for n, e in enumerate(setup.epochs))

    dut.rate_shift_i.value = per_epoch("rate_shift", RATE_SHIFT_W)
    dut.starve_min_i.value = per_epoch("starve_min", COUNT_W)
    dut.sat_level_i.value = per_epoch("sat_level", COUNT_W)
    dut.modes_i.value = per_epoch("modes", MODE_W)
    dut.rate_copy_i.value = setup.rate_copy
    dut.pileup_copy_i.value = per_epoch("pileup_copy", 1)


# DRIVERS
async def table_write(dut, table, copy, addr, data):
    await FallingEdge(dut.clk_i)
    dut.table_write_valid_i.value = 1
    dut.table_id_i.value = table
    dut.table_copy_i.value = copy
    dut.table_addr_i.value = addr
    dut.table_data_i.value = data


async def table_idle(dut):
    await FallingEdge(dut.clk_i)
    dut.table_write_valid_i.value = 0


async def write_table(dut, copy, segments):
    for s, (g0, g1, g2) in enumerate(segments):
        for beat in range(2):
            if beat == 0:
                data = to_unsigned(g0, 32) | (to_unsigned(g1, 32) << 32)
            else:
                data = to_unsigned(g2, 32) | (0xABCD << 32)
            # junk above bit 23 of each word must be ignored
            data |= 0xA5 << 24
            await table_write(dut, TABLE_RATE, copy, 2 * s + beat, data)
    await table_idle(dut)


async def write_pileup(dut, copy, table, rng=None):
    for s, pairs in enumerate(table):
        for b, (p0, p1) in enumerate(pairs, start=1):
            junk = (0x5A, 0xC3) if rng is None else (rng.getrandbits(8), rng.getrandbits(8))
            data = to_unsigned(p0, 24) | (junk[0] << 24) | (to_unsigned(p1, 24) << 32) | (junk[1] << 56)
            await table_write(dut, TABLE_PILEUP, copy, (s << BIN_WIDTH) | (b - 1), data)
    await table_idle(dut)


async def write_all(dut, setup):
    for copy in range(2):
        await write_table(dut, copy, setup.rate[copy])
        if setup.pileup[copy] is not None:
            await write_pileup(dut, copy, setup.pileup[copy])


async def random_tables(dut, rng, rate_style="smooth", pileup_style=None):
    """Random tables of both copies written through the table port, PILEUP only with a style."""
    rate = [random_segments(rng, rate_style) for _ in range(2)]
    pileup = [pileup_table(rng, pileup_style) for _ in range(2)] if pileup_style else [None, None]
    setup = Setup(rate, pileup)
    await write_all(dut, setup)
    return setup


def random_counts(rng):
    pick = rng.randrange(9)
    if pick == 0:
        return [0xFFFF] * BINS
    if pick == 1:
        return [0] * BINS
    if pick == 2:
        return [rng.randrange(4) for _ in range(BINS)]
    if pick == 3:
        return [rng.choice([0, 1, 0xFFFE, 0xFFFF]) for _ in range(BINS)]
    if pick == 4:
        # a falling spectrum, as a low bin that spills into sparse upper bins
        top = rng.randrange(1 << COUNT_W)
        return [top >> (rng.randrange(1, 6) * b) for b in range(BINS)]
    return [rng.randrange(1 << COUNT_W) for _ in range(BINS)]


def split_total(rng, total):
    """Counts of BINS bins that sum to total, each below 2^16."""
    total = min(total, BINS * 0xFFFF)
    counts = [0] * BINS
    left = total
    for n, b in enumerate(rng.sample(range(BINS), BINS)):
        others = BINS - 1 - n
        counts[b] = rng.randint(max(0, left - others * 0xFFFF), min(0xFFFF, left))
        left -= counts[b]
    return counts


def random_pixels(rng, count, epochs=(0, 1), run=6, pad_percent=10):
    """(counts, epoch, flags) in runs of one epoch, so the mode changes between runs."""
    pixels = []
    epoch = rng.choice(epochs)
    while len(pixels) < count:
        for _ in range(rng.randint(1, run)):
            flags = (1 << FLAG_PADDED) if rng.randrange(100) < pad_percent else 0
            counts = [0] * BINS if flags else random_counts(rng)
            pixels.append((counts, epoch, flags))
        epoch = rng.choice(epochs)
    return pixels[:count]


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.expected = []
        self.checked = 0
        self.errors = 0
        self.in_times = []
        self.out_times = []

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.in_valid_i.value = 0
        dut.out_ready_i.value = 0
        dut.table_write_valid_i.value = 0
        dut.table_id_i.value = TABLE_RATE
        dut.modes_i.value = 0
        dut.pileup_copy_i.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def monitor(self, ready_percent):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            ready = self.rng.randrange(100) < ready_percent
            dut.out_ready_i.value = int(ready)
            await RisingEdge(dut.clk_i)
            if ready and int(dut.out_valid_o.value):
                self.out_times.append(cycle())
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
                want, counts, sums = self.expected.pop(0)
                if got != want:
                    self.errors += 1
                    if self.errors < 10:
                        dut._log.error(
                            "pixel %d counts %s (pile-up sums %s) epoch %d: got %s want %s",
                            self.checked,
                            counts,
                            sums,
                            want[2],
                            describe(got),
                            describe(want),
                        )
                self.checked += 1

    async def drive(self, pixels, valid_percent, setup):
        dut = self.dut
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
            mask, out_flags, packed = setup.expected(counts, epoch, flags)
            want = (seq, index, epoch, out_flags, flux, mask, packed)
            self.expected.append((want, counts, setup.pileup_sums(counts, epoch)))
            await RisingEdge(dut.clk_i)
            while not int(dut.in_ready_o.value):
                await RisingEdge(dut.clk_i)
            self.in_times.append(cycle())
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = 0

    async def drain(self):
        cycles = 0
        while self.expected and cycles < WATCHDOG_CYCLES:
            await RisingEdge(self.dut.clk_i)
            cycles += 1
        assert not self.expected, f"{len(self.expected)} pixels never came out (watchdog)"


def describe(beat):
    seq, index, epoch, flags, flux, mask, packed = beat
    counts = [(packed >> (CORR_W * b)) & ((1 << CORR_W) - 1) for b in range(BINS)]
    return f"flags {flags:#04x} starved {mask:#x} counts {counts}"


async def stream(bench, setup, pixels, valid_percent, ready_percent):
    """Drive pixels under one setup and wait until all of them are checked."""
    monitor = cocotb.start_soon(bench.monitor(ready_percent))
    await bench.drive(pixels, valid_percent, setup)
    await bench.drain()
    await RisingEdge(bench.dut.clk_i)
    monitor.cancel()


def start_clock(dut, seed):
    configure(dut)
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    return random.Random(seed)


async def start(dut, seed):
    rng = start_clock(dut, seed)
    bench = Bench(dut, rng)
    await bench.reset()
    return bench, rng


async def run_case(dut, rng, style, shift, starve_min, sat_level, valid_percent, ready_percent, count):
    bench = Bench(dut, rng)
    await bench.reset()
    setup = await random_tables(dut, rng, rate_style=style)
    setup.rate_copy = rng.randrange(2)
    setup.epochs = [Epoch(shift, starve_min, sat_level), Epoch(shift, starve_min, sat_level)]
    apply(dut, setup)
    pixels = random_pixels(rng, count, run=1)
    await stream(bench, setup, pixels, valid_percent, ready_percent)
    assert bench.errors == 0, f"{bench.errors} mismatches"
    assert bench.checked == count
    return bench


# TESTS WITH PILE-UP CORRECTION OFF
@cocotb.test()
async def random_stalls(dut):
    """Random pixels, tables and parameters, with stalls on input and output."""
    rng = start_clock(dut, SEED)
    for shift in (0, 12, 16, rng.randrange(17)):
        style = rng.choice(["smooth", "extreme"])
        starve_min = rng.choice([0, 1, 100, rng.randrange(1 << 16)])
        sat_level = rng.choice([0xFFFF, 0, 60000, rng.randrange(1 << 16)])
        await run_case(dut, rng, style, shift, starve_min, sat_level, 70, 60, 300)


@cocotb.test()
async def table_end(dut):
    """Totals at, just above and far above the end of the table."""
    bench, rng = await start(dut, SEED + 1)
    setup = await random_tables(dut, rng)
    for shift in (12, 13, 11):
        setup.epochs = [Epoch(shift), Epoch(shift)]
        apply(dut, setup)
        edge = SEGMENTS << shift
        totals = [edge - 1, edge, edge + 1, edge * 2, BINS * 0xFFFF]
        pixels = [(split_total(rng, total), 0, 0) for total in totals]
        await stream(bench, setup, pixels, 100, 100)
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def throughput(dut):
    """Back-to-back pixels with the output always ready: one pixel every BINS + 2 cycles."""
    rng = start_clock(dut, SEED + 2)
    bench = await run_case(dut, rng, "smooth", 12, 1, 0xFFFF, 100, 100, 200)
    check_rate(dut, bench, 50, period(0))


def check_rate(dut, bench, skip, target):
    for name, times in (("input", bench.in_times), ("output", bench.out_times)):
        rate = (times[-1] - times[skip]) / (len(times) - 1 - skip)
        dut._log.info("%s: %.3f cycles per pixel (target %d)", name, rate, target)
        assert rate <= target + 0.01, f"{name}: {rate:.3f} cycles per pixel, target {target}"


# TESTS WITH PILE-UP CORRECTION
@cocotb.test()
async def pileup_random(dut):
    """Both copies of both tables, per-epoch modes and parameters, mixed epochs, random stalls."""
    bench, rng = await start(dut, SEED + 10)
    for round_number in range(6):
        style = ["plausible", "strong", "extreme"][round_number % 3]
        setup = Setup(
            [random_segments(rng, "smooth"), random_segments(rng, rng.choice(["smooth", "extreme"]))],
            [pileup_table(rng, style), pileup_table(rng, style)],
            rate_copy=rng.randrange(2),
        )
        await write_all(dut, setup)
        # at least one epoch with pile-up correction, and both on in some rounds
        setup.epochs = [random_epoch(rng, modes=PILEUP | rng.randrange(2)), random_epoch(rng)]
        rng.shuffle(setup.epochs)
        apply(dut, setup)
        pixels = random_pixels(rng, 250)
        valid, ready = rng.choice([(70, 60), (100, 40), (40, 100), (90, 90)])
        await stream(bench, setup, pixels, valid, ready)
        dut._log.info("round %d (%s): %d pixels checked, %d errors", round_number, style, bench.checked, bench.errors)
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def pileup_clamps(dut):
    """Spills that drive a bin below 0 and lift bins past 65,535, raw flags kept."""
    bench, rng = await start(dut, SEED + 11)
    unit_rate = [((1 << 20), 0, 0)] * SEGMENTS
    steep = [(rng.randint(1 << 19, 1 << 21), rng.randint(-(1 << 19), 1 << 19), 0) for _ in range(SEGMENTS)]
    five_percent = round(0.05 * (1 << 23))
    seventy_percent = round(0.7 * (1 << 23))
    setup = Setup([unit_rate, steep], [constant_pileup(five_percent, 0), constant_pileup(seventy_percent, 0)])
    await write_all(dut, setup)

    def padded(values):
        return (list(values) + [0] * BINS)[:BINS]

    cases = [
        padded((40000, 300, 50, 10)),
        padded((65000, 1000, 20, 5)),
        padded((65000, 65000, 65000, 65000, 65000, 65000)),
        padded((0xFFFF, 0, 0xFFFF, 0, 0xFFFF, 0)),
        padded((100, 40000, 300, 50, 10)),
        padded((1, 0, 0, 0, 0, 0)),
        padded((0, 0, 0, 0, 0, 0)),
    ]
    # every pairing of the two copies, rate gains and the raw flags
    for rate_copy in range(2):
        for copies in ((0, 1), (1, 0)):
            setup.rate_copy = rate_copy
            setup.epochs = [
                Epoch(rate_shift=12, starve_min=1, sat_level=0xFFFF, modes=PILEUP, pileup_copy=copies[0]),
                Epoch(rate_shift=12, starve_min=100, sat_level=60000, modes=PILEUP, pileup_copy=copies[1]),
            ]
            apply(dut, setup)
            pixels = [(counts, epoch, 0) for counts in cases for epoch in range(2)]
            pixels += [([0] * BINS, epoch, 1 << FLAG_PADDED) for epoch in range(2)]
            await stream(bench, setup, pixels, 100, rng.choice([100, 50]))
    assert bench.errors == 0, f"{bench.errors} mismatches"

    # the model reaches the cases that the test means
    r, top = arith.pileup_correct(padded((40000, 300, 50, 10)), [(five_percent, 0)] * (BINS - 1), 0)
    assert r[1] == 0 and r[0] == 42000, r
    r, top = arith.pileup_correct(padded((65000, 1000, 20, 5)), [(five_percent, 0)] * (BINS - 1), 0)
    assert top[0] and r[0] == 0xFFFF, (r, top)


@cocotb.test()
async def pileup_signed_fractions(dut):
    """Fractions of -1 and just below +1 on full counts, zero fractions, signed slopes."""
    bench, rng = await start(dut, SEED + 12)
    unit_rate = [((1 << 20), 0, 0)] * SEGMENTS
    # bin b gets k = -1 for even b and k = 1 - 2^-23 for odd b, so some bins sum to 3 * 65,535
    alternate = [[(COEF_MIN if b % 2 else COEF_MAX, 0) for b in range(1, BINS)] for _ in range(SEGMENTS)]
    negative = constant_pileup(-round(0.3 * (1 << 23)), 0)
    zero = constant_pileup(0, 0)
    # p1 of both signs at full size: dxf moves k across its range within a segment
    sloped = [[(0, COEF_MAX if (s + b) % 2 else COEF_MIN) for b in range(1, BINS)] for s in range(SEGMENTS)]
    full = [0xFFFF] * BINS
    for first, second in ((alternate, zero), (negative, sloped)):
        setup = Setup([unit_rate, random_segments(rng, "smooth")], [first, second])
        await write_all(dut, setup)
        setup.epochs = [
            Epoch(rate_shift=12, modes=PILEUP, pileup_copy=0),
            Epoch(rate_shift=16, modes=PILEUP, pileup_copy=1),
        ]
        apply(dut, setup)
        pixels = []
        for epoch in range(2):
            pixels.append((full, epoch, 0))
            pixels.append(([0xFFFF if b % 2 else 0 for b in range(BINS)], epoch, 0))
            pixels.append(([0 if b % 2 else 0xFFFF for b in range(BINS)], epoch, 0))
            for _ in range(20):
                pixels.append((random_counts(rng), epoch, 0))
        await stream(bench, setup, pixels, 80, 80)
    assert bench.errors == 0, f"{bench.errors} mismatches"
    r, top = arith.pileup_correct(full, alternate[0], 0)
    if BINS > 2:
        assert max(top), "no bin above 65,535 in the signed case"


@cocotb.test()
async def pileup_segments(dut):
    """Every segment at dx 0 and dx 2^RATE_SHIFT - 1, and totals past the end of the table."""
    bench, rng = await start(dut, SEED + 13)
    # large p1 so that a wrong dxf shows in k
    setup = await random_tables(dut, rng, pileup_style="strong")
    for shift in (0, 5, 11, 12, 16):
        setup.epochs = [
            Epoch(rate_shift=shift, modes=PILEUP, pileup_copy=0),
            Epoch(rate_shift=shift, modes=PILEUP | CHARGE_SHARING, pileup_copy=1),
        ]
        apply(dut, setup)
        pixels = []
        for segment in range(SEGMENTS + 2):
            for dx in (0, (1 << shift) - 1):
                total = (segment << shift) + dx
                if total <= BINS * 0xFFFF:
                    pixels.append((split_total(rng, total), rng.randrange(2), 0))
        pixels.append(([0xFFFF] * BINS, 0, 0))
        pixels.append(([0xFFFF] * BINS, 1, 0))
        await stream(bench, setup, pixels, 100, 70)
        segments = {min(sum(c) >> shift, SEGMENTS - 1) for c, _, _ in pixels}
        dut._log.info("rate shift %d: %d pixels over %d segments", shift, len(pixels), len(segments))
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def pileup_idle_copy_writes(dut):
    """Writes to the copies that no pixel reads while pixels stream, then a stream that reads them."""
    bench, rng = await start(dut, SEED + 14)
    setup = await random_tables(dut, rng, pileup_style="strong")
    setup.rate_copy = 0
    setup.epochs = [Epoch(modes=PILEUP, pileup_copy=0), Epoch(modes=PILEUP, pileup_copy=1)]
    apply(dut, setup)

    async def rewrite():
        for _ in range(3):
            setup.rate[1] = random_segments(rng, "smooth")
            setup.pileup[1] = pileup_table(rng, "strong")
            await write_table(dut, 1, setup.rate[1])
            await write_pileup(dut, 1, setup.pileup[1], rng)

    writer = cocotb.start_soon(rewrite())
    pixels = random_pixels(rng, 300, epochs=(0,))
    await stream(bench, setup, pixels, 90, 80)
    await writer
    pixels = random_pixels(rng, 100, epochs=(1,))
    await stream(bench, setup, pixels, 90, 80)
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def pileup_throughput(dut):
    """Back-to-back pixels with pile-up correction and the output always ready: one every 3 * BINS."""
    bench, rng = await start(dut, SEED + 15)
    setup = await random_tables(dut, rng, pileup_style="plausible")
    setup.epochs = [Epoch(modes=PILEUP), Epoch(modes=0)]
    apply(dut, setup)
    await stream(bench, setup, random_pixels(rng, 600, epochs=(0,), pad_percent=0), 100, 100)
    check_rate(dut, bench, 50, period(PILEUP))

    # with the mode off in the pixels' epoch, the rate is that of the mode-off schedule
    bench.in_times, bench.out_times = [], []
    await stream(bench, setup, random_pixels(rng, 300, epochs=(1,), pad_percent=0), 100, 100)
    check_rate(dut, bench, 50, period(0))
    assert bench.errors == 0, f"{bench.errors} mismatches"


@cocotb.test()
async def pileup_mode_change_rate(dut):
    """Runs of both modes back to back: a changed mode costs at most the new mode's period."""
    bench, rng = await start(dut, SEED + 16)
    setup = await random_tables(dut, rng, pileup_style="plausible")
    for on_epoch in range(2):
        setup.epochs = [Epoch(pileup_copy=0), Epoch(pileup_copy=1)]
        setup.epochs[on_epoch].modes = PILEUP
        apply(dut, setup)
        pixels = []
        epoch = rng.randrange(2)
        while len(pixels) < 400:
            length = rng.choice([1, 1, 2, 3, 5, 12])
            pixels += [(random_counts(rng), epoch, 0) for _ in range(length)]
            epoch ^= 1
        bench.in_times = []
        await stream(bench, setup, pixels, 100, 100)
        modes = [setup.epochs[e].modes for _, e, _ in pixels]
        times = bench.in_times
        changes = [n for n in range(1, len(pixels)) if modes[n] != modes[n - 1]]

        # the first pixel of a run waits at most its own period beyond the previous period
        for n in changes:
            late = times[n] - times[n - 1] - period(modes[n - 1])
            assert late <= period(modes[n]), f"pixel {n} starts {late} cycles late after a mode change"

        # and the runs as a whole keep the rates
        allowance = 0
        for n in range(1, len(pixels)):
            allowance += period(modes[n - 1]) + (period(modes[n]) if modes[n] != modes[n - 1] else 0)
            used = times[n] - times[0]
            assert used <= allowance, f"pixel {n} accepted {used} cycles after the first, allowance {allowance}"
        late = [times[n] - times[n - 1] - period(modes[n - 1]) for n in changes]
        dut._log.info(
            "pile-up in epoch %d: %d pixels, %d mode changes, start delay %d to %d cycles, %d cycles spare",
            on_epoch,
            len(pixels),
            len(changes),
            min(late),
            max(late),
            allowance - (times[-1] - times[0]),
        )
    assert bench.errors == 0, f"{bench.errors} mismatches"
