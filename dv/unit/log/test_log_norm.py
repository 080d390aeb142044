"""Log and normalization stage with the bad-pixel replacer, against a model written from the formulas."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from pmd_model import arith
from test_log import S_TABLE, log_q20

SEED = 7
BINS = 4  # taken from the DUT at reset
SEQ_W = 4  # taken from the DUT at reset
COUNT_BITS = 22  # taken from the DUT at reset
MODE_BITS = 5  # MODE_W of pmd_pkg, the width of each epoch's modes
VIEW_PIXELS = 40
TABLE_AIR = 1
FLAG_REPLACED = 2
FLAG_UNREPLACEABLE = 3
FLAG_PADDED = 5
DIFF_W = 25
GAIN_W = 16
COUNT_MAX = (1 << 20) - 1
SHARED_MAX = (1 << arith.SHARED_WIDTH) - 1
FLAG_STARVED = 0
FLAG_SATURATED = 1
PAD_FLAGS = 1 << FLAG_PADDED
BLOCK_MAX = (1 << 24) - 1
DIFF_MAX = (1 << 24) - 1
DRIFT_ON = 1 << 3
VALUE_W = 27
ESTIMATE_W = 43
EXTRA_W = 16
DRIFT_SETTLE_CYCLES = 8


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


def pack_signed(values, width):
    mask = (1 << width) - 1
    return sum((v & mask) << (width * b) for b, v in enumerate(values))


# CHARGE SHARING
def random_gains(rng, epoch):
    """Edge and corner gains of every bin: epoch 0 large and positive, epoch 1 of both signs."""
    if epoch == 0:
        edge = [rng.choice((32767, 32767, rng.randint(16384, 32767))) for _ in range(BINS)]
        corner = [rng.choice((32767, rng.randint(16384, 32767))) for _ in range(BINS)]
    else:
        edge = [rng.choice((-32768, 32767, 0, rng.randint(-32768, 32767))) for _ in range(BINS)]
        corner = [rng.choice((-32768, -1, rng.randint(-32768, 32767))) for _ in range(BINS)]
    return edge, corner


def boundary_sums(rng, m, edge_gain, corner_gain):
    """Neighbour sums (E, C) that put the unclamped t of one bin between 2^22 - 2 and 2^22 + 1,
    or None when these gains cannot reach it."""
    if edge_gain <= 0 or corner_gain <= 0:
        return None
    target = SHARED_MAX + rng.choice((-1, 0, 0, 1, 2))
    for _ in range(50):
        edge_sum = rng.randint(3 * COUNT_MAX, 4 * COUNT_MAX)
        edge_diff = edge_sum - 4 * m
        rest = ((target - m) << arith.GAIN_SHIFT) - edge_gain * edge_diff
        guess = rest // corner_gain
        for corner_diff in range(guess - 2, guess + 3):
            corner_sum = corner_diff + 4 * m
            if not 0 <= corner_sum <= 4 * COUNT_MAX:
                continue
            if m + arith.rnd(edge_gain * edge_diff + corner_gain * corner_diff,
                             arith.GAIN_SHIFT) == target:
                return edge_sum, corner_sum
    return None


def sharing_bin(rng, style, edge_gain, corner_gain):
    """Corrected count m and neighbour sums (E, C) of one bin, the sums as four neighbours give them."""
    if style == "flat":
        m = rng.randint(1, COUNT_MAX)
        return m, 4 * m, 4 * m
    if style == "bright":
        m = rng.randint(1, 1 << rng.randint(1, 16))
        return m, rng.randint(4 * COUNT_MAX - 4096, 4 * COUNT_MAX), rng.randint(0, 4 * COUNT_MAX)
    if style == "dark":
        m = rng.randint(1 << 18, COUNT_MAX)
        return m, rng.randint(0, 4096), rng.randint(0, 4 * COUNT_MAX)
    if style == "boundary":
        m = rng.randint(1, 1 << 16)
        sums = boundary_sums(rng, m, edge_gain, corner_gain)
        if sums is not None:
            return (m,) + sums
    m = rng.choice((0, rng.randint(1, 30), rng.randint(1, COUNT_MAX)))
    return m, rng.randint(0, 4 * COUNT_MAX), rng.randint(0, 4 * COUNT_MAX)


def make_sharing_views(rng, count, max_ppv, gains, bad):
    """Views as the neighbour unit hands them on: with charge sharing on, every pixel carries
    its differences, which are zero for a bad pixel or a pad."""
    views = make_views(rng, count, max_ppv)
    for view in views:
        view["correct"] = int(rng.random() < 0.8)
        edge_gains, corner_gains = gains[view["epoch"]]
        for pixel in view["pixels"]:
            pixel["correct"] = view["correct"]
            pixel["edge_diff"] = [0] * BINS
            pixel["corner_diff"] = [0] * BINS
            padded = (pixel["flags"] >> FLAG_PADDED) & 1
            if not view["correct"] or padded:
                continue
            style = rng.choice(("flat", "bright", "bright", "dark", "boundary", "boundary", "random"))
            for b in range(BINS):
                m, edge_sum, corner_sum = sharing_bin(rng, style, edge_gains[b], corner_gains[b])
                pixel["count"][b] = m
                pixel["starved"][b] = 1 if m == 0 else int(rng.random() < 0.05)
                if not bad[view["epoch"]][pixel["index"]]:
                    pixel["edge_diff"][b] = edge_sum - 4 * m
                    pixel["corner_diff"][b] = corner_sum - 4 * m
    return views


def sharing_model(view, pixel, air, flux_ref, gains, tally):
    """Line values and flags of one pixel from the reference model, and a tally of the clamps."""
    norm = arith.flux_norm(view["flux"], flux_ref)
    flags = pixel["flags"]
    if not pixel.get("correct"):
        xs = [arith.line_integral(air[b], pixel["count"][b], norm, pixel["starved"][b])
              for b in range(BINS)]
        return xs, flags
    edge_gains, corner_gains = gains
    xs = []
    empty = False
    for b in range(BINS):
        m = pixel["count"][b]
        edge_diff = pixel["edge_diff"][b]
        corner_diff = pixel["corner_diff"][b]
        t = arith.share_correct(m, edge_diff, corner_diff, edge_gains[b], corner_gains[b])
        raw = m + arith.rnd(edge_gains[b] * edge_diff + corner_gains[b] * corner_diff,
                            arith.GAIN_SHIFT)
        if raw > SHARED_MAX:
            tally["top clamp"] += 1
        elif raw == SHARED_MAX:
            tally["top value"] += 1
        elif raw < 0:
            tally["bottom clamp"] += 1
        empty = empty or t == 0
        xs.append(arith.line_integral(air[b], t, norm, pixel["starved"][b] or t == 0))
    if empty and not (flags >> FLAG_PADDED) & 1:
        flags |= 1 << arith.FLAG_STARVED
    return xs, flags


def replaced_rows(pixels, xs, flags):
    """Bad-pixel replacement of the reference model, one row at a time, with the bad bit of each
    beat. A pad's values are None, because no stage defines them, and stay None."""
    result = []
    start = 0
    for k, pixel in enumerate(pixels):
        if not pixel["row_end"]:
            continue
        row = range(start, k + 1)
        padded = [bool((pixels[i]["flags"] >> FLAG_PADDED) & 1) for i in row]
        values, replace_flags = arith.replace_row([xs[i] or [0] * BINS for i in row],
                                                  [bool(pixels[i]["bad"]) for i in row], padded)
        result += [(v if xs[i] is not None else None, flags[i] | f)
                   for i, v, f in zip(row, values, replace_flags)]
        start = k + 1
    return result


# 2X2 BLOCKS
def block_model(view, block, air, flux_ref, gains, tally):
    """Line values and flags of one block from the formulas of 2x2 binning, Logarithm and
    Normalization and clamps. A PADDED block gives None for its values."""
    flags = block["flags"]
    n = block["members"]
    tally[f"members {n}, correct {block['correct']}"] += 1
    if n == 0:
        if flags == PAD_FLAGS:
            tally["padded"] += 1
            return None, flags
        tally["bad"] += 1
        return [0xFFFF] * BINS, flags
    norm = log_q20(max(view["flux"], 1)) - log_q20(flux_ref)
    edge_gains, corner_gains = gains
    xs = []
    empty = False
    for b in range(BINS):
        total = block["count"][b]
        tally["count at 4 * (2^20 - 1)"] += total == 4 * COUNT_MAX
        if block["correct"]:
            edge_diff = block["edge_diff"][b]
            corner_diff = block["corner_diff"][b]
            tally["difference within 16 of 2^24"] += max(abs(edge_diff), abs(corner_diff)) > DIFF_MAX - 16
            raw = total + rnd(edge_gains[b] * edge_diff + corner_gains[b] * corner_diff, 15)
            for name, hit in (("t above 2^24 - 1", raw > BLOCK_MAX), ("t at 2^24 - 1", raw == BLOCK_MAX),
                              ("t below 0", raw < 0), ("t at 0", raw == 0), ("t at 1", raw == 1)):
                tally[name] += hit
            t = min(max(raw, 0), BLOCK_MAX)
        else:
            t = total
        empty = empty or t == 0
        if block["starved"][b] or t == 0:
            xs.append(0xFFFF)
            continue
        v = (air[b] << 8) - (log_q20(t) + S_TABLE.get(n, 0)) + norm
        xs.append(min(max(rnd(v, 8), 0), 0xFFFF))
    if empty:
        flags |= 1 << FLAG_STARVED
    return xs, flags


def solve_differences(rng, total, target, edge_gain, corner_gain):
    """DE and DC of one bin for which total + rnd(KE * DE + KC * DC, 15) == target, or None."""
    if corner_gain == 0:
        return None
    scaled = (target - total) << 15
    for _ in range(50):
        edge_diff = rng.randint(-DIFF_MAX, DIFF_MAX)
        guess = (scaled - edge_gain * edge_diff) // corner_gain
        for corner_diff in range(guess - 2, guess + 3):
            if abs(corner_diff) > DIFF_MAX:
                continue
            if total + rnd(edge_gain * edge_diff + corner_gain * corner_diff, 15) == target:
                return edge_diff, corner_diff
    return None


def block_bin(rng, n, correct, edge_gain, corner_gain):
    """M, DE and DC of one bin of a block with n >= 1 good members."""
    top = n * COUNT_MAX
    if not correct:
        total = rng.choice((0, 1, rng.randint(1, 30), rng.randint(1, top), top, top))
        return total, 0, 0
    style = rng.choice(("random", "extreme", "extreme", "top", "top", "bottom", "bottom", "flat"))
    if style == "top":
        total = rng.randint(top // 2, top)
        found = solve_differences(rng, total, BLOCK_MAX + rng.choice((-1, 0, 0, 1, 2)), edge_gain,
                                  corner_gain)
        if found is not None:
            return (total,) + found
    if style == "bottom":
        total = rng.randint(1, top)
        found = solve_differences(rng, total, rng.choice((-1, 0, 0, 1)), edge_gain, corner_gain)
        if found is not None:
            return (total,) + found
    if style == "flat":
        return rng.randint(1, top), 0, 0
    if style == "extreme":
        return (rng.choice((0, 1, top, top)), rng.choice((DIFF_MAX, -DIFF_MAX, DIFF_MAX - 1)),
                rng.choice((DIFF_MAX, -DIFF_MAX, -DIFF_MAX + 1)))
    return rng.randint(0, top), rng.randint(-DIFF_MAX, DIFF_MAX), rng.randint(-DIFF_MAX, DIFF_MAX)


def make_block_view(rng, max_blocks, gains):
    """One binned view as the block formation hands it on: BW * BH blocks, the last few of them
    sometimes padded."""
    width = rng.randint(1, 6)
    height = rng.randint(1, max(1, max_blocks // width))
    count = width * height
    pads = rng.choice((0, 0, rng.randint(1, width)))
    correct = int(rng.random() < 0.6)
    edge_gains, corner_gains = gains
    view = {"epoch": 0, "flux": rng.choice([0, 1, rng.randint(1, 1 << 32) - 1, rng.randint(1, 5000)]),
            "pixels": [], "correct": correct, "binned": 1, "row": width}
    for k in range(count):
        n = 0 if k >= count - pads else rng.choice((0, 1, 2, 3, 4, 4, 4))
        block = {"index": k, "row_end": int(k % width == width - 1), "view_first": int(k == 0),
                 "view_last": int(k == count - 1), "seq": rng.randint(0, (1 << SEQ_W) - 1),
                 "binned": 1, "correct": correct, "members": n, "count": [0] * BINS,
                 "edge_diff": [0] * BINS, "corner_diff": [0] * BINS, "starved": [0] * BINS}
        if n == 0:
            padded = k >= count - pads or rng.random() < 0.3
            block["flags"] = PAD_FLAGS if padded else 0
            block["bad"] = int(not padded)
        else:
            for b in range(BINS):
                total, edge_diff, corner_diff = block_bin(rng, n, correct, edge_gains[b], corner_gains[b])
                block["count"][b] = total
                if correct:
                    block["edge_diff"][b] = edge_diff
                    block["corner_diff"][b] = corner_diff
                # every good member starved the bin, which a zero sum implies
                block["starved"][b] = 1 if total == 0 else int(rng.random() < 0.05)
            flags = (1 << FLAG_SATURATED) if rng.random() < 0.2 else 0
            flags |= (1 << FLAG_REPLACED) if n < 4 else 0
            flags |= (1 << FLAG_STARVED) if any(block["starved"]) else 0
            block["flags"] = flags
            block["bad"] = 0
        view["pixels"].append(block)
    return view


def make_mixed_views(rng, count, max_ppv, gains, bad):
    """Binned views mixed with views of pixels, with and without charge sharing."""
    views = []
    for _ in range(count):
        epoch = rng.randint(0, 1)
        if rng.random() < 0.6:
            view = make_block_view(rng, max_ppv, gains[epoch])
        else:
            view = make_sharing_views(rng, 1, max_ppv, gains, bad)[0]
        view["epoch"] = epoch
        views.append(view)
    return views


def make_views(rng, count, max_ppv):
    views = []
    for _ in range(count):
        ppv = rng.randint(1, max_ppv)
        row = rng.randint(1, 9)
        pads = rng.choice([0, 0, 0, rng.randint(1, ppv)])
        flux = rng.choice([0, 1, rng.randint(1, 1 << 32) - 1, rng.randint(1, 5000)])
        view = {"epoch": rng.randint(0, 1), "flux": flux, "pixels": [], "row": row}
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


# AIR-DRIFT TRACKING
DRIFT_CASES = ["updated", "bad", "padded", "saturated", "starved bin", "reference, drift off",
               "clear and copy", "clear, drift off", "copy"]
BLOCK_DRIFT_CASES = ["members 1", "members 2", "members 3", "bad block", "padded block",
                     "updated block", "starved bin of a block"]


def mark_drift(rng, views, clear_percent):
    """Reference columns of the output geometry and the clear bit of a view's first beat, as
    the ingress and the block formation set them."""
    for number, view in enumerate(views):
        width = view["row"]
        left, right = rng.choice(((1, 1), (0, 1), (2, 0), (0, 0), (15, 0), (rng.randint(0, 3), rng.randint(0, 3))))
        for pixel in view["pixels"]:
            column = pixel["index"] % width
            pixel["reference"] = int(column < left or column >= width - right)
            pixel["drift_clear"] = 0
        view["pixels"][0]["drift_clear"] = int(number == 0 or rng.randrange(100) < clear_percent)


class DriftExpect:
    """Estimates and offsets over the views in stream order, by the formulas of Air-drift
    tracking, with every value each bin's estimate and the offsets take, in order."""

    def __init__(self, bins, modes, tally):
        self.bins = bins
        self.modes = modes  # (MODES, DRIFT.SHIFT) per epoch
        self.tally = tally
        self.estimate = [0] * bins
        self.offset = [0] * bins
        self.estimates = [[0] for _ in range(bins)]
        self.offsets = [tuple(self.offset)]
        self.copies = {}  # view number in the stream to its entry in offsets
        self.starts = {}  # view number to each bin's entry in estimates at its first beat

    def levels(self, view, pixel, air, flux_ref, gains):
        """v per bin, None for a starved bin."""
        norm = arith.flux_norm(view["flux"], flux_ref)
        edge_gains, corner_gains = gains
        levels = []
        for b in range(self.bins):
            count = pixel["count"][b]
            if pixel.get("correct"):
                sum_ = edge_gains[b] * pixel["edge_diff"][b] + corner_gains[b] * pixel["corner_diff"][b]
                width = BLOCK_MAX if pixel.get("binned") else SHARED_MAX
                count = min(max(count + arith.rnd(sum_, arith.GAIN_SHIFT), 0), width)
            if pixel["starved"][b] or count == 0:
                levels.append(None)
            elif pixel.get("binned"):
                levels.append(arith.block_level(air[b], count, pixel["members"], norm))
            else:
                levels.append(arith.level(air[b], count, norm))
        return levels

    def view(self, number, view, xs, air, flux_ref, gains):
        """Line values of one view with drift tracking applied, where it is in effect."""
        modes, shift = self.modes[view["epoch"]]
        on = bool(modes & DRIFT_ON)
        tally = self.tally
        if view["pixels"][0]["drift_clear"]:
            self.estimate = [0] * self.bins
            for b in range(self.bins):
                self.estimates[b].append(0)
            tally["clear and copy" if on else "clear, drift off"] += 1
        if on:
            self.offset = [d >> EXTRA_W for d in self.estimate]
            self.offsets.append(tuple(self.offset))
            self.copies[number] = len(self.offsets) - 1
            tally["copy"] += 1
        if on or view["pixels"][0]["drift_clear"]:
            self.starts[number] = [len(values) - 1 for values in self.estimates]
        out = []
        for pixel, x in zip(view["pixels"], xs):
            padded = bool(pixel["flags"] >> FLAG_PADDED & 1)
            if padded or (pixel.get("binned") and pixel["members"] == 0):
                if on and pixel.get("reference"):
                    tally["padded block" if padded and pixel.get("binned") else
                          "padded" if padded else "bad block"] += 1
                out.append(x)
                continue
            levels = self.levels(view, pixel, air[pixel["index"]], flux_ref, gains)
            plain = [0xFFFF if v is None else min(max(arith.rnd(v, 8), 0), 0xFFFF) for v in levels]
            assert plain == x, f"the levels of pixel {pixel['index']} do not give its line values"
            if not on:
                tally["reference, drift off"] += pixel.get("reference", 0)
                out.append(x)
                continue
            out.append([0xFFFF if v is None else min(max(arith.rnd(v - o, 8), 0), 0xFFFF)
                        for v, o in zip(levels, self.offset)])
            if not pixel.get("reference"):
                continue
            members = pixel["members"] if pixel.get("binned") else 4
            if pixel["bad"]:
                tally["bad"] += 1
            elif pixel["flags"] >> FLAG_SATURATED & 1:
                tally["saturated"] += 1
            elif members < 4:
                tally[f"members {members}"] += 1
            else:
                tally["updated block" if pixel.get("binned") else "updated"] += 1
                for b, v in enumerate(levels):
                    if v is None:
                        tally["starved bin of a block" if pixel.get("binned") else "starved bin"] += 1
                        continue
                    self.estimate[b] += ((v << EXTRA_W) - self.estimate[b]) >> shift
                    self.estimates[b].append(self.estimate[b])
        return out


class DriftMonitor:
    """Every cycle, each bin's estimate and the offsets must hold a value of their sequences, at
    or after the one seen the cycle before."""

    def __init__(self, dut, expect):
        self.dut = dut
        self.expect = expect
        self.estimate_at = [0] * expect.bins
        self.offset_at = [0] * expect.bins
        self.cycles = 0
        self.moves = 0

    def state(self):
        bins = self.expect.bins
        estimate = int(self.dut.drift_estimate_o.value)
        offset = int(self.dut.drift_offset_o.value)
        return ([arith.sign_extend(estimate >> (ESTIMATE_W * b), ESTIMATE_W) for b in range(bins)],
                [arith.sign_extend(offset >> (VALUE_W * b), VALUE_W) for b in range(bins)])

    def sample(self, cycle):
        estimates, offsets = self.state()
        expect = self.expect
        for b in range(expect.bins):
            sequence = expect.estimates[b]
            start = self.estimate_at[b]
            found = next((k for k in range(start, len(sequence)) if sequence[k] == estimates[b]), None)
            assert found is not None, (f"cycle {cycle}: estimate {b} is {estimates[b]}, not among the "
                                       f"values {sequence[start:start + 4]} from entry {start} on")
            self.moves += found != start
            self.estimate_at[b] = found
            start = self.offset_at[b]
            values = [entry[b] for entry in expect.offsets]
            found = next((k for k in range(start, len(values)) if values[k] == offsets[b]), None)
            assert found is not None, (f"cycle {cycle}: offset {b} is {offsets[b]}, not among the "
                                       f"values {values[start:start + 4]} from entry {start} on")
            self.offset_at[b] = found
        self.cycles += 1
        return estimates, offsets

    def first_beat(self, number, estimates, offsets):
        """The first beat of view number leaves the log stage. If it cleared or copied, it did
        so after every update before it, so the estimates hold that value or a later one, and
        the offsets hold its own copy or a later one."""
        expect = self.expect
        starts = expect.starts.get(number)
        if starts is not None:
            for b, start in enumerate(starts):
                assert estimates[b] in expect.estimates[b][start:], (
                    f"view {number} left the log stage with estimate {b} at {estimates[b]}, before "
                    f"the updates of the views ahead of it or its clear")
        entry = expect.copies.get(number)
        if entry is None:
            return
        later = expect.offsets[entry:]
        assert tuple(offsets) in later, (f"view {number} left the log stage with offsets {offsets}, "
                                         f"not its own {later[0]} or a later copy")

    def final(self):
        estimates, offsets = self.state()
        expect = self.expect
        assert estimates == expect.estimate, f"estimates {estimates} at the end, expected {expect.estimate}"
        assert offsets == expect.offset, f"offsets {offsets} at the end, expected {expect.offset}"


async def reset(dut):
    global BINS, SEQ_W, COUNT_BITS
    BINS = len(dut.in_starved_i)
    SEQ_W = len(dut.in_seq_i)
    COUNT_BITS = len(dut.in_count_i) // BINS
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    dut.rst_ni.value = 0
    for name in ("in_valid_i", "out_ready_i", "table_write_valid_i", "in_index_i", "in_row_end_i",
                 "in_view_first_i", "in_view_last_i", "in_epoch_i", "in_flags_i", "in_bad_i", "in_seq_i",
                 "in_flux_i", "in_starved_i", "in_count_i", "in_correct_i", "in_edge_diff_i",
                 "in_corner_diff_i", "in_binned_i", "in_members_i", "table_id_i", "table_copy_i", "table_addr_i", "table_data_i",
                 "select_air_i", "flux_ref_i", "edge_gain_i", "corner_gain_i", "in_reference_i",
                 "in_drift_clear_i", "modes_i", "drift_shift_i"):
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
    dut.in_count_i.value = sum(c << (COUNT_BITS * b) for b, c in enumerate(p["count"]))
    dut.in_binned_i.value = p.get("binned", 0)
    dut.in_members_i.value = p.get("members", 1)
    dut.in_correct_i.value = p.get("correct", 0)
    dut.in_reference_i.value = p.get("reference", 0)
    dut.in_drift_clear_i.value = p.get("drift_clear", 0)
    dut.in_edge_diff_i.value = pack_signed(p.get("edge_diff", [0] * BINS), DIFF_W)
    dut.in_corner_diff_i.value = pack_signed(p.get("corner_diff", [0] * BINS), DIFF_W)


async def run_chain(dut, valid_percent, ready_percent, views_count, max_ppv, wait_row_end=False,
                    sharing=None, blocks=None, drift=None, clear_percent=25, seed=0):
    """Views through both stages against a model: the formulas of this file, with sharing set
    (a dict that collects the clamp tally) charge-sharing views against the reference model, or
    with blocks set (a dict that collects the block cases) binned views mixed with pixel views.
    drift gives (MODES, DRIFT.SHIFT) of each epoch, off in both by default, and every view
    carries reference columns and clear bits either way."""
    rng = random.Random(SEED + seed + (1 if sharing is not None else 2 if blocks is not None else 0))
    modes = drift or [(0, 0), (0, 0)]
    await reset(dut)
    dut.modes_i.value = modes[0][0] | (modes[1][0] << MODE_BITS)
    dut.drift_shift_i.value = modes[0][1] | (modes[1][1] << 4)
    sel_air = [0, 1]
    sel_bad = [1, 0]
    dut.select_air_i.value = sel_air[0] | (sel_air[1] << 1)
    flux_ref = [rng.randint(1, 1 << 20), rng.randint(1, (1 << 32) - 1)]
    dut.flux_ref_i.value = flux_ref[0] | (flux_ref[1] << 32)
    air, bad = await load_tables(dut, rng, max_ppv)
    gains = [([0] * BINS, [0] * BINS)] * 2
    if sharing is not None or blocks is not None:
        gains = [random_gains(rng, e) for e in range(2)]
    dut.edge_gain_i.value = pack_signed(gains[0][0] + gains[1][0], GAIN_W)
    dut.corner_gain_i.value = pack_signed(gains[0][1] + gains[1][1], GAIN_W)

    if blocks is not None:
        views = make_mixed_views(rng, views_count, max_ppv, gains, [bad[sel_bad[e]] for e in range(2)])
    elif sharing is None:
        views = make_views(rng, views_count, max_ppv)
    else:
        views = make_sharing_views(rng, views_count, max_ppv, gains, [bad[sel_bad[e]] for e in range(2)])
    for v in views:
        for p in v["pixels"]:
            if not p.get("binned"):
                p["bad"] = bad[sel_bad[v["epoch"]]][p["index"]]
    # a generator of its own, so that the stimulus of the cases without drift stays as it was
    mark_drift(random.Random(SEED + seed + 100), views, clear_percent)
    drift_tally = dict.fromkeys(DRIFT_CASES + BLOCK_DRIFT_CASES, 0)
    drift_expect = DriftExpect(BINS, modes, drift_tally)
    stream = [(v, p) for v in views for p in v["pixels"]]
    first_beats = {}  # line beat of each view's first beat
    position = 0
    for number, v in enumerate(views):
        first_beats[position] = number
        position += len(v["pixels"])
    expected_line = []
    expected = []
    for number, v in enumerate(views):
        e = v["epoch"]
        if v.get("binned"):
            lines = [block_model(v, p, air[sel_air[e]][p["index"]], flux_ref[e], gains[e], blocks)
                     for p in v["pixels"]]
        elif sharing is None and blocks is None:
            lines = None
            xs = [line_model(v, p, air[sel_air[e]], flux_ref[e]) for p in v["pixels"]]
        else:
            lines = [sharing_model(v, p, air[sel_air[e]][p["index"]], flux_ref[e], gains[e],
                                   sharing if sharing is not None else blocks)
                     for p in v["pixels"]]
        if lines is not None:
            xs = [x for x, _ in lines]
        xs = drift_expect.view(number, v, xs, air[sel_air[e]], flux_ref[e], gains[e])
        if lines is None:
            replaced = badpix_model(v["pixels"], xs, bad[sel_bad[e]])
        else:
            replaced = replaced_rows(v["pixels"], xs, [f for _, f in lines])
        expected_line += xs
        for (x, flags), p in zip(replaced, v["pixels"]):
            expected.append((p, e, x, flags))

    monitor = DriftMonitor(dut, drift_expect)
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
        estimates, offsets = monitor.sample(cycles)
        if int(dut.in_valid_i.value) and int(dut.in_ready_o.value):
            sent += 1
            accept_cycles.append(cycles)
        if int(dut.line_valid_o.value) and int(dut.line_ready_o.value):
            if mid in first_beats:
                monitor.first_beat(first_beats[mid], estimates, offsets)
            xs = [(int(dut.line_x_o.value) >> (16 * b)) & 0xFFFF for b in range(BINS)]
            if expected_line[mid] is not None:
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
            if x is not None:
                assert xs == x, f"pixel {got} (index {p['index']}): {xs} != {x}"
            got += 1
        await RisingEdge(dut.clk_i)
    dut.in_valid_i.value = 0
    for _ in range(DRIFT_SETTLE_CYCLES):
        await RisingEdge(dut.clk_i)
    await ReadOnly()
    monitor.sample(cycles + DRIFT_SETTLE_CYCLES)
    monitor.final()
    dut._log.info("%d pixels in %d views checked in %d cycles", got, len(views), cycles)
    dut._log.info("drift: %d estimate changes seen over %d cycles, %d updates, cases %s",
                  monitor.moves, monitor.cycles, sum(len(v) - 1 for v in drift_expect.estimates),
                  {k: n for k, n in drift_tally.items() if n})
    if drift is None:
        assert drift_expect.estimate == [0] * BINS and len(drift_expect.offsets) == 1
    await FallingEdge(dut.clk_i)
    return views, accept_cycles, drift_tally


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
    views, accept, _ = await run_chain(dut, 100, 100, 20, VIEW_PIXELS)
    stream = [p for v in views for p in v["pixels"]]
    for k in range(1, len(stream)):
        gap = accept[k] - accept[k - 1]
        want = BINS + (2 if stream[k]["view_first"] else 0)
        assert gap == want, f"pixel {k} accepted {gap} cycles after the previous, expected {want}"


@cocotb.test()
async def test_charge_sharing(dut):
    """Charge-sharing products with gains of both signs, t clamped at 0 and at 2^22 - 1."""
    tally = {"top clamp": 0, "top value": 0, "bottom clamp": 0}
    await run_chain(dut, 80, 70, 40, VIEW_PIXELS, sharing=tally)
    dut._log.info("charge-sharing sums: %s", tally)
    assert all(tally.values()), f"a clamp case was never driven: {tally}"


BLOCK_CASES = [f"members {n}, correct {c}" for n in range(5) for c in (0, 1)] + [
    "padded", "bad", "count at 4 * (2^20 - 1)", "difference within 16 of 2^24", "t above 2^24 - 1",
    "t at 2^24 - 1", "t below 0", "t at 0", "t at 1"]


def block_tally():
    return dict.fromkeys(BLOCK_CASES + ["top clamp", "top value", "bottom clamp"], 0)


@cocotb.test()
async def test_blocks(dut):
    """Blocks of every member count, with and without charge sharing, mixed with pixel views under
    input gaps and output backpressure."""
    tally = block_tally()
    await run_chain(dut, 75, 65, 60, VIEW_PIXELS, blocks=tally)
    dut._log.info("block cases: %s", tally)
    missing = [name for name in BLOCK_CASES if not tally[name]]
    assert not missing, f"block cases never driven: {missing}"


def check_cadence(dut, views, accept, drift_epochs=()):
    """A beat is taken every BINS cycles, or 3 * BINS with charge sharing, plus two cycles on
    a view's first beat; the first beat after a change of mode is not checked. A view without
    charge sharing after one with it, whose first pixel clears or copies the drift estimates,
    may hold the input up to 2 cycles more in all (Performance)."""
    stream = [(v, p) for v in views for p in v["pixels"]]
    checked = 0
    slack = 0
    for k in range(1, len(stream)):
        view, pixel = stream[k]
        before = stream[k - 1][1]
        if pixel.get("correct", 0) != before.get("correct", 0):
            starts = pixel["view_first"] and not pixel.get("correct", 0)
            if starts and (pixel.get("drift_clear", 0) or view["epoch"] in drift_epochs):
                slack = 2
            continue
        gap = accept[k] - accept[k - 1]
        want = BINS * (3 if pixel.get("correct") else 1) + (2 if pixel["view_first"] else 0)
        extra = min(max(gap - want, 0), slack)
        slack -= extra
        assert gap - extra == want, f"beat {k} accepted {gap} cycles after the previous, expected {want}"
        checked += 1
    blocks = sum(1 for _, p in stream if p.get("binned"))
    dut._log.info("%d gaps checked over %d beats, %d of them blocks", checked, len(stream), blocks)
    assert checked > len(stream) // 2 and blocks > len(stream) // 4


@cocotb.test()
async def test_blocks_back_to_back(dut):
    """Blocks and pixels back to back with no stall: a beat is taken every BINS cycles, or
    3 * BINS with charge sharing, plus two cycles on a view's first beat."""
    tally = block_tally()
    views, accept, _ = await run_chain(dut, 100, 100, 40, VIEW_PIXELS, blocks=tally)
    check_cadence(dut, views, accept)


# AIR-DRIFT TRACKING
def missing_cases(tally, names):
    return [name for name in names if not tally[name]]


@cocotb.test()
async def test_drift_on_and_off(dut):
    """Pixel views with drift tracking on in one epoch and off in the other, every cause that
    keeps a reference pixel from updating, clears with drift on and off, random stalls."""
    _, _, tally = await run_chain(dut, 70, 70, 60, VIEW_PIXELS, drift=[(DRIFT_ON, 2), (0, 0)],
                                  seed=10)
    missing = missing_cases(tally, DRIFT_CASES)
    assert not missing, f"drift cases never driven: {missing}"


@cocotb.test()
async def test_drift_shift_0_and_15(dut):
    """DRIFT.SHIFT 0 in one epoch and 15 in the other."""
    _, _, tally = await run_chain(dut, 80, 60, 50, VIEW_PIXELS, drift=[(DRIFT_ON, 0), (DRIFT_ON, 15)],
                                  seed=20)
    assert tally["updated"] > 50 and tally["copy"] == 50


@cocotb.test()
async def test_drift_charge_sharing(dut):
    """Drift tracking on the log inputs of charge sharing, gains of both signs."""
    clamps = {"top clamp": 0, "top value": 0, "bottom clamp": 0}
    _, _, tally = await run_chain(dut, 80, 70, 40, VIEW_PIXELS, sharing=clamps,
                                  drift=[(DRIFT_ON, 1), (DRIFT_ON, 6)], seed=30)
    assert tally["updated"] > 20 and tally["starved bin"] > 0


@cocotb.test()
async def test_drift_blocks(dut):
    """Blocks of every member count mixed with pixel views: only full blocks update, and a
    padded or bad block never does."""
    cases = block_tally()
    _, _, tally = await run_chain(dut, 75, 65, 60, VIEW_PIXELS, blocks=cases,
                                  drift=[(DRIFT_ON, 3), (DRIFT_ON, 0)], seed=40)
    missing = missing_cases(tally, BLOCK_DRIFT_CASES)
    assert not missing, f"block drift cases never driven: {missing}"


@cocotb.test()
async def test_drift_short_views_under_backpressure(dut):
    """Views of one to four pixels, all in reference columns, with the output mostly stalled:
    each first pixel waits behind the updates of the view before, and every view clears
    or copies."""
    _, _, tally = await run_chain(dut, 90, 25, 80, 4, drift=[(DRIFT_ON, 1), (DRIFT_ON, 4)],
                                  clear_percent=40, seed=50)
    assert tally["clear and copy"] > 10 and tally["copy"] == 80


@cocotb.test()
async def test_drift_back_to_back(dut):
    """With drift tracking on and no stall a pixel is still taken every BINS cycles, plus two
    cycles on a view's first pixel, in which its wait falls."""
    views, accept, tally = await run_chain(dut, 100, 100, 20, VIEW_PIXELS,
                                           drift=[(DRIFT_ON, 3), (DRIFT_ON, 0)], seed=60)
    stream = [p for v in views for p in v["pixels"]]
    for k in range(1, len(stream)):
        gap = accept[k] - accept[k - 1]
        want = BINS + (2 if stream[k]["view_first"] else 0)
        assert gap == want, f"pixel {k} accepted {gap} cycles after the previous, expected {want}"
    assert tally["updated"] > 10


@cocotb.test()
async def test_drift_blocks_back_to_back(dut):
    """Blocks and pixels back to back with drift tracking on in both epochs: the same cadence
    as without it."""
    tally = block_tally()
    views, accept, _ = await run_chain(dut, 100, 100, 40, VIEW_PIXELS, blocks=tally,
                                       drift=[(DRIFT_ON, 3), (DRIFT_ON, 0)], seed=70)
    check_cadence(dut, views, accept, drift_epochs=(0, 1))
