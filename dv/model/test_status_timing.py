import zlib

from pmd_cal import AIR, BAD, MAP, RATE, ListBuilder
from pmd_model import Memory, Model
from pmd_model.loader import ERR_AXI, ERR_CRC, ERR_LOST, ERR_TYPE, Params, run_list
from pmd_model.timing import END_DELAY
from test_model import (CFG, CTRL, DATA, DESC, DESC_COUNT, DESC_LO, LOAD_CTRL, LOAD_STATUS,
                        STATUS, calibration, header, program)

BUSY, PENDING, HOLDING = 1 << 0, 1 << 1, 1 << 2
HOLD = 1 << 4
VIEW_ACTIVE = 1 << 2
RATE_BEATS = 4 + 512 // 8  # descriptor and image of a RATE list
START, QUIESCED_START = 1, 3


# HELPERS
def bits(model, edge, address=LOAD_STATUS, fields=(BUSY, PENDING, HOLDING)):
    """Each field of a read whose first access cycle is ``edge``: 0 or 1, None if not predicted."""
    model.clock(edge)
    read = model.apb_read(address)
    return tuple(int(bool(read.data & field)) if read.mask & field else None for field in fields)


def write(model, edge, address, value):
    model.clock(edge)
    assert not model.apb_write(address, value)


def deliver(model, edge, beats, burst=16, gap=0):
    """Bursts of up to ``burst`` beats, each AR at ``edge`` or gap edges after the burst before
    and its beats on the edges after it. Returns the edge of the last beat."""
    while beats:
        count = min(burst, beats)
        model.clock(edge)
        model.read_burst(count)
        for beat in range(count):
            edge += 1
            model.clock(edge)
            model.read_beat(beat == count - 1)
        beats -= count
        edge += 1 + gap
    return edge - 1 - gap


def calibrated_model():
    """A model calibrated by a list whose beats and commit are reported at their edges."""
    cal = calibration()
    memory = Memory()
    model = Model(CFG, memory.read, resp_error=memory.resp_error)
    model.clock(10)
    program(model, cal, cal.place(memory, DESC, DATA))
    last = deliver(model, 20, model.lists[-1][1].beats)
    model.clock(last + 3)
    model.commit_observed()
    assert model.calibrated
    return model, memory, cal


def rate_list(memory, cal, base=DESC + 0x800, data=DATA + 0x200000, crc=None):
    builder = ListBuilder(memory, base, data)
    image = cal.images()[RATE]
    source = builder.add(RATE, image, crc=crc)
    return builder, source


def start(model, edge, base, count, control=START):
    write(model, edge - 6, DESC_LO, base)
    write(model, edge - 3, DESC_COUNT, count)
    write(model, edge, LOAD_CTRL, control)


# FIXED EDGES
def test_busy_rises_at_the_edge_after_the_start_write():
    model, _, _ = calibrated_model()
    start(model, 1000, DESC, 0)
    assert bits(model, 1001) == (0, 0, 0)  # the START edge itself is not seen
    assert bits(model, 1002) == (1, 0, 0)


def test_empty_list_ends_within_the_capture_window():
    model, _, _ = calibrated_model()
    start(model, 1000, DESC, 0)
    assert bits(model, 1003) == (None, None, 0)
    late = 1000 + 1 + END_DELAY  # the block captures at the START edge or the one after
    assert bits(model, late) == (None, None, 0)
    assert bits(model, late + 1) == (0, 1, 0)

    # reads of the commit's cycle come before it, as they see the edge before
    assert bits(model, late + 3) == (0, 1, 0)
    model.commit_observed()
    assert bits(model, late + 4) == (0, 0, 0)


# WINDOWS FROM THE READ BEATS
def test_list_end_waits_for_its_beats():
    model, memory, cal = calibrated_model()
    builder, _ = rate_list(memory, cal)
    start(model, 1000, builder.desc_base, builder.count)
    assert model.lists[-1][1].beats == RATE_BEATS

    # a gap longer than the window between the descriptor and the image does not end the list
    last = deliver(model, 1010, 4)
    assert bits(model, last + 3 * END_DELAY) == (1, 0, 0)
    last = deliver(model, last + 3 * END_DELAY, RATE_BEATS - 4)
    assert bits(model, last) == (1, 0, 0)
    assert bits(model, last + 1) == (None, None, 0)
    assert bits(model, last + END_DELAY) == (None, None, 0)
    assert bits(model, last + END_DELAY + 1) == (0, 1, 0)


def test_bursts_drained_after_an_error_hold_busy():
    model, memory, cal = calibrated_model()
    builder, source = rate_list(memory, cal)
    memory.error_beats.add(source + 8 * 2)
    start(model, 1000, builder.desc_base, builder.count)
    assert (model.load_result.code, model.lists[-1][1].beats) == (ERR_AXI, 4 + 3)

    # the erroring beat arrives in the first burst, while a second burst is still out
    model.clock(1010)
    model.read_burst(4)
    model.clock(1011)
    model.read_burst(16)
    model.clock(1012)
    model.read_burst(16)
    for edge in range(1013, 1017):
        model.clock(edge)
        model.read_beat(edge == 1016)
    for edge in range(1017, 1033):
        model.clock(edge)
        model.read_beat(edge == 1032)
    assert bits(model, 1033) == (1, 0, 0)  # a burst is still out
    for edge in range(1040, 1056):
        model.clock(edge)
        model.read_beat(edge == 1055)
    assert bits(model, 1056) == (None, 0, 0)
    assert bits(model, 1055 + END_DELAY + 1) == (0, 0, 0)


def test_start_held_behind_a_pending_commit():
    model, memory, cal = calibrated_model()
    first, _ = rate_list(memory, cal)
    second, _ = rate_list(memory, cal, base=DESC + 0xC00, data=DATA + 0x300000)
    start(model, 1000, first.desc_base, first.count)
    last = deliver(model, 1010, RATE_BEATS)
    start(model, last + 2, second.desc_base, second.count)
    assert model.request
    assert bits(model, last + END_DELAY + 1) == (1, 1, 0)

    # the second list is captured at the commit and reads its own beats
    commit = last + END_DELAY + 5
    model.clock(commit)
    model.commit_observed()
    assert not model.request
    assert bits(model, commit + 1) == (1, 0, 0)
    end = deliver(model, commit + 6, RATE_BEATS)
    assert bits(model, end) == (1, 0, 0)
    assert bits(model, end + END_DELAY + 1) == (0, 1, 0)


# QUIESCED LISTS
def test_quiesced_commit_fixes_the_last_edges():
    model, _, _ = calibrated_model()
    start(model, 1000, DESC, 0, QUIESCED_START)
    assert bits(model, 1002) == (1, 0, None)
    commit = 1011
    model.commit_seen(commit)
    assert bits(model, commit - 1) == (1, 0, None)
    assert bits(model, commit) == (0, 1, 0)  # one cycle of PENDING, the hold released
    assert bits(model, commit, STATUS, (HOLD,)) == (0,)
    model.commit_observed()
    assert bits(model, commit + 1) == (0, 0, 0)


def test_quiesced_end_unknown_without_the_commit_edge():
    model, _, _ = calibrated_model()
    start(model, 1000, DESC, 0, QUIESCED_START)
    assert bits(model, 1002) == (1, 0, None)
    assert bits(model, 1003) == (None, None, None)
    assert bits(model, 1100) == (None, None, None)


def test_hold_from_the_verify_pass_to_the_commit():
    model, memory, cal = calibrated_model()
    builder, _ = rate_list(memory, cal)
    start(model, 1000, builder.desc_base, builder.count, QUIESCED_START)
    verify = deliver(model, 1010, RATE_BEATS - 1)
    assert bits(model, verify + 1, STATUS, (HOLD,)) == (0,)
    verify = deliver(model, verify + 1, 1)
    assert bits(model, verify, STATUS, (HOLD,)) == (0,)
    assert bits(model, verify + 1, STATUS, (HOLD,)) == (None,)

    # the hold is set before the write pass issues its first read
    write_pass = verify + 40
    model.clock(write_pass)
    model.read_burst(16)
    assert bits(model, write_pass) == (1, 0, None)
    assert bits(model, write_pass + 1) == (1, 0, 1)
    assert bits(model, write_pass + 1, STATUS, (HOLD,)) == (1,)
    for edge in range(write_pass + 1, write_pass + 17):
        model.clock(edge)
        model.read_beat(edge == write_pass + 16)
    last = deliver(model, write_pass + 17, RATE_BEATS - 16)
    assert bits(model, last + 1) == (None, None, None)
    commit = last + 5
    model.commit_seen(commit)
    assert bits(model, commit - 1) == (1, 0, 1)
    assert bits(model, commit) == (0, 1, 0)
    model.commit_observed()
    assert bits(model, commit + 1) == (0, 0, 0)


def test_lost_write_pass_ends_within_its_beats():
    model, memory, cal = calibrated_model()
    builder, source = rate_list(memory, cal)
    start(model, 1000, builder.desc_base, builder.count, QUIESCED_START)
    verify = deliver(model, 1010, RATE_BEATS)

    # memory changes between the passes, so the write pass fails on the image's third beat
    memory.error_beats.add(source + 8 * 2)
    last = deliver(model, verify + 20, RATE_BEATS)
    assert bits(model, verify + 22) == (1, 0, 1)
    assert bits(model, last + 1) == (None, 0, None)
    assert bits(model, last + END_DELAY + 1) == (0, 0, 0)
    model.clock(last + END_DELAY + 2)
    model.load_end_observed()
    assert model.load_result.code == ERR_LOST
    assert bits(model, last + END_DELAY + 3) == (0, 0, 0)


# STATUS
def test_view_active_in_the_cycle_of_the_header():
    model, _, _ = calibrated_model()
    write(model, 1000, CTRL, 1)
    model.clock(1005)
    read = model.apb_read(STATUS, header=True)
    assert read.mask & VIEW_ACTIVE and read.data & VIEW_ACTIVE
    model.stream_beat(header(1), 1)
    assert bits(model, 1006, STATUS, (VIEW_ACTIVE,)) == (1,)


def test_status_bits_outside_the_fields_read_zero():
    model, _, _ = calibrated_model()
    model.clock(1000)
    assert model.apb_read(STATUS).mask == 0xFFFFFFFF
    assert model.apb_read(LOAD_STATUS).mask == 0xFFFFFFFF


def test_loader_bits_need_edges():
    cal = calibration()
    memory = Memory()
    model = Model(CFG, memory.read, resp_error=memory.resp_error)
    program(model, cal, cal.place(memory, DESC, DATA))
    assert model.apb_read(LOAD_STATUS).mask & (BUSY | PENDING | HOLDING) == 0
    assert model.apb_read(STATUS).mask & HOLD == 0


# BEATS THAT AN OUTCOME NEEDS
def list_beats(memory, builder, cal, calibrated=True):
    model = Model(CFG, memory.read, resp_error=memory.resp_error)
    return run_list(CFG, model.tables, memory.read, memory.resp_error, builder.desc_base,
                    builder.count, Params(degree=cal.degree), model.records[0], calibrated,
                    False, True)


def test_beats_of_a_good_list():
    cal = calibration()
    memory = Memory()
    builder = cal.place(memory, DESC, DATA)
    result = list_beats(memory, builder, cal, calibrated=False)
    lengths = [int.from_bytes(entry[4:8], "little") for entry in builder.entries]
    assert result.ok and len(lengths) > 4
    assert result.beats == sum(4 + length // 8 for length in lengths)


def test_beats_up_to_the_deciding_beat():
    cal = calibration()
    images = cal.images()

    memory = Memory()
    builder = ListBuilder(memory, DESC, DATA)
    builder.add(RATE, images[RATE], crc=zlib.crc32(images[RATE]) ^ 1)
    result = list_beats(memory, builder, cal)
    assert (result.code, result.beats) == (ERR_CRC, RATE_BEATS)

    memory = Memory()
    builder = ListBuilder(memory, DESC, DATA)
    builder.add(RATE, images[RATE])
    builder.add(AIR, images[AIR])
    memory.error_beats.add(DESC + 32 + 8)  # the second beat of the second descriptor
    result = list_beats(memory, builder, cal)
    assert (result.code, result.index, result.beats) == (ERR_AXI, 1, RATE_BEATS + 2)

    memory = Memory()
    builder = ListBuilder(memory, DESC, DATA)
    builder.add(BAD, images[BAD])
    builder.add_raw(bytes([6]) + bytes(31))
    result = list_beats(memory, builder, cal)
    assert (result.code, result.index, result.beats) == (ERR_TYPE, 1, 4 + len(images[BAD]) // 8 + 4)

    memory = Memory()
    builder = ListBuilder(memory, DESC + 8, DATA)
    builder.add(MAP, images[MAP])
    assert list_beats(memory, builder, cal).beats == 0
