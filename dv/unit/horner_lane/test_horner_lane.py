"""Distributor and Horner array against the reference model's Horner evaluation."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from pmd_model import arith
from pmd_model.config import Config

SEED = 20261220
WATCHDOG_CYCLES = 4000
FLAG_RANGE = arith.FLAG_RANGE


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cfg = Config(
            BINS=int(dut.cfg_bins_o.value),
            MATERIALS=int(dut.cfg_materials_o.value),
            MAX_DEGREE=int(dut.cfg_max_degree_o.value),
            LANES=int(dut.cfg_lanes_o.value),
            PIXELS_MAX=int(dut.cfg_pixels_max_o.value),
            GROUPS=int(dut.cfg_groups_o.value),
        )
        cfg = self.cfg
        self.group_w = cfg.group_width
        self.row_w = max(1, (cfg.rows - 1).bit_length())
        self.seq = 0
        self.images = {}
        self.maps = [{}, {}]
        self.degree = [1, 1]
        self.x_max = [0xFFFF, 0xFFFF]
        self.map_copy = [0, 1]
        self.outstanding = {}
        self.order = deque()
        self.credit_delays = deque()
        self.credit_hold = 0
        self.credit_fast = False
        self.results = 0
        self.result_cycles = []
        self.cycle = 0
        self.range_seen = 0
        self.float_checked = 0

    # SETUP
    async def reset(self):
        dut = self.dut
        for name in (
            "coef_write_i", "map_write_i", "in_valid_i", "credit_return_i",
            "coef_write_bank_i", "coef_write_addr_i", "coef_write_data_i",
            "map_write_copy_i", "map_write_index_i", "map_write_group_i",
            "in_seq_i", "in_index_i", "in_row_end_i", "in_view_first_i",
            "in_view_last_i", "in_epoch_i", "in_flags_i", "in_x_i",
        ):
            getattr(dut, name).value = 0
        self.drive_epochs()
        dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        self.seq = 0
        self.outstanding.clear()
        self.order.clear()
        self.credit_delays.clear()

    def drive_epochs(self):
        dut = self.dut
        dut.degree_i.value = self.degree[0] | (self.degree[1] << 3)
        dut.x_max_i.value = self.x_max[0] | (self.x_max[1] << 16)
        dut.map_copy_i.value = self.map_copy[0] | (self.map_copy[1] << 1)

    def random_image(self, style):
        cfg = self.cfg
        rng = self.rng
        size = cfg.rows * cfg.LANES
        if style == "full":
            return [rng.randrange(-(1 << 23), 1 << 23) for _ in range(size)]
        if style == "small":
            return [rng.randrange(-(1 << 16), 1 << 16) for _ in range(size)]
        edges = [-(1 << 23), (1 << 23) - 1, 0, 1, -1, (1 << 22), -(1 << 22)]
        return [
            rng.choice(edges) if rng.random() < 0.7 else rng.randrange(-(1 << 23), 1 << 23)
            for _ in range(size)
        ]

    async def load_groups(self, groups):
        """Write every slot of each group's image, padding included, into its bank."""
        dut = self.dut
        cfg = self.cfg
        styles = ["small", "full", "edge"]
        for n, group in enumerate(groups):
            image = self.random_image(styles[n % len(styles)])
            self.images[group] = image
            for slot, value in enumerate(image):
                row, bank = divmod(slot, cfg.LANES)
                dut.coef_write_i.value = 1
                dut.coef_write_bank_i.value = bank
                dut.coef_write_addr_i.value = (row << self.group_w) | group
                dut.coef_write_data_i.value = value & 0xFFFFFF
                await RisingEdge(dut.clk_i)
        dut.coef_write_i.value = 0

    async def load_map(self, copy, indices, groups):
        dut = self.dut
        for index in indices:
            group = self.rng.choice(groups)
            self.maps[copy][index] = group
            dut.map_write_i.value = 1
            dut.map_write_copy_i.value = copy
            dut.map_write_index_i.value = index
            dut.map_write_group_i.value = group
            await RisingEdge(dut.clk_i)
        dut.map_write_i.value = 0

    # PIXELS
    def random_pixel(self, indices):
        cfg = self.cfg
        rng = self.rng
        style = rng.random()
        if style < 0.6:
            x = [rng.randrange(1 << 16) for _ in range(cfg.BINS)]
        elif style < 0.75:
            x = [0xFFFF] * cfg.BINS
        elif style < 0.85:
            x = [0] * cfg.BINS
        else:
            x = [rng.choice([0, 1, 0x7FFF, 0x8000, 0xFFFE, 0xFFFF]) for _ in range(cfg.BINS)]
        pixel = {
            "seq": self.seq,
            "index": rng.choice(indices),
            "row_end": rng.randrange(2),
            "view_first": rng.randrange(2),
            "view_last": rng.randrange(2),
            "epoch": rng.randrange(2) if self.mixed_epochs else self.epoch,
            "flags": rng.randrange(256),
            "x": x,
        }
        self.seq = (self.seq + 1) % cfg.seq_modulus
        return pixel

    def drive_pixel(self, pixel):
        dut = self.dut
        if pixel is None:
            dut.in_valid_i.value = 0
            return
        dut.in_valid_i.value = 1
        dut.in_seq_i.value = pixel["seq"]
        dut.in_index_i.value = pixel["index"]
        dut.in_row_end_i.value = pixel["row_end"]
        dut.in_view_first_i.value = pixel["view_first"]
        dut.in_view_last_i.value = pixel["view_last"]
        dut.in_epoch_i.value = pixel["epoch"]
        dut.in_flags_i.value = pixel["flags"]
        word = 0
        for b, value in enumerate(pixel["x"]):
            word |= value << (16 * b)
        dut.in_x_i.value = word

    def expect(self, pixel):
        cfg = self.cfg
        epoch = pixel["epoch"]
        degree = self.degree[epoch]
        group = self.maps[self.map_copy[epoch]][pixel["index"]]
        coefficients = self.images[group][: cfg.slots(degree)]
        results, range_flag = arith.horner(cfg, degree, coefficients, pixel["x"])
        over = any(v > self.x_max[epoch] for v in pixel["x"])
        flags = pixel["flags"] | ((range_flag or over) << FLAG_RANGE)
        if range_flag:
            self.range_seen += 1
        else:
            # Model and design both checked against float64 where nothing saturates.
            reference = arith.horner_float(cfg, degree, coefficients, pixel["x"])
            bound = 0.5 * (cfg.terms(degree) - 1) + 1e-6
            for m in range(cfg.MATERIALS):
                assert abs(results[m] - reference[m]) <= bound, (results[m], reference[m])
            self.float_checked += 1
        # The queue ahead of the credits can hold a second pixel of one sequence number.
        entry = dict(pixel, flags=flags, acc=results, degree=degree, done=False)
        self.outstanding.setdefault(pixel["seq"], deque()).append(entry)
        self.order.append(entry)

    def check_result(self):
        dut = self.dut
        cfg = self.cfg
        seq = int(dut.result_seq_o.value)
        dut._log.debug("result seq %d index %#x", seq, int(dut.result_index_o.value))
        assert seq in self.outstanding, f"result for seq {seq} that is not in flight"
        want = self.outstanding[seq].popleft()
        if not self.outstanding[seq]:
            del self.outstanding[seq]
        got = {
            "index": int(dut.result_index_o.value),
            "row_end": int(dut.result_row_end_o.value),
            "view_first": int(dut.result_view_first_o.value),
            "view_last": int(dut.result_view_last_o.value),
            "epoch": int(dut.result_epoch_o.value),
            "flags": int(dut.result_flags_o.value),
        }
        for key, value in got.items():
            assert value == want[key], f"seq {seq} {key}: got {value:#x}, want {want[key]:#x}"
        word = int(dut.result_acc_o.value)
        for m in range(cfg.MATERIALS):
            value = to_signed(word >> (32 * m), 32)
            assert value == want["acc"][m], (
                f"seq {seq} degree {want['degree']} material {m}: got {value}, want {want['acc'][m]}"
            )
        self.results += 1
        self.result_cycles.append(self.cycle)
        want["done"] = True

    def release_credits(self, delay):
        """Credits come back in sequence order, as the reorder buffer drains."""
        while self.order and self.order[0]["done"]:
            self.order.popleft()
            self.credit_delays.append(self.cycle + self.rng.randint(*delay))

    # TRAFFIC
    async def run(self, count, indices, gap_percent=0, credit_delay=(0, 0), credit_stall_percent=0):
        """Send count pixels and wait until every result is back and every credit returned."""
        dut = self.dut
        rng = self.rng
        sent = 0
        current = None
        idle = 0
        while sent < count or current is not None or self.outstanding or self.credit_delays:
            if current is None and sent < count and rng.randrange(100) >= gap_percent:
                current = self.random_pixel(indices)
            self.drive_pixel(current)

            if self.credit_delays and self.credit_delays[0] <= self.cycle and self.credit_hold == 0:
                self.credit_delays.popleft()
                dut.credit_return_i.value = 1
            else:
                dut.credit_return_i.value = 0
            if self.credit_hold:
                self.credit_hold -= 1
            elif rng.randrange(1000) < credit_stall_percent * 10:
                self.credit_hold = rng.randrange(10, 200)

            await RisingEdge(dut.clk_i)
            self.cycle += 1
            idle += 1

            if current is not None and int(dut.in_ready_o.value):
                dut._log.debug("sent seq %d index %#x", current["seq"], current["index"])
                self.expect(current)
                current = None
                sent += 1
            if int(dut.result_valid_o.value):
                self.check_result()
                self.release_credits(credit_delay)
                idle = 0
            if not self.outstanding:
                idle = 0
            assert idle < WATCHDOG_CYCLES, f"no result for {WATCHDOG_CYCLES} cycles"
        dut.in_valid_i.value = 0
        dut.credit_return_i.value = 0


async def start(dut, seed):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    bench = Bench(dut, rng)
    bench.mixed_epochs = True
    bench.epoch = 0
    await bench.reset()
    cfg = bench.cfg
    groups = rng.sample(range(cfg.GROUPS), min(cfg.GROUPS, 6))
    indices = rng.sample(range(cfg.PIXELS_MAX), min(cfg.PIXELS_MAX, 64))
    await bench.load_groups(groups)
    await bench.load_map(0, indices, groups)
    await bench.load_map(1, indices, groups)
    return bench, groups, indices


@cocotb.test()
async def test_mixed_degrees(dut):
    """Random pixels of two epochs with different degrees, credit stalls and input gaps."""
    bench, _, indices = await start(dut, SEED)
    cfg = bench.cfg
    rng = bench.rng
    pairs = [(d0, d1) for d0 in range(1, cfg.MAX_DEGREE + 1) for d1 in range(1, cfg.MAX_DEGREE + 1)]
    rng.shuffle(pairs)
    for d0, d1 in pairs:
        bench.degree = [d0, d1]
        bench.x_max = [rng.choice([0xFFFF, rng.randrange(1 << 16)]) for _ in range(2)]
        bench.map_copy = [rng.randrange(2), rng.randrange(2)]
        bench.drive_epochs()
        await bench.run(
            80, indices, gap_percent=rng.choice([0, 10, 50]), credit_delay=(0, 30),
            credit_stall_percent=2,
        )
    dut._log.info(
        "%d results, %d with RANGE from saturation, %d checked against float64",
        bench.results, bench.range_seen, bench.float_checked,
    )
    assert bench.range_seen > 0 and bench.float_checked > 0


@cocotb.test()
async def test_back_to_back_rate(dut):
    """Back-to-back pixels at one degree: every lane restarts at once, one pixel every ROUNDS cycles."""
    bench, _, indices = await start(dut, SEED + 1)
    cfg = bench.cfg
    for degree in range(1, cfg.MAX_DEGREE + 1):
        bench.degree = [degree, degree]
        bench.x_max = [0xFFFF, 0xFFFF]
        bench.drive_epochs()
        bench.result_cycles = []
        count = 12 * cfg.LANES
        await bench.run(count, indices)
        # steady state, away from the pipeline fill and drain
        # Lanes finish in bursts of LANES results, so measure over whole bursts.
        first = 2 * cfg.LANES
        last = first + 8 * cfg.LANES
        cycles = (bench.result_cycles[last] - bench.result_cycles[first]) / (last - first)
        dut._log.info("degree %d: %.3f cycles a pixel, ROUNDS %d", degree, cycles, cfg.rounds(degree))
        assert cycles <= cfg.rounds(degree) + 1e-9, f"degree {degree}: {cycles} cycles a pixel"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """A reset with pixels in flight, then normal traffic with every result checked."""
    bench, _, indices = await start(dut, SEED + 2)
    cfg = bench.cfg
    rng = bench.rng
    bench.degree = [cfg.MAX_DEGREE, 1]
    bench.drive_epochs()
    dut.in_valid_i.value = 1
    for _ in range(3):
        pixel = bench.random_pixel(indices)
        bench.drive_pixel(pixel)
        await RisingEdge(dut.clk_i)
    dut.in_valid_i.value = 0
    for _ in range(rng.randrange(20, 60)):
        await RisingEdge(dut.clk_i)
    await bench.reset()
    for _ in range(200):
        await RisingEdge(dut.clk_i)
        assert not int(dut.result_valid_o.value), "result after reset with nothing issued"
    bench.degree = [1, cfg.MAX_DEGREE]
    bench.drive_epochs()
    await bench.run(4 * cfg.LANES, indices, credit_delay=(0, 5))
