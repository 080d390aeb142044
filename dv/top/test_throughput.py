import os

import cocotb

import calibration as cal
from pmd_model import Config
from pmd_tb import BUILD0, BUILD1, Stream, Testbench

DEGREE = int(os.environ.get("PMD_THROUGHPUT_DEGREE", "3"))

# requirement at the default build and degree 3, no output stall
TARGET_CYCLES_PER_PIXEL = 14
TARGET_DEGREE = 3


def front_end_cycles(config, modes=0):
    """F, the front end's cycles a pixel: every mode off, or some mode in effect."""
    return 3 * config.BINS if modes else max(config.BINS + 2, 5)


def specified_view_cycles(config, degree, pixels, front_end=None):
    """Upper bound on the cycles of one view from the specification's pipeline figures, with the
    front end's cycles a pixel F of every mode off unless given."""
    if front_end is None:
        front_end = front_end_cycles(config)
    pixel = max(config.rounds(degree), front_end)
    first_pixel = max(config.rounds(degree), front_end + 2)
    return (pixels - 1) * pixel + first_pixel


@cocotb.test()
async def test_throughput(dut):
    """Full views back to back with no stall, timed over view 2 at the input and the output."""
    tb = Testbench(dut, seed=51, max_cycles=400_000)
    await tb.start()
    await tb.check_registers([BUILD0, BUILD1])
    config = tb.config
    pixels = config.PIXELS_MAX
    calibration = cal.make(config, 51, degree=DEGREE, groups=4)
    await tb.configure(pixels_per_view=pixels, row_pixels=64, timeout=4000)
    await tb.calibrate(calibration)
    stream = Stream(tb, calibration, 51)
    stream.view(pixels)
    stream.view(pixels)
    stream.view(16)
    await tb.finish()

    headers = tb.header_cycles[-3:]
    trailers = tb.trailer_cycles[-3:]
    cycles_in = headers[2] - headers[1]
    cycles_out = trailers[1] - trailers[0]
    limit = specified_view_cycles(config, DEGREE, pixels)
    requirement = config == Config() and DEGREE == TARGET_DEGREE
    if requirement:
        limit = min(limit, TARGET_CYCLES_PER_PIXEL * pixels)
    tb.log.info("degree %d: %.4f cycles a pixel between headers, %.4f between trailers "
                "(limit %.4f, %s)", DEGREE, cycles_in / pixels, cycles_out / pixels, limit / pixels,
                "requirement" if requirement else "specification")
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "throughput.txt"), "w") as handle:
            handle.write(f"degree {DEGREE} cycles_per_pixel {cycles_in / pixels:.4f} "
                         f"output_cycles_per_pixel {cycles_out / pixels:.4f} "
                         f"limit {limit / pixels:.4f}\n")
    assert cycles_in <= limit, f"{cycles_in / pixels:.4f} cycles a pixel at the input, limit {limit / pixels:.4f}"
    assert cycles_out <= limit, f"{cycles_out / pixels:.4f} cycles a pixel at the output, limit {limit / pixels:.4f}"
