import dataclasses

import numpy as np

import calibration as cal
from calibration import AIR, Descriptor
from neighbour_stimulus import ModesMixin, q15
from pmd_tb import (IRQ_COMMIT_DONE, IRQ_ENABLE, IRQ_LOAD_DONE, IRQ_LOAD_ERROR, IRQ_STATUS,
                    LOAD_BUSY, LOAD_PENDING, LOAD_STATUS, MODE_CHARGE_SHARING, MODE_PILEUP, STATUS,
                    Testbench, TestbenchError)

PILEUP = cal.pmd_cal.PILEUP

# FIELDS
STATUS_HOLD = 1 << 4
FLAG_STARVED = 1 << 0
FLAG_SATURATED = 1 << 1
SUMMARY_NEW_CALIBRATION = 1 << 4

ERR_CRC = 2
ERR_LENGTH = 5
ERR_INVALID = 8
ERR_INCOMPLETE = 9
ERR_MODE_TABLE = 12

SEGMENTS = 32
FRACTION_SHIFT = 23
K_MAX = (1 << 23) - 1
K_MIN = -(1 << 23)

# Gains of bins 0 to 5 for the views with charge sharing as well
EDGE = (0.12, -0.06, 0.09, 0.15, 0.05, -0.1)
CORNER = (0.04, 0.03, -0.05, 0.08, 0.02, 0.05)


# TESTBENCH
class PileupTestbench(ModesMixin, Testbench):
    pass


def params_with_modes(calibration, pileup=True, charge_sharing=False, **changes):
    """Staging parameters of a set with the modes; gains go with charge sharing."""
    params = dict(calibration.params(), modes=(MODE_PILEUP if pileup else 0)
                  | (MODE_CHARGE_SHARING if charge_sharing else 0))
    if charge_sharing:
        bins = calibration.cfg.BINS
        params["edge_gain"] = [q15(k) for k in EDGE[:bins]]
        params["corner_gain"] = [q15(k) for k in CORNER[:bins]]
    params.update(changes)
    return params


# PILEUP TABLES
# A table is 32 segments, each a list of BINS - 1 pairs (p0, p1) for b = 1 to BINS - 1.
def fraction(value):
    """A spill fraction as a signed Q1.23 integer, clamped to the coefficient range."""
    return max(K_MIN, min(K_MAX, round(value * (1 << FRACTION_SHIFT))))


def constant_table(fractions, overrides=None):
    """k_b = fractions[b - 1] in every segment (p1 = 0), with whole segments replaced by
    overrides (segment -> list of pairs)."""
    row = [(fraction(k), 0) if isinstance(k, float) else (k, 0) for k in fractions]
    table = [list(row) for _ in range(SEGMENTS)]
    for segment, pairs in (overrides or {}).items():
        table[segment] = list(pairs)
    return table


def plausible_table(config, seed, scale=1.0, rate_shift=12):
    """Spill fractions of a few percent that rise with the rate, scale times the generator's."""
    return cal.pmd_cal.pileup_table(config, rate_shift, seed=seed, strength=0.04 * scale)


def strong_table(config, seed, rate_shift=12):
    """Fractions over the whole signed range, some at -1 and 1 - 2^-23."""
    return cal.pmd_cal.pileup_table(config, rate_shift, seed=seed, strong=True)


def pileup_descriptor(config, table, **fields):
    return Descriptor(PILEUP, cal.pmd_cal.pileup_image(config, table), **fields)


# SPECIFICATION
# Written from the specification's Pile-up correction apart from the model, so that the flags
# of the clamp tests are checked against a second reading of it.
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat24(value):
    return max(K_MIN, min(K_MAX, value))


def segment_of(total, rate_shift):
    segment = total >> rate_shift
    if segment > 31:
        return 31, ((1 << rate_shift) - 1) << (16 - rate_shift)
    return segment, (total & ((1 << rate_shift) - 1)) << (16 - rate_shift)


@dataclasses.dataclass
class Spill:
    segment: int
    fractions: list  # k_b for b = 1 to BINS - 1
    sums: list  # n_b - s_b + s_(b+1) before the clamp
    counts: list  # r_b after the clamp

    @property
    def top(self):
        return [s > 0xFFFF for s in self.sums]

    @property
    def below(self):
        return [s < 0 for s in self.sums]


def spill(counts, table, rate_shift):
    bins = len(counts)
    segment, dxf = segment_of(sum(counts), rate_shift)
    fractions = [sat24(p0 + rnd(p1 * dxf, 16)) for p0, p1 in table[segment]]
    spills = [0] + [rnd(k * counts[b], FRACTION_SHIFT) for b, k in enumerate(fractions)] + [0]
    sums = [counts[b] - spills[b] + spills[b + 1] for b in range(bins)]
    return Spill(segment, fractions, sums, [max(0, min(0xFFFF, s)) for s in sums])


def expected_flags(counts, table, rate_shift, starve_min, sat_level):
    """STARVED and SATURATED of a pixel with pile-up on and a flat rate table (gain 1.0)."""
    result = spill(counts, table, rate_shift)
    starved = any(n < starve_min or r == 0 for n, r in zip(counts, result.counts))
    saturated = any(n >= sat_level or top for n, top in zip(counts, result.top))
    return (FLAG_STARVED if starved else 0) | (FLAG_SATURATED if saturated else 0)


# PIXELS
def spread_counts(rng, count, bins, high=150_000):
    """Pixels whose totals are spread over every rate segment, split at random among the bins."""
    pixels = []
    for _ in range(count):
        total = int(rng.integers(0, high))
        weights = rng.dirichlet(np.ones(bins))
        pixels.append([int(min(0xFFFF, v)) for v in np.floor(weights * total)])
    return pixels


def uniform_counts(rng, count, bins):
    return [[int(v) for v in rng.integers(0, 1 << 16, size=bins)] for _ in range(count)]


# LOADED
def loaded_copies(value, table):
    """Copies of a table whose loaded bit is set, from a LOADED read."""
    return [copy for copy in (0, 1) if value >> (8 * copy + table) & 1]


def check_loaded(value, expected):
    """expected maps a table to the number of its loaded copies."""
    if value & ~0x2F2F:
        raise TestbenchError(f"LOADED 0x{value:04x} sets a bit outside the table fields")
    for table, count in expected.items():
        copies = loaded_copies(value, table)
        if len(copies) != count:
            raise TestbenchError(f"LOADED 0x{value:04x}: table {table} has {len(copies)} loaded "
                                 f"copies, expected {count}")


# LISTS
async def start_pending_list(tb, descriptors, params):
    """A list that ends while a view is active, so its commit waits."""
    commits = tb.commits_seen
    await tb.start_list(descriptors, params)
    status = await tb.wait_list_end()
    if error_fields(status) != (0, 0):
        raise TestbenchError(f"LOAD_STATUS 0x{status:08x}")
    if tb.commits_seen != commits:
        raise TestbenchError("the commit took effect while the view was still active")
    status = await tb.read(LOAD_STATUS, check=False)
    if not status & LOAD_PENDING:
        raise TestbenchError(f"LOAD_STATUS 0x{status:08x} without PENDING while the view is active")


def error_fields(status):
    return (status >> 8) & 0xF, (status >> 16) & 0xFF


async def check_irq_line(tb, bits, level):
    """irq_o with only the given IRQ_ENABLE bits set, the commit watch paused meanwhile."""
    tb.watch_commits = False
    await tb.write(IRQ_ENABLE, bits)
    await tb.cycles(4)
    seen = int(tb.dut.irq_o.value)
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await tb.cycles(4)
    tb.watch_commits = True
    if seen != level:
        raise TestbenchError(f"irq_o {seen} with IRQ_ENABLE 0x{bits:03x}, expected {level}")


async def refused(tb, descriptors, params, code, index, quiesce=False):
    """A list that must end with code at index, raise LOAD_ERROR and commit nothing."""
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE | IRQ_LOAD_ERROR)
    commits = tb.commits_seen
    await tb.start_list(descriptors, params, quiesce=quiesce)
    status = await tb.wait_list_end()
    if error_fields(status) != (code, index):
        raise TestbenchError(f"LOAD_STATUS 0x{status:08x}, expected error {code} at index {index}")
    events = await tb.read(IRQ_STATUS)
    if not events & IRQ_LOAD_ERROR or events & IRQ_LOAD_DONE:
        raise TestbenchError(f"IRQ_STATUS 0x{events:03x} after a refused list")
    await check_irq_line(tb, IRQ_COMMIT_DONE | IRQ_LOAD_ERROR, 1)
    await tb.write(IRQ_STATUS, IRQ_LOAD_ERROR)
    await check_irq_line(tb, IRQ_COMMIT_DONE | IRQ_LOAD_ERROR, 0)
    await tb.cycles(64)
    status = await tb.read(LOAD_STATUS)
    if status & (LOAD_BUSY | LOAD_PENDING):
        raise TestbenchError(f"LOAD_STATUS 0x{status:08x} after the refusal")
    if await tb.read(STATUS) & STATUS_HOLD:
        raise TestbenchError("STATUS.HOLD still set after a refused quiesced list")
    if tb.commits_seen != commits:
        raise TestbenchError("a refused list committed")
    return status


async def accepted(tb, descriptors, params, quiesce=False):
    """A list that must end well and commit."""
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE | IRQ_LOAD_ERROR)
    commits = tb.commits_seen
    status = await tb.load(descriptors, params, quiesce=quiesce)
    if error_fields(status) != (0, 0):
        raise TestbenchError(f"LOAD_STATUS 0x{status:08x} after a good list")
    if tb.commits_seen != commits + 1:
        raise TestbenchError(f"{tb.commits_seen - commits} commits for one good list")
    events = await tb.read(IRQ_STATUS)
    if not events & IRQ_LOAD_DONE or events & IRQ_LOAD_ERROR:
        raise TestbenchError(f"IRQ_STATUS 0x{events:03x} after a good list")
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE)
    return status


def full_list(calibration, pileup_table=None, groups=None):
    """Every copied table, PILEUP when a table is given, and the given groups (those of the map
    if None)."""
    descriptors = cal.table_list(calibration, coef_groups=groups)
    if pileup_table is not None:
        descriptors.insert(len(cal.COPY_TABLES), pileup_descriptor(calibration.cfg, pileup_table))
    return descriptors


def shifted_air(config, calibration, delta):
    air = [[max(0, min(value + delta, 0xFFFF)) for value in entry] for entry in calibration.air]
    return Descriptor(AIR, cal.pmd_cal.air_image(config, air))
