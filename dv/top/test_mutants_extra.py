import cocotb

import calibration as cal
from drift_stimulus import DRIFT_ESTIMATE, DRIFT_OFFSET
from pmd_tb import (ACTIVE_DEGREE, ACTIVE_MODES, BUILD0, BUILD1, COUNTER_REGISTERS, ID, LOAD_STATUS,
                    LOADED, STAT_FLAG_COUNT, STAT_MAX, STAT_MIN, STAT_SUMMARY, STAT_VIEW, STATUS)
from test_loader import other_calibration, ready, views_until

BUILD2 = 0x00C
FLAG_WORDS = 7


@cocotb.test()
async def test_third_load_under_traffic(dut):
    """Two reloads under traffic, so that each epoch is the shadow once after carrying pixels."""
    tb, active, stream = await ready(dut, seed=31)
    tb.set_input_gaps(0.1, burst=5)
    tb.set_backpressure(0.1, burst=5)
    for _ in range(2):
        stream.view(256)

    for seed in (32, 33):
        following = other_calibration(tb, active, seed)
        commits = await tb.start_list(cal.table_list(following), following.params())
        await views_until(tb, stream, lambda: tb.commits_seen > commits)
        stream.calibration = following
        for _ in range(2):
            stream.view(256)
        status = await tb.wait_list_end()
        assert (status >> 8) & 0xF == 0, f"list with seed {seed} ended with error {(status >> 8) & 0xF}"
        active = following

    await tb.finish()


def read_only_registers(config):
    """Every offset that the register map gives as RO, one word a bin, material or flag."""
    single = [ID, BUILD0, BUILD1, BUILD2, STATUS, ACTIVE_DEGREE, ACTIVE_MODES, LOAD_STATUS, LOADED,
              *COUNTER_REGISTERS, STAT_VIEW, STAT_SUMMARY]
    flags = [STAT_FLAG_COUNT + 4 * f for f in range(FLAG_WORDS)]
    materials = [base + 4 * m for base in (STAT_MIN, STAT_MAX) for m in range(config.MATERIALS)]
    bins = [base + 4 * b for base in (DRIFT_OFFSET, DRIFT_ESTIMATE) for b in range(config.BINS)]
    return single + flags + materials + bins


@cocotb.test()
async def test_read_only_writes(dut):
    """Writes of every read-only register after traffic, which must each end with PSLVERR and
    leave the register as the model holds it."""
    tb, _, stream = await ready(dut, seed=41, ppv=64)
    for _ in range(2):
        stream.view(64)
    await tb.drain()

    registers = read_only_registers(tb.build)
    for pattern in (0xFFFFFFFF, 0x5A5A5A5A, 0x00000000):
        for address in registers:
            await tb.write(address, pattern, error=True)
    await tb.check_registers(registers)
    await tb.finish()
