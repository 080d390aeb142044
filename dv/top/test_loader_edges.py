import dataclasses

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import calibration as cal
from calibration import AIR, COEF, MAP, RATE, Descriptor
from pmd_tb import (ACTIVE_DEGREE, COMMIT_WINDOW, DESC_BASE_LO, DESC_COUNT, LOAD_BUSY,
                    LOAD_CTRL, LOAD_PENDING, LOAD_QUIESCE, LOAD_START, LOAD_STATUS, OUT_SHIFT,
                    PIXELS_PER_VIEW, STATUS, STATUS_HOLD, X_MAX, Stream, Testbench)
from test_concurrency import send_after, trailers
from test_errors import (ReadWatch, clear_load_events, error_fields, input_blocked, lost_list_end,
                         refused, views)
from test_loader import ERR_LIVE, ready
from test_protocol import Probe, list_reads, new_coefficients, select_list, shifted_air
from test_sweep import LANES16
from test_top import ApbProbe

Q20 = 1 << 20
FLAG_RANGE = 1 << 4
SUMMARY_NEW_CALIBRATION = 1 << 4


# HELPERS
def scattered_map(config, step, offset):
    """Every pixel on another group than its neighbour, eight different groups a map beat."""
    groups = config.GROUPS
    entries = [(step * p + (p // 64) + offset) % groups for p in range(config.PIXELS_MAX)]
    assert all(a != b for a, b in zip(entries, entries[1:]))
    return entries


def scattered_air(calibration, seed):
    """Air references moved by a different amount at every pixel and bin."""
    air = []
    for p, entry in enumerate(calibration.air):
        moved = []
        for b, value in enumerate(entry):
            delta = ((p * 37 + b * 53 + (p >> 6) * 11 + seed) * 2654435761 >> 9) % 257 - 128
            moved.append(min(max(value + delta, 0), 0xFFFF))
        air.append(moved)
    return air


def group_coefficients(config, group, out_shift):
    """A linear set of its own for each group: material m sums the bins b with b mod MATERIALS
    equal to m, with a gain and an offset that depend on the group."""
    g = config.slot_groups
    order = cal.monomials(config.BINS, 1)
    slots = [0] * (g * len(order))
    for p, node in enumerate(order):
        for m in range(config.MATERIALS):
            if node and node[0] % config.MATERIALS == m:
                slots[g * p + m] = Q20 + 2048 * group
            elif not node:
                slots[g * p + m] = (5 * group + 7 * m + 3) << out_shift
    return slots


def pixel_fields(tdata, materials):
    values = []
    for m in range(materials):
        value = (tdata >> (16 * m)) & 0xFFFF
        values.append(value - 0x10000 if value & 0x8000 else value)
    return values, (tdata >> (16 * materials)) & 0xFF


# TABLE READBACK, A GROUP A PIXEL
@cocotb.test()
async def test_map_groups_readback(dut):
    """Back-to-back bursts of a map that changes group at every pixel, read back in full views.

    A second list reloads AIR and MAP into the other copies with other patterns, so an entry
    lost in either copy keeps a value that the model does not expect.
    """
    swept = LANES16 if len(dut.s_axis_tdata) == 16 * LANES16.BINS else None
    tb = Testbench(dut, seed=301, max_cycles=900_000, config=swept)
    await tb.start()
    tb.set_read_latency(0)
    config = tb.config
    pixels = config.PIXELS_MAX

    first = cal.make(config, 301, degree=1, groups=4, bad_fraction=0.05)
    first.out_shift = [5] * config.MATERIALS
    first.coefficients = {g: group_coefficients(config, g, 5) for g in range(config.GROUPS)}
    first.groups = scattered_map(config, 37, 0)
    first.air = scattered_air(first, 1)
    await tb.configure(pixels_per_view=pixels, row_pixels=64, timeout=3000)
    await tb.calibrate(first)
    stream = Stream(tb, first, 301)
    stream.view(pixels)
    await tb.drain()

    # other copies, other patterns
    second = dataclasses.replace(first, groups=scattered_map(config, 21, 7),
                                 air=scattered_air(first, 2))
    images = second.images()
    await tb.load([Descriptor(MAP, images[MAP]), Descriptor(AIR, images[AIR])], second.params())
    stream.calibration = second
    second_view = min(pixels, 4096)
    await tb.write(PIXELS_PER_VIEW, second_view)
    stream.view(second_view)
    await tb.finish()
    tb.log.info("%d pixels read back with a group change at every map entry", pixels + second_view)


# VERIFY PASS ENDS AS A HEADER IS ACCEPTED
@cocotb.test()
async def test_quiesce_verify_end_at_header(dut):
    """Quiesced reloads of the live groups, each with a header swept across the verify end.

    A header accepted up to the end of the verify pass opens its view under the current epoch,
    and the write pass then waits until the view has left the block. A later header is held
    until the quiesced commit and opens its view under the new set.
    """
    ppv = 16
    tb, first, stream = await ready(dut, seed=302, groups=2, ppv=ppv, timeout=400)
    tb.set_read_latency(0)
    probe = Probe(tb)
    apb = ApbProbe(tb)
    sets = [new_coefficients(tb, first, 303), new_coefficients(tb, first, 304)]
    bases = [tb.place_list(cal.coef_descriptors(s)) for s in sets]
    stream.view(ppv)
    await tb.drain()

    async def prepare(index):
        await tb.write_params(sets[index].params())
        await select_list(tb, bases[index], len(cal.coef_descriptors(sets[index])))
        await tb.write(LOAD_CTRL, LOAD_QUIESCE)
        await tb.cycles(20)
        await FallingEdge(dut.clk_i)

    async def quiesced_start():
        await apb.write(LOAD_CTRL, LOAD_START | LOAD_QUIESCE)
        apb.idle()
        return max(cycle for cycle, address, _ in tb.write_log if address == LOAD_CTRL)

    # START to write pass with no view in the block
    await prepare(0)
    commits = tb.commits_seen
    start = await quiesced_start()
    await tb.wait_commit(commits)
    await tb.wait_list_end()
    reads = list_reads(tb, bases[0], start)
    assert len(reads) == 2, f"{len(reads)} reads of the list base, expected a verify and a write pass"
    latency = reads[1] - start
    tb.log.info("quiesced list: verify pass read at %+d, write pass read at %+d from START",
                reads[0] - start, latency)
    stream.calibration = sets[0]
    for _ in range(2):
        stream.view(ppv)
    await tb.drain()

    outcomes = []
    for round_index, edge in enumerate(range(latency - 16, latency + 4)):
        index = (round_index + 1) % 2
        await prepare(index)
        commits = tb.commits_seen
        pixels_before = len(tb.pixel_cycles)
        round_begin = tb.cycle
        number = stream.next_view
        stream.next_view += 1
        beats = tb.header_beats(number, stream.flux_ref)
        beats += [(tb.pixel_word(counts), 0) for counts in stream.pixels(ppv)]
        sender = cocotb.start_soon(send_after(tb, max(0, edge - 1), beats))
        start = await quiesced_start()
        await sender
        await tb.wait_commit(commits, limit=20_000)
        await tb.wait_input_sent()
        await tb.wait_list_end()
        stream.calibration = sets[index]
        await tb.drain()

        await FallingEdge(dut.clk_i)
        shift = tb.cycle - probe.cycle  # the probe counts edges from its own start
        header = next(c for c in tb.header_cycles if c > start)
        presented = min([c + shift for c in probe.header_waits if c + shift > round_begin] + [header])
        commit = tb.commit_cycles[-1]
        write_pass = list_reads(tb, bases[index], start)[1]
        last_pixel = tb.pixel_cycles[pixels_before + ppv - 1]
        new_set = bool(trailers(tb)[number][1] & SUMMARY_NEW_CALIBRATION)
        held = header >= commit - COMMIT_WINDOW
        offset = presented - start
        tb.log.info("header presented at %+d, accepted at %+d, write pass at %+d, last pixel out "
                    "at %+d, commit at %+d: %s", offset, header - start, write_pass - start,
                    last_pixel - start, commit - start, "held" if held else "taken")
        if held:
            assert new_set, f"header presented at {offset:+d} was held, but its view has the old set"
            assert header > write_pass, f"header presented at {offset:+d} accepted during the hold"
        else:
            assert not new_set, f"header presented at {offset:+d} was taken, but its view has the new set"
            assert write_pass > last_pixel, \
                f"header presented at {offset:+d}: write pass at {write_pass - start:+d} before " \
                f"the view's last pixel left at {last_pixel - start:+d}"
        outcomes.append((offset, held, header - start))

        # the view after it is the first of the new set only when the header was taken
        following = stream.next_view
        stream.view(ppv)
        await tb.drain()
        assert bool(trailers(tb)[following][1] & SUMMARY_NEW_CALIBRATION) == (not held), \
            f"header presented at {offset:+d}: NEW_CALIBRATION on the view after it"

    outcomes.sort()
    tb.log.info("header offset, held, accepted: %s", outcomes)
    held_flags = [held for _, held, _ in outcomes]
    assert held_flags == sorted(held_flags), "taken and held headers interleave across the sweep"
    taken = [offset for offset, held, _ in outcomes if not held]
    holding = [offset for offset, held, _ in outcomes if held]
    assert taken and holding, "the sweep did not reach both sides of the verify end"
    assert min(holding) == max(taken) + 1, \
        f"the sweep skipped cycles at the verify end ({max(taken):+d} taken, {min(holding):+d} held)"
    stream.view(ppv)
    await tb.finish()


# LIVE AFTER LOST
@cocotb.test()
async def test_live_after_lost(dut):
    """After a quiesced list ends with LOST, normal lists that name a live group are refused."""
    tb, first, stream = await ready(dut, seed=305, groups=2, ppv=128, timeout=2000)
    await views(tb, stream)
    live = cal.groups_of(first)

    # LOST: the last COEF image changes once the write pass reads the list again
    following = new_coefficients(tb, first, 306)
    descriptors = [shifted_air(tb, first, 90)] + cal.coef_descriptors(following, per_group=True)
    base = tb.place_list(descriptors)
    target = descriptors[-1]
    changed = bytearray(target.image)
    changed[len(changed) // 2 + 1] ^= 0x01
    watch = ReadWatch(tb, base, 2, lambda: tb.ram.write(target.address, bytes(changed)))
    await clear_load_events(tb)
    await tb.start_list(descriptors, following.params(), quiesce=True, base=base)
    await lost_list_end(tb, len(descriptors) - 1)
    assert watch.cycle is not None, "the write pass never read the list again"
    tb.ram.write(target.address, target.image)
    await tb.check_registers([STATUS, ACTIVE_DEGREE])

    # a live group alone, before the end-of-list checks
    group = live[-1]
    await refused(tb, [Descriptor(COEF, following.coef_image(group, 1), group, 1)],
                  following.params(), ERR_LIVE, 0)

    # a full list that reloads the live groups with the same map
    full = cal.table_list(following)
    await refused(tb, full, following.params(), ERR_LIVE, 4)

    # a new map on free groups does not free the groups of the active map
    free = [g for g in range(tb.config.GROUPS) if g not in live][:2]
    moved = dataclasses.replace(following, groups=[free[0] if g == live[0] else free[1]
                                                   for g in following.groups],
                                coefficients={free[0]: following.coefficients[live[0]],
                                              free[1]: following.coefficients[live[1]]})
    mixed = cal.table_list(moved) + [Descriptor(COEF, following.coef_image(live[0], 1), live[0], 1)]
    await refused(tb, mixed, moved.params(), ERR_LIVE, len(mixed) - 1)
    await tb.check_registers([STATUS, ACTIVE_DEGREE, LOAD_STATUS])
    stream.view(128)
    await input_blocked(tb, 1000)

    # a quiesced full list reloads the live groups and commits
    commits = await tb.start_list(full, following.params(), quiesce=True)
    await tb.wait_commit(commits)
    status = await tb.wait_list_end()
    assert error_fields(status) == (0, 0), f"LOAD_STATUS 0x{status:08x}"
    await tb.check_registers([STATUS, ACTIVE_DEGREE])
    stream.calibration = following
    await tb.wait_input_sent()
    stream.view(128)
    await tb.finish()


# STAGING WRITES BETWEEN START AND THE FIRST DESCRIPTOR READ
class StagingRound:
    """Which of a train of register writes a list used, decoded from the port and the output."""

    def __init__(self, tb, stream, reference, baseline, bases):
        self.tb = tb
        self.stream = stream
        self.reference = reference  # median of each material over a view at the baseline set
        self.baseline = baseline
        self.bases = bases  # list read with the old and with the new DESC_BASE_LO
        self.apb = ApbProbe(tb)

    def train(self):
        """(address, old value, new value) of the writes, each of a field that can be decoded."""
        shifts = self.baseline["out_shift"]
        moved = [s + 4 if s <= 11 else s - 4 for s in shifts]
        writes = [(DESC_BASE_LO, self.bases[0], self.bases[1]),
                  (OUT_SHIFT, shifts[0], moved[0]), (X_MAX, 0xFFFF, 0)]
        writes += [(OUT_SHIFT + 4 * m, shifts[m], moved[m]) for m in range(1, len(shifts))]
        return writes

    def decode(self, writes, start, beats):
        """True for every write that the list used."""
        tb = self.tb
        materials = tb.config.MATERIALS
        fields = [pixel_fields(tdata, materials) for tdata, tlast in beats if not tlast]
        used = []
        for address, _, _ in writes:
            if address == DESC_BASE_LO:
                used.append(bool(list_reads(tb, self.bases[1], start)))
                assert used[-1] != bool(list_reads(tb, self.bases[0], start)), \
                    "both lists or neither was read"
            elif address == X_MAX:
                ranged = sum(1 for _, flags in fields if flags & FLAG_RANGE)
                used.append(ranged > len(fields) // 2)
            else:
                m = (address - OUT_SHIFT) // 4
                values = sorted(abs(v[m]) for v, _ in fields)
                median = max(1, values[len(values) // 2])
                used.append(abs(median / self.reference[m] - 1) > 0.5)
        return used

    async def run(self, delay, held):
        """One round; the list takes the train at delay cycles after its START.

        With held set, the START waits behind an AIR list that is still running.
        """
        tb, stream = self.tb, self.stream
        ppv = 64
        await tb.load([], self.baseline)
        await select_list(tb, self.bases[0])
        writes = self.train()
        tb.hold_events = True
        commits = tb.commits_seen
        after = tb.cycle
        if held:
            air_list = tb.place_list([shifted_air(tb, stream.calibration, 40)])
            await tb.write(DESC_BASE_LO, air_list)
            await tb.write(LOAD_CTRL, LOAD_START)
            while not list_reads(tb, air_list, after):
                await RisingEdge(tb.dut.clk_i)
            await tb.write(DESC_BASE_LO, self.bases[0])
        starts = len(tb.write_log)
        if held:
            await tb.write(LOAD_CTRL, LOAD_START)
            for address, _, new in writes:
                await tb.write(address, new)
        else:
            # back-to-back accesses put the first write three edges after the START edge
            await FallingEdge(tb.dut.clk_i)
            await self.apb.write(LOAD_CTRL, LOAD_START)
            if delay:
                await self.apb.idle_cycles(delay)
            for address, _, new in writes:
                await self.apb.write(address, new)
            self.apb.idle()
        await tb.cycles(2)
        start = next(cycle for cycle, address, _ in tb.write_log[starts:] if address == LOAD_CTRL)
        addresses = {address for address, _, _ in writes}
        train_cycles = [cycle for cycle, address, _ in tb.write_log
                        if cycle > start and address in addresses][:len(writes)]
        await tb.wait_commit(commits + int(held), limit=50_000)
        await tb.wait_list_end()
        commit = tb.commit_cycles[-1]
        stream.view(ppv)
        await tb.wait_input_sent()
        while sum(1 for event in tb.events if event[1] == "out" and event[0] > commit) < ppv:
            await RisingEdge(tb.dut.clk_i)
        beats = [event[2] for event in tb.events if event[1] == "out" and event[0] > commit]
        lists = [base for base in self.bases if list_reads(tb, base, start)]
        first_read = min(list_reads(tb, lists[0], start))
        used = self.decode(writes, start, beats[:ppv])
        cut = used.count(True)
        offsets = [cycle - start for cycle in train_cycles]
        tb.log.info("%s START, train at %s from START, first descriptor read at %+d: used %s",
                    "held" if held else "free", offsets, first_read - start,
                    "".join("n" if u else "o" for u in used))
        assert used == [True] * cut + [False] * (len(used) - cut), \
            f"the list took a mix of the writes at {offsets}: {used}"
        late = [offset for offset, u in zip(offsets, used) if u and offset + start >= first_read]
        assert not late, f"writes at {late} after the first descriptor read were used"
        self.reorder(writes, start, cut, held)
        tb.hold_events = False
        await tb.drain()
        await tb.check_registers([X_MAX, DESC_BASE_LO, DESC_COUNT])
        return offsets, first_read - start, cut

    def reorder(self, writes, start, cut, held):
        """Tell the model where the list took its values: before the first cut writes.

        The model captures a free START at its write and a held one at the commit of the list
        before it, so the writes are moved to that side of the capture and stamped with its
        cycle.
        """
        events = self.tb.events
        train = [event for event in events if event[1] == "write" and event[0] > start
                 and event[2][0] in [address for address, _, _ in writes]][:len(writes)]
        for event in train:
            events.remove(event)
        if held:
            anchor = next(i for i, event in enumerate(events) if event[1] == "commit" and event[0] > start)
        else:
            anchor = next(i for i, event in enumerate(events) if event[1] == "write" and event[0] == start
                          and event[2][0] == LOAD_CTRL)
        cycle = events[anchor][0]
        for event in reversed(train[cut:]):
            events.insert(anchor + 1, (cycle, "write", event[2]))
        for event in reversed(train[:cut]):
            events.insert(anchor, (cycle, "write", event[2]))


@cocotb.test()
async def test_staging_writes_before_first_read(dut):
    """Register writes swept across the capture of a free START, and written during a held one."""
    ppv = 64
    tb = Testbench(dut, seed=307, max_cycles=600_000)
    await tb.start()
    tb.set_read_latency(0)
    calibration = cal.make(tb.config, 307, degree=1, groups=2)

    # a large constant term keeps every material far from 0, so its OUT_SHIFT shows
    for slots in calibration.coefficients.values():
        root = len(slots) - tb.config.slot_groups
        for m, shift in enumerate(calibration.out_shift):
            slots[root + m] = min(slots[root + m] + min(1000 << shift, 1 << 22), (1 << 23) - 1)
    await tb.configure(pixels_per_view=ppv, row_pixels=64, timeout=600)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, 307)
    baseline = dict(calibration.params(), x_max=0xFFFF)
    await tb.load([], baseline)

    stream.view(ppv)
    await tb.drain()
    pixels = [pixel_fields(tdata, tb.config.MATERIALS)[0] for tdata, tlast in tb.output_log[-ppv - 1:]
              if not tlast]
    reference = [max(1, sorted(abs(v[m]) for v in pixels)[len(pixels) // 2])
                 for m in range(tb.config.MATERIALS)]
    tb.log.info("medians of the baseline view: %s", reference)
    rate = Descriptor(RATE, calibration.images()[RATE])
    bases = [tb.place_list([rate]), tb.place_list([Descriptor(RATE, rate.image)])]
    rounds = StagingRound(tb, stream, reference, baseline, bases)

    cuts = set()
    inside = 0
    for delay in range(8):
        offsets, first_read, cut = await rounds.run(delay, held=False)
        cuts.add(cut)
        inside += offsets[0] < first_read
    assert inside, "no write of the free sweep fell between START and the first descriptor read"
    offsets, first_read, held_cut = await rounds.run(0, held=True)
    assert offsets[-1] < first_read
    tb.log.info("free START cuts %s (%d rounds with a write in the window), held START cut %d",
                sorted(cuts), inside, held_cut)
    stream.view(ppv)
    await tb.finish()


# START AND LOAD_STATUS BACK TO BACK
def compared(tb, address, bit, since):
    """(first access cycle, value of the bit) of the reads since a cycle that the model compared
    at that bit."""
    return [(cycle, data & bit) for cycle, read_address, data, expected in tb.compared_reads
            if cycle > since and read_address == address and expected.mask & bit]


@cocotb.test()
async def test_start_status_back_to_back(dut):
    """LOAD_STATUS read in the cycle after the START write completes, and one cycle later.

    BUSY must read 1 in both, as it rises at the edge after the one that completes the write.
    Lists that read nothing are polled from there in three phases, so that one read of a
    quiesced list meets its cycle of PENDING, and a quiesced RATE list is polled through its
    write pass, where STATUS.HOLD reads 1.
    """
    tb, calibration, stream = await ready(dut, seed=311)
    tb.set_read_latency(0)
    empty = tb.place_list([])
    rate = tb.place_list([Descriptor(RATE, calibration.images()[RATE])])

    async def start(base, count, quiesce, gap):
        await tb.write(DESC_BASE_LO, base)
        await tb.write(DESC_COUNT, count)
        since = tb.cycle
        await tb.write(LOAD_CTRL, LOAD_START | (LOAD_QUIESCE if quiesce else 0))
        if gap:
            await tb.cycles(gap)
        return since

    def start_edge(since):
        return next(cycle for cycle, address, _ in tb.write_log
                    if cycle > since and address == LOAD_CTRL)

    async def settle():
        await tb.cycles(40)
        tb.flush_events()

    # BUSY is compared at the first read of every round but a late one after a list that reads
    # nothing, which may have ended by then
    pending_seen = []
    rounds = [(empty, 0, False, 0), (rate, 1, False, 0), (rate, 1, False, 1),
              (empty, 0, True, 0), (empty, 0, True, 1), (empty, 0, True, 2)]
    for base, count, quiesce, gap in rounds:
        since = await start(base, count, quiesce, gap)
        for _ in range(8):
            await tb.read(LOAD_STATUS)
        await settle()
        write = start_edge(since)
        busy = compared(tb, LOAD_STATUS, LOAD_BUSY, write)
        tb.log.info("%s list of %d, START at %d: BUSY %s", "quiesced" if quiesce else "normal",
                    count, write, " ".join(f"{cycle - write}:{bit}" for cycle, bit in busy))
        if count or not gap:
            assert busy and busy[0][0] == write + 2 + gap, \
                f"the first read after the START at {write} was not compared at its BUSY bit"
            assert busy[0][1], f"BUSY read 0 in cycle {busy[0][0]}, {gap} idle after the START"
        if count:
            await tb.wait_list_end()
        pending = [cycle - write for cycle, bit in compared(tb, LOAD_STATUS, LOAD_PENDING, write)
                   if bit]
        tb.log.info("PENDING compared as 1 at %s", pending)
        if quiesce:
            pending_seen += pending
    assert pending_seen, "no read met the cycle of PENDING of a quiesced list"

    since = await start(rate, 1, True, 0)
    for _ in range(60):
        await tb.read(STATUS)
        if not await tb.read(LOAD_STATUS) & LOAD_BUSY:
            break
    await settle()
    write = start_edge(since)
    held = [cycle for cycle, bit in compared(tb, STATUS, STATUS_HOLD, write) if bit]
    tb.log.info("quiesced RATE list, START at %d: HOLD compared as 1 at %s", write,
                [cycle - write for cycle in held])
    assert held, "no read of STATUS was compared while the hold was certain"
    assert not await tb.read(LOAD_STATUS) & LOAD_BUSY
    stream.view(256)
    await tb.finish()
