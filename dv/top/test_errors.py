import dataclasses
import zlib

import cocotb
from cocotb.triggers import RisingEdge

import calibration as cal
from axi_memory import DECERR, SLVERR, AxiMemory
from calibration import AIR, BAD, COEF, MAP, RATE, Descriptor
from pmd_tb import (IRQ_LOAD_DONE, IRQ_LOAD_ERROR, IRQ_STATUS, LOAD_BUSY, LOAD_PENDING,
                    LOAD_STATUS, STATUS, STATUS_CALIBRATED, VIEW_CLOSE_TIMEOUT, Stream, Testbench,
                    TestbenchError)
from test_loader import other_calibration

ERR_AXI = 1
ERR_CRC = 2
ERR_TYPE = 3
ERR_ALIGN = 4
ERR_GROUP = 6
ERR_INVALID = 8
ERR_INCOMPLETE = 9
ERR_MAP_ENTRY = 10
ERR_LOST = 11

STATUS_VIEW_ACTIVE = 1 << 2
STATUS_HOLD = 1 << 4
PPV = 128


# HELPERS
async def started(dut, seed, memory=None, max_cycles=600_000, timeout=2000):
    tb = Testbench(dut, seed=seed, max_cycles=max_cycles, memory=memory)
    await tb.start()
    await tb.configure(pixels_per_view=PPV, row_pixels=64, timeout=timeout)
    return tb


def error_fields(status):
    return (status >> 8) & 0xF, (status >> 16) & 0xFF


def shifted_air(tb, calibration, delta):
    air = [[min(value + delta, 0xFFFF) for value in entry] for entry in calibration.air]
    return Descriptor(AIR, cal.pmd_cal.air_image(tb.config, air))


def other_params(calibration, step=1):
    """The set's parameters with every OUT_SHIFT moved, so a wrong commit shows in the output."""
    params = calibration.params()
    params["out_shift"] = [(s + step) % 16 for s in params["out_shift"]]
    return params


def single_group(calibration, group):
    """The set with every pixel on one group, which gets the set's first fitted coefficients."""
    fitted = calibration.coefficients[cal.groups_of(calibration)[0]]
    return dataclasses.replace(calibration, groups=[group] * calibration.cfg.PIXELS_MAX,
                               coefficients={group: fitted})


def coef_bytes(calibration, count):
    """A COEF image of count groups, each a copy of the set's first group."""
    return calibration.coef_image(cal.groups_of(calibration)[0], 1) * count


async def clear_load_events(tb):
    await tb.write(IRQ_STATUS, IRQ_LOAD_DONE | IRQ_LOAD_ERROR)


async def refused(tb, descriptors, params, code, index, base=None, quiesce=False):
    """A list that must abort with code at index and leave the active set and epoch alone."""
    await clear_load_events(tb)
    commits = tb.commits_seen
    await tb.start_list(descriptors, params, quiesce=quiesce, base=base)
    status = await tb.wait_list_end()
    assert error_fields(status) == (code, index), \
        f"LOAD_STATUS 0x{status:08x}, expected error {code} at index {index}"
    events = await tb.read(IRQ_STATUS)
    assert events & IRQ_LOAD_ERROR, f"IRQ_STATUS 0x{events:02x} without LOAD_ERROR"
    assert not events & IRQ_LOAD_DONE, f"IRQ_STATUS 0x{events:02x} with LOAD_DONE"
    await tb.cycles(64)
    status = await tb.read(LOAD_STATUS)
    assert not status & (LOAD_BUSY | LOAD_PENDING), f"LOAD_STATUS 0x{status:08x} after the abort"
    await tb.read(STATUS)
    assert tb.commits_seen == commits, "an aborted list committed"
    await clear_load_events(tb)


async def accepted(tb, descriptors, params):
    await clear_load_events(tb)
    commits = tb.commits_seen
    status = await tb.load(descriptors, params)
    assert error_fields(status) == (0, 0), f"LOAD_STATUS 0x{status:08x}"
    assert tb.commits_seen == commits + 1
    events = await tb.read(IRQ_STATUS)
    assert events & IRQ_LOAD_DONE and not events & IRQ_LOAD_ERROR, f"IRQ_STATUS 0x{events:02x}"
    await clear_load_events(tb)


async def views(tb, stream, count=1):
    """Views that the model checks, drained so that the next list starts with none in flight."""
    for _ in range(count):
        stream.view(PPV)
    await tb.drain()


# TYPE
@cocotb.test()
async def test_type_errors(dut):
    """Type above 5 and each reserved field of word 0, before and after the first commit."""
    tb = await started(dut, 101)
    first = cal.make(tb.config, 101, degree=1)
    images = first.images()
    bad_type = Descriptor(6, images[BAD])
    await refused(tb, [Descriptor(RATE, images[RATE]), Descriptor(AIR, images[AIR]), bad_type,
                       Descriptor(MAP, images[MAP])], first.params(), ERR_TYPE, 2)
    await tb.calibrate(first)
    stream = Stream(tb, first, 101)
    await views(tb, stream)

    params = other_params(first)
    cases = [Descriptor(kind, images[RATE]) for kind in (6, 7)]
    cases += [Descriptor(RATE, images[RATE], word0_extra=1 << bit) for bit in (3, 7, 24, 31)]
    cases += [Descriptor(COEF, first.coef_image(cal.groups_of(first)[0], 1), 40, 1,
                         word0_extra=0x10)]
    for case in cases:
        await refused(tb, [shifted_air(tb, first, 250), case], params, ERR_TYPE, 1)
        await views(tb, stream)

    # first and count are ignored outside COEF
    await accepted(tb, [Descriptor(AIR, shifted_air(tb, first, 250).image, 200, 99)], params)
    await views(tb, stream, 2)
    await tb.finish()


# ALIGN
@cocotb.test()
async def test_align_errors(dut):
    """A source address off the 8-byte grid, and a list base off the 32-byte grid."""
    tb = await started(dut, 102)
    first = cal.make(tb.config, 102, degree=1)
    descriptors = cal.table_list(first)
    base = tb.place_list(descriptors)
    await refused(tb, descriptors, first.params(), ERR_ALIGN, 0, base=base + 16)
    await tb.calibrate(first)
    stream = Stream(tb, first, 102)
    await views(tb, stream)

    params = other_params(first)
    images = first.images()
    air = shifted_air(tb, first, 300)
    for kind, offset in ((RATE, 4), (BAD, 1), (MAP, 7)):
        misplaced = Descriptor(kind, images[kind])
        misplaced.address = tb.place(images[kind]) + offset
        await refused(tb, [air, misplaced], params, ERR_ALIGN, 1)
        await views(tb, stream)
    free = other_calibration(tb, first, 103)
    group = cal.groups_of(free)[0]
    misplaced = Descriptor(COEF, free.coef_image(group, 1), group, 1)
    misplaced.address = tb.place(misplaced.image) + 2
    await refused(tb, [misplaced], params, ERR_ALIGN, 0)
    await views(tb, stream)

    for offset in (8, 4, 1):
        base = tb.place_list([air, Descriptor(BAD, images[BAD])])
        await refused(tb, [air, Descriptor(BAD, images[BAD])], params, ERR_ALIGN, 0,
                      base=base + offset)
        await views(tb, stream)

    # a list base off the grid is no error when there is no descriptor
    await clear_load_events(tb)
    commits = await tb.start_list([], params, base=tb.allocate(64, 32) + 12)
    status = await tb.wait_list_end()
    assert error_fields(status) == (0, 0), f"LOAD_STATUS 0x{status:08x}"
    await tb.wait_commit(commits)
    await views(tb, stream)

    await accepted(tb, [air, Descriptor(BAD, images[BAD])], first.params())
    await views(tb, stream, 2)
    await tb.finish()


# CRC
@cocotb.test()
async def test_crc_errors(dut):
    """A wrong expected CRC in each table kind, and a corrupted image with the right CRC field."""
    tb = await started(dut, 104)
    first = cal.make(tb.config, 104, degree=1, groups=2)
    descriptors = cal.table_list(first)
    descriptors[3] = Descriptor(MAP, descriptors[3].image, crc=zlib.crc32(descriptors[3].image) ^ 1)
    await refused(tb, descriptors, first.params(), ERR_CRC, 3)
    await tb.calibrate(first)
    stream = Stream(tb, first, 104)
    await views(tb, stream)

    params = other_params(first, 2)
    images = first.images()
    air = shifted_air(tb, first, -200)
    free = other_calibration(tb, first, 105)
    group = cal.groups_of(free)[0]
    coef_image = free.coef_image(group, 1)
    corrupted = bytearray(images[BAD])
    corrupted[len(corrupted) // 2] ^= 0x10
    cases = [
        ([Descriptor(RATE, images[RATE], crc=0)], 0),
        ([Descriptor(AIR, air.image, crc=zlib.crc32(air.image) ^ 0x80000000)], 0),
        ([air, Descriptor(BAD, bytes(corrupted), crc=zlib.crc32(images[BAD]))], 1),
        ([air, Descriptor(MAP, free.images()[MAP], crc=zlib.crc32(images[MAP]))], 1),
        ([air, Descriptor(COEF, coef_image, group, 1, crc=zlib.crc32(coef_image) ^ 0xFFFF)], 1),
    ]
    for case, index in cases:
        await refused(tb, case, params, ERR_CRC, index)
        await views(tb, stream)

    # the group of the refused COEF is loaded again with the rest of a new set
    await accepted(tb, cal.table_list(free), free.params())
    stream.calibration = free
    await views(tb, stream, 2)
    await tb.finish()


# GROUP
@cocotb.test()
async def test_group_errors(dut):
    """COEF with no group, and groups past the last one; the last group itself loads."""
    tb = await started(dut, 106)
    groups = tb.config.GROUPS
    first = single_group(cal.make(tb.config, 106, degree=1), 5)
    descriptors = cal.table_list(first)
    descriptors[4] = Descriptor(COEF, coef_bytes(first, 1), 5, 0)
    await refused(tb, descriptors, first.params(), ERR_GROUP, 4)
    await tb.calibrate(first)
    stream = Stream(tb, first, 106)
    await views(tb, stream)

    params = other_params(first)
    air = shifted_air(tb, first, 150)
    for first_group, count in ((9, 0), (groups - 4, 5), (groups - 1, 2), (groups, 1),
                               (255, 1), (1, groups)):
        image = coef_bytes(first, max(count, 1))
        await refused(tb, [air, Descriptor(COEF, image, first_group, count)], params, ERR_GROUP, 1)
        await views(tb, stream)

    last = single_group(first, groups - 1)
    await accepted(tb, [air, Descriptor(MAP, last.images()[MAP]),
                        Descriptor(COEF, last.coef_image(groups - 1, 1), groups - 1, 1)], params)
    await views(tb, stream, 2)
    await tb.finish()


# INVALID
@cocotb.test()
async def test_invalid_errors(dut):
    """Maps that name a group not valid at the captured degree, normal and quiesced."""
    tb = await started(dut, 107)
    first = cal.make(tb.config, 107, degree=1, groups=2)
    live = cal.groups_of(first)
    never = next(g for g in range(tb.config.GROUPS) if g not in live)

    # before the first commit: a map naming a group never loaded
    await refused(tb, cal.table_list(first, coef_groups=live[:1]), first.params(), ERR_INVALID, 5)
    await tb.calibrate(first)
    stream = Stream(tb, first, 107)
    await views(tb, stream)

    # the degree changes and the live groups are kept
    degree2 = dict(first.params(), degree=2)
    await refused(tb, [shifted_air(tb, first, 100)], degree2, ERR_INVALID, 1)
    await views(tb, stream)

    # a map naming a group that was never loaded
    await refused(tb, [Descriptor(MAP, single_group(first, never).images()[MAP])], first.params(),
                  ERR_INVALID, 1)
    await views(tb, stream)

    # a new group at degree 2 beside a live group still at degree 1
    fresh = other_calibration(tb, first, 108, degree=2)
    group = cal.groups_of(fresh)[0]
    mixed = list(first.groups)
    mixed[: len(mixed) // 2] = [group] * (len(mixed) // 2)
    mixed_map = Descriptor(MAP, cal.pmd_cal.map_image(tb.config, mixed))
    await refused(tb, [mixed_map, Descriptor(COEF, fresh.coef_image(group, 1), group, 1)],
                  dict(fresh.params(), degree=2), ERR_INVALID, 2)
    await views(tb, stream)

    # a quiesced reload of one live group at degree 2 fails its verify pass
    reload = dataclasses.replace(first, degree=2, out_shift=list(fresh.out_shift),
                                 coefficients={g: fresh.coefficients[group] for g in live})
    await refused(tb, [Descriptor(COEF, reload.coef_image(live[0], 1), live[0], 1)],
                  dict(fresh.params(), degree=2), ERR_INVALID, 1, quiesce=True)
    status = await tb.read(STATUS)
    assert not status & STATUS_HOLD
    await views(tb, stream)

    # both live groups reloaded at degree 2 commit
    commits = await tb.start_list(cal.coef_descriptors(reload), reload.params(), quiesce=True)
    await tb.wait_commit(commits)
    status = await tb.wait_list_end()
    assert error_fields(status) == (0, 0), f"LOAD_STATUS 0x{status:08x}"
    stream.calibration = reload
    await views(tb, stream, 2)
    await tb.finish()


# MAP_ENTRY
@cocotb.test()
async def test_map_entry_errors(dut):
    """A MAP byte at or above GROUPS, alone and together with a wrong CRC."""
    tb = await started(dut, 109)
    groups = tb.config.GROUPS
    pixels = tb.config.PIXELS_MAX
    first = cal.make(tb.config, 109, degree=1)

    def bad_map(entries):
        image = bytearray(first.images()[MAP])
        for pixel, value in entries:
            image[pixel] = value
        return bytes(image)

    descriptors = cal.table_list(first)
    descriptors[3] = Descriptor(MAP, bad_map([(0, groups)]))
    await refused(tb, descriptors, first.params(), ERR_MAP_ENTRY, 3)
    await tb.calibrate(first)
    stream = Stream(tb, first, 109)
    await views(tb, stream)

    params = other_params(first)
    air = shifted_air(tb, first, 120)
    cases = [
        Descriptor(MAP, bad_map([(1000, groups)])),
        Descriptor(MAP, bad_map([(pixels - 1, 0xFF)])),
        Descriptor(MAP, bad_map([(77, 0x80)]), crc=0x12345678),
    ]
    for case in cases:
        await refused(tb, [air, case], params, ERR_MAP_ENTRY, 1)
        await views(tb, stream)

    await accepted(tb, [air, Descriptor(MAP, first.images()[MAP])], params)
    await views(tb, stream, 2)
    await tb.finish()


# AXI ON A DESCRIPTOR
def memory_of(seed):
    return lambda dut, size: AxiMemory(dut, size, seed=seed)


def inject(tb, address, response):
    tb.error_beats.add(address & ~7)
    tb.ram.inject_error(address, response)


@cocotb.test()
async def test_axi_descriptor_errors(dut):
    """Error responses on descriptor beats, the ignored words included."""
    tb = await started(dut, 110, memory=memory_of(110))
    first = cal.make(tb.config, 110, degree=1)
    descriptors = cal.table_list(first)
    base = tb.place_list(descriptors)
    inject(tb, base + 32 * 2, SLVERR)
    await refused(tb, descriptors, first.params(), ERR_AXI, 2, base=base)
    await tb.calibrate(first)
    stream = Stream(tb, first, 110)
    await views(tb, stream)

    params = other_params(first)
    images = first.images()
    for index, beat, response in ((0, 0, DECERR), (1, 1, SLVERR), (1, 2, DECERR), (1, 3, SLVERR)):
        descriptors = [shifted_air(tb, first, 80), Descriptor(BAD, images[BAD])]
        base = tb.place_list(descriptors)
        inject(tb, base + 32 * index + 8 * beat, response)
        await refused(tb, descriptors, params, ERR_AXI, index, base=base)
        await views(tb, stream)

    await accepted(tb, [shifted_air(tb, first, 80), Descriptor(BAD, images[BAD])], params)
    await views(tb, stream, 2)
    await tb.finish()


# LOST
class ReadWatch:
    """Counts AR handshakes at one address and runs an action at the chosen one."""

    def __init__(self, tb, address, occurrence, action):
        self.tb = tb
        self.address = address
        self.occurrence = occurrence
        self.action = action
        self.seen = 0
        self.cycle = None
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while self.seen < self.occurrence:
            await RisingEdge(dut.clk_i)
            if str(dut.m_axi_arvalid.value) == "1" and str(dut.m_axi_arready.value) == "1" \
                    and int(dut.m_axi_araddr.value) == self.address:
                self.seen += 1
        self.cycle = self.tb.cycle
        self.action()


async def lost_list_end(tb, code_index):
    """Wait for a quiesced list whose write pass fails, and report the failure to the model."""
    for _ in range(20_000):
        status = await tb.read(LOAD_STATUS, check=False)
        if not status & LOAD_BUSY:
            break
        await tb.cycles(8)
    else:
        raise TestbenchError("the quiesced list never ended")
    await tb.cycles(4)
    tb.flush_events()
    tb.model.load_end_observed()
    status = await tb.read(LOAD_STATUS)
    assert error_fields(status) == (ERR_LOST, code_index), f"LOAD_STATUS 0x{status:08x}"
    events = await tb.read(IRQ_STATUS)
    assert events & IRQ_LOAD_ERROR and not events & IRQ_LOAD_DONE, f"IRQ_STATUS 0x{events:02x}"
    status = await tb.read(STATUS)
    assert not status & STATUS_CALIBRATED, f"STATUS 0x{status:02x} after LOST"
    assert not status & STATUS_HOLD, f"STATUS 0x{status:02x}: hold kept after LOST"
    await clear_load_events(tb)


async def input_blocked(tb, cycles=2000):
    beats = tb.input_beats
    for _ in range(cycles):
        await RisingEdge(tb.dut.clk_i)
        assert str(tb.dut.s_axis_tready.value) == "0", "input accepted with the set lost"
    assert tb.input_beats == beats


async def recover(tb, first, seed):
    """After LOST: a partial list is INCOMPLETE, then a full list with free groups commits."""
    second = other_calibration(tb, first, seed)
    await refused(tb, [shifted_air(tb, second, 50)], second.params(), ERR_INCOMPLETE, 1)
    await input_blocked(tb, 500)
    await accepted(tb, cal.table_list(second), second.params())
    return second


@cocotb.test()
async def test_lost_at_second_pass(dut):
    """A COEF image byte changes once the write pass has started reading the list again."""
    tb = await started(dut, 111)
    first = cal.make(tb.config, 111, degree=1, groups=2)
    await tb.calibrate(first)
    stream = Stream(tb, first, 111)
    await views(tb, stream)

    replacement = cal.make(tb.config, 112, degree=1, groups=1)
    fitted = replacement.coefficients[cal.groups_of(replacement)[0]]
    following = dataclasses.replace(first, coefficients={g: fitted for g in cal.groups_of(first)},
                                    out_shift=list(replacement.out_shift))
    descriptors = [shifted_air(tb, first, 90)] + cal.coef_descriptors(following, per_group=True)
    base = tb.place_list(descriptors)
    target = descriptors[-1]
    changed = bytearray(target.image)
    changed[len(changed) // 2 + 1] ^= 0x01

    def change():
        tb.ram.write(target.address, bytes(changed))

    watch = ReadWatch(tb, base, 2, change)
    await clear_load_events(tb)
    await tb.start_list(descriptors, following.params(), quiesce=True, base=base)
    await lost_list_end(tb, len(descriptors) - 1)
    assert watch.cycle is not None, "the write pass never read the list again"
    tb.log.info("image changed at cycle %d, when the write pass read the list base", watch.cycle)
    assert tb.commits_seen == 1

    stream.view(PPV)
    await input_blocked(tb)
    second = await recover(tb, first, 113)
    stream.calibration = second
    await views(tb, stream, 2)
    await tb.finish()


@cocotb.test()
async def test_lost_during_hold(dut):
    """A descriptor changes during the hold; the waiting header stays held after LOST."""
    ppv = 16
    tb = Testbench(dut, seed=114, max_cycles=600_000)
    await tb.start()
    await tb.configure(pixels_per_view=ppv, row_pixels=64, timeout=50_000)
    first = cal.make(tb.config, 114, degree=1, groups=2)
    await tb.calibrate(first)
    stream = Stream(tb, first, 114)
    stream.view(ppv)
    while tb.output_beats < ppv:
        await RisingEdge(dut.clk_i)

    # view N stays in flight behind the stalled output
    tb.sink.pause = True
    stream.view(ppv)
    await tb.wait_input_sent()
    replacement = cal.make(tb.config, 115, degree=1, groups=1)
    fitted = replacement.coefficients[cal.groups_of(replacement)[0]]
    following = dataclasses.replace(first, coefficients={g: fitted for g in cal.groups_of(first)})
    descriptors = [Descriptor(RATE, first.images()[RATE])] + cal.coef_descriptors(following)
    base = tb.place_list(descriptors)
    await clear_load_events(tb)
    await tb.start_list(descriptors, following.params(), quiesce=True, base=base)
    for _ in range(5000):
        status = await tb.read(STATUS, check=False)
        if status & STATUS_HOLD:
            break
        await tb.cycles(8)
    else:
        raise TestbenchError("the quiesced list never reached its hold")

    # descriptor 0 names another length in the write pass
    word1 = (len(descriptors[0].image) + 8).to_bytes(4, "little")
    tb.ram.write(base + 4, word1)
    stream.view(ppv)
    await tb.cycles(500)
    assert tb.commits_seen == 1
    tb.sink.pause = False
    await lost_list_end(tb, 0)
    await input_blocked(tb)

    second = await recover(tb, first, 116)
    stream.calibration = second
    await tb.wait_input_sent()
    stream.view(ppv)
    await tb.finish()


# QUIESCED EMPTY LIST
async def set_timeout(tb, cycles):
    await tb.write(VIEW_CLOSE_TIMEOUT, cycles)
    tb.view_timeout = cycles


@cocotb.test()
async def test_quiesced_empty_list(dut):
    """A quiesced list of no descriptors is INCOMPLETE first, then commits parameters alone."""
    tb = await started(dut, 117)
    first = cal.make(tb.config, 117, degree=1)
    await refused(tb, [], first.params(), ERR_INCOMPLETE, 0, quiesce=True)
    await tb.calibrate(first)
    stream = Stream(tb, first, 117)
    await views(tb, stream)

    # the hold waits for a view that is still receiving pixels
    await set_timeout(tb, 30_000)
    pixels = stream.pixels(PPV)
    stream.view(PPV, pixels=pixels[:60])
    await tb.wait_input_sent()
    await clear_load_events(tb)
    commits = await tb.start_list([], other_params(first), quiesce=True)
    for _ in range(2000):
        status = await tb.read(STATUS, check=False)
        if status & STATUS_HOLD:
            break
        await tb.cycles(8)
    else:
        raise TestbenchError("the quiesced list never reached its hold")
    assert status & STATUS_VIEW_ACTIVE, f"STATUS 0x{status:02x}: the view is not active"
    await tb.cycles(1000)
    assert tb.commits_seen == commits, "quiesced commit while a view was active"
    for counts in pixels[60:]:
        tb.send_beat(tb.pixel_word(counts), 0)
    await tb.wait_commit(commits)
    status = await tb.wait_list_end()
    assert error_fields(status) == (0, 0), f"LOAD_STATUS 0x{status:08x}"
    events = await tb.read(IRQ_STATUS)
    assert events & IRQ_LOAD_DONE and not events & IRQ_LOAD_ERROR, f"IRQ_STATUS 0x{events:02x}"
    await clear_load_events(tb)
    await set_timeout(tb, 2000)
    await views(tb, stream, 2)

    # with no view active, and a list base off the grid
    commits = await tb.start_list([], other_params(first, 3), quiesce=True,
                                  base=tb.allocate(64, 32) + 20)
    await tb.wait_commit(commits)
    status = await tb.wait_list_end()
    assert error_fields(status) == (0, 0), f"LOAD_STATUS 0x{status:08x}"
    await views(tb, stream, 2)
    await tb.finish()
