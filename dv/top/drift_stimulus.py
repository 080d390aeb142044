import dataclasses

import numpy as np
from cocotb.triggers import RisingEdge

import calibration as cal
from binning_stimulus import MODE_BINNING, SUMMARY_NEW_CALIBRATION, mode_params
from calibration import AIR, Descriptor
from neighbour_stimulus import ModesMixin, compensate, views_out
from pmd_model import DriftReads, arith
from pmd_tb import MODE_CHARGE_SHARING, MODE_PILEUP, Stream, Testbench, TestbenchError

MODE_DRIFT = 1 << 3
ALL_MODES = MODE_CHARGE_SHARING | MODE_PILEUP | MODE_BINNING | MODE_DRIFT

# REGISTERS
DRIFT = 0x05C
DRIFT_OFFSET = 0x380
DRIFT_ESTIMATE = 0x3A0

# FIELDS
ESTIMATE_HIDDEN = 11  # low bits of d_b that DRIFT_ESTIMATE leaves out
ESTIMATE_SCALE = 16  # d_b is v_b << 16
WORD = 0xFFFFFFFF


# TESTBENCH
class DriftMixin(ModesMixin):
    """MODES and the gains as the mode benches write them, and the DRIFT staging register."""

    async def write_params(self, params):
        await super().write_params(params)
        if "drift" in params:
            await self.write(DRIFT, drift_word(*params["drift"]))


class DriftTestbench(DriftMixin, Testbench):
    def __init__(self, dut, **options):
        super().__init__(dut, **options)
        self.drift_watch = DriftWatch(self)


def drift_word(left, right, shift):
    return left | right << 8 | shift << 16


def drift_params(calibration, modes, drift=(2, 2, 3), **changes):
    """Staging parameters with MODES, DRIFT and the gains of the modes."""
    return mode_params(calibration, modes, drift=tuple(drift), **changes)


def air_descriptor(calibration):
    return Descriptor(AIR, calibration.images()[AIR])


def drift_registers(bins):
    """DRIFT_OFFSET and DRIFT_ESTIMATE of every bin, in the order that read_drift reads them."""
    return [base + 4 * b for b in range(bins) for base in (DRIFT_OFFSET, DRIFT_ESTIMATE)]


async def read_drift(tb, check=True):
    """(offsets, estimates) of every bin as the registers show them."""
    offsets, estimates = [], []
    for b in range(tb.config.BINS):
        offsets.append(await tb.read(DRIFT_OFFSET + 4 * b, check=check))
        estimates.append(await tb.read(DRIFT_ESTIMATE + 4 * b, check=check))
    return offsets, estimates


def offset_word(offset):
    return offset & WORD


def estimate_word(estimate):
    return (estimate >> ESTIMATE_HIDDEN) & WORD


def signed_word(value):
    value &= WORD
    return value - (1 << 32) if value >> 31 else value


# SCENES
class Scene:
    """Views of an object between air columns, counted through the calibration set's spectra.

    The counts of a view are scaled by level, which the header's flux does not show, and by
    flux_ratio, which it does. Air columns have no object in front of them. exact_air gives them
    the expected counts in place of Poisson draws.
    """

    def __init__(self, tb, calibration, seed):
        self.tb = tb
        self.calibration = calibration
        self.flux_ref = calibration.flux_ref
        self.rng = np.random.default_rng(seed)
        self.thickness = Stream(tb, calibration, seed).thickness

    def expected_air(self, index, scale):
        calibration = self.calibration
        true = calibration.i0[index] * scale
        total = true.sum()
        ratio = cal.pmd_cal.physics.dead_time_measured(total, calibration.tau) / total
        return [int(v) for v in np.clip(np.rint(true * ratio), 0, 0xFFFF)]

    def pixels(self, count, row, air=(2, 2), level=1.0, flux_ratio=1.0, exact_air=False):
        left, right = air
        pixels_max = self.tb.config.PIXELS_MAX
        scale = level * flux_ratio
        out = []
        for p in range(count):
            index = p % pixels_max
            column = p % row
            is_air = column < left or column >= row - right
            if is_air and exact_air:
                out.append(self.expected_air(index, scale))
                continue
            thickness = np.zeros_like(self.thickness[index]) if is_air else self.thickness[index]
            counts = self.calibration.pixel_counts(self.rng, index, thickness[None, :],
                                                   self.flux_ref * scale)
            out.append([int(c) for c in np.asarray(counts).reshape(-1)[: self.tb.config.BINS]])
        return out

    def textured(self, count, low=2000, high=14000):
        bins = self.tb.config.BINS
        return [[int(v) for v in self.rng.integers(low, high, size=bins)] for _ in range(count)]


@dataclasses.dataclass
class SentView:
    number: int
    pixels: list  # counts of every pixel beat sent after the header
    ppv: int
    row: int
    flux: int


class Sender:
    """Consecutive view numbers; every view sent is kept for the reference."""

    def __init__(self, tb, flux_ref, first=6000):
        self.tb = tb
        self.flux_ref = flux_ref
        self.next_view = first
        self.sent = []

    def view(self, pixels, ppv, row, flux_ratio=1.0, flux=None):
        number = self.next_view
        self.next_view += 1
        if flux is None:
            flux = int(round(self.flux_ref * flux_ratio))
        self.tb.send_view(number, flux, pixels)
        self.sent.append(SentView(number, [list(c) for c in pixels], ppv, row, flux))
        return number

    def ended_header(self, ppv, row):
        """A header beat with no flux beat, below BINS 4, so that its view is padded in full."""
        number = self.next_view
        self.next_view += 1
        self.tb.send_beat(number & WORD, 1)
        self.sent.append(SentView(number, [], ppv, row, 1))
        return number


# SPECIFICATION
# Air-drift tracking as the specification's Air-drift tracking section states it, written apart
# from the model: the reference columns, the update rules, the estimate update, the clear and
# the copy at a view's first pixel, and the subtraction. The log inputs come from the model's
# arithmetic steps. Binning with charge sharing is not covered.
@dataclasses.dataclass
class Epoch:
    air: list
    bad: list
    rate: list
    rate_shift: int
    flux_ref: int
    starve_min: int
    sat_level: int
    modes: int
    drift: tuple
    pileup: list = None
    edge_gain: list = None
    corner_gain: list = None
    loads_air: bool = False


def epoch_of(tables, params, pileup=None, loads_air=False):
    bins = tables.cfg.BINS
    return Epoch(air=tables.air, bad=list(tables.bad), rate=tables.rate,
                 rate_shift=params.get("rate_shift", 12), flux_ref=params.get("flux_ref", 100_000),
                 starve_min=params.get("starve_min", 1), sat_level=params.get("sat_level", 0xFFFF),
                 modes=params.get("modes", 0), drift=tuple(params.get("drift", (0, 0, 0))),
                 pileup=pileup, edge_gain=list(params.get("edge_gain", [0] * bins)),
                 corner_gain=list(params.get("corner_gain", [0] * bins)), loads_air=loads_air)


@dataclasses.dataclass
class Unit:
    """One beat of the output geometry: a pixel, or a block."""

    index: int
    column: int
    width: int
    padded: bool = False
    bad: bool = False
    saturated: bool = False
    good: int = 4
    values: list = None  # v_b, None for a starved bin
    x: list = None


@dataclasses.dataclass
class ViewResult:
    number: int
    epoch: int
    clears: bool
    drift: bool
    binned: bool
    offsets: list
    estimates: list  # after the view's last update
    units: list
    updates: int = 0


class DriftReference:
    def __init__(self, config):
        self.config = config
        self.epochs = []
        self.reset()

    def reset(self):
        bins = self.config.BINS
        self.estimates = [0] * bins
        self.offsets = [0] * bins
        self.estimate_history = [[0] for _ in range(bins)]
        self.offset_history = [[0] for _ in range(bins)]

    def commit(self, epoch, behind=False):
        """behind: the commit follows the last one before any header, so that no view samples
        the epoch between them. The next view then clears if either list loaded AIR."""
        if behind:
            epoch.loads_air = epoch.loads_air or self.epochs[-1].loads_air
            self.epochs[-1] = epoch
        else:
            self.epochs.append(epoch)
        return len(self.epochs) - 1

    # UNITS
    def _rated(self, epoch, counts):
        pileup = epoch.pileup if epoch.modes & MODE_PILEUP else None
        return arith.rate_correct(list(counts), epoch.rate, epoch.rate_shift, epoch.starve_min,
                                  epoch.sat_level, pileup)

    def pixel_units(self, view, epoch, sharing):
        real = view.pixels[:view.ppv]
        rated = [self._rated(epoch, counts) for counts in real]
        shared = None
        if sharing:
            bad = {p for p in range(len(real)) if epoch.bad[p]}
            shared = compensate([r[0] for r in rated], view.ppv, view.row, bad, epoch.edge_gain,
                                epoch.corner_gain)
        norm = arith.flux_norm(view.flux, epoch.flux_ref)
        units = []
        for p in range(view.ppv):
            unit = Unit(index=p, column=p % view.row, width=view.row)
            if p >= len(real):
                unit.padded = True
                units.append(unit)
                continue
            corrected, starved, saturated = rated[p]
            t = shared[p] if sharing else corrected
            starved = [s or v == 0 for s, v in zip(starved, t)]
            unit.bad = bool(epoch.bad[p])
            unit.saturated = any(saturated)
            unit.values = [None if s else (epoch.air[p][b] << 8) - arith.log_l(t[b]) + norm
                           for b, s in enumerate(starved)]
            units.append(unit)
        return units

    def block_units(self, view, epoch):
        real = view.pixels[:view.ppv]
        _, _, width, height = arith.block_geometry(view.ppv, view.row)
        norm = arith.flux_norm(view.flux, epoch.flux_ref)
        scales = arith.block_scales()
        units = []
        for k in range(width * height):
            members = []
            for p in arith.block_members(k, view.ppv, view.row):
                if p >= len(real):
                    members.append(arith.BlockMember(arith.MEMBER_PADDED))
                elif epoch.bad[p]:
                    members.append(arith.BlockMember(arith.MEMBER_BAD))
                else:
                    corrected, starved, saturated = self._rated(epoch, real[p])
                    members.append(arith.BlockMember(arith.MEMBER_GOOD, corrected, starved,
                                                     any(saturated)))
            block = arith.bin_block(members, epoch.air[k], norm)
            unit = Unit(index=k, column=k % width, width=width, padded=block.padded, bad=block.bad,
                        good=block.good)
            if not block.padded and not block.bad:
                good = [m for m in members if m.kind == arith.MEMBER_GOOD]
                unit.saturated = any(m.saturated for m in good)
                unit.values = []
                for b, t in enumerate(block.log_input):
                    starved = all(m.starved[b] for m in good) or t == 0
                    unit.values.append(None if starved else (epoch.air[k][b] << 8)
                                       - (arith.log_l(t) + scales[block.good]) + norm)
            units.append(unit)
        return units

    # VIEWS
    def run(self, view, index, clears):
        epoch = self.epochs[index]
        config = self.config
        narrow = view.row <= config.ROW_MAX
        binned = bool(epoch.modes & MODE_BINNING) and narrow
        sharing = bool(epoch.modes & MODE_CHARGE_SHARING) and narrow
        if binned and sharing:
            raise TestbenchError("the drift reference does not cover binning with charge sharing")
        drift = bool(epoch.modes & MODE_DRIFT)
        left, right, shift = epoch.drift

        if clears:
            self.estimates = [0] * config.BINS
            for history in self.estimate_history:
                history.append(0)
        if drift:
            self.offsets = [d >> ESTIMATE_SCALE for d in self.estimates]
            for b, history in enumerate(self.offset_history):
                history.append(self.offsets[b])
        offsets = list(self.offsets) if drift else [0] * config.BINS

        units = self.block_units(view, epoch) if binned else self.pixel_units(view, epoch, sharing)
        result = ViewResult(view.number, index, clears, drift, binned, offsets, None, units)
        for unit in units:
            if unit.padded:
                continue
            if unit.values is None:
                unit.x = [0xFFFF] * config.BINS
                continue
            unit.x = [0xFFFF if v is None else arith.usat(arith.rnd(v - o, 8), 16)
                      for v, o in zip(unit.values, offsets)]
            reference = unit.column < left or unit.column >= unit.width - right
            if not (drift and reference) or unit.bad or unit.saturated or unit.good < 4:
                continue
            result.updates += 1
            for b, v in enumerate(unit.values):
                if v is None:
                    continue
                d = self.estimates[b]
                self.estimates[b] = d + (((v << ESTIMATE_SCALE) - d) >> shift)
                self.estimate_history[b].append(self.estimates[b])
        result.estimates = list(self.estimates)
        return result

    def replay(self, tb, sent):
        """Runs the sent views in order, each in the epoch that its trailer's NEW_CALIBRATION
        shows. Every commit of the reference must have marked one view."""
        trailers = {view.number: view for view in views_out(tb)}
        index = -1
        results = []
        for view in sent:
            if view.number not in trailers:
                raise TestbenchError(f"view {view.number} has no trailer")
            clears = False
            if trailers[view.number].summary & SUMMARY_NEW_CALIBRATION:
                index += 1
                if index >= len(self.epochs):
                    raise TestbenchError(f"view {view.number} marks a commit that the test did "
                                         f"not make")
                clears = self.epochs[index].loads_air
            if index < 0:
                raise TestbenchError(f"view {view.number} comes before the first commit")
            results.append(self.run(view, index, clears))
        return results


def compare_with_model(predicted, results):
    """The x of every good unit against the model's prediction for the beat, and the pads."""
    beats = {}
    for info in predicted:
        if info.get("kind") in ("pixel", "pad"):
            beats.setdefault(info["view"], []).append(info)
    failures = []
    compared = 0
    for result in results:
        infos = beats.get(result.number, [])
        if len(infos) != len(result.units):
            failures.append(f"view {result.number}: {len(infos)} beats predicted by the model, "
                            f"{len(result.units)} units")
            continue
        for unit, info in zip(result.units, infos):
            where = f"view {result.number}, unit {unit.index}"
            if unit.padded:
                if info["kind"] != "pad":
                    failures.append(f"{where}: the model has a {info['kind']} for a pad")
                continue
            if info["kind"] != "pixel":
                failures.append(f"{where}: the model has a pad for a pixel")
                continue
            if unit.bad:
                continue
            compared += 1
            if list(info["x"]) != unit.x:
                failures.append(f"{where} (offsets {result.offsets}): x {unit.x} from the "
                                f"specification, {list(info['x'])} from the model")
    return failures, compared


def check_snapshots(results, snapshots):
    """Idle reads of DRIFT_OFFSET and DRIFT_ESTIMATE against the state after the view read
    after; snapshots holds (views sent before the read, (offsets, estimates))."""
    failures = []
    for count, (offsets, estimates) in snapshots:
        if count == 0:
            continue
        state = results[count - 1]
        expected_offsets = [offset_word(o) for o in held_offsets(results, count)]
        expected_estimates = [estimate_word(d) for d in state.estimates]
        if offsets != expected_offsets or estimates != expected_estimates:
            failures.append(f"after view {state.number}: DRIFT_OFFSET {[hex(v) for v in offsets]}, "
                            f"DRIFT_ESTIMATE {[hex(v) for v in estimates]}; the specification "
                            f"gives {[hex(v) for v in expected_offsets]} and "
                            f"{[hex(v) for v in expected_estimates]}")
    return failures


def held_offsets(results, count):
    """The offsets held after view count - 1: those of the last view that copied."""
    for result in reversed(results[:count]):
        if result.drift:
            return result.offsets
    return [0] * len(results[0].offsets)


def report(tb, failures, what):
    for failure in failures[:20]:
        tb.log.error("%s", failure)
    assert not failures, f"{len(failures)} {what} failed, first: " + "; ".join(failures[:3])


# READS DURING TRAFFIC
class ReadLog:
    """APB reads of the drift registers made while pixels update them, left to the end."""

    def __init__(self, tb):
        self.tb = tb
        self.reads = []  # (cycle, address, data)
        self.running = False

    async def run(self, rng, gap=(0, 40)):
        tb = self.tb
        bins = tb.config.BINS
        self.running = True
        while self.running:
            b = int(rng.integers(bins))
            address = (DRIFT_OFFSET if rng.random() < 0.35 else DRIFT_ESTIMATE) + 4 * b
            cycle = tb.cycle
            data = await tb.read(address, check=False)
            self.reads.append((cycle, address, data))
            for _ in range(int(rng.integers(*gap))):
                await RisingEdge(tb.dut.clk_i)

    def stop(self):
        self.running = False


class DriftWatch:
    """Every read of DRIFT_OFFSET and DRIFT_ESTIMATE held against the model's drift history at
    its place in the event order."""

    def __init__(self, tb):
        self.bins = tb.config.BINS
        self.reads = DriftReads(tb.model)
        self.failures = []
        self.count = 0
        tb.read_watchers.append(self)

    def __call__(self, address, data, pslverr):
        index = (address & 0xFFC) - DRIFT_OFFSET
        if pslverr or not 0 <= index < 0x40 or index % 0x20 >= 4 * self.bins:
            return
        self.count += 1
        message = self.reads.check(address, data)
        if message is not None:
            self.failures.append(message)


def check_reads(reads, histories, what):
    """Every read of a register is some value of its history, and successive reads of it never
    step back in that history. histories maps an address to its values in order."""
    failures = []
    position = {}
    for cycle, address, data in reads:
        history = histories[address]
        start = position.get(address, 0)
        found = next((i for i in range(start, len(history)) if history[i] == data), None)
        if found is None:
            earlier = data in history[:start]
            failures.append(f"{what}: read of 0x{address:03x} at cycle {cycle} gave 0x{data:08x}, "
                            + ("a value from before the previous read" if earlier
                               else "no value of its history"))
            continue
        position[address] = found
    return failures


def reference_histories(reference):
    """Register values in order, from the reference's estimate and offset histories."""
    histories = {}
    for b, values in enumerate(reference.estimate_history):
        words = [estimate_word(d) for d in values]
        histories[DRIFT_ESTIMATE + 4 * b] = words
    for b, values in enumerate(reference.offset_history):
        histories[DRIFT_OFFSET + 4 * b] = [offset_word(o) for o in values]
    return histories
