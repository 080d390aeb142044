"""Unit test of the coefficient store: rotated bank fetches and group-map lookups."""

import random
from collections import deque
from math import comb

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

COEF_W = 24
COEF_LATENCY = 3
MAP_LATENCY = 2
TABLE_MAP = 3
TABLE_COEF = 4


def clog2(value):
    return (value - 1).bit_length() if value > 1 else 0


def clog2_min1(value):
    return clog2(value) if value > 1 else 1


class Config:
    """Build sizes from the wrapper's configuration, by the specification's formulas."""

    FIELDS = ("bins", "materials", "max_degree", "lanes", "pixels_max", "groups", "row_max")

    def __init__(self, dut):
        packed = dut.CFG.value.to_unsigned()
        for position, name in enumerate(reversed(self.FIELDS)):
            setattr(self, name, (packed >> (32 * position)) & 0xFFFFFFFF)
        slot_groups = max(self.materials, 3)
        slots = slot_groups * comb(self.bins + self.max_degree, self.max_degree)
        self.rows = -(-slots // self.lanes)
        self.lane_w = clog2_min1(self.lanes)
        self.group_w = clog2_min1(self.groups)
        self.row_w = clog2_min1(self.rows)
        self.slot_w = clog2(self.rows * self.lanes)
        self.pix_w = clog2(self.pixels_max)
        self.bank_addr_w = self.row_w + self.group_w
        self.map_words = -(-self.pixels_max // 8)


class Harness:
    """Drives the flat wrapper ports once a cycle, at the falling edge."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.cycle = 0
        self.phase = 0

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.phase_i.value = 0
        dut.req_valid_i.value = 0
        dut.req_addr_i.value = 0
        dut.map_req_valid_i.value = 0
        dut.map_req_index_i.value = 0
        dut.map_req_copy_i.value = 0
        self.idle_write()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        await ClockCycles(dut.clk_i, 4)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.phase = 0

    def idle_write(self):
        self.dut.table_write_valid_i.value = 0
        self.dut.table_write_id_i.value = 0
        self.dut.table_write_copy_i.value = 0
        self.dut.table_write_addr_i.value = 0
        self.dut.table_write_data_i.value = 0

    def coef_write(self, group, slot, low, high):
        cfg = self.cfg
        self.dut.table_write_valid_i.value = 1
        self.dut.table_write_id_i.value = TABLE_COEF
        self.dut.table_write_copy_i.value = random.getrandbits(1)
        self.dut.table_write_addr_i.value = group | (slot << cfg.group_w)
        self.dut.table_write_data_i.value = low | (random.getrandbits(8) << COEF_W) | (high << 32)

    def map_write(self, copy, word, entries):
        data = 0
        for entry, group in enumerate(entries):
            # bits above the group width must be dropped by the store
            junk = random.getrandbits(8 - self.cfg.group_w) << self.cfg.group_w
            data |= (group | junk) << (8 * entry)
        self.dut.table_write_valid_i.value = 1
        self.dut.table_write_id_i.value = TABLE_MAP
        self.dut.table_write_copy_i.value = copy
        self.dut.table_write_addr_i.value = word
        self.dut.table_write_data_i.value = data

    def drive_requests(self, requests):
        valid = 0
        addr = 0
        for lane, request in enumerate(requests):
            if request is not None:
                valid |= 1 << lane
                addr |= request << (lane * self.cfg.bank_addr_w)
        self.dut.req_valid_i.value = valid
        self.dut.req_addr_i.value = addr

    def responses(self):
        value = self.dut.rsp_o.value
        bits = str(value)
        words = []
        for lane in range(self.cfg.lanes):
            high = len(bits) - lane * COEF_W
            field = bits[high - COEF_W:high]
            words.append(int(field, 2) if set(field) <= {"0", "1"} else None)
        return words

    async def step(self):
        """Ends the current cycle and starts the next one, advancing the phase."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.phase = (self.phase + 1) % self.cfg.lanes
        self.dut.phase_i.value = self.phase


class CoefficientImage:
    """Coefficients by group and slot, as the loader writes them."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.slots = {}

    def write(self, group, slot, low, high):
        self.slots[(group, slot)] = low
        self.slots[(group, slot + 1)] = high

    def read(self, group, slot):
        return self.slots[(group, slot)]


async def load_groups(harness, image, groups):
    cfg = harness.cfg
    for group in groups:
        for slot in range(0, cfg.rows * cfg.lanes, 2):
            low = random.getrandbits(COEF_W)
            high = random.getrandbits(COEF_W)
            harness.coef_write(group, slot, low, high)
            image.write(group, slot, low, high)
            await harness.step()
    harness.idle_write()


class RandomLanes:
    """Any lane may fetch any row of a live group in any cycle."""

    def __init__(self, cfg):
        self.cfg = cfg

    def slot(self, lane, phase, live):
        if random.random() >= 0.75:
            return None
        bank = (lane + phase) % self.cfg.lanes
        return random.choice(live), random.randrange(self.cfg.rows) * self.cfg.lanes + bank


class PixelLanes:
    """Lanes as the Horner array runs them: a pixel starts on the lane's own phase and
    fetches its slots in order, ROUNDS(d) * LANES of them."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.group = [None] * cfg.lanes
        self.next_slot = [0] * cfg.lanes
        self.length = [0] * cfg.lanes

    def rounds(self, degree):
        cfg = self.cfg
        slots = max(cfg.materials, 3) * comb(cfg.bins + degree, degree)
        return -(-slots // cfg.lanes)

    def slot(self, lane, phase, live):
        cfg = self.cfg
        if self.group[lane] is None and (lane + phase) % cfg.lanes == 0 and random.random() < 0.6:
            self.group[lane] = random.choice(live)
            self.next_slot[lane] = 0
            self.length[lane] = self.rounds(random.randint(1, cfg.max_degree)) * cfg.lanes
        group = self.group[lane]
        if group is None:
            return None
        slot = self.next_slot[lane]
        assert slot % cfg.lanes == (lane + phase) % cfg.lanes, "testbench left the phase rule"
        self.next_slot[lane] += 1
        if self.next_slot[lane] == self.length[lane]:
            self.group[lane] = None
        return group, slot


async def run_fetch(dut, cycles, policy):
    cfg = Config(dut)
    harness = Harness(dut, cfg)
    image = CoefficientImage(cfg)
    await harness.reset()
    await load_groups(harness, image, range(cfg.groups))

    half = cfg.groups // 2
    live = list(range(half))
    loading = list(range(half, cfg.groups))
    recent = deque([set(), set()], maxlen=3)  # groups read in this cycle and the two before
    pending = deque()
    seen = set()
    checked = 0
    writes = 0
    swap_at = 300

    for _ in range(cycles):
        # check the responses due in this cycle
        words = harness.responses()
        while pending and pending[0][0] == harness.cycle - COEF_LATENCY:
            _, lane, phase, expected = pending.popleft()
            assert words[lane] is not None, f"lane {lane} response unknown at cycle {harness.cycle}"
            assert words[lane] == expected, (
                f"cycle {harness.cycle} lane {lane} phase {phase}: got {words[lane]:#x}, "
                f"expected {expected:#x}")
            checked += 1

        # lane requests for slot k reach bank k mod LANES at row k / LANES
        requests = []
        reading = set()
        for lane in range(cfg.lanes):
            fetch = policy.slot(lane, harness.phase, live)
            if fetch is None:
                requests.append(None)
                continue
            group, slot = fetch
            requests.append(((slot // cfg.lanes) << cfg.group_w) | group)
            pending.append((harness.cycle, lane, harness.phase, image.read(group, slot)))
            seen.add((harness.phase, lane))
            reading.add(group)
        recent.append(reading)
        harness.drive_requests(requests)

        # Loader traffic goes only into groups that no lane has read in the last three cycles,
        # because a bank read trails its request by a cycle and a lane keeps its group for a
        # whole pixel. The live and loading sets swap now and then.
        swap_at -= 1
        if swap_at == 0:
            live, loading = loading, live
            swap_at = random.randrange(100, 400)
        writable = [group for group in loading if not any(group in cycle for cycle in recent)]
        if writable and random.random() < 0.6:
            group = random.choice(writable)
            slot = 2 * random.randrange(cfg.rows * cfg.lanes // 2)
            low = random.getrandbits(COEF_W)
            high = random.getrandbits(COEF_W)
            harness.coef_write(group, slot, low, high)
            image.write(group, slot, low, high)
            writes += 1
        else:
            harness.idle_write()
        await harness.step()

    harness.drive_requests([None] * cfg.lanes)
    harness.idle_write()
    for _ in range(COEF_LATENCY + 1):
        words = harness.responses()
        while pending and pending[0][0] == harness.cycle - COEF_LATENCY:
            _, lane, phase, expected = pending.popleft()
            assert words[lane] == expected, f"lane {lane} phase {phase}: drain mismatch"
            checked += 1
        await harness.step()

    assert not pending, f"{len(pending)} responses never checked"
    missing = [(phase, lane) for phase in range(cfg.lanes) for lane in range(cfg.lanes)
               if (phase, lane) not in seen]
    assert not missing, f"phase and lane pairs never exercised: {missing}"
    assert writes > cycles // 4, f"only {writes} loader writes ran beside the fetches"
    dut._log.info(f"LANES {cfg.lanes}: {checked} coefficient reads checked over {cycles} cycles, "
                  f"{writes} loader writes beside them")


async def run_map(dut, cycles):
    cfg = Config(dut)
    harness = Harness(dut, cfg)
    await harness.reset()

    image = [[0] * (cfg.map_words * 8) for _ in range(2)]
    for copy in range(2):
        for word in range(cfg.map_words):
            entries = [random.randrange(cfg.groups) for _ in range(8)]
            harness.map_write(copy, word, entries)
            image[copy][8 * word:8 * word + 8] = entries
            await harness.step()
    harness.idle_write()

    pending = deque()
    checked = 0
    active = 0
    mode_left = 200
    loading = True  # writes into the other copy while the active one is read

    for _ in range(cycles):
        group = dut.map_rsp_group_o.value
        if pending and pending[0][0] == harness.cycle - MAP_LATENCY:
            _, index, copy, expected = pending.popleft()
            assert group.is_resolvable, f"map response unknown at cycle {harness.cycle}"
            assert group.to_unsigned() == expected, (
                f"cycle {harness.cycle} index {index} copy {copy}: got {group.to_unsigned()}, "
                f"expected {expected}")
            checked += 1

        mode_left -= 1
        if mode_left == 0:
            loading = not loading
            if loading:
                active ^= 1
            mode_left = random.randrange(50, 300)

        if random.random() < 0.8:
            index = random.randrange(cfg.pixels_max)
            copy = active if loading else random.getrandbits(1)
            dut.map_req_valid_i.value = 1
            dut.map_req_index_i.value = index
            dut.map_req_copy_i.value = copy
            pending.append((harness.cycle, index, copy, image[copy][index]))
        else:
            dut.map_req_valid_i.value = 0
            dut.map_req_index_i.value = random.randrange(cfg.pixels_max)
            dut.map_req_copy_i.value = random.getrandbits(1)

        if loading and mode_left > 1 and random.random() < 0.5:
            word = random.randrange(cfg.map_words)
            entries = [random.randrange(cfg.groups) for _ in range(8)]
            harness.map_write(active ^ 1, word, entries)
            image[active ^ 1][8 * word:8 * word + 8] = entries
        else:
            harness.idle_write()
        await harness.step()

    dut.map_req_valid_i.value = 0
    harness.idle_write()
    for _ in range(MAP_LATENCY + 1):
        group = dut.map_rsp_group_o.value
        if pending and pending[0][0] == harness.cycle - MAP_LATENCY:
            _, index, copy, expected = pending.popleft()
            assert group.to_unsigned() == expected, f"index {index}: drain mismatch"
            checked += 1
        await harness.step()

    assert not pending, f"{len(pending)} map responses never checked"
    dut._log.info(f"{checked} map lookups checked over {cycles} cycles")


@cocotb.test()
async def test_fetch_every_phase(dut):
    """Random lane fetches on every phase while the loader writes other groups."""
    await run_fetch(dut, 6000, RandomLanes(Config(dut)))


@cocotb.test()
async def test_fetch_pixel_schedule(dut):
    """Lanes fetch whole pixels from their own phase, at random degrees, while the loader
    writes other groups."""
    await run_fetch(dut, 6000, PixelLanes(Config(dut)))


@cocotb.test()
async def test_map_lookup(dut):
    """Map lookups every cycle on one copy while the other is written, then on both."""
    await run_map(dut, 4000)
