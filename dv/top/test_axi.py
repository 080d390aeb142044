import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import calibration as cal
from axi_memory import DECERR, SLVERR, AxiMemory
from pmd_tb import IRQ_COMMIT_DONE, IRQ_ENABLE, IRQ_STATUS, LOAD_STATUS, STATUS, Stream, Testbench
from test_loader import other_calibration

ERR_AXI = 1
BURST_BEATS = 16


def memory_of(seed):
    return lambda dut, size: AxiMemory(dut, size, seed=seed)


async def started(dut, seed, max_cycles=600_000):
    tb = Testbench(dut, seed=seed, max_cycles=max_cycles, memory=memory_of(seed))
    await tb.start()
    return tb


def inject(tb, address, response):
    """Mark one beat for the model and the memory alike."""
    tb.error_beats.add(address & ~7)
    tb.ram.inject_error(address, response)


@cocotb.test()
async def test_four_bursts_outstanding(dut):
    """A full load from a slow memory keeps four bursts in service, then the views are exact."""
    tb = await started(dut, 81)
    tb.ram.set_read_latency(0.1, burst=3, latency=(60, 160))
    calibration = cal.make(tb.config, 81, groups=2)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.calibrate(calibration)
    full_bursts = sum(1 for _, _, length in tb.ram.accept_log if length == BURST_BEATS - 1)
    tb.log.info("%d bursts (%d of 16 beats), at most %d in service", tb.ram.accepted, full_bursts,
                tb.ram.most_outstanding)
    assert tb.ram.most_outstanding == 4, f"at most {tb.ram.most_outstanding} bursts outstanding"
    assert tb.ram.completed == tb.ram.accepted
    tb.ram.set_read_latency(0.3, burst=6, latency=(2, 12))
    stream = Stream(tb, calibration, 81)
    for _ in range(2):
        stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_axi_error_mid_table(dut):
    """SLVERR in the middle of AIR and DECERR in the middle of MAP, with bursts outstanding, abort."""
    tb = await started(dut, 82)
    first = cal.make(tb.config, 82, groups=2)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.calibrate(first)
    stream = Stream(tb, first, 82)
    stream.view(256)
    tb.ram.set_read_latency(0.1, burst=3, latency=(30, 90))

    second = other_calibration(tb, first, 83)
    commits = tb.commits_seen
    for index, response in ((1, SLVERR), (3, DECERR)):
        descriptors = cal.table_list(second)
        base = tb.place_list(descriptors)
        target = descriptors[index]
        beats = len(target.image) // 8
        inject(tb, target.address + 8 * (beats // 2), response)
        sent = tb.ram.error_beats_sent
        await tb.start_list(descriptors, second.params(), base=base)
        status = await tb.wait_list_end()
        assert (status >> 8) & 0xF == ERR_AXI and (status >> 16) & 0xFF == index, \
            f"LOAD_STATUS 0x{status:08x} after an error response in descriptor {index}"
        assert tb.ram.error_beats_sent > sent, "the error beat was never sent"
        in_service = tb.ram.error_outstanding[sent]
        tb.log.info("error response in descriptor %d with %d bursts in service", index, in_service)
        assert in_service >= 2, f"only {in_service} burst in service at the error beat"
        await tb.check_registers([IRQ_STATUS, STATUS])
        await tb.cycles(500)
        assert tb.ram.outstanding == 0, "bursts still in service after the abort"
        stream.view(256)
    assert tb.ram.most_outstanding >= 3
    assert tb.commits_seen == commits, "an aborted list committed"

    # a clean list after the aborts finds no stale beat
    await tb.load(cal.table_list(second), second.params())
    stream.calibration = second
    for _ in range(2):
        stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_reset_bursts_outstanding(dut):
    """Reset with four 16-beat bursts outstanding; memory is reset too, and a new load is exact."""
    tb = await started(dut, 84)
    tb.check_first_rready = True
    tb.ram.set_read_latency(0.0, latency=(400, 600))
    calibration = cal.make(tb.config, 84, groups=2)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.start_list(cal.table_list(calibration), calibration.params())

    for _ in range(20_000):
        await RisingEdge(dut.clk_i)
        lengths = [burst.length for burst in tb.ram.bursts]
        if len(lengths) == 4 and all(length == BURST_BEATS - 1 for length in lengths):
            break
    else:
        raise AssertionError(f"four 16-beat bursts never outstanding ({tb.ram.most_outstanding} at most)")

    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(12):
        await RisingEdge(dut.clk_i)
        assert str(dut.m_axi_rready.value) == "0", "RREADY high in reset"
        assert str(dut.m_axi_arvalid.value) == "0", "ARVALID high in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await tb.wait_out_of_reset()
    assert tb.ram.outstanding == 0
    await tb.write(IRQ_ENABLE, IRQ_COMMIT_DONE)
    await tb.check_registers([LOAD_STATUS, STATUS, IRQ_STATUS])

    tb.ram.set_read_latency(0.2, burst=4, latency=(20, 80))
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, 84)
    for _ in range(2):
        stream.view(256)
    await tb.finish()
