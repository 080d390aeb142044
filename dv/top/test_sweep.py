import cocotb

import calibration as cal
from pmd_model import Config
from pmd_tb import BUILD0, BUILD1, ID, Stream, Testbench

LANES4 = Config(BINS=3, LANES=4, MAX_DEGREE=2, PIXELS_MAX=256)
LANES16 = Config(BINS=5, LANES=16, MAX_DEGREE=4, PIXELS_MAX=16384, ROW_MAX=256)


async def ready(dut, config, seed, degree, ppv=256, groups=2, timeout=2000, max_cycles=400_000):
    """Reset, check the build registers against the build's configuration and commit a set."""
    tb = Testbench(dut, seed=seed, max_cycles=max_cycles, config=config)
    await tb.start()
    await tb.check_registers([ID, BUILD0, BUILD1])
    calibration = cal.make(config, seed, degree=degree, groups=groups)
    await tb.configure(pixels_per_view=ppv, row_pixels=64, timeout=timeout)
    await tb.calibrate(calibration)
    return tb, calibration, Stream(tb, calibration, seed)


async def views(tb, stream, ppv):
    """Back-to-back, gapped, truncated and overlong views under backpressure."""
    for _ in range(2):
        stream.view(ppv)
    tb.set_input_gaps(0.2, burst=6)
    tb.set_backpressure(0.3, burst=10)
    stream.view(ppv // 2)
    stream.view(ppv, pixels=stream.pixels(ppv + 9))
    stream.view(ppv, flux=0)
    stream.view(ppv)
    await tb.finish()


@cocotb.test()
async def test_lanes4_views(dut):
    tb, calibration, stream = await ready(dut, LANES4, seed=71, degree=1)
    await views(tb, stream, 256)


@cocotb.test()
async def test_lanes4_degree2(dut):
    tb, calibration, stream = await ready(dut, LANES4, seed=72, degree=2, groups=4)
    for _ in range(3):
        stream.view(256)
    await tb.finish()


@cocotb.test()
async def test_lanes4_table_bursts(dut):
    """Back-to-back bursts at BINS 3, whose AIR entries fill part of a beat, read back in full."""
    config = LANES4
    tb = Testbench(dut, seed=75, config=config)
    await tb.start()
    tb.set_read_latency(0)
    calibration = cal.make(config, 75, bad_fraction=0.05)
    calibration.coefficients = {g: cal.identity_coefficients(config, 1)
                                for g in calibration.coefficients}
    calibration.out_shift = [4] * config.MATERIALS
    await tb.configure(pixels_per_view=config.PIXELS_MAX, row_pixels=64, timeout=3000)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, 75)
    stream.view(config.PIXELS_MAX)
    await tb.finish()


@cocotb.test()
async def test_lanes16_views(dut):
    tb, calibration, stream = await ready(dut, LANES16, seed=73, degree=1)
    await views(tb, stream, 256)


@cocotb.test()
async def test_lanes16_degree4(dut):
    """Degree 4 over two views of 1,024 pixels and a short one.

    A full view of PIXELS_MAX pixels at degree 4 takes about 400,000 cycles and several
    minutes of simulation, so the views here are shorter.
    """
    ppv = 1024
    tb, calibration, stream = await ready(dut, LANES16, seed=74, degree=4, groups=4, ppv=ppv,
                                          timeout=4000, max_cycles=600_000)
    for _ in range(2):
        stream.view(ppv)
    stream.view(100)
    await tb.finish()


SMALL = Config(PIXELS_MAX=256, GROUPS=8)


@cocotb.test()
async def test_small_images(dut):
    """At 256 pixels and 8 groups the BAD image is four beats, so images of fewer than 16 beats
    start on a 4 KB page and each must be read as one short burst."""
    tb = Testbench(dut, seed=77, config=SMALL)
    await tb.start()
    await tb.check_registers([ID, BUILD0, BUILD1])
    tb.image_align = 4096
    calibration = cal.make(SMALL, 77, degree=3, groups=8)
    await tb.configure(pixels_per_view=256, row_pixels=64, timeout=2000)
    await tb.calibrate(calibration)
    await views(tb, Stream(tb, calibration, 77), 256)
