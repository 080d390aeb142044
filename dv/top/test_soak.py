import contextlib
import dataclasses
import random
import zlib

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import calibration as cal
from axi_memory import DECERR, SLVERR, AxiMemory
from calibration import AIR, BAD, COEF, MAP, RATE, Descriptor
from neighbour_stimulus import build_config
from pmd_model import Config
from pmd_tb import (ACTIVE_DEGREE, COUNTER_REGISTERS, CTRL, DEGREE, DESC_COUNT,
                    EVENT_LAG, ID, IRQ_COMMIT_DONE, IRQ_ENABLE, IRQ_LOAD_DONE, IRQ_LOAD_ERROR,
                    IRQ_STATUS, LOAD_BUSY, LOAD_CTRL, LOAD_PENDING, LOAD_QUIESCE, LOAD_START,
                    LOAD_STATUS, OUT_SHIFT, PIXELS_PER_VIEW, ROW_PIXELS, STAT_FLAG_COUNT, STAT_MAX,
                    STAT_MIN, STAT_SUMMARY, STAT_VIEW, STATUS, TRUNC_COUNT, VIEW_CLOSE_TIMEOUT,
                    VIEW_COUNT, X_MAX, Stream, Testbench, TestbenchError)
from test_errors import ReadWatch, lost_list_end

ERR_AXI = 1
ERR_CRC = 2
ERR_LENGTH = 5
ERR_LIVE = 7
ERR_INVALID = 8
ERR_LOST = 11

LANES4 = Config(BINS=3, LANES=4, MAX_DEGREE=2, PIXELS_MAX=256)
LANES16 = Config(BINS=5, LANES=16, MAX_DEGREE=4, PIXELS_MAX=16384, ROW_MAX=256)

ACTIONS = ("reload", "reload_pair", "failing", "quiesced", "degree", "enable", "reads", "config",
           "stall", "traffic", "checkpoint", "reset")


@dataclasses.dataclass
class Setup:
    """The committed set as software sees it."""

    degree: int = 0
    groups: frozenset = frozenset()
    rate_shift: int = 12
    calibrated: bool = False


@dataclasses.dataclass
class Plan:
    name: str
    descriptors: list
    params: dict
    setup: Setup  # committed set after the list, if it ends well
    error: int = 0
    quiesce: bool = False
    base: int = None
    valid_after: dict = None  # group valid bits after the list, whatever its outcome


class IssueWatch:
    """Counts the cycles that ARVALID is held for the first read at an address, up to its
    handshake, so that the cycle the read was issued is known."""

    def __init__(self, tb, address):
        self.tb = tb
        self.address = address
        self.high = 0
        self.issued = False
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            if str(dut.m_axi_arvalid.value) == "1" and int(dut.m_axi_araddr.value) == self.address:
                self.issued = True
                self.high += 1
                if str(dut.m_axi_arready.value) == "1":
                    return


# The epoch flips at the commit edge, COMMIT_DONE is set one edge later and irq_o follows it in the
# same cycle, so the monitor first samples irq_o high two edges after the commit.
COMMIT_IRQ_SAMPLES = 2


def capture_commit_edge(commit_cycles, issue):
    """Edge of the last commit before the held list's first read was issued, 0 for none."""
    return max((cycle - COMMIT_IRQ_SAMPLES for cycle in commit_cycles
                if cycle - COMMIT_IRQ_SAMPLES < issue), default=0)


class Soak:
    def __init__(self, dut, seed, config=None, ppv=40, timeout=160, max_cycles=900_000,
                 fast_memory=False):
        self.seed = seed
        self.rng = random.Random(seed)
        # The LOST list, the repeated START and the reset in an APB access draw from a stream of
        # their own, so that the schedule and every draw ahead of the first of them stay as they
        # were before these events were added.
        self.side = random.Random(seed + 0x5EED)
        self.tb = Testbench(dut, seed=seed, max_cycles=max_cycles, config=config,
                            memory=lambda dut, size: AxiMemory(dut, size, seed=seed))
        self.cfg = self.tb.config
        self.fast_memory = fast_memory
        self.base_ppv = min(ppv, self.cfg.PIXELS_MAX)
        self.ppv = self.base_ppv
        self.base_timeout = timeout
        self.timeout = timeout
        self.setup = Setup()
        self.valid = {}  # group -> degree of its valid tag
        self.next_view = self.rng.randrange(1 << 32)
        self.feeding = False
        self.stopped = False
        self.counts = {}
        self.air_images = []
        self.resets_done = 0
        self.lost_in_place = None

    @contextlib.contextmanager
    def side_draws(self):
        main, self.rng = self.rng, self.side
        try:
            yield
        finally:
            self.rng = main

    def note(self, name):
        self.counts[name] = self.counts.get(name, 0) + 1

    # CALIBRATION SOURCES
    def prepare(self):
        cfg = self.cfg
        self.base = cal.make(cfg, self.seed, degree=1, groups=4)
        self.fits = {}
        self.shifts = {}
        for degree in range(1, cfg.MAX_DEGREE + 1):
            fitted = self.base if degree == 1 else cal.make(cfg, self.seed + degree, degree=degree,
                                                             groups=3)
            self.fits[degree] = [fitted.coefficients[g] for g in sorted(fitted.coefficients)]
            self.shifts[degree] = list(fitted.out_shift)
        self.flux_ref = self.base.flux_ref

        stream = Stream(self.tb, self.base, self.seed)
        self.pool = stream.pixels(min(256, cfg.PIXELS_MAX))

    def pixel(self):
        bins = self.cfg.BINS
        roll = self.rng.random()
        if roll < 0.01:
            return [0xFFFF] * bins
        if roll < 0.02:
            return [self.rng.randrange(4) for _ in range(bins)]
        if roll < 0.03:
            return [self.rng.randrange(1 << 16) for _ in range(bins)]
        counts = list(self.rng.choice(self.pool))
        if roll < 0.05:
            counts[self.rng.randrange(bins)] = 0
        return counts

    def air_image(self):
        # A few AIR images are placed once and reused, because at PIXELS_MAX 16384 each is
        # 256 KB and its load dominates the run.
        if len(self.air_images) < 3:
            delta = self.rng.randint(-400, 400)
            air = [[max(0, min(value + delta + self.rng.randint(-20, 20), 0xFFFF))
                    for value in entry] for entry in self.base.air]
            image = cal.pmd_cal.air_image(self.cfg, air)
            self.air_images.append((image, self.tb.place(image, align=64)))
        image, address = self.rng.choice(self.air_images)
        return Descriptor(AIR, image, address=address)

    def rate_image(self, rate_shift):
        tau = self.rng.choice((0.0, 1.0e-6, 2.0e-6, 4.0e-6))
        table = cal.pmd_cal.generate.rate_table(rate_shift, tau)
        return Descriptor(RATE, cal.pmd_cal.images.rate_image(table))

    def bad_image(self):
        pixels = self.cfg.PIXELS_MAX
        fraction = self.rng.choice((0.0, 0.02, 0.05, 0.15))
        bad = [self.rng.random() < fraction for _ in range(pixels)]
        for _ in range(self.rng.randint(0, 4)):
            start = self.rng.randrange(pixels)
            for p in range(start, min(start + self.rng.randint(2, 5), pixels)):
                bad[p] = True
        return Descriptor(BAD, cal.pmd_cal.images.bad_image(self.cfg, bad))

    def map_image(self, groups):
        groups = sorted(groups)
        pixels = self.cfg.PIXELS_MAX
        if self.rng.random() < 0.5:
            entries = [self.rng.choice(groups) for _ in range(pixels)]
        else:
            band = self.rng.choice((1, 7, 16, 64))
            entries = [groups[(p // band) % len(groups)] for p in range(pixels)]
        # every group of the mask must appear, as the mask is built from the entries
        for index, group in enumerate(groups):
            entries[index * max(1, pixels // len(groups))] = group
        return Descriptor(MAP, bytes(entries))

    def coef_descriptors(self, groups, degree):
        coefficients = {g: self.rng.choice(self.fits[degree]) for g in groups}
        descriptors = []
        for first, count in cal.coef_runs(groups):
            if count > 1 and self.rng.random() < 0.3:
                runs = [(g, 1) for g in range(first, first + count)]
            else:
                runs = [(first, count)]
            for start, length in runs:
                image = cal.pmd_cal.images.coef_image(self.cfg, degree, coefficients, start, length)
                descriptors.append(Descriptor(COEF, image, start, length))
        return descriptors

    def params(self, degree, rate_shift):
        rng = self.rng
        shifts = [max(0, min(15, s + rng.choice((0, 0, 0, 1, -1)))) for s in self.shifts[degree]]
        return {"degree": degree, "rate_shift": rate_shift,
                "flux_ref": rng.choice((self.flux_ref, self.flux_ref, 90_000, 120_000)),
                "starve_min": rng.choice((1, 1, 1, 4, 300)),
                "sat_level": rng.choice((0xFFFF, 0xFFFF, 0xFFFF, 40_000)),
                "x_max": rng.choice((0xFFFF, 0xFFFF, 0xC000, 0x9000)), "out_shift": shifts}

    # LIST PLANS
    def free_groups(self, setup, count):
        free = [g for g in range(self.cfg.GROUPS) if g not in setup.groups]
        return sorted(self.rng.sample(free, min(count, len(free))))

    def valid_groups(self, degree, exclude=()):
        return [g for g, d in self.valid.items() if d == degree and g not in exclude]

    def plan_full(self, active=None):
        """Every table and new groups, outside the map of a set that stays active (after LOST)."""
        degree = self.rng.randint(1, self.cfg.MAX_DEGREE)
        groups = self.free_groups(active or Setup(), self.rng.randint(1, 6))
        rate_shift = self.rng.choice((11, 12, 13))
        descriptors = [self.rate_image(rate_shift), self.air_image(), self.bad_image(),
                       self.map_image(groups)] + self.coef_descriptors(groups, degree)
        self.rng.shuffle(descriptors)
        setup = Setup(degree, frozenset(groups), rate_shift, True)
        valid = dict(self.valid)
        valid.update({g: degree for g in groups})
        return Plan("full", descriptors, self.params(degree, rate_shift), setup, valid_after=valid)

    def plan_reload(self, setup, valid):
        """A hitless list of a random subset of tables under the committed set."""
        rng = self.rng
        degree, rate_shift = setup.degree, setup.rate_shift
        groups = set(setup.groups)
        valid = dict(valid)
        kinds = rng.sample(("AIR", "RATE", "BAD", "MAP", "COEF", "PARAMS"), rng.randint(1, 3))
        if self.cfg.PIXELS_MAX > 4096 and "AIR" in kinds and rng.random() < 0.7:
            kinds.remove("AIR")
        descriptors = []
        if "RATE" in kinds:
            rate_shift = rng.choice((11, 12, 13))
            descriptors.append(self.rate_image(rate_shift))
        if "AIR" in kinds:
            descriptors.append(self.air_image())
        if "BAD" in kinds:
            descriptors.append(self.bad_image())
        if "COEF" in kinds or "MAP" in kinds:
            fresh = self.free_groups(setup, rng.randint(1, 4))
            descriptors += self.coef_descriptors(fresh, degree)
            valid.update({g: degree for g in fresh})
            if "MAP" in kinds:
                ready = [g for g, d in valid.items() if d == degree]
                groups = set(rng.sample(ready, rng.randint(1, min(6, len(ready))))) | set(fresh[:1])
                descriptors.append(self.map_image(groups))
        rng.shuffle(descriptors)
        name = "+".join(sorted(kinds))
        new = Setup(degree, frozenset(groups), rate_shift, True)
        return Plan(name, descriptors, self.params(degree, rate_shift), new, valid_after=valid)

    def plan_map_only(self, setup, valid):
        """MAP alone, over groups loaded earlier that the active map does not use."""
        spare = [g for g, d in valid.items() if d == setup.degree and g not in setup.groups]
        if not spare:
            return None
        groups = set(self.rng.sample(spare, min(len(spare), self.rng.randint(1, 4))))
        if self.rng.random() < 0.5:
            groups |= set(self.rng.sample(sorted(setup.groups), 1))
        new = dataclasses.replace(setup, groups=frozenset(groups))
        return Plan("MAP only", [self.map_image(groups)], self.params(setup.degree, setup.rate_shift),
                    new, valid_after=dict(valid))

    def plan_degree(self, setup, valid):
        """Another degree: coefficients for free groups at it and a map over them alone."""
        choices = [d for d in range(1, self.cfg.MAX_DEGREE + 1) if d != setup.degree]
        degree = self.rng.choice(choices)
        fresh = self.free_groups(setup, self.rng.randint(1, 4))
        descriptors = self.coef_descriptors(fresh, degree) + [self.map_image(fresh)]
        if self.rng.random() < 0.4:
            descriptors.append(self.bad_image())
        self.rng.shuffle(descriptors)
        valid = dict(valid)
        valid.update({g: degree for g in fresh})
        new = Setup(degree, frozenset(fresh), setup.rate_shift, True)
        return Plan(f"degree {setup.degree}->{degree}", descriptors,
                    self.params(degree, setup.rate_shift), new, valid_after=valid)

    def plan_quiesced(self, setup, valid):
        """Every group of the active map again, possibly at another degree."""
        degree = setup.degree
        if self.rng.random() < 0.5:
            degree = self.rng.randint(1, self.cfg.MAX_DEGREE)
        groups = sorted(setup.groups)
        descriptors = self.coef_descriptors(groups, degree)
        if self.rng.random() < 0.4:
            descriptors.append(self.bad_image())
        if self.rng.random() < 0.3:
            descriptors.append(self.map_image(groups))
        self.rng.shuffle(descriptors)
        valid = dict(valid)
        valid.update({g: degree for g in groups})
        new = dataclasses.replace(setup, degree=degree)
        return Plan(f"quiesced degree {setup.degree}->{degree}", descriptors,
                    self.params(degree, setup.rate_shift), new, quiesce=True, valid_after=valid)

    def plan_lost(self, setup, valid):
        """A quiesced list whose last descriptor or image changes in memory as the write pass
        starts, so that the write pass fails a check that the verify pass passed."""
        rng = self.side
        with self.side_draws():
            plan = Soak.plan_quiesced(self, setup, valid)
        index = len(plan.descriptors) - 1
        target = plan.descriptors[index]
        if target.kind == AIR:
            raise TestbenchError("an AIR image is shared between lists and must not change")
        kind = rng.choice(("crc", "length", "image", "axi"))
        plan.base = self.tb.place_list(plan.descriptors)
        entry = plan.base + 32 * index
        if kind == "crc":
            crc = (zlib.crc32(target.image) ^ (1 << rng.randrange(32))) & 0xFFFFFFFF
            change = [(entry + 16, crc.to_bytes(4, "little"))]
        elif kind == "length":
            change = [(entry + 4, (len(target.image) + rng.choice((-8, 8))).to_bytes(4, "little"))]
        elif kind == "image":
            offset = rng.randrange(len(target.image))
            change = [(target.address + offset, bytes([target.image[offset] ^ 1 << rng.randrange(8)]))]
        else:
            change = [(target.address + 8 * rng.randrange(len(target.image) // 8),
                       rng.choice((SLVERR, DECERR)))]

        # groups written by the write pass before the change, and those whose data it cut off
        degree = plan.params["degree"]
        valid = dict(valid)
        for descriptor in plan.descriptors[:index]:
            if descriptor.kind == COEF:
                valid.update({g: degree for g in range(descriptor.first, descriptor.first + descriptor.count)})
        if target.kind == COEF and kind != "length":
            for g in range(target.first, target.first + target.count):
                valid.pop(g, None)
        plan.name = f"lost by {kind}"
        plan.error = ERR_LOST
        plan.setup = dataclasses.replace(setup, calibrated=False)
        plan.valid_after = valid
        return plan, index, change

    def plan_failing(self, setup, valid):
        """A list that aborts: CRC, LENGTH, AXI, LIVE or INVALID on its last descriptor."""
        rng = self.rng
        degree = setup.degree
        valid = dict(valid)
        descriptors = []
        if rng.random() < 0.5:
            descriptors.append(self.bad_image())
        if rng.random() < 0.5:
            fresh = self.free_groups(setup, 1)
            descriptors += self.coef_descriptors(fresh, degree)
            valid.update({g: degree for g in fresh})
        kind = rng.choice(("crc", "length", "axi", "axi descriptor", "live", "invalid"))
        error = {"crc": ERR_CRC, "length": ERR_LENGTH, "axi": ERR_AXI, "axi descriptor": ERR_AXI,
                 "live": ERR_LIVE, "invalid": ERR_INVALID}[kind]
        target = None
        if kind in ("crc", "axi"):
            table = rng.choice(("BAD", "COEF", "RATE"))
            if table == "COEF":
                group = self.free_groups(setup, 1)
                target = self.coef_descriptors(group, degree)[0]
                # the group loses its valid bit once its data starts to arrive
                valid.pop(group[0], None)
            elif table == "BAD":
                target = self.bad_image()
            else:
                target = self.rate_image(setup.rate_shift)
            if kind == "crc":
                target.crc = zlib.crc32(target.image) ^ (1 << rng.randrange(32))
        elif kind in ("length", "axi descriptor"):
            target = rng.choice((self.bad_image(), self.rate_image(setup.rate_shift)))
            if kind == "length":
                target.length = len(target.image) + rng.choice((-8, 8, 64))
        elif kind == "live":
            group = rng.choice(sorted(setup.groups))
            target = self.coef_descriptors([group], degree)[0]
        else:
            never = [g for g in range(self.cfg.GROUPS)
                     if valid.get(g) != degree and g not in setup.groups]
            target = self.map_image(set(rng.sample(never, 1)) | set(setup.groups))
        descriptors.append(target)
        plan = Plan(f"failing {kind}", descriptors, self.params(degree, setup.rate_shift), setup,
                    error=error, valid_after=valid)
        if kind.startswith("axi"):
            plan.base = self.tb.place_list(descriptors)
            index = len(descriptors) - 1
            if kind == "axi":
                beats = len(target.image) // 8
                address = target.address + 8 * rng.randrange(beats)
            else:
                address = plan.base + 32 * index + 8 * rng.randrange(4)
            self.tb.error_beats.add(address & ~7)
            self.tb.ram.inject_error(address, rng.choice((SLVERR, DECERR)))
        return plan

    # LISTS
    async def start(self, plan):
        tb = self.tb
        self.note(plan.name.split(" ")[0] if plan.name.startswith(("failing", "degree", "quiesced",
                                                                    "lost"))
                  else "reload " + plan.name)
        tb.log.info("list %s: %d descriptors%s at cycle %d", plan.name, len(plan.descriptors),
                    ", quiesced" if plan.quiesce else "", tb.cycle)
        await tb.start_list(plan.descriptors, plan.params, quiesce=plan.quiesce, base=plan.base)

    def settle(self, plan, status):
        error = (status >> 8) & 0xF
        if error != plan.error:
            raise TestbenchError(f"list {plan.name} ended with error {error} at index "
                                 f"{(status >> 16) & 0xFF}, expected {plan.error}")
        self.valid = plan.valid_after
        if plan.error == 0:
            self.setup = plan.setup

    async def poll_load(self, bit, limit=200_000):
        for _ in range(limit // 8):
            status = await self.tb.read(LOAD_STATUS, check=False)
            if bit is None and not status & LOAD_BUSY:
                return status
            if bit is not None and (status & bit or not status & LOAD_BUSY):
                return status
            await self.tb.cycles(8)
        raise TestbenchError(f"LOAD_STATUS did not change within {limit} cycles")

    async def run_lists(self, plans):
        """Each list after the first is STARTed while the one before it runs or waits to commit,
        and some of those STARTs are written again."""
        tb = self.tb
        commits = tb.commits_seen
        lists = len(tb.model.lists)
        good = sum(1 for plan in plans if plan.error == 0)
        repeat = None
        for number, plan in enumerate(plans):
            bursts = len(tb.read_bursts)
            if number and plan.descriptors and self.draw_repeat(plan):
                if plan.base is None:
                    plan.base = tb.place_list(plan.descriptors)
                after = tb.cycle
                await self.start(plan)
                repeat = await self.repeat_start(plan, after)
                repeat["previous"] = plans[number - 1]
            else:
                await self.start(plan)
            if number == len(plans) - 1:
                break
            # The next list's registers may be written only once this one has issued its first
            # descriptor read (an empty list: once it has ended), as the block may still capture
            # new values before that.
            if plan.descriptors:
                while len(tb.read_bursts) == bursts:
                    await RisingEdge(tb.dut.clk_i)
            else:
                await self.poll_load(None)
            if self.rng.random() < 0.5:
                await self.poll_load(LOAD_PENDING)
                self.note("START while pending")
            else:
                await tb.cycles(self.rng.randint(0, 300))
                self.note("START while running")
        status = await tb.wait_list_end()
        for plan in plans[:-1]:
            self.valid = plan.valid_after
            if plan.error == 0:
                self.setup = plan.setup
        last = plans[-1]
        if repeat is not None and await self.judge_repeat(repeat):
            # LOAD_STATUS, compared with the model, now holds the outcome of the list run again
            await tb.cycles(EVENT_LAG + 8)
            tb.flush_events()
            if len(tb.model.lists) != lists + len(plans) + 1:
                raise TestbenchError(f"the model ran {len(tb.model.lists) - lists} lists for "
                                     f"{len(plans)} and one run again")
            _, held = tb.model.lists[-2]
            if held.code != last.error:
                raise TestbenchError(f"list {last.name}: the model ends it with {held}, "
                                     f"the soak planned error {last.error}")
            self.valid = last.valid_after
            if last.error == 0:
                self.setup = last.setup
            good += int(tb.model.lists[-1][1].ok)
        else:
            self.settle(last, status)
        if good:
            await tb.wait_commit(commits + good - 1)
        await tb.cycles(EVENT_LAG + 8)
        if tb.commits_seen != commits + good:
            raise TestbenchError(f"{tb.commits_seen - commits} commits seen for {good} good lists")
        await self.quiet_reads()

    # REPEATED START
    def draw_repeat(self, plan):
        # A list with AIR is left out, because its image is the longest and a START that runs on
        # its own loads it again.
        if any(descriptor.kind == AIR for descriptor in plan.descriptors):
            return False
        drawn = self.counts.get("START repeated", 0)
        return self.side.random() < (1.0 if not drawn else 0.3)

    async def repeat_start(self, plan, after):
        """START written again while the list is held, near its capture or after its first read.
        The model's events are held until the block's outcome is known."""
        tb = self.tb
        rng = self.side
        tb.hold_events = True
        watch = IssueWatch(tb, plan.base)
        commits = tb.commits_seen
        timing = rng.choice(("soon", "at the commit", "after the first read"))
        if timing == "soon":
            await tb.cycles(rng.randint(0, 6))
        else:
            for _ in range(100_000):
                if watch.issued or timing == "at the commit" and tb.commits_seen > commits:
                    break
                await RisingEdge(tb.dut.clk_i)
            await tb.cycles(rng.randint(0, 24 if timing == "at the commit" else 12))
        await tb.write(LOAD_CTRL, LOAD_START | (LOAD_QUIESCE if plan.quiesce else 0))
        self.note("START repeated")
        self.note(f"START repeated {timing}")
        return {"plan": plan, "after": after, "watch": watch}

    async def judge_repeat(self, repeat):
        """Whether the repeated START ran as a list of its own, checked against the capture rule.

        It must merge when it takes effect at an edge before the held list's capture, the edge at
        which the last of the list end, the commit and the old epoch's drain is met, and it must
        run on its own when written after the held list's first descriptor read was issued. Either
        is allowed in between. The drain is the model's earliest edge for it, since a compressed
        pixel leaves at an edge that the ports do not show. The model is then given the block's
        outcome: a merged START as a write without START, and one that ran on its own after the
        model's capture."""
        tb = self.tb
        plan = repeat["plan"]
        after = repeat["after"]
        writes = [cycle for cycle, address, _ in tb.write_log if address == LOAD_CTRL and cycle > after]
        if len(writes) != 2:
            raise TestbenchError(f"{len(writes)} LOAD_CTRL writes around the repeated START")
        held_write, repeat_write = writes
        reads = [cycle for cycle, address in tb.read_bursts if address == plan.base and cycle > after]
        per_run = 2 if plan.quiesce and plan.error == 0 else 1
        runs, rest = divmod(len(reads), per_run)
        if rest or runs not in (1, 2):
            raise TestbenchError(f"{len(reads)} reads of the list at 0x{plan.base:x} for "
                                 f"{per_run} a run")
        issue = reads[0] - repeat["watch"].high + 1
        before = max((cycle for cycle, _ in tb.read_bursts if cycle < issue), default=0)

        # the model's capture of the held list, with the repeated START left out
        events = tb.events
        repeated = next(event for event in events if event[1] == "write"
                        and event[0] == repeat_write and event[2][0] == LOAD_CTRL)
        events.remove(repeated)
        model = tb.model
        cycle = events[0][0] if events else repeat_write
        captured = None
        while cycle <= tb.cycle - EVENT_LAG:
            tb._process(cycle)
            if captured is None and cycle >= held_write and not model.request:
                captured = cycle
                record = model.captures[-1]
            if captured is not None and cycle >= repeat_write:
                break
            cycle += 1
        else:
            raise TestbenchError("the model never captured the held list")

        # capture edge at the ports
        commit = capture_commit_edge(tb.commit_cycles, issue)
        model.capture_observed(issue)
        tb._check_model(cycle, "capture")
        drain = record["drain"] or 0
        capture = max(before, commit, drain)
        exact = repeat["previous"].error == 0
        tb.log.info("START repeated at cycle %d: %s; held list START %d, capture %s %d (commit %d, "
                    "drain %d, last read of the list before %d), first read issued %d",
                    repeat_write, "merged" if runs == 1 else "a list of its own", held_write,
                    "at" if exact else "at or after", capture, commit, drain, before, issue)
        if runs == 2 and repeat_write < capture:
            raise TestbenchError(f"START repeated at cycle {repeat_write}, before the held list's "
                                 f"capture at cycle {capture}, ran on its own")
        if runs == 1 and repeat_write >= issue:
            raise TestbenchError(f"START repeated at cycle {repeat_write}, after the held list's "
                                 f"first descriptor read was issued at cycle {issue}, merged")
        if repeat_write < capture:
            self.note("START repeated before the capture")
        elif repeat_write < issue:
            self.note("START repeated between the capture and the first read")

        address, data, strobe, pslverr = repeated[2]
        if runs == 1:
            data &= ~LOAD_START
        events.appendleft((cycle, "write", (address, data, strobe, pslverr)))
        tb._process(cycle)
        tb.hold_events = False
        tb.flush_events()
        self.note("START repeated, merged" if runs == 1 else "START repeated, run on its own")
        return runs == 2

    async def quiet_reads(self):
        """Loader registers, exact once no list runs and no commit waits."""
        for address in self.rng.sample((LOAD_STATUS, ACTIVE_DEGREE), self.rng.randint(1, 2)):
            await self.tb.read(address)

    # INPUT STREAM
    async def feed(self):
        tb = self.tb
        rng = self.rng
        clock = tb.dut.clk_i
        while not self.stopped:
            if not self.feeding or tb.source.count() > 64:
                await RisingEdge(clock)
                continue
            self.send_view()
            roll = rng.random()
            if roll < 0.10:
                await self.idle_near_timeout()
            elif roll < 0.17:
                await self.idle_near_timeout()
                if self.feeding:
                    for _ in range(rng.randint(1, 6)):
                        tb.send_beat(tb.pixel_word(self.pixel()), 0)
                    self.note("orphan burst")
            elif roll < 0.30:
                await tb.wait_input_sent(limit=2_000_000)
                await tb.cycles(rng.randint(0, 40))

    async def idle_near_timeout(self):
        tb = self.tb
        await tb.wait_input_sent(limit=2_000_000)
        margin = self.rng.choice((-3, -2, -1, 0, 1, 2, 5, 40))
        self.note("idle under timeout" if margin < 0 else "idle past timeout")
        await tb.cycles(max(1, self.timeout + margin))

    def send_view(self):
        tb = self.tb
        rng = self.rng
        roll = rng.random()
        if roll < 0.06:
            self.next_view = (self.next_view + rng.choice((2, 3, 100, 1 << 31))) & 0xFFFFFFFF
            self.note("view number gap")
        elif roll < 0.08:
            self.next_view = (self.next_view - 1) & 0xFFFFFFFF
            self.note("view number repeated")
        number = self.next_view
        self.next_view = (number + 1) & 0xFFFFFFFF
        flux = 0 if rng.random() < 0.03 else int(self.flux_ref * rng.uniform(0.7, 1.3))

        ppv = self.ppv
        roll = rng.random()
        if roll < 0.45:
            count, kind = ppv, "exact"
        elif roll < 0.60:
            count, kind = rng.randint(1, max(1, ppv - 1)), "short"
        elif roll < 0.75:
            count, kind = ppv + rng.randint(1, 24), "long"
        elif roll < 0.80:
            count, kind = rng.choice((ppv - 1, ppv + 1)), "off by one"
        elif roll < 0.87:
            count, kind = 0, "empty"
        elif roll < 0.92 and tb.two_beat_header:
            tb.send_beat(tb.header_beats(number, flux)[0][0], 1)
            self.note("view header beat only")
            return
        else:
            count, kind = ppv, "exact"
        self.note(f"view {kind}")
        tb.send_view(number, flux, [self.pixel() for _ in range(count)])

    async def traffic(self, cycles):
        await self.tb.cycles(cycles)
        self.tb.sink.clear()

    def shape_input(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.3:
            self.tb.set_input_gaps(0)
        else:
            self.tb.set_input_gaps(rng.choice((0.05, 0.2, 0.5)), burst=rng.choice((1, 4, 20)))

    def shape_output(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.3:
            self.tb.set_backpressure(0)
        else:
            self.tb.set_backpressure(rng.choice((0.1, 0.3, 0.6, 0.9)), burst=rng.choice((1, 8, 40)))

    # ACTIONS
    async def lost(self):
        """A quiesced list ends with LOST, and a full list over other groups brings the set back."""
        tb = self.tb
        plan, index, change = self.plan_lost(self.setup, self.valid)

        def apply():
            # the model runs the verify pass at the capture, which must come before the change
            self.lost_in_place = tb.model.quiesce is not None
            for address, value in change:
                if isinstance(value, bytes):
                    tb.ram.write(address, value)
                else:
                    tb.error_beats.add(address & ~7)
                    tb.ram.inject_error(address, value)

        self.lost_in_place = None
        watch = ReadWatch(tb, plan.base, 2, apply)
        await tb.write(IRQ_STATUS, IRQ_LOAD_DONE | IRQ_LOAD_ERROR)
        await self.start(plan)
        await lost_list_end(tb, index)
        if watch.cycle is None:
            raise TestbenchError("the write pass never read the list again")
        if not self.lost_in_place:
            raise TestbenchError("the memory changed before the model ran the verify pass")
        self.valid = plan.valid_after
        self.setup = plan.setup
        self.note("LOST")
        await self.recover()

    async def recover(self):
        """The full list that a lost set needs, with input enabled again after its commit. The
        memory answers fast meanwhile, as input is blocked until the commit."""
        tb = self.tb
        await tb.write(CTRL, 0)
        tb.ram.set_read_latency(0.02, burst=2, latency=(2, 4))
        with self.side_draws():
            plan = self.plan_full(active=self.setup)
        await self.load_full(plan)
        await tb.write(CTRL, 1)
        await self.memory_speed(fast=False)

    async def reload(self):
        plan = self.plan_map_only(self.setup, self.valid) if self.rng.random() < 0.25 else None
        if plan is None:
            plan = self.plan_reload(self.setup, self.valid)
        await self.run_lists([plan])

    async def reload_pair(self):
        first = self.choose_plan(self.setup, self.valid)
        setup = first.setup if first.error == 0 else self.setup
        second = self.choose_plan(setup, first.valid_after, failing=first.error == 0)
        await self.run_lists([first, second])

    def choose_plan(self, setup, valid, failing=True):
        roll = self.rng.random()
        if failing and roll < 0.25:
            return self.plan_failing(setup, valid)
        if roll < 0.4:
            return self.plan_degree(setup, valid)
        if roll < 0.5:
            return self.plan_quiesced(setup, valid)
        return self.plan_reload(setup, valid)

    async def failing(self):
        await self.run_lists([self.plan_failing(self.setup, self.valid)])

    async def quiesced(self):
        await self.run_lists([self.plan_quiesced(self.setup, self.valid)])

    async def degree(self):
        await self.run_lists([self.plan_degree(self.setup, self.valid)])

    async def enable(self):
        tb = self.tb
        beats = tb.input_beats
        target = beats + self.rng.randint(1, self.ppv)
        for _ in range(20_000):
            if tb.input_beats >= target:
                break
            await RisingEdge(tb.dut.clk_i)
        await tb.write(CTRL, 0)
        await tb.cycles(self.rng.choice((5, 50, self.timeout + 10, 3 * self.timeout)))
        await tb.write(CTRL, 1)

    async def reads(self):
        # The model raises TRUNCATED and counts TRUNC_COUNT when a header is first presented to
        # a short view, the block after the pads, so both are read only at checkpoints.
        registers = [r for r in COUNTER_REGISTERS if r != TRUNC_COUNT] + [STAT_VIEW, STAT_SUMMARY]
        registers += [STAT_FLAG_COUNT + 4 * f for f in range(7)]
        registers += [STAT_MIN + 4 * m for m in range(self.cfg.MATERIALS)]
        registers += [STAT_MAX + 4 * m for m in range(self.cfg.MATERIALS)]
        for address in self.rng.sample(registers, self.rng.randint(2, 8)):
            await self.tb.read(address)
            await self.tb.cycles(self.rng.randint(0, 30))

    async def checkpoint(self):
        """Input stopped and every view out: events, status and counters against the model."""
        tb = self.tb
        self.feeding = False
        await tb.wait_input_sent(limit=2_000_000)
        await tb.cycles(self.timeout + EVENT_LAG + 16)
        for _ in range(200_000):
            if tb.model.drained():
                break
            await RisingEdge(tb.dut.clk_i)
        await tb.cycles(EVENT_LAG + 8)
        await tb.check_registers([IRQ_STATUS, STATUS, LOAD_STATUS] + list(COUNTER_REGISTERS))
        await tb.write(IRQ_STATUS, self.rng.randrange(0x100) & ~IRQ_COMMIT_DONE)
        await tb.read(IRQ_STATUS)
        self.feeding = True

    async def config(self):
        tb = self.tb
        rng = self.rng
        if rng.random() < 0.6:
            self.ppv = min(self.cfg.PIXELS_MAX, max(1, self.base_ppv + rng.randint(-20, 20)))
            await tb.write(PIXELS_PER_VIEW, self.ppv)
        if rng.random() < 0.5:
            await tb.write(ROW_PIXELS, min(self.cfg.PIXELS_MAX, rng.choice((7, 16, 64, self.ppv))))
        if rng.random() < 0.4:
            self.timeout = rng.choice((self.base_timeout, self.base_timeout // 2, 2 * self.base_timeout))
            await tb.write(VIEW_CLOSE_TIMEOUT, self.timeout)
            tb.view_timeout = self.timeout

    async def stall(self):
        tb = self.tb
        tb.set_backpressure(0)
        tb.sink.pause = True
        await tb.cycles(self.rng.choice((200, 1000, 4 * self.timeout, 3000)))
        tb.sink.pause = False
        self.shape_output()

    async def reset(self):
        tb = self.tb
        during_list = self.rng.random() < 0.4
        if during_list:
            self.note("reset during a list")
            await self.start(self.plan_reload(self.setup, self.valid))
            await tb.cycles(self.rng.randint(20, 2000))
        else:
            await tb.cycles(self.rng.randint(1, 3000))
        self.feeding = False
        tb.log.info("reset at cycle %d", tb.cycle)
        cycles = self.rng.randint(1, 10)
        readback = None
        if self.resets_done == 0 or self.side.random() < 0.5:
            readback = await self.reset_in_access(cycles)
        else:
            await tb.reset(cycles)
        self.resets_done += 1
        tb.source.clear()
        await tb.wait_out_of_reset()
        if readback is not None:
            await tb.read(readback)
        self.setup = Setup()
        self.valid = {}
        await self.bring_up()

    def access_in_reset(self):
        """(address, data) of an APB access, data None for a read."""
        rng = self.side
        cfg = self.cfg
        return rng.choice((
            (PIXELS_PER_VIEW, rng.randint(1, cfg.PIXELS_MAX)), (ROW_PIXELS, rng.randint(1, 64)),
            (VIEW_CLOSE_TIMEOUT, rng.randint(1, 5000)), (DEGREE, rng.randint(1, cfg.MAX_DEGREE)),
            (X_MAX, rng.randrange(1 << 16)), (OUT_SHIFT, rng.randrange(16)),
            (DESC_COUNT, rng.randrange(256)), (IRQ_STATUS, 0x1FF), (CTRL, 0),
            (STATUS, None), (IRQ_STATUS, None), (LOAD_STATUS, None), (VIEW_COUNT, None),
            (PIXELS_PER_VIEW, None), (ID, None)))

    async def reset_in_access(self, cycles):
        """rst_ni falls in the setup phase, the wait state or the completing cycle of an APB
        access. A master that holds the access completes it after the release; one whose
        completing cycle the reset cut ends it without effect. Returns the register to read."""
        tb = self.tb
        dut = tb.dut
        clock = dut.clk_i
        address, data = self.access_in_reset()
        phase = self.side.choice(("setup", "wait", "completing"))
        self.note("reset in an APB access")
        self.note(f"reset in the {phase} phase of an APB {'write' if data is not None else 'read'}")
        while not tb.apb.idle or str(dut.s_apb_psel.value) != "0":
            await RisingEdge(clock)
        access = cocotb.start_soon(tb.read(address) if data is None else tb.write(address, data))
        for _ in range(100):
            await FallingEdge(clock)
            if str(dut.s_apb_psel.value) != "1":
                continue
            if str(dut.s_apb_penable.value) != "1":
                seen = "setup"
            else:
                seen = "completing" if str(dut.s_apb_pready.value) == "1" else "wait"
            if seen == phase:
                break
        else:
            raise TestbenchError(f"the APB access at 0x{address:03x} never reached its {phase} phase")
        tb.log.info("reset in the %s phase of an APB %s at 0x%03x", phase,
                    "read" if data is None else "write", address)
        dut.rst_ni.value = 0
        await ClockCycles(clock, cycles)
        await FallingEdge(clock)
        dut.rst_ni.value = 1
        await access
        return address

    async def bring_up(self):
        tb = self.tb
        await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
        await self.memory_speed(fast=True)
        self.ppv = self.base_ppv
        self.timeout = self.base_timeout
        await tb.configure(pixels_per_view=self.ppv, row_pixels=self.rng.choice((16, 64)),
                           timeout=self.timeout, enable=False)
        await self.load_full(self.plan_full(), feeding=True)

        # Input is enabled only after the first commit. The testbench places a commit taken with
        # no view active after the beats of its window, so a beat accepted in the cycles right
        # after the commit that sets CALIBRATED would reach the model ahead of it.
        await tb.write(CTRL, 1)
        await self.memory_speed(fast=False)

    async def load_full(self, plan, feeding=False):
        """Runs a full list to its commit; feeding starts the input traffic once it is STARTed."""
        tb = self.tb
        commits = tb.commits_seen
        await self.start(plan)
        if feeding:
            self.feeding = True
        status = await tb.wait_list_end()
        self.settle(plan, status)
        await tb.wait_commit(commits)
        await tb.cycles(EVENT_LAG + 8)

    async def memory_speed(self, fast):
        ram = self.tb.ram
        if fast and self.fast_memory:
            ram.set_read_latency(0.02, burst=2, latency=(2, 4))
        else:
            ram.set_read_latency(0.2, burst=6, latency=(2, 12))

    # RUN
    async def run(self, steps, resets=1):
        tb = self.tb
        rng = self.rng
        self.prepare()
        await tb.start()
        await self.bring_up()
        feeder = cocotb.start_soon(self.feed())

        schedule = [action for action in ACTIONS if action != "reset"]
        schedule += [rng.choice(ACTIONS[:-1]) for _ in range(max(0, steps - len(schedule)))]
        rng.shuffle(schedule)
        # LOST takes the place of a step whose action comes again, a list pair if there is one,
        # so that the run keeps its length
        spare = [step for step in range(2, len(schedule)) if schedule.count(schedule[step]) > 1]
        pairs = [step for step in spare if schedule[step] == "reload_pair"]
        schedule[self.side.choice(pairs or spare)] = "lost"
        for _ in range(resets):
            schedule.insert(rng.randrange(2, len(schedule)), "reset")
        for step, action in enumerate(schedule):
            if step % 3 == 0:
                self.shape_input()
                self.shape_output()
            self.note(action)
            tb.log.info("step %d: %s at cycle %d", step, action, tb.cycle)
            if action == "traffic":
                await self.traffic(rng.randint(500, 4000))
            else:
                await getattr(self, action)()
            tb.sink.clear()

        await self.wind_down()
        feeder.cancel()
        await tb.finish()
        self.report()

    async def wind_down(self):
        tb = self.tb
        self.stopped = True
        self.feeding = False
        await tb.write(CTRL, 1)
        tb.set_input_gaps(0)
        tb.set_backpressure(0)
        tb.sink.pause = False
        await self.poll_load(None)
        await tb.drain()
        await tb.cycles(EVENT_LAG + 8)
        await tb.check_registers([LOAD_STATUS, STATUS, ACTIVE_DEGREE, IRQ_STATUS])

        # irq_o against the model's IRQ_STATUS with every event enabled
        tb.watch_commits = False
        tb.flush_events()
        events = tb.model.irq_status
        await tb.write(IRQ_ENABLE, 0x1FF)
        await tb.cycles(4)
        if int(tb.dut.irq_o.value) != int(events != 0):
            raise TestbenchError(f"irq_o {int(tb.dut.irq_o.value)} with IRQ_STATUS 0x{events:02x} "
                                 "and every event enabled")
        await tb.write(IRQ_STATUS, 0x1FF)
        await tb.cycles(4)
        if int(tb.dut.irq_o.value):
            raise TestbenchError("irq_o high after every IRQ_STATUS bit was cleared")
        await tb.read(IRQ_STATUS)
        tb.log.info("interrupt events at the end: 0x%02x", events)

    def report(self):
        tb = self.tb
        model = tb.model
        tb.log.info("soak mix: %s", ", ".join(f"{name} {count}" for name, count in sorted(self.counts.items())))
        tb.log.info("lists since the last reset: %s", ", ".join(str(result) for _, result in model.lists))
        for name in ("view exact", "view short", "view long", "view empty", "failing", "quiesced",
                     "degree", "START while running", "idle under timeout", "idle past timeout",
                     "LOST", "START repeated", "reset in an APB access"):
            if not self.counts.get(name):
                tb.log.warning("the soak never drew %s", name)


async def soak(dut, seed, steps, config=None, resets=1, kind=Soak, **options):
    await kind(dut, seed, config=config, **options).run(steps, resets=resets)


# Soaks of the run-time modes by build: steps, view size, idle timeout and options
MODE_SOAKS = {
    "default": dict(steps=30, ppv=96, timeout=200),
    "bins2": dict(steps=24, ppv=96, timeout=200),
    "bins6": dict(steps=24, ppv=160, timeout=300),
    "lanes16": dict(steps=24, ppv=300, timeout=400, fast_memory=True, max_cycles=2_000_000),
}


async def mode_soak(dut, kind, seed, build):
    await soak(dut, seed, kind=kind, config=build_config(dut), **MODE_SOAKS[build])


@cocotb.test()
async def test_soak_1(dut):
    await soak(dut, 501, steps=30)


@cocotb.test()
async def test_soak_2(dut):
    await soak(dut, 502, steps=30, resets=2)


@cocotb.test()
async def test_soak_3(dut):
    await soak(dut, 503, steps=30, ppv=24, timeout=90)


@cocotb.test()
async def test_soak_bins2(dut):
    await soak(dut, 504, steps=24)


@cocotb.test()
async def test_soak_bins6(dut):
    await soak(dut, 505, steps=24)


@cocotb.test()
async def test_soak_lanes4(dut):
    await soak(dut, 506, steps=60, config=LANES4, ppv=32, resets=2)


@cocotb.test()
async def test_soak_lanes16(dut):
    await soak(dut, 507, steps=16, config=LANES16, fast_memory=True)
