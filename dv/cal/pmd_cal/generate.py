"""Calibration sets: rate tables, air references, maps and fitted coefficients."""

from dataclasses import dataclass, field, replace

import numpy as np

from pmd_model import arith
from pmd_model.arith import postorder

from . import physics
from .images import AIR, BAD, COEF, MAP, PILEUP, RATE, ListBuilder, air_image, bad_image, coef_image
from .images import map_image, pileup_image, rate_image

COEF_LIMIT = (1 << 23) - 1
Q420 = 1 << 20
Q123 = 1 << 23


# RATE TABLE
def rate_table(rate_shift, tau, paralyzable=False):
    """32 segments (g0, g1, g2) in Q4.20 of the dead-time gain over the measured total."""
    table = []
    width = 1 << rate_shift
    f = np.linspace(0.0, 1.0, 33)
    basis = np.stack([np.ones_like(f), f, f * f], axis=1)
    for segment in range(32):
        gain = physics.dead_time_gain((segment + f) * width, tau, paralyzable)
        coefficients, *_ = np.linalg.lstsq(basis, gain, rcond=None)
        table.append(tuple(int(np.clip(np.rint(c * Q420), -COEF_LIMIT - 1, COEF_LIMIT))
                           for c in coefficients))
    return table


# PILEUP TABLE
def pileup_table(cfg, rate_shift, seed=1, strength=0.04, strong=False):
    """32 segments of BINS - 1 pairs (p0, p1), signed Q1.23, the spill fraction of bin b - 1 into b.

    Each fraction follows strength * x * exp(1 - x) over the measured total, x being the total
    over the bin's peak rate, so it rises from 0 by a few percent over the table.  Bin 1 peaks
    inside the table and its last segments fall (p1 < 0); the other bins peak beyond it.  A
    strong table draws p0 and p1 over the whole signed range instead, with some entries at
    -1 and 1 - 2^-23, so that spills reach both clamps of the corrected count.
    """
    rng = np.random.default_rng([seed, PILEUP])
    spills = cfg.BINS - 1
    if strong:
        p0 = rng.integers(-Q123, Q123, size=(32, spills))
        p1 = rng.integers(-Q123, Q123, size=(32, spills))
        p0[::4] = -Q123
        p0[2::4] = COEF_LIMIT
        return [[(int(a), int(b)) for a, b in zip(p0[s], p1[s])] for s in range(32)]

    width = 1 << rate_shift
    end = 32.0 * width
    lower = 1.0 + 0.5 * (spills - 1 - np.arange(spills)) / max(1, spills)  # low bins spill more
    scale = strength * lower * rng.uniform(0.8, 1.2, size=spills)
    peak = end * rng.uniform(1.5, 3.0, size=spills)
    peak[0] = end * rng.uniform(0.6, 0.8)
    totals = np.arange(33)[:, None] * width / peak[None, :]
    fraction = scale * totals * np.exp(1.0 - totals)
    p0 = np.rint(fraction[:-1] * Q123).astype(np.int64)
    p1 = np.rint((fraction[1:] - fraction[:-1]) * Q123).astype(np.int64)
    return [[(int(a), int(b)) for a, b in zip(p0[s], p1[s])] for s in range(32)]


def pile_up(counts, table, rate_shift):
    """Counts (samples, BINS) after pile-up at the fractions of a PILEUP table, in float64.

    Bin b - 1 loses k_b of its counts to bin b, k_b read at the pixel's own total, so the
    block's correction of the result gives back the counts to within its first-order error.
    """
    counts = np.asarray(counts, dtype=np.float64)
    pairs = np.asarray(table, dtype=np.float64)
    total = counts.sum(axis=-1).astype(np.int64)
    width = 1 << rate_shift
    segment = np.minimum(total // width, 31)
    dx = np.where(total // width > 31, width - 1, total % width)
    entries = pairs[segment]
    fraction = (entries[..., 0] + entries[..., 1] * dx[..., None] / width) / Q123
    spill = fraction * counts[..., :-1]
    piled = counts.copy()
    piled[..., :-1] -= spill
    piled[..., 1:] += spill
    return np.clip(np.rint(piled), 0, 0xFFFF).astype(np.int64)


# COEFFICIENT FIT
def monomials(bins, degree, u):
    """Design matrix over u (samples, bins): one column a post-order node."""
    u = np.asarray(u, dtype=np.float64)
    columns = []
    for node in postorder(bins, degree):
        column = np.ones(u.shape[0])
        for j in node:
            column = column * u[:, j]
        columns.append(column)
    return np.stack(columns, axis=1)


def partial_sum_bound(bins, degree, values, u_max=1.0):
    """Largest |a| and |result| that the Horner recurrence can reach for u in [0, u_max]."""
    children = {}
    worst = 0.0
    for p, node in enumerate(postorder(bins, degree)):
        bound = abs(values[p]) + u_max * children.pop(node, 0.0)
        worst = max(worst, bound)
        if node:
            children[node[:-1]] = children.get(node[:-1], 0.0) + bound
    return worst


def choose_out_shift(bins, degree, fitted, u_max=1.0, maximum=15):
    """Largest OUT_SHIFT (<= maximum) whose scaled coefficients keep every partial sum in 24 bits."""
    for shift in range(maximum, -1, -1):
        scaled = np.rint(np.asarray(fitted) * (1 << shift))
        if partial_sum_bound(bins, degree, scaled, u_max) <= COEF_LIMIT:
            return shift
    raise ValueError("coefficients do not fit in 24 bits at any OUT_SHIFT")


def fit_coefficients(cfg, degree, x, targets, out_shift=None, ridge=1e-9):
    """Least-squares fit of targets (samples, MATERIALS) on monomials of u = x / 2^16.

    x: Q4.12 line integrals as the block computes them (samples, BINS).  OUT_SHIFT is
    chosen so that no partial sum saturates for u up to 1.25 times the largest fitted u.
    Returns (slot values of the group, OUT_SHIFT per material).
    """
    u = np.asarray(x) / 65536.0
    u_max = min(1.0, 1.25 * float(u.max()))
    design = monomials(cfg.BINS, degree, u)
    gram = design.T @ design + ridge * np.eye(design.shape[1]) * np.trace(design.T @ design)
    slots = [0] * cfg.slots(degree)
    shifts = []
    for m in range(cfg.MATERIALS):
        fitted = np.linalg.solve(gram, design.T @ targets[:, m])
        shift = choose_out_shift(cfg.BINS, degree, fitted, u_max) if out_shift is None else out_shift[m]
        shifts.append(shift)
        for p, value in enumerate(np.rint(fitted * (1 << shift))):
            slots[cfg.slot_groups * p + m] = int(np.clip(value, -COEF_LIMIT - 1, COEF_LIMIT))
    return slots, shifts


# FRONT END OF THE BLOCK
def front_end(counts, air, rate, rate_shift, flux=1, flux_ref=1, starve_min=1, sat_level=0xFFFF):
    """x values of pixels (samples, BINS) through the model's own arithmetic."""
    norm = arith.flux_norm(flux, flux_ref)
    out = []
    for row in counts:
        corrected, starved, _ = arith.rate_correct([int(c) for c in row], rate, rate_shift,
                                                   starve_min, sat_level)
        out.append([arith.line_integral(a, k, norm, s) for a, k, s in zip(air, corrected, starved)])
    return np.asarray(out, dtype=np.int64)


@dataclass
class Calibration:
    """One calibration set of the block, in table form."""

    cfg: object
    degree: int
    rate_shift: int
    rate: list
    air: list
    bad: list
    groups: list
    coefficients: dict
    out_shift: list
    flux_ref: int
    i0: np.ndarray = None
    tau: float = 0.0
    units: list = field(default_factory=list)
    pileup: list = None  # PILEUP table, None for a set without one
    binning: tuple = None  # (PPV, ROW_PIXELS) of a set with block-indexed AIR and MAP
    pixel_groups: list = None  # group of each physical pixel, kept for the detector response

    def params(self):
        """Register values of the staging parameters for this set."""
        return {"degree": self.degree, "flux_ref": self.flux_ref, "rate_shift": self.rate_shift,
                "out_shift": list(self.out_shift)}

    def images(self):
        cfg = self.cfg
        images = {RATE: rate_image(self.rate), AIR: air_image(cfg, self.air),
                  BAD: bad_image(cfg, self.bad), MAP: map_image(cfg, self.groups)}
        if self.pileup is not None:
            images[PILEUP] = pileup_image(cfg, self.pileup)
        return images

    def coef_image(self, first, count):
        return coef_image(self.cfg, self.degree, self.coefficients, first, count)

    def place(self, memory, desc_base, data_base, tables=(RATE, AIR, BAD, MAP), coef_groups=None):
        """Write a full list (the named tables, then one COEF descriptor a run of groups)."""
        builder = ListBuilder(memory, desc_base, data_base)
        images = self.images()
        for kind in tables:
            builder.add(kind, images[kind])
        used = sorted(set(self.groups)) if coef_groups is None else sorted(coef_groups)
        for first, count in _runs(used):
            builder.add(COEF, self.coef_image(first, count), first, count)
        return builder

    def pixel_counts(self, rng, pixel, thickness, flux=None, piled=False):
        """Measured counts of one pixel behind basis line integrals (samples, MATERIALS).

        With piled set, the counts also go through pile-up at the set's PILEUP fractions.
        """
        scale = 1.0 if flux is None else flux / self.flux_ref
        groups = self.groups if self.pixel_groups is None else self.pixel_groups
        transmission = physics.bin_transmission(self.cfg.BINS, self.cfg.MATERIALS, thickness,
                                                shift=_edge_shift(groups[pixel]))
        counts = physics.measured_counts(rng, self.i0[pixel] * scale * transmission, self.tau)
        if piled:
            counts = pile_up(counts, self.pileup, self.rate_shift)
        return counts


def _runs(groups):
    runs = []
    for g in groups:
        if runs and runs[-1][0] + runs[-1][1] == g:
            runs[-1][1] += 1
        else:
            runs.append([g, 1])
    return [tuple(r) for r in runs]


def make_calibration(cfg, degree=None, group_count=4, seed=1, rate_shift=12, flux_ref=100000,
                     i0=None, bad_fraction=0.01, tau=2.0e-6, paralyzable=False, bad=None,
                     min_count=64, frames=8, ridge=1e-7, pileup=None):
    """A complete synthetic calibration set for any build.

    Every group is fitted on its own step-wedge scan (each group sees its bin edges shifted
    by up to 2 %), `frames` noisy frames a step, with Poisson noise from a generator seeded
    with `seed`.  Targets are material line integrals in units of 1/1000 (water 0..20 gives
    0..20000).  One OUT_SHIFT a material serves every group.

    pileup adds a PILEUP table: "plausible" or "strong" (see pileup_table) or a table given
    as 32 lists of BINS - 1 pairs (p0, p1).  It draws from a generator of its own, so the
    rest of the set is the same as without it, and the fit does not see pile-up.
    """
    degree = cfg.MAX_DEGREE if degree is None else degree
    rng = np.random.default_rng(seed)
    rate = rate_table(rate_shift, tau, paralyzable)
    i0 = min(30000.0, 120000.0 / cfg.BINS) if i0 is None else i0

    # per-pixel open-beam counts and their Q4.12 log references
    pixel_gain = rng.uniform(0.9, 1.1, size=(cfg.PIXELS_MAX, 1))
    i0_pixels = i0 * pixel_gain * np.ones((1, cfg.BINS))
    air = np.rint(np.log(i0_pixels) * 4096).astype(np.int64).tolist()

    if bad is None:
        bad = (rng.random(cfg.PIXELS_MAX) < bad_fraction).tolist()
    group_count = max(1, min(group_count, cfg.GROUPS))
    used = sorted(rng.choice(cfg.GROUPS, size=group_count, replace=False).tolist())
    band = max(1, cfg.PIXELS_MAX // group_count)
    groups = [used[min(p // band, group_count - 1)] for p in range(cfg.PIXELS_MAX)]

    # one fit a group, each on a wedge scan of a pixel of that group
    wedge = np.repeat(physics.step_wedge(cfg.MATERIALS), frames, axis=0)
    targets = wedge * 1000.0
    fits = {}
    for g in used:
        pixel = groups.index(g)
        transmission = physics.bin_transmission(cfg.BINS, cfg.MATERIALS, wedge, shift=_edge_shift(g))
        counts = physics.measured_counts(rng, i0_pixels[pixel] * transmission, tau, paralyzable)
        x = front_end(counts, air[pixel], rate, rate_shift)
        # starved and nearly starved samples say little about the curve
        keep = (counts >= min_count).all(axis=1)
        fits[g] = (x[keep], targets[keep])
    shifts = None
    for g in used:
        _, group_shifts = fit_coefficients(cfg, degree, *fits[g], ridge=ridge)
        shifts = group_shifts if shifts is None else [min(a, b) for a, b in zip(shifts, group_shifts)]
    coefficients = {g: fit_coefficients(cfg, degree, *fits[g], shifts, ridge=ridge)[0] for g in used}

    if isinstance(pileup, str):
        if pileup not in ("plausible", "strong"):
            raise ValueError(f"unknown pile-up table kind {pileup!r}")
        pileup = pileup_table(cfg, rate_shift, seed, strong=pileup == "strong")

    return Calibration(cfg=cfg, degree=degree, rate_shift=rate_shift, rate=rate, air=air, bad=bad,
                       groups=groups, coefficients=coefficients, out_shift=shifts, flux_ref=flux_ref,
                       i0=i0_pixels, tau=tau, units=[1000.0] * cfg.MATERIALS, pileup=pileup)


def _edge_shift(group):
    return 1.0 + 0.01 * (group % 5 - 2)


# BLOCK TABLES
def block_air(cfg, i0, bad, ppv, row_pixels):
    """AIR entries (Q4.12) of an epoch with binning on, one a block of a ppv by row_pixels view.

    The log input of a block is the sum t of the corrected counts of its n good members, and
    the log unit adds S[n] = ln(4 / n), so the block computes ln(4 t / n).  In air the expected
    t is the sum of the open-beam counts I0 of the good members, so the matching reference is
    ln(4 * mean I0 over the good members).  For a full block that is the log of the summed I0
    of its four members, and a block with members outside the frame, past the view or bad keeps
    the scale of a full one.  Good members here are those inside the view and clear in bad;
    pads are not known in advance, so a truncated view sees the pixel-to-pixel spread of I0
    in the blocks that pads cut.  A block with no such member takes the mean over its members
    inside the view (its output is PADDED or bad anyway), and entries above the last block
    are 0.  i0[p][b] is the expected true count of pixel p and bin b in air, the quantity that
    the count-rate correction restores, so the scale of the pixel tables is kept.
    """
    _, _, block_columns, block_rows = arith.block_geometry(ppv, row_pixels)
    entries = [[0] * cfg.BINS for _ in range(cfg.PIXELS_MAX)]
    i0 = np.asarray(i0, dtype=np.float64)
    for k in range(block_columns * block_rows):
        inside = [p for p in arith.block_members(k, ppv, row_pixels) if p < ppv]
        good = [p for p in inside if not bad[p]] or inside or [ppv - 1]
        reference = np.log(4.0 * i0[good].mean(axis=0)) * 4096.0
        entries[k] = [int(v) for v in np.clip(np.rint(reference), 0, 0xFFFF)]
    return entries


def block_groups(groups, ppv, row_pixels):
    """MAP entries of an epoch with binning on: block k takes the group of its first member.

    The first member (top left) is clamped into the view, and entries above the last block
    repeat the group of block 0 so that the map references no further group.
    """
    _, _, block_columns, block_rows = arith.block_geometry(ppv, row_pixels)
    out = [groups[0]] * len(groups)
    for k in range(block_columns * block_rows):
        first = arith.block_members(k, ppv, row_pixels)[0]
        out[k] = groups[min(first, ppv - 1)]
    return out


def block_calibration(cal, ppv, row_pixels):
    """The set cal with AIR and MAP indexed by block, for views of ppv pixels and row_pixels.

    RATE, BAD, PILEUP and the coefficients are those of cal, so BAD keeps the physical
    index.  The coefficients need no refit, because a block's x is a log ratio whose scale
    (the summed counts over the summed air counts) does not depend on the number of members.
    Only the noise is lower.  The staging parameters are those of cal, and MODES.BINNING must
    be set by the caller.
    """
    if cal.binning is not None:
        raise ValueError("the set is already indexed by block")
    return replace(cal, air=block_air(cal.cfg, cal.i0, cal.bad, ppv, row_pixels),
                   groups=block_groups(cal.groups, ppv, row_pixels),
                   binning=(ppv, row_pixels), pixel_groups=list(cal.groups))


def block_front_end(counts, air, rate, rate_shift, flux=1, flux_ref=1, starve_min=1,
                    sat_level=0xFFFF):
    """x values (blocks, BINS) of full blocks without charge sharing, through the model.

    counts holds the raw counts of the four members of each block (blocks, 4, BINS), and air
    the block's AIR entry.
    """
    norm = arith.flux_norm(flux, flux_ref)
    out = []
    for block in counts:
        members = []
        for row in block:
            corrected, starved, saturated = arith.rate_correct([int(c) for c in row], rate,
                                                               rate_shift, starve_min, sat_level)
            members.append(arith.BlockMember(arith.MEMBER_GOOD, corrected, starved,
                                             any(saturated)))
        out.append(arith.bin_block(members, air, norm).x)
    return np.asarray(out, dtype=np.int64)
