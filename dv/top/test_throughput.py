import os

import cocotb

import calibration as cal
from pmd_tb import Stream, Testbench

DEGREE = int(os.environ.get("PMD_THROUGHPUT_DEGREE", "3"))
TARGET_CYCLES_PER_PIXEL = 14


@cocotb.test()
async def test_throughput(dut):
    """Full views back to back with no stall, timed between the headers of views 2 and 3."""
    tb = Testbench(dut, seed=51, max_cycles=400_000)
    await tb.start()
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
    per_pixel = (headers[2] - headers[1]) / pixels
    trailers = tb.trailer_cycles[-3:]
    per_pixel_out = (trailers[1] - trailers[0]) / pixels
    rounds = config.rounds(DEGREE)
    specified = (max(rounds, config.BINS + 3) * pixels + 2) / pixels
    tb.log.info("degree %d: %.4f cycles a pixel between headers, %.4f between trailers "
                "(specified %.4f, target %d)", DEGREE, per_pixel, per_pixel_out, specified,
                TARGET_CYCLES_PER_PIXEL)
    record = os.environ.get("PMD_RUN_DIR")
    if record:
        with open(os.path.join(record, "throughput.txt"), "w") as handle:
            handle.write(f"degree {DEGREE} cycles_per_pixel {per_pixel:.4f} "
                         f"output_cycles_per_pixel {per_pixel_out:.4f}\n")
    assert per_pixel <= specified, f"{per_pixel:.4f} cycles a pixel, specified {specified:.4f}"
    assert per_pixel_out <= specified, f"{per_pixel_out:.4f} cycles a pixel at the output"
