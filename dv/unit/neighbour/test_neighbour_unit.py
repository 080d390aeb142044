import os
import random
import re
from bisect import bisect_right
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import blocks
from pmd_model import arith
from release_rule import (PASS_DELAY, RELEASE_DELAY, RELEASE_GAP, ReleaseChecker, pipeline_run,
                          release_window, scripted_arrivals, scripted_run)

SEED = int(os.environ.get("PMD_SEED", "20261220"))
CORR_W = 20
SUM_W = 22
DIFF_W = 25
FLAG_PADDED = 5
TABLE_BAD = 2
MODE_CHARGE_SHARING = 1
MODE_PILEUP = 2
MODE_BINNING = 4
OTHER_TABLES = (0, 1, 3, 4)
COUNT_MAX = (1 << CORR_W) - 1
IDLE_LIMIT = 4000  # cycles without a handshake while outputs are to come
MAX_ERRORS_SHOWN = 12

# Every release checker of the run, read by the release_deadlines case at the end.
CHECKERS = []

INPUTS = ("in_seq_i", "in_index_i", "in_row_end_i", "in_view_first_i", "in_view_last_i", "in_epoch_i",
          "in_wide_i", "in_bad_i", "in_flags_i", "in_flux_i", "in_row_pixels_i", "in_starved_i",
          "in_count_i")


class Build:
    def __init__(self, dut):
        self.bins = len(dut.in_starved_i)
        self.seq_mod = 1 << len(dut.in_seq_i)
        self.row_max = int(dut.row_max_o.value)
        self.pixels_max = int(dut.pixels_max_o.value)
        self.lanes = int(dut.lanes_o.value)
        self.params_w = len(dut.params_fill_i) // 2
        self.mode_w = len(dut.modes_i) // 2
        self.select_w = len(dut.select_fill_i) // 2
        self.row_pixels_mask = (1 << len(dut.in_row_pixels_i)) - 1
        assert self.seq_mod == 2 * self.lanes, "tag.seq must count modulo 2 * LANES"
        dut._log.info("BINS %d ROW_MAX %d PIXELS_MAX %d LANES %d", self.bins, self.row_max,
                      self.pixels_max, self.lanes)


# REFERENCE
def deadlines_judged_apart():
    """Whether the release_deadlines case runs after the others, which the test filter decides."""
    pattern = os.environ.get("COCOTB_TEST_FILTER")
    return not pattern or re.search(pattern, f"{__name__}.release_deadlines") is not None


def quiet_limit(build):
    """Idle cycles with the output ready after which no due pixel may still be held."""
    return 8 * (build.row_max + 2) + 100


def differences(view, bad, bins):
    """De_b and Dc_b of every pixel of a view with charge sharing in effect."""
    rp = view.row_pixels
    ppv = len(view.pixels)
    result = []
    for p, pixel in enumerate(view.pixels):
        edge = [0] * bins
        corner = [0] * bins
        if bad[p] or pixel["padded"]:
            result.append((edge, corner))
            continue
        r, c = divmod(p, rp)
        for dr in (-1, 0, 1):
            for dc in (-1, 0, 1):
                if dr == 0 and dc == 0:
                    continue
                q = p + dr * rp + dc
                usable = (0 <= c + dc < rp and r + dr >= 0 and q < ppv
                          and not bad[q] and not view.pixels[q]["padded"])
                source = view.pixels[q] if usable else pixel
                total = edge if dr == 0 or dc == 0 else corner
                for b in range(bins):
                    total[b] += source["count"][b]
        edge = [e - 4 * m for e, m in zip(edge, pixel["count"])]
        corner = [e - 4 * m for e, m in zip(corner, pixel["count"])]
        for value in edge + corner:
            assert -(1 << 22) < value < (1 << 22)
        result.append((edge, corner))
    return result


def view_cases(view, bad, build):
    """Names of the stimulus cases that one view exercises."""
    ppv = len(view.pixels)
    rp = view.row_pixels
    cases = set()
    if view.wide:
        cases.add("wide")
    if not view.correct:
        return cases
    cases.add(f"epoch {view.epoch}")
    if ppv == 1:
        cases.add("one pixel")
    elif ppv <= rp:
        cases.add("one row")
    if ppv % rp:
        cases.add("partial last row")
    if view.pixels[-1]["padded"]:
        cases.add("pads")
    if rp == 1:
        cases.add("ROW_PIXELS 1")
    if rp == build.row_max:
        cases.add("ROW_PIXELS at ROW_MAX")
    for p, pixel in enumerate(view.pixels):
        if bad[p] and not pixel["padded"]:
            cases.add("bad pixel")
        elif not bad[p] and not pixel["padded"]:
            below = p + rp
            if below < ppv and bad[below]:
                cases.add("bad neighbour")
            if below < ppv and view.pixels[below]["padded"]:
                cases.add("pad neighbour")
    return cases


def pack(values, width):
    mask = (1 << width) - 1
    return sum((v & mask) << (width * b) for b, v in enumerate(values))


def unpack_signed(word, width, count):
    values = []
    for b in range(count):
        v = (word >> (width * b)) & ((1 << width) - 1)
        values.append(v - (1 << width) if v >> (width - 1) else v)
    return values


def show(name, value, bins):
    """A field as the log shows it, with the difference vectors split into signed bins."""
    if value == "x" or name not in ("count", "edge_diff", "corner_diff"):
        return str(value)
    if name == "count":
        return str(unpack_signed(value, SUM_W, bins))
    return str(unpack_signed(value, DIFF_W, bins))


FIELDS = ("index", "row_end", "view_first", "view_last", "epoch", "wide", "bad", "flags", "correct",
          "members", "starved", "count", "edge_diff", "corner_diff", "row_pixels", "binned")


def view_differences(view, bad, bins):
    if view.correct:
        return differences(view, bad, bins)
    return [([0] * bins, [0] * bins)] * len(view.pixels)


def expected_outputs(view, bad, build):
    """Output fields of every pixel of a view without binning, seq and flux aside."""
    bins = build.bins
    diffs = view_differences(view, bad, bins)
    outputs = []
    for p, (pixel, (edge, corner)) in enumerate(zip(view.pixels, diffs)):
        outputs.append({
            "index": p,
            "row_end": pixel["row_end"],
            "view_first": int(p == 0),
            "view_last": int(p == len(view.pixels) - 1),
            "epoch": view.epoch,
            "wide": view.wide,
            "bad": bad[p],
            "flags": pixel["flags"],
            "correct": int(view.correct),
            "members": 1,
            "starved": pixel["starved"],
            "count": pack(pixel["count"], SUM_W),
            "edge_diff": pack(edge, DIFF_W),
            "corner_diff": pack(corner, DIFF_W),
            "row_pixels": view.row_pixels & build.row_pixels_mask,
            "binned": 0,
        })
    return outputs


def expected_blocks(view, bad, build):
    """Every block of a binned view with its output fields, seq and flux aside."""
    diffs = view_differences(view, bad, build.bins)
    result = blocks.view_blocks(view.row_pixels, view.pixels, bad, diffs, build.bins)
    for entry in result:
        entry["out"].update(epoch=view.epoch, correct=int(view.correct))
    return result


def block_cases(view, entries):
    """Names of the block shapes and member counts that one binned view exercises."""
    ppv = len(view.pixels)
    width, height, _, _ = blocks.frame(view.row_pixels, ppv)
    cases = {f"{cause} n={entry['n']}" for entry in entries for cause in entry["causes"]}
    cases.update(f"n={entry['n']}" for entry in entries)
    if width % 2:
        cases.add("odd ROW_PIXELS")
    if height % 2:
        cases.add("odd rows")
    if ppv == 1:
        cases.add("one pixel")
    elif height == 1:
        cases.add("one row")
    if ppv % (2 * width):
        cases.add("PPV not a multiple of 2 * ROW_PIXELS")
    if any(entry["n"] == 0 and entry["out"]["flags"] == 1 << FLAG_PADDED and not entry["inside"]
           for entry in entries):
        cases.add("block past the view")
    if width == 1:
        cases.add("ROW_PIXELS 1")
    if view.correct:
        cases.add("binning with charge sharing")
    return cases


# STIMULUS
class View:
    def __init__(self, epoch, row_pixels, pixels, wide):
        self.epoch = epoch
        self.row_pixels = row_pixels
        self.pixels = pixels
        self.wide = wide
        self.correct = False
        self.binned = False
        self.number = None
        self.outputs = 0
        self.balance = 0  # +1 a pixel in, merge deltas, -1 a beat out
        self.first_accept = None
        self.last_out = None


def random_counts(rng, style, base, bins):
    if style == "extreme":
        return [rng.choice((0, COUNT_MAX)) for _ in range(bins)]
    if style == "small":
        return [rng.randrange(16) for _ in range(bins)]
    if style == "smooth":
        return [min(COUNT_MAX, max(0, v + rng.randint(-300, 300))) for v in base]
    return [rng.choice((0, COUNT_MAX, rng.randrange(1 << CORR_W), rng.randrange(1 << CORR_W)))
            for _ in range(bins)]


def make_view(rng, build, epoch, row_pixels, ppv, pads=0, style=None):
    """A view as the count-rate stage hands it on, with pads at its end when truncated."""
    style = style or rng.choice(("smooth", "random", "extreme", "small"))
    base = [rng.randrange(1 << CORR_W) for _ in range(build.bins)]
    flux = rng.randrange(1 << 32)
    pixels = []
    for p in range(ppv):
        padded = p >= ppv - pads
        pixels.append({
            "padded": int(padded),
            "row_end": int(p % row_pixels == row_pixels - 1 or p == ppv - 1),
            "flags": (1 << FLAG_PADDED) if padded else rng.choice((0, 0, 0, 1, 2, 3)),
            "flux": flux if p == 0 else rng.randrange(1 << 32),
            "starved": rng.randrange(1 << build.bins) if rng.randrange(8) == 0 else 0,
            "count": [0] * build.bins if padded else random_counts(rng, style, base, build.bins),
            "seq_in": rng.randrange(build.seq_mod),
            "bad_in": rng.randrange(2),
        })
    return View(epoch, row_pixels, pixels, int(row_pixels > build.row_max))


def random_view(rng, build, epoch, wide_percent=10, max_rows=6):
    """A view of random shape: one pixel, one row, partial last rows and truncated tails."""
    if rng.randrange(100) < wide_percent:
        row_pixels = rng.randint(build.row_max + 1, 2 * build.row_max + 3)
    else:
        row_pixels = rng.choice((1, 2, build.row_max, rng.randint(1, build.row_max),
                                 rng.randint(1, build.row_max)))
    shape = rng.randrange(8)
    if shape == 0:
        ppv = 1
    elif shape == 1:
        ppv = rng.randint(1, row_pixels)
    elif shape == 2:
        ppv = row_pixels * rng.randint(1, max_rows)
    else:
        ppv = rng.randint(1, row_pixels * max_rows)
    ppv = min(ppv, build.pixels_max)
    pads = rng.choice((0, 0, 0, rng.randint(1, ppv), rng.randint(1, min(ppv, row_pixels + 2))))
    return make_view(rng, build, epoch, row_pixels, ppv, pads)


def binned_view(rng, build, epoch, max_width=12, max_rows=6):
    """A view of a small frame: odd and even widths and heights, partial last rows, pad tails."""
    width = rng.choice((1, 2, 3, rng.randint(1, min(build.row_max, max_width)),
                        rng.randint(1, min(build.row_max, max_width))))
    rows = rng.randint(1, max_rows)
    last = width if rng.randrange(3) == 0 else rng.randint(1, width)
    ppv = min(build.pixels_max, (rows - 1) * width + last)
    pads = rng.choice((0, 0, rng.randint(1, ppv), rng.randint(1, min(ppv, width + 2))))
    return make_view(rng, build, epoch, width, ppv, pads)


def random_bad(rng, build, density):
    bits = [int(rng.random() < density) for _ in range(build.pixels_max)]
    for _ in range(rng.randrange(6)):
        start = rng.randrange(build.pixels_max)
        for p in range(start, min(build.pixels_max, start + rng.randint(2, 5))):
            bits[p] = 1
    return bits


# BENCH
class Bench:
    def __init__(self, dut, build, rng):
        self.dut = dut
        self.build = build
        self.rng = rng
        self.modes = [0, 0]
        self.select_bad = [0, 1]
        self.params_fill = [rng.randrange(1 << build.params_w) for _ in range(2)]
        self.select_fill = [rng.randrange(1 << build.select_w) for _ in range(2)]
        self.tables = [[0] * build.pixels_max, [0] * build.pixels_max]
        self.write_queue = deque()
        self.pending = deque()
        self.expected = deque()
        self.presented = None
        self.inflight_epoch = [0, 0]
        self.inflight_copy = [0, 0]
        self.valid_percent = 100
        self.ready_percent = 100
        self.force_ready = False
        self.stall_until = 0
        self.stall_triggers = {}
        self.pause_until = 0
        self.pause_triggers = {}
        self.release = ReleaseChecker(quiet_limit(build))
        CHECKERS.append(self.release)
        self.misses_shown = 0
        self.quiet_checks = 0
        self.cycle = 0
        self.last_progress = 0
        self.queued = 0
        self.views = 0
        self.gate = None
        self.previous = None
        self.epoch_binned = [None, None]
        self.accepted = 0
        self.emitted = 0
        self.weight_out = 0
        self.errors = 0
        self.checked = 0
        self.blocks_checked = 0
        self.merges = 0
        self.accept_cycles = []
        self.records = []
        self.cases = set()

    def error(self, text):
        self.errors += 1
        if self.errors <= MAX_ERRORS_SHOWN:
            self.dut._log.error(text)

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.in_valid_i.value = 0
        dut.out_ready_i.value = 0
        dut.table_write_valid_i.value = 0
        for name in INPUTS + ("table_id_i", "table_copy_i", "table_addr_i", "table_data_i"):
            getattr(dut, name).value = 0
        self.drive_records()
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

        # A reset discards every pixel and block in flight and restarts seq at 0.
        self.expected.clear()
        self.pending.clear()
        self.write_queue.clear()
        self.presented = None
        self.inflight_epoch = [0, 0]
        self.inflight_copy = [0, 0]
        self.queued = 0
        self.gate = None
        self.previous = None
        self.accepted = 0
        self.emitted = 0
        self.weight_out = 0
        self.accept_cycles = []
        self.stall_triggers = {}
        self.pause_triggers = {}
        self.release.reset()
        self.last_progress = self.cycle

    def drive_records(self):
        dut = self.dut
        dut.modes_i.value = self.modes[0] | (self.modes[1] << self.build.mode_w)
        dut.select_bad_i.value = self.select_bad[0] | (self.select_bad[1] << 1)
        dut.params_fill_i.value = self.params_fill[0] | (self.params_fill[1] << self.build.params_w)
        dut.select_fill_i.value = self.select_fill[0] | (self.select_fill[1] << self.build.select_w)

    # TABLE WRITES
    def queue_bad_table(self, copy, bits, junk_percent=20):
        """Queue the BAD words of one copy, mixed with writes of the other tables."""
        for word in range(self.build.pixels_max // 64):
            while self.rng.randrange(100) < junk_percent:
                self.write_queue.append((self.rng.choice(OTHER_TABLES), self.rng.randrange(2),
                                         self.rng.randrange(1 << len(self.dut.table_addr_i)),
                                         self.rng.randrange(1 << len(self.dut.table_data_i))))
            data = sum(bits[64 * word + k] << k for k in range(64))
            # bits above the 64-bit word carry junk that the unit must ignore
            data |= self.rng.randrange(1 << len(self.dut.table_data_i)) & ~((1 << 64) - 1)
            self.write_queue.append((TABLE_BAD, copy, word, data))

    def writes_to(self, copy):
        return any(t == TABLE_BAD and c == copy for t, c, _a, _d in self.write_queue)

    async def load_bad(self, copy, bits):
        """Rewrite one BAD copy once no output in flight reads it."""
        while self.inflight_copy[copy]:
            await self.step()
        self.queue_bad_table(copy, bits)

    async def set_epoch(self, epoch, mode, copy):
        """Commit modes and a BAD copy into an epoch once none of its outputs is in flight."""
        while self.inflight_epoch[epoch]:
            await self.step()
        self.modes[epoch] = mode
        self.select_bad[epoch] = copy
        self.params_fill[epoch] = self.rng.randrange(1 << self.build.params_w)
        self.select_fill[epoch] = self.rng.randrange(1 << self.build.select_w)

    # PIXEL QUEUE
    async def queue_view(self, view):
        copy = self.select_bad[view.epoch]
        while self.writes_to(copy):
            await self.step()
        bad = list(self.tables[copy][:len(view.pixels)])
        mode = self.modes[view.epoch]
        view.correct = bool(mode & MODE_CHARGE_SHARING) and not view.wide
        view.binned = bool(mode & MODE_BINNING) and not view.wide
        view.number = self.views
        self.views += 1
        base = self.queued
        ppv = len(view.pixels)
        rp = view.row_pixels
        if view.binned and view.wide:
            raise AssertionError("a wide view is never binned")
        if mode & MODE_BINNING and view.wide:
            self.cases.add("wide with binning")
        self.order_cases(view, bool(mode & MODE_BINNING))

        # inputs
        for p, pixel in enumerate(view.pixels):
            self.pending.append({"view": view, "pixel": pixel, "global": base + p, "index": p})

        # outputs in their order, each with its key in the release check
        outputs = []
        if view.binned:
            entries = expected_blocks(view, bad, self.build)
            self.cases.update(block_cases(view, entries))
            for entry in entries:
                k = entry["out"]["index"]
                key = f"view {view.number} block {k}"
                earliest, latest = blocks.block_window(entry, rp, ppv, view.correct)
                self.release.expect(key, base + earliest, base + latest, entry=base + entry["first"],
                                    timed=False)
                outputs.append({"key": key, "out": entry["out"], "merge": entry["delta"],
                                "weight": len(entry["inside"]), "flux": None,
                                "label": f"{key} (ROW_PIXELS {rp}, PPV {ppv}, correct "
                                         f"{int(view.correct)}, members {entry['inside']})"})
            outputs[0]["flux"] = view.pixels[0]["flux"]
            self.gate = outputs[-1]["key"]
        else:
            self.cases.update(view_cases(view, bad, self.build))
            self.release.expect_view(base, rp, ppv, view.correct, gate=self.gate)
            for p, out in enumerate(expected_outputs(view, bad, self.build)):
                outputs.append({"key": base + p, "out": out, "merge": None, "weight": 1,
                                "flux": view.pixels[0]["flux"] if p == 0 else None,
                                "label": f"pixel {base + p} (index {p} of a {ppv}-pixel view, "
                                         f"ROW_PIXELS {rp}, correct {int(view.correct)})"})
        for record in outputs:
            record.update(view=view, copy=copy)
        self.expected.extend(outputs)
        view.outputs = len(outputs)
        self.queued += ppv
        self.inflight_epoch[view.epoch] += len(outputs)
        self.inflight_copy[copy] += len(outputs)

    def block_cases(self, view):
        """The block cases that a view would add if queued now, with its epoch binning."""
        copy = self.select_bad[view.epoch]
        view.correct = bool(self.modes[view.epoch] & MODE_CHARGE_SHARING) and not view.wide
        entries = expected_blocks(view, self.tables[copy][:len(view.pixels)], self.build)
        return block_cases(view, entries) - self.cases

    def order_cases(self, view, binning):
        before = self.previous
        if before is not None:
            if view.binned and not before.binned:
                self.cases.add("binned after unbinned")
            if before.binned and not view.binned:
                self.cases.add("unbinned after binned")
            if view.binned and before.binned and view.row_pixels != before.row_pixels:
                self.cases.add("binned after binned of another ROW_PIXELS")
        if view.binned and view.row_pixels == self.build.row_max:
            self.cases.add("binned at ROW_PIXELS ROW_MAX")
        was = self.epoch_binned[view.epoch]
        if was is not None and was != binning:
            self.cases.add(f"binning {'on then off' if was else 'off then on'} in an epoch")
        self.epoch_binned[view.epoch] = binning
        self.previous = view

    def stall_after(self, global_index, cycles):
        """Hold the output ready low for some cycles once the pixel is accepted."""
        self.stall_triggers[global_index] = cycles

    def pause_after(self, global_index, cycles):
        """Offer no pixel, with the output ready, for some cycles once the pixel is accepted."""
        self.pause_triggers[global_index] = cycles

    def in_unit(self):
        """Pixels accepted whose outputs have not all left."""
        return self.accepted - self.weight_out

    # CYCLE
    def present(self, record):
        dut = self.dut
        view = record["view"]
        pixel = record["pixel"]
        p = record["index"]
        dut.in_valid_i.value = 1
        dut.in_seq_i.value = pixel["seq_in"]
        dut.in_index_i.value = p
        dut.in_row_end_i.value = pixel["row_end"]
        dut.in_view_first_i.value = int(p == 0)
        dut.in_view_last_i.value = int(p == len(view.pixels) - 1)
        dut.in_epoch_i.value = view.epoch
        dut.in_wide_i.value = view.wide
        dut.in_bad_i.value = pixel["bad_in"]
        dut.in_flags_i.value = pixel["flags"]
        dut.in_flux_i.value = pixel["flux"]
        dut.in_row_pixels_i.value = view.row_pixels & self.build.row_pixels_mask
        dut.in_starved_i.value = pixel["starved"]
        dut.in_count_i.value = pack(pixel["count"], CORR_W)

    def present_junk(self):
        """Random data behind a low valid, which the unit must not take."""
        for name in INPUTS:
            handle = getattr(self.dut, name)
            handle.value = self.rng.randrange(1 << len(handle))

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        if self.expected and self.cycle - self.last_progress > IDLE_LIMIT:
            raise AssertionError(
                f"watchdog: no handshake for {IDLE_LIMIT} cycles with {len(self.expected)} outputs "
                f"to come, {self.in_unit()} pixels in the unit, {len(self.pending)} not accepted")

        # table write bus
        if self.write_queue:
            table_id, copy, addr, data = self.write_queue.popleft()
            dut.table_write_valid_i.value = 1
            dut.table_id_i.value = table_id
            dut.table_copy_i.value = copy
            dut.table_addr_i.value = addr
            dut.table_data_i.value = data
            if table_id == TABLE_BAD:
                for k in range(64):
                    self.tables[copy][64 * addr + k] = (data >> k) & 1
        else:
            dut.table_write_valid_i.value = 0
            dut.table_data_i.value = self.rng.randrange(1 << len(dut.table_data_i))
        self.drive_records()

        # input, held until accepted
        paused = self.cycle < self.pause_until
        if self.presented is None and self.pending and not paused:
            if self.rng.randrange(100) < self.valid_percent:
                self.presented = self.pending.popleft()
                self.present(self.presented)
        if self.presented is None:
            dut.in_valid_i.value = 0
            self.present_junk()

        # output ready
        if self.cycle < self.stall_until:
            ready = 0
        elif self.force_ready or paused:
            ready = 1
        else:
            ready = int(self.rng.randrange(100) < self.ready_percent)
        dut.out_ready_i.value = ready

        await ReadOnly()
        offered = self.presented is not None
        if self.presented is not None and int(dut.in_ready_o.value):
            self.accept(self.presented)
            self.presented = None
        handshake = ready and int(dut.out_valid_o.value)
        self.check_merge(handshake)
        if handshake:
            self.check_output()
        for text in self.release.end_cycle(self.cycle, ready, offered):
            self.error(text)
        for text in self.release.misses[self.misses_shown:MAX_ERRORS_SHOWN]:
            self.dut._log.error("deadline: %s", text)
        self.misses_shown = len(self.release.misses)
        if ready and not offered and self.release.quiet == self.release.quiet_limit:
            self.quiet_checks += 1
        await RisingEdge(dut.clk_i)

    def accept(self, record):
        record["accepted_at"] = self.cycle
        view = record["view"]
        if view.first_accept is None:
            view.first_accept = self.cycle
        view.balance += 1
        self.accept_cycles.append(self.cycle)
        self.release.arrive(record["global"], self.cycle)
        self.accepted += 1
        self.last_progress = self.cycle
        stall = self.stall_triggers.pop(record["global"], None)
        if stall:
            self.stall_until = self.cycle + 1 + stall
        pause = self.pause_triggers.pop(record["global"], None)
        if pause:
            self.pause_until = self.cycle + 1 + pause

    def check_merge(self, handshake):
        """The merge port is high exactly in the cycle of a block's handshake, with its epoch and
        delta."""
        dut = self.dut
        try:
            valid = int(dut.merge_valid_o.value)
        except ValueError:
            self.error(f"cycle {self.cycle}: merge_valid_o is {dut.merge_valid_o.value}")
            return
        record = self.expected[0] if handshake and self.expected else None
        block = record is not None and record["merge"] is not None
        if valid != int(block):
            what = record["label"] if record else "no output handshake"
            self.error(f"cycle {self.cycle}: merge_valid_o {valid} at {what}")
        if not (valid and block):
            return
        try:
            epoch = int(dut.merge_epoch_o.value)
            delta = dut.merge_delta_o.value.to_signed()
        except ValueError:
            self.error(f"cycle {self.cycle}: merge epoch {dut.merge_epoch_o.value} delta "
                       f"{dut.merge_delta_o.value} at {record['label']}")
            return
        view = record["view"]
        if epoch != view.epoch or delta != record["merge"]:
            self.error(f"{record['label']}: merge epoch {epoch} delta {delta}, want epoch "
                       f"{view.epoch} delta {record['merge']}")
        view.balance += delta
        self.merges += 1

    def check_output(self):
        dut = self.dut
        self.last_progress = self.cycle
        got = {}
        for name in FIELDS + ("seq",):
            try:
                got[name] = int(getattr(dut, f"out_{name}_o").value)
            except ValueError:
                got[name] = "x"
        if not self.expected:
            self.error(f"cycle {self.cycle}: output with nothing in flight: {got}")
            return
        record = self.expected.popleft()
        out = record["out"]
        view = record["view"]
        want = dict(out, seq=self.emitted % self.build.seq_mod)
        bins = self.build.bins
        wrong = [f"{name} got {show(name, got[name], bins)} want {show(name, want[name], bins)}"
                 for name in want if got[name] != want[name]]
        if record["flux"] is not None:
            try:
                flux = int(dut.out_flux_o.value)
            except ValueError:
                flux = "x"
            if flux != record["flux"]:
                wrong.append(f"flux got {flux} want {record['flux']}")
        if wrong:
            self.error(f"{record['label']}: " + "; ".join(wrong))
        for text in self.release.leave(record["key"], self.cycle):
            self.error(f"{record['label']}: {text}")
        record["out_at"] = self.cycle
        view.last_out = self.cycle
        self.records.append(record)
        self.emitted += 1
        self.checked += 1
        self.blocks_checked += record["merge"] is not None
        self.weight_out += record["weight"]
        self.inflight_epoch[view.epoch] -= 1
        self.inflight_copy[record["copy"]] -= 1

        # in-flight balance of the view at its last beat
        view.balance -= 1
        view.outputs -= 1
        if view.outputs == 0 and view.balance != 0:
            self.error(f"view {view.number} (ROW_PIXELS {view.row_pixels}, PPV {len(view.pixels)}, "
                       f"binned {int(view.binned)}): pixels in + merge deltas - beats out is "
                       f"{view.balance}, not 0")

    # PHASES
    def traffic(self, valid_percent, ready_percent):
        self.valid_percent = valid_percent
        self.ready_percent = ready_percent

    async def measure_pass_delay(self):
        """Pass one pixel of a view with every mode off through the empty unit, with the output
        ready, compare its delay with PASS_DELAY, and from then on hold every pixel to its
        deadline."""
        # The probe draws from a generator of its own, so that the tests keep their stimulus.
        stream = self.rng
        self.rng = random.Random(SEED - 1)
        self.force_ready = True
        probe = make_view(self.rng, self.build, 0, 1, 1)
        await self.queue_view(probe)
        assert not probe.correct and not probe.binned, "the probe needs epoch 0 with every mode off"
        await self.drain()
        self.force_ready = False
        self.rng = stream
        record = self.records.pop()
        self.accept_cycles.clear()
        delay = record["out_at"] - record["view"].first_accept
        self.dut._log.info("pass delay %d cycles, %d specified", delay, PASS_DELAY)
        assert delay == PASS_DELAY, f"pass delay of {delay} cycles, {PASS_DELAY} specified"
        self.release.pass_delay = PASS_DELAY

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=None):
        """Let every output out, with the checks of a cycle watchdog."""
        while self.pending or self.presented is not None or self.expected or self.write_queue:
            await self.step()
            if limit is not None:
                limit -= 1
                if limit < 0:
                    raise AssertionError(f"{len(self.expected)} outputs still to come")

    async def gap_drained(self):
        """Stop the input after the last queued pixel and require every output to leave."""
        while self.pending or self.presented is not None:
            await self.step()
        self.force_ready = True
        bound = 8 * (self.build.row_max + 2) + 100
        for _ in range(bound):
            if not self.expected:
                break
            await self.step()
        self.force_ready = False
        if self.expected:
            self.error(f"{len(self.expected)} outputs of a finished view still held {bound} cycles "
                       "after its last pixel, with no later pixel sent")
            await self.drain()

    def assert_clean(self, what):
        self.dut._log.info("%s: %d outputs checked (%d blocks, %d merges), %d errors, %d of %d "
                           "pixels past their deadline", what, self.checked, self.blocks_checked,
                           self.merges, self.errors, len(self.release.misses), self.release.timed)
        assert self.errors == 0, f"{self.errors} mismatches, see the log"
        assert not self.expected and not self.pending, "outputs left over"
        if not deadlines_judged_apart():
            assert not self.release.misses, f"{len(self.release.misses)} pixels past their deadline"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    build = Build(dut)
    rng = random.Random(seed)
    bench = Bench(dut, build, rng)
    await bench.reset()
    return bench


async def load_both(bench, density=0.15):
    bits = [random_bad(bench.rng, bench.build, density) for _ in range(2)]
    bench.queue_bad_table(0, bits[0])
    bench.queue_bad_table(1, bits[1])
    await bench.drain()
    if bench.release.pass_delay is None:
        await bench.measure_pass_delay()


async def loaded(dut, offset, density, traffic, modes=()):
    """A bench with both BAD copies loaded, epoch e on copy e in modes[e] where given, and the
    valid and ready percentages of traffic."""
    bench = await start(dut, SEED + offset)
    await load_both(bench, density)
    for epoch, mode in enumerate(modes):
        await bench.set_epoch(epoch, mode, epoch)
    bench.traffic(*traffic)
    return bench


# TESTS
@cocotb.test()
async def mode_off(dut):
    """Charge sharing off: pixels pass with their bad bit, one a cycle when nothing stalls."""
    bench = await loaded(dut, 0, 0.3, (70, 60))
    rng = bench.rng
    bench.select_bad = [1, 0]
    for _ in range(30):
        await bench.queue_view(random_view(rng, bench.build, rng.randrange(2), wide_percent=30))
    await bench.drain()

    # unstalled
    bench.valid_percent = 100
    bench.force_ready = True
    first = len(bench.records)
    start_accept = len(bench.accept_cycles)
    for _ in range(12):
        await bench.queue_view(random_view(rng, bench.build, rng.randrange(2), wide_percent=30))
    await bench.drain()
    accepts = bench.accept_cycles[start_accept:]
    gaps = [b - a for a, b in zip(accepts, accepts[1:])]
    assert all(g == 1 for g in gaps), f"input gaps of {sorted(set(gaps))} cycles with nothing stalled"
    latencies = {r["out_at"] - bench.release.arrived[r["key"]] for r in bench.records[first:]}
    dut._log.info("pass-through delay %s cycles", sorted(latencies))
    assert len(latencies) == 1, f"pass-through delay varies: {sorted(latencies)} cycles"
    assert latencies == {PASS_DELAY}, \
        f"pass-through delay {sorted(latencies)} cycles, {PASS_DELAY} specified"
    bench.assert_clean("mode off")


@cocotb.test()
async def mode_on(dut):
    """Charge sharing on: random views, bad pixels and pads, both epochs with their own copies."""
    bench = await loaded(dut, 1, 0.15, (70, 60))
    rng = bench.rng
    build = bench.build
    phases = [((1, 0), (1, 1)), ((1, 1), (0, 1)), ((0, 1), (1, 0)), ((1, 1), (1, 0))]
    for (copy0, copy1), (mode0, mode1) in phases:
        await bench.set_epoch(0, mode0, copy0)
        await bench.set_epoch(1, mode1, copy1)
        for _ in range(10):
            await bench.queue_view(random_view(rng, build, rng.randrange(2)))
            if rng.randrange(4) == 0:
                await bench.gap_drained()

        # new BAD contents for the copy that neither epoch selects next
        spare = copy0 if rng.randrange(2) else copy1
        await bench.set_epoch(0, mode0, 1 - spare)
        await bench.set_epoch(1, mode1, 1 - spare)
        for _ in range(2):
            await bench.queue_view(random_view(rng, build, rng.randrange(2)))
        await bench.load_bad(spare, random_bad(rng, build, rng.choice((0.05, 0.2, 0.5))))
        for _ in range(3):
            await bench.queue_view(random_view(rng, build, rng.randrange(2)))
    await bench.drain()
    bench.assert_clean("mode on")
    wanted = {"wide", "epoch 0", "epoch 1", "one pixel", "one row", "partial last row", "pads",
              "ROW_PIXELS 1", "ROW_PIXELS at ROW_MAX", "bad pixel", "bad neighbour", "pad neighbour"}
    assert wanted <= bench.cases, f"stimulus missed {sorted(wanted - bench.cases)}"


@cocotb.test()
async def mode_changes(dut):
    """Back-to-back views whose epochs differ in mode: on then off, off then on, on with wide rows."""
    bench = await loaded(dut, 2, 0.1, (90, 70))
    rng = bench.rng
    build = bench.build
    # views alternate epochs, so two different neighbours in the sequence are a mode change
    sequence = (1, 0, 0, 1, 1, 1, 0, 1)
    for n in range(48):
        epoch = n % 2
        await bench.set_epoch(epoch, sequence[n % len(sequence)], rng.randrange(2))
        wide_percent = 50 if n % 3 == 0 else 0
        await bench.queue_view(random_view(rng, build, epoch, wide_percent=wide_percent, max_rows=4))
        if rng.randrange(3) == 0:
            await bench.queue_view(random_view(rng, build, epoch, wide_percent=50, max_rows=3))
    await bench.drain()
    bench.assert_clean("mode changes")


@cocotb.test()
async def flush_next_view(dut):
    """The next view arrives while the last row of a view is flushed and the output is stalled."""
    bench = await loaded(dut, 3, 0.1, (95, 80), modes=(1,))
    rng = bench.rng
    build = bench.build
    await bench.set_epoch(1, rng.randrange(2), 1)
    views = []
    for n in range(24):
        epoch = 0 if n % 3 else 1
        row_pixels = rng.randint(max(1, build.row_max // 2), build.row_max)
        short = rng.choice((0, 0, rng.randrange(row_pixels)))
        ppv = min(build.pixels_max, row_pixels * rng.randint(2, 4) - short)
        pads = rng.choice((0, 0, rng.randint(1, row_pixels)))
        view = make_view(rng, build, epoch, row_pixels, ppv, min(pads, ppv))
        last_row = (ppv - 1) // row_pixels * row_pixels
        bench.stall_after(bench.queued + last_row, row_pixels + rng.randint(1, row_pixels) + 4)
        await bench.queue_view(view)
        views.append(view)
    await bench.drain()
    overlaps = sum(1 for a, b in zip(views, views[1:]) if a.correct and b.first_accept < a.last_out)
    transitions = sum(1 for a in views[:-1] if a.correct)
    dut._log.info("next view entered before the last pixel of a view left: %d of %d", overlaps,
                  transitions)
    bench.assert_clean("flush")
    assert overlaps > 0, "no view was accepted while the view before it was still in the unit"


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset with rows held, then a clean run with new tables."""
    bench = await loaded(dut, 4, 0.1, (90, 20), modes=(1, 1))
    rng = bench.rng
    build = bench.build
    row_pixels = build.row_max
    await bench.queue_view(make_view(rng, build, 0, row_pixels, min(build.pixels_max, 3 * row_pixels)))
    await bench.queue_view(make_view(rng, build, 1, row_pixels, min(build.pixels_max, 4 * row_pixels)))
    target = row_pixels + row_pixels // 2 + 1
    while bench.in_unit() < min(target, bench.queued - 1) and bench.pending:
        await bench.step()
    held = bench.in_unit()
    dut._log.info("reset with %d pixels in the unit, %d checked so far", held, bench.checked)
    assert held > 0, "nothing held at the reset"
    await bench.reset(cycles=rng.randint(1, 4))

    # clean run
    await bench.idle(5)
    await load_both(bench, 0.2)
    await bench.set_epoch(0, 1, 1)
    await bench.set_epoch(1, 0, 0)
    bench.traffic(70, 60)
    for _ in range(16):
        await bench.queue_view(random_view(rng, build, rng.randrange(2)))
    await bench.drain()
    bench.assert_clean("reset")


@cocotb.test()
async def throughput_mode_on(dut):
    """Charge sharing on and the output always ready: at most 4 cycles a pixel over a long view."""
    bench = await loaded(dut, 5, 0.05, (100, 100), modes=(1, 1))
    rng = bench.rng
    build = bench.build
    bench.force_ready = True
    views = []
    for epoch, row_pixels in ((0, build.row_max), (1, build.row_max // 2 + 1), (0, build.row_max)):
        ppv = min(build.pixels_max, 32 * build.row_max)
        view = make_view(rng, build, epoch, row_pixels, ppv, style="random")
        await bench.queue_view(view)
        views.append(view)
    await bench.drain()
    bench.assert_clean("throughput")
    start_index = 0
    slow = []
    for view in views:
        accepts = bench.accept_cycles[start_index:start_index + len(view.pixels)]
        start_index += len(view.pixels)
        period = (accepts[-1] - accepts[0]) / (len(accepts) - 1)
        gaps = [b - a for a, b in zip(accepts, accepts[1:])]
        spread = {g: gaps.count(g) for g in sorted(set(gaps))}
        longest = max(range(len(gaps)), key=gaps.__getitem__)
        dut._log.info("ROW_PIXELS %d, %d pixels: %.3f cycles a pixel, gaps %s, longest before pixel %d",
                      view.row_pixels, len(accepts), period, spread, longest + 1)
        if period > 4.0:
            slow.append(f"{period:.3f} cycles a pixel at ROW_PIXELS {view.row_pixels}")
    assert not slow, "; ".join(slow)


@cocotb.test()
async def due_release_in_pauses(dut):
    """Input pauses inside views: every pixel whose latest point has arrived leaves during the pause."""
    bench = await loaded(dut, 6, 0.15, (90, 70), modes=(1, 1))
    rng = bench.rng
    build = bench.build
    pause = bench.release.quiet_limit + 20
    for _ in range(12):
        view = random_view(rng, build, rng.randrange(2), wide_percent=0, max_rows=4)
        ppv = len(view.pixels)
        for p in sorted(rng.sample(range(ppv), min(ppv, 3))):
            bench.pause_after(bench.queued + p, pause)
        await bench.queue_view(view)
    await bench.drain()
    dut._log.info("%d pauses reached the idle limit", bench.quiet_checks)
    bench.assert_clean("pauses")
    assert bench.quiet_checks >= 12, f"only {bench.quiet_checks} pauses reached the idle limit"


# BINNING
MEMBER_CASES = {f"{cause} n={n}" for cause, most in (("bad", 3), ("padded", 3), ("past the view", 3),
                                                      ("past the row end", 2),
                                                      ("below the last row", 2))
                for n in range(most + 1)} | {"n=4"}


@cocotb.test()
async def block_reference_scripted(dut):
    """The block reference on the worked example of the specification: BINS 2, ROW_PIXELS 3,
    PPV 7, no bad pixel and no charge sharing."""
    dut._log.info("reference only, no stimulus to the DUT")
    pixels = [{"padded": 0, "flags": 0, "starved": 0, "count": [10 * p + 1, 10 * p + 2]}
              for p in range(7)]
    diffs = [([0, 0], [0, 0])] * 7
    entries = blocks.view_blocks(3, pixels, [0] * 7, diffs, 2)
    shape = [(e["inside"], e["n"], e["out"]["flags"], e["delta"]) for e in entries]
    assert shape == [([0, 1, 3, 4], 4, 0, -3), ([2, 5], 2, 4, -1), ([6], 1, 4, 1), ([], 0, 0x20, 0)], \
        shape
    assert [e["out"]["row_end"] for e in entries] == [0, 1, 0, 1]
    assert [e["out"]["bad"] for e in entries] == [0, 0, 0, 0]
    assert blocks.unpack(entries[0]["out"]["count"], blocks.SUM_W, 2) == [84, 88]
    assert blocks.unpack(entries[1]["out"]["count"], blocks.SUM_W, 2) == [72, 74]
    assert 7 + sum(e["delta"] for e in entries) - len(entries) == 0
    assert blocks.block_positions(1, 3, 7) == [2, 5] and blocks.block_positions(3, 3, 7) == [8]

    # geometry against the model's own, and every frame position in exactly one block
    for row_pixels in range(1, 10):
        for ppv in range(1, 5 * row_pixels + 2):
            width, height, block_width, block_height = blocks.frame(row_pixels, ppv)
            covered = []
            for k in range(block_width * block_height):
                positions = blocks.block_positions(k, row_pixels, ppv)
                assert positions == arith.block_members(k, ppv, row_pixels), (row_pixels, ppv, k)
                covered += positions
            assert sorted(covered) == list(range(width * height)), (row_pixels, ppv)

    # a bad member, a starved bin in every good member and a saturated bad member
    bad = [0, 1, 0, 0, 0, 0, 0]
    pixels[0]["starved"] = pixels[3]["starved"] = pixels[4]["starved"] = 0b10
    pixels[1]["flags"] = 1 << blocks.FLAG_SATURATED
    first = blocks.view_blocks(3, pixels, bad, diffs, 2)[0]
    assert (first["n"], first["out"]["starved"], first["out"]["flags"]) == (3, 0b10, 0b101), first
    pixels[4]["flags"] = 1 << blocks.FLAG_SATURATED
    first = blocks.view_blocks(3, pixels, bad, diffs, 2)[0]
    assert first["out"]["flags"] == 0b111, first

    # every member bad or padded: a bad block, or a padded one when every member is a pad
    pixels = [{"padded": int(p >= 4), "flags": 0x20 if p >= 4 else 0, "starved": 0b11,
               "count": [0, 0] if p >= 4 else [5, 5]} for p in range(6)]
    entries = blocks.view_blocks(2, pixels, [1] * 4 + [0] * 2, [([0, 0], [0, 0])] * 6, 2)
    assert [(e["n"], e["out"]["bad"], e["out"]["flags"], e["out"]["starved"]) for e in entries] \
        == [(0, 1, 0, 0), (0, 0, 0x20, 0)], entries


@cocotb.test()
async def binning_members(dut):
    """Blocks of every good-member count for every cause of a missing member, under stalls."""
    bench = await loaded(dut, 20, 0.4, (75, 65),
                         modes=(MODE_BINNING, MODE_BINNING | MODE_PILEUP))
    rng = bench.rng

    # Most draws are sent as drawn. The rest are drawn until one brings a missing member count,
    # because a pad or the view's end falls on the last member of a full block only rarely.
    for n in range(40):
        if n >= 20 and MEMBER_CASES <= bench.cases:
            break
        view = binned_view(rng, bench.build, rng.randrange(2))
        for _ in range(0 if n % 3 else 500):
            if bench.block_cases(view) & MEMBER_CASES:
                break
            view = binned_view(rng, bench.build, rng.randrange(2))
        await bench.queue_view(view)
    await bench.drain()
    bench.assert_clean("binning members")
    dut._log.info("%d views, %d pixels", bench.views, bench.queued)
    assert MEMBER_CASES <= bench.cases, f"stimulus missed {sorted(MEMBER_CASES - bench.cases)}"


@cocotb.test()
async def binning_shapes(dut):
    """Back-to-back views of mixed shapes and ROW_PIXELS, with binning switched on and off in an
    epoch between views and wide views under binning."""
    bench = await loaded(dut, 21, 0.15, (85, 70), modes=(MODE_BINNING, 0))
    rng = bench.rng
    build = bench.build
    sequence = (MODE_BINNING, 0, MODE_BINNING | MODE_PILEUP, MODE_BINNING, MODE_CHARGE_SHARING,
                MODE_BINNING, MODE_PILEUP)
    shapes = [(1, 1), (5, 5), (1, 7), (build.row_max, build.row_max), (build.row_max, build.row_max + 1),
              (2, 3), (3, 3), (7, 16), (build.row_max + 1, 5), (4, 12)]
    for n in range(32):
        epoch = n % 2
        if epoch:
            await bench.set_epoch(1, sequence[n // 2 % len(sequence)], rng.randrange(2))
        if n < len(shapes):
            row_pixels, ppv = shapes[n]
            pads = rng.choice((0, 0, rng.randint(1, ppv)))
            view = make_view(rng, build, epoch, row_pixels, min(ppv, build.pixels_max), pads)
        elif n % 5 == 0:
            view = random_view(rng, build, epoch, wide_percent=30, max_rows=1)
        else:
            view = binned_view(rng, build, epoch)
        await bench.queue_view(view)
    await bench.drain()
    bench.assert_clean("binning shapes")
    dut._log.info("%d views, %d pixels", bench.views, bench.queued)
    wanted = {"odd ROW_PIXELS", "odd rows", "one pixel", "one row",
              "PPV not a multiple of 2 * ROW_PIXELS", "block past the view", "ROW_PIXELS 1",
              "binned at ROW_PIXELS ROW_MAX", "wide with binning", "binned after unbinned",
              "unbinned after binned", "binned after binned of another ROW_PIXELS",
              "binning on then off in an epoch", "binning off then on in an epoch"}
    assert wanted <= bench.cases, f"stimulus missed {sorted(wanted - bench.cases)}"


@cocotb.test()
async def binning_charge_sharing(dut):
    """Blocks of charge-sharing views, whose sums hold each member's own window differences, with
    input pauses after the last pixel of some views."""
    bench = await loaded(dut, 22, 0.2, (80, 65),
                         modes=(MODE_BINNING | MODE_CHARGE_SHARING,
                                MODE_BINNING | MODE_CHARGE_SHARING | MODE_PILEUP))
    rng = bench.rng
    build = bench.build
    pause = bench.release.quiet_limit + 20
    for n in range(24):
        if n == 12:
            await bench.set_epoch(1, MODE_BINNING | MODE_CHARGE_SHARING, 0)
        view = binned_view(rng, build, rng.randrange(2), max_width=10, max_rows=5)
        if n % 4 == 0:
            bench.pause_after(bench.queued + len(view.pixels) - 1, pause)
        await bench.queue_view(view)
    row_pixels = build.row_max - 1
    await bench.queue_view(make_view(rng, build, 0, row_pixels, 3 * row_pixels - 2, 3))
    await bench.drain()
    bench.assert_clean("binning with charge sharing")
    dut._log.info("%d views, %d pixels, %d pauses reached the idle limit", bench.views, bench.queued,
                  bench.quiet_checks)
    assert "binning with charge sharing" in bench.cases
    assert bench.quiet_checks >= 6, f"only {bench.quiet_checks} pauses reached the idle limit"


@cocotb.test()
async def binning_reset(dut):
    """A reset with blocks partly summed, then binned views of the same shape from a clean state."""
    bench = await loaded(dut, 23, 0.1, (90, 30), modes=(MODE_BINNING, MODE_BINNING))
    rng = bench.rng
    build = bench.build
    row_pixels = min(build.row_max, 9)
    for epoch in (0, 1):
        await bench.queue_view(make_view(rng, build, epoch, row_pixels, 5 * row_pixels))
    target = 3 * row_pixels + 2
    while bench.accepted < target and bench.pending:
        await bench.step()
    dut._log.info("reset after %d pixels, %d blocks checked", bench.accepted, bench.blocks_checked)
    assert bench.accepted == target and bench.pending, "the reset came at the wrong point"
    await bench.reset(cycles=rng.randint(1, 4))

    # clean run
    await bench.idle(5)
    bench.traffic(80, 60)
    for epoch in (0, 1, 0):
        await bench.queue_view(make_view(rng, build, epoch, row_pixels, 5 * row_pixels))
    await bench.set_epoch(1, MODE_BINNING | MODE_CHARGE_SHARING, 1)
    for _ in range(4):
        await bench.queue_view(binned_view(rng, build, rng.randrange(2)))
    await bench.drain()
    bench.assert_clean("binning reset")


@cocotb.test()
async def binning_throughput(dut):
    """Binning, alone and with charge sharing, and the output always ready: a binned view is taken
    at no more than the 4 cycles a pixel of throughput_mode_on."""
    bench = await loaded(dut, 24, 0.05, (100, 100),
                         modes=(MODE_BINNING, MODE_BINNING | MODE_CHARGE_SHARING))
    rng = bench.rng
    build = bench.build
    bench.force_ready = True
    rows = min(6, max(2, 256 // build.row_max))
    views = []
    for epoch, row_pixels, height in ((0, build.row_max, rows), (1, build.row_max - 1, rows + 1),
                                      (1, build.row_max, rows), (0, build.row_max - 1, rows + 1)):
        view = make_view(rng, build, epoch, row_pixels, min(build.pixels_max, row_pixels * height),
                         style="random")
        await bench.queue_view(view)
        views.append(view)
    await bench.drain()
    bench.assert_clean("binning throughput")
    start_index = 0
    slow = []
    for view in views:
        accepts = bench.accept_cycles[start_index:start_index + len(view.pixels)]
        start_index += len(view.pixels)
        period = (accepts[-1] - accepts[0]) / (len(accepts) - 1)
        gaps = [b - a for a, b in zip(accepts, accepts[1:])]
        spread = {g: gaps.count(g) for g in sorted(set(gaps))}
        longest = max(range(len(gaps)), key=gaps.__getitem__)
        after = (bench.accept_cycles[start_index] - accepts[-1]
                 if start_index < len(bench.accept_cycles) else None)
        dut._log.info("ROW_PIXELS %d, %d pixels, charge sharing %d: %.3f cycles a pixel, gaps %s, "
                      "longest before pixel %d, %s cycles to the next view's first pixel",
                      view.row_pixels, len(accepts), int(view.correct), period, spread, longest + 1,
                      after)
        if period > 4.0:
            slow.append(f"{period:.3f} cycles a pixel at ROW_PIXELS {view.row_pixels}")
    assert not slow, "; ".join(slow)


@cocotb.test()
async def release_checker_scripted(dut):
    """The release check on scripted units: releases as early or as late as allowed pass, and a
    release before the earliest point, a due pixel held through a pause or a pixel one cycle past
    its deadline fail."""
    dut._log.info("scripted units, no stimulus to the DUT")
    views = [(8, 8, True), (1, 4, True), (4, 11, True), (6, 6, False), (3, 1, True), (4, 7, True),
             (8, 3, True), (2, 9, True)]
    gaps = {7: 30, 15: 30, 30: 30}

    early, arrivals, leaves = scripted_run(views, lambda earliest, latest, own: earliest + 1, gaps)
    assert not early, f"release at the earliest point refused: {early[:3]}"
    late, _, _ = scripted_run(views, lambda earliest, latest, own: latest + 1, gaps)
    assert not late, f"release at the latest point refused: {late[:3]}"

    # In a view of one row the earliest point of pixel p is pixel p + 1, not the view's last pixel.
    one_row = [release_window(p, 5, 5) for p in range(5)]
    assert one_row == [(1, 4), (2, 4), (3, 4), (4, 4), (4, 4)], one_row
    assert release_window(5, 4, 11) == (10, 10) and release_window(3, 4, 11) == (7, 8)
    assert release_window(6, 4, 7) == (6, 6) and release_window(1, 4, 7) == (6, 6)

    # the early unit lets pixels out before their latest point, in the view of one row too
    before_latest = []
    base = 0
    for row_pixels, ppv, correct in views:
        for p in range(ppv if correct else 0):
            _, latest = release_window(p, row_pixels, ppv)
            if leaves[base + p] < arrivals[base + latest]:
                before_latest.append(base + p)
        base += ppv
    dut._log.info("early unit: %d pixels left before their latest point arrived", len(before_latest))
    assert set(range(5)) <= set(before_latest), f"only pixels {before_latest} left early"

    too_early, _, _ = scripted_run(views, lambda earliest, latest, own: max(own + 1, earliest), gaps)
    assert any("before pixel" in text for text in too_early), "a release one cycle early passed"
    held, _, _ = scripted_run(views, lambda earliest, latest, own: latest + 40, gaps)
    assert any("still held" in text for text in held), "a due pixel held through a pause passed"

    # A pipeline unit that stops while the output is not ready meets every deadline, and the same
    # unit with any one pixel held a cycle longer misses that pixel's. Pauses in the input let
    # held pixels fall due by their delay as well as by their gap.
    pauses = {index: 40 for index in range(2, 49, 4)}
    stall_rng = random.Random(SEED + 7)
    stalls = {cycle for cycle in range(1, 1000) if stall_rng.randrange(100) < 30}
    moving = [cycle for cycle in range(1, 2000) if cycle not in stalls]
    bounds = ReleaseChecker(0)
    scripted_arrivals(views, bounds, pauses)
    for pass_delay in (1, 3):
        errors, arrivals, on_time = pipeline_run(views, pass_delay, stalls, pauses)
        assert not errors, f"pass delay {pass_delay}: on-time releases refused: {errors[:3]}"
        stretched = 0
        one_late = 0
        paced = {"delay": 0, "gap": 0}
        for index, leave in enumerate(on_time):
            _, latest = bounds.bounds[index]
            held = index in bounds.held
            delay, gap = (RELEASE_DELAY, RELEASE_GAP) if held else (pass_delay, 1)
            by_delay = moving[bisect_right(moving, arrivals[latest]) + delay - 1]
            by_gap = moving[bisect_right(moving, on_time[index - 1]) + gap - 1] if index else 0
            assert leave == max(by_delay, by_gap), (index, leave, by_delay, by_gap)
            if held:
                paced["gap" if by_gap > by_delay else "delay"] += 1
            behind = on_time[index - 1] + gap if index else 0
            if leave > arrivals[latest] + delay and leave > behind:
                stretched += 1
            errors, _, leaves = pipeline_run(views, pass_delay, stalls, pauses, late={index})
            assert leaves[:index] == on_time[:index] and leaves[index] > leave, leaves
            one_late += leaves[index] == leave + 1
            assert any(text.startswith(f"pixel {index} still held") for text in errors), \
                f"pass delay {pass_delay}: pixel {index} left at cycle {leaves[index]}, after its " \
                f"deadline {leave}, and passed"
        dut._log.info("pass delay %d: %d of %d pixels one cycle late, %d deadlines stretched by a "
                      "stall, held pixels due by their delay %d, by their gap %d", pass_delay,
                      one_late, len(on_time), stretched, paced["delay"], paced["gap"])
        assert stretched > 0 and one_late > len(on_time) // 2
        assert paced["delay"] > 0 and paced["gap"] > 0, paced


@cocotb.test()
async def release_deadlines(dut):
    """Every pixel of the tests before left by its deadline, counted in cycles with the output
    ready: a held pixel RELEASE_DELAY after the arrival of its latest point or RELEASE_GAP after
    the pixel before it left, whichever is later, and any other pixel the pass delay after its
    arrival or one cycle after the pixel before it."""
    timed = sum(checker.timed for checker in CHECKERS)
    misses = [text for checker in CHECKERS for text in checker.misses]
    dut._log.info("%d pixels held to a deadline by %d tests, %d past it", timed, len(CHECKERS),
                  len(misses))
    for text in misses[:MAX_ERRORS_SHOWN]:
        dut._log.error("%s", text)
    assert timed > 0, "no pixel was held to a deadline"
    assert not misses, f"{len(misses)} of {timed} pixels left after their deadline"
