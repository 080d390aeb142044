import cocotb

import calibration as cal
from pmd_tb import Stream, Testbench


async def ready(dut, seed, degree=1, timeout=2000):
    tb = Testbench(dut, seed=seed)
    await tb.start()
    calibration = cal.make(tb.config, seed, degree=degree, groups=2)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=timeout)
    await tb.calibrate(calibration)
    return tb, calibration, Stream(tb, calibration, seed)


@cocotb.test()
async def test_build_views(dut):
    """Back-to-back, gapped, truncated and overlong views under backpressure at this build."""
    tb, calibration, stream = await ready(dut, seed=41)
    for _ in range(2):
        stream.view(256)
    tb.set_input_gaps(0.2, burst=6)
    tb.set_backpressure(0.3, burst=10)
    stream.view(120)
    stream.view(256, pixels=stream.pixels(270))
    stream.view(256, flux=0)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_two_beat_headers(dut):
    """Back-to-back header beats end the pending header; a flux beat that never comes times out."""
    tb, calibration, stream = await ready(dut, seed=42, timeout=500)
    assert tb.two_beat_header, "this test needs a build below BINS 4"
    stream.view(256)
    tb.send_beat(stream.next_view, 1)  # ended by the next TUSER beat
    stream.next_view += 1
    stream.view(256)
    tb.send_beat(stream.next_view, 1)
    tb.send_beat(stream.next_view + 1, 1)  # two ended headers in a row
    stream.next_view += 2
    stream.view(256)
    await tb.wait_input_sent()
    await tb.cycles(1500)
    tb.send_beat(stream.next_view, 1)  # no flux beat: ended by the idle timeout
    stream.next_view += 1
    await tb.wait_input_sent()
    await tb.cycles(1500)
    stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_build_degree2(dut):
    tb, calibration, stream = await ready(dut, seed=43, degree=2)
    for _ in range(3):
        stream.view(256)
    await tb.finish()
