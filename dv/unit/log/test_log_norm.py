"""Log and normalization stage with the bad-pixel replacer, against a model written from the formulas."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from test_log import log_q20

SEED = 7
BINS = 4  # taken from the DUT at reset
SEQ_W = 4  # taken from the DUT at reset
VIEW_PIXELS = 40
TABLE_AIR = 1
FLAG_REPLACED = 2
FLAG_UNREPLACEABLE = 3
FLAG_PADDED = 5


def rnd(v, s):
    return (v + (1 << (s - 1))) >> s


def line_model(view, pixel, air, flux_ref):
    norm = log_q20(max(view["flux"], 1)) - log_q20(flux_ref)
    xs = []
    for b in range(BINS):
        if pixel["starved"][b]:
            xs.append(0xFFFF)
            continue
        v = (air[pixel["index"]][b] << 8) - log_q20(pixel["count"][b]) + norm
        xs.append(min(max(rnd(v, 8), 0), 0xFFFF))
    return xs


def badpix_model(pixels, xs, bad):
    """pixels: list of one view's pixels; xs: their line values. Returns (x, flags) per pixel."""
    result = []
    left = None
    for k, p in enumerate(pixels):
        flags = p["flags"]
        x = xs[k]
        padded = (flags >> FLAG_PADDED) & 1
        is_bad = bad[p["index"]] and not padded
        if is_bad:
            right = None
            if not p["row_end"]:
                q = pixels[k + 1]
                if not bad[q["index"]] and not (q["flags"] >> FLAG_PADDED) & 1:
                    right = xs[k + 1]
            if left is not None and right is not None:
                x = [(a + b + 1) >> 1 for a, b in zip(left, right)]
            elif left is not None:
                x = left
            elif right is not None:
                x = right
            flags |= (1 << FLAG_REPLACED) if (left is not None or right is not None) else (1 << FLAG_UNREPLACEABLE)
        result.append((list(x), flags))
        if p["row_end"]:
            left = None
        elif not bad[p["index"]] and not padded:
            left = xs[k]
    return result


def make_views(rng, count, max_ppv):
    views = []
    for _ in range(count):
        ppv = rng.randint(1, max_ppv)
        row = rng.randint(1, 9)
        pads = rng.choice([0, 0, 0, rng.randint(1, ppv)])
        flux = rng.choice([0, 1, rng.randint(1, 1 << 32) - 1, rng.randint(1, 5000)])
        view = {"epoch": rng.randint(0, 1), "flux": flux, "pixels": []}
        for p in range(ppv):
            padded = p >= ppv - pads
            counts, starved = [], []
            for _b in range(BINS):
                choices = [0, rng.randint(1, 30), rng.randint(1, 4000), rng.randint(1, (1 << 20) - 1)]
                c = 0 if padded else rng.choice(choices)
                counts.append(c)
                starved.append(1 if c == 0 else int(rng.random() < 0.05))
            flags = (1 << FLAG_PADDED) if padded else 0
            flags |= rng.choice([0, 0, 1, 2, 3]) if not padded else 0
            view["pixels"].append({"index": p, "row_end": int((p % row) == row - 1 or p == ppv - 1),
                                   "view_first": int(p == 0), "view_last": int(p == ppv - 1),
                                   "flags": flags, "count": counts, "starved": starved,
                                   "seq": rng.randint(0, (1 << SEQ_W) - 1)})
        views.append(view)
    return views


async def reset(dut):
    global BINS, SEQ_W
    BINS = len(dut.in_starved_i)
    SEQ_W = len(dut.in_seq_i)
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    for name in ("in_valid_i", "out_ready_i", "table_write_valid_i", "in_index_i", "in_row_end_i",
                 "in_view_first_i", "in_view_last_i", "in_epoch_i", "in_flags_i", "in_bad_i", "in_seq_i",
                 "in_flux_i", "in_starved_i", "in_count_i", "table_id_i", "table_copy_i", "table_addr_i",
                 "table_data_i", "select_air_i", "flux_ref_i"):
        getattr(dut, name).value = 0
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def load_tables(dut, rng, pixels):
    air = [[[rng.randint(0, 0xFFFF) for _ in range(BINS)] for _ in range(pixels)] for _ in range(2)]
    bad = [[int(rng.random() < 0.3) for _ in range(pixels)] for _ in range(2)]
    for c in range(2):
        for p in range(pixels):
            await FallingEdge(dut.clk_i)
            dut.table_write_valid_i.value = 1
            dut.table_id_i.value = TABLE_AIR
            dut.table_copy_i.value = c
            dut.table_addr_i.value = p
            dut.table_data_i.value = sum(v << (16 * b) for b, v in enumerate(air[c][p]))
    await FallingEdge(dut.clk_i)
    dut.table_write_valid_i.value = 0
    return air, bad


def drive_pixel(dut, view, p):
    dut.in_index_i.value = p["index"]
    dut.in_row_end_i.value = p["row_end"]
    dut.in_view_first_i.value = p["view_first"]
    dut.in_view_last_i.value = p["view_last"]
    dut.in_epoch_i.value = view["epoch"]
    dut.in_flags_i.value = p["flags"]
    dut.in_bad_i.value = p["bad"]
    dut.in_seq_i.value = p["seq"]
    dut.in_flux_i.value = view["flux"] if p["view_first"] else 0
    dut.in_starved_i.value = sum(s << b for b, s in enumerate(p["starved"]))
    dut.in_count_i.value = sum(c << (20 * b) for b, c in enumerate(p["count"]))


async def run_chain(dut, valid_percent, ready_percent, views_count, max_ppv, wait_row_end=False):
    rng = random.Random(SEED)
    await reset(dut)
    sel_air = [0, 1]
    sel_bad = [1, 0]
    dut.select_air_i.value = sel_air[0] | (sel_air[1] << 1)
    flux_ref = [rng.randint(1, 1 << 20), rng.randint(1, (1 << 32) - 1)]
    dut.flux_ref_i.value = flux_ref[0] | (flux_ref[1] << 32)
    air, bad = await load_tables(dut, rng, max_ppv)

    views = make_views(rng, views_count, max_ppv)
    for v in views:
        for p in v["pixels"]:
            p["bad"] = bad[sel_bad[v["epoch"]]][p["index"]]
    stream = [(v, p) for v in views for p in v["pixels"]]
    expected_line = []
    expected = []
    for v in views:
        e = v["epoch"]
        xs = [line_model(v, p, air[sel_air[e]], flux_ref[e]) for p in v["pixels"]]
        expected_line += xs
        for (x, flags), p in zip(badpix_model(v["pixels"], xs, bad[sel_bad[e]]), v["pixels"]):
            expected.append((p, e, x, flags))

    sent = 0
    got = 0
    mid = 0
    cycles = 0
    accept_cycles = []
    idle = 0
    while got < len(expected):
        await FallingEdge(dut.clk_i)
        cycles += 1
        assert cycles < 200 * len(expected) + 2000, "watchdog: chain stopped"
        # a row-end pixel must come out with no later pixel behind it
        held = wait_row_end and sent > 0 and stream[sent - 1][1]["row_end"] and got < sent
        idle = idle + 1 if held else 0
        assert idle < 40, f"pixel {sent - 1} at a row end waits for the next pixel"
        if sent < len(stream) and not held and (int(dut.in_valid_i.value) == 1
                                                 or rng.randrange(100) < valid_percent):
            dut.in_valid_i.value = 1
            drive_pixel(dut, *stream[sent])
        else:
            dut.in_valid_i.value = 0
        dut.out_ready_i.value = int(rng.randrange(100) < ready_percent)
        await ReadOnly()
        if int(dut.in_valid_i.value) and int(dut.in_ready_o.value):
            sent += 1
            accept_cycles.append(cycles)
        if int(dut.line_valid_o.value) and int(dut.line_ready_o.value):
            xs = [(int(dut.line_x_o.value) >> (16 * b)) & 0xFFFF for b in range(BINS)]
            assert xs == expected_line[mid], f"line pixel {mid}: {xs} != {expected_line[mid]}"
            mid += 1
        if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
            p, e, x, flags = expected[got]
            xs = [(int(dut.out_x_o.value) >> (16 * b)) & 0xFFFF for b in range(BINS)]
            assert int(dut.out_index_o.value) == p["index"], f"pixel {got}: index"
            assert int(dut.out_epoch_o.value) == e
            assert int(dut.out_row_end_o.value) == p["row_end"]
            assert int(dut.out_view_first_o.value) == p["view_first"]
            assert int(dut.out_view_last_o.value) == p["view_last"]
            assert int(dut.out_seq_o.value) == p["seq"]
            out_flags = int(dut.out_flags_o.value)
            assert out_flags == flags, f"pixel {got}: flags {out_flags:#x} != {flags:#x}"
            assert xs == x, f"pixel {got} (index {p['index']}): {xs} != {x}"
            got += 1
        await RisingEdge(dut.clk_i)
    dut._log.info("%d pixels in %d views checked in %d cycles", got, len(views), cycles)
    return views, accept_cycles


@cocotb.test()
async def test_random_stalls(dut):
    """Random input gaps and output backpressure."""
    await run_chain(dut, 70, 70, 60, VIEW_PIXELS)


@cocotb.test()
async def test_row_end_release(dut):
    """Row-end and view-last pixels leave with nothing behind them."""
    await run_chain(dut, 100, 100, 20, VIEW_PIXELS, wait_row_end=True)


@cocotb.test()
async def test_throughput(dut):
    """With no stalls a pixel is taken every BINS cycles, plus two cycles on a view's first pixel."""
    views, accept = await run_chain(dut, 100, 100, 20, VIEW_PIXELS)
    stream = [p for v in views for p in v["pixels"]]
    for k in range(1, len(stream)):
        gap = accept[k] - accept[k - 1]
        want = BINS + (2 if stream[k]["view_first"] else 0)
        assert gap == want, f"pixel {k} accepted {gap} cycles after the previous, expected {want}"
