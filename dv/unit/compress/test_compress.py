import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from pmd_model.compress import (QLIMIT, ViewEncoder, decode_view, encode_view, flags_code,
                                join_beat, material_code, rice_parameter)

FLAGS_PAD = 0x20
SUMMARY_COMPRESSED = 1 << 55  # trailer summary bit 7
FIELD_W = 32
DRAIN_CYCLES_MIN = 2000

# Code m of a pixel enters the packer m + 3 cycles after the pixel's handshake, and the beat that
# it completes is offered from the cycle after that, so the offer cycle is the handshake cycle
# plus m + 5.
OFFER_LATENCY = 5

COVER_CASES = (
    "compressed trailer waits at the input",
    "field beat stalled",
    "first beat of a compressed view behind a stalled trailer of the other mode",
    "first beat of a plain view behind a stalled trailer of the other mode",
)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def ceil_div(a, b):
    return -(-a // b)


def run_name():
    folder = os.environ.get("PMD_RUN_DIR")
    return os.path.basename(folder.rstrip("/")) if folder else "unit.compress"


# STIMULUS
class View:
    def __init__(self, number, materials, values, flags, row_pixels, compressed, epoch, received,
                 summary):
        self.number = number & 0xFFFFFFFF
        self.materials = materials
        self.compressed = compressed  # as planned, and as taken from compress_i at the first beat
        self.epoch = epoch
        self.pixels = len(values)
        self.row_ends = [(i % row_pixels == row_pixels - 1) or i == self.pixels - 1
                         for i in range(self.pixels)]
        self.first_row = min(row_pixels, self.pixels)
        self.plain = [join_beat(v, f, materials) for v, f in zip(values, flags)]
        self.trailer = self.number | (received << 32) | ((summary & 0x7F) << 48)
        self.data = []
        self.bits = None
        self.code_bits = []  # code bits of each pixel, from the model
        self.codes = [[] for _ in range(materials)]  # (k, escape) of each material code
        self.code_ends = []  # (pixel, code, stream bit after the code), the flags code last
        self.encode()

    def encode(self):
        encoder = ViewEncoder(self.materials, self.width)
        for beat, row_end in zip(self.plain, self.row_ends):
            bits, sums = encoder.bits, list(encoder.sums)
            self.data += encoder.add_pixel(beat, row_end)
            self.code_bits.append(encoder.bits - bits)

            # u of each code from the running sums
            pixel = len(self.code_bits) - 1
            for m, (before, after) in enumerate(zip(sums, encoder.sums)):
                k = rice_parameter(before)
                u = after - before + (before >> 4)
                self.codes[m].append((k, (u >> k) >= QLIMIT))
                bits += material_code(u, k)[1]
                self.code_ends.append((pixel, m, bits))
            bits += flags_code(beat >> (16 * self.materials))[1]
            self.code_ends.append((pixel, self.materials, bits))
            assert bits == encoder.bits
        self.data += encoder.finish()
        self.bits = encoder.bits
        data, bits = encode_view(self.plain, self.row_ends, self.materials, self.width)
        assert (data, bits) == (self.data, self.bits), "model: encode_view and ViewEncoder differ"
        assert encoder.pixels == self.pixels

    @property
    def width(self):
        return max(16 * self.materials + 8, 56)

    def expected_output(self):
        if self.compressed:
            beats = [(beat, 0) for beat in self.data]
            return beats + [(self.trailer | SUMMARY_COMPRESSED, 1)]
        return [(beat, 0) for beat in self.plain] + [(self.trailer, 1)]

    def input_beats(self):
        beats = [(beat, 0, int(row_end), i == 0) for i, (beat, row_end) in
                 enumerate(zip(self.plain, self.row_ends))]
        return beats + [(self.trailer, 1, 0, False)]


class Stimulus:
    def __init__(self, rng, materials):
        self.rng = rng
        self.materials = materials
        self.number = rng.randrange(1 << 32)

    def flags(self, count, rate=0.1):
        rng = self.rng
        return [rng.randrange(1, 0x80) if rng.random() < rate else 0 for _ in range(count)]

    def smooth(self, pixels, row_pixels):
        """Rows of a slowly varying image with noise, so that most codes are short."""
        rng = self.rng
        noise = rng.choice((0, 1, 4, 30, 300))
        values = []
        for m in range(self.materials):
            base = rng.randint(-20000, 20000)
            slope = rng.randint(-40, 40)
            column = [signed16(base + slope * (i % row_pixels) + 3 * (i // row_pixels)
                               + rng.randint(-noise, noise)) for i in range(pixels)]
            values.append(column)
        return [list(pixel) for pixel in zip(*values)]

    def full_range(self, pixels):
        rng = self.rng
        return [[rng.randint(-32768, 32767) for _ in range(self.materials)] for _ in range(pixels)]

    def zero(self, pixels):
        return [[0] * self.materials for _ in range(pixels)]

    def view(self, values, row_pixels, compressed, flags=None, pads=0, epoch=None, summary=None):
        rng = self.rng
        values = [list(v) for v in values]
        flags = list(flags) if flags is not None else self.flags(len(values))
        for i in range(len(values) - pads, len(values)):
            values[i] = [0] * self.materials
            flags[i] = FLAGS_PAD
        if summary is None:
            summary = rng.randrange(0x80) if rng.random() < 0.3 else 0
        received = len(values) - pads
        if pads:
            summary |= 1
        elif rng.random() < 0.1:
            received = rng.randrange(len(values), 0x10000)
            summary |= 2
        epoch = rng.randrange(2) if epoch is None else epoch
        self.number += 1 if rng.random() < 0.9 else rng.randrange(2, 1000)
        return View(self.number, self.materials, values, flags, row_pixels, compressed, epoch,
                    received, summary)

    def random_view(self, max_pixels, compressed=None):
        return self.sized_view(self.rng.randint(1, max_pixels), compressed)

    def sized_view(self, pixels, compressed=None):
        rng = self.rng
        row_pixels = rng.choice((1, 2, 3, 5, 8, 16, 64, pixels, rng.randint(1, pixels)))
        kind = rng.random()
        if kind < 0.6:
            values = self.smooth(pixels, row_pixels)
        elif kind < 0.8:
            values = self.full_range(pixels)
        else:
            values = self.zero(pixels)
        pads = rng.randint(1, pixels) if rng.random() < 0.15 else 0
        if compressed is None:
            compressed = rng.random() < 0.6
        return self.view(values, row_pixels, compressed, pads=pads)


# BENCH
class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.width = len(dut.in_data_i)
        self.materials = int(dut.materials_o.value)
        assert self.width == max(16 * self.materials + 8, 56)
        self.pixels_max = 1 << (len(dut.pixels_sent_o) - 1)
        self.stimulus = Stimulus(self.rng, self.materials)
        self.cycle = 0

        # input side
        self.pending = collections.deque()  # (view, data, last, row_end, first)
        self.current = None
        self.valid_rate = 0.8
        self.view_mode = None  # mode latched for the view at the input
        self.compress = 0
        self.toggle_rate = 0.05
        self.mode_jitter = False  # compress_i of the view's epoch random while its first beat waits
        self.modes_seen = set()
        self.release = False

        # output side
        self.ready_rate = 0.7
        self.long_stall_rate = 0.002
        self.stall_left = 0
        self.ready_hold = None  # forces m_axis_tready_i while set
        self.expected = collections.deque()  # (view, data, last)
        self.observed_data = []
        self.held = None  # (data, last) offered and not taken in the cycle before
        self.shown = None  # (data, last) on m_axis in the cycle before, None without TVALID
        self.offer = None  # (data, last) taken from the input at the edge before
        self.registers = (0, 0)

        # records
        self.views_done = 0
        self.compressed_done = 0
        self.pixels_sent = 0
        self.cover = collections.Counter()
        self.taken = collections.defaultdict(list)  # view: input handshake cycles of its pixels
        self.trailer_taken = {}
        self.first_taken = {}
        self.data_beats = {}
        self.offers = collections.defaultdict(list)  # view: cycles its data beats are first offered

    # DRIVE AND CHECK
    def queue(self, view):
        for data, last, row_end, first in view.input_beats():
            self.pending.append((view, data, last, row_end, first))

    def ready(self):
        rng = self.rng
        if self.ready_hold is not None:
            return self.ready_hold
        if self.stall_left:
            self.stall_left -= 1
            return 0
        if rng.random() < self.long_stall_rate:
            self.stall_left = rng.randint(20, 400)
            return 0
        return int(rng.random() < self.ready_rate)

    def drive(self):
        dut, rng = self.dut, self.rng
        if self.release:
            dut.rst_ni.value = 1
            self.release = False
        if self.current is None and self.pending and rng.random() < self.valid_rate:
            self.current = self.pending.popleft()
        if rng.random() < self.toggle_rate:
            self.compress ^= 1 << rng.randrange(2)
        if self.current is not None:
            view, data, last, row_end, first = self.current
            if first:
                mode = rng.randrange(2) if self.mode_jitter else view.compressed
                self.compress = self.compress & ~(1 << view.epoch) | mode << view.epoch
                self.modes_seen.add(mode)
            dut.in_valid_i.value = 1
            dut.in_data_i.value = data
            dut.in_last_i.value = last
            dut.in_row_end_i.value = row_end if not last else rng.randrange(2)
            dut.in_epoch_i.value = view.epoch if not last else rng.randrange(2)
        else:
            dut.in_valid_i.value = 0
            dut.in_data_i.value = rng.randrange(1 << self.width)
            dut.in_last_i.value = rng.randrange(2)
            dut.in_row_end_i.value = rng.randrange(2)
            dut.in_epoch_i.value = rng.randrange(2)
        dut.compress_i.value = self.compress
        self.tready = self.ready()
        dut.m_axis_tready_i.value = self.tready

    def check(self):
        dut = self.dut
        cycle = self.cycle
        in_ready = int(dut.in_ready_o.value)
        tvalid = int(dut.m_axis_tvalid_o.value)
        tready = self.tready
        beat = None
        if tvalid:
            beat = (int(dut.m_axis_tdata_o.value), int(dut.m_axis_tlast_o.value))
        sent = int(dut.pixels_sent_o.value)
        registers = (int(dut.compress_view_o.value), int(dut.compress_length_o.value))

        # output hold and first offers
        assert self.held is None or self.offer is None, (
            f"cycle {cycle}: beat taken from the input while m_axis was stalled")
        if self.held is not None:
            assert beat == self.held, (f"cycle {cycle}: m_axis changed while stalled, "
                                       f"{self.held} then {beat}")
        elif self.offer is not None:
            assert beat == self.offer, (f"cycle {cycle}: beat taken at the edge before not "
                                        f"offered, expected {self.offer}, m_axis shows {beat}")
        elif beat is not None:
            assert beat[1] == 0, f"cycle {cycle}: trailer offered without its input handshake"
            assert self.expected and self.expected[0][0].compressed, (
                f"cycle {cycle}: beat {beat} offered without its input handshake")
            self.offers[self.expected[0][0]].append(cycle)

        # length registers
        assert registers == self.registers, (f"cycle {cycle}: COMPRESS_VIEW and COMPRESS_LENGTH "
                                             f"{registers}, expected {self.registers}")

        # input handshake
        handshake = self.current is not None and in_ready
        expected_sent = 0
        if self.current is not None:
            view, data, last, row_end, first = self.current
            mode = (self.compress >> view.epoch) & 1 if first else self.view_mode
            if not mode:
                assert in_ready == int(not tvalid or tready), (
                    f"cycle {cycle}: in_ready_o {in_ready} with the output register "
                    f"{'full' if tvalid else 'empty'} and m_axis_tready {tready}, plain view")
            if handshake:
                if first:
                    self.view_mode = mode
                    self.first_taken[view] = cycle
                    if len(self.modes_seen) > 1:
                        self.cover["compress_i changed while the first beat waited"] += 1
                    self.modes_seen = set()
                    view.compressed = bool(mode)
                    for data_out, last_out in view.expected_output():
                        self.expected.append((view, data_out, last_out))
                if last:
                    expected_sent = view.pixels if mode else 0
                    self.trailer_taken[view] = cycle
                else:
                    expected_sent = 0 if mode else 1
                    self.taken[view].append(cycle)
        assert sent == expected_sent, (f"cycle {cycle}: pixels_sent_o {sent}, expected "
                                       f"{expected_sent}")
        self.pixels_sent += sent
        self.count_cases(in_ready, beat, tready, mode if self.current else None)

        # output handshake
        if tvalid and tready:
            assert self.expected, f"cycle {cycle}: beat {beat} sent with nothing expected"
            view, data, last = self.expected.popleft()
            assert beat == (data, last), (
                f"cycle {cycle}: view {view.number:#x} "
                f"({'compressed' if view.compressed else 'plain'}, {view.pixels} pixels) sent "
                f"{beat[0]:#x} last {beat[1]}, expected {data:#x} last {last}")
            if not last:
                self.observed_data.append(beat[0])
            else:
                self.finish_view(view)

        self.shown = beat
        self.held = beat if tvalid and not tready else None
        self.offer = None
        if handshake:
            view, data, last, row_end, first = self.current
            if last or not self.view_mode:
                self.offer = (data | (SUMMARY_COMPRESSED if self.view_mode else 0), last)
            self.current = None

    def count_cases(self, in_ready, beat, tready, mode):
        if self.current is None:
            return
        view, data, last, row_end, first = self.current
        stalled = beat is not None and not tready
        if view.compressed and last and not in_ready:
            self.cover["compressed trailer waits at the input"] += 1
        if stalled and len(self.expected) > 1 and self.expected[1][2] and beat[1] == 0 \
                and self.expected[0][0].compressed:
            self.cover["field beat stalled"] += 1
        if stalled and beat[1] and first:
            previous = self.expected[0][0]
            if previous.compressed != mode:
                self.cover[f"first beat of a {'compressed' if mode else 'plain'} "
                           f"view behind a stalled trailer of the other mode"] += 1

    def finish_view(self, view):
        """The trailer of view has been sent: its data beats decode alone to its plain beats."""
        if view.compressed:
            data = self.observed_data
            field = data[-1] >> (self.width - FIELD_W)
            assert field == (view.first_row << 16) | view.pixels, (
                f"view {view.number:#x}: field {field:#010x}, first row {view.first_row}, "
                f"{view.pixels} pixels")
            assert len(data) == ceil_div(view.bits + FIELD_W, self.width)
            decoded = decode_view(data, self.materials, self.width)
            assert decoded == view.plain, f"view {view.number:#x}: decoded beats differ"
            self.registers = (view.number, view.bits)
            self.data_beats[view] = len(data)
            self.compressed_done += 1
        self.observed_data = []
        self.views_done += 1

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.check()

    async def drain(self, limit=None):
        """Run until every queued view has left, within a cycle watchdog."""
        if limit is None:
            beats = sum(1 for _ in self.pending) + len(self.expected)
            limit = DRAIN_CYCLES_MIN + 4 * (self.materials + 2) * beats
        for _ in range(limit):
            if not self.pending and self.current is None and not self.expected:
                return
            await self.step()
        raise AssertionError(f"watchdog: {len(self.expected)} output beats still expected after "
                             f"{limit} cycles")

    async def drain_until(self, condition, limit=100000):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError(f"watchdog: condition not reached in {limit} cycles")

    async def run(self, views):
        for view in views:
            self.queue(view)
        await self.drain()

    async def reset(self, cycles=3):
        dut = self.dut
        if self.expected and self.expected[0][0].compressed:
            self.cover["reset with data beats of a compressed view sent" if self.observed_data
                       else "reset before the first data beat of a compressed view"] += 1
            if self.shown is not None:
                self.cover["reset with a data beat on m_axis"] += 1
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.in_valid_i.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            await ReadOnly()
            assert int(dut.m_axis_tvalid_o.value) == 0, "m_axis_tvalid_o high in reset"
        self.pending.clear()
        self.expected.clear()
        self.current = None
        self.observed_data = []
        self.held = self.offer = None
        self.modes_seen = set()
        self.registers = (0, 0)
        self.release = True

    def report(self, name, cases=()):
        """Log the counts, compare the pixels counted with those of the views taken and require
        that each of cases occurred."""
        ended = sum(view.pixels for view in self.trailer_taken)
        cut = sum(len(cycles) for view, cycles in self.taken.items()
                  if not view.compressed and view not in self.trailer_taken)
        self.dut._log.info("%s: %d views (%d compressed), %d pixels counted, %d cycles, %s", name,
                           self.views_done, self.compressed_done, self.pixels_sent, self.cycle,
                           dict(self.cover))
        assert self.pixels_sent == ended + cut, (f"pixels_sent_o summed to {self.pixels_sent}, "
                                                 f"views taken hold {ended + cut} pixels")
        assert self.views_done > 0
        for case in cases:
            assert self.cover[case], f"case not reached: {case}"


async def bench_for(dut, seed):
    dut.rst_ni.value = 0
    for name in ("in_valid_i", "in_data_i", "in_last_i", "in_row_end_i", "in_epoch_i",
                 "compress_i", "m_axis_tready_i"):
        getattr(dut, name).value = 0
    # The clock starts low so that its first rising edge comes after reset is asserted, because
    # the unit's reset assertions sample the reset at every edge.
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
    bench = Bench(dut, seed)
    await bench.reset()
    await bench.step()
    return bench


# TESTS
@cocotb.test()
async def test_random_views(dut):
    """Views of mixed modes, sizes and rows with random input gaps and output stalls."""
    bench = await bench_for(dut, 11)
    stimulus = bench.stimulus
    for valid_rate, ready_rate in ((0.9, 0.9), (0.5, 0.95), (1.0, 0.4), (0.3, 0.3)):
        bench.valid_rate, bench.ready_rate = valid_rate, ready_rate
        await bench.run([stimulus.random_view(120) for _ in range(25)])
    bench.valid_rate, bench.ready_rate = 0.95, 0.8
    await bench.run([stimulus.random_view(1200) for _ in range(4)])

    # mode bit changing under a waiting first beat
    bench.valid_rate, bench.ready_rate, bench.mode_jitter = 0.9, 0.3, True
    await bench.run([stimulus.random_view(40) for _ in range(40)])
    bench.report("random views", COVER_CASES + ("compress_i changed while the first beat waited",))
    assert bench.compressed_done > 20 and bench.views_done - bench.compressed_done > 20


@cocotb.test()
async def test_zero_views(dut):
    """All-zero views, the longest one PIXELS_MAX pixels, in both modes."""
    bench = await bench_for(dut, 12)
    stimulus = bench.stimulus
    views = []
    for pixels, row_pixels in ((1, 1), (2, 64), (17, 4), (64, 64), (300, 16), (1000, 1000)):
        for compressed in (True, False, True):
            views.append(stimulus.view(stimulus.zero(pixels), row_pixels, compressed,
                                       flags=[0] * pixels))
    await bench.run(views)
    bench.ready_rate = 0.9
    pixels = bench.pixels_max
    await bench.run([stimulus.view(stimulus.zero(pixels), 64, True, flags=[0] * pixels),
                     stimulus.view(stimulus.zero(pixels), 64, False, flags=[0] * pixels)])
    bench.report("zero views")
    assert bench.compressed_done == 13


@cocotb.test()
async def test_full_range(dut):
    """Full-range random values give escapes in every material, and the worst case of the code
    bits a pixel and the data beats a view is measured against the bounds."""
    bench = await bench_for(dut, 13)
    stimulus = bench.stimulus
    materials, width = bench.materials, bench.width
    pixel_bound = 24 * materials + 8
    views = []
    for _ in range(30):
        pixels = bench.rng.randint(1, 80)
        flags = stimulus.flags(pixels, rate=0.5)
        flags[0] = bench.rng.randrange(1, 0x80)
        views.append(stimulus.view(stimulus.full_range(pixels),
                                   bench.rng.choice((1, 7, pixels)), True, flags=flags))
    pixels = bench.pixels_max
    flags = stimulus.flags(pixels, rate=0.5)
    flags[0] = 0x7F
    views.append(stimulus.view(stimulus.full_range(pixels), 64, True, flags=flags))
    await bench.run(views)

    escapes = [0] * materials
    for view in views:
        for m, codes in enumerate(view.codes):
            escapes[m] += sum(escape for _, escape in codes)
    assert all(escapes), f"escapes by material {escapes}"

    # worst case
    largest_pixel = max(max(view.code_bits) for view in views)
    densest = max(views, key=lambda view: view.bits / view.pixels)
    for view in views:
        assert bench.data_beats[view] == ceil_div(view.bits + FIELD_W, width)
        assert bench.data_beats[view] <= ceil_div(view.pixels * pixel_bound + FIELD_W, width)
    assert largest_pixel <= pixel_bound
    largest = max(views, key=lambda view: bench.data_beats[view])
    largest_bound = ceil_div(largest.pixels * pixel_bound + FIELD_W, width)
    dut._log.info("worst case, %s: MATERIALS %d, W %d, largest code bits a pixel %d (bound %d), "
                  "largest mean %.2f bits a pixel in a view of %d pixels, escapes by material %s",
                  run_name(), materials, width, largest_pixel, pixel_bound,
                  densest.bits / densest.pixels, densest.pixels, escapes)
    dut._log.info("worst case, %s: largest view %d data beats for %d full-range pixels, B %d "
                  "(bound %d beats)", run_name(), bench.data_beats[largest], largest.pixels,
                  largest.bits, largest_bound)
    bench.report("full range")


def ramp(rng, materials, levels, pixels_a_level):
    """Pixels of one row whose residual magnitude steps through levels, one level a stretch."""
    values = []
    previous = [0] * materials
    for level in levels:
        for _ in range(pixels_a_level):
            pixel = []
            for m in range(materials):
                if level < 0:
                    error = 0
                else:
                    low = (4 << level) >> 3
                    error = rng.randint(low, max(low, (7 << level) >> 3))
                    error = min(error, 32767) * rng.choice((1, -1))
                previous[m] = signed16(previous[m] + error)
                pixel.append(previous[m])
            values.append(pixel)
    return values


@cocotb.test()
async def test_k_sweep(dut):
    """Residuals that grow and shrink step by step take k of every material through 0 to 15."""
    bench = await bench_for(dut, 14)
    stimulus, rng = bench.stimulus, bench.rng
    materials = bench.materials
    levels = [-1] + list(range(16)) + list(range(14, -1, -2)) + [-1]
    views = []
    for pixels_a_level in (40, 24):
        values = ramp(rng, materials, levels, pixels_a_level)
        views.append(stimulus.view(values, len(values), True, flags=stimulus.flags(len(values))))
        views.append(stimulus.random_view(20, compressed=False))
    await bench.run(views)

    for view in views:
        if view.compressed:
            for m, codes in enumerate(view.codes):
                seen = {k for k, _ in codes}
                assert seen == set(range(16)), f"view {view.number:#x}, material {m}: k {sorted(seen)}"
    bench.report("k sweep")


@cocotb.test()
async def test_free_bits(dut):
    """Last codes that leave 0, 31, 32 and 33 bits free in their beat."""
    bench = await bench_for(dut, 15)
    stimulus, rng = bench.stimulus, bench.rng
    width = bench.width
    views = []
    for free in (0, 31, 32, 33, 0, 31, 32, 33):
        for _ in range(100000):
            pixels = rng.randint(1, 12)
            values = stimulus.smooth(pixels, pixels) if rng.random() < 0.5 else \
                stimulus.full_range(pixels)
            flags = stimulus.flags(pixels, rate=0.4)
            row_ends = [i == pixels - 1 for i in range(pixels)]
            plain = [join_beat(v, f, bench.materials) for v, f in zip(values, flags)]
            _, bits = encode_view(plain, row_ends, bench.materials, width)
            if (-bits) % width == free:
                break
        else:
            raise AssertionError(f"no view found whose last code leaves {free} bits free")
        view = stimulus.view(values, pixels, True, flags=flags)
        assert (-view.bits) % width == free
        views.append(view)
        views.append(stimulus.random_view(8))
    await bench.run(views)

    for view in views:
        if view.compressed:
            own_beat = (-view.bits) % width < FIELD_W
            assert bench.data_beats[view] == ceil_div(view.bits, width) + own_beat
    reached = {(-view.bits) % width for view in views if view in bench.data_beats}
    assert {0, 31, 32, 33} <= reached, f"free bits reached {sorted(reached)}"
    bench.report("free bits")


@cocotb.test()
async def test_small_geometry(dut):
    """Views of one pixel, views whose rows are one pixel and views of a single row."""
    bench = await bench_for(dut, 16)
    stimulus, rng = bench.stimulus, bench.rng
    bench.valid_rate, bench.ready_rate = 1.0, 0.8
    views = []
    for _ in range(24):
        values = stimulus.full_range(1) if rng.random() < 0.5 else stimulus.smooth(1, 1)
        views.append(stimulus.view(values, 1, rng.random() < 0.7, pads=rng.random() < 0.2))
    for pixels in (2, 3, 9, 40, 150):
        views.append(stimulus.view(stimulus.smooth(pixels, 1), 1, True))
        views.append(stimulus.view(stimulus.full_range(pixels), 1, True))
        views.append(stimulus.view(stimulus.smooth(pixels, pixels), pixels, True))
        views.append(stimulus.view(stimulus.smooth(pixels, pixels), pixels, False))
    await bench.run(views)
    bench.report("small geometry")


@cocotb.test()
async def test_mode_changes(dut):
    """Back-to-back views that turn compression on and off under stalls, with compress_i
    changing while views are in flight."""
    bench = await bench_for(dut, 17)
    stimulus, rng = bench.stimulus, bench.rng
    bench.valid_rate, bench.toggle_rate = 1.0, 0.3
    patterns = ((True, False, True), (False, True, False), (True, True, False, False, True))
    for ready_rate, jitter in ((1.0, False), (0.6, False), (0.25, False), (0.4, True)):
        bench.ready_rate, bench.mode_jitter = ready_rate, jitter
        for _ in range(4):
            for pattern in patterns:
                await bench.run([stimulus.random_view(rng.choice((3, 30)), compressed=mode)
                                 for mode in pattern])
    bench.report("mode changes", COVER_CASES + ("compress_i changed while the first beat waited",))


@cocotb.test()
async def test_long_backpressure(dut):
    """m_axis_tready held low for longer than a whole view, at random points of the stream."""
    bench = await bench_for(dut, 18)
    stimulus, rng = bench.stimulus, bench.rng
    materials = bench.materials
    bench.valid_rate = 1.0
    for trial in range(8):
        views = [stimulus.sized_view(rng.randint(30, 60), compressed=mode)
                 for mode in (True, False, True, trial % 2 == 0)]
        for view in views:
            bench.queue(view)
        for _ in range(rng.randint(0, 100)):
            await bench.step()
        assert bench.pending, "stream ended before the stall"
        whole_view = max(view.pixels for view in views) * (materials + 1) + 100
        bench.ready_hold = 0
        for _ in range(whole_view + rng.randint(1, 500)):
            await bench.step()
        assert bench.current is not None, "input not held by the stalled output"
        bench.ready_hold = None
        await bench.drain()
    bench.report("long backpressure")


@cocotb.test()
async def test_reset_in_view(dut):
    """A reset in the middle of a compressed view, then a new view offered in the first cycle
    after the reset."""
    bench = await bench_for(dut, 19)
    stimulus, rng = bench.stimulus, bench.rng
    materials = bench.materials
    for trial in range(12):
        bench.valid_rate, bench.ready_rate = 0.9, rng.choice((1.0, 0.5))
        first = stimulus.random_view(20)
        view = stimulus.view(stimulus.smooth(200, 16), 16, True)
        bench.queue(first)
        bench.queue(view)
        await bench.drain_until(lambda: view in bench.first_taken)
        delay = rng.randint(1, 8) if trial % 3 == 0 else rng.randint(1, 150 * (materials + 1))
        for _ in range(delay):
            await bench.step()
        assert view not in bench.trailer_taken, "view ended before the reset"
        await bench.reset(cycles=rng.randint(1, 3))
        bench.valid_rate = 1.0
        bench.queue(stimulus.random_view(80, compressed=trial % 4 != 3))
        await bench.step()
        assert int(dut.in_valid_i.value) == 1 and int(dut.rst_ni.value) == 1
        bench.valid_rate = 0.9
        await bench.drain()
    bench.report("reset", ("reset with data beats of a compressed view sent",
                           "reset before the first data beat of a compressed view",
                           "reset with a data beat on m_axis"))


@cocotb.test()
async def test_rate(dut):
    """With the input always valid and no output stall, a compressed view takes MATERIALS + 1
    cycles a pixel at the input and a plain view one cycle a beat."""
    bench = await bench_for(dut, 20)
    stimulus = bench.stimulus
    materials = bench.materials
    bench.valid_rate, bench.ready_hold, bench.toggle_rate = 1.0, 1, 0.0
    views = []
    for pixels, kind in ((50, "smooth"), (200, "full"), (64, "zero"), (1, "smooth"), (2, "full"),
                         (120, "smooth"), (33, "full")):
        values = {"smooth": stimulus.smooth(pixels, 16), "full": stimulus.full_range(pixels),
                  "zero": stimulus.zero(pixels)}[kind]
        views.append(stimulus.view(values, 16, True))
        views.append(stimulus.view(values, 16, True))
        views.append(stimulus.view(values, 16, False))
    await bench.run(views)

    intervals = []
    overheads = []
    for view, following in zip(views, views[1:]):
        if not view.compressed:
            span = bench.trailer_taken[view] - bench.first_taken[view]
            assert span == view.pixels, f"plain view of {view.pixels} pixels took {span + 1} cycles"
            continue
        taken = bench.taken[view]
        intervals += [b - a for a, b in zip(taken, taken[1:])]
        overheads.append(bench.first_taken[following] - bench.first_taken[view]
                         - view.pixels * (materials + 1))
    # offer latency of full data beats
    latencies = collections.Counter()
    for view in views:
        if not view.compressed:
            continue
        taken, ends = bench.taken[view], view.code_ends
        full_beats = view.bits // bench.width
        for beat, offered in enumerate(bench.offers[view][:full_beats]):
            last_bit = (beat + 1) * bench.width
            pixel, code, _ = next(end for end in ends if end[2] >= last_bit)
            latencies[offered - taken[pixel] - code] += 1
    dut._log.info("rate, %s: data beat offered %s cycles after its pixel's handshake, plus the "
                  "index of the code that completes it (cycles: beats)", run_name(),
                  dict(latencies))
    assert set(latencies) == {OFFER_LATENCY}, f"data beats offered at latencies {dict(latencies)}"
    trailer_waits = [bench.trailer_taken[view] - bench.taken[view][-1]
                     for view in views if view.compressed]
    dut._log.info("rate, %s: compressed trailer taken %d to %d cycles after the last pixel",
                  run_name(), min(trailer_waits), max(trailer_waits))
    dut._log.info("rate, %s: compressed pixel intervals %d to %d cycles, mean %.3f (MATERIALS + 1 "
                  "= %d); view period beyond MATERIALS + 1 a pixel: %d to %d cycles", run_name(),
                  min(intervals), max(intervals), sum(intervals) / len(intervals), materials + 1,
                  min(overheads), max(overheads))
    assert max(intervals) <= materials + 1
    bench.report("rate")
