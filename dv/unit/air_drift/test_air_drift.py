"""Air-drift unit at its ports, against estimates and offsets kept by the formulas."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

VALUE_W = 27
ESTIMATE_W = 43
EXTRA_W = 16
LATENCY_MAX = 3  # an update is seen on estimate_o at most this many cycles after it is taken
START_WAIT_MAX = 16  # cycles a start may wait with no update in flight, a testbench bound
VALUE_LOW = -(1 << (VALUE_W - 1))
VALUE_HIGH = (1 << (VALUE_W - 1)) - 1


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def field(word, b, width):
    return signed(word >> (width * b), width)


class Reference:
    """Estimates d_b and offsets o_b, with every update kept until each latency of 1 to 3
    cycles has seen it, so that the latency the unit shows can be found and then held to."""

    def __init__(self, bins):
        self.bins = bins
        self.updates = 0
        self.checked = 0
        self.reset()

    def reset(self):
        self.estimate = [0] * self.bins  # after every update taken so far
        self.offset = [0] * self.bins
        self.base = [0] * self.bins  # value that every latency has seen
        self.events = [[] for _ in range(self.bins)]  # (cycle taken, estimate after it)
        self.latencies = set(range(1, LATENCY_MAX + 1))

    def update(self, cycle, b, value, shift):
        difference = value * (1 << EXTRA_W) - self.estimate[b]
        self.estimate[b] += difference // (1 << shift)
        assert -(1 << (ESTIMATE_W - 1)) <= self.estimate[b] < (1 << (ESTIMATE_W - 1))
        self.events[b].append((cycle, self.estimate[b]))
        self.updates += 1

    def start(self, clear, copy):
        """A start handshake, taken once every update has been seen; its effect is seen from
        the next cycle."""
        assert not any(self.events), "start taken with an update not yet seen"
        if clear:
            self.estimate = [0] * self.bins
            self.base = [0] * self.bins
        if copy:
            self.offset = [d >> EXTRA_W for d in self.estimate]

    def expected(self, cycle, b, latency):
        value = self.base[b]
        for taken, after in self.events[b]:
            if taken + latency <= cycle:
                value = after
        return value

    def check(self, cycle, estimates, offsets):
        """Estimates and offsets seen in cycle; returns an error message or None."""
        for b in range(self.bins):
            if offsets[b] != self.offset[b]:
                return f"cycle {cycle}: offset {b} is {offsets[b]}, expected {self.offset[b]}"
            good = {latency for latency in self.latencies
                    if self.expected(cycle, b, latency) == estimates[b]}
            if not good:
                wanted = {latency: self.expected(cycle, b, latency) for latency in self.latencies}
                return (f"cycle {cycle}: estimate {b} is {estimates[b]}, expected one of {wanted} "
                        f"(latency in cycles: value)")
            self.latencies = good
            self.checked += 1

        # an update that every latency has seen joins the base value
        for b in range(self.bins):
            while self.events[b] and self.events[b][0][0] + LATENCY_MAX <= cycle:
                self.base[b] = self.events[b].pop(0)[1]
        return None

    def ready(self, cycle, estimates):
        """start_ready_o is high in cycle, so every update taken before it has been applied:
        the latency is at most the age of the latest one, and estimate_o holds every update.
        Returns an error message or None."""
        taken = [t for events in self.events for t, _ in events]
        if taken:
            self.latencies = {latency for latency in self.latencies if latency <= cycle - max(taken)}
            if not self.latencies:
                return (f"cycle {cycle}: start_ready_o high one cycle after an update, at a "
                        f"latency that the estimates showed to be longer")
        if estimates != self.estimate:
            return f"cycle {cycle}: start_ready_o high with estimates {estimates}, expected {self.estimate}"
        self.base = list(self.estimate)
        self.events = [[] for _ in range(self.bins)]
        return None


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bins = len(dut.estimate_o) // ESTIMATE_W
        self.bin_bits = len(dut.update_bin_i)
        self.reference = Reference(self.bins)
        self.cycle = 0
        self.last_update = [-10] * self.bins
        self.starts = 0
        self.waits = 0  # start cycles with start_ready_o low
        self.waits_with_updates = 0  # of these, cycles within LATENCY_MAX of an update

    async def reset(self, cycles=3):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        for name in ("update_valid_i", "update_bin_i", "update_value_i", "update_shift_i",
                     "start_valid_i", "start_clear_i", "start_copy_i"):
            getattr(dut, name).value = 0
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        await ReadOnly()
        estimates, offsets = self.state()
        assert estimates == [0] * self.bins and offsets == [0] * self.bins, "reset"
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.reference.reset()
        self.last_update = [-10] * self.bins

    def state(self):
        estimate = int(self.dut.estimate_o.value)
        offset = int(self.dut.offset_o.value)
        return ([field(estimate, b, ESTIMATE_W) for b in range(self.bins)],
                [field(offset, b, VALUE_W) for b in range(self.bins)])

    def free_bins(self):
        return [b for b in range(self.bins) if self.cycle - self.last_update[b] >= 2]

    async def step(self, update=None, start=None):
        """One cycle: update is (bin, value, shift), start is (clear, copy). Returns whether a
        start handshake happened."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        dut.update_valid_i.value = int(update is not None)
        if update is not None:
            b, value, shift = update
            assert self.cycle - self.last_update[b] >= 2
            dut.update_bin_i.value = b
            dut.update_value_i.value = value & ((1 << VALUE_W) - 1)
            dut.update_shift_i.value = shift
        else:
            dut.update_bin_i.value = self.rng.randrange(1 << self.bin_bits)
            dut.update_value_i.value = self.rng.randrange(1 << VALUE_W)
            dut.update_shift_i.value = self.rng.randrange(16)
        dut.start_valid_i.value = int(start is not None)
        if start is not None:
            dut.start_clear_i.value, dut.start_copy_i.value = int(start[0]), int(start[1])
        else:
            dut.start_clear_i.value = self.rng.randrange(2)
            dut.start_copy_i.value = self.rng.randrange(2)
        await ReadOnly()

        estimates, offsets = self.state()
        reference = self.reference
        error = reference.check(self.cycle, estimates, offsets)
        assert error is None, error
        ready = int(dut.start_ready_o.value)
        if start is not None and not ready:
            self.waits += 1
            self.waits_with_updates += any(reference.events)
        if ready:
            error = reference.ready(self.cycle, estimates)
            assert error is None, error
        if update is not None:
            reference.update(self.cycle, *update)
            self.last_update[update[0]] = self.cycle
        handshake = start is not None and bool(ready)
        if handshake:
            reference.start(*start)
            self.starts += 1
        return handshake

    async def start(self, clear, copy):
        """Hold a start until its handshake; no update meanwhile."""
        for _ in range(START_WAIT_MAX + LATENCY_MAX):
            if await self.step(start=(clear, copy)):
                return
        raise AssertionError(f"watchdog: start not taken in {START_WAIT_MAX + LATENCY_MAX} cycles")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    def value(self, ends=0.1):
        rng = self.rng
        roll = rng.random()
        if roll < ends:
            return rng.choice((VALUE_LOW, VALUE_HIGH, VALUE_LOW + 1, VALUE_HIGH - 1))
        if roll < 0.5:
            return rng.randint(VALUE_LOW, VALUE_HIGH)
        return rng.randint(-(1 << 20), 1 << 20)

    async def traffic(self, cycles, shifts, density=0.7, start_rate=0.02, ends=0.1):
        """Random updates of free bins and, now and then, a start right behind them."""
        rng = self.rng
        for _ in range(cycles):
            if rng.random() < start_rate:
                await self.start(rng.random() < 0.3, rng.random() < 0.8)
                continue
            free = self.free_bins()
            if free and rng.random() < density:
                await self.step(update=(rng.choice(free), self.value(ends), rng.choice(shifts)))
            else:
                await self.step()

    def report(self, name):
        reference = self.reference
        self.dut._log.info("%s: %d updates, %d starts, %d start cycles waiting (%d within %d cycles "
                           "of an update), %d estimate checks, latency %s", name, reference.updates,
                           self.starts, self.waits, self.waits_with_updates, LATENCY_MAX, reference.checked,
                           sorted(reference.latencies))
        assert reference.updates > 0 and reference.checked > 0


async def bench_for(dut, seed):
    # inputs are driven before the first edge, so that no assertion sees them unknown
    dut.rst_ni.value = 0
    for name in ("update_valid_i", "update_bin_i", "update_value_i", "update_shift_i",
                 "start_valid_i", "start_clear_i", "start_copy_i"):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    bench = Bench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def test_random_updates(dut):
    """Random updates of every bin at the closest spacing, random shifts, starts of every kind."""
    bench = await bench_for(dut, 1)
    await bench.traffic(6000, list(range(16)))
    bench.report("random")


@cocotb.test()
async def test_shift_0_and_15(dut):
    """DRIFT.SHIFT 0 sets the estimate to v << 16, 15 moves it by 1/32768 of the difference."""
    bench = await bench_for(dut, 2)
    for shift in (0, 15, 0, 15):
        await bench.traffic(800, [shift], start_rate=0.03)
        await bench.start(False, True)
    bench.report("shifts 0 and 15")


@cocotb.test()
async def test_range_ends(dut):
    """Values at both ends of the 27-bit range drive the estimates to both ends of theirs."""
    bench = await bench_for(dut, 3)
    for value in (VALUE_HIGH, VALUE_LOW, VALUE_HIGH, VALUE_LOW + 1):
        for shift in (0, 1, 4):
            for b in range(bench.bins):
                await bench.step(update=(b, value, shift))
            await bench.idle(1)
        await bench.start(False, True)
        await bench.idle(1)
        assert bench.state()[1] == [value] * bench.bins
    await bench.traffic(1500, [0, 1, 2, 15], ends=0.6)
    bench.report("range ends")


@cocotb.test()
async def test_start_behind_updates(dut):
    """A start right after updates of every bin waits until they are applied, and copies the
    estimates after them; with clear, the cleared ones."""
    bench = await bench_for(dut, 4)
    rng = bench.rng
    for trial in range(300):
        count = rng.randint(1, 2 * bench.bins)
        for _ in range(count):
            free = bench.free_bins()
            if not free:
                await bench.idle(1)
                free = bench.free_bins()
            await bench.step(update=(rng.choice(free), bench.value(0.2), rng.randrange(16)))
        clear, copy = (trial % 4) in (1, 3), (trial % 4) in (0, 1)
        await bench.start(clear, copy)
        if rng.random() < 0.5:
            await bench.start(False, True)  # back to back with the one before
        if rng.random() < 0.3:
            await bench.idle(rng.randint(1, 4))
    assert bench.starts >= 300
    bench.report("starts behind updates")


@cocotb.test()
async def test_reset_in_the_middle(dut):
    """A reset with updates in flight clears estimates and offsets, and nothing taken before
    it shows after it."""
    bench = await bench_for(dut, 5)
    rng = bench.rng
    for _ in range(8):
        await bench.traffic(rng.randint(50, 400), list(range(16)), start_rate=0.05)
        free = bench.free_bins()
        if free:
            await bench.step(update=(free[0], VALUE_HIGH, 0))
        await bench.reset(cycles=rng.randint(1, 3))
        await bench.idle(LATENCY_MAX + 1)
        estimates, offsets = bench.state()
        assert estimates == [0] * bench.bins and offsets == [0] * bench.bins
    bench.report("reset")
