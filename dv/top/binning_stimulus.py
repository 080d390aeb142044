import dataclasses

import numpy as np

import calibration as cal
from calibration import AIR, MAP, Descriptor
from neighbour_stimulus import (BUILD2, MODES, ModesMixin, build_config, q15, view_by_number,
                                views_out)
from pileup_stimulus import CORNER, EDGE, full_list, plausible_table
from pmd_tb import (ACTIVE_MODES, BUILD0, BUILD1, LOADED, MODE_CHARGE_SHARING, MODE_PILEUP, Stream,
                    Testbench, TestbenchError)

MODE_BINNING = 1 << 2
ALL_MODES = MODE_CHARGE_SHARING | MODE_PILEUP | MODE_BINNING

# FIELDS
STATUS_IN_FLIGHT = 1 << 3
IRQ_ROW_WIDE = 1 << 8
FLAG_STARVED = 1 << 0
FLAG_SATURATED = 1 << 1
FLAG_REPLACED = 1 << 2
FLAG_UNREPLACEABLE = 1 << 3
FLAG_PADDED = 1 << 5
SUMMARY_TRUNCATED = 1 << 0
SUMMARY_OVERLONG = 1 << 1
SUMMARY_FLUX_FAULT = 1 << 3
SUMMARY_NEW_CALIBRATION = 1 << 4
SUMMARY_ROW_WIDE = 1 << 6


# TESTBENCH
class BinningTestbench(ModesMixin, Testbench):
    pass


def mode_params(calibration, modes, **changes):
    """Staging parameters with MODES; the charge-sharing gains go with that mode."""
    params = dict(calibration.params(), modes=modes)
    if modes & MODE_CHARGE_SHARING:
        bins = calibration.cfg.BINS
        params["edge_gain"] = [q15(k) for k in EDGE[:bins]]
        params["corner_gain"] = [q15(k) for k in CORNER[:bins]]
    params.update(changes)
    return params


def binned(physical, ppv, row):
    """The set with AIR and MAP indexed by block, for views of ppv pixels in rows of row."""
    return cal.pmd_cal.block_calibration(physical, ppv, row)


def layout_list(calibration):
    """AIR and MAP of a set, the two tables whose layout follows the binning enable."""
    images = calibration.images()
    return [Descriptor(AIR, images[AIR]), Descriptor(MAP, images[MAP])]


# FIRST SET
@dataclasses.dataclass
class FirstSet:
    tb: object
    physical: object  # the set by physical pixel
    tables: object  # the set as loaded, by block when binning is on
    pileup: list


async def check_modes(tb, modes):
    active = await tb.read(ACTIVE_MODES)
    if active != modes:
        raise TestbenchError(f"ACTIVE_MODES reads 0x{active:x}, expected 0x{modes:x}")


async def first_set(dut, seed, testbench, make_params, ppv, row, modes, degree=1, groups=2,
                    bad=None, timeout=500, max_cycles=600_000, physical=None, registers=(),
                    after=(), enable=True):
    """Reset, then a first list of every table, a PILEUP table and every group of the pixel map,
    so that a later list may turn any mode on. AIR and MAP are laid out for blocks of rows of
    row pixels when binning is on. make_params(tables, modes) gives the staging parameters,
    registers are read after the reset and after once the list has committed. CTRL.ENABLE is
    set ahead of the list unless enable is False."""
    config = build_config(dut)
    tb = testbench(dut, seed=seed, config=config, max_cycles=max_cycles)
    await tb.start()
    await tb.check_registers([BUILD0, BUILD1, BUILD2, MODES, ACTIVE_MODES, LOADED, *registers])
    if physical is None:
        physical = cal.make(config, seed, degree=degree, groups=groups,
                            bad=None if bad is None else set(bad))
    tables = binned(physical, ppv, row) if modes & MODE_BINNING else physical
    pileup = plausible_table(config, seed)
    await tb.configure(pixels_per_view=ppv, row_pixels=row, timeout=timeout, enable=enable)
    await tb.load(full_list(tables, pileup, cal.groups_of(physical)), make_params(tables, modes))
    await check_modes(tb, modes)
    await tb.check_registers([MODES, LOADED, *after])
    return FirstSet(tb, physical, tables, pileup)


# GEOMETRY
def frame(ppv, row):
    """(BW, BH) of a view of ppv pixels in rows of row."""
    height = -(-ppv // row)
    return -(-row // 2), -(-height // 2)


def block_count(ppv, row):
    width, height = frame(ppv, row)
    return width * height


def members(ppv, row, block):
    """Frame positions of block k that are inside the frame (pixels of the view or past it)."""
    width, _ = frame(ppv, row)
    height = -(-ppv // row)
    r, c = divmod(block, width)
    positions = []
    for i in (0, 1):
        for j in (0, 1):
            if 2 * c + j < row and 2 * r + i < height:
                positions.append((2 * r + i) * row + 2 * c + j)
    return positions


# EXPECTED BLOCK CLASSES
# From the specification's 2x2 binning and bad-pixel replacement, apart from the model: good
# blocks with four members, good blocks with one to three, all-padded blocks and bad blocks.
FULL, PARTIAL, PADDED, BAD = "full", "partial", "padded", "bad"


def block_classes(ppv, row, real, bad):
    """Class of every block; real is the number of accepted pixels, bad the physical BAD set."""
    classes = []
    for k in range(block_count(ppv, row)):
        positions = members(ppv, row, k)
        good = [p for p in positions if p < min(real, ppv) and p not in bad]
        padded = all(p >= min(real, ppv) for p in positions)
        if len(good) == 4:
            classes.append(FULL)
        elif good:
            classes.append(PARTIAL)
        elif padded:
            classes.append(PADDED)
        else:
            classes.append(BAD)
    return classes


def expected_flags(ppv, row, real, bad):
    """(flags that must be set, flags that must be clear) of every block, or the exact beat
    value for a padded one (None in the first place)."""
    classes = block_classes(ppv, row, real, bad)
    width, _ = frame(ppv, row)
    result = []
    for k, kind in enumerate(classes):
        if kind == PADDED:
            result.append((None, FLAG_PADDED))
            continue
        if kind == FULL:
            result.append((0, FLAG_REPLACED | FLAG_UNREPLACEABLE | FLAG_PADDED))
            continue
        if kind == PARTIAL:
            result.append((FLAG_REPLACED, FLAG_UNREPLACEABLE | FLAG_PADDED))
            continue
        start = k - k % width
        left = any(classes[j] in (FULL, PARTIAL) for j in range(start, k))
        right = k % width != width - 1 and classes[k + 1] in (FULL, PARTIAL)
        if left or right:
            result.append((FLAG_REPLACED, FLAG_UNREPLACEABLE | FLAG_PADDED | FLAG_STARVED
                           | FLAG_SATURATED))
        else:
            result.append((FLAG_UNREPLACEABLE, FLAG_REPLACED | FLAG_PADDED | FLAG_STARVED
                           | FLAG_SATURATED))
    return result, classes


# SENT VIEWS
@dataclasses.dataclass
class Sent:
    number: int
    ppv: int
    row: int
    sent: int  # pixel beats sent after the header
    binned: bool  # binning in effect, as the test expects it
    wide: bool = False  # ROW_WIDE expected
    new_calibration: bool = None  # NEW_CALIBRATION expected, None to leave unchecked


class Views:
    """Views sent with their shapes, then held against the output stream."""

    def __init__(self, tb, calibration, seed, first=3000):
        self.tb = tb
        self.calibration = calibration
        self.flux = calibration.flux_ref
        self.rng = np.random.default_rng(seed)
        self.next_view = first
        self.sent = []
        self.physics = None

    def phantom(self, count):
        """Counts of a slowly varying object, bright enough that a block stays below 2^22."""
        if self.physics is None:
            self.physics = Stream(self.tb, self.calibration, int(self.rng.integers(1 << 30)))
        return self.physics.pixels(count)

    def textured(self, count, low=2000, high=14000):
        bins = self.tb.config.BINS
        return [[int(v) for v in self.rng.integers(low, high, size=bins)] for _ in range(count)]

    def send(self, pixels, ppv, row, binned, flux=None, **expect):
        number = self.next_view
        self.next_view += 1
        self.tb.send_view(number, self.flux if flux is None else flux, pixels)
        self.sent.append(Sent(number, ppv, row, len(pixels), binned, **expect))
        return number

    def check(self, bad, skip=()):
        """Beat counts, received counts, trailer bits and block flags of every sent view."""
        failures = []
        config = self.tb.config
        flag_shift = 16 * config.MATERIALS
        out = {}
        order = []
        for view in views_out(self.tb):
            order.append(view.number)
            out.setdefault(view.number, []).append(view)
        numbers = [s.number for s in self.sent]
        seen = [n for n in order if n in set(numbers)]
        if seen != numbers:
            failures.append(f"trailers in the order {seen[:12]}, sent {numbers[:12]}")
        for sent in self.sent:
            if sent.number in skip:
                continue
            found = out.get(sent.number, [])
            if len(found) != 1:
                failures.append(f"view {sent.number}: {len(found)} trailers")
                continue
            view = found[0]
            where = f"view {sent.number} ({sent.ppv} pixels, rows of {sent.row}, {sent.sent} sent)"
            beats = block_count(sent.ppv, sent.row) if sent.binned else sent.ppv
            if len(view.pixels) != beats:
                failures.append(f"{where}: {len(view.pixels)} pixel beats, expected {beats}")
                continue
            if view.received != min(sent.sent, 0xFFFF):
                failures.append(f"{where}: received count {view.received}")
            if bool(view.summary & SUMMARY_ROW_WIDE) != sent.wide:
                failures.append(f"{where}: summary 0x{view.summary:02x}, ROW_WIDE expected {sent.wide}")
            if bool(view.summary & SUMMARY_TRUNCATED) != (sent.sent < sent.ppv):
                failures.append(f"{where}: summary 0x{view.summary:02x}, TRUNCATED wrong")
            if bool(view.summary & SUMMARY_OVERLONG) != (sent.sent > sent.ppv):
                failures.append(f"{where}: summary 0x{view.summary:02x}, OVERLONG wrong")
            if sent.new_calibration is not None \
                    and bool(view.summary & SUMMARY_NEW_CALIBRATION) != sent.new_calibration:
                failures.append(f"{where}: summary 0x{view.summary:02x}, NEW_CALIBRATION expected "
                                f"{sent.new_calibration}")
            if not sent.binned:
                continue
            expected, classes = expected_flags(sent.ppv, sent.row, sent.sent, bad)
            for k, (tdata, (must, never)) in enumerate(zip(view.pixels, expected)):
                flags = (tdata >> flag_shift) & 0xFF
                if must is None:
                    if tdata != FLAG_PADDED << flag_shift:
                        failures.append(f"{where}, block {k}: padded block beat 0x{tdata:x}")
                elif flags & must != must or flags & never:
                    failures.append(f"{where}, block {k} ({classes[k]}): flags 0x{flags:02x}")
        return failures

    def assert_good(self, bad=frozenset(), skip=()):
        failures = self.check(bad, skip)
        for failure in failures[:20]:
            self.tb.log.error("%s", failure)
        binned = sum(1 for s in self.sent if s.binned)
        self.tb.log.info("%d views checked against the block geometry, %d of them binned",
                         len(self.sent), binned)
        assert not failures, f"{len(failures)} view checks failed, first: " + "; ".join(failures[:3])


def bad_set(calibration):
    return {p for p, bad in enumerate(calibration.bad) if bad}


def class_counts(ppv, row, real, bad):
    classes = block_classes(ppv, row, real, bad)
    return {kind: classes.count(kind) for kind in (FULL, PARTIAL, PADDED, BAD)}


def differing(views, first, second):
    a = view_by_number(views, first).pixels
    b = view_by_number(views, second).pixels
    if len(a) != len(b):
        raise TestbenchError(f"views {first} and {second} have {len(a)} and {len(b)} pixel beats")
    return sum(1 for x, y in zip(a, b) if x != y)
