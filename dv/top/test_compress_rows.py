import cocotb

from compress_stimulus import compress_bench
from test_compress import conclude

# (PIXELS_PER_VIEW, ROW_PIXELS) of views whose rows after the first hold one pixel
ONE_PIXEL_ROWS = ((17, 16), (12, 1), (33, 4))


async def one_pixel_run(bench, pixel_sets, compressed):
    tb = bench.tb
    numbers = []
    for (ppv, row), pixels in zip(ONE_PIXEL_ROWS, pixel_sets):
        await bench.set_view(ppv, row)
        numbers.append(bench.send(pixels, compressed=compressed))
        await tb.drain()
    return numbers


@cocotb.test()
async def test_one_pixel_rows(dut):
    """A last row of one pixel and views in rows of one pixel, with compression and then without.
    Each compressed view must decode to its plain twin."""
    bench = await compress_bench(dut, 1131, ppv=17, row=16, timeout=500)
    bench.tb.set_backpressure(0.3, burst=8)
    pixel_sets = [bench.scenes.phantom(ppv) for ppv, _ in ONE_PIXEL_ROWS]
    first = await one_pixel_run(bench, pixel_sets, True)
    await bench.commit(0)
    second = await one_pixel_run(bench, pixel_sets, False)
    await conclude(bench, least=len(first), twins=zip(first, second))
