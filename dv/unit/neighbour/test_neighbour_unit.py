import os
import random
import re
from bisect import bisect_right
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from release_rule import (RELEASE_DELAY, RELEASE_GAP, ReleaseChecker, pipeline_run, release_window,
                          scripted_arrivals, scripted_run)

SEED = int(os.environ.get("PMD_SEED", "20261220"))
CORR_W = 20
SUM_W = 22
DIFF_W = 25
FLAG_PADDED = 5
TABLE_BAD = 2
OTHER_TABLES = (0, 1, 3, 4)
COUNT_MAX = (1 << CORR_W) - 1
IDLE_LIMIT = 4000  # cycles without a handshake while pixels are left
MAX_ERRORS_SHOWN = 12

# Every release checker of the run, read by the release_deadlines case at the end.
CHECKERS = []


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
          "members", "starved", "count", "edge_diff", "corner_diff")


def expected_outputs(view, bad, correct, bins):
    """Output fields of every pixel of a view, seq and flux aside."""
    if correct:
        diffs = differences(view, bad, bins)
    else:
        diffs = [([0] * bins, [0] * bins)] * len(view.pixels)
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
            "correct": int(correct),
            "members": 1,
            "starved": pixel["starved"],
            "count": pack(pixel["count"], SUM_W),
            "edge_diff": pack(edge, DIFF_W),
            "corner_diff": pack(corner, DIFF_W),
        })
    return outputs


# STIMULUS
class View:
    def __init__(self, epoch, row_pixels, pixels, wide):
        self.epoch = epoch
        self.row_pixels = row_pixels
        self.pixels = pixels
        self.wide = wide
        self.correct = False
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
        self.accepted = 0
        self.emitted = 0
        self.errors = 0
        self.checked = 0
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
        for name in ("in_seq_i", "in_index_i", "in_row_end_i", "in_view_first_i", "in_view_last_i",
                     "in_epoch_i", "in_wide_i", "in_bad_i", "in_flags_i", "in_flux_i", "in_starved_i",
                     "in_count_i", "table_id_i", "table_copy_i", "table_addr_i", "table_data_i"):
            getattr(dut, name).value = 0
        self.drive_records()
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

        # A reset discards every pixel in flight and restarts seq at 0.
        self.expected.clear()
        self.pending.clear()
        self.write_queue.clear()
        self.presented = None
        self.inflight_epoch = [0, 0]
        self.inflight_copy = [0, 0]
        self.queued = 0
        self.accepted = 0
        self.emitted = 0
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
        """Rewrite one BAD copy once no pixel in flight reads it."""
        while self.inflight_copy[copy]:
            await self.step()
        self.queue_bad_table(copy, bits)

    async def set_epoch(self, epoch, mode, copy):
        """Commit a mode and a BAD copy into an epoch once none of its pixels is in flight."""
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
        view.correct = bool(self.modes[view.epoch]) and not view.wide
        self.cases.update(view_cases(view, bad, self.build))
        outputs = expected_outputs(view, bad, view.correct, self.build.bins)
        base = self.queued
        ppv = len(view.pixels)
        self.release.expect_view(base, view.row_pixels, ppv, view.correct)
        for p, (pixel, out) in enumerate(zip(view.pixels, outputs)):
            record = {"view": view, "pixel": pixel, "out": out, "global": base + p,
                      "copy": copy, "flux": view.pixels[0]["flux"] if p == 0 else None}
            self.pending.append(record)
        self.queued += ppv
        self.inflight_epoch[view.epoch] += ppv
        self.inflight_copy[copy] += ppv

    def stall_after(self, global_index, cycles):
        """Hold the output ready low for some cycles once the pixel is accepted."""
        self.stall_triggers[global_index] = cycles

    def pause_after(self, global_index, cycles):
        """Offer no pixel, with the output ready, for some cycles once the pixel is accepted."""
        self.pause_triggers[global_index] = cycles

    # CYCLE
    def present(self, record):
        dut = self.dut
        pixel = record["pixel"]
        out = record["out"]
        dut.in_valid_i.value = 1
        dut.in_seq_i.value = pixel["seq_in"]
        dut.in_index_i.value = out["index"]
        dut.in_row_end_i.value = pixel["row_end"]
        dut.in_view_first_i.value = out["view_first"]
        dut.in_view_last_i.value = out["view_last"]
        dut.in_epoch_i.value = out["epoch"]
        dut.in_wide_i.value = out["wide"]
        dut.in_bad_i.value = pixel["bad_in"]
        dut.in_flags_i.value = pixel["flags"]
        dut.in_flux_i.value = pixel["flux"]
        dut.in_starved_i.value = pixel["starved"]
        dut.in_count_i.value = pack(pixel["count"], CORR_W)

    def present_junk(self):
        """Random data behind a low valid, which the unit must not take."""
        dut = self.dut
        for name in ("in_seq_i", "in_index_i", "in_row_end_i", "in_view_first_i", "in_view_last_i",
                     "in_epoch_i", "in_wide_i", "in_bad_i", "in_flags_i", "in_flux_i", "in_starved_i",
                     "in_count_i"):
            handle = getattr(dut, name)
            handle.value = self.rng.randrange(1 << len(handle))

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        if (self.pending or self.expected) and self.cycle - self.last_progress > IDLE_LIMIT:
            raise AssertionError(
                f"watchdog: no handshake for {IDLE_LIMIT} cycles with {len(self.expected)} pixels "
                f"accepted and not returned, {len(self.pending)} not accepted")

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
        if ready and int(dut.out_valid_o.value):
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
        self.accept_cycles.append(self.cycle)
        self.expected.append(record)
        self.release.arrive(record["global"], self.cycle)
        self.accepted += 1
        self.last_progress = self.cycle
        stall = self.stall_triggers.pop(record["global"], None)
        if stall:
            self.stall_until = self.cycle + 1 + stall
        pause = self.pause_triggers.pop(record["global"], None)
        if pause:
            self.pause_until = self.cycle + 1 + pause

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
            self.error(f"cycle {self.cycle}: output with no pixel in flight: {got}")
            return
        record = self.expected.popleft()
        out = record["out"]
        view = record["view"]
        label = (f"pixel {record['global']} (index {out['index']} of a {len(view.pixels)}-pixel view, "
                 f"ROW_PIXELS {view.row_pixels}, correct {int(view.correct)})")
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
            self.error(f"{label}: " + "; ".join(wrong))
        for text in self.release.leave(record["global"], self.cycle):
            self.error(f"{label}: {text}")
        record["out_at"] = self.cycle
        view.last_out = self.cycle
        self.records.append(record)
        self.emitted += 1
        self.checked += 1
        self.inflight_epoch[view.epoch] -= 1
        self.inflight_copy[record["copy"]] -= 1

    # PHASES
    def traffic(self, valid_percent, ready_percent):
        self.valid_percent = valid_percent
        self.ready_percent = ready_percent

    async def measure_pass_delay(self):
        """Pass one pixel of a view with charge sharing off through the empty unit, with the output
        ready, and from then on hold every pixel to its deadline."""
        # The probe draws from a generator of its own, so that the tests keep their stimulus.
        stream = self.rng
        self.rng = random.Random(SEED - 1)
        self.force_ready = True
        probe = make_view(self.rng, self.build, 0, 1, 1)
        await self.queue_view(probe)
        assert not probe.correct, "the probe needs epoch 0 with charge sharing off"
        await self.drain()
        self.force_ready = False
        self.rng = stream
        record = self.records.pop()
        self.accept_cycles.clear()
        self.release.pass_delay = record["out_at"] - record["accepted_at"]
        self.dut._log.info("pass delay %d cycles", self.release.pass_delay)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=None):
        """Let every pixel out, with the checks of a cycle watchdog."""
        while self.pending or self.presented is not None or self.expected or self.write_queue:
            await self.step()
            if limit is not None:
                limit -= 1
                if limit < 0:
                    raise AssertionError(f"{len(self.expected)} pixels still in the unit")

    async def gap_drained(self):
        """Stop the input after the last queued pixel and require every held pixel to leave."""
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
            self.error(f"{len(self.expected)} pixels of a finished view still held {bound} cycles "
                       "after its last pixel, with no later pixel sent")
            await self.drain()

    def assert_clean(self, what):
        self.dut._log.info("%s: %d pixels checked, %d errors, %d of %d pixels past their deadline",
                           what, self.checked, self.errors, len(self.release.misses),
                           self.release.timed)
        assert self.errors == 0, f"{self.errors} mismatches, see the log"
        assert not self.expected and not self.pending, "pixels left over"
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
    latencies = {r["out_at"] - r["accepted_at"] for r in bench.records[first:]}
    dut._log.info("pass-through delay %s cycles", sorted(latencies))
    assert len(latencies) == 1, f"pass-through delay varies: {sorted(latencies)} cycles"
    assert latencies == {bench.release.pass_delay}, "pass-through delay differs from the probe's"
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
    while len(bench.expected) < min(target, bench.queued - 1) and bench.pending:
        await bench.step()
    held = len(bench.expected)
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
